  // lbist run setup
  typedef struct {
    int length;
    int patterns;
    int settle;
    int window;
    bit rotate;
    logic [7:0] domains;
    logic [31:0] pulses;
    bit toggle;
    int weight;
    logic [15:0] toggle_seed;
    logic [63:0] seed;
    logic [63:0] expect_value;
  } lbist_cfg_t;

  function automatic int plusarg_int(string name, int default_value);
    int value = default_value;
    void'($value$plusargs({name, "=%d"}, value));
    return value;
  endfunction

  function automatic int master_from_plusargs();
    string name = "apb";
    void'($value$plusargs("master=%s", name));
    return name == "tap" ? MASTER_TAP : MASTER_APB;
  endfunction

  // Capture window long enough for every handshake: about 7 + N func_clk periods and 8 bist_clk
  // periods per domain, with room for the extra synchronizer cycle.
  function automatic int capture_window(lbist_cfg_t cfg);
    int total = 0;
    int longest = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cfg.domains[d]) begin
        int pulses = 32'(cfg.pulses[2*d+:2]) + 1;
        int span = ((8 + pulses) * 2 * func_half[d] + 10 * 2 * bist_half) / (2 * bist_half) + 4;
        total += span;
        if (span > longest) longest = span;
      end
    end
    return (cfg.rotate ? longest : total) + 16;
  endfunction

  function automatic lbist_cfg_t lbist_cfg_from_plusargs();
    lbist_cfg_t cfg;
    int period;
    cfg.length = plusarg_int("length", 16);
    cfg.patterns = plusarg_int("patterns", 4);
    cfg.settle = plusarg_int("settle", 2);
    cfg.rotate = plusarg_int("rotate", 0) != 0;
    cfg.domains = 8'(plusarg_int("domains", (1 << NUM_DOMAINS) - 1));
    cfg.pulses = '0;
    void'($value$plusargs("pulses=%h", cfg.pulses));
    cfg.toggle = plusarg_int("toggle", 0) != 0;
    cfg.weight = plusarg_int("weight", 3);
    cfg.toggle_seed = 16'($urandom_range(1, 16'hFFFF));
    cfg.seed = {$urandom, $urandom} | 64'd1;
    cfg.expect_value = {$urandom, $urandom};
    period = plusarg_int("func_period", 0);
    if (period > 0) for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, period);
    period = plusarg_int("slow_period", 0);
    if (period > 0) set_func_period(plusarg_int("slow_domain", 1), period);
    cfg.window = plusarg_int("window", capture_window(cfg));
    return cfg;
  endfunction

  // register values of a configuration
  function automatic logic [31:0] chain_cfg_value(lbist_cfg_t cfg, int init);
    return 32'(cfg.length) | (32'(cfg.settle) << CHAIN_CFG_SE_SETTLE_LSB) |
        (32'(init) << CHAIN_CFG_INIT_CYCLES_LSB);
  endfunction

  function automatic logic [31:0] toggle_cfg_value(lbist_cfg_t cfg);
    return 32'(cfg.toggle) | (32'(cfg.weight) << TOGGLE_CFG_WEIGHT_LSB) |
        (32'(cfg.toggle_seed) << TOGGLE_CFG_SEED_LSB);
  endfunction

  task automatic lbist_configure(int master, lbist_cfg_t cfg);
    reg_write_ok(master, ADDR_CHAIN_CFG, chain_cfg_value(cfg, 0));
    reg_write_ok(master, ADDR_PATTERN_COUNT, 32'(cfg.patterns));
    reg_write_ok(master, ADDR_CAPTURE_CFG, 32'(cfg.window) | (32'(cfg.rotate) << 12) |
                 (32'(cfg.domains) << 16));
    reg_write_ok(master, ADDR_PULSE_CFG, cfg.pulses);
    reg_write_ok(master, ADDR_TOGGLE_CFG, toggle_cfg_value(cfg));
    reg_write_ok(master, ADDR_SEED_LO, cfg.seed[31:0]);
    reg_write_ok(master, ADDR_SEED_HI, cfg.seed[63:32]);
    reg_write_ok(master, ADDR_EXPECT_LO, cfg.expect_value[31:0]);
    reg_write_ok(master, ADDR_EXPECT_HI, cfg.expect_value[63:32]);
  endtask

  // saturates at the largest int, as the model's figure does
  function automatic int run_cycles_formula(lbist_cfg_t cfg);
    longint cycles = 6 + cfg.settle +
        longint'(cfg.patterns) * (cfg.length + 2 * cfg.settle + cfg.window) + cfg.length;
    return cycles > 64'h7FFF_FFFF ? 32'h7FFF_FFFF : int'(cycles);
  endfunction

  // The model takes START first, because the shifts begin before the write has completed.
  task automatic lbist_start(int master, lbist_cfg_t cfg);
    int unsigned unused;
    bit error;
    u_core.set_length(cfg.length);
    arm_run(cfg.patterns, cfg.length, cfg.pulses);
    check_chain_in = 1'b1;
    check(clb_model_access(master, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15, unused) == 0,
          "model refused START");
    raw_write(master, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, error);
    check(!error, "START refused");
    check(clb_model_num_shifts() == (cfg.patterns + 1) * cfg.length,
          $sformatf("model shifts %0d, expected %0d", clb_model_num_shifts(),
                    (cfg.patterns + 1) * cfg.length));
    check(clb_model_expected_run_cycles() == run_cycles_formula(cfg),
          $sformatf("model T %0d, formula %0d", clb_model_expected_run_cycles(),
                    run_cycles_formula(cfg)));
  endtask

  task automatic wait_bist_done(int limit, output bit seen);
    seen = 1'b0;
    for (int i = 0; i < limit; i++) begin
      if (bist_done === 1'b1) begin
        seen = 1'b1;
        break;
      end
      @(posedge bist_clk);
    end
  endtask

  // after a STOP, BUSY must fall within the limit of STATUS reads
  task automatic wait_stopped(int limit);
    bit seen;
    wait_status(STATUS_BUSY_BIT, 1'b0, limit, seen);
    check(seen, "BUSY still set after STOP");
    clb_model_run_idle();
  endtask

  // a run ended by STOP leaves no result
  task automatic check_stopped(int master, string what);
    logic [31:0] status;
    bit error;
    wait_stopped(200);
    wait_bist_cycles(4);
    check(cut_scan_en === 1'b0, {what, ": cut_scan_en high after STOP"});
    check(bist_done === 1'b0, {what, ": bist_done after STOP"});
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_DONE_BIT+:3] === 3'b000, {what, ": DONE, PASS or FAIL set after STOP"});
  endtask

  // results after bist_done, against the model and the formula
  task automatic lbist_check_result(int master, lbist_cfg_t cfg, bit timed_out);
    logic [31:0] status;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] value;
    bit error;
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_DONE_BIT] === 1'b1 && status[STATUS_BUSY_BIT] === 1'b0,
          $sformatf("STATUS %08h after bist_done", status));
    check(bist_pass === status[STATUS_PASS_BIT], "bist_pass differs from STATUS.PASS");
    reg_read(master, ADDR_SIGNATURE_LO, low, error);
    reg_read(master, ADDR_SIGNATURE_HI, high, error);
    if (!timed_out && clb_model_signature_known() != 0) begin
      check({high, low} === clb_model_expected_signature(),
            $sformatf("SIGNATURE %016h, model %016h", {high, low},
                      clb_model_expected_signature()));
      check(status[STATUS_PASS_BIT] === ({high, low} === cfg.expect_value), "PASS wrong");
    end
    reg_read(master, ADDR_PATTERN_INDEX, value, error);
    reg_read(master, ADDR_RUN_CYCLES, value, error);
    if (!timed_out) begin
      check(value == run_cycles_formula(cfg),
            $sformatf("RUN_CYCLES %0d, formula %0d", value, run_cycles_formula(cfg)));
      check(shift_index == (cfg.patterns + 1) * cfg.length,
            $sformatf("%0d shifts seen, expected %0d", shift_index,
                      (cfg.patterns + 1) * cfg.length));
      check(window_index == cfg.patterns,
            $sformatf("%0d capture windows seen, expected %0d", window_index, cfg.patterns));
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        check(bist_pulses[d] == shift_index,
              $sformatf("dom_clk[%0d] gave %0d shift pulses, expected %0d", d, bist_pulses[d],
                        shift_index));
        check(func_pulses[d] == 0,
              $sformatf("dom_clk[%0d] gave %0d capture pulses after the last window", d,
                        func_pulses[d]));
      end
    end
  endtask

  bit irq_enabled = 1'b0;

  // the end of a started run, against the model
  task automatic lbist_finish(int master, lbist_cfg_t cfg);
    bit seen;
    wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
    check(seen, "bist_done did not rise");
    if (!seen) return;
    clb_model_run_complete();
    wait_pclk_cycles(8);
    if (irq_enabled) check(irq === 1'b1, "irq not raised after DONE");
    lbist_check_result(master, cfg, 1'b0);
    reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_DONE_BIT);
  endtask

  task automatic lbist_run(int master, lbist_cfg_t cfg);
    lbist_configure(master, cfg);
    lbist_start(master, cfg);
    lbist_finish(master, cfg);
  endtask

  task automatic test_lbist();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int master = master_from_plusargs();
    int runs = plusarg_int("runs", 2);
    enter_test_mode(master, 1'b0);
    for (int run = 0; run < runs; run++) begin
      if (run == 1) begin
        reg_write_ok(master, ADDR_IRQ_ENABLE, 32'd1);
        irq_enabled = 1'b1;
        if (clb_model_signature_known() != 0) cfg.expect_value = clb_model_expected_signature();
      end
      lbist_run(master, cfg);
      if (run == 1) begin
        check(bist_pass === 1'b1 || clb_model_signature_known() == 0,
              "second run with the model's signature as EXPECT did not pass");
        wait_pclk_cycles(8);
        check(irq === 1'b0, "irq still high after DONE cleared");
      end
      $display("lbist run %0d: L %0d P %0d window %0d signature %016h", run, cfg.length,
               cfg.patterns, cfg.window, clb_model_expected_signature());
    end
  endtask

  // START refused for each invalid configuration
  task automatic expect_start_refused(int master, string reason);
    bit error;
    logic [31:0] status;
    reg_write(master, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, error);
    check(error, {"START accepted with ", reason});
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_CONFIG_ERROR_BIT] === 1'b1, {"CONFIG_ERROR not set for ", reason});
    reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_CONFIG_ERROR_BIT);
    reg_read(master, ADDR_STATUS, status, error);
  endtask

  task automatic test_lbist_config_error();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int master = master_from_plusargs();
    lbist_configure(master, cfg);
    expect_start_refused(master, "TEST_ACTIVE clear");
    enter_test_mode(master, 1'b0);
    reg_write_ok(master, ADDR_PATTERN_COUNT, 32'd0);
    expect_start_refused(master, "PATTERN_COUNT 0");
    reg_write_ok(master, ADDR_PATTERN_COUNT, 32'(cfg.patterns));
    reg_write_ok(master, ADDR_CHAIN_CFG, 32'(cfg.settle) << 16);
    expect_start_refused(master, "CHAIN_LENGTH 0");
    reg_write_ok(master, ADDR_CHAIN_CFG, 32'd4097 | (32'(cfg.settle) << 16));
    expect_start_refused(master, "CHAIN_LENGTH 4097");
    reg_write_ok(master, ADDR_CHAIN_CFG, 32'(cfg.length) | (32'(cfg.settle) << 16));
    reg_write_ok(master, ADDR_SEED_LO, 32'd0);
    reg_write_ok(master, ADDR_SEED_HI, 32'd0);
    expect_start_refused(master, "SEED 0");
    reg_write_ok(master, ADDR_SEED_LO, cfg.seed[31:0]);
    reg_write_ok(master, ADDR_SEED_HI, cfg.seed[63:32]);
    reg_write_ok(master, ADDR_TOGGLE_CFG, 32'd1 | (32'd5 << 4) | 32'h0001_0000);
    expect_start_refused(master, "WEIGHT 5");
    reg_write_ok(master, ADDR_TOGGLE_CFG, 32'd1 | (32'd2 << 4));
    expect_start_refused(master, "toggle seed 0");
    reg_write_ok(master, ADDR_TOGGLE_CFG, 32'd1 | (32'd0 << 4));
    lbist_run(master, cfg);
  endtask

  // DR-2: a stopped func_clk never acknowledges test mode
  task automatic test_lbist_clock_fault();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int master = master_from_plusargs();
    int domain = plusarg_int("fault_domain", NUM_DOMAINS - 2);
    logic [31:0] status;
    bit error;
    bit seen;
    func_clock_run[domain] = 1'b0;
    lbist_configure(master, cfg);
    reg_write_ok(master, ADDR_CTRL, 32'd1 << CTRL_TEST_MODE_BIT);
    reg_read(master, ADDR_CTRL, status, error);
    check(status[CTRL_TEST_MODE_BIT] === 1'b1, "CTRL.TEST_MODE does not read back");
    wait_bist_cycles(1100);
    clb_model_clock_fault(domain);
    reg_read(master, ADDR_STATUS, status, error);
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b1, "CLOCK_ERROR not set");
    check(status[STATUS_DOMAIN_FAULT_LSB+:8] === 8'(1 << domain),
          $sformatf("DOMAIN_FAULT %02h, expected %02h", status[STATUS_DOMAIN_FAULT_LSB+:8],
                    8'(1 << domain)));
    check(status[STATUS_TEST_ACTIVE_BIT] === 1'b0, "TEST_ACTIVE set with a stopped func_clk");
    expect_start_refused(master, "a domain without acknowledge");
    func_clock_run[domain] = 1'b1;
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 100, seen);
    check(seen, "TEST_ACTIVE not set after func_clk restarted");
    clb_model_set_test_active(1);
    reg_write_ok(master, ADDR_STATUS, STATUS_W1C_MASK);
    reg_read(master, ADDR_STATUS, status, error);
    lbist_run(master, cfg);
  endtask

  // DR-3: STOP in shift and in capture from each master, then a run that must match
  task automatic stop_run(int master, bit in_capture, lbist_cfg_t cfg);
    logic [31:0] rdata;
    logic [1:0] status;
    bit error;
    bit seen;
    int cycles;
    lbist_configure(master, cfg);
    lbist_start(master, cfg);
    if (master == MASTER_TAP) begin
      tap_access_when(1'b1, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, !in_capture, rdata, status);
      error = status != ACCESS_OK;
    end else begin
      if (in_capture) @(negedge cut_scan_en);
      else @(posedge cut_scan_en);
      wait_bist_cycles(cfg.settle + 2);
      apb_transfer(1'b1, ADDR_COMMAND * 4, 32'd1 << COMMAND_STOP_BIT, 4'hF, rdata, error,
                   cycles);
    end
    check(!error, "STOP refused");
    void'(clb_model_access(master, 1, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, 15, rdata));
    check_stopped(master, in_capture ? "STOP in capture" : "STOP in shift");
    reg_read(master, ADDR_PATTERN_INDEX, rdata, error);
  endtask

  task automatic test_lbist_stop();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.length = plusarg_int("length", 2048);
    cfg.window = plusarg_int("window", 1500);
    enter_test_mode(MASTER_APB, 1'b0);
    for (int master = 0; master < 2; master++) begin
      for (int in_capture = 0; in_capture < 2; in_capture++) begin
        $display("stop from %s in %s", master == MASTER_TAP ? "tap" : "apb",
                 in_capture ? "capture" : "shift");
        stop_run(master, in_capture[0], cfg);
      end
    end
    cfg.length = 32;
    cfg.window = capture_window(cfg);
    lbist_run(MASTER_APB, cfg);
  endtask

  // DR-1: STOP and a timeout in a window with a slow domain, each followed at once by START
  task automatic test_lbist_stop_slow_domain();
    lbist_cfg_t cfg;
    int slow = plusarg_int("slow_domain", 1);
    logic [31:0] rdata;
    bit error;
    bit seen;
    int cycles;
    set_func_period(slow, 10000);
    cfg = lbist_cfg_from_plusargs();
    cfg.pulses[2*slow+:2] = 2'd3;
    cfg.window = capture_window(cfg);
    enter_test_mode(MASTER_APB, 1'b0);

    // stop while the slow domain pulses
    lbist_configure(MASTER_APB, cfg);
    lbist_start(MASTER_APB, cfg);
    @(negedge cut_scan_en);
    @(posedge dom_clk[slow] iff $time == last_func_rise[slow]);
    apb_transfer(1'b1, ADDR_COMMAND * 4, 32'd1 << COMMAND_STOP_BIT, 4'hF, rdata, error, cycles);
    check(!error, "STOP refused");
    void'(clb_model_access(MASTER_APB, 1, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, 15, rdata));
    wait_stopped(400);
    lbist_run(MASTER_APB, cfg);

    // window too short for the slow domain
    cfg.window = capture_window(cfg) / 3;
    lbist_configure(MASTER_APB, cfg);
    lbist_start(MASTER_APB, cfg);
    wait_bist_done(run_cycles_formula(cfg) + 4000, seen);
    check(seen, "bist_done did not rise after a capture timeout");
    clb_model_capture_timeout();
    wait_pclk_cycles(4);
    apb_read(ADDR_STATUS, rdata, error);
    check(rdata[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b1 && rdata[STATUS_FAIL_BIT] === 1'b1,
          $sformatf("STATUS %08h after a capture timeout", rdata));
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
    cfg.window = capture_window(cfg);
    lbist_run(MASTER_APB, cfg);
  endtask

  // DR-9: transition rate of every chain input
  task automatic measure_toggle_run(lbist_cfg_t cfg, output real worst, output real mean);
    int total = 0;
    int most = 0;
    measure_toggle = 1'b1;
    lbist_run(MASTER_APB, cfg);
    measure_toggle = 1'b0;
    foreach (toggle_count[c]) begin
      total += toggle_count[c];
      if (toggle_count[c] > most) most = toggle_count[c];
    end
    worst = 100.0 * most / (toggle_shifts - 1);
    mean = 100.0 * total / (real'(toggle_shifts - 1) * NUM_CHAINS);
  endtask

  task automatic test_low_toggle_rate();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    real worst;
    real mean;
    cfg.length = plusarg_int("length", 1024);
    cfg.patterns = plusarg_int("patterns", 15);
    cfg.toggle = 1'b1;
    cfg.weight = 3;
    enter_test_mode(MASTER_APB, 1'b0);
    measure_toggle_run(cfg, worst, mean);
    $display("low-toggle weight 3: worst chain %0.2f percent, mean %0.2f percent over %0d shifts",
             worst, mean, toggle_shifts);
    check(toggle_shifts >= 16384, "fewer than 16384 shift cycles measured");
    check(worst <= 7.5, $sformatf("transition rate %0.2f percent above 7.5", worst));
    cfg.toggle = 1'b0;
    measure_toggle_run(cfg, worst, mean);
    $display("low-toggle off: worst chain %0.2f percent, mean %0.2f percent over %0d shifts",
             worst, mean, toggle_shifts);
    check(mean > 45.0 && mean < 55.0, $sformatf("mean transition rate %0.2f percent", mean));
  endtask

  // X sources reach the signature only where they are not masked
  task automatic test_x_sources();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int sources[3] = '{3, NUM_CHAINS / 2 + 1, NUM_CHAINS - 1};
    logic [31:0] low;
    logic [31:0] high;
    bit error;
    int cycles;
    enter_test_mode(MASTER_APB, 1'b0);
    foreach (sources[i]) begin
      u_core.set_x_source(sources[i], 1'b1);
      clb_model_core_set_x(sources[i], 1);
    end
`ifndef VERILATOR
    lbist_configure(MASTER_APB, cfg);
    lbist_start(MASTER_APB, cfg);
    wait_bist_done(run_cycles_formula(cfg) + 2000, error);
    clb_model_run_complete();
    check(clb_model_signature_known() == 0, "model sees a known signature with X sources");
    apb_transfer(1'b0, ADDR_SIGNATURE_LO * 4, 0, 0, low, error, cycles);
    apb_transfer(1'b0, ADDR_SIGNATURE_HI * 4, 0, 0, high, error, cycles);
    check($isunknown({high, low}), "unmasked X sources left the signature known");
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
`else
    $display("unmasked X sources are not checked in a two-state simulator");
`endif
    foreach (sources[i]) begin
      int word = sources[i] / 32;
      logic [31:0] mask;
      bit masked_error;
      apb_read(ADDR_MASK_BASE + word, mask, masked_error);
      reg_write_ok(MASTER_APB, ADDR_MASK_BASE + word, mask | (32'd1 << (sources[i] % 32)));
    end
    lbist_run(MASTER_APB, cfg);
    check(clb_model_signature_known() != 0, "model sees an unknown signature with masked sources");
    apb_read(ADDR_SIGNATURE_LO, low, error);
    apb_read(ADDR_SIGNATURE_HI, high, error);
    check(!$isunknown({high, low}), "masked X sources reached the signature");
  endtask

  // DR-5: pins held safe during an APB-started run with trst_n low
  task automatic test_pins_safe();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    bit seen;
    trst_n = 1'b0;
    pad_toggle = 1'b1;
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_configure(MASTER_APB, cfg);
    check_safe_pins = 1'b1;
    lbist_start(MASTER_APB, cfg);
    wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
    check(seen, "bist_done did not rise");
    check_safe_pins = 1'b0;
    clb_model_run_complete();
    lbist_check_result(MASTER_APB, cfg, 1'b0);
    pad_toggle = 1'b0;
    trst_n = 1'b1;
  endtask
