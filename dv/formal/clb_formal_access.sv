module clb_formal_access
  import clb_pkg::*;
#(
    parameter bit          RAW_REQUESTER_RESET = 1'b0,
    parameter bit          ALLOW_STALL         = 1'b1,
    parameter bit          PAYLOAD_HELD        = 1'b0,
    parameter bit          REQUESTER_RESETS    = 1'b1,
    parameter int unsigned FREE_BITS           = 2,
    parameter int unsigned MAX_HALF_PERIOD     = 2,
    parameter int unsigned PROGRESS_LIMIT      = 64
) (
    (* gclk *)
    input logic        step_clk,
    input logic        requester_tick,
    input logic        engine_tick,
    input logic        requester_rst_in_n_pin,
    input logic        bist_rst_in_n_pin,
    input logic        soft_reset_in_pin,
    input logic        start_pin,
    input access_req_t start_fields_pin,
    input logic        track_pin,
    input logic        abandon_pin,
    input logic        engine_stall_pin,
    input logic        engine_refuse_pin
);

  localparam int unsigned HOLD_WIDTH = $clog2(MAX_HALF_PERIOD + 1);
  localparam int unsigned WAIT_WIDTH = $clog2(PROGRESS_LIMIT + 2);
  localparam int unsigned MARKER_BIT = DATA_WIDTH - 1;
  localparam access_req_t VARYING_BITS = '{
      write: 1'b1,
      addr: WORD_ADDR_WIDTH'((1 << FREE_BITS) - 1),
      wdata: DATA_WIDTH'((1 << FREE_BITS) - 1) | (DATA_WIDTH'(1) << MARKER_BIT),
      wstrb: STRB_WIDTH'((1 << FREE_BITS) - 1)
  };

  // input stepping
  // Free inputs other than the clock ticks change only in odd steps. In the
  // simulation the clocks toggle only in even steps, so no input moves in the
  // step of a clock edge, where a flop and a concurrent assertion would see it
  // differently. In the proof a flop takes its data as it was before the step
  // of its edge, so the clocks may toggle in any step, which halves the depth
  // that a handshake needs. Resets can still start and end between any two
  // clock edges.
  logic        phase = 1'b0;
  logic        requester_rst_in_n;
  logic        bist_rst_in_n;
  logic        soft_reset_in;
  logic        start;
  access_req_t start_fields;
  logic        track;
  logic        abandon;
  logic        engine_stall;
  logic        engine_refuse;

  always_ff @(posedge step_clk) begin
    phase <= !phase;
    if (!phase) begin
      requester_rst_in_n <= requester_rst_in_n_pin;
      bist_rst_in_n      <= bist_rst_in_n_pin;
      soft_reset_in      <= soft_reset_in_pin;
      start              <= start_pin;
      start_fields       <= start_fields_pin;
      track              <= track_pin;
      abandon            <= abandon_pin;
      engine_stall       <= engine_stall_pin;
      engine_refuse      <= engine_refuse_pin;
    end
  end

  // clocks and resets
  // Both clocks toggle on free ticks and are forced to toggle after
  // MAX_HALF_PERIOD clock steps, so they run at any ratio up to that bound.
  // Every reset is asserted in the first step.
  logic                  first_step = 1'b1;
  logic                  requester_clk = 1'b0;
  logic                  bist_clk = 1'b0;
  logic [HOLD_WIDTH-1:0] requester_hold = '0;
  logic [HOLD_WIDTH-1:0] engine_hold = '0;
  logic                  requester_toggle;
  logic                  engine_toggle;

  logic                  clock_step;

`ifdef FORMAL
  assign clock_step = !first_step;
`else
  assign clock_step = phase;
