  // a second reset landing in the flush that follows a reset of one master

  bit flush_bound = 1'b0;

  // second reset at an absolute time, in a process of its own
  bit second_reset_armed = 1'b0;
  bit second_reset_done = 1'b0;
  bit second_reset_engine = 1'b1;
  time second_reset_at = 0;
  int second_reset_width = 0;

  initial begin
    forever begin
      wait (second_reset_armed);
      if (second_reset_at > $time) #(second_reset_at - $time);
      if (second_reset_engine) begin
        pulse_bist_reset(second_reset_width);
      end else begin
        tck_hold_tms = 1'b1;
        tms = 1'b1;
        trst_n = 1'b0;
        #(second_reset_width);
        trst_n = 1'b1;
      end
      second_reset_done = 1'b1;
      second_reset_armed = 1'b0;
    end
  end

  function automatic void schedule_second_reset(bit engine, time at, int width);
    second_reset_engine = engine;
    second_reset_at = at;
    second_reset_width = width;
    second_reset_done = 1'b0;
    second_reset_armed = 1'b1;
  endfunction

  // The bist_clk period is +ratio percent of the master's clock period, or +bist_mhz sets it.
  // TCK keeps its 50 MHz. In the TAP runs pclk, which only reads back there, is slowed to
  // 50 MHz or to an eighth of bist_clk, so that an APB read never reaches its time-out.
  task automatic flush_clocks(int master, int ratio);
    for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 200_000 + 400 * d);
    if (master == MASTER_TAP) begin
      tck_half = 10_000;
      bist_half = ratio * tck_half / 1000 * 10 + 10;
      pclk_half = bist_half / 80 * 10 > 10_010 ? bist_half / 80 * 10 + 10 : 10_010;
    end else begin
      bist_half = ratio * pclk_half / 1000 * 10 + 10;
    end
    if (plusarg_int("bist_mhz", 0) > 0)
      bist_half = 500_000 / plusarg_int("bist_mhz", 0) / 10 * 10;
    wait_bist_cycles(4);
  endtask

  // one apb transfer, checked against the model and the time-out
  task automatic flush_apb_access(bit write, int word_addr, logic [31:0] wdata, logic [3:0] strb,
                                  bit expect_ok, string label, output int cycles);
    logic [31:0] rdata;
    bit error;
    apb_transfer(write, word_addr * 4, wdata, strb, rdata, error, cycles);
    check(cycles <= APB_TIMEOUT_CYCLES,
          $sformatf("%s: %s of %03h took %0d pclk", label, write ? "write" : "read",
                    word_addr * 4, cycles));
    check(!expect_ok || !error,
          $sformatf("%s: %s of %03h ended with PSLVERR after %0d pclk", label,
                    write ? "write" : "read", word_addr * 4, cycles));
    if (write) model_write(MASTER_APB, word_addr, wdata, strb, error);
    else model_read(MASTER_APB, word_addr, rdata, error);
  endtask

  // presetn, then bist_rst_n or presetn again `delay` ps after its release, then at once a
  // transfer and a few more
  task automatic flush_point_apb(bit engine, int delay, int width, bit write_first, bit power_up,
                                 string label, output int first_cycles);
    logic [31:0] value = $urandom;
    logic [31:0] other = $urandom;
    int cycles;
    flush_apb_access(1'b1, ADDR_SEED_LO, ~value, 4'hF, 1'b1, {label, ", before"}, cycles);
    flush_apb_access(1'b1, ADDR_SEED_HI, ~other, 4'hF, 1'b1, {label, ", before"}, cycles);

    // the two resets
    @(negedge pclk);
    presetn = 1'b0;
    if (power_up) begin
      bist_rst_n = 1'b0;
      repeat (2) @(posedge bist_clk);
      #(10 * ($urandom % (bist_half / 10)));
      bist_rst_n = 1'b1;
      clb_model_engine_reset();
      repeat ($urandom % 3) @(posedge pclk);
    end
    repeat (2) @(posedge pclk);
    @(negedge pclk);
    presetn = 1'b1;
    #(delay);
    if (engine) begin
      pulse_bist_reset(width);
      clb_model_engine_reset();
    end else begin
      presetn = 1'b0;
      repeat (width) @(posedge pclk);
      @(negedge pclk);
      presetn = 1'b1;
    end

    // first transfer in the first pclk cycle after the second reset
    flush_apb_access(write_first, ADDR_SEED_LO, value, 4'hF, 1'b1, {label, ", first transfer"},
                     first_cycles);

    // more transfers, each to complete once and whole
    flush_apb_access(1'b1, ADDR_SEED_HI, other, 4'hF, 1'b1, label, cycles);
    flush_apb_access(1'b1, ADDR_SEED_LO, value ^ 32'h00FF_FF00, 4'b0110, 1'b1, label, cycles);
    flush_apb_access(1'b0, ADDR_SEED_LO, 32'd0, 4'h0, 1'b1, label, cycles);
    flush_apb_access(1'b0, ADDR_SEED_HI, 32'd0, 4'h0, 1'b1, label, cycles);
    flush_apb_access(1'b1, ADDR_ID, 32'hFFFF_FFFF, 4'hF, 1'b0, label, cycles);
    flush_apb_access(1'b0, ADDR_ID_CHAINS, 32'd0, 4'h0, 1'b1, label, cycles);

    // nothing applied late or twice
    wait_pclk_cycles(40 + 8 * bist_half / pclk_half);
    flush_apb_access(1'b0, ADDR_SEED_LO, 32'd0, 4'h0, 1'b1, {label, ", later"}, cycles);
    flush_apb_access(1'b0, ADDR_SEED_HI, 32'd0, 4'h0, 1'b1, {label, ", later"}, cycles);
  endtask

  // Test-Logic-Reset by TMS, entered at the first rising edge of tck at or after `at`, the
  // first low phase stretched to place it, then `hold` more cycles in it
  task automatic tap_reset_at(time at, int hold);
    time extra = at > $time + time'(5 * tck_half) ? at - $time - time'(5 * tck_half) : 0;
    while (extra >= time'(2 * tck_half)) begin
      tap_clock_cycle(1'b0, 0);
      extra -= time'(2 * tck_half);
    end
    tap_clock_cycle(1'b1, int'(extra));
    repeat (2 + hold) tap_clock_cycle(1'b1, 0);
    check(tap_state == TAP_RESET, "tap table not in Test-Logic-Reset after TMS");
  endtask

  // Run-Test/Idle cycles after Update-DR that cover 9 tck plus 15 bist_clk periods
  function automatic int first_access_bound_tap_reset();
    return 9 + (30 * bist_half + 2 * tck_half - 1) / (2 * tck_half);
  endfunction

  // Test-Logic-Reset by trst_n or TMS, then bist_rst_n or a second Test-Logic-Reset `delay` ps
  // after the edge that leaves it, then at once a REG_ACCESS write and a few more accesses
  task automatic flush_point_tap(bit engine, int delay, int width, bit first_trst,
                                 bit second_trst, int hold, string label);
    logic [31:0] value = $urandom;
    logic [31:0] other = $urandom;
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
    logic [63:0] data_out;
    logic [31:0] rdata;
    logic [1:0] status;
    logic bit_out;
    bit error;
    int cycles;
    int idle;
    time left;
    flush_apb_access(1'b1, ADDR_SEED_LO, ~value, 4'hF, 1'b1, {label, ", before"}, cycles);

    // first reset
    if (first_trst) begin
      tms = 1'b1;
      trst_n = 1'b0;
      #(3000);
      trst_n = 1'b1;
      tap_move(1'b1);
    end else begin
      tap_reset_by_tms();
    end
    tap_move(1'b0);
    left = last_tck_rise;

    // second reset
    // An engine reset still to come when the write has been shifted is waited for in Pause-DR.
    if (engine) begin
      schedule_second_reset(1'b1, left + time'(delay), width);
    end else if (second_trst) begin
      schedule_second_reset(1'b0, left + time'(delay), width);
      while (!second_reset_done) tap_clock_cycle(1'b0, 0);
      repeat (hold) tap_clock_cycle(1'b1, 0);
      tck_hold_tms = 1'b0;
    end else begin
      tap_reset_at(left + time'(delay), hold);
    end
    tap_set_ir(IR_REG_ACCESS);
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    while (engine && !second_reset_done) tap_move(1'b0);
    if (engine) clb_model_engine_reset();
    tap_walk(TAP_UPDATE_DR, 1'b0);

    // completed within the bound of the last reset
    // An engine reset early in the flush of Test-Logic-Reset misses its own bound, which
    // reset_in_flush_bound checks. The sweep adds the bound of Test-Logic-Reset to it, so that
    // it still fails on a hang alone.
    idle = first_access_bound_tap_reset();
    if (engine) begin
      idle = first_access_bound_tap("bist");
      if (!flush_bound) idle += 10 + (16 * bist_half + 2 * tck_half - 1) / (2 * tck_half);
    end
    repeat (idle) tap_move(1'b0);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    status = data_out[33:32];
    check(status == ACCESS_OK && data_out[31:0] === 32'd0,
          $sformatf("%s: first write status %0d data %08h after %0d tck in Run-Test/Idle", label,
                    status, data_out[31:0], idle));
    if (status == ACCESS_OK) begin
      model_write(MASTER_TAP, ADDR_SEED_LO, value, 4'hF, 1'b0);
      tap_idle(tap_access_idle());
    end else begin
      tap_idle(64 * bist_half / tck_half);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      tap_idle(tap_access_idle());
      apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
      $display("%s: status %0d a further 64 bist_clk periods later, SEED_LO %08h", label,
               data_out[33:32], rdata);
      if (!error) resolve_write(MASTER_TAP, ADDR_SEED_LO, ~value, value, rdata);
    end

    // more accesses through the tap, and reads through the apb
    tap_write(ADDR_SEED_HI, other, error);
    check(!error, $sformatf("%s: tap write of SEED_HI refused", label));
    tap_read(ADDR_SEED_LO, rdata, error);
    check(!error, $sformatf("%s: tap read of SEED_LO refused", label));
    tap_read(ADDR_SEED_HI, rdata, error);
    check(!error, $sformatf("%s: tap read of SEED_HI refused", label));
    flush_apb_access(1'b0, ADDR_SEED_LO, 32'd0, 4'h0, 1'b1, label, cycles);

    // nothing applied late or twice
    wait_pclk_cycles(20 + 8 * bist_half / pclk_half);
    flush_apb_access(1'b0, ADDR_SEED_LO, 32'd0, 4'h0, 1'b1, {label, ", later"}, cycles);
    flush_apb_access(1'b0, ADDR_SEED_HI, 32'd0, 4'h0, 1'b1, {label, ", later"}, cycles);
  endtask

  // A reset of one master, then, at a delay swept over its flush, bist_rst_n or a second reset of
  // that master, then at once an access of that master and a few more. Even points give the
  // engine reset and odd ones the master's own.
  task automatic test_reset_in_flush();
    int master = master_from_plusargs();
    int ratio = plusarg_int("ratio", 200);
    string second = "both";
    int window;
    int start;
    int step;
    int delays;
    int runs[2] = '{0, 0};
    int longest[2] = '{0, 0};
    void'($value$plusargs("second=%s", second));
    flush_clocks(master, ratio);
    if (master == MASTER_APB) window = 22 * pclk_half + 24 * bist_half;
    else window = 20 * tck_half + 24 * bist_half;
    window = plusarg_int("window", window);
    start = plusarg_int("start", 0);
    step = plusarg_int("step", bist_half / 2) / 10 * 10;
    delays = (window - start) / step + 1;
    $display("reset in flush, %s, bist_clk half %0d ps: %0d delays %0d ps apart from %0d ps",
             master == MASTER_APB ? "apb" : "tap", bist_half, delays, step, start);

    for (int p = 0; p < 2 * delays; p++) begin
      bit engine = p % 2 == 0;
      int delay = start + (p / 2) * step + 10 * ($urandom % (step / 10));
      string label;
      if (!sweep_selected(p / 2) || (engine ? second == "master" : second == "bist")) continue;
      if (master == MASTER_APB) begin
        int longest_width = (p / 2) % 4 == 3 ? 5 * bist_half : 2 * pclk_half;
        int width = engine ? 100 + 10 * ($urandom % (longest_width / 10)) : (p / 2) % 3;
        bit write_first = (p / 2) % 2 == 0;
        int cycles;
        label = $sformatf("%s %0d ps after presetn, %s, bist_clk half %0d ps",
                          engine ? "bist_rst_n" : "presetn", delay,
                          engine ? $sformatf("%0d ps", width) : $sformatf("%0d edges", width),
                          bist_half);
        flush_point_apb(engine, delay, width, write_first, plusarg_int("power_up", 0) != 0, label,
                        cycles);
        if (cycles > longest[engine]) longest[engine] = cycles;
        if (flush_bound) begin
          int bound = engine ? first_access_bound_engine() : first_access_bound_presetn();
          check(cycles <= bound, $sformatf("%s: first transfer took %0d pclk, bound %0d", label,
                                           cycles, bound));
        end
      end else begin
        bit first_trst = $urandom % 2 == 1;
        bit second_trst = $urandom % 2 == 1;
        int hold = $urandom % 3;
        int width = engine ? 400 + 10 * ($urandom % (4 * bist_half / 10)) :
            2000 + 10 * ($urandom % 300);
        label = $sformatf("%s %0d ps after %s, %0d ps, bist_clk half %0d ps",
                          engine ? "bist_rst_n" : second_trst ? "trst_n" : "tms reset", delay,
                          first_trst ? "trst_n" : "tms reset", width, bist_half);
        flush_point_tap(engine, delay, width, first_trst, second_trst, hold, label);
      end
      if (trace) $display("%0t %s", $time, label);
      runs[engine]++;
    end
    if (master == MASTER_APB)
      $display("reset in flush, apb: %0d points with bist_rst_n, first transfer up to %0d pclk, %s",
               runs[1], longest[1], $sformatf("%0d with presetn, up to %0d pclk", runs[0],
                                              longest[0]));
    else
      $display("reset in flush, tap: %0d points with bist_rst_n, %0d with Test-Logic-Reset",
               runs[1], runs[0]);
    check(runs[0] + runs[1] > 0, "no point of the sweep was run");
  endtask

  // The same sweep with the bound of the last reset alone, which for the apb is given at
  // 250 MHz pclk and 400 MHz bist_clk only.
  task automatic test_reset_in_flush_bound();
    flush_bound = 1'b1;
    if (master_from_plusargs() == MASTER_APB && plusarg_int("bist_mhz", 0) != 400)
      fail("the apb bounds need +bist_mhz=400");
    test_reset_in_flush();
  endtask

  // presetn or bist_rst_n with bist_clk stopped, then transfers from the first pclk cycle after
  // the reset ends, each to end with PSLVERR by cycle 256
  task automatic test_apb_reset_timeout();
    logic [31:0] rdata;
    bit error;
    int cycles;
    for (int t = 0; t < 6; t++) begin
      bit engine = t % 2 == 1;
      string label = $sformatf("%s with bist_clk stopped, transfer %0d pclk after",
                               engine ? "bist_rst_n" : "presetn", t / 2);
      @(negedge bist_clk);
      bist_clock_run = 1'b0;
      @(negedge pclk);
      if (engine) bist_rst_n = 1'b0;
      else presetn = 1'b0;
      repeat (2) @(posedge pclk);
      @(negedge pclk);
      if (engine) bist_rst_n = 1'b1;
      else presetn = 1'b1;
      repeat (t / 2) @(posedge pclk);
      for (int i = 0; i < 2; i++) begin
        apb_transfer(1'b0, ADDR_SEED_LO * 4, 32'd0, 4'h0, rdata, error, cycles);
        check(error && cycles <= APB_TIMEOUT_CYCLES,
              $sformatf("%s, read %0d: error %0d after %0d pclk", label, i, error, cycles));
      end

      // the clock back, and the next transfers complete
      bist_clock_run = 1'b1;
      if (engine) clb_model_engine_reset();
      wait_pclk_cycles(40);
      apb_write(ADDR_SEED_LO, $urandom, error);
      check(!error, $sformatf("%s: write after bist_clk restarted refused", label));
      apb_read(ADDR_SEED_LO, rdata, error);
    end
  endtask

  `TB_TEST(reset_in_flush)
  `TB_TEST(reset_in_flush_bound)
  `TB_TEST(apb_reset_timeout)
