  // background reads of the ID registers, which no reset changes
  bit apb_traffic_on = 1'b0;
  bit apb_traffic_busy = 1'b0;
  int apb_traffic_errors = 0;
  bit tap_traffic_on = 1'b0;
  bit tap_traffic_busy = 1'b0;
  int tap_traffic_errors = 0;

  task automatic apb_traffic();
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_traffic_busy = 1'b1;
    while (apb_traffic_on) begin
      int word_addr = $urandom_range(ADDR_ID, ADDR_ID_CHAINS);
      apb_transfer(1'b0, word_addr * 4, 0, 0, rdata, error, cycles);
      if (error) apb_traffic_errors++;
      else
        check(rdata === reset_value(word_addr),
              $sformatf("background apb read of %03h gave %08h", word_addr * 4, rdata));
    end
    apb_traffic_busy = 1'b0;
  endtask

  task automatic tap_traffic();
    logic [31:0] rdata;
    logic [1:0] status;
    tap_traffic_busy = 1'b1;
    while (tap_traffic_on) begin
      tap_access_raw(1'b0, ADDR_ID_CHAINS, 32'd0, rdata, status);
      if (status != ACCESS_OK) tap_traffic_errors++;
      else
        check(rdata === id_chains_value(), $sformatf("background tap read gave %08h", rdata));
    end
    tap_traffic_busy = 1'b0;
  endtask

  task automatic start_traffic(bit apb, bit tap);
    apb_traffic_on = apb;
    tap_traffic_on = tap;
    apb_traffic_errors = 0;
    tap_traffic_errors = 0;
    if (apb)
      fork
        apb_traffic();
      join_none
    if (tap)
      fork
        tap_traffic();
      join_none
    wait_pclk_cycles(2);
  endtask

  task automatic stop_traffic();
    apb_traffic_on = 1'b0;
    tap_traffic_on = 1'b0;
    wait (!apb_traffic_busy && !tap_traffic_busy);
  endtask

  // A write whose outcome a reset left open is resolved by reading the register back.
  function automatic void resolve_write(int master, int word_addr, logic [31:0] old_value,
                                        logic [31:0] new_value, logic [31:0] seen);
    check(seen === old_value || seen === new_value,
          $sformatf("%03h reads %08h, neither %08h nor %08h", word_addr * 4, seen, old_value,
                    new_value));
    if (seen === new_value && new_value !== old_value)
      model_write(master, word_addr, new_value, 4'hF, 1'b0);
  endfunction

  task automatic finish_run(int master, lbist_cfg_t cfg);
    bit seen;
    wait_bist_done(run_cycles_formula(cfg) + 4000, seen);
    check(seen, "bist_done did not rise");
    clb_model_run_complete();
    lbist_check_result(master, cfg, 1'b0);
    reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_DONE_BIT);
  endtask

  task automatic test_reset_alone();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    logic [31:0] rdata;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [63:0] data_out;
    logic [1:0] status;
    bit error;
    bit seen;
    int cycles;
    cfg.length = plusarg_int("length", 128);
    cfg.patterns = plusarg_int("patterns", 40);
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_configure(MASTER_APB, cfg);

    // trst_n during a tap write, apb traffic and a run carry on
    if (run_part(0)) begin
      lbist_start(MASTER_APB, cfg);
      start_traffic(1'b1, 1'b0);
      reg_read(MASTER_TAP, ADDR_IRQ_ENABLE, old_value, error);
      new_value = ~old_value & 32'd1;
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_IRQ_ENABLE), new_value},
               data_out);
      tms = 1'b1;
      #(tck_half);
      trst_n = 1'b0;
      #(8 * tck_half);
      trst_n = 1'b1;
      tap_access_raw(1'b0, ADDR_IRQ_ENABLE, 32'd0, rdata, status);
      check(status == ACCESS_OK, $sformatf("first tap access after trst_n: status %0d", status));
      resolve_write(MASTER_TAP, ADDR_IRQ_ENABLE, old_value, new_value, rdata);
      stop_traffic();
      check(apb_traffic_errors == 0, "apb transfers failed across trst_n");
      finish_run(MASTER_APB, cfg);
    end

    // presetn during an apb write, tap traffic and a run carry on
    if (run_part(1)) begin
      lbist_start(MASTER_APB, cfg);
      start_traffic(1'b0, 1'b1);
      apb_read(ADDR_IRQ_ENABLE, old_value, error);
      new_value = ~old_value & 32'd1;
      @(posedge pclk);
      #1;
      psel = 1'b1;
      pwrite = 1'b1;
      paddr = ADDR_IRQ_ENABLE * 4;
      pwdata = new_value;
      pstrb = 4'hF;
      @(posedge pclk);
      #1;
      penable = 1'b1;
      @(posedge pclk);
      #(pclk_half / 2);
      presetn = 1'b0;
      psel = 1'b0;
      penable = 1'b0;
      wait_pclk_cycles(3);
      #1;
      psel = 1'b1;
      wait_pclk_cycles(1);
      #1;
      penable = 1'b1;
      wait_pclk_cycles(3);
      check(pready === 1'b0, "transfer accepted while presetn low");
      #1;
      psel = 1'b0;
      penable = 1'b0;
      @(negedge pclk);
      presetn = 1'b1;
      apb_transfer(1'b0, ADDR_IRQ_ENABLE * 4, 0, 0, rdata, error, cycles);
      $display("first apb read after presetn: error %0d after %0d pclk", error, cycles);
      check(!error, "first apb read after presetn failed");
      resolve_write(MASTER_APB, ADDR_IRQ_ENABLE, old_value, new_value, rdata);
      stop_traffic();
      check(tap_traffic_errors == 0, "tap accesses failed across presetn");
      finish_run(MASTER_APB, cfg);
    end

    // bist_rst_n in a run with both masters busy
    if (run_part(2)) begin
      lbist_start(MASTER_APB, cfg);
      start_traffic(1'b1, 1'b1);
      wait_bist_cycles(run_cycles_formula(cfg) / 2);
      run_armed = 1'b0;
      check_chain_in = 1'b0;
      bist_rst_n = 1'b0;
      apb_traffic_on = 1'b0;
      wait (!apb_traffic_busy);
      wait_bist_cycles(6);
      check(cut_scan_en === 1'b0 && cut_test_mode === 1'b0 && bist_done === 1'b0 &&
            scan_out === '0, "engine outputs not at reset values in bist_rst_n");
      @(negedge pclk);
      bist_rst_n = 1'b1;
      clb_model_engine_reset();
      clb_model_set_test_active(0);
      apb_transfer(1'b0, ADDR_CTRL * 4, 0, 0, rdata, error, cycles);
      $display("first apb read after bist_rst_n: error %0d data %08h after %0d pclk", error, rdata,
               cycles);
      check(error || rdata === 32'd0, "CTRL not reset by bist_rst_n");
      stop_traffic();
      $display("background errors across bist_rst_n: apb %0d, tap %0d", apb_traffic_errors,
               tap_traffic_errors);
      test_reg_reset();
      check(bist_done === 1'b0, "a run ended by bist_rst_n gave a result");
      wait_status(STATUS_TEST_ACTIVE_BIT, 1'b0, 10, seen);
      check(seen, "TEST_ACTIVE set after bist_rst_n");
      enter_test_mode(MASTER_TAP, 1'b0);
      lbist_configure(MASTER_TAP, cfg);
      lbist_start(MASTER_TAP, cfg);
      finish_run(MASTER_TAP, cfg);
    end
  endtask

  // DR-4: a one-cycle bist_rst_n pulse during an access
  task automatic engine_reset_pulse();
    bist_rst_n = 1'b0;
    #(2 * bist_half);
    bist_rst_n = 1'b1;
    clb_model_engine_reset();
  endtask

  task automatic test_engine_reset_pulse();
    logic [31:0] rdata;
    logic [31:0] value;
    logic [63:0] data_out;
    logic [1:0] status;
    bit error;
    int cycles;

    // apb write
    value = $urandom;
    fork
      apb_transfer(1'b1, ADDR_SEED_LO * 4, value, 4'hF, rdata, error, cycles);
      begin
        @(posedge pclk iff psel && penable);
        #1000;
        engine_reset_pulse();
      end
    join
    check(error, "apb write across a bist_rst_n pulse ended without PSLVERR");
    apb_read(ADDR_SEED_LO, rdata, error);
    check(!error && rdata === 32'd0, $sformatf("SEED_LO %08h after the pulse", rdata));
    apb_write(ADDR_SEED_LO, value, error);
    check(!error, "apb write after the pulse refused");
    apb_read(ADDR_SEED_LO, rdata, error);

    // tap write with tck running
    for (int stopped = 0; stopped < 2; stopped++) begin
      value = $urandom;
      tap_set_ir(IR_REG_ACCESS);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, {21'd0, 1'b1, WORD_ADDR_WIDTH'(ADDR_SEED_HI), value},
               data_out);
      if (stopped) begin
        #(tck_half / 2);
        engine_reset_pulse();
        #2us;
      end else begin
        tap_move(1'b0);
        #(tck_half / 2);
        engine_reset_pulse();
      end
      // With tck stopped the pulse falls before the next rising edge after the take, so the
      // write may also complete after the reset, within the bound of a first access.
      tap_idle(first_access_bound_tap("bist"));
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      status = data_out[33:32];
      check(status == ACCESS_ERROR || status == ACCESS_OK,
            $sformatf("tap write across a bist_rst_n pulse (tck %s): status %0d",
                      stopped ? "stopped" : "running", status));
      tap_idle(tap_access_idle());
      tap_access_raw(1'b0, ADDR_SEED_HI, 32'd0, rdata, status);
      check(status == ACCESS_OK && (rdata === 32'd0 || (stopped && data_out[33:32] == ACCESS_OK &&
            rdata === value)), $sformatf("SEED_HI %08h status %0d after the pulse", rdata, status));
      if (rdata === value) model_write(MASTER_TAP, ADDR_SEED_HI, value, 4'hF, 1'b0);
      tap_write(ADDR_SEED_HI, value, error);
      check(!error, "tap write after the pulse refused");
      tap_read(ADDR_SEED_HI, rdata, error);
    end
  endtask

  // a stopped bist_clk never stalls the apb
  task automatic test_apb_bist_clk_stopped();
    logic [31:0] rdata;
    bit error;
    int cycles;
    logic [31:0] old_value;
    apb_read(ADDR_IRQ_ENABLE, old_value, error);
    @(negedge bist_clk);
    bist_clock_run = 1'b0;
    apb_transfer(1'b0, ADDR_ID * 4, 0, 0, rdata, error, cycles);
    check(error && cycles <= APB_TIMEOUT_CYCLES,
          $sformatf("read with bist_clk stopped: error %0d after %0d pclk", error, cycles));
    apb_transfer(1'b1, ADDR_IRQ_ENABLE * 4, ~old_value, 4'hF, rdata, error, cycles);
    check(error && cycles <= APB_TIMEOUT_CYCLES,
          $sformatf("write with bist_clk stopped: error %0d after %0d pclk", error, cycles));
    wait_pclk_cycles(20);
    bist_clock_run = 1'b1;
    apb_transfer(1'b0, ADDR_IRQ_ENABLE * 4, 0, 0, rdata, error, cycles);
    if (error) apb_transfer(1'b0, ADDR_IRQ_ENABLE * 4, 0, 0, rdata, error, cycles);
    check(!error, "apb read after bist_clk restarted failed");
    resolve_write(MASTER_APB, ADDR_IRQ_ENABLE, old_value, ~old_value & 32'd1, rdata);
    apb_read(ADDR_IRQ_ENABLE, rdata, error);
    apb_read(ADDR_ID, rdata, error);
  endtask

  // tester bist_clk at 50 MHz and a first access right after an engine reset
  task automatic test_slow_tester();
    lbist_cfg_t cfg;
    logic [31:0] rdata;
    logic [1:0] status;
    bit error;
    int cycles;
    bist_half = 10000;
    cfg = lbist_cfg_from_plusargs();
    wait_bist_cycles(4);
    bist_rst_n = 1'b0;
    wait_bist_cycles(2);
    @(negedge pclk);
    bist_rst_n = 1'b1;
    clb_model_engine_reset();
    apb_transfer(1'b0, ADDR_ID_CHAINS * 4, 0, 0, rdata, error, cycles);
    $display("first apb read after the engine reset: error %0d after %0d pclk", error, cycles);
    check(error || rdata === id_chains_value(), "wrong data on the first read");
    apb_read(ADDR_ID_CHAINS, rdata, error);
    check(!error, "second apb read after the engine reset failed");
    bist_rst_n = 1'b0;
    wait_bist_cycles(2);
    #(tck_half / 3);
    bist_rst_n = 1'b1;
    clb_model_engine_reset();
    tap_access_raw(1'b0, ADDR_ID, 32'd0, rdata, status);
    $display("first tap read after the engine reset: status %0d", status);
    tap_read(ADDR_ID, rdata, error);
    check(!error, "second tap read after the engine reset failed");
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_run(MASTER_APB, cfg);
  endtask
