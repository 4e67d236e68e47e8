module clb_access_requester
  import clb_pkg::*;
#(
    // set where the source holds start_payload stable until the access ends
    parameter bit PAYLOAD_HELD = 1'b0
) (
    input  logic        clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        bist_rst_n,
    input  logic        start,
    input  access_req_t start_payload,
    input  logic        abandon,
    output logic        pending,
    output logic        engine_in_reset,
    output logic        done,
    output access_rsp_t done_rsp,
    output logic        engine_req,
    output access_req_t engine_payload,
    output logic        engine_flush_req,
    input  logic        engine_ack,
    input  logic        engine_armed,
    input  logic        engine_flush_ack,
    input  logic        engine_toggle,
    input  access_rsp_t engine_rsp
);

  typedef enum logic [1:0] {
    LINK_READY,
    LINK_RECOVER,
    LINK_FLUSH,
    LINK_RELEASE
  } link_e;

  typedef enum logic [1:0] {
    OWNER_NONE,
    OWNER_ACCESS,
    OWNER_ABANDONED
  } owner_e;

  localparam logic [1:0] AGE_LATE = 2'd3;

  // synchronizers
  // The acknowledge synchronizer resets to busy. None of them is trusted
  // until a flush has closed after this side's reset.
  logic ack_sync;
  logic armed_sync;
  logic flush_ack_sync;
  logic toggle_sync;
  logic reset_flag;

  clb_sync #(
      .RESET_VALUE(1'b1)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (engine_ack),
      .q    (ack_sync)
  );

  // The engine clears armed before the flush acknowledge, and armed is read
  // only from the cycle after the flush is seen closed, which covers the one
  // cycle by which the two bits can arrive apart. The acknowledge resets to
  // set, which a reset of this side makes true by raising the flush request.
  clb_sync #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_flush_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    ({engine_flush_ack, engine_armed}),
      .q    ({flush_ack_sync, armed_sync})
  );

  clb_sync u_toggle_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (engine_toggle),
      .q    (toggle_sync)
  );

  clb_sync #(
      .RESET_VALUE(1'b1)
  ) u_reset_flag_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (reset_flag),
      .q    (engine_in_reset)
  );

  // link state
  // A flush follows every reset of this side and every engine reset seen
  // through the flag. The flag is cleared while the request is low and the
  // flush request is about to rise, so an engine reset before that edge is
  // covered by the flush and one after it sets the flag again.
  link_e link_state;
  link_e link_next;
  logic  link_ready;

  always_comb begin
    link_next = link_state;
    unique case (link_state)
      LINK_READY: begin
        if (engine_in_reset && !engine_req && !ack_sync) begin
          link_next = LINK_RECOVER;
        end
      end
      LINK_RECOVER: begin
        if (!engine_in_reset) begin
          link_next = LINK_FLUSH;
        end
      end
      LINK_FLUSH: begin
        if (flush_ack_sync) begin
          link_next = LINK_RELEASE;
        end
      end
      LINK_RELEASE: begin
        if (!flush_ack_sync) begin
          link_next = LINK_READY;
        end
      end
      default: link_next = LINK_FLUSH;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state       <= LINK_FLUSH;
      engine_flush_req <= 1'b1;
    end else begin
      link_state       <= link_next;
      engine_flush_req <= link_next == LINK_FLUSH;
    end
  end

  assign link_ready = link_state == LINK_READY;

  // engine reset flag
  // The one flop on this side that bist_rst_n reaches. It is set however
  // short the pulse and is read only through its synchronizer.
  always_ff @(posedge clk or negedge bist_rst_n) begin
    if (!bist_rst_n) begin
      reset_flag <= 1'b1;
    end else if (link_state == LINK_RECOVER) begin
      reset_flag <= 1'b0;
    end
  end

  // handshake control
  owner_e            owner;
  logic              take;
  logic              issued;
  logic              queued;
  logic              complete;
  logic              cut;
  logic              can_issue;
  logic              issue_access;
  logic        [1:0] access_age;
  logic              expected_toggle;
  logic              orphan;
  logic              orphan_late;
  logic              resolve;
  logic              in_reset_q;
  logic              late_reset;
  logic              failed;
  access_req_t       next_payload;

  assign take = start && !pending;
  assign issued = engine_req && owner == OWNER_ACCESS;
  assign queued = pending && !issued;

  // An acknowledge seen no later than the reset flag completes the access with
  // its response. Without it the flag cuts the request.
  assign complete = engine_req && ack_sync;
  assign cut = engine_req && engine_in_reset && !ack_sync;
  assign can_issue = link_ready && !engine_in_reset && !engine_req && !ack_sync && armed_sync;
  assign issue_access = can_issue && (queued || take) && !abandon;

  // engine reset during an access
  // A flag that rises later than the flag of a reset from before the take can
  // arrive ends the access with an error. A request it cuts is resolved once
  // the engine is in reset, where its serve toggle is stable: a served one also
  // ends with an error. Any other may have been issued to an engine already in
  // reset, was never served, and is issued again after the flush.
  assign late_reset = engine_in_reset && !in_reset_q && access_age == AGE_LATE;
  assign resolve = orphan && link_state == LINK_RECOVER;
  assign failed = (resolve && (toggle_sync != expected_toggle || orphan_late)) ||
      (queued && !orphan && late_reset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      engine_req      <= 1'b0;
      owner           <= OWNER_NONE;
      pending         <= 1'b0;
      access_age      <= '0;
      expected_toggle <= 1'b0;
      orphan          <= 1'b0;
      orphan_late     <= 1'b0;
      in_reset_q      <= 1'b1;
    end else begin
      in_reset_q <= engine_in_reset;

      if (complete || cut) begin
        engine_req <= 1'b0;
        owner      <= OWNER_NONE;
      end else if (issue_access) begin
        engine_req <= 1'b1;
        owner      <= OWNER_ACCESS;
      end else if (issued && abandon) begin
        owner <= OWNER_ABANDONED;
      end

      if (take) begin
        access_age <= '0;
      end else if (pending && access_age != AGE_LATE) begin
        access_age <= access_age + 1'b1;
      end

      // the flush clears the engine's toggle
      if (complete) begin
        expected_toggle <= !expected_toggle;
      end else if (link_state == LINK_RECOVER && link_next == LINK_FLUSH) begin
        expected_toggle <= 1'b0;
      end

      if (done || abandon) begin
        pending <= 1'b0;
      end else if (take) begin
        pending <= 1'b1;
      end

      if (done || abandon || resolve) begin
        orphan <= 1'b0;
      end else if (cut && issued) begin
        orphan      <= 1'b1;
        orphan_late <= late_reset;
      end
    end
  end

  // completion
  always_comb begin
    done     = 1'b0;
    done_rsp = engine_rsp;
    if (failed) begin
      done     = 1'b1;
      done_rsp = '{error: 1'b1, rdata: '0};
    end else if (complete && owner == OWNER_ACCESS) begin
      done = 1'b1;
    end
  end

  // payload holding flops
  // No reset clears them and they load only in the cycle the request rises,
  // so a request still in the engine's synchronizer after a reset of this
  // side is never served with a new or reset payload.
  if (PAYLOAD_HELD) begin : g_held_payload
    assign next_payload = start_payload;
  end else begin : g_update_stage
    access_req_t update_payload;

    always_ff @(posedge clk) begin
      if (take) begin
        update_payload <= start_payload;
      end
    end

    assign next_payload = take ? start_payload : update_payload;
  end

  always_ff @(posedge clk) begin
    if (issue_access) begin
      engine_payload <= next_payload;
    end
  end

`ifndef SYNTHESIS
  logic drop_allowed;
  logic payload_released;

  assign drop_allowed = ack_sync || engine_in_reset;
  assign payload_released = complete || (link_state == LINK_FLUSH && flush_ack_sync);

  // held from the cycle after the load, and deliberately not disabled by
  // this side's reset
  property p_payload_held;
    @(posedge clk) issue_access ##1 1'b1 |=> $stable(
        engine_payload
    ) until payload_released;
  endproperty

  a_payload_held :
  assert property (p_payload_held)
  else $error("payload changed before its acknowledge or flush acknowledge");

  a_response_stable :
  assert property (@(posedge clk) disable iff (!rst_n) link_ready && ack_sync |=> $stable(
      engine_rsp
  ))
  else $error("response changed under the synchronized acknowledge");

  a_request_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) engine_req |-> link_ready)
  else $error("request high outside the ready link state");

  a_issue_on_idle_ack :
  assert property (@(posedge clk) disable iff (!rst_n) !engine_req && !can_issue |=> !engine_req)
  else $error("request raised before the previous handshake returned to zero");

  a_drop_after_ack :
  assert property (@(posedge clk) disable iff (!rst_n) engine_req && !drop_allowed |=> engine_req)
  else $error("request dropped without acknowledge or reset");

  a_done_needs_access :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> pending)
  else $error("done without an access");

  a_owner_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) (owner != OWNER_NONE) == engine_req)
  else $error("request owner out of step with the request");
`endif

endmodule
