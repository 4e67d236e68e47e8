  // each reset in mid-traffic across clock ratios, and the first access right after it

  `TB_TEST(reset_ratio)

  // clocks
  // +pclk_mhz, +tck_mhz and +bist_mhz set the periods. Each master's half period is made longer
  // by +drift ps (10 by default), so that its edges move against bist_clk from one access to
  // the next.
  task automatic ratio_clocks();
    int drift = plusarg_int("drift", 10);
    for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 20_000 + 40 * d);
    bist_half = 500_000 / plusarg_int("bist_mhz", 400) / 10 * 10;
    pclk_half = 500_000 / plusarg_int("pclk_mhz", 250) / 10 * 10 + drift;
    tck_half = 500_000 / plusarg_int("tck_mhz", 50) / 10 * 10 + drift;
    wait_bist_cycles(4);

    // The power-up flush runs at the new periods, and the TAP's only while tck runs.
    tap_idle(int'(ratio_tap_bound(1'b1) / (2 * tck_half)) + 1);
    wait_pclk_cycles(20 + 12 * bist_half / pclk_half);
    $display("reset ratio: pclk %0d ps, tck %0d ps, bist_clk %0d ps", 2 * pclk_half, 2 * tck_half,
             2 * bist_half);
  endtask

  // bounds of the first access after a reset
  // The APB bound is the specification's request bound, counted from the release, plus the
  // completion of an isolated access, 4 A + 6 B rounded up to whole pclk cycles, plus the cycle
  // that shows PREADY. That gives the 10 cycles of an isolated access at 250 MHz pclk and
  // 400 MHz bist_clk, where the specification's own figures are tighter and are used instead.
  function automatic int ratio_apb_bound(bit engine, time release_time, time first_edge);
    longint a = 2 * pclk_half;
    longint b = 2 * bist_half;
    longint request = engine ? 19 * a + 10 * b : 11 * a + 9 * b;
    if (a == 4000 && b == 2500) return engine ? 31 : 21;
    return int'((longint'(release_time) + request - longint'(first_edge)) / a + (5 * a + 6 * b - 1) / a +
                1);
  endfunction

  function automatic longint ratio_tap_bound(bit engine);
    longint t = 2 * tck_half;
    longint b = 2 * bist_half;
    return engine ? 22 * t + 16 * b : 9 * t + 15 * b;
  endfunction

  // Run-Test/Idle cycles after the edge at `from` so that the next scan's Capture-DR edge, three
  // edges after the last idle one, comes no earlier than `deadline`
  function automatic int ratio_idle_until(time from, time deadline);
    longint t = 2 * tck_half;
    longint edges = (longint'(deadline) - longint'(from) + t - 1) / t - 3;
    return edges > 0 ? int'(edges) : 0;
  endfunction

  // figures printed at the end
  int ratio_first_longest[2] = '{0, 0};
  int ratio_first_bound[2] = '{0, 0};
  int ratio_cut_applied = 0;
  int ratio_cut_dropped = 0;
  int ratio_cut_errors = 0;

  // apb transfer at the pins, given up when presetn falls
  time ratio_first_edge = 0;
  time ratio_release_time = 0;

  task automatic ratio_apb(bit write, int word_addr, logic [31:0] wdata, output logic [31:0] rdata,
                           output bit error, output int cycles, output bit cut);
    rdata = '0;
    error = 1'b0;
    cycles = 0;
    cut = 1'b0;
    @(posedge pclk);
    ratio_first_edge = $time;
    #1;
    if (presetn !== 1'b1) begin
      cut = 1'b1;
      return;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_WIDTH'(word_addr * 4);
    pwdata = write ? wdata : 32'(~0);
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'(~0);
    cycles = 1;
    @(posedge pclk);
    if (presetn !== 1'b1) begin
      cut = 1'b1;
      return;
    end
    apb_take_time = $time;
    #1;
    penable = 1'b1;
    cycles = 2;
    forever begin
      @(posedge pclk);
      if (presetn !== 1'b1) begin
        cut = 1'b1;
        return;
      end
      if (pready === 1'b1) break;
      cycles++;
    end
    rdata = prdata;
    error = pslverr;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    if (trace)
      $display("%0t ratio apb %s %03h error %0d after %0d pclk", $time, write ? "write" : "read",
               word_addr * 4, error, cycles);
  endtask

  // the first transfer after a reset, against its bound
  task automatic ratio_first_apb(bit engine, bit write, int word_addr, logic [31:0] wdata,
                                 string label, output logic [31:0] rdata);
    bit error;
    bit cut;
    int cycles;
    int bound;
    time release_time;
    ratio_apb(write, word_addr, wdata, rdata, error, cycles, cut);
    release_time = ratio_release_time;
    bound = ratio_apb_bound(engine, release_time, ratio_first_edge);
    check(!cut && ratio_first_edge > release_time && ratio_first_edge < release_time + 2 * pclk_half,
          $sformatf("%s: first transfer not started in the first pclk cycle after the release",
                    label));
    if (bound < APB_TIMEOUT_CYCLES)
      check(!error && cycles <= bound,
            $sformatf("%s: first %s error %0d after %0d pclk, bound %0d", label,
                      write ? "write" : "read", error, cycles, bound));
    else
      check((!error && cycles <= bound) || cycles == APB_TIMEOUT_CYCLES,
            $sformatf("%s: first %s error %0d after %0d pclk, bound %0d past the time-out", label,
                      write ? "write" : "read", error, cycles, bound));
    if (cycles > ratio_first_longest[1]) ratio_first_longest[1] = cycles;
    ratio_first_bound[1] = bound;
  endtask

  // background traffic on the master that the reset leaves alone, each access checked by the
  // model, on registers that no other access of the test touches
  bit ratio_traffic_on = 1'b0;
  bit ratio_traffic_busy = 1'b0;
  int ratio_traffic_master = MASTER_TAP;
  int ratio_traffic_count = 0;
  int ratio_traffic_target = 0;

  task automatic ratio_traffic();
    logic [31:0] rdata;
    bit error;
    int master = ratio_traffic_master;
    int word_addr = master == MASTER_TAP ? ADDR_SEED_HI : ADDR_EXPECT_LO;
    ratio_traffic_busy = 1'b1;
    while (ratio_traffic_on) begin
      reg_write(master, word_addr, $urandom, error);
      check(!error, $sformatf("background %s write refused",
                              master == MASTER_TAP ? "tap" : "apb"));
      reg_read(master, word_addr, rdata, error);
      reg_read(master, master == MASTER_TAP ? ADDR_ID : ADDR_ID_CHAINS, rdata, error);
      ratio_traffic_count++;
    end
    ratio_traffic_busy = 1'b0;
  endtask

  task automatic ratio_traffic_start(int master);
    ratio_traffic_master = master;
    ratio_traffic_on = 1'b1;
    ratio_traffic_count = 0;
    fork
      ratio_traffic();
    join_none
    wait (ratio_traffic_busy);
  endtask

  // stops once two accesses have completed after the reset
  task automatic ratio_traffic_stop(int count_at_reset);
    ratio_traffic_target = count_at_reset + 2;
    wait (ratio_traffic_count >= ratio_traffic_target);
    ratio_traffic_on = 1'b0;
    wait (!ratio_traffic_busy);
  endtask

  // nothing applied late or twice
  task automatic ratio_settle_and_compare(string label);
    logic [31:0] rdata;
    bit error;
    #(40 * 2 * pclk_half + 10 * 2 * bist_half + 4 * 2 * tck_half);
    apb_read(ADDR_SEED_LO, rdata, error);
    check(!error, {label, ": later read of SEED_LO failed"});
    apb_read(ADDR_SEED_HI, rdata, error);
    check(!error, {label, ": later read of SEED_HI failed"});
    apb_read(ADDR_EXPECT_LO, rdata, error);
    check(!error, {label, ": later read of EXPECT_LO failed"});
  endtask

  // a write that a reset left open, resolved by the value read back
  function automatic void ratio_resolve(int master, int word_addr, logic [31:0] old_value,
                                        logic [31:0] new_value, logic [31:0] seen, string label);
    check(seen === old_value || seen === new_value,
          $sformatf("%s: %03h reads %08h, neither %08h nor %08h", label, word_addr * 4, seen,
                    old_value, new_value));
    if (seen === new_value) begin
      ratio_cut_applied++;
      model_write(master, word_addr, new_value, 4'hF, 1'b0);
    end else begin
      ratio_cut_dropped++;
    end
  endfunction

  // presetn
  // A write of SEED_LO cut at `at` ps after PSEL, presetn held over 1 to 3 rising edges and
  // released after a falling edge of pclk, then a transfer from the first cycle after it. A
  // transfer driven while presetn is low must not be answered. The TAP keeps running accesses.

  task automatic ratio_cut_presetn(int at, int edges);
    wait (psel === 1'b1);
    #(at);
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    for (int e = 1; e <= edges; e++) begin
      @(posedge pclk);
      check(pready === 1'b0, "pready high while presetn is low");
      #1;
      if (edges == 3) begin
        psel = e < 3;
        penable = e == 2;
      end
    end
    @(negedge pclk);
    presetn = 1'b1;
    ratio_release_time = $time;
  endtask

  task automatic ratio_presetn_trial(int trial);
    logic [31:0] old_value = $urandom;
    logic [31:0] new_value = ~old_value;
    logic [31:0] later = old_value ^ 32'h0F0F_0F0F;
    logic [31:0] rdata;
    int span = (5 * 2 * pclk_half + 6 * 2 * bist_half) / 10;
    int at = 10 * ($urandom % span);
    int edges = 1 + $urandom % 3;
    bit first_read = trial % 2 == 0;
    bit error;
    bit cut;
    int cycles;
    int count;
    string label = $sformatf("presetn %0d ps into a write of SEED_LO over %0d edges", at, edges);
    apb_write(ADDR_SEED_LO, old_value, error);
    ratio_traffic_start(MASTER_TAP);
    count = ratio_traffic_count;
    fork
      ratio_apb(1'b1, ADDR_SEED_LO, new_value, rdata, error, cycles, cut);
      ratio_cut_presetn(at, edges);
    join
    if (!cut) begin
      check(!error, {label, ": write completed with PSLVERR before the reset"});
      model_write(MASTER_APB, ADDR_SEED_LO, new_value, 4'hF, 1'b0);
    end
    ratio_first_apb(1'b0, !first_read, ADDR_SEED_LO, later, label, rdata);
    if (first_read) begin
      if (cut) ratio_resolve(MASTER_APB, ADDR_SEED_LO, old_value, new_value, rdata, label);
      else check(rdata === new_value, $sformatf("%s: SEED_LO %08h after the completed write",
                                                label, rdata));
    end else begin
      model_write(MASTER_APB, ADDR_SEED_LO, later, 4'hF, 1'b0);
    end
    ratio_traffic_stop(count);
    ratio_settle_and_compare(label);
  endtask

  // trst_n and Test-Logic-Reset by TMS
  // A TAP write of SEED_LO cut by a trst_n pulse `at` ps after the edge that enters Update-DR, or
  // by TMS after some cycles in Run-Test/Idle, then the host goes straight to an IR scan and the
  // first REG_ACCESS scan, and captures its status exactly at the bound. The APB keeps running
  // accesses.
  task automatic ratio_tap_trial(int trial, bit by_trst);
    logic [31:0] old_value = $urandom;
    logic [31:0] new_value = ~old_value;
    logic [31:0] later = old_value ^ 32'h0F0F_0F0F;
    logic [63:0] data_in;
    logic [63:0] data_out;
    bit first_read = trial % 2 == 0;
    bit error;
    int at = 10 * ($urandom % ((6 * tck_half + 16 * bist_half) / 10));
    int idle = $urandom % ((16 * bist_half) / (2 * tck_half) + 3);
    int count;
    int wait_cycles;
    time left;
    string label = by_trst ? $sformatf("trst_n %0d ps after Update-DR of a write", at) :
        $sformatf("Test-Logic-Reset %0d tck after Update-DR of a write", idle);
    tap_write(ADDR_SEED_LO, old_value, error);
    ratio_traffic_start(MASTER_APB);
    count = ratio_traffic_count;
    cut_tap_write(by_trst, at, idle, 0, new_value);

    // first access as early as the host can, its status captured at the bound
    tap_set_ir(IR_REG_ACCESS);
    data_in = first_read ? 64'(ADDR_SEED_LO) << DATA_WIDTH :
        {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), later};
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, data_in, data_out);
    left = last_tck_rise;
    wait_cycles = ratio_idle_until(left, left + time'(ratio_tap_bound(1'b0)));
    repeat (wait_cycles) tap_move(1'b0);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    check(data_out[33:32] == ACCESS_OK,
          $sformatf("%s: first %s status %0d at %0d tck after Update-DR", label,
                    first_read ? "read" : "write", data_out[33:32], wait_cycles + 3));
    ratio_first_bound[0] = wait_cycles + 3;
    if (first_read) ratio_resolve(MASTER_TAP, ADDR_SEED_LO, old_value, new_value,
                                  data_out[31:0], label);
    else model_write(MASTER_TAP, ADDR_SEED_LO, later, 4'hF, 1'b0);
    ratio_traffic_stop(count);
    ratio_settle_and_compare(label);
  endtask

  // bist_rst_n release_time at an absolute time, in a process of its own
  bit ratio_release_armed = 1'b0;
  bit ratio_released = 1'b0;
  time ratio_release_at = 0;

  initial begin
    forever begin
      wait (ratio_release_armed);
      if (ratio_release_at > $time) #(ratio_release_at - $time);
      bist_rst_n = 1'b1;
      ratio_release_time = $time;
      ratio_released = 1'b1;
      ratio_release_armed = 1'b0;
    end
  end

  // bist_rst_n in an APB write
  // A write of SEED_LO with bist_rst_n asserted `at` ps after PSEL. The TAP has a write of SEED_HI
  // parked in Pause-DR and walks to Update-DR once the reset is asserted. The reset is released
  // between the edge that enters Update-DR and the one that leaves it, so the TAP access is taken
  // at the first rising edge of tck after the reset, and its status is captured at the bound.
  // The APB follows with a read once the write has ended and the reset is over.
  time ratio_assert_time = 0;
  logic [1:0] ratio_tap_status = ACCESS_OK;
  time ratio_tap_take = 0;

  task automatic ratio_engine_apb_tap(int wait_cycles_extra);
    logic [63:0] data_out;
    time fall;
    int wait_cycles;
    @(negedge bist_rst_n);
    tap_move(1'b1);
    fall = last_tck_fall;
    ratio_release_at = fall + time'(tck_half) + 5 + time'(10 * ($urandom % ((2 * tck_half - 20) / 10)));
    ratio_release_armed = 1'b1;
    tap_move(1'b1);
    check(tap_state == TAP_UPDATE_DR, "tap table not in Update-DR");
    tap_move(1'b0);
    ratio_tap_take = last_tck_rise;
    check(ratio_released && ratio_release_time < ratio_tap_take,
          "bist_rst_n not released before the edge that leaves Update-DR");
    wait_cycles = ratio_idle_until(ratio_tap_take, ratio_tap_take + time'(ratio_tap_bound(1'b1)));
    repeat (wait_cycles + wait_cycles_extra) tap_move(1'b0);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    ratio_tap_status = data_out[33:32];
    ratio_first_bound[0] = wait_cycles + 3;
  endtask

  task automatic ratio_engine_apb_reset(int at);
    wait (psel === 1'b1);
    #(at);
    bist_rst_n = 1'b0;
    ratio_assert_time = $time;
  endtask

  task automatic ratio_engine_apb_victim(logic [31:0] value, output bit error,
                                         output time take, output logic [31:0] follower,
                                         output bit follower_error, output int follower_cycles);
    logic [31:0] rdata;
    int cycles;
    bit cut;
    ratio_apb(1'b1, ADDR_SEED_LO, value, rdata, error, cycles, cut);
    take = apb_take_time;
    wait (ratio_released);
    ratio_apb(1'b0, ADDR_SEED_LO, 32'd0, follower, follower_error, follower_cycles, cut);
  endtask

  task automatic ratio_engine_apb_trial(int trial);
    logic [31:0] old_value = $urandom;
    logic [31:0] new_value = ~old_value;
    logic [31:0] tap_value = $urandom | 32'h0000_0100;
    logic [31:0] follower;
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), tap_value};
    logic bit_out;
    bit early = (trial / 2) % 2 == 0;
    int span = (early ? 4 * pclk_half : 14 * pclk_half + 12 * bist_half) / 10;
    int at = 10 * ($urandom % span);
    bit error;
    bit follower_error;
    int follower_cycles;
    time take;
    bit waits;
    bit either;
    string label = $sformatf("bist_rst_n %0d ps into an apb write of SEED_LO", at);
    apb_write(ADDR_SEED_LO, old_value, error);

    // the tap write waits in Pause-DR
    tap_set_ir(IR_REG_ACCESS);
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    tap_move(1'b0);

    ratio_released = 1'b0;
    fork
      ratio_engine_apb_victim(new_value, error, take, follower, follower_error, follower_cycles);
      ratio_engine_apb_reset(at);
      ratio_engine_apb_tap(0);
    join
    clb_model_engine_reset();

    // A reset before the take leaves the write to be executed after it, one before the next
    // edge may do so, and a later one ends it with PSLVERR or undoes it.
    waits = ratio_assert_time < take;
    either = !waits && ratio_assert_time < take + time'(2 * pclk_half);
    if (error) ratio_cut_errors++;
    check(!follower_error, $sformatf("%s: next read ended with PSLVERR after %0d pclk", label,
                                     follower_cycles));
    if (waits)
      check(!error && follower === new_value,
            $sformatf("%s: reset before the take, write error %0d and SEED_LO %08h", label, error,
                      follower));
    else if (either)
      check((!error && follower === new_value) || (error && follower === 32'd0),
            $sformatf("%s: reset before the next edge after the take, write error %0d and SEED_LO %08h",
                      label, error, follower));
    else
      check(follower === 32'd0,
            $sformatf("%s: reset after the take, write error %0d and SEED_LO %08h", label, error,
                      follower));
    if (!follower_error && follower === new_value) begin
      ratio_cut_applied++;
      model_write(MASTER_APB, ADDR_SEED_LO, new_value, 4'hF, 1'b0);
    end else begin
      ratio_cut_dropped++;
    end

    // the tap write taken at the first edge after the reset
    check(ratio_tap_status == ACCESS_OK,
          $sformatf("%s: first tap write status %0d at %0d tck after the edge that leaves Update-DR",
                    label, ratio_tap_status, ratio_first_bound[0]));
    if (ratio_tap_status == ACCESS_OK) model_write(MASTER_TAP, ADDR_SEED_HI, tap_value, 4'hF, 1'b0);
    ratio_settle_and_compare(label);
  endtask

  // bist_rst_n in a TAP write
  // A TAP write of SEED_HI with bist_rst_n asserted `at` ps after the edge that leaves Update-DR,
  // for `width` ps. The APB starts a transfer in the first pclk cycle after the release_time.
  task automatic ratio_engine_tap_reset(int at, int width);
    int updates = tap_updates_dr;
    wait (tap_updates_dr != updates);
    @(posedge tck);
    ratio_tap_take = $time;
    #(at);
    bist_rst_n = 1'b0;
    ratio_assert_time = $time;
    #(width);
    bist_rst_n = 1'b1;
    ratio_release_time = $time;
    ratio_released = 1'b1;
  endtask

  task automatic ratio_engine_tap_victim(logic [31:0] value);
    logic [63:0] data_out;
    int wait_cycles;
    tap_set_ir(IR_REG_ACCESS);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), value},
             data_out);
    while (!ratio_released) tap_move(1'b0);

    // an access issued again after the flush has the bound of a first access from the release_time
    wait_cycles = ratio_idle_until(last_tck_rise, ratio_release_time +
                                   time'(ratio_tap_bound(1'b1) + 2 * tck_half));
    repeat (wait_cycles) tap_move(1'b0);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    ratio_tap_status = data_out[33:32];
  endtask

  task automatic ratio_engine_tap_apb(bit write, logic [31:0] value, output logic [31:0] rdata);
    @(posedge bist_rst_n);
    ratio_first_apb(1'b1, write, ADDR_SEED_LO, value,
                    "first apb transfer after bist_rst_n in a tap write", rdata);
  endtask

  task automatic ratio_engine_tap_trial(int trial);
    logic [31:0] old_value = $urandom | 32'h0000_0100;
    logic [31:0] new_value = ~old_value | 32'h0000_0100;
    logic [31:0] apb_value = $urandom;
    logic [31:0] rdata;
    bit early = (trial / 2) % 2 == 0;
    int at = 5 + 10 * ($urandom % ((early ? 2 * tck_half : 8 * tck_half + 16 * bist_half) / 10));
    int width = 10 + 10 * ($urandom % ((4 * bist_half + 1000) / 10));
    bit apb_write_first = trial % 4 == 3;
    bit before_edge = at < 2 * tck_half;
    logic [31:0] expected;
    bit error;
    int cycles;
    string label = $sformatf("bist_rst_n %0d ps after the take of a tap write, %0d ps long", at,
                             width);
    tap_write(ADDR_SEED_HI, old_value, error);
    ratio_released = 1'b0;
    fork
      ratio_engine_tap_victim(new_value);
      ratio_engine_tap_reset(at, width);
      ratio_engine_tap_apb(apb_write_first, apb_value, rdata);
    join
    clb_model_engine_reset();

    // the apb transfer saw the registers after the reset
    if (apb_write_first) model_write(MASTER_APB, ADDR_SEED_LO, apb_value, 4'hF, 1'b0);
    else check(rdata === 32'd0, $sformatf("%s: first apb read of SEED_LO %08h, expected 0",
                                          label, rdata));

    // Before the next rising edge of tck the write is executed after the reset and ends OK, or
    // ends with ERROR. Later it ends with ERROR or OK, and is undone by the reset either way.
    check(ratio_tap_status == ACCESS_OK || ratio_tap_status == ACCESS_ERROR,
          $sformatf("%s: tap write status %0d", label, ratio_tap_status));
    expected = before_edge && ratio_tap_status == ACCESS_OK ? new_value : 32'd0;
    apb_word(1'b0, ADDR_SEED_HI, 32'd0, rdata, error, cycles);
    check(!error && rdata === expected,
          $sformatf("%s: status %0d and SEED_HI %08h, expected %08h", label, ratio_tap_status,
                    rdata, expected));
    if (ratio_tap_status == ACCESS_ERROR) ratio_cut_errors++;
    if (rdata === new_value) begin
      ratio_cut_applied++;
      model_write(MASTER_TAP, ADDR_SEED_HI, new_value, 4'hF, 1'b0);
    end else begin
      ratio_cut_dropped++;
    end
    ratio_settle_and_compare(label);
  endtask

  task automatic test_reset_ratio();
    string source = reset_source();
    int trials = plusarg_int("trials", 6);
    ratio_clocks();
    if (source != "presetn" && source != "trst" && source != "tms" && source != "bist") begin
      fail({"unknown +source=", source});
      return;
    end
    for (int t = 0; t < trials; t++) begin
      if (source == "presetn") ratio_presetn_trial(t);
      else if (source == "trst") ratio_tap_trial(t, 1'b1);
      else if (source == "tms") ratio_tap_trial(t, 1'b0);
      else if (t % 2 == 0) ratio_engine_apb_trial(t);
      else ratio_engine_tap_trial(t);
    end
    $display("reset ratio, %s: %0d trials, cut writes %0d applied, %0d not, %0d errors", source,
             trials, ratio_cut_applied, ratio_cut_dropped, ratio_cut_errors);
    if (source != "trst" && source != "tms")
      $display("first apb transfer up to %0d pclk, last bound %0d", ratio_first_longest[1],
               ratio_first_bound[1]);
    if (source != "presetn")
      $display("first tap access captured OK %0d tck after the edge that leaves Update-DR",
               ratio_first_bound[0]);
  endtask