`endif

  assign requester_toggle = clock_step &&
      (requester_tick || requester_hold == HOLD_WIDTH'(MAX_HALF_PERIOD - 1));
  assign engine_toggle = clock_step &&
      (engine_tick || engine_hold == HOLD_WIDTH'(MAX_HALF_PERIOD - 1));

  always_ff @(posedge step_clk) begin
    first_step    <= 1'b0;
    requester_clk <= requester_clk ^ requester_toggle;
    bist_clk      <= bist_clk ^ engine_toggle;
    if (clock_step) begin
      requester_hold <= requester_toggle ? '0 : requester_hold + 1'b1;
      engine_hold    <= engine_toggle ? '0 : engine_hold + 1'b1;
    end
  end

  logic requester_rst_raw_n;
  logic bist_rst_n;
  logic flag_rst_n;
  logic requester_rst_n;
  logic engine_rst_n;
  logic soft_reset;
  logic raw_reset;

  assign raw_reset = REQUESTER_RESETS && !requester_rst_in_n;
  assign soft_reset = RAW_REQUESTER_RESET && REQUESTER_RESETS && soft_reset_in;

  assign requester_rst_raw_n = !raw_reset && !first_step;
  assign bist_rst_n = bist_rst_in_n && !first_step;

  // In the proof the requester's engine-reset flag is left out of the
  // first-step reset and so starts free. A set flag only adds a second flush
  // after power-up, which would take most of the proof depth. The simulation
  // has no free start values, so there it is reset.
`ifdef FORMAL
  assign flag_rst_n = bist_rst_in_n;
