  // compressed scan with capture windows near the least length that completes
  `TB_TEST(cs_capture_close_shift)

  // planned shift cycles, each tagged with its load and shift
  int cs_close_shift_tag[int];
  bit cs_close_armed = 1'b0;
  int cs_close_bist_pulses[NUM_DOMAINS];
  int cs_close_shift_checked = 0;
  int cs_close_pulse_errors = 0;

  // capture sequence under watch, numbered from START
  int cs_close_sequence = 0;
  int cs_close_window_begin = 0;
  int cs_close_window_end = -1;
  int cs_close_verdict_cycle = -1;
  bit cs_close_timed_out = 1'b0;
  logic [31:0] cs_close_pulse_cfg = '0;
  int cs_close_window_pulses[NUM_DOMAINS];
  int cs_close_stray_pulses[NUM_DOMAINS];
  int cs_close_last_pulse = -1;
  int cs_close_completed = 0;
  int cs_close_margins[int];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cs_close_pulses
    always @(posedge dom_clk[d]) begin
      if (cs_close_armed && cut_test_mode === 1'b1) begin
        if ($time == last_bist_rise) cs_close_bist_pulses[d]++;
        else if (cs_cycle >= cs_close_window_begin && cs_cycle <= cs_close_window_end) begin
          cs_close_window_pulses[d]++;
          cs_close_last_pulse = cs_cycle;
        end else cs_close_stray_pulses[d]++;
      end
    end
  end

  // The rising edge of bist_clk before this falling edge ended cycle cs_cycle - 1.
  always @(negedge bist_clk) begin
    if (cs_close_armed) begin
      cs_close_check_shift(cs_cycle - 1);
      if (cs_cycle == cs_close_verdict_cycle) cs_close_verdict();
    end
    foreach (cs_close_bist_pulses[d]) cs_close_bist_pulses[d] = 0;
  end

  function automatic int cs_close_expected_pulses(int capture_index, int domain);
    if (((clb_model_capture_domains(capture_index) >> domain) & 1) == 0) return 0;
    return 32'(cs_close_pulse_cfg[2*domain+:2]) + 1;
  endfunction

  function automatic void cs_close_clear_pulses();
    foreach (cs_close_window_pulses[d]) begin
      cs_close_window_pulses[d] = 0;
      cs_close_stray_pulses[d] = 0;
    end
    cs_close_last_pulse = -1;
  endfunction

  function automatic void cs_close_check_shift(int cycle);
    bit shift = cs_close_shift_tag.exists(cycle);
    int tag = shift ? cs_close_shift_tag[cycle] : 0;
    string where;
    if (shift) begin
      cs_close_shift_tag.delete(cycle);
      cs_close_shift_checked++;
      where = $sformatf("shift %0d of load %0d", tag % 65536, tag / 65536);
    end else begin
      where = "no shift";
    end
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cs_close_bist_pulses[d] == int'(shift)) continue;
      cs_close_pulse_errors++;
      if (cs_close_pulse_errors <= 8)
        fail($sformatf("cycle %0d, %s, %0d after a window: dom_clk[%0d] %0d shift pulses, not %0d",
                       cycle, where, cycle - cs_close_window_end, d, cs_close_bist_pulses[d],
                       int'(shift)));
    end
  endfunction

  // In the first shift cycle of the next load cut_scan_en tells whether the window closed in
  // time. After a timeout the engine ignores the load the tester has already begun.
  function automatic void cs_close_verdict();
    cs_close_verdict_cycle = -1;
    if (cut_scan_en !== 1'b1) begin
      cs_close_timed_out = 1'b1;
      cs_close_shift_tag.delete();
      cs_loose_from = cs_cycle;
      cs_loose = 1'b1;
      return;
    end
    check(bist_done !== 1'b1,
          $sformatf("capture sequence %0d: bist_done high with the next load shifting",
                    cs_close_sequence));
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int expected = cs_close_expected_pulses(cs_close_sequence, d);
      if (cs_close_window_pulses[d] != expected)
        fail($sformatf("capture %0d: dom_clk[%0d] gave %0d capture pulses, expected %0d",
                       cs_close_sequence, d, cs_close_window_pulses[d], expected));
      if (cs_close_stray_pulses[d] != 0)
        fail($sformatf("capture %0d: dom_clk[%0d] gave %0d func_clk pulses after the window",
                       cs_close_sequence, d, cs_close_stray_pulses[d]));
    end
    if (cs_close_last_pulse >= 0) begin
      int margin = cs_close_window_end - cs_close_last_pulse;
      cs_close_margins[margin] = cs_close_margins.exists(margin) ? cs_close_margins[margin] + 1 : 1;
    end
    cs_close_clear_pulses();
    cs_close_completed++;
    cs_close_sequence++;
  endfunction

  // the earliest cycle in which the tester can raise the pin from here
  function automatic int cs_close_next_rise();
    return cs_ready > cs_cycle ? cs_ready : cs_cycle + 1;
  endfunction

  // the capture sequence of the load that has just fallen
  function automatic void cs_close_plan_window();
    foreach (cs_close_stray_pulses[d])
      check(cs_close_stray_pulses[d] == 0,
            $sformatf("dom_clk[%0d] gave %0d func_clk pulses before capture window %0d", d,
                      cs_close_stray_pulses[d], cs_close_sequence));
    cs_close_clear_pulses();
    cs_close_window_begin = cs_fall + 1;
    cs_close_window_end = cs_fall + cs_window;
    cs_close_verdict_cycle = cs_close_next_rise() + 1 + cs_init;
  endfunction

  // Late pulses of the cut sequence are counted until the run has ended. A request that was
  // raised gives all its pulses or none, and no later domain gets a request.
  task automatic cs_close_timeout(lbist_cfg_t cfg, string what);
    logic [31:0] status;
    bit seen;
    bit cut = 1'b0;
    wait_bist_done(2000, seen);
    check(seen, {what, ": bist_done did not rise after the capture timeout"});
    wait_bist_cycles(32);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      int pulses = cs_close_window_pulses[d] + cs_close_stray_pulses[d];
      int expected = cs_close_expected_pulses(cs_close_sequence, d);
      check(pulses == 0 || pulses == expected,
            $sformatf("%s: dom_clk[%0d] gave %0d pulses in cut capture %0d, expected 0 or %0d",
                      what, d, pulses, cs_close_sequence, expected));
      if (expected == 0 || cfg.rotate) continue;
      check(!cut || pulses == 0,
            $sformatf("%s: dom_clk[%0d] captured after an earlier domain's handshake was cut",
                      what, d));
      if (pulses == 0) cut = 1'b1;
    end
    cs_close_clear_pulses();

    status_peek(status);
    check(status[STATUS_BUSY_BIT] === 1'b0 && status[STATUS_DONE_BIT] === 1'b1 &&
          status[STATUS_PASS_BIT] === 1'b0 && status[STATUS_FAIL_BIT] === 1'b1 &&
          status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b1 &&
          status[STATUS_CAPTURE_OVERRUN_BIT] === 1'b0 && status[STATUS_CLOCK_ERROR_BIT] === 1'b0,
          $sformatf("%s: STATUS %08h after a capture timeout", what, status));
    check(bist_done === 1'b1 && bist_pass === 1'b0 && cut_scan_en === 1'b0,
          $sformatf("%s: bist_done %b bist_pass %b cut_scan_en %b after a capture timeout", what,
                    bist_done, bist_pass, cut_scan_en));
    clb_model_capture_timeout();
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
    check(cs_expect_value.size() == 0,
          $sformatf("%s: %0d unload cycles never checked", what, cs_expect_value.size()));
  endtask

  // One START with at most `loads` loads, each raised in the earliest cycle after the capture
  // sequence before it. The run ends at a capture timeout or with STOP after the last capture.
  task automatic cs_close_run(lbist_cfg_t cfg, int loads, output bit timed_out);
    int high = cs_init + cfg.length;
    int last_verdict = -1;
    logic [31:0] status;
    string what = $sformatf("window %0d", cfg.window);
    cs_window = cfg.window;
    reg_write_ok(MASTER_APB, ADDR_CAPTURE_CFG, 32'(cfg.window) | (32'(cfg.rotate) << 12) |
                 (32'(cfg.domains) << 16));
    cs_loose = 1'b0;
    cs_close_sequence = 0;
    cs_close_timed_out = 1'b0;
    cs_start();

    for (int k = 0; k < loads && !cs_close_timed_out; k++) begin
      int rise = cs_close_next_rise();
      int load = cs_load_count;
      for (int s = 0; s < cfg.length; s++)
        cs_close_shift_tag[rise+1+cs_init+s] = load * 65536 + s;
      cs_load(cs_random_words(high), high, 0);
      check(cs_fall == rise + high,
            $sformatf("%s: load %0d rose in cycle %0d, planned %0d", what, load, cs_fall - high,
                      rise));
      if (cs_close_timed_out) break;
      cs_close_plan_window();
      last_verdict = cs_close_verdict_cycle;
      if (cfg.window >= 2) cs_check_plain_load($sformatf("%s, load %0d", what, load));
    end
    if (!cs_close_timed_out) cs_to_cycle(last_verdict + 1);
    timed_out = cs_close_timed_out;

    if (timed_out) begin
      cs_close_timeout(cfg, what);
      return;
    end
    cs_check_overrun(1'b0, what);
    cs_stop();
    wait_bist_cycles(4);
    status_peek(status);
    check(status[STATUS_DONE_BIT] === 1'b0 && status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b0,
          $sformatf("%s: STATUS %08h after STOP", what, status));
    check(cut_scan_en === 1'b0, {what, ": cut_scan_en high after STOP"});
    check(cs_expect_value.size() == 0,
          $sformatf("%s: %0d unload cycles never checked", what, cs_expect_value.size()));
  endtask

  // With SE_SETTLE 0 a capture sequence is its window alone, and the first shift after it comes
  // INIT_CYCLES + 1 cycles after the window. The window steps down after every run of `steady`
  // loads that completes and up after every timeout, so most captures end close to its end.
  task automatic test_cs_capture_close_shift();
    lbist_cfg_t cfg;
    int target = plusarg_int("sequences", 80);
    int steady = plusarg_int("steady", 10);
    int standard;
    int window;
    int runs = 0;
    int timeouts = 0;
    int completed_at[int];
    int timeouts_at[int];
    bit timed_out;
    int short_windows[2] = '{0, 4};

    // clocks
    set_func_period(NUM_DOMAINS - 1, plusarg_int("last_period", 2700));
    set_func_period(NUM_DOMAINS - 2, plusarg_int("second_period", 2180));
    cfg = lbist_cfg_from_plusargs();
    cfg.settle = 0;
    cfg.length = plusarg_int("length", 8);
    if (!$test$plusargs("pulses=")) cfg.pulses = $urandom & ((1 << (2 * NUM_DOMAINS)) - 1);
    standard = capture_window(cfg);
    // the least window that completes lies about a sixth below the bound
    window = plusarg_int("window_start", close_window_bound(cfg) * 5 / 6);
    cs_close_pulse_cfg = cfg.pulses;
    $display("%s, domains %02h, PULSE_CFG %04h: bound %0d cycles, standard window %0d",
             cfg.rotate ? "ROTATE" : "SEQUENTIAL", cfg.domains, cfg.pulses,
             close_window_bound(cfg), standard);

    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, 0);
    expect_start_refused(MASTER_APB, "INIT_CYCLES 0");
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_close_armed = 1'b1;

    // No handshake fits in 4 cycles, because done crosses to bist_clk twice through a
    // synchronizer of two flops.
    foreach (short_windows[i]) begin
      cfg.window = short_windows[i];
      cs_close_run(cfg, 2, timed_out);
      check(timed_out, $sformatf("window %0d did not time out", cfg.window));
    end

    // staircase
    while (cs_close_completed < target && runs < 4 * target) begin
      int completed_before = cs_close_completed;
      cfg.window = window;
      cs_close_run(cfg, steady, timed_out);
      runs++;
      if (!completed_at.exists(window)) begin
        completed_at[window] = 0;
        timeouts_at[window] = 0;
      end
      completed_at[window] += cs_close_completed - completed_before;
      if (timed_out) begin
        timeouts++;
        timeouts_at[window]++;
        check(window < close_window_bound(cfg),
              $sformatf("capture timeout with a window of %0d cycles, bound %0d", window,
                        close_window_bound(cfg)));
        if (window >= standard) break;
        window++;
      end else if (window > 5) begin
        window--;
      end
    end
    cs_close_armed = 1'b0;

    foreach (completed_at[w])
      $display("window %0d: %0d capture sequences completed, %0d timed out", w, completed_at[w],
               timeouts_at[w]);
    foreach (cs_close_margins[m])
      $display("last capture pulse %0d cycles before the window end: %0d sequences", m,
               cs_close_margins[m]);
    $display("%0d runs, %0d capture sequences completed, %0d timeouts, %0d shift cycles checked",
             runs, cs_close_completed, timeouts, cs_close_shift_checked);
    check(cs_close_completed >= target,
          $sformatf("%0d capture sequences completed, %0d wanted", cs_close_completed, target));
    check(timeouts > 0, "no window of the staircase timed out");
    check(cs_close_shift_checked > 0, "no shift cycle checked");
    cs_report("capture close");
  endtask
