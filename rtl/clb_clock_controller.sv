module clb_clock_controller
  import clb_pkg::*;
#(
    parameter int unsigned WATCHDOG_TICKS = CLOCK_WATCHDOG_TICKS
) (
    input  logic                         bist_clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         engine_rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         bist_rst_n,
    input  logic                         watchdog_tick,
    input  logic                         func_clk,
    output logic                         dom_clk,
    input  logic                         test_mode,
    input  logic                         shift_en,
    input  logic                         capture_req,
    input  logic [PULSE_FIELD_WIDTH-1:0] pulse_count,
    output logic                         test_ack,
    output logic                         mode_open,
    output logic                         capture_done,
    output logic                         fast_idle,
    output logic                         fault_set,
    output logic                         done_fault
);

  // A watchdog holds the ticks seen before the current cycle, a tick in its start cycle
  // included, so it expires on a tick that finds WATCHDOG_TICKS - 1 already counted.
  localparam int unsigned WATCHDOG_WIDTH = $clog2(WATCHDOG_TICKS);
  localparam logic [WATCHDOG_WIDTH-1:0] WATCHDOG_LAST = WATCHDOG_WIDTH'(WATCHDOG_TICKS - 1);

  typedef enum logic [2:0] {
    FAST_FUNCTIONAL = 3'd0,
    FAST_STOPPING   = 3'd1,
    FAST_TEST       = 3'd2,
    FAST_PULSE      = 3'd3,
    FAST_DONE       = 3'd4
  } fast_state_e;

  // slow side levels
  logic                                mode_request_q;
  logic                                mode_left;
  logic                                test_ack_q;
  logic                                slow_open_q;
  logic                                slow_idle_q;
  logic                                capture_launch_q;
  logic        [PULSE_FIELD_WIDTH-1:0] pulse_count_q;
  logic                                done_fault_q;
  logic                                capture_closed;
  logic                                slow_gate_enable;

  // fast side levels
  logic                                fast_rst_n;
  fast_state_e                         fast_state_q;
  fast_state_e                         fast_state_next;
  logic        [PULSE_FIELD_WIDTH-1:0] pulses_left_q;
  logic        [PULSE_FIELD_WIDTH-1:0] pulses_left_next;
  logic                                fast_enable_q;
  logic                                fast_ack_q;
  logic                                fast_idle_q;
  logic                                fast_done_q;

  // crossings
  logic                                mode_request_sync;
  logic                                slow_idle_sync;
  logic                                capture_sync;
  logic                                ack_sync;
  logic                                fast_idle_sync;
  logic                                done_sync;

  // done as the engine sees it
  logic                                done_held_q;
  logic                                done_seen;

  clb_reset_sync u_fast_reset_sync (
      .clk      (func_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(fast_rst_n)
  );

  clb_sync #(
      .WIDTH      (3),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_to_fast_sync (
      .clk  (func_clk),
      .rst_n(fast_rst_n),
      .d    ({mode_request_q, slow_idle_q, capture_launch_q}),
      .q    ({mode_request_sync, slow_idle_sync, capture_sync})
  );

  clb_sync #(
      .WIDTH      (3),
      .STAGES     (2),
      .RESET_VALUE('0)
  ) u_to_slow_sync (
      .clk  (bist_clk),
      .rst_n(engine_rst_n),
      .d    ({fast_ack_q, fast_idle_q, fast_done_q}),
      .q    ({ack_sync, fast_idle_sync, done_sync})
  );

  // fast side state
  always_comb begin
    fast_state_next  = fast_state_q;
    pulses_left_next = pulses_left_q;
    case (fast_state_q)
      FAST_FUNCTIONAL: begin
        if (mode_request_sync) fast_state_next = FAST_STOPPING;
      end
      // A request still seen from the previous test mode is never served, so test mode is
      // acknowledged only once the request reads low.
      FAST_STOPPING: begin
        if (!capture_sync) fast_state_next = FAST_TEST;
      end
      FAST_TEST: begin
        if (!mode_request_sync) begin
          if (slow_idle_sync) fast_state_next = FAST_FUNCTIONAL;
        end else if (capture_sync) begin
          fast_state_next  = FAST_PULSE;
          // held with the launch, so read without a synchronizer
          pulses_left_next = pulse_count_q;
        end
      end
      FAST_PULSE: begin
        if (pulses_left_q == '0) fast_state_next = FAST_DONE;
        else pulses_left_next = pulses_left_q - 1'b1;
      end
      FAST_DONE: begin
        if (!capture_sync) fast_state_next = FAST_TEST;
      end
      default: fast_state_next = FAST_FUNCTIONAL;
    endcase
  end

  // the enable resets to its functional value, so an engine reset in functional mode moves nothing
  always_ff @(posedge func_clk or negedge fast_rst_n) begin
    if (!fast_rst_n) begin
      fast_state_q  <= FAST_FUNCTIONAL;
      pulses_left_q <= '0;
      fast_enable_q <= 1'b1;
      fast_ack_q    <= 1'b0;
      fast_idle_q   <= 1'b0;
      fast_done_q   <= 1'b0;
    end else begin
      fast_state_q <= fast_state_next;
      pulses_left_q <= pulses_left_next;
      fast_enable_q <= (fast_state_next == FAST_FUNCTIONAL) || (fast_state_next == FAST_PULSE);
      fast_ack_q    <= (fast_state_next == FAST_TEST) || (fast_state_next == FAST_PULSE) ||
          (fast_state_next == FAST_DONE);
      fast_idle_q <= fast_state_next == FAST_TEST;
      fast_done_q <= fast_state_next == FAST_DONE;
    end
  end

  // test mode request
  // The request follows test_mode only once the acknowledge has caught up with it, so a
  // quick toggle of test_mode never meets a stale acknowledge.
  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) mode_request_q <= 1'b0;
    else if (mode_request_q == ack_sync) mode_request_q <= test_mode;
  end

  assign mode_left = !mode_request_q && !ack_sync;

  // slow gate
  assign capture_closed = !capture_launch_q && !done_fault_q;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      test_ack_q  <= 1'b0;
      slow_open_q <= 1'b0;
      slow_idle_q <= 1'b0;
    end else begin
      test_ack_q  <= test_mode && mode_request_q && ack_sync;
      slow_open_q <= test_mode && test_ack_q && fast_idle_sync && capture_closed;
      slow_idle_q <= !mode_request_q && !slow_open_q;
    end
  end

  assign slow_gate_enable = shift_en && slow_open_q;

  // capture launch
  // The launch is held until done has been seen, so a request that the engine withdraws early
  // still completes on the fast side before the slow gate may open again. Only a fast side
  // back in functional mode drops it unserved.
  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) capture_launch_q <= 1'b0;
    else if (mode_left) capture_launch_q <= 1'b0;
    else if (capture_launch_q) capture_launch_q <= capture_req || !done_sync;
    else capture_launch_q <= capture_req && !done_sync && test_ack_q;
  end

  // launch pulse count
  // The copy follows PULSE_CFG while no launch is held and freezes as the launch rises, because
  // a write after a capture fault has released BUSY must not reach a request still held.
  always_ff @(posedge bist_clk) begin
    if (!capture_launch_q) pulse_count_q <= pulse_count;
  end

  // test mode watchdog
  logic                      test_mode_q;
  logic                      mode_pending;
  logic                      mode_restart;
  logic                      mode_expired;
  logic                      mode_fault_q;
  logic [WATCHDOG_WIDTH-1:0] mode_count_q;

  assign mode_pending = (mode_request_q != test_mode) || (ack_sync != mode_request_q);
  assign mode_restart = !mode_pending || (test_mode != test_mode_q);
  assign mode_expired = !mode_restart && !mode_fault_q && watchdog_tick &&
      (mode_count_q == WATCHDOG_LAST);

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      test_mode_q  <= 1'b0;
      mode_count_q <= '0;
      mode_fault_q <= 1'b0;
    end else begin
      test_mode_q <= test_mode;
      if (mode_restart) mode_count_q <= WATCHDOG_WIDTH'(watchdog_tick);
      else if (watchdog_tick && mode_count_q != WATCHDOG_LAST) mode_count_q <= mode_count_q + 1'b1;
      if (mode_restart) mode_fault_q <= 1'b0;
      else if (mode_expired) mode_fault_q <= 1'b1;
    end
  end

  // done report
  // Done and idle change at one func_clk edge but cross a cycle apart in either order, and the
  // slow gate opens on idle, so done is reported until idle has also been seen. A fast side
  // seen to leave test mode ends the hold too, because on its way to functional mode it can
  // show idle for too short a time to be seen.
  assign done_seen = done_sync || (done_held_q && !fast_idle_sync && ack_sync);

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) done_held_q <= 1'b0;
    else done_held_q <= done_seen;
  end

  // capture watchdog
  // The rise and the fall of done are each timed from their own request edge.
  logic                      capture_req_q;
  logic                      capture_pending;
  logic                      capture_restart;
  logic                      capture_expired;
  logic                      fault_cleared;
  logic [WATCHDOG_WIDTH-1:0] capture_count_q;

  assign capture_pending = !done_fault_q &&
      (capture_req ? !done_seen : capture_launch_q || done_seen);
  assign capture_restart = !capture_pending || (capture_req != capture_req_q);
  assign capture_expired = !capture_restart && watchdog_tick && (capture_count_q == WATCHDOG_LAST);

  // A fast side that stopped before answering still shows its old idle level, so the fault also
  // waits for the launch, which is held until done has been seen.
  assign fault_cleared = (!capture_launch_q && !done_sync && fast_idle_sync) ||
      (!test_mode && mode_left);

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      capture_req_q   <= 1'b0;
      capture_count_q <= '0;
      done_fault_q    <= 1'b0;
    end else begin
      capture_req_q <= capture_req;
      if (capture_restart) capture_count_q <= WATCHDOG_WIDTH'(watchdog_tick);
      else if (watchdog_tick && capture_count_q != WATCHDOG_LAST)
        capture_count_q <= capture_count_q + 1'b1;
      if (capture_expired) done_fault_q <= 1'b1;
      else if (fault_cleared) done_fault_q <= 1'b0;
    end
  end

  // fault report
  logic fault_set_q;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) fault_set_q <= 1'b0;
    else fault_set_q <= mode_expired || capture_expired;
  end

  // outputs
  assign test_ack     = test_mode && test_ack_q && !done_fault_q;
  assign mode_open    = mode_pending && (!mode_fault_q || test_mode != test_mode_q);
  assign capture_done = done_seen;
  assign fast_idle    = fast_idle_sync;
  assign fault_set    = fault_set_q;
  assign done_fault   = done_fault_q;

  // gates
  logic fast_clk;
  logic slow_clk;

  clb_clock_gate u_fast_gate (
      .clk      (func_clk),
      .enable   (fast_enable_q),
      .clk_gated(fast_clk)
  );

  clb_clock_gate u_slow_gate (
      .clk      (bist_clk),
      .enable   (slow_gate_enable),
      .clk_gated(slow_clk)
  );

  clb_clock_or u_clock_or (
      .clk_a  (fast_clk),
      .clk_b  (slow_clk),
      .clk_out(dom_clk)
  );