`else
  assign flag_rst_n = bist_rst_n;
`endif

  // the tap's registered Test-Logic-Reset flag joins trst_n
  if (RAW_REQUESTER_RESET) begin : g_raw_reset
    logic test_logic_reset_q = 1'b1;

    always_ff @(posedge requester_clk or negedge requester_rst_raw_n) begin
      if (!requester_rst_raw_n) begin
        test_logic_reset_q <= 1'b1;
      end else begin
        test_logic_reset_q <= soft_reset;
      end
    end

    assign requester_rst_n = requester_rst_raw_n && !test_logic_reset_q;
  end else begin : g_sync_reset
    clb_reset_sync u_requester_reset_sync (
        .clk      (requester_clk),
        .rst_n_in (requester_rst_raw_n),
        .rst_n_out(requester_rst_n)
    );
  end

  clb_reset_sync u_engine_reset_sync (
      .clk      (bist_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(engine_rst_n)
  );

  // requester
  // The tracked access is the first one taken with track set. It alone
  // carries the marker bit, so every execution of it can be told apart.
  logic        tracked_taken = 1'b0;
  logic        marker;
  logic        take;
  access_req_t start_payload;
  logic        pending;
  logic        engine_in_reset;
  logic        done;
  access_rsp_t done_rsp;
  logic        engine_req;
  access_req_t engine_payload;
  logic        engine_flush_req;
  logic        engine_ack;
  logic        engine_armed;
  logic        engine_flush_ack;
  logic        engine_serve_toggle;
  access_rsp_t engine_rsp;

  // Only the APB abandons an access, at its time-out and never in the cycle
  // it takes one.
  logic        give_up;

  assign give_up = !RAW_REQUESTER_RESET && abandon && pending;
  assign marker = track && !tracked_taken;
  assign take = start && !pending && requester_rst_n;

  access_req_t offered_payload;
  access_req_t held_payload;

  // Only the low FREE_BITS bits of each field are free, to keep the state
  // small. The write bit and the marker are always free.
  always_comb begin
    offered_payload = '0;
    offered_payload.write = start_fields.write;
    offered_payload.addr[FREE_BITS-1:0] = start_fields.addr[FREE_BITS-1:0];
    offered_payload.wdata[FREE_BITS-1:0] = start_fields.wdata[FREE_BITS-1:0];
    offered_payload.wstrb[FREE_BITS-1:0] = start_fields.wstrb[FREE_BITS-1:0];
    offered_payload.wdata[MARKER_BIT] = marker;
  end

  // an APB master holds the payload until the access ends
  always_ff @(posedge requester_clk) begin
    if (!pending) begin
      held_payload <= offered_payload;
    end
  end

  assign start_payload = PAYLOAD_HELD && pending ? held_payload : offered_payload;

  clb_access_requester #(
      .PAYLOAD_HELD(PAYLOAD_HELD)
  ) u_requester (
      .clk             (requester_clk),
      .rst_n           (requester_rst_n),
      .bist_rst_n      (flag_rst_n),
      .start           (start),
      .start_payload   (start_payload),
      .abandon         (give_up),
      .pending         (pending),
      .engine_in_reset (engine_in_reset),
      .done            (done),
      .done_rsp        (done_rsp),
      .engine_req      (engine_req),
      .engine_payload  (engine_payload),
      .engine_flush_req(engine_flush_req),
      .engine_ack      (engine_ack),
      .engine_armed    (engine_armed),
      .engine_flush_ack(engine_flush_ack),
      .engine_toggle   (engine_serve_toggle),
      .engine_rsp      (engine_rsp)
  );

  // responder and serving stub
  // The stub may hold a valid request for one cycle, as the arbiter does
  // when the other master wins, and echoes the write data as read data.
  logic        valid;
  access_req_t valid_payload;
  logic        serve;
  logic        stalled = 1'b0;
  access_rsp_t serve_rsp;

  assign serve = valid && !(ALLOW_STALL && engine_stall && !stalled);
  assign serve_rsp = '{error: engine_refuse, rdata: valid_payload.wdata};

  always_ff @(posedge bist_clk) begin
    stalled <= valid && !serve;
  end

  clb_access_responder u_responder (
      .clk          (bist_clk),
      .rst_n        (engine_rst_n),
      .req          (engine_req),
      .payload      (engine_payload),
      .flush_req    (engine_flush_req),
      .ack          (engine_ack),
      .armed        (engine_armed),
      .flush_ack    (engine_flush_ack),
      .serve_toggle (engine_serve_toggle),
      .rsp          (engine_rsp),
      .valid        (valid),
      .valid_payload(valid_payload),
      .serve        (serve),
      .serve_rsp    (serve_rsp)
  );

  // stranded request
  // The request is high at an unarmed responder whose flush has closed, with
  // no acknowledge and no engine-reset flag on the way. The responder arms in
  // the next cycle, so the state must never last two cycles.
  logic stranded;
  logic stranded_q = 1'b0;

  always_ff @(posedge bist_clk) begin
    stranded_q <= stranded;
  end

  assign stranded = u_requester.link_ready && engine_req && !engine_ack &&
      u_requester.u_ack_sync.stage == '0 && !u_requester.ack_sync && !u_requester.reset_flag &&
      u_requester.u_reset_flag_sync.stage == '0 && !u_requester.engine_in_reset &&
      u_responder.flush_seen && !engine_armed && !engine_flush_ack &&
      u_responder.u_flush_sync.stage == '0 && !u_responder.flush_sync &&
      u_responder.u_req_sync.stage == '1 && u_responder.req_sync;

  // flush acknowledge ahead of armed
  // The flag comes from the last stage and armed from the extra flop, which
  // only a latency chosen for each bit allows.
  logic armed_behind_flag;

  assign armed_behind_flag = !u_requester.flush_ack_sync && u_requester.armed_sync &&
      u_requester.u_flush_ack_sync.stage[1] == 2'b00 &&
      u_requester.u_flush_ack_sync.use_extra == 2'b01;

  // handshake state for the progress lemmas
  // The encodings mirror the requester's link states and request owners.
  localparam logic [1:0] LINK_READY = 2'd0;
  localparam logic [1:0] LINK_RECOVER = 2'd1;
  localparam logic [1:0] LINK_FLUSH = 2'd2;
  localparam logic [1:0] LINK_RELEASE = 2'd3;
  localparam logic [1:0] OWNER_NONE = 2'd0;
  localparam logic [1:0] OWNER_ACCESS = 2'd1;
  localparam logic [1:0] OWNER_INVALID = 2'd3;

  logic [1:0] link_state;
  logic       engine_reset_flagged;
  logic       flush_ack_bits_clear;
  logic       ready_without_flag;
  logic       handshake_idle;

  assign link_state = u_requester.link_state;

  // engine reset not yet recovered from
  assign engine_reset_flagged = u_requester.reset_flag ||
      u_requester.u_reset_flag_sync.stage != '0 || engine_in_reset;

  // An extra flop is seen only while its bit selects it, so a stale value in
  // an unselected one is allowed.
  assign flush_ack_bits_clear = !u_responder.flush_pending &&
      u_requester.u_flush_ack_sync.stage[0][1] == 1'b0 &&
      u_requester.u_flush_ack_sync.stage[1][1] == 1'b0 &&
      !(u_requester.u_flush_ack_sync.extra[1] && u_requester.u_flush_ack_sync.use_extra[1]);

  assign ready_without_flag = link_state == LINK_READY && !engine_reset_flagged;

  assign handshake_idle = !engine_ack && u_requester.u_ack_sync.stage == '0 &&
      !(u_requester.u_ack_sync.extra && u_requester.u_ack_sync.use_extra) &&
      u_responder.u_req_sync.stage == '0 &&
      !(u_responder.u_req_sync.extra && u_responder.u_req_sync.use_extra);

  // tracked access, requester side
  access_req_t                  tracked_payload = '0;
  logic                         tracked_open = 1'b0;
  logic                         reset_failed = 1'b0;
  logic                         requester_reset_seen;
  logic                         any_reset_seen;
  logic        [WAIT_WIDTH-1:0] wait_cycles = '0;
  logic                         finish;
  logic                         report_reset_failure;
  logic                         report_ok;
  logic                         report_refused;

  assign finish = tracked_open && (done || give_up);
  assign report_reset_failure = tracked_open && done && done_rsp.error && !done_rsp.rdata[MARKER_BIT];
  assign report_refused = tracked_open && done && done_rsp.error && done_rsp.rdata[MARKER_BIT];
  assign report_ok = tracked_open && done && !done_rsp.error;

  always_ff @(posedge requester_clk) begin
    if (take && marker) begin
      tracked_taken   <= 1'b1;
      tracked_payload <= start_payload;
    end

    if (report_reset_failure) begin
      reset_failed <= 1'b1;
    end

    if (take && marker) begin
      wait_cycles <= '0;
    end else if (tracked_open && wait_cycles != '1) begin
      wait_cycles <= wait_cycles + 1'b1;
    end
  end

  // a take in the step that a reset starts never happened
  always_ff @(posedge requester_clk or negedge requester_rst_n) begin
    if (!requester_rst_n) begin
      tracked_open <= 1'b0;
    end else if (finish) begin
      tracked_open <= 1'b0;
    end else if (take && marker) begin
      tracked_open <= 1'b1;
    end
  end

  // resets seen since the take
  // Every reset changes only at a step, so a flag that includes the current
  // step needs no asynchronous set. The formal clock then has no asynchronous
  // input and becomes the solver's own step.
  logic requester_reset_now;
  logic any_reset_now;
  logic requester_reset_before = 1'b0;
  logic any_reset_before = 1'b0;

  // A Test-Logic-Reset counts once it has reached the requester's reset,
  // which needs a clock edge.
  assign requester_reset_now = tracked_taken && (raw_reset || !requester_rst_n);
  assign any_reset_now = requester_reset_now || (tracked_taken && !bist_rst_n);
  assign requester_reset_seen = requester_reset_before || requester_reset_now;
  assign any_reset_seen = any_reset_before || any_reset_now;

  always_ff @(posedge step_clk) begin
    requester_reset_before <= requester_reset_seen;
    any_reset_before       <= any_reset_seen;
  end

  // reset in mid-access, for the cover properties
  // A reset of either side meets a pending access after the link has been
  // ready once, the link then leaves ready and returns once its flush has
  // closed, and only then is the tracked access taken.
  localparam int unsigned CUT_REQUESTER = 0;
  localparam int unsigned CUT_ENGINE = 1;

  logic       link_was_ready = 1'b0;
  logic       pending_before = 1'b0;
  logic [1:0] cut_reset;
  logic [1:0] cut_seen = '0;
  logic [1:0] cut_link_left = '0;
  logic [1:0] cut_flushed = '0;
  logic [1:0] tracked_after_cut = '0;

  assign cut_reset[CUT_REQUESTER] = !requester_rst_n;
  assign cut_reset[CUT_ENGINE] = !bist_rst_n;

  always_ff @(posedge step_clk) begin
    pending_before <= pending;
    link_was_ready <= link_was_ready || u_requester.link_ready;
    for (int i = 0; i < 2; i++) begin
      cut_seen[i] <= cut_seen[i] || (link_was_ready && pending_before && cut_reset[i]);
      cut_link_left[i] <= cut_link_left[i] || (cut_seen[i] && !u_requester.link_ready);
      cut_flushed[i] <= cut_flushed[i] || (cut_link_left[i] && u_requester.link_ready);
    end
  end

  always_ff @(posedge requester_clk) begin
    if (take && marker) begin
      tracked_after_cut <= cut_flushed;
    end
  end

  // tracked access, engine side
  // The flush flag is set by a requester reset, so a flag seen low after
  // the reset has been cleared by a flush that began after it.
  logic [1:0] executions = '0;
  logic       flushed_after_reset = 1'b0;
  logic       tracked_serve;
  logic       payload_matches;

  assign tracked_serve   = serve && valid_payload.wdata[MARKER_BIT];
  // Every bit that a payload can vary in is compared. The others are 0 in
  // every payload, and a mixture of two payloads shows in the varying ones.
  assign payload_matches = (valid_payload & VARYING_BITS) == (tracked_payload & VARYING_BITS);

  always_ff @(posedge bist_clk) begin
    if (tracked_serve && executions != 2'd3) begin
      executions <= executions + 1'b1;
    end
    if (requester_reset_seen && !engine_flush_ack) begin
      flushed_after_reset <= 1'b1;
    end
  end

`ifdef FORMAL
  executed_at_most_once :
  assert property (@(posedge bist_clk) !tracked_serve || executions == 2'd0);

  never_executed_after_failure :
  assert property (@(posedge bist_clk) !tracked_serve || !reset_failed);

  never_executed_after_flush :
  assert property (@(posedge bist_clk) !tracked_serve || !flushed_after_reset);

  payload_as_issued :
  assert property (@(posedge bist_clk) !tracked_serve || payload_matches);

  completed_executed_once :
  assert property (@(posedge requester_clk) !(report_ok || report_refused) || executions == 2'd1);

  read_data_of_access :
  assert property (@(posedge requester_clk) !report_ok || done_rsp.rdata == tracked_payload.wdata);

  progress_bounded :
  assert property (@(posedge requester_clk) !tracked_open || any_reset_seen ||
      wait_cycles <= WAIT_WIDTH'(PROGRESS_LIMIT));

  request_never_stranded :
  assert property (@(posedge bist_clk) !(stranded && stranded_q));

  tracked_executed :
  cover property (@(posedge requester_clk) report_ok);

  tracked_failed :
  cover property (@(posedge requester_clk) report_reset_failure);

  completed_after_requester_cut :
  cover property (@(posedge requester_clk) report_ok && tracked_after_cut[CUT_REQUESTER]);

  completed_after_engine_cut :
  cover property (@(posedge requester_clk) report_ok && tracked_after_cut[CUT_ENGINE]);

  armed_seen_behind_flag :
  cover property (@(posedge requester_clk) armed_behind_flag);
`else
  executed_at_most_once :
  assert property (@(posedge bist_clk) tracked_serve |-> executions == 2'd0)
  else $error("tracked access executed twice");

  never_executed_after_failure :
  assert property (@(posedge bist_clk) tracked_serve |-> !reset_failed)
  else $error("tracked access executed after its failure was reported");

  never_executed_after_flush :
  assert property (@(posedge bist_clk) tracked_serve |-> !flushed_after_reset)
  else $error("tracked access executed after the flush of a requester reset");

  payload_as_issued :
  assert property (@(posedge bist_clk) tracked_serve |-> payload_matches)
  else $error("engine saw a payload other than the one issued");

  completed_executed_once :
  assert property (@(posedge requester_clk) report_ok || report_refused |-> executions == 2'd1)
  else $error("access completed without exactly one execution");

  read_data_of_access :
  assert property (@(posedge requester_clk) report_ok |-> done_rsp.rdata == tracked_payload.wdata)
  else $error("response belongs to another access");

  request_never_stranded :
  assert property (@(posedge bist_clk) !(stranded && stranded_q))
  else $error("request stranded at an unarmed responder");

  progress_bounded :
  assert property (@(posedge requester_clk) disable iff (any_reset_seen)
      tracked_open |-> wait_cycles <= WAIT_WIDTH'(PROGRESS_LIMIT))
  else $error("access open past the progress limit");

  // progress lemmas
  tracked_open_pending :
  assert property (@(posedge requester_clk) tracked_open |-> tracked_taken && pending)
  else $error("tracked access open without a pending access");

  requester_hold_range :
  assert property (@(posedge requester_clk) requester_hold < HOLD_WIDTH'(MAX_HALF_PERIOD))
  else $error("requester clock held past its half period");

  engine_hold_range :
  assert property (@(posedge requester_clk) engine_hold < HOLD_WIDTH'(MAX_HALF_PERIOD))
  else $error("engine clock held past its half period");

  engine_reset_sync_ordered :
  assert property (@(posedge bist_clk) u_engine_reset_sync.stage != 2'b10)
  else $error("engine reset synchronizer out of order");

  owner_with_request :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      (u_requester.owner != OWNER_NONE) == engine_req && u_requester.owner != OWNER_INVALID)
  else $error("request owner out of step with the request");

  owned_request_pending :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      u_requester.owner == OWNER_ACCESS |-> pending)
  else $error("request owned by an access that is not pending");

  request_in_ready :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      engine_req |-> link_state == LINK_READY)
  else $error("request outside the ready link state");

  orphan_awaits_recovery :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      u_requester.orphan |-> pending && !engine_req &&
      (link_state == LINK_RECOVER || (link_state == LINK_READY && engine_in_reset)))
  else $error("cut request left outside its recovery");

  flush_request_in_flush :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      engine_flush_req == (link_state == LINK_FLUSH))
  else $error("flush request out of step with the link state");

  flush_flag_in_flush :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      link_state == LINK_FLUSH |-> u_responder.flush_pending)
  else $error("flush flag low during a flush");

  flush_closed_when_ready :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      link_state == LINK_READY || link_state == LINK_RECOVER |-> flush_ack_bits_clear)
  else $error("flush flag still on its way with the link ready");

  ready_after_flush :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      ready_without_flag |-> u_responder.flush_seen && engine_rst_n)
  else $error("link ready before the responder has seen a flush");

  armed_after_flush_seen :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      engine_armed |-> u_responder.flush_seen)
  else $error("responder armed without a flush");

  ack_when_armed :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) engine_ack |-> engine_armed)
  else $error("acknowledge at an unarmed responder");

  flush_sync_empty :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      !u_responder.flush_pending && u_responder.fresh |->
      u_responder.u_flush_sync.stage == '0 &&
      !(u_responder.u_flush_sync.extra && u_responder.u_flush_sync.use_extra))
  else $error("flush flag still in its synchronizer after the blank");

  armed_outside_blank :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      engine_armed && !u_responder.flush_pending |-> u_responder.fresh)
  else $error("responder armed during the blank");

  armed_seen_is_current :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      ready_without_flag && u_requester.armed_sync |-> engine_armed)
  else $error("requester sees an armed state that the responder has left");

  issued_when_armed :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      ready_without_flag && engine_req |-> engine_armed)
  else $error("request issued to an unarmed responder");

  idle_handshake_settled :
  assert property (@(posedge requester_clk) disable iff (!requester_rst_n)
      ready_without_flag && !engine_req && !u_requester.ack_sync && engine_armed |-> handshake_idle)
  else $error("idle handshake with a request or acknowledge on its way");

  completed_after_requester_cut :
  cover property (@(posedge requester_clk) report_ok && tracked_after_cut[CUT_REQUESTER]);

  completed_after_engine_cut :
  cover property (@(posedge requester_clk) report_ok && tracked_after_cut[CUT_ENGINE]);
