  // the result of a run against the next START and STOP

  `TB_TEST(start_clears_result)

  // bist_done and bist_pass against the value a step expects, at every bist_clk cycle
  bit result_watch = 1'b0;
  bit result_watch_run = 1'b0;
  bit result_watch_to_done = 1'b0;
  logic [1:0] result_watch_pins = 2'b00;
  logic [1:0] result_pins_before = 2'b00;
  int result_watch_from = 0;
  string result_watch_step = "";

  // START served in cycle 0 clears the pins for cycle 1, and cut_scan_en rises in cycle 2
  always @(negedge bist_clk) begin
    if (result_watch && !result_watch_run && cut_scan_en === 1'b1) begin
      result_watch_run = 1'b1;
      result_watch_from = cs_cycle;
      if (result_pins_before !== 2'b00) begin
        fail($sformatf("%s: bist_done %b bist_pass %b in the cycle before cut_scan_en rose",
                       result_watch_step, result_pins_before[1], result_pins_before[0]));
        result_watch = 1'b0;
      end
    end
    if (result_watch_run && result_watch_to_done && bist_done === 1'b1) result_watch = 1'b0;
    if (result_watch && result_watch_run && {bist_done, bist_pass} !== result_watch_pins) begin
      fail($sformatf("%s: bist_done %b bist_pass %b, expected %b, %0d cycles into the watch",
                     result_watch_step, bist_done, bist_pass, result_watch_pins,
                     cs_cycle - result_watch_from));
      result_watch = 1'b0;
    end
    result_pins_before = {bist_done, bist_pass};
  end

  task automatic result_watch_start(string step, bit to_done, logic [1:0] pins, bit running);
    result_watch_step = step;
    result_watch_to_done = to_done;
    result_watch_pins = pins;
    result_watch_run = running;
    result_watch_from = cs_cycle;
    result_watch = 1'b1;
  endtask

  task automatic start_checked(string step, bit scan);
    logic [31:0] status;
    check(result_watch_run, {step, ": cut_scan_en did not rise before START completed"});
    status_peek(status);
    check(status[STATUS_BUSY_BIT] === 1'b1 && status[STATUS_DONE_BIT+:3] === 3'b000 &&
          (!scan || status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b0),
          $sformatf("%s: STATUS %08h once START completed", step, status));
  endtask

  // polls until BUSY falls or, if a last cycle is given, until that cycle
  task automatic busy_checked(int limit, string step, int last_cycle = -1);
    logic [31:0] status;
    for (int i = 0; i < limit; i++) begin
      if (last_cycle >= 0 && cs_cycle >= last_cycle) return;
      status_peek(status);
      if (status[STATUS_BUSY_BIT] !== 1'b1) return;
      if (status[STATUS_DONE_BIT+:3] !== 3'b000) begin
        fail($sformatf("%s: STATUS %08h while busy", step, status));
        return;
      end
    end
    if (last_cycle < 0) fail($sformatf("%s: BUSY still set after %0d STATUS reads", step, limit));
  endtask

  // A STATUS read lasts up to 14 pclk periods, so polling ends 32 cycles ahead of the STOP. The
  // port watch stays on after STOP until the next step.
  task automatic stop_checked(int master, int stop_cycle, string step);
    logic [31:0] status;
    bit error;
    busy_checked(stop_cycle - cs_cycle, step, stop_cycle - 32);
    check(cs_cycle <= stop_cycle,
          $sformatf("%s: STOP aimed at cycle %0d, written in cycle %0d", step, stop_cycle,
                    cs_cycle));
    if (stop_cycle > cs_cycle) wait_bist_cycles(stop_cycle - cs_cycle);
    reg_write_ok(master, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT);
    busy_checked(400, step);
    clb_model_run_idle();
    wait_bist_cycles(8);
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_DONE_BIT+:3] === 3'b000 && bist_done === 1'b0 && bist_pass === 1'b0,
          $sformatf("%s: STATUS %08h, bist_done %b, bist_pass %b after STOP", step, status,
                    bist_done, bist_pass));
  endtask

  task automatic idle_stop_checked(int master, bit pass, string step);
    logic [31:0] status;
    bit error;
    result_watch_start({step, ", STOP while idle"}, 1'b0, {1'b1, pass}, 1'b1);
    reg_write_ok(master, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT);
    wait_bist_cycles(8);
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_BUSY_BIT] === 1'b0 && status[STATUS_DONE_BIT+:3] === {!pass, pass, 1'b1},
          $sformatf("%s: STATUS %08h after STOP while idle", step, status));
    result_watch = 1'b0;
  endtask

  // A late STOP is written T - 3 - L/4 cycles after START was written. Both writes take the same
  // path, so it is served L/4 cycles before cycle T - 3, the last in which STOP still ends the
  // run without a result, and acts in the final unload.
  task automatic result_lbist_run(int master, lbist_cfg_t cfg, bit stop, bit late, string step);
    int start_cycle;
    bit seen;
    result_watch_start(step, !stop, 2'b00, 1'b0);
    start_cycle = cs_cycle;
    lbist_start(master, cfg);
    start_checked(step, 1'b0);
    if (stop) begin
      stop_checked(master,
                   late ? start_cycle + clb_model_expected_run_cycles() - 3 - cfg.length / 4 :
                   cs_cycle + 96, step);
      if (late)
        check(shift_index > cfg.patterns * cfg.length,
              $sformatf("%s: STOP acted before the final unload, after %0d shifts", step,
                        shift_index));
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
    reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_CAPTURE_TIMEOUT_BIT);
    result_watch_start(step, !stop, 2'b00, 1'b0);
    cs_start(master);
    start_checked(step, 1'b1);
    if (stop) begin
      stop_checked(master, cs_cycle + 96, step);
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

  // Each step is a run that fails (F), passes (P), is stopped early (S) or is stopped in its
  // final unload (L), and leaves DONE set (k) or clears it (c). The first run is LBIST in every
  // line, so that the model gives the signature. Passing and late-stopped runs are LBIST in
  // compressed-scan lines as well.
  task automatic test_start_clears_result();
    string steps[] = '{"Fk", "Fk", "Pk", "Fk", "S", "Pc", "Fc", "Fk", "Pc", "S", "Pk", "L", "S",
                       "Fc", "S"};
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
      bit late = steps[i][0] == "L";
      bit stop = steps[i][0] == "S" || late;
      bit scan = compressed && i > 0 && !pass && !late;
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
        result_lbist_run(master, cfg, stop, late, step);
        if (i == 0) begin
          check(clb_model_signature_known() != 0, "model gives no signature");
          signature = clb_model_expected_signature();
        end
      end

      if (!stop)
        check(bist_done === 1'b1 && bist_pass === pass,
              $sformatf("%s: bist_done %b bist_pass %b at the end of the run", step, bist_done,
                        bist_pass));
      if (steps[i][1] == "k") idle_stop_checked(master, pass, step);
      if (steps[i][1] == "c") reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_DONE_BIT);
      $display("%s: %s run done", step, scan ? "compressed-scan" : "LBIST");
    end
    result_watch = 1'b0;
  endtask
