module tb_formal_sequencer;

  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned NUM_DOMAINS = 2;
  localparam int unsigned CYCLES = 40000;

  logic                      clk = 1'b0;
  logic                      rst_n;
  config_t                   cfg;
  logic                      start;
  logic                      stop;
  logic                      scan_en;
  logic                      scan_in;
  logic    [ RING_WIDTH-1:0] signature;
  logic    [NUM_DOMAINS-1:0] capture_done;
  logic    [NUM_DOMAINS-1:0] fast_idle;
  logic    [NUM_DOMAINS-1:0] test_ack;
  logic    [NUM_DOMAINS-1:0] done_fault;

  clb_formal_sequencer #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_harness (
      .clk         (clk),
      .rst_n_pin   (rst_n),
      .cfg_pin     (cfg),
      .start_pin   (start),
      .stop_pin    (stop),
      .scan_en     (scan_en),
      .scan_in     (scan_in),
      .signature   (signature),
      .capture_done(capture_done),
      .fast_idle   (fast_idle),
      .test_ack    (test_ack),
      .done_fault  (done_fault)
  );

  // random stimulus
  // Short chains, few patterns and a done that follows the request after a
  // random delay, so that runs finish and every domain captures.
  int unsigned requests = 0;

  always @(negedge clk) begin
    rst_n <= ($urandom % 5000) != 0;
    cfg <= '0;
    cfg.mode <= test_mode_e'($urandom % 2);
    cfg.test_mode <= 1'b1;
    cfg.chain_length <= CHAIN_LENGTH_WIDTH'(1 + $urandom % 6);
    cfg.se_settle <= SE_SETTLE_WIDTH'($urandom % 3);
    cfg.init_cycles <= INIT_CYCLES_WIDTH'($urandom % 8);
    cfg.pattern_count <= PATTERN_COUNT_WIDTH'(1 + $urandom % 4);
    cfg.capture_window <= CAPTURE_WINDOW_WIDTH'(4 + $urandom % 40);
    cfg.capture_mode <= capture_mode_e'($urandom % 2);
    cfg.domain_enable <= MAX_DOMAINS'($urandom);
    start <= ($urandom % 16) == 0;
    stop <= ($urandom % 2000) == 0;
    scan_en <= ($urandom % 8) != 0;
    scan_in <= 1'($urandom);
    signature <= {$urandom, $urandom};
    test_ack <= '1;
    // a clock controller holds its fault until done has fallen
    done_fault <= (done_fault & capture_done) |
        (($urandom % 3000) == 0 ? NUM_DOMAINS'($urandom) : '0);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (($urandom % 4) == 0) capture_done[d] <= u_harness.capture_req[d];
      fast_idle[d] <= !capture_done[d] && !u_harness.capture_req[d];
    end
  end

  always @(posedge clk) begin
    if (u_harness.request_rise != '0) requests++;
  end

  initial begin
    int unsigned check_failures = 0;
    int unsigned assertion_failures;

    capture_done = '0;
    if (sim_errors_watch() == 0)
      $fatal(1, "TEST FAILED tb_formal_sequencer: no assertion is watched");

    repeat (CYCLES) begin
      #5 clk = 1'b1;
      #5 clk = 1'b0;
    end
    $display("capture requests %0d", requests);
    if (requests == 0) begin
      $display("no capture request reached");
      check_failures++;
    end

    assertion_failures = sim_errors_seen();
    if (check_failures + assertion_failures != 0)
      $fatal(
          1,
          "TEST FAILED tb_formal_sequencer: %0d assertion failures, %0d failed checks",
          assertion_failures,
          check_failures
      );
    $display("TEST PASSED tb_formal_sequencer");
    $finish;
  end

endmodule
