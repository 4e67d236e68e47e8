module tb_formal_access;

  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned STEPS = 40000;

  // the tracked access is picked after this many steps
  int unsigned track_after = 100;
  int unsigned step = 0;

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
      .RAW_REQUESTER_RESET(1'b1)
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

  // random stimulus
  // Resets are rare so that most accesses run to the end.
  always @(negedge step_clk) begin
    requester_tick     <= 1'($urandom);
    engine_tick        <= 1'($urandom);
    requester_rst_in_n <= ($urandom % 400) != 0;
    bist_rst_in_n      <= ($urandom % 400) != 0;
    soft_reset_in      <= ($urandom % 400) == 0;
    start              <= ($urandom % 4) == 0;
    start_fields       <= {$urandom, $urandom};
    track              <= step > track_after && ($urandom % 16) == 0;
    abandon            <= ($urandom % 64) == 0;
    engine_stall       <= 1'($urandom);
    engine_refuse      <= ($urandom % 8) == 0;
  end

  initial begin
    int unsigned check_failures = 0;
    int unsigned assertion_failures;

    void'($value$plusargs("track_after=%d", track_after));
    if (sim_errors_watch() == 0) $fatal(1, "TEST FAILED tb_formal_access: no assertion is watched");

    repeat (STEPS) begin
      #5 step_clk = 1'b1;
      #5 step_clk = 1'b0;
      step++;
    end
    $display("tracked access taken %0d, executions %0d, reset seen %0d", u_harness.tracked_taken,
             u_harness.executions, u_harness.any_reset_seen);
    if (!u_harness.tracked_taken) begin
      $display("no tracked access taken");
      check_failures++;
    end

    assertion_failures = sim_errors_seen();
    if (check_failures + assertion_failures != 0)
      $fatal(
          1,
          "TEST FAILED tb_formal_access: %0d assertion failures, %0d failed checks",
          assertion_failures,
          check_failures
      );
    $display("TEST PASSED tb_formal_access");
    $finish;
  end

endmodule
