  // START accepted and refused at the edges of every configuration rule

  `TB_TEST(config_accept_table)

  // The toggle rule as the specification states it, one row per combination. WEIGHT 2 stands for
  // the middle weights and is driven as 2 or 3.
  typedef struct packed {
    bit enable;
    bit [2:0] weight;
    bit seed_set;
    bit valid;
  } config_toggle_row_t;

  localparam config_toggle_row_t CONFIG_TOGGLE_TABLE[24] = '{
      '{1'b0, 3'd0, 1'b0, 1'b1},
      '{1'b0, 3'd0, 1'b1, 1'b1},
      '{1'b0, 3'd1, 1'b0, 1'b1},
      '{1'b0, 3'd1, 1'b1, 1'b1},
      '{1'b0, 3'd2, 1'b0, 1'b1},
      '{1'b0, 3'd2, 1'b1, 1'b1},
      '{1'b0, 3'd4, 1'b0, 1'b1},
      '{1'b0, 3'd4, 1'b1, 1'b1},
      '{1'b0, 3'd5, 1'b0, 1'b0},
      '{1'b0, 3'd5, 1'b1, 1'b0},
      '{1'b1, 3'd0, 1'b0, 1'b1},
      '{1'b1, 3'd0, 1'b1, 1'b1},
      '{1'b1, 3'd1, 1'b0, 1'b0},
      '{1'b1, 3'd1, 1'b1, 1'b1},
      '{1'b1, 3'd2, 1'b0, 1'b0},
      '{1'b1, 3'd2, 1'b1, 1'b1},
      '{1'b1, 3'd4, 1'b0, 1'b0},
      '{1'b1, 3'd4, 1'b1, 1'b1},
      '{1'b1, 3'd5, 1'b0, 1'b0},
      '{1'b1, 3'd5, 1'b1, 1'b0},
      '{1'b0, 3'd6, 1'b1, 1'b0},
      '{1'b0, 3'd7, 1'b1, 1'b0},
      '{1'b1, 3'd6, 1'b1, 1'b0},
      '{1'b1, 3'd7, 1'b1, 1'b0}
  };

  // A STOP from the TAP is served about 900 cycles after the START it follows, so every LBIST run
  // of this test must last longer than that for the STOP to land inside it.
  localparam int CONFIG_LBIST_WINDOW = 2000;

  lbist_cfg_t config_now;
  int config_init_now = 0;
  int config_accepted = 0;
  int config_refused = 0;
  int config_finished = 0;

  // only the registers that differ from the last configuration are written
  task automatic config_apply(int master, lbist_cfg_t cfg, int init);
    if (chain_cfg_value(cfg, init) != chain_cfg_value(config_now, config_init_now))
      reg_write_ok(master, ADDR_CHAIN_CFG, chain_cfg_value(cfg, init));
    if (cfg.patterns != config_now.patterns)
      reg_write_ok(master, ADDR_PATTERN_COUNT, 32'(cfg.patterns));
    if (toggle_cfg_value(cfg) != toggle_cfg_value(config_now))
      reg_write_ok(master, ADDR_TOGGLE_CFG, toggle_cfg_value(cfg));
    if (cfg.seed[31:0] != config_now.seed[31:0]) reg_write_ok(master, ADDR_SEED_LO, cfg.seed[31:0]);
    if (cfg.seed[63:32] != config_now.seed[63:32])
      reg_write_ok(master, ADDR_SEED_HI, cfg.seed[63:32]);
    config_now = cfg;
    config_init_now = init;
  endtask

  // A refused START is asked of the model first, so that its answer can be set against the rules
  // before the design sees the write. An accepted one is asked by lbist_start or cs_start.
  task automatic config_case(int master, bit compressed, lbist_cfg_t cfg, int init, bit valid,
                             bit run_through, string what);
    int unsigned unused;
    logic [31:0] status;
    int rises;
    int shifts;
    $display("%s: the rules %s START%s", what, valid ? "accept" : "refuse",
             valid ? (run_through ? ", run to the end" : ", then STOP") : "");
    config_apply(master, cfg, init);
    rises = scan_en_rises;
    shifts = u_core.shift_count[0];

    // refused
    if (!valid) begin
      config_refused++;
      if (clb_model_access(master, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15, unused) == 0)
      begin
        fail({what, ": the model accepts START, the specification refuses it"});
        void'(clb_model_access(master, 1, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, 15, unused));
        clb_model_run_idle();
        return;
      end
      expect_start_refused(master, what);
      status_peek(status);
      check(status[STATUS_BUSY_BIT] === 1'b0, {what, ": BUSY set after a refused START"});
      check(scan_en_rises == rises && cut_scan_en === 1'b0,
            {what, ": cut_scan_en rose after a refused START"});
      check(u_core.shift_count[0] == shifts, {what, ": the chains shifted after a refused START"});
      check(bist_done === 1'b0, {what, ": bist_done after a refused START"});
      return;
    end

    // accepted
    config_accepted++;
    if (compressed) cs_start(master);
    else lbist_start(master, cfg);
    status_peek(status);
    check(status[STATUS_BUSY_BIT] === 1'b1, {what, ": BUSY clear after an accepted START"});
    check(status[STATUS_CONFIG_ERROR_BIT] === 1'b0,
          {what, ": CONFIG_ERROR set after an accepted START"});
    check(scan_en_rises != rises, {what, ": cut_scan_en did not rise after an accepted START"});
    if (!run_through) begin
      reg_write_ok(master, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT);
      check_stopped(master, what);
      return;
    end

    // run to the end
    config_finished++;
    if (compressed) begin
      // CLAMP holds core_in at 0 for the captures, as cs_setup left it before the TAP accesses
      if (master == MASTER_TAP) tap_set_ir(IR_CLAMP);
      for (int p = 0; p < 2; p++) begin
        cs_load(cs_random_words(cs_init + cs_length), cs_init + cs_length, 0);
        cs_check_plain_load($sformatf("%s, load %0d", what, p));
      end
      cs_finish(what);
    end else begin
      lbist_finish(master, cfg);
    end
  endtask

  // Every case runs through one call of config_case, because Verilator inlines a task at each of
  // its calls, and with one call per case the compiler spent over 25 minutes on one file.
  typedef struct {
    lbist_cfg_t cfg;
    int init;
    bit valid;
    bit run_through;
    bit in_test_mode;
    string what;
  } config_entry_t;

  config_entry_t config_entries[$];

  function automatic void config_add(lbist_cfg_t cfg, int init, bit valid, bit run_through,
                                     string what);
    config_entry_t entry;
    entry.cfg = cfg;
    entry.init = init;
    entry.valid = valid;
    entry.run_through = run_through;
    entry.in_test_mode = 1'b1;
    entry.what = what;
    config_entries.push_back(entry);
  endfunction

  task automatic test_config_accept_table();
    int master = master_from_plusargs();
    bit compressed = plusarg_int("compressed", 0) != 0;
    int code_cycles = NUM_CHAINS == 128 ? 3 : 2;
    int middle_weight = $urandom_range(2, 3);
    int init = compressed ? code_cycles : 0;
    bit test_mode = 1'b0;
    lbist_cfg_t base = lbist_cfg_from_plusargs();
    lbist_cfg_t cfg;

    // base configuration, valid in both modes
    base.length = plusarg_int("length", 8);
    base.patterns = plusarg_int("patterns", 2);
    base.toggle = 1'b0;
    base.weight = 0;
    base.toggle_seed = 16'($urandom_range(1, 16'hFFFF));
    base.window = compressed ? capture_window(base) : CONFIG_LBIST_WINDOW;

    // test mode
    config_add(base, init, 1'b0, 1'b0, "TEST_MODE clear");
    config_entries[0].in_test_mode = 1'b0;

    // toggle rule
    foreach (CONFIG_TOGGLE_TABLE[i]) begin
      config_toggle_row_t row = CONFIG_TOGGLE_TABLE[i];
      cfg = base;
      cfg.toggle = row.enable;
      cfg.weight = row.weight == 3'd2 ? middle_weight : int'(row.weight);
      cfg.toggle_seed = row.seed_set ? 16'($urandom_range(1, 16'hFFFF)) : 16'd0;
      config_add(cfg, init, row.valid,
                 row.valid && (row.enable || (row.weight == 3'd2 && !row.seed_set)),
                 $sformatf("ENABLE %0d WEIGHT %0d toggle SEED %04h", cfg.toggle, cfg.weight,
                           cfg.toggle_seed));
    end

    // WEIGHT 4 reads toggle SEED bit 15 in the first shift
    cfg = base;
    cfg.toggle = 1'b1;
    cfg.weight = 4;
    cfg.toggle_seed = 16'h8000;
    config_add(cfg, init, 1'b1, 1'b1, "ENABLE 1 WEIGHT 4 toggle SEED 8000");

    if (!compressed) begin
      // CHAIN_LENGTH
      cfg = base;
      cfg.length = 0;
      config_add(cfg, 0, 1'b0, 1'b0, "CHAIN_LENGTH 0");
      cfg.length = 1;
      config_add(cfg, 0, 1'b1, 1'b1, "CHAIN_LENGTH 1");
      cfg.length = 4096;
      cfg.patterns = 1;
      config_add(cfg, 0, 1'b1, 1'b1, "CHAIN_LENGTH 4096");
      cfg.patterns = base.patterns;
      cfg.length = 4097;
      config_add(cfg, 0, 1'b0, 1'b0, "CHAIN_LENGTH 4097");
      cfg.length = 8191;
      config_add(cfg, 0, 1'b0, 1'b0, "CHAIN_LENGTH 8191");

      // PATTERN_COUNT
      cfg = base;
      cfg.patterns = 0;
      config_add(cfg, 0, 1'b0, 1'b0, "PATTERN_COUNT 0");
      cfg.patterns = 1;
      config_add(cfg, 0, 1'b1, 1'b1, "PATTERN_COUNT 1");
      cfg.patterns = 24'hFF_FFFF;
      config_add(cfg, 0, 1'b1, 1'b0, "PATTERN_COUNT FFFFFF");

      // SEED
      cfg = base;
      cfg.seed = '0;
      config_add(cfg, 0, 1'b0, 1'b0, "SEED 0");
      cfg.seed = {32'd0, 32'($urandom_range(1, 32'hFFFF_FFFF))};
      config_add(cfg, 0, 1'b1, 1'b1, "SEED in SEED_LO only");
      cfg.seed = {32'($urandom_range(1, 32'hFFFF_FFFF)), 32'd0};
      config_add(cfg, 0, 1'b1, 1'b1, "SEED in SEED_HI only");
      cfg.seed = 64'h8000_0000_0000_0000;
      config_add(cfg, 0, 1'b1, 1'b1, "SEED bit 63 only");
      cfg.seed = 64'h0000_0000_8000_0000;
      config_add(cfg, 0, 1'b1, 1'b1, "SEED bit 31 only");

      // INIT_CYCLES has no rule in LBIST mode
      config_add(base, code_cycles - 1, 1'b1, 1'b0, "LBIST with INIT_CYCLES below the mask code");
    end else begin
      // INIT_CYCLES
      config_add(base, 0, 1'b0, 1'b0, "INIT_CYCLES 0");
      config_add(base, code_cycles - 1, 1'b0, 1'b0, "INIT_CYCLES one below the mask code");
      config_add(base, code_cycles, 1'b1, 1'b0, "INIT_CYCLES at the mask code");
      config_add(base, 255, 1'b1, 1'b0, "INIT_CYCLES 255");

      // the LBIST rules have no effect in compressed scan
      cfg = base;
      cfg.length = 0;
      config_add(cfg, init, 1'b1, 1'b0, "compressed scan with CHAIN_LENGTH 0");
      cfg.length = 4097;
      config_add(cfg, init, 1'b1, 1'b0, "compressed scan with CHAIN_LENGTH 4097");
      cfg = base;
      cfg.patterns = 0;
      config_add(cfg, init, 1'b1, 1'b0, "compressed scan with PATTERN_COUNT 0");
      cfg = base;
      cfg.seed = '0;
      config_add(cfg, init, 1'b1, 1'b0, "compressed scan with SEED 0");
    end

    // setup
    $display("%s mode from the %s, middle weight %0d, %0d cases",
             compressed ? "compressed-scan" : "LBIST", master == MASTER_TAP ? "tap" : "apb",
             middle_weight, config_entries.size());
    if (compressed) cs_setup();
    reg_write_ok(master, ADDR_CTRL, 32'(compressed) << CTRL_MODE_BIT);
    cs_configure(base, init, master);
    config_now = base;
    config_init_now = init;

    foreach (config_entries[i]) begin
      if (config_entries[i].in_test_mode && !test_mode) begin
        enter_test_mode(master, compressed);
        test_mode = 1'b1;
      end
      config_case(master, compressed, config_entries[i].cfg, config_entries[i].init,
                  config_entries[i].valid, config_entries[i].run_through, config_entries[i].what);
    end

    if (compressed) cs_report("configuration table");
    $display("%0d STARTs accepted, %0d of them run to the end, and %0d refused", config_accepted,
             config_finished, config_refused);
  endtask
