module tb_access_link #(
    parameter bit RAW_REQUESTER_RESET = 1'b0,
    parameter bit PAYLOAD_HELD        = 1'b1
);

  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned STEPS = 200000;
  localparam int unsigned EPOCH = 3000;
  localparam int unsigned WATCHDOG_STEPS = 2 * STEPS;

  int unsigned track_after = 100;
  int unsigned step = 0;
  int unsigned requester_rate = 1;
  int unsigned engine_rate = 1;
  int unsigned reset_rate = 400;
  int unsigned errors = 0;
  int unsigned trace_from = 0;
  int unsigned trace_to = 0;
  bit          requester_resets = 1'b1;
  bit          engine_resets = 1'b1;
  bit          soft_resets = 1'b0;
  bit          slow_requester = 1'b0;

  logic        step_clk = 1'b0;
  logic        requester_tick;
  logic        engine_tick;
  logic        requester_rst_in_n;
  logic        bist_rst_in_n;
  logic        soft_reset_in;
  logic        start;
  access_req_t start_fields;
  logic        track;
  logic        abandon;
  logic        engine_stall;
  logic        engine_refuse;

  clb_formal_access #(
      .RAW_REQUESTER_RESET(RAW_REQUESTER_RESET),
      .PAYLOAD_HELD       (PAYLOAD_HELD),
      .FREE_BITS          (4),
      .MAX_HALF_PERIOD    (24),
      .PROGRESS_LIMIT     (4000)
  ) u_harness (
      .step_clk              (step_clk),
      .requester_tick        (requester_tick),
      .engine_tick           (engine_tick),
      .requester_rst_in_n_pin(requester_rst_in_n),
      .bist_rst_in_n_pin     (bist_rst_in_n),
      .soft_reset_in_pin     (soft_reset_in),
      .start_pin             (start),
      .start_fields_pin      (start_fields),
      .track_pin             (track),
      .abandon_pin           (abandon),
      .engine_stall_pin      (engine_stall),
      .engine_refuse_pin     (engine_refuse)
  );

  // serve toggle agreement
  // With both sides idle and every synchronizer settled, the requester's
  // expected toggle must equal the responder's serve toggle.
  logic quiet;

  assign quiet = u_harness.requester_rst_n && u_harness.engine_rst_n && u_harness.bist_rst_n &&
      u_harness.u_requester.link_ready && !u_harness.engine_req && !u_harness.u_requester.ack_sync &&
      u_harness.u_requester.armed_sync && !u_harness.u_requester.flush_ack_sync &&
      !u_harness.u_requester.reset_flag && !u_harness.u_requester.engine_in_reset &&
      !u_harness.engine_flush_req && u_harness.engine_armed && !u_harness.engine_ack &&
      !u_harness.engine_flush_ack && !u_harness.u_responder.req_sync &&
      !u_harness.u_responder.flush_sync &&
      u_harness.u_responder.u_req_sync.stage == '0 &&
      u_harness.u_responder.u_flush_sync.stage == '0 &&
      u_harness.u_requester.u_toggle_sync.stage ==
      {2{u_harness.engine_serve_toggle}} &&
      u_harness.u_requester.toggle_sync == u_harness.engine_serve_toggle;

  always @(posedge u_harness.requester_clk) begin
    if (quiet && u_harness.u_requester.expected_toggle != u_harness.engine_serve_toggle) begin
      errors++;
      if (errors < 5) $display("ERROR: serve toggle out of step at step %0d", step);
    end
  end

  // bits of the flush synchronizer seen out of step
  int unsigned armed_behind_count = 0;

  always @(posedge u_harness.requester_clk) begin
    if (u_harness.armed_behind_flag) armed_behind_count++;
  end

  // access scoreboard
  // Each take carries its own id in the low write data bits, which the
  // serving stub echoes as read data.
  localparam int unsigned ID_WIDTH = 4;
  localparam int unsigned HISTORY = 256;

  typedef logic [ID_WIDTH-1:0] id_t;

  id_t         next_id = 1;
  int unsigned take_count = 0;
  int unsigned dropped_upto = 0;
  int unsigned closed_upto = 0;
  bit          close_pending = 1'b0;
  access_req_t taken_payload        [HISTORY];
  int unsigned served_count         [HISTORY];
  bit          failed_before        [HISTORY];
  int unsigned settle_edges = 0;
  access_req_t last_payload;

  function automatic bit same_payload(access_req_t a, access_req_t b);
    return a.write == b.write && a.addr[3:0] == b.addr[3:0] && a.wstrb == b.wstrb &&
        a.wdata[ID_WIDTH-1:0] == b.wdata[ID_WIDTH-1:0];
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors < 20) $display("ERROR: %s at step %0d", what, step);
  endfunction

  always @(posedge u_harness.requester_clk or negedge u_harness.requester_rst_n) begin
    if (!u_harness.requester_rst_n) begin
      dropped_upto  = take_count;
      close_pending = 1'b1;
    end else begin
      if (close_pending && u_harness.u_requester.link_state == 2'd3 &&
          u_harness.u_requester.link_next == 2'd0) begin
        closed_upto   = dropped_upto;
        close_pending = 1'b0;
      end

      if (u_harness.done) begin
        if (u_harness.u_requester.failed) begin
          failed_before[take_count%HISTORY] = 1'b1;
        end else begin
          if (u_harness.done_rsp.rdata[ID_WIDTH-1:0] != taken_payload[take_count%HISTORY].wdata[ID_WIDTH-1:0])
            fail($sformatf(
                 "access %0d completed with the response of id %0d",
                 take_count,
                 u_harness.done_rsp.rdata[ID_WIDTH-1:0]
                 ));
          if (served_count[take_count%HISTORY] != 1)
            fail($sformatf(
                 "access %0d completed after %0d executions",
                 take_count,
                 served_count[take_count%HISTORY]
                 ));
        end
      end

      if (u_harness.u_requester.take) begin
        take_count++;
        taken_payload[take_count%HISTORY] = u_harness.u_requester.start_payload;
        served_count[take_count%HISTORY] = 0;
        failed_before[take_count%HISTORY] = 1'b0;
        next_id = next_id == id_t'('1) ? id_t'(1) : next_id + 1'b1;
      end
    end
  end

  // The engine samples the payload directly, so it must have been stable for
  // two engine edges, as long as the request synchronizer takes.
  always @(posedge u_harness.bist_clk) begin
    if (u_harness.engine_payload !== last_payload) begin
      settle_edges = 0;
    end else if (settle_edges < 2) begin
      settle_edges++;
    end
    last_payload = u_harness.engine_payload;

    if (u_harness.serve) begin
      int match;
      match = -1;
      for (int back = 0; back < 15 && back < take_count; back++) begin
        if (same_payload(
                taken_payload[(take_count-back)%HISTORY], u_harness.valid_payload
            ) && match < 0) begin
          match = take_count - back;
        end
      end
      if (settle_edges < 2) fail("payload served before it settled");
      if (match < 0) begin
        fail("served a payload that no recent access carried");
      end else begin
        if (match <= closed_upto)
          fail($sformatf("access %0d served after its requester's flush closed", match));
        if (served_count[match%HISTORY] != 0) fail($sformatf("access %0d served twice", match));
        if (failed_before[match%HISTORY])
          fail($sformatf("access %0d served after it ended with an error", match));
        served_count[match%HISTORY]++;
      end
    end
  end

  // clock periods
  // A steady epoch gives each clock a fixed chance to toggle in every clock
  // step. A varying epoch draws a new half period for each clock at each of
  // its own edges, mostly short and one in eight long (6 to 16 clock steps),
  // as a clock that stalls now and then gives. Only these often give a long
  // requester cycle just ahead of short ones, which a request issued on an
  // armed bit from before the flush needs to reach the responder before it
  // arms again.
  localparam int unsigned LONG_ODDS = 8;
  localparam int unsigned LONG_HALF_MIN = 6;
  localparam int unsigned LONG_HALF_MAX = 16;
  localparam int unsigned SHORT_HALF_MAX = 3;

  bit          varying = 1'b0;
  int unsigned epochs = 0;
  int unsigned varying_epochs = 0;
  int unsigned requester_short = 1;
  int unsigned engine_short = 1;
  int unsigned requester_half = 1;
  int unsigned engine_half = 1;
  logic        requester_clk_seen = 1'b0;
  logic        engine_clk_seen = 1'b0;

  function automatic int unsigned draw_half_period(int unsigned short_max);
    if ($urandom % LONG_ODDS == 0)
      return LONG_HALF_MIN + $urandom % (LONG_HALF_MAX - LONG_HALF_MIN + 1);
    return 1 + $urandom % short_max;
  endfunction

  function automatic void start_epoch();
    epochs++;
    varying = 1'b0;
    if (slow_requester) begin
      engine_rate    = 1 << ($urandom % 3);
      requester_rate = engine_rate << (1 + $urandom % 3);
    end else if ($urandom % 3 == 0) begin
      requester_rate = 1 << ($urandom % 5);
      engine_rate    = 1 << ($urandom % 5);
    end else begin
      varying = 1'b1;
      varying_epochs++;
      requester_short = 1 + $urandom % SHORT_HALF_MAX;
      engine_short    = 1 + $urandom % SHORT_HALF_MAX;
    end
  endfunction

  // random stimulus
  always @(negedge step_clk) begin
    if (step % EPOCH == 0) start_epoch();

    if (varying) begin
      if (u_harness.requester_clk !== requester_clk_seen)
        requester_half = draw_half_period(requester_short);
      if (u_harness.bist_clk !== engine_clk_seen) engine_half = draw_half_period(engine_short);
      requester_tick <= int'(u_harness.requester_hold) >= requester_half - 1;
      engine_tick    <= int'(u_harness.engine_hold) >= engine_half - 1;
    end else begin
      requester_tick <= ($urandom % requester_rate) == 0;
      engine_tick    <= ($urandom % engine_rate) == 0;
    end
    requester_clk_seen = u_harness.requester_clk;
    engine_clk_seen    = u_harness.bist_clk;

    requester_rst_in_n               <= !requester_resets || ($urandom % reset_rate) != 0;
    bist_rst_in_n                    <= !engine_resets || ($urandom % reset_rate) != 0;
    soft_reset_in                    <= soft_resets && ($urandom % reset_rate) == 0;
    start                            <= ($urandom % 2) == 0;
    start_fields                     <= {$urandom, $urandom};
    start_fields.wdata[ID_WIDTH-1:0] <= next_id;
    track                            <= step > track_after && ($urandom % 16) == 0;
    abandon                          <= ($urandom % 256) == 0;
    engine_stall                     <= 1'($urandom);
    engine_refuse                    <= ($urandom % 8) == 0;
    step++;
  end

  // step clock and watchdog
  always #5 step_clk = !step_clk;

  int unsigned step_cycles = 0;

  always @(posedge step_clk) begin
    step_cycles++;
    if (step_cycles == WATCHDOG_STEPS)
      $fatal(
          1,
          "TEST FAILED access_link: watchdog after %0d step cycles, %s",
          step_cycles,
          sim_errors_summary(
              errors
          )
      );
  end

  // verdict
  initial begin
    if (sim_errors_watch() == 0) $fatal(1, "TEST FAILED access_link: no assertion is watched");
    void'($value$plusargs("track_after=%d", track_after));
    void'($value$plusargs("reset_rate=%d", reset_rate));
    void'($value$plusargs("trace_from=%d", trace_from));
    void'($value$plusargs("trace_to=%d", trace_to));
    if ($test$plusargs("no_requester_reset")) requester_resets = 1'b0;
    if ($test$plusargs("no_engine_reset")) engine_resets = 1'b0;
    if ($test$plusargs("slow_requester")) slow_requester = 1'b1;
    soft_resets = RAW_REQUESTER_RESET && requester_resets;

    wait (step == STEPS);
    $display("tracked access taken %0d, executions %0d, reset seen %0d", u_harness.tracked_taken,
             u_harness.executions, u_harness.any_reset_seen);
    $display("accesses taken %0d, armed seen behind the flush flag %0d", take_count,
             armed_behind_count);
    $display("epochs %0d, %0d of them with periods drawn at every edge", epochs, varying_epochs);
    if (errors + sim_errors_seen() != 0)
      $fatal(1, "TEST FAILED access_link: %s", sim_errors_summary(errors));
    $display("TEST PASSED access_link");
    $finish;
  end

  // trace window
  always @(posedge step_clk) begin
    if (step >= trace_from && step < trace_to) begin
      $display(
          "%0d rc%b bc%b rrst%b erst%b flag%b | link%0d F%b R%b pend%b take%b done%b err%b exp%b | ack_s%b arm_s%b fa_s%b tog_s%b eir%b | req_s%b fl_s%b seen%b FA%b arm%b ack%b val%b serve%b tog%b wd%h",
          step, u_harness.requester_clk, u_harness.bist_clk, u_harness.requester_rst_n,
          u_harness.engine_rst_n, u_harness.u_requester.reset_flag,
          u_harness.u_requester.link_state, u_harness.engine_flush_req, u_harness.engine_req,
          u_harness.pending, u_harness.take, u_harness.done, u_harness.done_rsp.error,
          u_harness.u_requester.expected_toggle, u_harness.u_requester.ack_sync,
          u_harness.u_requester.armed_sync, u_harness.u_requester.flush_ack_sync,
          u_harness.u_requester.toggle_sync, u_harness.engine_in_reset,
          u_harness.u_responder.req_sync, u_harness.u_responder.flush_sync,
          u_harness.u_responder.flush_seen, u_harness.engine_flush_ack, u_harness.engine_armed,
          u_harness.engine_ack, u_harness.valid, u_harness.serve, u_harness.engine_serve_toggle,
          u_harness.engine_payload.wdata[3:0]);
    end
  end

endmodule
