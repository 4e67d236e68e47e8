module tb_formal_clock;

  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned STEPS = 40000;

  logic                         step_clk = 1'b0;
  logic                         func_tick;
  logic                         func_stop;
  logic                         engine_tick;
  logic                         bist_rst_in_n;
  logic                         test_mode;
  logic                         shift_en;
  logic                         capture_req;
  logic [PULSE_FIELD_WIDTH-1:0] pulse_count;

  clb_formal_clock u_harness (
      .step_clk         (step_clk),
      .func_tick        (func_tick),
      .func_stop_pin    (func_stop),
      .engine_tick      (engine_tick),
      .bist_rst_in_n_pin(bist_rst_in_n),
      .test_mode_pin    (test_mode),
      .shift_en_pin     (shift_en),
      .capture_req_pin  (capture_req),
      .pulse_count_pin  (pulse_count)
  );

  // random stimulus
  // Mode changes, resets and func_clk stops are rare so that shifts and captures run. A stop
  // lasts long enough for the watchdogs to fire.
  logic        test_mode_level = 1'b0;
  int unsigned stop_steps = 0;

  // the harness takes the pulse count in its first step, before the first falling edge
  initial begin
    func_tick     = 1'b0;
    func_stop     = 1'b0;
    engine_tick   = 1'b0;
    bist_rst_in_n = 1'b1;
    test_mode     = 1'b0;
    shift_en      = 1'b0;
    capture_req   = 1'b0;
    pulse_count   = PULSE_FIELD_WIDTH'($urandom);
  end

  always @(negedge step_clk) begin
    if (($urandom % 512) == 0) test_mode_level <= !test_mode_level;
    if (stop_steps != 0) stop_steps <= stop_steps - 1;
    else if (($urandom % 1500) == 0) stop_steps <= $urandom_range(200, 20);
    func_stop     <= stop_steps != 0;
    func_tick     <= 1'($urandom);
    engine_tick   <= 1'($urandom);
    bist_rst_in_n <= ($urandom % 2000) != 0;
    test_mode     <= test_mode_level;
    shift_en      <= ($urandom % 4) != 0;
    capture_req   <= ($urandom % 8) == 0;
    pulse_count   <= PULSE_FIELD_WIDTH'($urandom);
  end

  // slow and fast gate openings in test mode, so that a quiet run is noticed
  int unsigned slow_openings = 0;
  int unsigned capture_openings = 0;

  always @(posedge u_harness.slow_latched) slow_openings++;

  int unsigned capture_faults = 0;
  int unsigned mode_faults = 0;
  int unsigned dropped_requests = 0;

  always @(posedge u_harness.fast_latched) begin
    if (u_harness.capture_req) capture_openings++;
  end

  always @(posedge u_harness.done_fault) capture_faults++;

  always @(posedge u_harness.u_controller.mode_fault_q) mode_faults++;

  always @(posedge step_clk) begin
    if (u_harness.request_unserved && u_harness.u_controller.fast_state_q == 3'd0)
      dropped_requests++;
  end

  initial begin
    int unsigned check_failures = 0;
    int unsigned assertion_failures;

    if (sim_errors_watch() == 0) $fatal(1, "TEST FAILED tb_formal_clock: no assertion is watched");

    repeat (STEPS) begin
      #5 step_clk = 1'b1;
      #5 step_clk = 1'b0;
    end
    $display("slow gate openings %0d, capture openings %0d", slow_openings, capture_openings);
    $display("capture faults %0d, mode faults %0d, requests dropped on leaving %0d",
             capture_faults, mode_faults, dropped_requests);
    if (slow_openings == 0 || capture_openings == 0) begin
      $display("no shift or no capture reached");
      check_failures++;
    end
    if (capture_faults == 0 || mode_faults == 0) begin
      $display("no watchdog fault reached");
      check_failures++;
    end

    assertion_failures = sim_errors_seen();
    if (check_failures + assertion_failures != 0)
      $fatal(
          1,
          "TEST FAILED tb_formal_clock: %0d assertion failures, %0d failed checks",
          assertion_failures,
          check_failures
      );
    $display("TEST PASSED tb_formal_clock");
    $finish;
  end

endmodule