`ifndef SYNTHESIS
  // enables as held by the gate latches
  logic fast_enable_latched;
  logic slow_enable_latched;

  always_latch begin
    if (!func_clk) fast_enable_latched = fast_enable_q;
  end

  always_latch begin
    if (!bist_clk) slow_enable_latched = slow_gate_enable;
  end

  // break before make
  gates_exclusive_fast :
  assert property (@(posedge func_clk) disable iff (!engine_rst_n)
      !(fast_enable_latched && slow_enable_latched));

  gates_exclusive_slow :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      !(fast_enable_latched && slow_enable_latched));

  ack_after_gate_shut :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n) $rose(
      fast_ack_q
  ) |-> !fast_enable_q && $past(
      !fast_enable_q
  ));

  idle_gate_shut :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n)
      fast_idle_q |-> !fast_enable_q && !fast_done_q && fast_ack_q);

  // capture pulses
  logic capture_start;
  assign capture_start = (fast_state_q == FAST_TEST) && (fast_state_next == FAST_PULSE);

  for (genvar n = 0; n < MAX_PULSES; n++) begin : g_pulse_check
    pulse_run :
    assert property (@(posedge func_clk) disable iff (!fast_rst_n)
        capture_start && (pulse_count_q == n) |=>
        fast_enable_q [* n + 1] ##1 (!fast_enable_q && fast_done_q));
  end

  done_after_pulses :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n) $rose(
      fast_done_q
  ) |-> $past(
      fast_enable_q
  ) && !fast_enable_q);

  done_falls_after_request :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n) $fell(
      fast_done_q
  ) |-> $past(
      !capture_sync
  ));

  // a launch is served at most once and only while the slow side still holds it
  pulse_on_launch :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n || !engine_rst_n)
      capture_start |-> capture_launch_q);

  ack_without_request :
  assert property (@(posedge func_clk) disable iff (!fast_rst_n) $rose(
      fast_ack_q
  ) |-> $past(
      !capture_sync
  ));

  request_four_phase :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) mode_request_q != $past(
      mode_request_q
  ) |-> $past(
      mode_request_q == ack_sync
  ));

  request_after_done_low :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) $rose(
      capture_req
  ) |-> !capture_done);

  // the engine waits for a cleared fault, so a late answer to a withdrawn request is never
  // taken for the next one
  request_after_fault_cleared :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) $rose(
      capture_req
  ) |-> !done_fault_q && !capture_launch_q);

  request_without_shift :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) capture_req |-> !shift_en);

  launch_held_until_done :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      capture_launch_q && !done_sync && !mode_left |=> capture_launch_q);

  count_loaded_with_launch :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) $rose(
      capture_launch_q
  ) |-> pulse_count_q == $past(
      pulse_count
  ));

  count_held_with_launch :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) capture_launch_q |=> $stable(
      pulse_count_q
  ));

  launch_dropped_when_left :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) mode_left |=> !capture_launch_q);

  // slow gate
  slow_open_on_shift :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      slow_gate_enable |-> shift_en && test_ack_q && !capture_launch_q && !done_fault_q);

  // The acknowledge is registered once more, as the engine registers it for TEST_ACTIVE. A
  // request withdrawn before done is still held, which only a testbench does, so the check
  // also waits for the launch to drop.
  logic acknowledged_q;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) acknowledged_q <= 1'b0;
    else acknowledged_q <= test_ack;
  end

  shift_opens_slow_gate :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      shift_en && test_mode && acknowledged_q && !capture_req && !capture_done && !done_fault &&
      !capture_launch_q |-> slow_gate_enable);

  fault_holds_ack :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) done_fault_q |-> !test_ack);

  fault_single_pulse :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) fault_set_q |=> !fault_set_q);

  tick_single :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) watchdog_tick |=> !watchdog_tick);

  mode_open_on_change :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n) test_mode != $past(
      test_mode
  ) && test_mode != ack_sync |-> mode_open);

  // request without done
  localparam int unsigned REQUEST_LIMIT = WATCHDOG_TICKS * CLOCK_WATCHDOG_TICK_CYCLES + 4;
  localparam int unsigned REQUEST_AGE_WIDTH = $clog2(REQUEST_LIMIT + 2);

  logic [REQUEST_AGE_WIDTH-1:0] request_age_q;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) request_age_q <= '0;
    else if (!capture_req || capture_done) request_age_q <= '0;
    else if (request_age_q != '1) request_age_q <= request_age_q + 1'b1;
  end

  request_bounded :
  assert property (@(posedge bist_clk) disable iff (!engine_rst_n)
      request_age_q <= REQUEST_AGE_WIDTH'(REQUEST_LIMIT));
`endif

endmodule
