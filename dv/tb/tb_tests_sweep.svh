  // timing sweeps of resets, clock stops and pin noise

  // +part=N runs one part of a test's sweep, so that each listed run stays short, and without
  // it every part runs
  function automatic bit run_part(int part);
    int selected = plusarg_int("part", -1);
    return selected < 0 || selected == part;
  endfunction

  // The access tests slow the functional clocks, which play no part in them and at 1 GHz take
  // most of the simulation time.
  function automatic void slow_func_clocks();
    for (int d = 0; d < NUM_DOMAINS; d++) set_func_period(d, 20_000 + 40 * d);
  endfunction

  // live pins during lbist
  bit core_in_check = 1'b0;
  bit pad_noise_on = 1'b0;

  always @(core_in or core_in_check) begin
    if (core_in_check && core_in !== '0)
      fail($sformatf("core_in %0h at %0t with the pins held safe", core_in, $time));
  end

  // The noise changes off every clock grid, so that pad_in also moves inside capture windows.
  task automatic drive_pad_noise();
    while (pad_noise_on) begin
      #(($urandom % 1500) + 101);
      pad_noise = NUM_IO'($urandom);
    end
  endtask

  task automatic test_pins_lbist_toggle();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    pad_toggle = 1'b1;
    pad_noise_on = 1'b1;
    fork
      drive_pad_noise();
    join_none
    enter_test_mode(MASTER_APB, 1'b0);
    core_in_check = 1'b1;

    // signature of the configuration
    lbist_run(MASTER_APB, cfg);
    cfg.expect_value = clb_model_expected_signature();
    check(clb_model_signature_known() != 0, "model signature unknown");

    // the same run twice under different pin noise, then once more under EXTEST
    for (int run = 0; run < 3; run++) begin
      if (run == 2) tap_set_ir(IR_EXTEST);
      lbist_run(MASTER_APB, cfg);
      check(bist_pass === 1'b1,
            $sformatf("run %0d with pad_in toggling failed against the model's signature", run));
    end
    tap_reset_by_tms();

    core_in_check = 1'b0;
    pad_noise_on = 1'b0;
    pad_toggle = 1'b0;
  endtask

  // first tck edges after trst_n
  // One rising edge with its own timing, tracked like tap_step. It is used only from
  // Test-Logic-Reset, where no shift register moves.
  task automatic tap_edge_timed(bit tms_value, int rise_delay, int high_time);
    tms = tms_value;
    #(rise_delay);
    last_tck_rise = $time;
    tck = 1'b1;
    tap_state = TAP_NEXT[tap_state][tms_value];
    if (tap_state == TAP_RESET) tap_ir = IR_IDCODE;
    #(high_time);
    last_tck_fall = $time;
    tck = 1'b0;
  endtask

  task automatic check_first_scan(logic [IR_WIDTH-1:0] instruction, string label);
    logic [IR_WIDTH-1:0] captured;
    logic [63:0] data_out;
    logic [63:0] pattern = {$urandom, $urandom};
    check(tap_state == TAP_IDLE, $sformatf("%s: testbench not in Run-Test/Idle", label));
    tap_load_ir(instruction, captured);
    check(captured === IR_CAPTURE_VALUE,
          $sformatf("%s: Shift-IR gave %b, expected %b", label, captured, IR_CAPTURE_VALUE));
    if (instruction == IR_IDCODE) begin
      tap_scan(1'b0, 32, pattern, data_out);
      check(data_out[31:0] === EXPECTED_IDCODE,
            $sformatf("%s: IDCODE scan gave %08h", label, data_out[31:0]));
    end else begin
      tap_scan(1'b0, 40, pattern, data_out);
      check(data_out[39:0] === {pattern[38:0], 1'b0},
            $sformatf("%s: BYPASS scan gave %010h, expected %010h", label, data_out[39:0],
                      {pattern[38:0], 1'b0}));
    end
  endtask

  task automatic test_tap_trst_release();
    int gaps[3] = '{10000, 2000, 500};
    logic [IR_WIDTH-1:0] loads[2] = '{IR_BYPASS, IR_IDCODE};
    logic [IR_WIDTH-1:0] captured;
    logic unused;

    // trst_n held with tck stopped, first edge soon after the release
    foreach (gaps[g]) begin
      foreach (loads[i]) begin
        tap_load_ir(loads[1-i], captured);
        #(tck_half);
        tms = 1'b1;
        trst_n = 1'b0;
        #(3 * tck_half);
        trst_n = 1'b1;
        #500;
        tap_edge_timed(1'b0, gaps[g], tck_half);
        check_first_scan(loads[i], $sformatf("release %0d ps before the first edge", gaps[g] + 500));
      end
    end

    // trst_n pulse between two edges of a running tck, in the low and in the high phase
    for (int high = 0; high < 2; high++) begin
      string phase = "low";
      if (high != 0) phase = "high";
      foreach (loads[i]) begin
        tap_load_ir(loads[1-i], captured);
        tap_walk(TAP_SHIFT_DR, 1'b1);
        repeat (3) tap_step(1'b0, 1'b1, unused);
        if (high != 0) begin
          tms = 1'b0;
          #(tck_half);
          tck = 1'b1;
          last_tck_rise = $time;
          #2000;
          tms = 1'b1;
          trst_n = 1'b0;
          #3000;
          trst_n = 1'b1;
          #(tck_half - 5000);
          tck = 1'b0;
          last_tck_fall = $time;
          tap_edge_timed(1'b0, tck_half, tck_half);
        end else begin
          #2000;
          tms = 1'b1;
          trst_n = 1'b0;
          #3000;
          trst_n = 1'b1;
          #1000;
          tap_edge_timed(1'b0, tck_half - 6000, tck_half);
        end
        check_first_scan(loads[i], $sformatf("trst_n pulse in the %s phase of tck", phase));
      end
    end
  endtask

  // late acknowledge after an apb timeout
  task automatic apb_word(bit write, int word_addr, logic [31:0] wdata,
                          output logic [31:0] rdata, output bit error, output int cycles);
    apb_transfer(write, word_addr * 4, wdata, 4'hF, rdata, error, cycles);
  endtask

  task automatic expect_word(int word_addr, logic [31:0] expected, string label);
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_word(1'b0, word_addr, 32'd0, rdata, error, cycles);
    check(!error && rdata === expected,
          $sformatf("%s: %03h reads %08h error %0d, expected %08h", label, word_addr * 4, rdata,
                    error, expected));
  endtask

  task automatic write_word_ok(int word_addr, logic [31:0] wdata, string label);
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_word(1'b1, word_addr, wdata, rdata, error, cycles);
    check(!error, $sformatf("%s: write %03h refused after %0d pclk", label, word_addr * 4, cycles));
  endtask

  // follow-up accesses that each show their own response
  task automatic check_followers(logic [31:0] value_b1, logic [31:0] value_b2, string label);
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_word(1'b1, ADDR_SEED_HI, value_b1, rdata, error, cycles);
    check(!error && cycles <= APB_TIMEOUT_CYCLES,
          $sformatf("%s: write B to SEED_HI error %0d after %0d pclk", label, error, cycles));
    apb_word(1'b1, ADDR_SEED_LO, value_b2, rdata, error, cycles);
    check(!error && cycles <= APB_TIMEOUT_CYCLES,
          $sformatf("%s: write B to SEED_LO error %0d after %0d pclk", label, error, cycles));
    apb_word(1'b1, ADDR_ID, 32'hFFFF_FFFF, rdata, error, cycles);
    check(error, $sformatf("%s: write to ID accepted", label));
    apb_word(1'b0, ADDR_ID_CHAINS, 32'd0, rdata, error, cycles);
    check(!error && rdata === id_chains_value(),
          $sformatf("%s: ID_CHAINS reads %08h error %0d", label, rdata, error));
    expect_word(ADDR_SEED_LO, value_b2, label);
    expect_word(ADDR_SEED_HI, value_b1, label);
    wait_pclk_cycles(300);
    expect_word(ADDR_SEED_LO, value_b2, {label, ", later"});
  endtask

  task automatic late_ack_timeout();
    int restarts[] = '{
        200, 216, 220, 222, 224, 226, 228, 230, 232, 236, 240, 248, 252, 254, 255, 256, 257, 258,
        260, 264, 280
    };
    logic [31:0] rdata;
    logic [31:0] value_a;
    bit error;
    int cycles;
    int timed_out = 0;
    int restart_delay;
    bist_half = 10000;
    wait_bist_cycles(4);
    foreach (restarts[r]) begin
      string label = $sformatf("bist_clk restarted in cycle %0d", restarts[r]);
      value_a = $urandom;
      write_word_ok(ADDR_SEED_LO, ~value_a, label);
      write_word_ok(ADDR_SEED_HI, ~value_a, label);

      // write A with bist_clk stopped
      @(negedge bist_clk);
      bist_clock_run = 1'b0;
      wait_pclk_cycles(2);
      restart_delay = (restarts[r] - 1) * 2 * pclk_half + pclk_half / 2;
      fork
        begin
          wait (psel === 1'b1);
          #(restart_delay);
          bist_clock_run = 1'b1;
        end
      join_none
      apb_word(1'b1, ADDR_SEED_LO, value_a, rdata, error, cycles);
      check(cycles <= APB_TIMEOUT_CYCLES,
            $sformatf("%s: write A took %0d pclk", label, cycles));
      if (error) timed_out++;

      // B at once, then A must not come back
      check_followers($urandom, $urandom, label);
      wait (bist_clock_run);
    end
    $display("late acknowledge: %0d of %0d writes timed out", timed_out, restarts.size());
  endtask

  // short presetn pulse in the middle of a write
  // Clock ratios near 1 are included, because a requester reset is hardest on the handshake
  // when bist_clk is no faster than pclk. Halves of 2010 and 3010 ps keep the edges apart.
  task automatic late_ack_presetn();
    int halves[5] = '{10000, 4000, 3010, 2010, 1250};
    logic [31:0] value_a;
    logic [31:0] value_b;
    bit completed;
    foreach (halves[h]) begin
      if (!run_part(1 + h)) continue;
      bist_half = halves[h];
      wait_bist_cycles(4);
      for (int offset = 0; offset < 28; offset++) begin
        int edges = offset % 2 == 0 ? 1 : 3;
        string label = $sformatf(
            "presetn pulse over %0d pclk edges %0d pclk into a write, bist_clk half %0d ps",
            edges, offset / 2, halves[h]);
        value_a = $urandom;
        value_b = ~value_a;
        write_word_ok(ADDR_SEED_LO, value_a ^ 32'h5A5A_0000, label);

        // write A by hand, cut by presetn
        @(posedge pclk);
        #1;
        psel = 1'b1;
        penable = 1'b0;
        pwrite = 1'b1;
        paddr = ADDR_SEED_LO * 4;
        pwdata = value_a;
        pstrb = 4'hF;
        @(posedge pclk);
        #1;
        penable = 1'b1;
        completed = 1'b0;
        for (int i = 0; i < offset / 2 && !completed; i++) begin
          @(posedge pclk);
          completed = pready === 1'b1;
        end
        #(pclk_half / 2);
        presetn = 1'b0;
        psel = 1'b0;
        penable = 1'b0;
        repeat (edges) @(posedge pclk);
        @(negedge pclk);
        presetn = 1'b1;

        // B at once
        write_word_ok(ADDR_SEED_LO, value_b, label);
        expect_word(ADDR_SEED_LO, value_b, label);
        check_followers($urandom, value_b, label);
      end
    end
  endtask

  task automatic test_access_late_ack();
    slow_func_clocks();
    if (run_part(0)) late_ack_timeout();
    late_ack_presetn();
  endtask

  // engine reset around the end of a read
  task automatic pulse_bist_reset(int width);
    bist_rst_n = 1'b0;
    #(width);
    bist_rst_n = 1'b1;
  endtask

  task automatic engine_reset_read_apb();
    int halves[2] = '{1250, 10000};
    logic [31:0] value;
    logic [31:0] rdata;
    bit error;
    int cycles;
    int shortest;
    int longest;
    int errors;
    int correct;
    foreach (halves[h]) begin
      bist_half = halves[h];
      wait_bist_cycles(4);
      value = $urandom | 32'h8000_0001;
      write_word_ok(ADDR_SEED_LO, value, "latency");
      shortest = APB_TIMEOUT_CYCLES;
      longest = 0;
      repeat (12) begin
        apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
        if (cycles < shortest) shortest = cycles;
        if (cycles > longest) longest = cycles;
      end
      $display("read of SEED_LO with bist_clk half %0d ps: %0d to %0d pclk", halves[h], shortest,
               longest);
      errors = 0;
      correct = 0;
      for (int at = 4 * (shortest - 5); at <= 4 * (longest + 1); at++) begin
        string label = $sformatf("bist_rst_n pulse %0d ps after PSEL, bist_clk half %0d ps",
                                 at * pclk_half / 2, halves[h]);
        int width = at % 2 == 0 ? 1000 : 2 * bist_half;
        if (at < 0) continue;
        write_word_ok(ADDR_SEED_LO, value, label);
        expect_word(ADDR_SEED_LO, value, label);
        fork
          apb_word(1'b0, ADDR_SEED_LO, 32'd0, rdata, error, cycles);
          begin
            wait (psel === 1'b1);
            #(at * pclk_half / 2);
            pulse_bist_reset(width);
          end
        join
        check(error || rdata === value,
              $sformatf("%s: read gave %08h without error after %0d pclk, expected %08h", label,
                        rdata, cycles, value));
        if (error) errors++;
        else if (rdata === value) correct++;
        wait_pclk_cycles(8);
      end
      $display("reads across an engine reset: %0d errors, %0d correct", errors, correct);
    end
  endtask

  // engine reset during a tap access, tck running and stopped
  task automatic engine_reset_tap(bit write);
    logic [31:0] value;
    logic [31:0] rdata;
    logic [63:0] data_in;
    logic [63:0] data_out;
    logic [1:0] status;
    bit error;
    int cycles;
    int counts[4];
    bit pulsed;
    bit window;
    string direction = "read";
    string clock;
    if (write) direction = "write";
    bist_half = 1250;
    wait_bist_cycles(4);
    for (int stopped = 0; stopped < 2; stopped++) begin
      int last = stopped ? 60000 : 140000;
      int step = stopped ? 4000 : 8000;
      if (write && !run_part(stopped)) continue;
      clock = "running";
      if (stopped != 0) clock = "stopped";
      foreach (counts[i]) counts[i] = 0;
      for (int at = 0; at <= last; at += step) begin
        string label = $sformatf("tap %s, bist_rst_n pulse %0d ps after Update-DR, tck %s",
                                 direction, at, clock);
        value = $urandom | 32'h0000_0101;
        if (!write) write_word_ok(ADDR_SEED_HI, value, label);

        // start the access, then cut it
        tap_set_ir(IR_REG_ACCESS);
        data_in = {21'd0, write, WORD_ADDR_WIDTH'(ADDR_SEED_HI), value};
        pulsed = 1'b0;
        fork
          begin
            tap_scan(1'b0, REG_ACCESS_DR_WIDTH, data_in, data_out);
            if (stopped) begin
              wait (pulsed);
              #2us;
            end
            tap_idle(first_access_bound_tap("bist"));
          end
          begin
            int updates = tap_updates_dr;
            wait (tap_updates_dr != updates);
            @(posedge tck);
            #(at);
            pulse_bist_reset(2 * bist_half);
            pulsed = 1'b1;
          end
        join
        tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
        tap_idle(tap_access_idle());
        status = data_out[33:32];
        rdata = data_out[31:0];
        counts[status]++;
        // A pulse before the next rising edge of tck after the take may leave the access to be
        // served after the reset.
        window = stopped || at < 2 * tck_half;
        if (write)
          check(status == ACCESS_OK || status == ACCESS_ERROR,
                $sformatf("%s: status %0d", label, status));
        else
          check(status == ACCESS_ERROR || (status == ACCESS_OK && (rdata === value ||
                (window && rdata === 32'd0))),
                $sformatf("%s: status %0d data %08h, expected %08h", label, status, rdata,
                          value));

        // applied after the reset only from the window, and the next accesses succeed
        expect_word(ADDR_SEED_HI, write && window && status == ACCESS_OK ? value : 32'd0,
                    label);
        tap_access_raw(1'b0, ADDR_ID_CHAINS, 32'd0, rdata, status);
        check(status == ACCESS_OK && rdata === id_chains_value(),
              $sformatf("%s: next tap read status %0d data %08h", label, status, rdata));
      end
      $display("tap %s, tck %s: status ok %0d, error %0d, other %0d", direction, clock,
               counts[ACCESS_OK], counts[ACCESS_ERROR],
               counts[ACCESS_PENDING] + counts[ACCESS_IGNORED]);
    end
  endtask

  task automatic test_engine_reset_read();
    slow_func_clocks();
    if (run_part(0)) engine_reset_read_apb();
    if (run_part(1)) engine_reset_tap(1'b0);
  endtask

  task automatic test_engine_reset_tap_write();
    slow_func_clocks();
    engine_reset_tap(1'b1);
  endtask

  // first access after an engine reset with the tester clock
  task automatic test_slow_tester_release();
    logic [31:0] value;
    logic [31:0] rdata;
    logic [63:0] data_in;
    logic [63:0] data_out;
    logic [1:0] status;
    bit error;
    int cycles;
    logic bit_out;
    bist_half = 10000;
    wait_bist_cycles(4);

    // apb, released at several phases of bist_clk
    for (int phase = 0; phase < 10; phase++) begin
      string label = $sformatf("apb access %0d ps after the engine reset", phase * 2000);
      value = $urandom | 32'h0001_0000;
      pulse_bist_reset(2 * bist_half + phase * 2000);
      if (phase % 2 == 0) begin
        apb_word(1'b1, ADDR_SEED_LO, value, rdata, error, cycles);
        check(!error, $sformatf("%s: first write refused after %0d pclk", label, cycles));
        expect_word(ADDR_SEED_LO, value, label);
      end else begin
        apb_word(1'b0, ADDR_ID_CHAINS, 32'd0, rdata, error, cycles);
        check(!error && rdata === id_chains_value(),
              $sformatf("%s: first read gave %08h error %0d after %0d pclk", label, rdata, error,
                        cycles));
      end
      $display("%s: %0d pclk", label, cycles);
    end

    // tap, Update-DR right after the release
    for (int phase = 0; phase < 4; phase++) begin
      string label = $sformatf("tap write %0d ps after the engine reset", phase * 5000);
      value = $urandom | 32'h0001_0000;
      tap_set_ir(IR_REG_ACCESS);
      data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value};
      tap_walk(TAP_SHIFT_DR, 1'b0);
      for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
        tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
      bist_rst_n = 1'b0;
      #(4 * bist_half);
      bist_rst_n = 1'b1;
      #(phase * 5000);
      tap_move(1'b1);
      tap_idle(tap_access_idle() + 16);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      tap_idle(tap_access_idle());
      status = data_out[33:32];
      check(status == ACCESS_OK, $sformatf("%s: status %0d", label, status));
      expect_word(ADDR_SEED_LO, value, label);
    end
  endtask

  // tap reset in the middle of an access
  bit tck_hold_tms = 1'b0;

  // one tck cycle that takes tms from tck_hold_tms while a trst_n pulse is placed
  task automatic tap_clock_cycle(bit tms_value, int low_extra);
    tms = tck_hold_tms ? 1'b1 : tms_value;
    #(tck_half + low_extra);
    last_tck_rise = $time;
    tck = 1'b1;
    if (trst_n) begin
      tap_state = TAP_NEXT[tap_state][tms];
      if (tap_state == TAP_RESET) tap_ir = IR_IDCODE;
      if (tap_state == TAP_UPDATE_DR) tap_updates_dr++;
    end
    #(tck_half);
    last_tck_fall = $time;
    tck = 1'b0;
  endtask

  task automatic apb_word_read(int word_addr, output logic [31:0] rdata, output bit error);
    int cycles;
    apb_word(1'b0, word_addr, 32'd0, rdata, error, cycles);
  endtask

  // write A to SEED_LO, cut by Test-Logic-Reset at a point given by at (ps after the edge that
  // enters Update-DR, trst_n) or by idle_cycles (tck cycles in Run-Test/Idle before TMS)
  task automatic cut_tap_write(bit by_trst, int at, int idle_cycles, int low_extra,
                               logic [31:0] value_a);
    logic [63:0] data_in;
    logic bit_out;
    bit pulsed;
    tap_set_ir(IR_REG_ACCESS);
    data_in = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value_a};
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    if (by_trst) begin
      pulsed = 1'b0;
      fork
        begin
          tap_clock_cycle(1'b1, 0);
          while (!pulsed) tap_clock_cycle(1'b0, 0);
          repeat (2) tap_clock_cycle(1'b1, 0);
        end
        begin
          int updates = tap_updates_dr;
          wait (tap_updates_dr != updates);
          #(at);
          tck_hold_tms = 1'b1;
          tms = 1'b1;
          trst_n = 1'b0;
          #3000;
          trst_n = 1'b1;
          pulsed = 1'b1;
        end
      join
      tck_hold_tms = 1'b0;
    end else begin
      tap_clock_cycle(1'b1, 0);
      for (int i = 0; i < idle_cycles; i++) tap_clock_cycle(1'b0, i == 0 ? low_extra : 0);
      repeat (5) tap_clock_cycle(1'b1, 0);
    end
    check(tap_state == TAP_RESET, "tap table not in Test-Logic-Reset after the cut");
  endtask

  task automatic test_tap_reset_write();
    int halves[3] = '{1250, 4000, 10000};
    int applied[3];
    int kept[3];
    logic [31:0] value_a;
    logic [31:0] value_c;
    logic [31:0] value_d;
    logic [31:0] value_b1;
    logic [31:0] value_b2;
    logic [31:0] rdata;
    logic [63:0] captured[5];
    bit error;
    slow_func_clocks();
    foreach (halves[h]) begin
      int last = 12 * tck_half + 20 * halves[h];
      int step = ((last / 14 + 9) / 10) * 10;
      bist_half = halves[h];
      wait_bist_cycles(4);
      foreach (applied[k]) begin
        applied[k] = 0;
        kept[k] = 0;
      end
      for (int kind = 0; kind < 3; kind++) begin
        int points = kind == 1 ? 14 : kind == 2 ? 10 : 6;
        if (!run_part(h)) continue;
        for (int p = 0; p < points; p++) begin
          int at = p * step + 10 * ($urandom % (step / 10));
          int low_extra = 10 * ($urandom % (2 * tck_half / 10));
          int restart = p * 8000 + 10 * ($urandom % 800);
          string label;
          if (kind == 1)
            label = $sformatf("trst_n pulse %0d ps after Update-DR, bist_clk half %0d ps", at,
                              halves[h]);
          else if (kind == 2)
            label = $sformatf(
                "tms reset from Update-DR, bist_clk held until %0d ps after it, half %0d ps",
                restart, halves[h]);
          else
            label = $sformatf("tms reset after %0d idle cycles, bist_clk half %0d ps", p,
                              halves[h]);
          value_a = $urandom;
          value_c = value_a ^ 32'h00FF_00FF;
          value_d = value_a ^ 32'hF0F0_F0F0;
          value_b1 = value_a ^ 32'h0F0F_0000;
          value_b2 = value_a ^ 32'h0000_0F0F;
          write_word_ok(ADDR_SEED_LO, value_c, label);
          write_word_ok(ADDR_SEED_HI, value_d, label);

          // write A, cut by the reset
          // With bist_clk held from before Update-DR, the engine sees A only after the restart,
          // which can then fall before or after Test-Logic-Reset.
          if (kind == 2) begin
            @(negedge bist_clk);
            bist_clock_run = 1'b0;
            fork
              begin
                int updates = tap_updates_dr;
                wait (tap_updates_dr != updates);
                #(restart);
                bist_clock_run = 1'b1;
              end
              cut_tap_write(1'b0, 0, 0, 0, value_a);
            join
          end else begin
            cut_tap_write(kind == 1, at, p, low_extra, value_a);
          end

          // B to the same register and to another at once, A seen through the apb meanwhile
          // Each scan captures the result of the access started by the scan before it.
          fork
            begin
              logic [31:0] seen;
              bit seen_error;
              apb_word_read(ADDR_SEED_LO, seen, seen_error);
              check(!seen_error && (seen === value_a || seen === value_c),
                    $sformatf("%s: SEED_LO is %08h error %0d after the cut, expected %08h or %08h",
                              label, seen, seen_error, value_a, value_c));
              if (seen === value_a) applied[kind]++;
              else kept[kind]++;
            end
            begin
              logic [63:0] words[5];
              logic [63:0] data_out;
              words[0] = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_LO), value_b1};
              words[1] = {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), value_b2};
              words[2] = 64'(ADDR_SEED_LO) << DATA_WIDTH;
              words[3] = 64'(ADDR_SEED_HI) << DATA_WIDTH;
              words[4] = 64'(ADDR_ID) << DATA_WIDTH;
              tap_set_ir(IR_REG_ACCESS);
              foreach (words[i]) begin
                tap_scan(1'b0, REG_ACCESS_DR_WIDTH, words[i], data_out);
                tap_idle(tap_access_idle());
                captured[i] = data_out;
              end
            end
          join

          // both read back through each master
          check(captured[1][33:32] == ACCESS_OK,
                $sformatf("%s: write B to SEED_LO status %0d", label, captured[1][33:32]));
          check(captured[2][33:32] == ACCESS_OK,
                $sformatf("%s: write B to SEED_HI status %0d", label, captured[2][33:32]));
          check(captured[3][33:32] == ACCESS_ERROR ||
                (captured[3][33:32] == ACCESS_OK && captured[3][31:0] === value_b1),
                $sformatf("%s: tap read of SEED_LO status %0d data %08h, expected %08h", label,
                          captured[3][33:32], captured[3][31:0], value_b1));
          check(captured[4][33:32] == ACCESS_ERROR ||
                (captured[4][33:32] == ACCESS_OK && captured[4][31:0] === value_b2),
                $sformatf("%s: tap read of SEED_HI status %0d data %08h, expected %08h", label,
                          captured[4][33:32], captured[4][31:0], value_b2));
          apb_word_read(ADDR_SEED_LO, rdata, error);
          check(error || rdata === value_b1,
                $sformatf("%s: apb read of SEED_LO %08h, expected %08h", label, rdata, value_b1));
          apb_word_read(ADDR_SEED_HI, rdata, error);
          check(error || rdata === value_b2,
                $sformatf("%s: apb read of SEED_HI %08h, expected %08h", label, rdata, value_b2));

          // A is never applied after B
          wait_pclk_cycles(100);
          expect_word(ADDR_SEED_LO, value_b1, {label, ", later"});
          expect_word(ADDR_SEED_HI, value_b2, {label, ", later"});
        end
      end
      foreach (applied[k]) begin
        string source = "tms";
        if (k == 1) source = "trst_n";
        if (k == 2) source = "tms with bist_clk held";
        $display("tap reset by %s in a write, bist_clk half %0d ps: A applied %0d of %0d", source,
                 halves[h], applied[k], applied[k] + kept[k]);
      end
    end
  endtask

  `TB_TEST(pins_lbist_toggle)
  `TB_TEST(tap_trst_release)
  `TB_TEST(access_late_ack)
  `TB_TEST(engine_reset_read)
  `TB_TEST(engine_reset_tap_write)
  `TB_TEST(slow_tester_release)
  `TB_TEST(tap_reset_write)
