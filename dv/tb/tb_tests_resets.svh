  // register access across a reset of one side, and clock controller faults

  // sweep selection
  // A run takes the points p of a sweep with p mod +slices equal to +sweep, so a long sweep is
  // split over several short runs and each run still spans the whole window.
  function automatic bit sweep_selected(int point);
    return point % plusarg_int("slices", 1) == plusarg_int("sweep", 0);
  endfunction

  // The functional clocks play no part in the access tests and are slowed there, because
  // at 1 GHz they take most of the simulation time.
  task automatic access_test_clocks();
    bist_half = 500_000 / plusarg_int("bist_mhz", 400);
    bist_half -= bist_half % 10;
    for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 20_000 + 40 * d);
    wait_bist_cycles(4);
  endtask

  function automatic string reset_source();
    string source = "presetn";
    void'($value$plusargs("source=%s", source));
    return source;
  endfunction

  // apb write driven by hand and cut by presetn at `at` ps after the setup phase begins, the
  // pulse spanning `edges` rising edges of pclk and ending after a falling edge
  task automatic cut_apb_write(int word_addr, logic [31:0] value, int at, int edges,
                               output bit completed);
    time cut_time;
    bit access_phase = 1'b0;
    completed = 1'b0;
    @(posedge pclk);
    #1;
    cut_time = $time + time'(at);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = APB_ADDR_WIDTH'(word_addr * 4);
    pwdata = value;
    pstrb = 4'hF;
    while (cut_time > $time - 1 + time'(2 * pclk_half)) begin
      @(posedge pclk);
      if (access_phase && !completed && pready === 1'b1) begin
        completed = 1'b1;
        check(pslverr === 1'b0, "write cut by presetn completed with PSLVERR");
      end
      #1;
      if (completed) begin
        psel = 1'b0;
        penable = 1'b0;
      end else begin
        penable = 1'b1;
        access_phase = 1'b1;
      end
    end
    #(cut_time - $time);
    presetn = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    repeat (edges) @(posedge pclk);
    @(negedge pclk);
    presetn = 1'b1;
  endtask

  // TAP write to SEED_LO cut by five TMS-high clocks straight after Update-DR, with bist_clk held
  // from before Update-DR and restarted `restart` ps after the edge that enters it
  task automatic cut_tap_write_held(logic [31:0] value, int restart);
    @(negedge bist_clk);
    bist_clock_run = 1'b0;
    fork
      begin
        int updates = tap_updates_dr;
        wait (tap_updates_dr != updates);
        #(restart);
        bist_clock_run = 1'b1;
      end
      cut_tap_write(1'b0, 0, 0, 0, value);
    join
  endtask

  // TAP write to SEED_LO cut by five TMS-high clocks straight after Update-DR, the first of
  // them late by `delay` ps
  // A slow bist_clk serves the write only about when the earliest Test-Logic-Reset comes, so at
  // 50 MHz every other point moves the reset later by a longer low phase of tck, and the others
  // hold bist_clk from before Update-DR to move the service later.
  task automatic cut_tap_write_late(logic [31:0] value, int delay);
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
    logic bit_out;
    tap_set_ir(IR_REG_ACCESS);
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    tap_clock_cycle(1'b1, 0);
    tap_clock_cycle(1'b1, delay);
    repeat (4) tap_clock_cycle(1'b1, 0);
    check(tap_state == TAP_RESET, "tap table not in Test-Logic-Reset after the cut");
  endtask

  // register file against the model
  // Writes whose outcome the test has seen are passed to the model, so every mapped register is
  // compared, except the bits the model leaves unknown after a stopped run.
  task automatic cut_model_write(int master, int word_addr, logic [31:0] wdata, string label);
    int unsigned unused;
    check(clb_model_access(master, 1, word_addr, wdata, 15, unused) == 0,
          $sformatf("%s: model refused the write of %08h to %03h", label, wdata, word_addr * 4));
  endtask

  task automatic cut_write_ok(int word_addr, logic [31:0] wdata, string label);
    write_word_ok(word_addr, wdata, label);
    cut_model_write(MASTER_APB, word_addr, wdata, label);
  endtask

  task automatic cut_registers_match(string label);
    logic [31:0] rdata;
    logic [31:0] known;
    int unsigned expected;
    bit error;
    int cycles;
    for (int a = 0; a < ADDR_MASK_BASE + MASK_WORDS; a++) begin
      if (!is_mapped(a)) continue;
      apb_word(1'b0, a, 32'd0, rdata, error, cycles);
      void'(clb_model_access(MASTER_APB, 0, a, 32'd0, 0, expected));
      known = clb_model_reg_known_mask(a);
      check(!error && ((rdata ^ expected) & known) == '0,
            $sformatf("%s: %03h reads %08h error %0d, model %08h (known bits %08h)", label, a * 4,
                      rdata, error, expected, known));
    end
  endtask

  // DR-11: a write that flips every bit of SEED_LO, cut by its master's reset in the
  // synchronizer window, then at once a write of SEED_HI or a START from the same master
  task automatic test_reset_write_cut();
    string source = reset_source();
    int points;
    int step;
    int latency = 0;
    int counts[2] = '{0, 0};
    logic [31:0] rdata;
    bit error;
    bit seen;
    int cycles;
    access_test_clocks();
    if (source != "presetn" && source != "trst" && source != "tms") begin
      fail({"unknown +source=", source});
      return;
    end

    // test mode and a run that only shifts, for the START that follows some cuts
    cut_write_ok(ADDR_CTRL, 32'd1 << CTRL_TEST_MODE_BIT, "setup");
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 100, seen);
    check(seen, "TEST_ACTIVE not set");
    clb_model_mode_change_closed();
    clb_model_set_test_active(1);
    cut_write_ok(ADDR_CHAIN_CFG, 32'd16 | (32'd2 << CHAIN_CFG_SE_SETTLE_LSB), "setup");
    cut_write_ok(ADDR_PATTERN_COUNT, 32'd1000, "setup");
    cut_write_ok(ADDR_CAPTURE_CFG, 32'd8, "setup");

    // registers that no access of the sweep addresses
    cut_write_ok(ADDR_EXPECT_LO, $urandom, "setup");
    cut_write_ok(ADDR_EXPECT_HI, $urandom, "setup");
    for (int w = 0; w < MASK_WORDS; w++) cut_write_ok(ADDR_MASK_BASE + w, $urandom, "setup");
    cut_registers_match("setup");

    // span of the sweep
    if (source == "presetn") begin
      for (int i = 0; i < 8; i++) begin
        apb_word(1'b1, ADDR_SEED_LO, $urandom, rdata, error, cycles);
        if (cycles > latency) latency = cycles;
      end
      step = bist_half / 8 > 500 ? bist_half / 8 : 500;
      points = (latency + 2) * 2 * pclk_half / step;
    end else if (source == "trst") begin
      points = 48;
      step = (8 * tck_half + 12 * bist_half + 40_000) / points / 10 * 10;
    end else begin
      points = 40;
      step = (bist_half < 5000 ? 6 * tck_half + 12 * bist_half + 40_000 :
              12 * bist_half + 40_000) / points / 10 * 10;
    end
    $display("write cut by %s, bist_clk half %0d ps: %0d points %0d ps apart%s", source,
             bist_half, points, step,
             source == "presetn" ? $sformatf(", write latency %0d pclk", latency) : "");

    for (int p = 0; p < points; p++) begin
      int at = p * step + 10 * ($urandom % (step / 10));
      string label = $sformatf("%s %0d ps into a write of SEED_LO, bist_clk half %0d ps", source,
                               at, bist_half);
      logic [31:0] value_old = $urandom;
      logic [31:0] value_new = ~value_old;
      logic [31:0] value_other = value_old ^ 32'h00FF_FF00;
      logic [31:0] value_later = value_old ^ 32'h0F0F_0F0F;
      logic [31:0] seen_low;
      logic [31:0] seen_high;
      logic [31:0] seen_status;
      logic [63:0] next_word;
      bit follow_start;
      bit idle;
      bit completed = 1'b0;
      if (!sweep_selected(p)) continue;
      cut_write_ok(ADDR_SEED_LO, value_old, label);
      cut_write_ok(ADDR_SEED_HI, ~value_other, label);

      // cut, then at once the next access from the same master, which is a write of SEED_HI or a
      // START, so that a second execution or a stale payload shows
      follow_start = p % 4 >= 2;
      next_word = follow_start ? {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_COMMAND), 32'd1} :
          {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), value_other};
      if (source == "presetn") begin
        cut_apb_write(ADDR_SEED_LO, value_new, at, 1 + p % 2, completed);
        apb_word(1'b1, int'(next_word[41:32]), next_word[31:0], rdata, error, cycles);
        check(!error, $sformatf("%s: first %s after presetn ended with PSLVERR after %0d pclk",
                                label, follow_start ? "START" : "write", cycles));
        apb_word(1'b0, ADDR_SEED_LO, 32'd0, seen_low, error, cycles);
        check(!error, $sformatf("%s: read of SEED_LO ended with PSLVERR", label));
        apb_word(1'b0, ADDR_STATUS, 32'd0, seen_status, error, cycles);
      end else begin
        logic [63:0] words[4];
        logic [63:0] captured[4];
        if (source == "trst") cut_tap_write(1'b1, at, 0, 0, value_new);
        else if (bist_half < 5000) cut_tap_write_held(value_new, at);
        else if (p % 2 == 0) cut_tap_write_held(value_new, at / 2);
        else cut_tap_write_late(value_new, at);
        words[0] = next_word;
        words[1] = 64'(ADDR_SEED_LO) << DATA_WIDTH;
        words[2] = 64'(ADDR_STATUS) << DATA_WIDTH;
        words[3] = 64'(ADDR_ID) << DATA_WIDTH;
        tap_set_ir(IR_REG_ACCESS);
        foreach (words[i]) begin
          tap_scan(1'b0, REG_ACCESS_DR_WIDTH, words[i], captured[i]);
          tap_idle(tap_access_idle() + (i == 0 ? 16 : 0));
        end
        check(captured[1][33:32] == ACCESS_OK,
              $sformatf("%s: first %s after Test-Logic-Reset status %0d", label,
                        follow_start ? "START" : "write", captured[1][33:32]));
        check(captured[2][33:32] == ACCESS_OK,
              $sformatf("%s: tap read of SEED_LO status %0d", label, captured[2][33:32]));
        seen_low = captured[2][31:0];
        seen_status = captured[3][31:0];
        apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
        check(!error && rdata === seen_low,
              $sformatf("%s: apb read of SEED_LO %08h, tap read %08h", label, rdata, seen_low));
      end
      check(seen_status[STATUS_BUSY_BIT] === follow_start,
            $sformatf("%s: STATUS %08h after the %s", label, seen_status,
                      follow_start ? "START" : "write"));
      apb_word(1'b0, ADDR_SEED_HI, 32'd0, seen_high, error, cycles);
      check(!error, $sformatf("%s: apb read of SEED_HI ended with PSLVERR", label));
      if (seen_low === value_new)
        cut_model_write(source == "presetn" ? MASTER_APB : MASTER_TAP, ADDR_SEED_LO, value_new,
                        label);
      cut_model_write(source == "presetn" ? MASTER_APB : MASTER_TAP, int'(next_word[41:32]),
                      next_word[31:0], label);
      if (follow_start) begin
        cut_write_ok(ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, label);
        wait_status(STATUS_BUSY_BIT, 1'b0, 20, idle);
        check(idle, $sformatf("%s: BUSY still set after STOP", label));
        clb_model_run_idle();
      end

      // whole old or new value, and no payload of another access
      check(seen_low === value_old || seen_low === value_new,
            $sformatf("%s: SEED_LO reads %08h, neither old %08h nor new %08h", label, seen_low,
                      value_old, value_new));
      check(!completed || seen_low === value_new,
            $sformatf("%s: write completed without error but SEED_LO reads %08h", label,
                      seen_low));
      check(seen_high === (follow_start ? ~value_other : value_other),
            $sformatf("%s: SEED_HI reads %08h after the %s", label, seen_high,
                      follow_start ? "START" : "write"));
      counts[seen_low === value_new]++;
      cut_registers_match(label);

      // nothing applied twice or late
      cut_write_ok(ADDR_SEED_LO, value_later, label);
      wait_pclk_cycles(40 + 6 * bist_half / pclk_half);
      expect_word(ADDR_SEED_LO, value_later, {label, ", later"});
      expect_word(ADDR_SEED_HI, follow_start ? ~value_other : value_other,
                  {label, ", later"});
    end
    cut_registers_match($sformatf("write cut by %s, end of the sweep", source));
    $display("write cut by %s, bist_clk half %0d ps: new value %0d, old value %0d", source,
             bist_half, counts[1], counts[0]);
    check(counts[0] + counts[1] > 0, "no point of the sweep was run");
  endtask

  // DR-12: bist_rst_n across the acknowledge of a read of a nonzero SEED_HI
  task automatic read_ack_apb(logic [31:0] value, output int counts[2]);
    logic [31:0] rdata;
    bit error;
    int cycles;
    int shortest = APB_TIMEOUT_CYCLES;
    int longest = 0;
    int first;
    int last;
    counts = '{0, 0};
    write_word_ok(ADDR_SEED_HI, value, "latency");
    for (int i = 0; i < 12; i++) begin
      apb_word(1'b0, ADDR_SEED_HI, 32'd0, rdata, error, cycles);
      if (cycles < shortest) shortest = cycles;
      if (cycles > longest) longest = cycles;
    end
    first = shortest > 6 ? 4 * (shortest - 6) : 1;
    last = 4 * (longest + 1);
    $display("apb read of SEED_HI, bist_clk half %0d ps: %0d to %0d pclk, pulses %0d to %0d ns",
             bist_half, shortest, longest, first, last);
    for (int at = first; at <= last; at++) begin
      string label = $sformatf("apb read, bist_rst_n %0d ps after PSEL, bist_clk half %0d ps",
                               at * pclk_half / 2, bist_half);
      int width = at % 2 == 0 ? 1000 : 2 * bist_half;
      if (!sweep_selected(at - first)) continue;
      write_word_ok(ADDR_SEED_HI, value, label);
      fork
        apb_word(1'b0, ADDR_SEED_HI, 32'd0, rdata, error, cycles);
        begin
          wait (psel === 1'b1);
          #(at * pclk_half / 2);
          pulse_bist_reset(width);
        end
      join
      // A pulse before the take leaves a read served after the reset, and one before the next
      // rising edge of pclk after the take may do so.
      if (at * pclk_half / 2 < 2 * pclk_half)
        check(!error && rdata === 32'd0,
              $sformatf("%s: read gave %08h error %0d, expected 0 read after the reset", label,
                        rdata, error));
      else if (at * pclk_half / 2 < 4 * pclk_half)
        check(error || rdata === value || rdata === 32'd0,
              $sformatf("%s: read gave %08h without error, expected %08h or 0", label, rdata,
                        value));
      else
        check(error || rdata === value,
              $sformatf("%s: read gave %08h without error after %0d pclk, expected %08h", label,
                        rdata, cycles, value));
      counts[!error]++;
      apb_word(1'b0, ADDR_SEED_HI, 32'd0, rdata, error, cycles);
      check(!error && rdata === 32'd0,
            $sformatf("%s: next read gave %08h error %0d after %0d pclk, expected 0", label,
                      rdata, error, cycles));
    end
  endtask

  task automatic read_ack_tap(logic [31:0] value, output int counts[2]);
    int points = 48;
    int step = (8 * tck_half + 12 * bist_half + 20_000) / points / 10 * 10;
    logic [31:0] rdata;
    logic [63:0] data_out;
    logic [1:0] status;
    bit error;
    counts = '{0, 0};
    for (int p = 0; p < points; p++) begin
      int at = p * step + 10 * ($urandom % (step / 10));
      string label = $sformatf("tap read, bist_rst_n %0d ps after Update-DR, bist_clk half %0d ps",
                               at, bist_half);
      if (!sweep_selected(p)) continue;
      write_word_ok(ADDR_SEED_HI, value, label);
      tap_set_ir(IR_REG_ACCESS);
      fork
        begin
          tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_SEED_HI) << DATA_WIDTH, data_out);
          tap_idle(first_access_bound_tap("bist"));
        end
        begin
          int updates = tap_updates_dr;
          wait (tap_updates_dr != updates);
          @(posedge tck);
          #(at);
          pulse_bist_reset(2 * bist_half);
        end
      join
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_SEED_HI) << DATA_WIDTH, data_out);
      tap_idle(tap_access_idle() + 8);
      status = data_out[33:32];
      rdata = data_out[31:0];
      // before the next rising edge of tck the read may also be served after the reset
      check(status == ACCESS_ERROR || (status == ACCESS_OK && (rdata === value ||
            (at < 2 * tck_half && rdata === 32'd0))),
            $sformatf("%s: status %0d data %08h, expected ERROR or OK with %08h", label, status,
                      rdata, value));
      counts[status == ACCESS_OK]++;

      // the read started by the capture scan came after the reset
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      tap_idle(tap_access_idle());
      check(data_out[33:32] == ACCESS_OK && data_out[31:0] === 32'd0,
            $sformatf("%s: next read status %0d data %08h, expected OK with 0", label,
                      data_out[33:32], data_out[31:0]));
    end
  endtask

  task automatic test_reset_read_ack();
    int counts[2];
    logic [31:0] value = $urandom | 32'h0100_0001;
    access_test_clocks();
    if (master_from_plusargs() == MASTER_APB) read_ack_apb(value, counts);
    else read_ack_tap(value, counts);
    $display("reads across bist_rst_n, bist_clk half %0d ps: %0d errors, %0d with the value",
             bist_half, counts[0], counts[1]);
    check(counts[0] + counts[1] > 0, "no point of the sweep was run");
  endtask

  // DR-15: the first access after each reset, started in the first cycle after it ends
  task automatic first_access_apb(string source, int trials, int bound);
    logic [31:0] rdata;
    bit error;
    int cycles;
    int longest = 0;
    int shortest = APB_TIMEOUT_CYCLES;
    for (int t = 0; t < trials; t++) begin
      logic [31:0] value = $urandom | 32'h0000_0100;
      bit write = t % 2 == 0;
      write_word_ok(ADDR_SEED_LO, ~value, source);
      #(10 * ($urandom % (2 * bist_half / 10)));
      if (source == "presetn") begin
        presetn = 1'b0;
        repeat (1 + t % 3) @(posedge pclk);
      end else begin
        bist_rst_n = 1'b0;
        repeat (1 + t % 3) @(posedge bist_clk);
      end
      @(negedge pclk);
      if (source == "presetn") presetn = 1'b1;
      else bist_rst_n = 1'b1;
      apb_word(write, write ? ADDR_SEED_LO : ADDR_ID_CHAINS, value, rdata, error, cycles);
      check(!error && (write || rdata === id_chains_value()),
            $sformatf("first apb %s after %s: error %0d data %08h after %0d pclk",
                      write ? "write" : "read", source, error, rdata, cycles));
      check(cycles <= bound,
            $sformatf("first apb access after %s took %0d pclk, bound %0d", source, cycles,
                      bound));
      if (write && !error) expect_word(ADDR_SEED_LO, value, source);
      if (cycles > longest) longest = cycles;
      if (cycles < shortest) shortest = cycles;
    end
    $display("first apb access after %s, bist_clk half %0d ps: %0d to %0d pclk, bound %0d",
             source, bist_half, shortest, longest, bound);
  endtask

  // The host enters Run-Test/Idle right after the reset and scans the first access at once. It
  // waits `idle` tck cycles after Update-DR and captures the status with the next scan.
  task automatic first_access_tap(string source, int idle, output logic [1:0] status);
    logic [63:0] data_out;
    logic bit_out;
    logic [31:0] value = $urandom | 32'h0001_0000;
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
    if (source == "bist") begin
      tap_set_ir(IR_REG_ACCESS);
      tap_walk(TAP_SHIFT_DR, 1'b0);
      for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
        tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
      tap_move(1'b0);
      bist_rst_n = 1'b0;
      #(2 * bist_half + 10 * ($urandom % 100));
      bist_rst_n = 1'b1;
      tap_walk(TAP_UPDATE_DR, 1'b0);
    end else begin
      if (source == "trst") begin
        tms = 1'b1;
        trst_n = 1'b0;
        #(3000 + 10 * ($urandom % 100));
        trst_n = 1'b1;
      end else begin
        tap_reset_by_tms();
      end
      tap_state = TAP_RESET;
      tap_ir = IR_IDCODE;
      tap_set_ir(IR_REG_ACCESS);
      tap_walk(TAP_SHIFT_DR, 1'b0);
      for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
        tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
      tap_move(1'b1);
    end
    repeat (idle) tap_move(1'b0);
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    status = data_out[33:32];
    check(status != ACCESS_ERROR,
          $sformatf("first tap write after %s: status ERROR after %0d tck in Run-Test/Idle",
                    source, idle));

    // A write still pending at the next scan must complete with its own payload, whatever the
    // next scan shifted meanwhile.
    if (status != ACCESS_OK) tap_idle(first_access_bound_tap("bist"));
    expect_word(ADDR_SEED_LO, value, $sformatf("first tap write after %s, %0d tck idle",
                                                       source, idle));
  endtask

  // bounds of the first access after each reset, from the specification, for pclk at 250 MHz
  // and bist_clk at 400 MHz
  function automatic int first_access_bound_presetn();
    return 21;
  endfunction

  function automatic int first_access_bound_engine();
    return 31;
  endfunction

  // Run-Test/Idle cycles after Update-DR. After Test-Logic-Reset the host's IR scan outlasts the
  // flush, so the normal bound holds. After bist_rst_n the request is issued within 19 tck and
  // 10 bist_clk periods of the release and then completes within 4 tck and 6 bist_clk periods.
  function automatic int first_access_bound_tap(string source);
    if (source != "bist") return tap_access_idle();
    return 22 + (32 * bist_half + 2 * tck_half - 1) / (2 * tck_half);
  endfunction

  // First TAP write after Test-Logic-Reset with bist_clk held, so that the flush closes while the
  // next scan shifts a different payload through the data register. The write must apply its own
  // payload, which the next scan's Update-DR would then overwrite.
  task automatic first_access_tap_held(string source);
    logic [31:0] value = $urandom | 32'h0001_0000;
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
    logic [63:0] next_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), ~value};
    logic [31:0] rdata;
    bit error;
    int cycles;
    logic bit_out;
    write_word_ok(ADDR_SEED_LO, ~value, "held flush");
    write_word_ok(ADDR_SEED_HI, value, "held flush");
    @(negedge bist_clk);
    bist_clock_run = 1'b0;
    if (source == "trst") begin
      tms = 1'b1;
      trst_n = 1'b0;
      #3000;
      trst_n = 1'b1;
      tap_state = TAP_RESET;
      tap_ir = IR_IDCODE;
    end else begin
      tap_reset_by_tms();
    end
    tap_set_ir(IR_REG_ACCESS);
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    tap_move(1'b1);

    // the next scan is half shifted when bist_clk restarts, and waits in Pause-DR
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH / 2; i++) tap_step(1'b0, next_in[i], bit_out);
    bist_clock_run = 1'b1;
    for (int i = REG_ACCESS_DR_WIDTH / 2; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, next_in[i], bit_out);
    tap_move(1'b0);
    apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
    check(!error && rdata === value,
          $sformatf("first tap write after %s with the flush held: SEED_LO %08h error %0d, expected %08h",
                    source, rdata, error, value));
    apb_word(1'b0, ADDR_SEED_HI, 32'd0, rdata, error, cycles);
    check(!error && rdata === value,
          $sformatf("first tap write after %s with the flush held: SEED_HI %08h, expected %08h",
                    source, rdata, value));

    // the waiting scan then writes SEED_HI
    tap_walk(TAP_UPDATE_DR, 1'b0);
    tap_idle(tap_access_idle());
    expect_word(ADDR_SEED_HI, ~value, "held flush, next scan");
  endtask

  // TAP write whose engine reset comes after the take and before the next rising edge of tck,
  // with bist_clk held so that the engine cannot serve it first. It is either issued again
  // after the flush or ends with ERROR. The next scan is shifted whole and waits in Pause-DR
  // until the flush has closed, so an access issued again must still carry its own payload.
  task automatic first_access_tap_retried(output bit executed);
    logic [31:0] value = $urandom | 32'h0001_0000;
    logic [63:0] data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
    logic [63:0] next_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), ~value};
    logic [63:0] data_out;
    logic [31:0] rdata;
    logic bit_out;
    bit error;
    int cycles;
    write_word_ok(ADDR_SEED_LO, ~value, "retried");
    write_word_ok(ADDR_SEED_HI, value, "retried");
    @(negedge bist_clk);
    bist_clock_run = 1'b0;
    tap_set_ir(IR_REG_ACCESS);
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    tap_move(1'b1);

    // take, then the pulse within the low phase of tck that follows
    tap_move(1'b1);
    check(tap_state == TAP_SELECT_DR, "tap table not in Select-DR-Scan after the take");
    #(tck_half / 10);
    bist_rst_n = 1'b0;
    #(tck_half / 5);
    bist_rst_n = 1'b1;
    clb_model_engine_reset();

    // the next scan, parked in Pause-DR while bist_clk runs again
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, next_in[i], bit_out);
    tap_move(1'b0);
    bist_clock_run = 1'b1;
    repeat (first_access_bound_tap("bist") + 4) tap_move(1'b0);
    check(tap_state == TAP_PAUSE_DR, "tap table not in Pause-DR");

    // SEED_LO whole with its own payload or at its reset value, SEED_HI not yet written
    apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
    check(!error && (rdata === value || rdata === 32'd0),
          $sformatf("tap write retried after bist_rst_n: SEED_LO %08h error %0d, expected %08h or 0",
                    rdata, error, value));
    executed = rdata === value;
    if (executed) cut_model_write(MASTER_TAP, ADDR_SEED_LO, value, "retried");
    cut_registers_match("tap write retried after bist_rst_n, next scan in Pause-DR");

    // the parked scan then writes SEED_HI
    tap_walk(TAP_UPDATE_DR, 1'b0);
    tap_idle(tap_access_idle());
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    check(data_out[33:32] == ACCESS_OK,
          $sformatf("scan parked over the retried write: status %0d", data_out[33:32]));
    cut_model_write(MASTER_TAP, ADDR_SEED_HI, ~value, "retried");
    cut_registers_match("tap write retried after bist_rst_n, after the parked scan");
  endtask

  task automatic test_reset_first_access();
    string source = reset_source();
    int trials = plusarg_int("trials", 8);
    logic [1:0] status;
    access_test_clocks();

    // apb, PSEL in the first pclk cycle after the reset ends
    if (source == "presetn") first_access_apb("presetn", trials, first_access_bound_presetn());
    else if (source == "bist") first_access_apb("bist_rst_n", trials, first_access_bound_engine());

    // tap, Update-DR as early as the host can place it
    // the least wait that gave OK, then the bound itself
    if (source == "trst" || source == "tms" || source == "bist") begin
      int bound = first_access_bound_tap(source);
      int least = -1;
      for (int idle = 1; idle <= bound && least < 0; idle++) begin
        first_access_tap(source, idle, status);
        if (status == ACCESS_OK) least = idle;
      end
      for (int t = 0; t < 2; t++) begin
        first_access_tap(source, bound, status);
        check(status == ACCESS_OK,
              $sformatf("first tap write after %s: status %0d after %0d tck in Run-Test/Idle",
                        source, status, bound));
      end
      $display("first tap write after %s, bist_clk half %0d ps: OK from %0d tck, bound %0d",
               source, bist_half, least, bound);
      if (source != "bist") for (int t = 0; t < 2; t++) first_access_tap_held(source);
      if (source == "bist") begin
        int executed = 0;
        for (int t = 0; t < 4; t++) begin
          bit applied;
          first_access_tap_retried(applied);
          executed += applied;
        end
        $display("tap write with bist_rst_n after the take: %0d of 4 executed after the reset",
                 executed);
      end
    end
  endtask

  // clock controller faults

  // func_clk edges on dom_clk while no capture request may ask for one
  bit quiet_check = 1'b0;
  int quiet_pulses[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_quiet
    always @(posedge dom_clk[d]) begin
      if (quiet_check && cut_test_mode === 1'b1 && $time == last_func_rise[d]) begin
        quiet_pulses[d]++;
        fail($sformatf("dom_clk[%0d] pulsed from func_clk at %0t with no capture request", d,
                       $time));
      end
    end
  end

  function automatic void quiet_begin();
    foreach (quiet_pulses[d]) quiet_pulses[d] = 0;
    quiet_check = 1'b1;
  endfunction

  // func_clk restart after a delay, in a process of its own
  // A fork in the test task would move the task's variables into a dynamic scope in Verilator,
  // which then fails on their later use.
  bit restart_armed = 1'b0;
  int restart_domain = 0;
  int restart_delay = 0;

  initial begin
    forever begin
      wait (restart_armed);
      #(restart_delay);
      func_clock_run[restart_domain] = 1'b1;
      restart_armed = 1'b0;
    end
  end

  function automatic void schedule_restart(int domain, int delay);
    restart_domain = domain;
    restart_delay = delay;
    restart_armed = 1'b1;
  endfunction

  // The faulted domain is the lowest enabled one and captures with four pulses, so its request
  // rises as the window opens. The stop lands +stop_at ps later, before or after the request
  // reaches the fast side and before its handshake can close.
  function automatic lbist_cfg_t clock_fault_cfg(int domain);
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.patterns = plusarg_int("patterns", 4);
    cfg.domains = 8'(((1 << NUM_DOMAINS) - 1) & ~((1 << domain) - 1));
    cfg.pulses[2*domain+:2] = 2'd3;
    cfg.window = plusarg_int("window", capture_window(cfg));
    return cfg;
  endfunction

  task automatic stop_in_window(int domain, int falls, int settle, int stop_at);
    wait (scan_en_falls >= falls);
    wait_bist_cycles(settle);
    #(stop_at);
    func_clock_run[domain] = 1'b0;
  endtask

  task automatic expect_fault_status(string what, int domain, bit done, bit timeout);
    logic [31:0] status;
    status_peek(status);
    check(status[STATUS_BUSY_BIT] === 1'b0 && status[STATUS_DONE_BIT] === done &&
          status[STATUS_FAIL_BIT] === done && status[STATUS_PASS_BIT] === 1'b0,
          $sformatf("%s: STATUS %08h, expected BUSY 0, DONE and FAIL %0d, PASS 0", what, status,
                    done));
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b1 &&
          status[STATUS_DOMAIN_FAULT_LSB+:8] === 8'(1 << domain),
          $sformatf("%s: STATUS %08h, expected CLOCK_ERROR and DOMAIN_FAULT %02h", what, status,
                    8'(1 << domain)));
    check(status[STATUS_CAPTURE_TIMEOUT_BIT] === timeout,
          $sformatf("%s: CAPTURE_TIMEOUT %b, expected %b", what,
                    status[STATUS_CAPTURE_TIMEOUT_BIT], timeout));
    check(status[STATUS_TEST_ACTIVE_BIT] === 1'b0,
          $sformatf("%s: TEST_ACTIVE set with the faulted domain's handshake open", what));
  endtask

  // an LBIST run whose capture of `domain` is cut by its stopped func_clk, ended by the fault
  task automatic faulted_lbist_run(lbist_cfg_t cfg, int domain, int stop_at, bit timeout,
                                   string what);
    int falls;
    bit seen;
    lbist_configure(MASTER_APB, cfg);
    falls = scan_en_falls;
    lbist_start(MASTER_APB, cfg);
    stop_in_window(domain, falls + 2, cfg.settle, stop_at);
    run_armed = 1'b0;
    wait_bist_done(cfg.patterns * (cfg.length + 2 * cfg.settle + cfg.window) + 3000, seen);
    check(seen, {what, ": bist_done did not rise after the fault"});
    clb_model_capture_timeout();
    clb_model_clock_fault(domain);
    clb_model_set_test_active(0);
    expect_fault_status(what, domain, 1'b1, timeout);
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
  endtask

  // DR-14, LBIST: the clock resumes while START is retried, and the run that starts must match
  task automatic test_clock_fault_lbist();
    int domain = plusarg_int("fault_domain", 1);
    int stop_at = plusarg_int("stop_at", 0);
    int resume = plusarg_int("resume", 0);
    bit long_window = plusarg_int("long_window", 0) != 0;
    lbist_cfg_t cfg = clock_fault_cfg(domain);
    logic [31:0] rdata;
    bit error;
    int cycles;
    int refused = 0;
    bit accepted = 1'b0;
    if (long_window) cfg.window = 2000;
    enter_test_mode(MASTER_APB, 1'b0);
    faulted_lbist_run(cfg, domain, stop_at, !long_window, "LBIST capture cut");
    expect_start_refused(MASTER_TAP, "a domain fault open");

    // retried START, the clock resuming `resume` ns into the retries
    schedule_restart(domain, resume * 1000);
    check_chain_in = 1'b0;
    while (!accepted && refused < 400) begin
      arm_run(cfg.patterns, cfg.length, cfg.pulses);
      apb_transfer(1'b1, ADDR_COMMAND * 4, 32'd1 << COMMAND_START_BIT, 4'hF, rdata, error,
                   cycles);
      if (error) begin
        int unsigned unused;
        refused++;
        check(clb_model_access(MASTER_APB, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15,
                               unused) != 0, "START refused where the model accepts it");
      end else begin
        int unsigned unused;
        accepted = 1'b1;
        clb_model_set_test_active(1);
        check(clb_model_access(MASTER_APB, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15,
                               unused) == 0, "model refused the retried START");
      end
    end
    $display("retried START: %0d refused, clock resumed %0d ns into the retries", refused,
             resume);
    check(accepted, "START still refused after func_clk resumed");
    if (!accepted) return;
    finish_run(MASTER_APB, cfg);
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);
  endtask

  // DR-14, compressed scan: the fault ends the mode as STOP, and the next domain never captures
  int fault_late_pulses[NUM_DOMAINS];
  bit fault_watch = 1'b0;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_fault_watch
    always @(posedge dom_clk[d])
      if (fault_watch && cut_test_mode === 1'b1 && $time == last_func_rise[d])
        fault_late_pulses[d]++;
  end

  task automatic test_clock_fault_cs();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int domain = plusarg_int("fault_domain", 1);
    int stop_at = plusarg_int("stop_at", 0);
    int resume = plusarg_int("resume", 1200);
    int stopped;
    logic [31:0] status;
    bit seen;
    cfg.domains = 8'(((1 << NUM_DOMAINS) - 1) & ~((1 << domain) - 1));
    cfg.pulses[2*domain+:2] = 2'd3;
    cfg.window = plusarg_int("window", 2000);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("load before the fault");

    // the capture of this load is cut, and the clock resumes +resume cycles later, where the
    // next domain would capture once the watchdog has given up on this one
    foreach (fault_late_pulses[d]) fault_late_pulses[d] = 0;
    fault_watch = 1'b1;
    cs_to_cycle(cs_fall + 1 + cfg.settle);
    #(stop_at);
    func_clock_run[domain] = 1'b0;
    stopped = cs_cycle;
    schedule_restart(domain, resume * 2 * bist_half);
    wait_status(STATUS_BUSY_BIT, 1'b0, 800, seen);
    check(seen, "compressed scan still busy after the domain fault");
    clb_model_run_idle();
    clb_model_clock_fault(domain);
    clb_model_set_test_active(0);
    check(cut_scan_en === 1'b0, "cut_scan_en high after the domain fault");
    // the refusal is checked only where the clock stays stopped for the accesses that check it
    if (cs_cycle - stopped + 200 < resume) begin
      expect_fault_status("compressed-scan capture cut", domain, 1'b0, 1'b0);
      expect_start_refused(MASTER_APB, "a domain fault open");
    end
    wait (func_clock_run[domain]);
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 200, seen);
    check(seen, "TEST_ACTIVE not set again after func_clk resumed");
    status_peek(status);
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b1 &&
          status[STATUS_DOMAIN_FAULT_LSB+:8] === 8'(1 << domain) &&
          status[STATUS_DONE_BIT+:3] === 3'b000,
          $sformatf("STATUS %08h after the domain fault in compressed scan", status));
    clb_model_set_test_active(1);
    fault_watch = 1'b0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (d == domain)
        check(fault_late_pulses[d] == 4,
              $sformatf("dom_clk[%0d] gave %0d capture pulses in all, PULSES + 1 is 4", d,
                        fault_late_pulses[d]));
      else
        check(fault_late_pulses[d] == 0,
              $sformatf("dom_clk[%0d] captured %0d times after domain %0d faulted", d,
                        fault_late_pulses[d], domain));
    end
    $display("domain %0d stopped %0d ps into the window, resumed %0d cycles later", domain,
             stop_at, resume);
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);

    // a new compressed-scan run
    quiet_begin();
    wait_pclk_cycles(50);
    quiet_check = 1'b0;
    cs_start();
    for (int p = 0; p < 2; p++) begin
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load($sformatf("after the fault, load %0d", p));
    end
    cs_finish("clock fault");
    cs_report("clock fault");
  endtask

  // CLOCK_ERROR reads 1 from a cycle this many cycles after the watchdog starts
  localparam int CLOCK_ERROR_EARLIEST =
      (CLOCK_WATCHDOG_TICKS - 1) * CLOCK_WATCHDOG_TICK_CYCLES + 2;
  localparam int CLOCK_ERROR_LATEST = CLOCK_WATCHDOG_TICKS * CLOCK_WATCHDOG_TICK_CYCLES + 1;

  // bist_clk rises while an access is timed in engine cycles, cycle k starting at rise k
  time bist_rise_log[$];
  bit bist_rise_logging = 1'b0;

  always @(posedge bist_clk) if (bist_rise_logging) bist_rise_log.push_back($time);

  // An APB access is served no earlier than the cycle that starts at the second rise after its
  // take, behind the two flops of the request synchronizer.
  function automatic int served_first(time take);
    foreach (bist_rise_log[k]) if (bist_rise_log[k] > take) return k + 1;
    return bist_rise_log.size() + 1;
  endfunction

  // Its acknowledge, raised at the end of the cycle served, passes two pclk flops before the edge
  // that samples PREADY, so that cycle ends more than two pclk periods before that edge.
  function automatic int served_last(time ready);
    int rises = 0;
    foreach (bist_rise_log[k]) if (bist_rise_log[k] + time'(4 * pclk_half) < ready) rises++;
    return rises - 2;
  endfunction

  // DR-14: a stuck mode change on top of a stuck capture, then test mode left with the capture
  // request open and entered again, with +resume=before or after the second entry
  task automatic test_clock_fault_mode();
    int domain = plusarg_int("fault_domain", 1);
    int stop_at = plusarg_int("stop_at", 0);
    string resume = "before";
    lbist_cfg_t cfg = clock_fault_cfg(domain);
    logic [31:0] status;
    logic [31:0] rdata;
    bit error;
    bit seen;
    int cycles;
    int written;
    int flagged = -1;
    int write_first;
    int write_last;
    int read_first;
    int read_last;
    int zero_first = -1;
    void'($value$plusargs("resume=%s", resume));
    enter_test_mode(MASTER_APB, 1'b0);
    faulted_lbist_run(cfg, domain, stop_at, 1'b1, "capture cut before the mode change");

    // test mode left with the faulted domain's clock still stopped
    // The watchdog starts in the cycle after the one that serves the write.
    bist_rise_log.delete();
    bist_rise_logging = 1'b1;
    reg_write_ok(MASTER_APB, ADDR_CTRL, 32'd0);
    written = cs_cycle;
    write_first = served_first(apb_take_time);
    write_last = served_last(apb_edge_time);
    check(write_first <= write_last, $sformatf(
          "CTRL write served between cycles %0d and %0d of its own crossing", write_first,
          write_last));
    status_peek(status);
    check(status[STATUS_TEST_ACTIVE_BIT] === 1'b0, "TEST_ACTIVE set after TEST_MODE cleared");
    apb_transfer(1'b1, ADDR_CTRL * 4, 32'd1 << CTRL_TEST_MODE_BIT, 4'hF, rdata, error, cycles);
    check(error, "CTRL write accepted while the mode change is open");

    // Each read is served in a window of cycles given by its own crossing. A read of 0 must be
    // served before the latest cycle that can show the report, and the first read of 1 no
    // earlier than the earliest.
    for (int i = 0; i < 400 && flagged < 0; i++) begin
      status_peek(status);
      read_first = served_first(apb_take_time);
      read_last  = served_last(apb_edge_time);
      if (status[STATUS_CLOCK_ERROR_BIT] === 1'b1) begin
        flagged = cs_cycle - written;
        check(read_last >= write_first + 1 + CLOCK_ERROR_EARLIEST, $sformatf(
              "stuck mode change: CLOCK_ERROR read served by cycle %0d, write served from %0d",
              read_last, write_first));
      end else begin
        zero_first = read_first;
        check(read_first < write_last + 1 + CLOCK_ERROR_LATEST, $sformatf(
              "stuck mode change: CLOCK_ERROR 0 read served from cycle %0d, write served by %0d",
              read_first, write_last));
      end
    end
    bist_rise_logging = 1'b0;
    bist_rise_log.delete();
    $display("stuck mode change reported %0d bist_clk cycles after the write completed",
             flagged);
    $display("CTRL write served in cycles %0d to %0d, last read of 0 from %0d, first of 1 by %0d",
             write_first, write_last, zero_first, read_last);
    check(flagged >= 0, "stuck mode change not reported");
    check(status[STATUS_DOMAIN_FAULT_LSB+:8] === 8'(1 << domain),
          $sformatf("DOMAIN_FAULT %02h for the stuck mode change", status[STATUS_DOMAIN_FAULT_LSB+:8]));
    clb_model_clock_fault(domain);
    reg_write_ok(MASTER_APB, ADDR_STATUS, STATUS_W1C_MASK);

    // each watchdog reports once
    wait_bist_cycles(CLOCK_WATCHDOG_CYCLES + 64);
    status_peek(status);
    check(status[STATUS_CLOCK_ERROR_BIT] === 1'b0,
          $sformatf("CLOCK_ERROR reported again for the same stuck domain, STATUS %08h", status));

    // back to test mode, the clock resuming before or after
    if (resume == "before") begin
      func_clock_run[domain] = 1'b1;
      wait_pclk_cycles(100);
    end
    reg_write_ok(MASTER_APB, ADDR_CTRL, 32'd1 << CTRL_TEST_MODE_BIT);
    if (resume != "before") begin
      wait_pclk_cycles(20);
      func_clock_run[domain] = 1'b1;
    end
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 200, seen);
    check(seen, "TEST_ACTIVE not set after test mode was entered again");
    clb_model_set_test_active(1);
    quiet_begin();
    wait_pclk_cycles(150);
    quiet_check = 1'b0;
    $display("capture cut %0d ps into the window, clock resumed %s the second entry", stop_at,
             resume);
    lbist_run(MASTER_APB, cfg);
  endtask

  `TB_TEST(reset_write_cut)
  `TB_TEST(reset_read_ack)
  `TB_TEST(reset_first_access)
  `TB_TEST(clock_fault_lbist)
  `TB_TEST(clock_fault_cs)
  `TB_TEST(clock_fault_mode)
