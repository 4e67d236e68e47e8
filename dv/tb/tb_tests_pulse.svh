  // a PULSE_CFG write while a faulted capture request is held

  `TB_TEST(pulse_held)

  // capture edges of each domain around the stop of the held domain
  bit held_watch = 1'b0;
  int held_domain = 0;
  time held_stop_time = 0;
  time held_resume_time = 0;
  time held_first_late = 0;
  time held_last_late = 0;
  int held_before[NUM_DOMAINS];
  int held_late[NUM_DOMAINS];
  int held_bist[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_held_edges
    always @(posedge dom_clk[d]) begin
      if (held_watch && cut_test_mode === 1'b1) begin
        if ($time == last_bist_rise) begin
          if (held_stop_time > 0) held_bist[d]++;
        end else if (held_stop_time == 0 || $time <= held_stop_time) begin
          held_before[d]++;
        end else begin
          held_late[d]++;
          if (d == held_domain) begin
            if (held_first_late == 0) held_first_late = $time;
            held_last_late = $time;
          end
        end
      end
    end

    always @(posedge func_clk[d])
      if (held_watch && d == held_domain && held_stop_time > 0 && held_resume_time == 0)
        held_resume_time = $time;
  end

  function automatic void held_mark(int domain);
    held_domain = domain;
    held_stop_time = 0;
    held_resume_time = 0;
    held_first_late = 0;
    held_last_late = 0;
    foreach (held_before[d]) begin
      held_before[d] = 0;
      held_late[d] = 0;
      held_bist[d] = 0;
    end
    held_watch = 1'b1;
  endfunction

  // Stops the held domain's func_clk after `after_pulses` of its capture edges. With 0 it stops
  // a random fraction of a func_clk period after the call, which follows the request's rise.
  task automatic held_stop(int domain, int after_pulses);
    if (after_pulses == 0) #($urandom_range(0, 2 * func_half[domain] - 1));
    for (int k = 0; k < after_pulses; k++)
      @(posedge dom_clk[domain] iff $time == last_func_rise[domain]);
    func_clock_run[domain] = 1'b0;
    held_stop_time = $time;
  endtask

  // The write of the new count and the resume of the clock. With +write_phase=early the clock
  // resumes 1 to 200 bist_clk cycles after the write has completed. With close it resumes at a
  // random point from the start of the write to a quarter past its measured length, so that the
  // write is served before, around or after the fast side restarts.
  task automatic held_write_and_resume(int master, string phase, logic [31:0] pulse_cfg,
                                       logic [31:0] old_cfg);
    logic [31:0] rdata;
    bit error;
    time start;
    time length;
    time written;
    start = $time;
    reg_read(master, ADDR_PULSE_CFG, rdata, error);
    length = $time - start;
    check(!error && rdata === old_cfg, $sformatf("PULSE_CFG %08h before the write", rdata));
    if (phase == "close") schedule_restart(held_domain, $urandom_range(0, int'(length * 5 / 4)));
    start = $time;
    reg_write(master, ADDR_PULSE_CFG, pulse_cfg, error);
    written = $time;
    check(!error, "PULSE_CFG write refused with BUSY clear");
    if (phase != "close") begin
      wait_bist_cycles($urandom_range(1, 200));
      func_clock_run[held_domain] = 1'b1;
    end
    wait (func_clock_run[held_domain]);
    @(posedge func_clk[held_domain]);
    #1;
    $display("%s write of PULSE_CFG %08h from %0t to %0t, func_clk[%0d] resumed at %0t",
             master == MASTER_TAP ? "tap" : "apb", pulse_cfg, start, written, held_domain,
             held_resume_time);
  endtask

  // the late capture, at the ports of every domain, once the fault has been released
  task automatic held_check_late(int domain, int held_pulses, string what);
    bit seen;
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 400, seen);
    check(seen, {what, ": TEST_ACTIVE not back after func_clk resumed"});
    clb_model_set_test_active(1);

    // no stray edge after the release
    quiet_begin();
    wait_pclk_cycles(150);
    quiet_check = 1'b0;
    held_watch = 1'b0;
    $display("%s: domain %0d held P %0d, %0d edges before the stop, %0d late from %0t to %0t",
             what, domain, held_pulses, held_before[domain], held_late[domain], held_first_late,
             held_last_late);
    check(held_before[domain] + held_late[domain] == held_pulses, $sformatf(
          "%s: dom_clk[%0d] gave %0d capture edges, %0d before the stop, P of the request %0d",
          what, domain, held_before[domain] + held_late[domain], held_before[domain],
          held_pulses));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      check(held_bist[d] == 0, $sformatf("%s: dom_clk[%0d] gave %0d bist_clk edges after the stop",
                                         what, d, held_bist[d]));
      if (d != domain)
        check(held_late[d] == 0, $sformatf(
              "%s: dom_clk[%0d] gave %0d capture edges after domain %0d stopped", what, d,
              held_late[d], domain));
    end
  endtask

  task automatic test_pulse_held();
    bit compressed = plusarg_int("compressed", 0) != 0;
    int domain = plusarg_int("fault_domain", $urandom_range(0, NUM_DOMAINS - 1));
    int held_count = plusarg_int("held_pulses", $urandom_range(1, 3));
    int new_count = (held_count + $urandom_range(1, 3)) % 4;
    int after_pulses = plusarg_int("stop_after", $urandom_range(0, 1) ? 0 : $urandom_range(1, held_count));
    string phase = $urandom_range(0, 1) ? "close" : "early";
    string master_name = $urandom_range(0, 1) ? "tap" : "apb";
    int master;
    lbist_cfg_t cfg;
    logic [31:0] old_cfg;
    logic [31:0] status;
    int falls;
    bit seen;
    void'($value$plusargs("write_phase=%s", phase));
    void'($value$plusargs("write_master=%s", master_name));
    master = master_name == "tap" ? MASTER_TAP : MASTER_APB;
    cfg = compressed ? cs_cfg_from_plusargs() : lbist_cfg_from_plusargs();
    cfg.domains = 8'(((1 << NUM_DOMAINS) - 1) & ~((1 << domain) - 1));
    cfg.pulses[2*domain+:2] = 2'(held_count);
    old_cfg = cfg.pulses;

    // the window outlasts the capture watchdog, so the fault ends the run
    cfg.window = plusarg_int("window", 2000);
    $display("domain %0d held with PULSES %0d, stop after %0d edges, %s write of %0d, phase %s",
             domain, held_count, after_pulses, master_name, new_count, phase);

    // the faulted run, the stop falling in the capture of its second pattern or load
    if (compressed) begin
      cs_setup();
      enter_test_mode(MASTER_APB, 1'b1);
      cs_configure(cfg, CS_CODE_CYCLES);
      cs_start();
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load("load before the fault");
      cs_to_cycle(cs_fall + 2 + cfg.settle);
      held_mark(domain);
      held_stop(domain, after_pulses);
      wait_status(STATUS_BUSY_BIT, 1'b0, 800, seen);
      check(seen, "compressed scan still busy after the domain fault");
      clb_model_run_idle();
    end else begin
      enter_test_mode(MASTER_APB, 1'b0);
      lbist_configure(MASTER_APB, cfg);
      falls = scan_en_falls;
      lbist_start(MASTER_APB, cfg);
      wait (scan_en_falls >= falls + 2);
      wait_bist_cycles(cfg.settle + 1);
      held_mark(domain);
      held_stop(domain, after_pulses);
      run_armed = 1'b0;
      wait_bist_done(cfg.patterns * (cfg.length + 2 * cfg.settle + cfg.window) + 3000, seen);
      check(seen, "bist_done did not rise after the capture fault");
      clb_model_capture_timeout();
    end
    clb_model_clock_fault(domain);
    clb_model_set_test_active(0);
    expect_fault_status("held capture", domain, !compressed, 1'b0);
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
    check(held_before[domain] == after_pulses && held_late[domain] == 0, $sformatf(
          "dom_clk[%0d] gave %0d capture edges before the stop and %0d while stopped, aimed at %0d",
          domain, held_before[domain], held_late[domain], after_pulses));

    // new count, then the resume
    cfg.pulses[2*domain+:2] = 2'(new_count);
    held_write_and_resume(master, phase, cfg.pulses, old_cfg);
    if (compressed && master == MASTER_TAP) tap_set_ir(IR_CLAMP);
    held_check_late(domain, held_count + 1, "late capture");

    // the next run takes the new count
    if (compressed) begin
      int loads = 3;
      held_mark(domain);
      cs_start();
      for (int p = 0; p < loads - 1; p++) begin
        cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
        cs_check_plain_load($sformatf("after the late capture, load %0d", p));
      end
      cs_finish("after the late capture");
      held_watch = 1'b0;
      for (int d = 0; d < NUM_DOMAINS; d++) begin
        int expected = cfg.domains[d] ? loads * (32'(cfg.pulses[2*d+:2]) + 1) : 0;
        check(held_before[d] == expected, $sformatf(
              "next run: dom_clk[%0d] gave %0d capture edges in %0d captures, expected %0d", d,
              held_before[d], loads, expected));
      end
      cs_report("after the late capture");
    end else begin
      lbist_start(MASTER_APB, cfg);
      wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
      check(seen, "bist_done did not rise in the run after the late capture");
      if (!seen) return;
      clb_model_run_complete();
      wait_pclk_cycles(8);
      lbist_check_result(MASTER_APB, cfg, 1'b0);
      check(window_errors == 0, "capture edges of the next run differ from the new PULSE_CFG");
      $display("next run: PULSE_CFG %08h, signature %016h", cfg.pulses,
               clb_model_expected_signature());
    end
    status_peek(status);
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b0,
          $sformatf("STATUS %08h after the run that followed the late capture", status));
  endtask
