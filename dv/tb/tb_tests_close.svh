  // shift pulses after a capture window that closes in its last cycles

  `TB_TEST(capture_close_shift)

  // bist_clk pulses of each domain at every engine edge of a run
  bit close_watch = 1'b0;
  lbist_cfg_t close_cfg;
  int close_cycle = -1;
  int close_edge_pulses[NUM_DOMAINS];
  int close_full_shifts = 0;
  int close_partial_shifts = 0;
  int close_first_empty = -1;
  int close_done_cycle = -1;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_close_pulses
    always @(posedge dom_clk[d]) if (close_watch && $time == last_bist_rise) close_edge_pulses[d]++;
  end

  // shift number of a cycle in the LBIST schedule, -1 for every other cycle
  function automatic int close_shift_of(int cycle);
    int period = close_cfg.length + 2 * close_cfg.settle + close_cfg.window;
    int first = 4 + close_cfg.settle;
    int pattern;
    int offset;
    if (cycle < first) return -1;
    pattern = (cycle - first) / period;
    offset = (cycle - first) % period;
    if (pattern > close_cfg.patterns || offset >= close_cfg.length) return -1;
    return pattern * close_cfg.length + offset;
  endfunction

  // A shift cycle pulses every domain once, or none once the run has ended. Every other cycle
  // pulses none. A cycle of -1 stands for any edge before the load.
  function automatic void close_check_edge(int cycle);
    logic [NUM_DOMAINS-1:0] pulsed;
    int shift = close_shift_of(cycle);
    string where = cycle < 0 ? "before the load" : $sformatf("at the end of cycle %0d", cycle);
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      pulsed[d] = close_edge_pulses[d] > 0;
      if (close_edge_pulses[d] > 1)
        fail($sformatf("dom_clk[%0d] pulsed %0d times %s", d, close_edge_pulses[d], where));
      close_edge_pulses[d] = 0;
    end

    if (shift < 0) begin
      if (pulsed != '0)
        fail($sformatf("dom_clk %b pulsed from bist_clk %s, which ends no shift cycle", pulsed,
                       where));
    end else if (&pulsed) begin
      close_full_shifts++;
      if (close_first_empty >= 0)
        fail($sformatf("shift %0d pulsed %s after the shift cycle %0d had no pulse", shift, where,
                       close_first_empty));
    end else if (pulsed == '0) begin
      if (close_first_empty < 0) close_first_empty = cycle;
    end else begin
      close_partial_shifts++;
      fail($sformatf("window %0d: shift %0d %s pulsed dom_clk %b only", close_cfg.window, shift,
                     where, pulsed));
    end
  endfunction

  // cut_scan_en first rises at the edge that begins cycle 2
  always @(negedge bist_clk) begin
    if (close_watch) begin
      if (close_cycle >= 0) begin
        close_check_edge(close_cycle);
        close_cycle++;
        if (bist_done === 1'b1 && close_done_cycle < 0) close_done_cycle = close_cycle;
      end else begin
        close_check_edge(-1);
        if (cut_scan_en === 1'b1) begin
          check(last_bist_rise == $time - bist_half, "cut_scan_en rose off a bist_clk edge");
          close_cycle = 2;
        end
      end
    end
  end

  function automatic void close_arm(lbist_cfg_t cfg);
    close_cfg = cfg;
    close_cycle = -1;
    close_full_shifts = 0;
    close_partial_shifts = 0;
    close_first_empty = -1;
    close_done_cycle = -1;
    foreach (close_edge_pulses[d]) close_edge_pulses[d] = 0;
    close_watch = 1'b1;
  endfunction

  // run totals
  int close_runs = 0;
  int close_timeouts = 0;
  int close_lost_runs = 0;

  // One run with the given window. Only CAPTURE_CFG is written, the rest of the configuration
  // stays from the last full setup.
  task automatic close_run(lbist_cfg_t cfg, output bit timed_out);
    logic [31:0] status;
    bit seen;
    int shifts;
    reg_write_ok(MASTER_APB, ADDR_CAPTURE_CFG,
                 32'(cfg.window) | (32'(cfg.rotate) << 12) | (32'(cfg.domains) << 16));
    close_arm(cfg);
    lbist_start(MASTER_APB, cfg);
    wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
    check(seen, $sformatf("window %0d: bist_done did not rise", cfg.window));
    timed_out = 1'b0;
    if (!seen) begin
      close_watch = 1'b0;
      return;
    end

    // the outcome decides what the model is told
    status_peek(status);
    timed_out = status[STATUS_CAPTURE_TIMEOUT_BIT] === 1'b1;
    check(timed_out || status[STATUS_FAIL_BIT] !== 1'b1 ||
          cfg.expect_value !== clb_model_expected_signature(),
          $sformatf("window %0d: FAIL without CAPTURE_TIMEOUT from a good core, STATUS %08h",
                    cfg.window, status));
    if (timed_out) clb_model_capture_timeout();
    else clb_model_run_complete();
    lbist_check_result(MASTER_APB, cfg, timed_out);
    close_watch = 1'b0;

    // shifts against the schedule
    shifts = close_full_shifts;
    if (timed_out) begin
      check(shifts % cfg.length == 0 && shifts >= cfg.length && shifts <= cfg.patterns * cfg.length,
            $sformatf("window %0d: %0d shifts before the capture timeout, not whole loads",
                      cfg.window, shifts));
    end else begin
      check(shifts == (cfg.patterns + 1) * cfg.length,
            $sformatf("window %0d: %0d shift cycles pulsed every domain, expected %0d",
                      cfg.window, shifts, (cfg.patterns + 1) * cfg.length));
      check(close_done_cycle == run_cycles_formula(cfg),
            $sformatf("window %0d: bist_done first high in cycle %0d, expected %0d", cfg.window,
                      close_done_cycle, run_cycles_formula(cfg)));
    end

    close_runs++;
    if (timed_out) close_timeouts++;
    if (close_partial_shifts > 0) close_lost_runs++;
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
  endtask

  // Least window that the specification promises never times out: one cycle more than the
  // handshake bounds of the domains a window captures, each 10 bist_clk cycles plus
  // PULSES[d] + 9 func_clk periods rounded up.
  function automatic int close_window_bound(lbist_cfg_t cfg);
    int total = 0;
    int longest = 0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cfg.domains[d]) begin
        int periods = 32'(cfg.pulses[2*d+:2]) + 9;
        int span = 10 + (periods * func_half[d] + bist_half - 1) / bist_half;
        total += span;
        if (span > longest) longest = span;
      end
    end
    return 1 + (cfg.rotate ? longest : total);
  endfunction

  // Every configuration first runs with a window that is ample and sets EXPECT to the model's
  // signature. A window of 0 must time out, and a bisection then finds the least window that
  // completed once. The sweep runs windows from spread below to spread above it.
  task automatic close_configuration(lbist_cfg_t cfg, int sweep, int spread);
    bit timed_out;
    int low = 0;
    int high;
    int least;
    int timeouts = close_timeouts;
    int lost = close_lost_runs;
    int runs = close_runs;
    string mode = cfg.rotate ? "ROTATE" : "SEQUENTIAL";

    cfg.window = capture_window(cfg);
    high = cfg.window;
    lbist_configure(MASTER_APB, cfg);
    close_run(cfg, timed_out);
    check(!timed_out, $sformatf("ample window %0d timed out", cfg.window));
    cfg.expect_value = clb_model_expected_signature();
    reg_write_ok(MASTER_APB, ADDR_EXPECT_LO, cfg.expect_value[31:0]);
    reg_write_ok(MASTER_APB, ADDR_EXPECT_HI, cfg.expect_value[63:32]);

    cfg.window = 0;
    close_run(cfg, timed_out);
    check(timed_out, "a window of 0 cycles did not time out");

    while (high - low > 1) begin
      cfg.window = (low + high) / 2;
      close_run(cfg, timed_out);
      if (timed_out) low = cfg.window;
      else high = cfg.window;
    end
    least = high;

    check(least <= close_window_bound(cfg),
          $sformatf("least window %0d above the bound %0d", least, close_window_bound(cfg)));

    for (int run = 0; run < sweep; run++) begin
      cfg.window = least - spread + run % (2 * spread + 1);
      if (cfg.window < 0) cfg.window = 0;
      close_run(cfg, timed_out);
      check(!timed_out || cfg.window < close_window_bound(cfg),
            $sformatf("window %0d timed out, bound %0d", cfg.window, close_window_bound(cfg)));
    end

    $display("domains %b pulses %h %s: least window %0d, bound %0d",
             cfg.domains[NUM_DOMAINS-1:0], cfg.pulses, mode, least, close_window_bound(cfg));
    $display("  %0d runs, %0d timed out, %0d lost a shift pulse", close_runs - runs,
             close_timeouts - timeouts, close_lost_runs - lost);
  endtask

  function automatic lbist_cfg_t close_base_cfg();
    lbist_cfg_t cfg;
    cfg.length = plusarg_int("length", 4);
    cfg.patterns = plusarg_int("patterns", 3);
    cfg.settle = plusarg_int("settle", 0);
    cfg.rotate = 1'b0;
    cfg.domains = '0;
    cfg.pulses = '0;
    cfg.toggle = 1'b0;
    cfg.weight = 0;
    cfg.toggle_seed = 16'($urandom_range(1, 16'hFFFF));
    cfg.seed = {$urandom, $urandom} | 64'd1;
    cfg.expect_value = {$urandom, $urandom};
    cfg.window = 0;
    return cfg;
  endfunction

  task automatic test_capture_close_shift();
    lbist_cfg_t cfg;
    int configurations = plusarg_int("configurations", 3);
    int probe_sweep = plusarg_int("probe_sweep", 40);
    int sweep = plusarg_int("sweep", 12);
    int spread = plusarg_int("spread", 3);
    int slow = 1;
    enter_test_mode(MASTER_APB, 1'b0);

    // one slow domain with four pulses, the others at 1 GHz
    for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 1000);
    set_func_period(slow, plusarg_int("slow_period", 2180));
    cfg = close_base_cfg();
    cfg.domains[slow] = 1'b1;
    cfg.pulses[2*slow+:2] = 2'd3;
    close_configuration(cfg, probe_sweep, spread);

    // a few domains near the bist_clk rate
    for (int k = 0; k < configurations; k++) begin
      int count = $urandom_range(1, NUM_DOMAINS < 3 ? NUM_DOMAINS : 3);
      cfg = close_base_cfg();
      cfg.rotate = $urandom_range(0, 1) != 0;
      for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 1000);
      while ($countones(cfg.domains) < count) begin
        int d = $urandom_range(0, NUM_DOMAINS - 1);
        cfg.domains[d] = 1'b1;
        cfg.pulses[2*d+:2] = 2'($urandom_range(0, 3));
        set_func_period(d, $urandom_range(14 * bist_half / 10, 26 * bist_half / 10));
      end
      close_configuration(cfg, sweep, spread);
    end

    $display("capture_close_shift: %0d runs, %0d timed out, %0d lost a shift pulse", close_runs,
             close_timeouts, close_lost_runs);
  endtask
