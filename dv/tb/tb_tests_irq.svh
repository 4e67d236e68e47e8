  // irq through an engine reset, with irq high and low when the reset comes

  `TB_TEST(irq_engine_reset)

  typedef enum int {
    IRQ_RESET_ANY,
    IRQ_RESET_SHORT,
    IRQ_RESET_LONG
  } irq_reset_kind_e;

  // STATUS.DONE and IRQ_ENABLE.DONE as the model holds them
  function automatic bit model_irq();
    int unsigned status;
    int unsigned enable;
    void'(clb_model_access(MASTER_APB, 0, ADDR_STATUS, 32'd0, 0, status));
    void'(clb_model_access(MASTER_APB, 0, ADDR_IRQ_ENABLE, 32'd0, 0, enable));
    return status[STATUS_DONE_BIT] & enable[0];
  endfunction

  // one bist_clk period plus four pclk periods
  function automatic int irq_bound();
    return 2 * bist_half + 8 * pclk_half;
  endfunction

  task automatic irq_wait_until(time moment);
    if (moment > $time) #(moment - $time);
  endtask

  // irq watch
  // While the watch is on, irq must read 0 at every pclk edge after irq_low_from, and once it
  // has read 0 it must not rise again.
  bit irq_watch = 1'b0;
  bit irq_seen_low = 1'b0;
  time irq_low_from = 0;
  time irq_reset_time = 0;
  string irq_step = "";
  time done_rise_time = 0;

  always @(posedge bist_done) done_rise_time = $time;

  always @(posedge pclk) begin
    if (irq_watch) begin
      if (irq === 1'b0) begin
        irq_seen_low = 1'b1;
      end else if (irq_seen_low || $time > irq_low_from) begin
        fail($sformatf("%s: irq %b at %0t, bist_rst_n last fell at %0t", irq_step, irq, $time,
                       irq_reset_time));
        irq_watch = 1'b0;
      end
    end
  end

  function automatic void irq_watch_from(time from, string step);
    irq_low_from = from;
    irq_seen_low = 1'b0;
    irq_step = step;
    irq_watch = 1'b1;
  endfunction

  // reset lengths from a little over one bist_clk period to many
  function automatic int irq_reset_width(irq_reset_kind_e kind);
    int bist_period = 2 * bist_half;
    int shortest = kind == IRQ_RESET_LONG ? irq_bound() + 2 * bist_period : bist_period + 10;
    int longest = kind == IRQ_RESET_SHORT ? 2 * bist_period :
        41 * bist_period + 16 * pclk_half;
    return shortest + 10 * $urandom_range(0, (longest - shortest) / 10);
  endfunction

  // bist_rst_n alone at a random phase of both clocks, then a stretch long enough for any
  // stale irq_status to cross
  task automatic irq_reset(int width, bit irq_high, string step);
    @(posedge pclk);
    #(10 * $urandom_range(0, (2 * pclk_half + 2 * bist_half) / 10 - 1) + 5);
    if (irq_high) irq_watch_from($time + time'(irq_bound()), step);
    else irq_step = step;
    irq_reset_time = $time;
    run_armed = 1'b0;
    check_chain_in = 1'b0;
    bist_rst_n = 1'b0;
    #(width);
    bist_rst_n = 1'b1;
    clb_model_engine_reset();
    clb_model_set_test_active(0);
    @(posedge bist_clk);
    #(8 * irq_bound() + 4 * bist_half);
    $display("%s: bist_rst_n for %0d ps from %0t", step, width, irq_reset_time);
  endtask

  task automatic irq_check_cleared(int master, string step);
    logic [31:0] status;
    logic [31:0] enable;
    bit error;
    reg_read(master, ADDR_STATUS, status, error);
    reg_read(master, ADDR_IRQ_ENABLE, enable, error);
    check(status[STATUS_DONE_BIT] === 1'b0 && enable[0] === 1'b0 && !model_irq() &&
          bist_done === 1'b0,
          $sformatf("%s: STATUS %08h, IRQ_ENABLE %08h, bist_done %b after bist_rst_n", step,
                    status, enable, bist_done));
  endtask

  // A run to DONE, after which irq must match the model within the bound of DONE rising.
  task automatic irq_run(int master, lbist_cfg_t cfg, bit enable, string step);
    bit seen;
    enter_test_mode(master, 1'b0);
    lbist_configure(master, cfg);
    if (enable) reg_write_ok(master, ADDR_IRQ_ENABLE, 32'd1);
    lbist_start(master, cfg);
    if (enable) irq_watch = 1'b0;
    wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
    check(seen, {step, ": bist_done did not rise"});
    if (!seen) return;
    clb_model_run_complete();
    irq_wait_until(done_rise_time + time'(irq_bound()) + 1);
    check(irq === model_irq(),
          $sformatf("%s: irq %b %0d ps after DONE rose, model %0d", step, irq, irq_bound(),
                    model_irq()));
    lbist_check_result(master, cfg, 1'b0);
  endtask

  task automatic irq_high_case(int master, lbist_cfg_t cfg, int width, string step);
    irq_run(master, cfg, 1'b1, step);
    irq_reset(width, 1'b1, step);
    irq_check_cleared(master, step);
  endtask

  // irq low through DONE clear in mid-run, or through IRQ_ENABLE.DONE clear after the run
  task automatic irq_low_case(int master, lbist_cfg_t cfg, bit mid_run, int width, string step);
    irq_watch_from($time, step);
    if (mid_run) begin
      enter_test_mode(master, 1'b0);
      lbist_configure(master, cfg);
      reg_write_ok(master, ADDR_IRQ_ENABLE, 32'd1);
      lbist_start(master, cfg);
      wait_bist_cycles($urandom_range(1, run_cycles_formula(cfg) / 4));
      check(bist_done === 1'b0, {step, ": run ended before bist_rst_n"});
      irq_reset(width, 1'b0, step);
      wait_bist_cycles(run_cycles_formula(cfg));
    end else begin
      irq_run(master, cfg, 1'b0, step);
      irq_reset(width, 1'b0, step);
    end
    irq_check_cleared(master, step);
  endtask

  task automatic test_irq_engine_reset();
    irq_reset_kind_e high_kinds[3] = '{IRQ_RESET_LONG, IRQ_RESET_ANY, IRQ_RESET_SHORT};
    irq_reset_kind_e low_kinds[3] = '{IRQ_RESET_LONG, IRQ_RESET_SHORT, IRQ_RESET_ANY};
    int master = master_from_plusargs();
    int rounds = plusarg_int("rounds", 3);
    lbist_cfg_t cfg;

    // clocks
    bist_half = 500_000 / plusarg_int("bist_mhz", 400) / 10 * 10;
    pclk_half = 500_000 / plusarg_int("pclk_mhz", 250) / 10 * 10;
    wait_bist_cycles(4);
    wait_pclk_cycles(20 + 12 * bist_half / pclk_half);
    $display("irq engine reset: pclk %0d ps, bist_clk %0d ps, bound %0d ps", 2 * pclk_half,
             2 * bist_half, irq_bound());
    cfg = lbist_cfg_from_plusargs();
    cfg.length = plusarg_int("length", 8);
    cfg.patterns = plusarg_int("patterns", 2);
    irq_watch_from($time, "start");

    for (int r = 0; r < rounds; r++) begin
      bit mid_run = r % 2 == 0;
      string low_step;
      if (mid_run) low_step = $sformatf("round %0d, irq low in a run", r);
      else low_step = $sformatf("round %0d, irq low with IRQ_ENABLE clear", r);
      irq_high_case(master, cfg, irq_reset_width(high_kinds[r%3]),
                    $sformatf("round %0d, irq high", r));
      irq_low_case(master, cfg, mid_run, irq_reset_width(low_kinds[r%3]), low_step);
    end

    // nothing left over from the resets
    irq_run(master, cfg, 1'b1, "after the last reset");
    check(irq === 1'b1, "irq low after the last run");
    reg_write_ok(master, ADDR_STATUS, 32'd1 << STATUS_DONE_BIT);
    #(irq_bound() + 1);
    check(irq === 1'b0 && !model_irq(), "irq still high after DONE cleared");
  endtask