`endif

  // progress lemmas for the proof
`ifdef PROGRESS_LEMMAS
  tracked_open_pending :
  assert property (@(posedge requester_clk) !tracked_open || (tracked_taken && pending));

  requester_hold_range :
  assert property (@(posedge requester_clk) requester_hold < HOLD_WIDTH'(MAX_HALF_PERIOD));

  engine_hold_range :
  assert property (@(posedge requester_clk) engine_hold < HOLD_WIDTH'(MAX_HALF_PERIOD));

  engine_reset_sync_ordered :
  assert property (@(posedge bist_clk) u_engine_reset_sync.stage != 2'b10);

  owner_with_request :
  assert property (@(posedge requester_clk) (u_requester.owner != OWNER_NONE) == engine_req &&
      u_requester.owner != OWNER_INVALID);

  owned_request_pending :
  assert property (@(posedge requester_clk) u_requester.owner != OWNER_ACCESS || pending);

  request_in_ready :
  assert property (@(posedge requester_clk) !engine_req || link_state == LINK_READY);

  orphan_awaits_recovery :
  assert property (@(posedge requester_clk) !u_requester.orphan || (pending && !engine_req &&
      (link_state == LINK_RECOVER || (link_state == LINK_READY && engine_in_reset))));

  flush_request_in_flush :
  assert property (@(posedge requester_clk) engine_flush_req == (link_state == LINK_FLUSH));

  flush_flag_in_flush :
  assert property (@(posedge requester_clk) link_state != LINK_FLUSH || u_responder.flush_pending);

  flush_closed_when_ready :
  assert property (@(posedge requester_clk)
      !(link_state == LINK_READY || link_state == LINK_RECOVER) || flush_ack_bits_clear);

  ready_after_flush :
  assert property (@(posedge requester_clk) !ready_without_flag ||
      (u_responder.flush_seen && engine_rst_n));

  armed_after_flush_seen :
  assert property (@(posedge bist_clk) !engine_armed || u_responder.flush_seen);

  ack_when_armed :
  assert property (@(posedge bist_clk) !engine_ack || engine_armed);

  flush_sync_empty :
  assert property (@(posedge bist_clk) !(!u_responder.flush_pending && u_responder.fresh) ||
      (u_responder.u_flush_sync.stage == '0 &&
      !(u_responder.u_flush_sync.extra && u_responder.u_flush_sync.use_extra)));

  armed_outside_blank :
  assert property (@(posedge bist_clk) !(engine_armed && !u_responder.flush_pending) ||
      u_responder.fresh);

  armed_seen_is_current :
  assert property (@(posedge requester_clk) !(ready_without_flag && u_requester.armed_sync) ||
      engine_armed);

  issued_when_armed :
  assert property (@(posedge requester_clk) !(ready_without_flag && engine_req) || engine_armed);

  idle_handshake_settled :
  assert property (@(posedge requester_clk) !(ready_without_flag && !engine_req &&
      !u_requester.ack_sync && engine_armed) || handshake_idle);
`endif

endmodule
