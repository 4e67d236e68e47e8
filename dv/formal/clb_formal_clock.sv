module clb_formal_clock
  import clb_pkg::*;
#(
    parameter int unsigned MAX_HALF_PERIOD = 3,
    parameter int unsigned TICK_CYCLES = 4,
    parameter int unsigned WATCHDOG_TICKS = 4
) (
    (* gclk *)
    input logic                         step_clk,
    input logic                         func_tick,
    input logic                         func_stop_pin,
    input logic                         engine_tick,
    input logic                         bist_rst_in_n_pin,
    input logic                         test_mode_pin,
    input logic                         shift_en_pin,
    input logic                         capture_req_pin,
    input logic [PULSE_FIELD_WIDTH-1:0] pulse_count_pin
);

  localparam int unsigned HOLD_WIDTH = $clog2(MAX_HALF_PERIOD + 1);

  // two-phase stepping
  // Clocks toggle only in even steps and the reset changes only in odd steps.
  logic phase = 1'b0;
  logic bist_rst_in_n;

  always_ff @(posedge step_clk) begin
    phase <= !phase;
    if (!phase) begin
      bist_rst_in_n <= bist_rst_in_n_pin;
    end
  end

  // clocks and reset
  logic                  first_step = 1'b1;
  logic                  func_clk = 1'b0;
  logic                  bist_clk = 1'b0;
  logic [HOLD_WIDTH-1:0] func_hold = '0;
  logic [HOLD_WIDTH-1:0] engine_hold = '0;
  logic                  func_toggle;
  logic                  engine_toggle;

  // func_clk may also stop for any time, so that the watchdogs fire
  assign func_toggle = phase && !func_stop_pin &&
      (func_tick || func_hold == HOLD_WIDTH'(MAX_HALF_PERIOD - 1));
  assign engine_toggle = phase && (engine_tick || engine_hold == HOLD_WIDTH'(MAX_HALF_PERIOD - 1));

  always_ff @(posedge step_clk) begin
    first_step <= 1'b0;
    func_clk   <= func_clk ^ func_toggle;
    bist_clk   <= bist_clk ^ engine_toggle;
    if (phase && func_toggle) func_hold <= '0;
    else if (phase && func_hold != HOLD_WIDTH'(MAX_HALF_PERIOD - 1)) func_hold <= func_hold + 1'b1;
    if (phase) engine_hold <= engine_toggle ? '0 : engine_hold + 1'b1;
  end

  logic bist_rst_n;
  logic engine_rst_n;

  assign bist_rst_n = bist_rst_in_n && !first_step;

  clb_reset_sync u_engine_reset_sync (
      .clk      (bist_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(engine_rst_n)
  );

  // sequencer side
  // Registered on bist_clk like the sequencer outputs. Test mode changes
  // only while idle and while no mode change is open. A capture request
  // rises only in acknowledged test mode with done low and no fault, and is
  // held until done rises or the domain is faulted, which also closes the
  // handshake. Shifting waits until the request and done are both low again.
  // The pulse count may change at any bist_clk edge that ends a cycle without
  // a request, as a PULSE_CFG write may once a fault has released BUSY.
  logic                         test_mode;
  logic                         shift_en;
  logic                         capture_req;
  logic [PULSE_FIELD_WIDTH-1:0] pulse_count;
  logic                         capture_done;
  logic                         done_fault;
  logic                         test_ack;
  logic                         mode_open;
  logic                         request_next;
  logic                         shift_next;
  logic                         done_closed;

  logic                         idle;

  assign done_closed = !capture_done || done_fault;
  assign request_next = capture_req ? (capture_req_pin || !capture_done) && !done_fault :
      capture_req_pin && test_ack && !capture_done && !done_fault && !shift_en;
  assign shift_next = shift_en_pin && !request_next && !capture_req && done_closed;
  assign idle = !shift_en && !capture_req && done_closed && !request_next;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      test_mode   <= 1'b0;
      shift_en    <= 1'b0;
      capture_req <= 1'b0;
    end else begin
      test_mode   <= idle && !mode_open ? test_mode_pin : test_mode;
      shift_en    <= shift_next;
      capture_req <= request_next;
    end
  end

  always_ff @(posedge bist_clk) begin
    if (!capture_req) pulse_count <= pulse_count_pin;
  end

  // watchdog prescaler, shorter than in the top level
  logic watchdog_tick;

  clb_watchdog_prescaler #(
      .TICK_CYCLES(TICK_CYCLES)
  ) u_watchdog_prescaler (
      .clk  (bist_clk),
      .rst_n(engine_rst_n),
      .tick (watchdog_tick)
  );

  // clock controller
  logic dom_clk;
  logic fast_idle;
  logic fault_set;

  clb_clock_controller #(
      .WATCHDOG_TICKS(WATCHDOG_TICKS)
  ) u_controller (
      .bist_clk     (bist_clk),
      .engine_rst_n (engine_rst_n),
      .bist_rst_n   (bist_rst_n),
      .watchdog_tick(watchdog_tick),
      .func_clk     (func_clk),
      .dom_clk      (dom_clk),
      .test_mode    (test_mode),
      .shift_en     (shift_en),
      .capture_req  (capture_req),
      .pulse_count  (pulse_count),
      .test_ack     (test_ack),
      .mode_open    (mode_open),
      .capture_done (capture_done),
      .fast_idle    (fast_idle),
      .fault_set    (fault_set),
      .done_fault   (done_fault)
  );

  // gate latches
  // The slow latch may hold a stale enable for up to half a bist_clk cycle
  // after an engine reset starts, which the specification allows as a runt
  // pulse, so both checks skip that window.
  logic fast_latched;
  logic slow_latched;
  logic shift_latched;
  logic reset_window;

  assign fast_latched = u_controller.u_fast_gate.enable_latched;
  assign slow_latched = u_controller.u_slow_gate.enable_latched;

  always_latch begin
    if (!bist_clk) shift_latched = shift_en;
  end

  always_ff @(posedge step_clk or negedge bist_rst_n) begin
    if (!bist_rst_n) begin
      reset_window <= 1'b1;
    end else if (!bist_clk) begin
      reset_window <= 1'b0;
    end
  end

  // handshake ages in bist_clk cycles, 1 in the first cycle after an edge
  // A report comes in the cycle of the last tick, which the prescaler's phase places from
  // (WATCHDOG_TICKS - 1) * TICK_CYCLES to WATCHDOG_TICKS * TICK_CYCLES - 1 cycles after the
  // edge, so a fault rises at an age within the two limits below.
  localparam int unsigned WATCHDOG_CYCLES = WATCHDOG_TICKS * TICK_CYCLES;
  localparam int unsigned AGE_WIDTH = $clog2(WATCHDOG_CYCLES + 2);
  localparam logic [AGE_WIDTH-1:0] AGE_LIMIT = AGE_WIDTH'(WATCHDOG_CYCLES + 1);
  localparam logic [AGE_WIDTH-1:0] AGE_EARLIEST = AGE_WIDTH'(WATCHDOG_CYCLES - TICK_CYCLES + 1);
  localparam logic [AGE_WIDTH-1:0] AGE_LATEST = AGE_WIDTH'(WATCHDOG_CYCLES);

  logic                 test_mode_q;
  logic                 capture_req_q;
  logic [AGE_WIDTH-1:0] mode_age;
  logic [AGE_WIDTH-1:0] capture_age;
  logic                 done_fault_q;
  logic                 mode_fault_q;
  logic                 tick_q;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) begin
      test_mode_q   <= 1'b0;
      capture_req_q <= 1'b0;
      mode_age      <= AGE_LIMIT;
      capture_age   <= AGE_LIMIT;
      done_fault_q  <= 1'b0;
      mode_fault_q  <= 1'b0;
      tick_q        <= 1'b0;
    end else begin
      test_mode_q   <= test_mode;
      capture_req_q <= capture_req;
      if (test_mode != test_mode_q) mode_age <= AGE_WIDTH'(1);
      else if (mode_age != AGE_LIMIT) mode_age <= mode_age + 1'b1;
      if (capture_req != capture_req_q) capture_age <= AGE_WIDTH'(1);
      else if (capture_age != AGE_LIMIT) capture_age <= capture_age + 1'b1;
      done_fault_q <= done_fault;
      mode_fault_q <= u_controller.mode_fault_q;
      tick_q       <= watchdog_tick;
    end
  end

  // watchdog checks, each in the first cycle of a fault
  logic capture_fault_rise;
  logic mode_fault_rise;
  logic capture_overdue;

  assign capture_fault_rise = done_fault && !done_fault_q;
  assign mode_fault_rise = u_controller.mode_fault_q && !mode_fault_q;
  assign capture_overdue = capture_req && capture_req_q && !capture_done &&
      capture_age >= AGE_LATEST;

  // capture requests served
  // A request counts from the step its level rises until the fast side starts its pulses or
  // returns to functional mode, which drops it.
  localparam logic [2:0] FAST_FUNCTIONAL = 3'd0;
  localparam logic [2:0] FAST_PULSE = 3'd3;

  logic       request_unserved;
  logic       capture_req_step;
  logic [2:0] fast_state_step;
  logic       pulse_start;

  assign pulse_start = u_controller.fast_state_q == FAST_PULSE && fast_state_step != FAST_PULSE;

  // count in the first cycle of each request
  logic [PULSE_FIELD_WIDTH-1:0] request_count;

  always_ff @(posedge step_clk) begin
    capture_req_step <= capture_req;
    fast_state_step  <= u_controller.fast_state_q;
    if (first_step || !engine_rst_n) request_unserved <= 1'b0;
    else if (capture_req && !capture_req_step) request_unserved <= 1'b1;
    else if (pulse_start || u_controller.fast_state_q == FAST_FUNCTIONAL) request_unserved <= 1'b0;
    if (capture_req && !capture_req_step) request_count <= pulse_count;
  end

  localparam logic [2:0] FAST_TEST = 3'd2;

  logic fast_in_test;

  assign fast_in_test = u_controller.fast_state_q == FAST_TEST;

  // shifts owed a slow gate pulse
  // The acknowledge is registered once more, as the engine registers it for TEST_ACTIVE.
  logic acknowledged_q;
  logic shift_owed;

  always_ff @(posedge bist_clk or negedge engine_rst_n) begin
    if (!engine_rst_n) acknowledged_q <= 1'b0;
    else acknowledged_q <= test_ack && !done_fault;
  end

  assign shift_owed = shift_en && test_mode && acknowledged_q && !capture_req && !capture_done &&
      !done_fault;

`ifdef FORMAL
  gates_exclusive :
  assert property (@(posedge step_clk) first_step || reset_window || !(fast_latched && slow_latched));

  slow_gate_on_shift :
  assert property (@(posedge step_clk) first_step || !slow_latched || shift_latched);

  slow_gate_with_fast_idle :
  assert property (@(posedge step_clk) first_step || reset_window || !slow_latched || fast_in_test);

  pulse_on_request :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !pulse_start ||
                   request_unserved);

  pulse_count_of_request :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !pulse_start ||
                   u_controller.pulses_left_q == request_count);

  fault_holds_ack :
  assert property (@(posedge step_clk) first_step || !done_fault || !test_ack);

  capture_fault_not_early :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !capture_fault_rise ||
                   capture_age >= AGE_EARLIEST);

  mode_fault_not_early :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !mode_fault_rise ||
                   mode_age >= AGE_EARLIEST);

  capture_fault_on_tick :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !capture_fault_rise ||
                   tick_q);

  mode_fault_on_tick :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !mode_fault_rise || tick_q);

  capture_fault_in_time :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !capture_overdue ||
                   done_fault);

  shift_opens_slow_gate :
  assert property (@(posedge step_clk) first_step || !engine_rst_n || !shift_owed ||
                   u_controller.slow_gate_enable);

`else
  gates_exclusive :
  assert property (@(posedge step_clk) disable iff (first_step || reset_window)
      !(fast_latched && slow_latched))
  else $error("both gate latches hold an enable");

  slow_gate_on_shift :
  assert property (@(posedge step_clk) disable iff (first_step) slow_latched |-> shift_latched)
  else $error("slow gate open outside a shift cycle");

  slow_gate_with_fast_idle :
  assert property (@(posedge step_clk) disable iff (first_step || reset_window)
      slow_latched |-> fast_in_test)
  else $error("slow gate open while the fast side is not idle");

  pulse_on_request :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      pulse_start |-> request_unserved)
  else $error("capture pulses without an open request of this test mode");

  pulse_count_of_request :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      pulse_start |-> u_controller.pulses_left_q == request_count)
  else $error("capture pulses counted from a count other than the request's");

  fault_holds_ack :
  assert property (@(posedge step_clk) disable iff (first_step) done_fault |-> !test_ack)
  else $error("test acknowledge with a capture fault held");

  capture_fault_not_early :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      capture_fault_rise |-> capture_age >= AGE_EARLIEST)
  else $error("capture fault before its watchdog expired");

  mode_fault_not_early :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      mode_fault_rise |-> mode_age >= AGE_EARLIEST)
  else $error("test mode fault before its watchdog expired");

  capture_fault_on_tick :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      capture_fault_rise |-> tick_q)
  else $error("capture fault outside the cycle after a tick");

  mode_fault_on_tick :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      mode_fault_rise |-> tick_q)
  else $error("test mode fault outside the cycle after a tick");

  capture_fault_in_time :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      capture_overdue |-> done_fault)
  else $error("capture without done not reported in time");

  shift_opens_slow_gate :
  assert property (@(posedge step_clk) disable iff (first_step || !engine_rst_n)
      shift_owed |-> u_controller.slow_gate_enable)
  else $error("shift in acknowledged test mode without a slow gate pulse");
`endif

endmodule
