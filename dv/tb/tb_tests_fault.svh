  // a domain clock that stops in mid-capture
  `TB_TEST(capture_fault_lbist)
  `TB_TEST(capture_fault_cs)

  // functional pulses of each domain since the last mark
  int fault_func_pulses[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fault_pulses
    always @(posedge dom_clk[d]) if ($time == last_func_rise[d]) fault_func_pulses[d]++;
  end

  function automatic void fault_mark();
    foreach (fault_func_pulses[d]) fault_func_pulses[d] = 0;
  endfunction

  // Stops the domain's func_clk after the given number of its capture pulses, counted from the
  // fall of cut_scan_en that begins the capture. A count of 0 stops it before the request rises.
  task automatic fault_stop_clock(int domain, int after_pulses);
    @(negedge cut_scan_en);
    fault_mark();
    if (after_pulses == 0) func_clock_run[domain] = 1'b0;
    for (int k = 0; k < after_pulses; k++)
      @(posedge dom_clk[domain] iff $time == last_func_rise[domain]);
    func_clock_run[domain] = 1'b0;
  endtask

  // The fault holds TEST_ACTIVE clear and START is refused. The clock then resumes, the held
  // request is completed on the fast gate, and TEST_ACTIVE returns.
  task automatic fault_release(int domain, int other, logic [31:0] pulse_cfg, bit expect_late);
    logic [31:0] status;
    bit error;
    bit seen;
    int stopped_at;
    status_peek(status);
    check(status[STATUS_TEST_ACTIVE_BIT] === 1'b0, "TEST_ACTIVE set while the fault is held");
    clb_model_set_test_active(0);
    reg_read(MASTER_APB, ADDR_STATUS, status, error);
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b1 &&
          status[STATUS_DOMAIN_FAULT_LSB+domain] === 1'b1 &&
          status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b0,
          $sformatf("STATUS %08h after the capture fault of domain %0d", status, domain));
    reg_write(MASTER_APB, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, error);
    check(error, "START accepted while the capture fault is held");
    check(fault_func_pulses[other] == 0,
          $sformatf("domain %0d gave %0d capture pulses after the fault", other,
                    fault_func_pulses[other]));
    stopped_at = fault_func_pulses[domain];

    func_clock_run[domain] = 1'b1;
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 400, seen);
    check(seen, "TEST_ACTIVE not back after the clock resumed");
    clb_model_set_test_active(1);
    clb_model_domain_stopped(domain, 0);
    if (expect_late)
      check(fault_func_pulses[domain] == 32'(pulse_cfg[2*domain+:2]) + 1,
            $sformatf("domain %0d gave %0d capture pulses, %0d before the stop, expected %0d",
                      domain, fault_func_pulses[domain], stopped_at,
                      32'(pulse_cfg[2*domain+:2]) + 1));
    $display("domain %0d: %0d pulses before the stop, %0d in all", domain, stopped_at,
             fault_func_pulses[domain]);
    wait_bist_cycles(16);
    check(fault_func_pulses[other] == 0, "another domain pulsed while the fault was released");
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
  endtask

  function automatic lbist_cfg_t fault_cfg(int domain, int other);
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.domains = 8'((1 << domain) | (1 << other));
    cfg.pulses = '0;
    cfg.pulses[2*domain+:2] = 2'd3;
    cfg.pulses[2*other+:2] = 2'd1;
    cfg.rotate = 1'b0;

    // the window outlasts the capture watchdog, so the fault ends the run and not a timeout
    cfg.window = plusarg_int("window", 2000);
    return cfg;
  endfunction

  // DR-14 in LBIST: the run ends with DONE and FAIL, no CAPTURE_TIMEOUT and no later domain
  task automatic test_capture_fault_lbist();
    int domain = plusarg_int("fault_domain", 1);
    int other = domain + 1;
    lbist_cfg_t cfg = fault_cfg(domain, other);
    int unsigned unused;
    logic [31:0] rdata;
    logic [31:0] status;
    bit error;
    bit seen;
    int cycles;
    enter_test_mode(MASTER_APB, 1'b0);
    for (int after_pulses = 0; after_pulses < 3; after_pulses += 2) begin
      $display("func_clk[%0d] stops after %0d capture pulses", domain, after_pulses);
      lbist_configure(MASTER_APB, cfg);
      u_core.set_length(cfg.length);
      clb_model_domain_stopped(domain, 1);
      check(clb_model_access(MASTER_APB, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15,
                             unused) == 0, "model refused START");
      fork
        apb_transfer(1'b1, ADDR_COMMAND * 4, 32'd1 << COMMAND_START_BIT, 4'hF, rdata, error,
                     cycles);
        fault_stop_clock(domain, after_pulses);
      join
      check(!error, "START refused");
      wait_bist_done(run_cycles_formula(cfg) + 4000, seen);
      check(seen, "bist_done did not rise after the capture fault");
      clb_model_run_complete();
      wait_pclk_cycles(4);
      status_peek(status);
      check(status[STATUS_DONE_BIT+:3] === 3'b101 && status[STATUS_BUSY_BIT] === 1'b0,
            $sformatf("STATUS %08h after a run ended by a capture fault", status));
      fault_release(domain, other, cfg.pulses, 1'b1);
    end

    // the domains still give a run that matches the model
    cfg.window = capture_window(cfg);
    lbist_run(MASTER_APB, cfg);
  endtask

  // DR-14 in compressed scan: the run ends as STOP and the later domain is not captured
  task automatic test_capture_fault_cs();
    int domain = plusarg_int("fault_domain", 1);
    int other = domain + 1;
    lbist_cfg_t cfg = fault_cfg(domain, other);
    logic [31:0] status;
    cfg.length = plusarg_int("length", 16);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    cs_load(cs_random_words(CS_CODE_CYCLES + cfg.length), CS_CODE_CYCLES + cfg.length, 0);
    cs_load(cs_random_words(CS_CODE_CYCLES + cfg.length), CS_CODE_CYCLES + cfg.length, 0);

    // the model ends the run at the capture of the next load, which begins after the capture
    // sequence of this one
    cs_to_cycle(cs_ready);
    clb_model_domain_stopped(domain, 1);
    fork
      cs_load(cs_random_words(CS_CODE_CYCLES + cfg.length), CS_CODE_CYCLES + cfg.length, 0);
      fault_stop_clock(domain, 2);
    join
    wait_stopped(2000);
    status_peek(status);
    check(status[STATUS_DONE_BIT+:3] === 3'b000,
          $sformatf("STATUS %08h after a compressed-scan run ended by a capture fault", status));
    check(cut_scan_en === 1'b0, "cut_scan_en high after the run ended");
    fault_release(domain, other, cfg.pulses, 1'b1);

    // a new run must match the model
    cfg.window = capture_window(cfg);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    for (int p = 0; p < 3; p++)
      cs_load(cs_random_words(CS_CODE_CYCLES + cfg.length), CS_CODE_CYCLES + cfg.length, 0);
    cs_finish("after the capture fault");
    cs_report("after the capture fault");
  endtask
