  // the result of a run against the next START and STOP

  `TB_TEST(start_clears_result)

  // bist_done and bist_pass from the completion of START to the end of the run
  bit result_watch = 1'b0;
  bit result_watch_to_done = 1'b0;
  int result_watch_cycles = 0;
  string result_watch_step = "";

  always @(negedge bist_clk) begin
    if (result_watch && result_watch_to_done && bist_done === 1'b1) result_watch = 1'b0;
    if (result_watch) begin
      result_watch_cycles++;
      if (bist_done !== 1'b0 || bist_pass !== 1'b0) begin
        fail($sformatf("%s: bist_done %b bist_pass %b %0d cycles after START completed",
                       result_watch_step, bist_done, bist_pass, result_watch_cycles));
        result_watch = 1'b0;
      end
    end
  end

  // The old result must be gone once the START write has completed, while BUSY is set.
  task automatic start_checked(bit to_done, string step);
    logic [31:0] status;
    check(bist_done === 1'b0 && bist_pass === 1'b0,
          $sformatf("%s: bist_done %b bist_pass %b once START completed", step, bist_done,
                    bist_pass));
    result_watch_step = step;
    result_watch_to_done = to_done;
    result_watch_cycles = 0;
    result_watch = 1'b1;
    status_peek(status);
    check(status[STATUS_BUSY_BIT] === 1'b1 && status[STATUS_DONE_BIT+:3] === 3'b000,
          $sformatf("%s: STATUS %08h once START completed", step, status));
  endtask

  task automatic busy_checked(int limit, string step);
    logic [31:0] status;
    for (int i = 0; i < limit; i++) begin
      status_peek(status);
      if (status[STATUS_BUSY_BIT] !== 1'b1) return;
      if (status[STATUS_DONE_BIT+:3] !== 3'b000) begin
        fail($sformatf("%s: STATUS %08h while busy", step, status));
        return;
      end
    end
    fail($sformatf("%s: BUSY still set after %0d STATUS reads", step, limit));
  endtask

  // the port watch stays on after STOP until the next step
  task automatic stop_checked(int master, string step);
    logic [31:0] status;
    bit error;
    reg_write_ok(master, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT);
    wait_stopped(400);
    wait_bist_cycles(8);
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_DONE_BIT+:3] === 3'b000 && bist_done === 1'b0 && bist_pass === 1'b0,
          $sformatf("%s: STATUS %08h, bist_done %b, bist_pass %b after STOP", step, status,
                    bist_done, bist_pass));
  endtask

  task automatic result_lbist_run(int master, lbist_cfg_t cfg, bit stop, string step);
    bit seen;
    lbist_start(master, cfg);
    start_checked(!stop, step);
    if (stop) begin
      stop_checked(master, step);
      return;
    end
    busy_checked(run_cycles_formula(cfg), step);
    wait_bist_done(2000, seen);
    check(seen, {step, ": bist_done did not rise"});
    clb_model_run_complete();
    lbist_check_result(master, cfg, 1'b0);
  endtask

  // A compressed-scan run has a result only from a capture timeout, which a window of 0 cycles
  // gives at the first capture.
  task automatic result_cs_run(int master, lbist_cfg_t cfg, bit stop, string step);
    logic [31:0] status;
    bit error;
    bit seen;

    // the LBIST window monitor would count this run's capture as an LBIST pattern
    run_armed = 1'b0;
    cfg.window = 0;
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start(master);
    start_checked(!stop, step);
    if (stop) begin
      stop_checked(master, step);
      return;
    end
    fork
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      busy_checked(4000, step);
    join
    wait_bist_done(2000, seen);
    check(seen, {step, ": bist_done did not rise after the capture timeout"});
    clb_model_capture_timeout();
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_DONE_BIT] === 1'b1 && status[STATUS_PASS_BIT] === 1'b0 &&
          status[STATUS_FAIL_BIT] === 1'b1 && status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b1,
          $sformatf("%s: STATUS %08h after a capture timeout", step, status));
  endtask

  // Each step is a run that fails (F), passes (P) or is stopped (S), and leaves DONE set (k) or
  // clears it (c). The first run is LBIST in every line, so that the model gives the signature.
  // Passing runs are LBIST in compressed-scan lines as well.
  task automatic test_start_clears_result();
    string steps[] = '{"Fk", "Fk", "Pk", "Fk", "S", "Pc", "Fc", "Fk", "Pc", "S", "Pk", "S", "Fc",
                       "S"};
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    lbist_cfg_t scan_cfg;
    int master = master_from_plusargs();
    bit compressed = plusarg_int("compressed", 0) != 0;
    bit mode = 1'b0;
    logic [63:0] signature = '0;
    cfg.length = plusarg_int("length", 128);
    cfg.patterns = plusarg_int("patterns", 16);
    scan_cfg = cfg;
    scan_cfg.length = plusarg_int("scan_length", 16);
    if (compressed) cs_setup();
    enter_test_mode(master, 1'b0);

    foreach (steps[i]) begin
      string step = $sformatf("step %0d (%s)", i, steps[i]);
      bit pass = steps[i][0] == "P";
      bit stop = steps[i][0] == "S";
      bit scan = compressed && i > 0 && !pass;
      result_watch = 1'b0;
      if (scan != mode) begin
        enter_test_mode(master, scan);
        mode = scan;
      end

      if (scan) begin
        result_cs_run(master, scan_cfg, stop, step);
      end else begin
        if (i > 0 && !stop) cfg.expect_value = pass ? signature : ~signature;
        if (i == 0 || compressed) begin
          lbist_configure(master, cfg);
        end else if (!stop) begin
          reg_write_ok(master, ADDR_EXPECT_LO, cfg.expect_value[31:0]);
          reg_write_ok(master, ADDR_EXPECT_HI, cfg.expect_value[63:32]);
        end
        result_lbist_run(master, cfg, stop, step);
        if (i == 0) begin
          check(clb_model_signature_known() != 0, "model gives no signature");
          signature = clb_model_expected_signature();
        end
      end

      if (!stop)
        check(bist_done === 1'b1 && bist_pass === pass,
              $sformatf("%s: bist_done %b bist_pass %b at the end of the run", step, bist_done,
                        bist_pass));
      if (steps[i][1] == "c") reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_DONE_BIT);
      $display("%s: %s run done", step, scan ? "compressed-scan" : "LBIST");
    end
    result_watch = 1'b0;
  endtask
