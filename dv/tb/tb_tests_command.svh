  // COMMAND writes that carry neither START nor STOP

  `TB_TEST(command_without_start)

  // Every write here must start and stop nothing. The TAP sets every strobe, so only the
  // writes with byte 0 strobed apply to it.
  task automatic command_quiet_writes(int master, bit busy, string what);
    logic [31:0] both = (32'd1 << COMMAND_START_BIT) | (32'd1 << COMMAND_STOP_BIT);
    logic [31:0] data[$] = '{32'd0, ~both};
    logic [3:0] strobes[$] = '{4'hF, 4'hF};
    logic [31:0] old_status;
    logic [31:0] status;
    bit read_error;
    bit done_pin = bist_done;
    bit pass_pin = bist_pass;
    int rises = scan_en_rises;

    if (master == MASTER_APB) begin
      data = {data, both, both, both & ~(32'd1 << COMMAND_STOP_BIT),
              both & ~(32'd1 << COMMAND_START_BIT), 32'hFFFF_FFFF, ~both, 32'd0};
      strobes = {strobes, 4'hE, 4'h0, 4'hE, 4'h2, 4'hE, 4'h1, 4'h1};
    end
    status_peek(old_status);

    foreach (data[i]) begin
      string step = $sformatf("%s, COMMAND %08h strobes %h", what, data[i], strobes[i]);
      bit error;
      if (master == MASTER_APB) apb_write_strb(ADDR_COMMAND, data[i], strobes[i], error);
      else reg_write(master, ADDR_COMMAND, data[i], error);
      check(!error, {step, ": refused"});
      wait_bist_cycles(4);
      status_peek(status);
      check(status[STATUS_BUSY_BIT] === busy,
            $sformatf("%s: BUSY %b, expected %b", step, status[STATUS_BUSY_BIT], busy));
      check(status[STATUS_CONFIG_ERROR_BIT] === 1'b0, {step, ": CONFIG_ERROR set"});
      if (!busy) begin
        check(status[STATUS_DONE_BIT+:3] === old_status[STATUS_DONE_BIT+:3],
              $sformatf("%s: DONE, PASS and FAIL %03b, before %03b", step,
                        status[STATUS_DONE_BIT+:3], old_status[STATUS_DONE_BIT+:3]));
        check(bist_done === done_pin && bist_pass === pass_pin,
              $sformatf("%s: bist_done %b bist_pass %b, before %b %b", step, bist_done,
                        bist_pass, done_pin, pass_pin));
        check(cut_scan_en === 1'b0 && scan_en_rises == rises, {step, ": cut_scan_en rose"});
      end
    end

    // STATUS against the model where it is known
    reg_read(master, ADDR_STATUS, status, read_error);
  endtask

  task automatic test_command_without_start();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    lbist_cfg_t scan_cfg;
    int master = master_from_plusargs();
    bit compressed = plusarg_int("compressed", 0) != 0;
    bit seen;

    // long enough for the TAP writes to land inside the run
    cfg.length = plusarg_int("length", 64);
    cfg.patterns = plusarg_int("patterns", 40);
    scan_cfg = cfg;
    scan_cfg.length = plusarg_int("scan_length", 32);
    if (compressed) cs_setup();
    enter_test_mode(master, 1'b0);
    lbist_configure(master, cfg);
    command_quiet_writes(master, 1'b0, "idle with no result");

    // a failing then a passing run, each left with its result
    for (int run = 0; run < 2; run++) begin
      string what = $sformatf("LBIST run %0d", run);
      if (run == 1) begin
        check(clb_model_signature_known() != 0, "model gives no signature");
        cfg.expect_value = clb_model_expected_signature();
        reg_write_ok(master, ADDR_EXPECT_LO, cfg.expect_value[31:0]);
        reg_write_ok(master, ADDR_EXPECT_HI, cfg.expect_value[63:32]);
      end
      lbist_start(master, cfg);
      command_quiet_writes(master, 1'b1, what);
      wait_bist_done(run_cycles_formula(cfg) + 2000, seen);
      check(seen, {what, ": bist_done did not rise"});
      clb_model_run_complete();
      lbist_check_result(master, cfg, 1'b0);
      check(bist_pass === 1'(run), $sformatf("%s: bist_pass %b", what, bist_pass));
      command_quiet_writes(master, 1'b0, {what, ", idle with its result"});
    end

    // invalid configuration
    reg_write_ok(master, ADDR_PATTERN_COUNT, 32'd0);
    command_quiet_writes(master, 1'b0, "idle with PATTERN_COUNT 0");
    expect_start_refused(master, "PATTERN_COUNT 0");
    reg_write_ok(master, ADDR_PATTERN_COUNT, 32'(cfg.patterns));

    // The loads run alongside the writes, so that these land in shift, capture and waiting cycles.
    if (compressed) begin
      run_armed = 1'b0;
      enter_test_mode(master, 1'b1);
      cs_configure(scan_cfg, CS_CODE_CYCLES, master);
      cs_start(master);
      fork
        for (int p = 0; p < 4; p++) begin
          cs_load(cs_random_words(cs_init + scan_cfg.length), cs_init + scan_cfg.length, 0);
          cs_check_plain_load($sformatf("compressed scan, load %0d", p));
        end
        command_quiet_writes(master, 1'b1, "compressed-scan run");
      join
      cs_finish("compressed scan");
      cs_report("compressed scan");
      enter_test_mode(master, 1'b0);
      lbist_configure(master, cfg);
    end

    // a proper START after all of them
    cfg.expect_value = ~cfg.expect_value;
    reg_write_ok(master, ADDR_EXPECT_LO, cfg.expect_value[31:0]);
    reg_write_ok(master, ADDR_EXPECT_HI, cfg.expect_value[63:32]);
    lbist_start(master, cfg);
    lbist_finish(master, cfg);
    check(bist_pass === 1'b0, "last run passed with EXPECT inverted");
  endtask
