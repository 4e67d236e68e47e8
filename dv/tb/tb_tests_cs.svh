  // compressed-scan tests
  `TB_TEST(cs_random)
  `TB_TEST(cs_encode)
  `TB_TEST(cs_mask_code)
  `TB_TEST(cs_init_cycles)
  `TB_TEST(cs_overrun)
  `TB_TEST(cs_stop)
  `TB_TEST(cs_alone)
  `TB_TEST(cs_engine_reset)
  `TB_TEST(cs_live_pins)

  localparam int CS_CODE_WIDTH = 2 + $clog2(NUM_CHAINS);
  localparam int CS_CODE_CYCLES = (CS_CODE_WIDTH + NUM_CHANNELS - 1) / NUM_CHANNELS;

  typedef logic [NUM_CHANNELS-1:0] channel_word_t;
  typedef channel_word_t channel_words_t[];

  // tester state, cycle n runs from rising edge n of bist_clk to the next
  int cs_cycle = 0;
  int cs_init = CS_CODE_CYCLES;
  int cs_settle = 2;
  int cs_window = 64;
  int cs_length = 16;
  int cs_ready = 0;
  int cs_fall = 0;
  int cs_gap = 0;
  int cs_load_count = 0;

  // scan_out expectations by cycle, every other cycle must show 0
  bit cs_checking = 1'b0;
  bit cs_loose = 1'b0;
  int cs_loose_from = 0;
  channel_word_t cs_expect_value[int];
  channel_word_t cs_expect_known[int];
  int cs_expect_tag[int];
  channel_word_t cs_seen[int];
  channel_word_t cs_seen_known[int];
  int cs_unload_checked = 0;
  int cs_known_bits = 0;
  int cs_scan_out_errors = 0;

  // last capture pulse from a func_clk, for timing the early rises
  int cs_last_capture = 0;
  bit cs_overrun_expected = 1'b0;

  // pad values for the next capture, taken in the first shift cycle of a load
  bit cs_pads_pending = 1'b0;
  logic [NUM_IO-1:0] cs_pads_next = '0;
  int cs_shift_phases = 0;

  // model arguments
  int cs_word_buffer[CS_MAX_WORDS];
  int cs_care_chain[CS_MAX_CARES];
  int cs_care_pos[CS_MAX_CARES];
  int cs_care_value[CS_MAX_CARES];

  function automatic void cs_check_cycle(int cycle);
    channel_word_t expected = '0;
    channel_word_t known = '1;
    bit listed = cs_expect_value.exists(cycle);
    int tag = 0;
    if (listed) begin
      expected = cs_expect_value[cycle];
      known = cs_expect_known[cycle];
      tag = cs_expect_tag[cycle];
      cs_expect_value.delete(cycle);
      cs_expect_known.delete(cycle);
      cs_expect_tag.delete(cycle);
      cs_seen[tag] = scan_out;
      cs_seen_known[tag] = known;
    end
    if ((scan_out & known) === (expected & known)) begin
      if (listed) begin
        cs_unload_checked++;
        cs_known_bits += $countones(known);
      end
      return;
    end
    if (cs_loose && cycle >= cs_loose_from && scan_out === '0) return;
    cs_scan_out_errors++;
    if (cs_scan_out_errors > 8) return;
    if (listed)
      fail($sformatf("cycle %0d, unload %0d shift %0d: scan_out %h, model %h known %h", cycle,
                     tag / 65536, tag % 65536, scan_out, expected, known));
    else fail($sformatf("cycle %0d: scan_out %h outside an unload", cycle, scan_out));
  endfunction

  always @(posedge bist_clk) begin
    if (cs_checking) cs_check_cycle(cs_cycle);
    cs_cycle++;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cs_capture
    always @(posedge dom_clk[d]) if ($time != last_bist_rise) cs_last_capture = cs_cycle;
  end

  // pin driver
  function automatic channel_words_t cs_random_words(int count);
    channel_words_t words = new[count];
    foreach (words[i]) words[i] = channel_word_t'($urandom);
    return words;
  endfunction

  // waits for the falling edge inside the given cycle, with the pin low and junk on the channels
  task automatic cs_to_cycle(int cycle);
    do begin
      @(negedge bist_clk);
      if (cs_cycle < cycle) begin
        scan_en = 1'b0;
        scan_in = channel_word_t'($urandom);
      end
    end while (cs_cycle < cycle);
  endtask

  function automatic channel_words_t cs_with_code(channel_words_t words, mask_op_e op, int index);
    channel_words_t coded = words;
    logic [31:0] code = (32'(op) << (CS_CODE_WIDTH - 2)) | 32'(index);
    for (int b = 0; b < CS_CODE_WIDTH; b++)
      coded[cs_init-1-b/NUM_CHANNELS][b%NUM_CHANNELS] = code[b];
    return coded;
  endfunction

  // One load with the pin high for `high` cycles. words holds at least the init cycles, and
  // its entries past `high` are driven with the pin low. early raises the pin that many cycles
  // before the engine is ready, with junk words that the engine must drop.
  task automatic cs_load(channel_words_t words, int high, int early);
    int shifts = high > cs_init ? high - cs_init : 0;
    int rise;
    int t0;
    int capture_begin;
    foreach (words[i]) if (i < CS_MAX_WORDS) cs_word_buffer[i] = 32'(words[i]);
    check(clb_model_cs_load(high, cs_word_buffer) == 0,
          $sformatf("model refused load %0d", cs_load_count));
    if (early > 0) begin
      clb_model_capture_overrun();
      cs_overrun_expected = 1'b1;
    end

    // rise
    rise = cs_ready - early + (early > 0 ? 0 : cs_gap);
    cs_to_cycle(rise);
    if (early > 0 && cs_cycle != rise)
      fail($sformatf("load %0d rose in cycle %0d, planned %0d", cs_load_count, cs_cycle, rise));
    for (int k = 0; k < early; k++) begin
      scan_en = 1'b1;
      scan_in = channel_word_t'($urandom);
      @(negedge bist_clk);
    end

    // unload of the previous pattern
    t0 = cs_cycle;
    for (int s = 0; s < shifts; s++) begin
      cs_expect_value[t0+3+cs_init+s] = channel_word_t'(clb_model_cs_scan_out(s));
      cs_expect_known[t0+3+cs_init+s] = channel_word_t'(clb_model_cs_scan_out_known(s));
      cs_expect_tag[t0+3+cs_init+s] = cs_load_count * 65536 + s;
    end

    // init and shift words
    for (int k = 0; k < high; k++) begin
      scan_en = 1'b1;
      scan_in = words[k];
      if (k == cs_init + 1) begin
        if (cs_pads_pending) pad_level = cs_pads_next;
        cs_pads_pending = 1'b0;
        cs_shift_phases++;
      end
      @(negedge bist_clk);
    end
    cs_fall = cs_cycle;
    scan_en = 1'b0;
    scan_in = channel_word_t'($urandom);
    for (int k = high; k < cs_init; k++) begin
      scan_in = words[k];
      if (k + 1 < cs_init) @(negedge bist_clk);
    end
    capture_begin = (cs_fall > t0 + cs_init ? cs_fall : t0 + cs_init) + 1;
    cs_ready = capture_begin + 2 * cs_settle + cs_window - 1;
    cs_load_count++;
  endtask

  // the core after a load, before its capture, against the cube and the model
  task automatic cs_check_load(int care_chain[], int care_pos[], int care_value[], string what);
    int stride;
    int compared = 0;
    int mismatches = 0;
    cs_to_cycle(cs_fall + 1);
    foreach (care_chain[i]) begin
      logic value = u_core.chain_bit(care_chain[i], care_pos[i]);
      if (value !== care_value[i][0]) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf("%s: care bit chain %0d position %0d is %b, cube %0d", what,
                         care_chain[i], care_pos[i], value, care_value[i]));
      end
    end
    stride = NUM_CHAINS * cs_length > 16384 ? 61 : 1;
    for (int index = 0; index < NUM_CHAINS * cs_length; index += stride) begin
      int chain = index / cs_length;
      int position = index % cs_length;
      int unsigned expected = clb_model_cs_chain_bit(chain, position);
      logic value = u_core.chain_bit(chain, position);
      if (expected > 1) continue;
      compared++;
      if (value !== expected[0]) begin
        mismatches++;
        if (mismatches <= 4)
          fail($sformatf("%s: chain %0d position %0d is %b, model %0d", what, chain, position,
                         value, expected));
      end
    end
    check(compared > 0, $sformatf("%s: no chain bit compared", what));
  endtask

  task automatic cs_check_plain_load(string what);
    int none[];
    cs_check_load(none, none, none, what);
  endtask

  // run control
  task automatic cs_setup();
    // CLAMP holds core_in at the input cells' update stage, 0 after trst_n, so these tests need
    // no pad values
    tap_set_ir(IR_CLAMP);
    scan_out_record = 1'b1;
    cs_checking = 1'b1;
    cs_gap = plusarg_int("gap", 0);
  endtask

  function automatic lbist_cfg_t cs_cfg_from_plusargs();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.window = plusarg_int("window", capture_window(cfg));
    return cfg;
  endfunction

  task automatic cs_configure(lbist_cfg_t cfg, int init, int master = MASTER_APB);
    cs_init = init;
    cs_settle = cfg.settle;
    cs_window = cfg.window;
    cs_length = cfg.length;
    lbist_configure(master, cfg);
    reg_write_ok(master, ADDR_CHAIN_CFG, chain_cfg_value(cfg, init));
  endtask

  task automatic cs_start(int master = MASTER_APB);
    int unsigned unused;
    bit error;
    u_core.set_length(cs_length);
    check(clb_model_access(master, 1, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, 15, unused) == 0,
          "model refused compressed-scan START");
    raw_write(master, ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, error);
    check(!error, "compressed-scan START refused");

    // the write completes after it is served, so S cycles from here are enough
    @(negedge bist_clk);
    cs_ready = cs_cycle + cs_settle;
    check(cut_scan_en === 1'b1, "cut_scan_en low after compressed-scan START");
  endtask

  task automatic cs_stop();
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_transfer(1'b1, ADDR_COMMAND * 4, 32'd1 << COMMAND_STOP_BIT, 4'hF, rdata, error, cycles);
    check(!error, "STOP refused");
    void'(clb_model_access(MASTER_APB, 1, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, 15, rdata));
    wait_stopped(200);
  endtask

  task automatic cs_check_overrun(bit expected, string what);
    logic [31:0] status;
    status_peek(status);
    check(status[STATUS_CAPTURE_OVERRUN_BIT] === expected,
          $sformatf("%s: CAPTURE_OVERRUN %b, expected %b", what,
                    status[STATUS_CAPTURE_OVERRUN_BIT], expected));
    if (status[STATUS_CAPTURE_OVERRUN_BIT] === 1'b1) begin
      if (!expected) clb_model_capture_overrun();
      reg_write_ok(MASTER_APB, ADDR_STATUS, 32'd1 << STATUS_CAPTURE_OVERRUN_BIT);
    end
    cs_overrun_expected = 1'b0;
  endtask

  // the last pattern's unload, then STOP once its capture has ended
  task automatic cs_finish(string what);
    cs_load(cs_random_words(cs_init + cs_length), cs_init + cs_length, 0);
    cs_to_cycle(cs_ready);
    cs_check_overrun(cs_overrun_expected, {what, ", end of the run"});
    cs_stop();
    wait_bist_cycles(4);
    check(cut_scan_en === 1'b0, {what, ": cut_scan_en high after STOP"});
    check(cs_expect_value.size() == 0,
          $sformatf("%s: %0d unload cycles never checked", what, cs_expect_value.size()));
  endtask

  task automatic cs_report(string what);
    $display("%s: %0d loads, %0d unload cycles with %0d known bits checked", what, cs_load_count,
             cs_unload_checked, cs_known_bits);
    check(cs_unload_checked > 0, {what, ": no unload cycle checked"});
  endtask

  // random channel data over several patterns
  task automatic test_cs_random();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int patterns = plusarg_int("patterns", 6);
    int init = plusarg_int("init", CS_CODE_CYCLES);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, init);
    cs_start();
    check(cs_expect_value.size() == 0, "expectations before the first load");
    for (int p = 0; p < patterns; p++) begin
      int high = init + cfg.length;
      if (p == 2 && cfg.length > 1) high = init + cfg.length / 2;
      if (p == 3) high = init + cfg.length + 3;
      cs_gap = plusarg_int("gap", p % 3);
      cs_load(cs_random_words(high), high, 0);
      if (high >= init + cfg.length) cs_check_plain_load($sformatf("load %0d", p));
    end
    cs_finish("random");
    cs_report("random");
  endtask

  // encoded cubes up to about 80 percent of the channel capacity
  task automatic test_cs_encode();
    lbist_cfg_t cfg;
    int patterns = plusarg_int("patterns", 8);
    int init = plusarg_int("init", CS_CODE_CYCLES + 64 / NUM_CHANNELS);
    int capacity;
    int unsolved = 0;
    int encoded = 0;
    cfg = lbist_cfg_from_plusargs();
    cfg.length = plusarg_int("length", 48);
    cfg.window = capture_window(cfg);
    capacity = (init + cfg.length) * NUM_CHANNELS - CS_CODE_WIDTH;
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, init);
    cs_start();
    for (int p = 0; p < patterns; p++) begin
      int cares = $urandom_range(capacity / 10, capacity * 8 / 10);
      int care_chain[];
      int care_pos[];
      int care_value[];
      bit taken[int];
      channel_words_t words;
      int solved;
      if (cares > CS_MAX_CARES) cares = CS_MAX_CARES;
      care_chain = new[cares];
      care_pos = new[cares];
      care_value = new[cares];
      for (int i = 0; i < cares; i++) begin
        int chain;
        int position;
        do begin
          chain = $urandom_range(0, NUM_CHAINS - 1);
          position = $urandom_range(0, cfg.length - 1);
        end while (taken.exists(chain * cfg.length + position));
        taken[chain*cfg.length+position] = 1'b1;
        care_chain[i] = chain;
        care_pos[i] = position;
        care_value[i] = $urandom_range(0, 1);
        cs_care_chain[i] = chain;
        cs_care_pos[i] = position;
        cs_care_value[i] = care_value[i];
      end
      solved = clb_model_cs_encode_cube(cfg.length, cares, cs_care_chain, cs_care_pos,
                                        cs_care_value, cs_word_buffer);
      if (solved != 0) begin
        encoded++;
        words = new[init + cfg.length];
        foreach (words[i]) words[i] = channel_word_t'(cs_word_buffer[i]);
        cs_load(words, init + cfg.length, 0);
        cs_check_load(care_chain, care_pos, care_value, $sformatf("cube %0d, %0d care bits", p,
                                                                    cares));
      end else begin
        unsolved++;
        $display("cube %0d with %0d care bits of %0d channel bits has no solution", p, cares,
                 capacity);
        cs_load(cs_random_words(init + cfg.length), init + cfg.length, 0);
        cs_check_plain_load($sformatf("load %0d in place of cube %0d", p, p));
      end
    end
    cs_finish("encode");
    $display("cubes: %0d encoded and checked, %0d without a solution", encoded, unsolved);
    check(encoded > 0, "no cube was encoded");
    cs_report("encode");
  endtask

  // DR-7: a different mask code per pattern, with X sources on the masked chains
  task automatic test_cs_mask_code();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int init = plusarg_int("init", CS_CODE_CYCLES);
    int x_chain = $urandom_range(0, NUM_CHAINS - 2);
    int other = (x_chain + $urandom_range(1, NUM_CHAINS - 3)) % (NUM_CHAINS - 1);
    int register_chain = NUM_CHAINS - 1;
    mask_op_e ops[8];
    int indexes[8];
    int unload_known[8];
    ops = '{MASK_OP_MASK_ONE, MASK_OP_OBSERVE_ONE, MASK_OP_MASK_ALL, MASK_OP_OBSERVE_ONE,
            MASK_OP_NONE, MASK_OP_MASK_ONE, MASK_OP_MASK_ONE, MASK_OP_OBSERVE_ONE};
    indexes = '{x_chain, other, $urandom_range(0, NUM_CHAINS - 1), x_chain,
                $urandom_range(0, NUM_CHAINS - 1), other, register_chain, register_chain};
    cs_setup();
    u_core.set_x_source(x_chain, 1'b1);
    clb_model_core_set_x(x_chain, 1);
    u_core.set_x_source(register_chain, 1'b1);
    clb_model_core_set_x(register_chain, 1);
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, init);
    reg_write_ok(MASTER_APB, ADDR_MASK_BASE + register_chain / 32, 32'd1 << (register_chain % 32));
    cs_start();
    foreach (ops[p]) begin
      channel_words_t words = cs_with_code(cs_random_words(init + cfg.length), ops[p], indexes[p]);
      cs_load(words, init + cfg.length, 0);
      cs_check_plain_load($sformatf("load %0d", p));
    end
    cs_finish("mask code");

    // Every channel is known wherever the code masks the X source, except where a capture has
    // carried the X into a neighbouring chain, which the model predicts.
    foreach (ops[p]) begin
      bit masked = ops[p] == MASK_OP_MASK_ALL || (ops[p] == MASK_OP_MASK_ONE &&
          indexes[p] == x_chain) || (ops[p] == MASK_OP_OBSERVE_ONE && indexes[p] != x_chain);
      int model_known = 0;
      unload_known[p] = 0;
      for (int s = 0; s < cfg.length; s++) begin
        int tag = (p + 1) * 65536 + s;
        if (!cs_seen.exists(tag)) continue;
        if (!$isunknown(cs_seen[tag])) unload_known[p]++;
        if (cs_seen_known[tag] == '1) model_known++;
      end
`ifndef VERILATOR
      if (masked)
        check(unload_known[p] == model_known,
              $sformatf("unload %0d under code %s %0d: %0d of %0d cycles known, model %0d",
                        p + 1, ops[p].name(), indexes[p], unload_known[p], cfg.length,
                        model_known));
`endif
    end
    cs_report("mask code");
  endtask

  // INIT_CYCLES one below the mask code's need, at it and large, and a fall in the init cycles
  task automatic test_cs_init_cycles();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int long_init = plusarg_int("init_large", 200);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES - 1);
    expect_start_refused(MASTER_APB, "INIT_CYCLES below the mask code's cycle count");

    // minimum, with loads that end inside and at the end of the init cycles
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("minimum, load 0");
    cs_load(cs_random_words(cs_init), 1, 0);
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("minimum, load after a one-cycle pin");
    cs_load(cs_random_words(cs_init), cs_init, 0);
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("minimum, load after an init-only load");
    cs_finish("minimum init cycles");

    // large
    cs_configure(cfg, long_init);
    cs_start();
    for (int p = 0; p < 3; p++) begin
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load($sformatf("init %0d, load %0d", long_init, p));
    end
    cs_load(cs_random_words(cs_init), cs_init / 2, 0);
    cs_finish("large init cycles");
    cs_report("init cycles");
  endtask

  // CAPTURE_OVERRUN for rises before the capture sequence of 2S + W cycles has ended
  task automatic test_cs_overrun();
    lbist_cfg_t cfg;
    int pulse_offset;
    int sequence_length;
    int early_list[$];
    cfg = lbist_cfg_from_plusargs();
    cfg.settle = plusarg_int("settle", 16);
    cfg.length = plusarg_int("length", 8);
    cfg.window = capture_window(cfg);
    sequence_length = 2 * cfg.settle + cfg.window;
    cs_setup();
    cs_gap = 0;
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();

    // the first capture gives the offset of its last pulse from the fall
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("first load");
    cs_to_cycle(cs_ready);
    pulse_offset = cs_last_capture - cs_fall;
    $display("last capture pulse %0d cycles after the fall, capture sequence %0d cycles",
             pulse_offset, sequence_length);
    check(pulse_offset > cfg.settle && pulse_offset <= cfg.settle + cfg.window,
          $sformatf("last capture pulse %0d cycles after the fall", pulse_offset));
    cs_check_overrun(1'b0, "first load");

    // rises registered from just after the last capture pulse to the last capture cycle
    for (int registered = pulse_offset + 1; registered <= pulse_offset + 14; registered++)
      if (sequence_length - registered + 1 >= 1) early_list.push_back(sequence_length - registered + 1);
    early_list.push_back(cfg.settle + 1);
    early_list.push_back(cfg.settle);
    early_list.push_back(2);
    early_list.push_back(1);
    foreach (early_list[i]) begin
      int early = early_list[i];
      string what = $sformatf("rise %0d cycles early", early);

      // a load without a status read before the early one keeps its rise exact
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load({what, ", load before"});
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, early);
      cs_check_plain_load(what);
      cs_check_overrun(1'b1, what);
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load({what, ", next load on time"});
      cs_check_overrun(1'b0, {what, ", next load on time"});
    end
    cs_finish("overrun");
    cs_report("overrun");
  endtask

  // STOP in shift and in capture, then a run that must match
  task automatic test_cs_stop();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int shifts_before;
    int stop_cycle;
    cfg.length = plusarg_int("length", 64);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);

    // in shift, the tester keeps loading after the engine has stopped
    cs_start();
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("before STOP in shift");
    stop_cycle = cs_ready + cs_gap + cs_init + cfg.length / 3;
    fork
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      begin
        wait (cs_cycle >= stop_cycle);
        cs_loose_from = cs_cycle;
        cs_loose = 1'b1;
        cs_stop();
      end
    join
    cs_expect_value.delete();
    cs_expect_known.delete();
    cs_expect_tag.delete();
    wait_bist_cycles(4);
    cs_loose = 1'b0;
    check(cut_scan_en === 1'b0, "cut_scan_en high after STOP in shift");
    shifts_before = u_core.shift_count[0];
    @(negedge bist_clk);
    scan_en = 1'b1;
    repeat (cs_init + cfg.length) begin
      scan_in = channel_word_t'($urandom);
      @(negedge bist_clk);
    end
    scan_en = 1'b0;
    check(u_core.shift_count[0] == shifts_before, "chains shifted with the engine stopped");

    // in capture
    cs_start();
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_check_plain_load("before STOP in capture");
    cs_to_cycle(cs_fall + cfg.settle + 3);
    cs_stop();
    wait_bist_cycles(4);
    check(cut_scan_en === 1'b0, "cut_scan_en high after STOP in capture");

    // run after the stops
    cs_start();
    for (int p = 0; p < 3; p++) begin
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load($sformatf("after the stops, load %0d", p));
    end
    cs_finish("stop");
    cs_report("stop");
  endtask

  // a pattern applied alone gives the same load, and its capture the same unload
  task automatic test_cs_alone();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    channel_words_t chosen = cs_random_words(CS_CODE_CYCLES + cfg.length);
    channel_words_t next = cs_random_words(CS_CODE_CYCLES + cfg.length);
    logic loaded[];
    int in_sequence_tag;
    int alone_tag;
    int differences = 0;
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    for (int p = 0; p < 3; p++)
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    cs_load(chosen, cs_init + cfg.length, 0);
    cs_check_plain_load("chosen pattern in sequence");
    loaded = new[NUM_CHAINS * cfg.length];
    foreach (loaded[i]) loaded[i] = u_core.chain_bit(i / cfg.length, i % cfg.length);
    in_sequence_tag = cs_load_count * 65536;
    cs_load(next, cs_init + cfg.length, 0);
    cs_finish("in sequence");

    cs_start();
    cs_load(chosen, cs_init + cfg.length, 0);
    cs_check_plain_load("chosen pattern alone");
    foreach (loaded[i])
      if (u_core.chain_bit(i / cfg.length, i % cfg.length) !== loaded[i]) differences++;
    check(differences == 0, $sformatf("pattern alone loads %0d bits differently", differences));
    alone_tag = cs_load_count * 65536;
    cs_load(next, cs_init + cfg.length, 0);
    cs_finish("alone");
    differences = 0;
    for (int s = 0; s < cfg.length; s++)
      if (cs_seen[in_sequence_tag+s] !== cs_seen[alone_tag+s]) differences++;
    check(differences == 0,
          $sformatf("unload of the pattern alone differs in %0d cycles", differences));
    cs_report("alone");
  endtask

  // bist_rst_n in mid-pattern, a load in the first cycle after it, and LBIST with scan_out 0
  task automatic test_cs_engine_reset();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int shifts_before;
    int reset_cycle;
    cfg.length = plusarg_int("length", 32);
    cs_setup();
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
    reset_cycle = cs_ready + cs_gap + cs_init + cfg.length / 2;
    fork
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      begin
        wait (cs_cycle >= reset_cycle);
        @(negedge bist_clk);
        cs_loose_from = cs_cycle;
        cs_loose = 1'b1;
        bist_rst_n = 1'b0;
        repeat (3) begin
          @(negedge bist_clk);
          check(scan_out === '0, "scan_out not 0 with the engine in reset");
          check(cut_scan_en === 1'b0, "cut_scan_en high with the engine in reset");
        end
        bist_rst_n = 1'b1;
        clb_model_engine_reset();
      end
    join
    cs_expect_value.delete();
    cs_expect_known.delete();
    cs_expect_tag.delete();
    cs_loose = 1'b0;

    // a load from the first cycle after the reset is not taken
    shifts_before = u_core.shift_count[0];
    scan_en = 1'b1;
    repeat (cs_init + cfg.length) begin
      scan_in = channel_word_t'($urandom);
      @(negedge bist_clk);
    end
    scan_en = 1'b0;
    check(u_core.shift_count[0] == shifts_before, "chains shifted after the engine reset");
    check(cut_scan_en === 1'b0 && cut_test_mode === 1'b0, "engine left idle state after reset");
    cs_check_overrun(1'b0, "load after the engine reset");

    // compressed scan again from reset values
    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, CS_CODE_CYCLES);
    cs_start();
    for (int p = 0; p < 3; p++) begin
      cs_load(cs_random_words(cs_init + cfg.length), cs_init + cfg.length, 0);
      cs_check_plain_load($sformatf("after the engine reset, load %0d", p));
    end
    cs_finish("engine reset");

    // LBIST with tester activity, scan_out stays 0
    enter_test_mode(MASTER_APB, 1'b0);
    cfg.patterns = 3;
    fork
      lbist_run(MASTER_APB, cfg);
      begin
        while (bist_done !== 1'b1) begin
          @(negedge bist_clk);
          scan_en = 1'($urandom);
          scan_in = channel_word_t'($urandom);
        end
        scan_en = 1'b0;
      end
    join
    run_armed = 1'b0;
    cs_report("engine reset");
  endtask

  // live pins
  // The specification gives pad_in no timing of its own. Without an isolating instruction
  // core_in follows it through a multiplexer, and under one it changes only at the falling edge
  // of tck in Update-IR or Update-DR. The test therefore changes the pads and lets an Update-DR
  // fall only in shift cycles, where the core does not take core_in, and holds both through the
  // capture window that follows. Every capture pulse compares core_in with the model.
  localparam int BOUNDARY_LENGTH = 3 * NUM_IO + 3 * NUM_LANES;
  localparam int unsigned PAD_MASK = 32'((64'd1 << NUM_IO) - 1);

  bit cs_pins_check = 1'b0;
  int cs_pins_checked = 0;
  int cs_pins_nonzero = 0;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cs_pins
    always @(posedge dom_clk[d]) begin
      if (cs_pins_check && $time != last_bist_rise) cs_check_core_in(d);
    end
  end

  function automatic void cs_check_core_in(int domain);
    logic [NUM_IO-1:0] expected = NUM_IO'(clb_model_pins_core_in());
    logic [NUM_IO-1:0] known = NUM_IO'(clb_model_pins_core_in_known());
    cs_pins_checked++;
    if ((expected & known) != '0) cs_pins_nonzero++;
    if ((core_in & known) !== (expected & known))
      fail($sformatf("capture pulse of dom_clk[%0d] in cycle %0d: core_in %h, model %h known %h",
                     domain, cs_cycle, core_in, expected, known));
  endfunction

  function automatic logic [BOUNDARY_LENGTH-1:0] cs_random_cells();
    logic [BOUNDARY_LENGTH-1:0] cells;
    for (int b = 0; b < BOUNDARY_LENGTH; b += 32)
      cells = {32'($urandom), cells[BOUNDARY_LENGTH-1:32]};
    return cells;
  endfunction

  // a scan of the whole boundary register from Run-Test/Idle, left in Pause-DR
  task automatic cs_boundary_shift(logic [BOUNDARY_LENGTH-1:0] cells);
    logic unused;
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int j = 0; j < BOUNDARY_LENGTH; j++)
      tap_step(j == BOUNDARY_LENGTH - 1, cells[j], unused);
    tap_move(1'b0);
  endtask

  task automatic cs_boundary_update();
    tap_move(1'b1);
    tap_move(1'b1);
    tap_move(1'b0);
  endtask

  // Update-DR from Pause-DR in the shift phase of the load that runs alongside
  task automatic cs_boundary_update_in_shift();
    int phases = cs_shift_phases;
    wait (cs_shift_phases != phases);
    tap_move(1'b1);
    tap_move(1'b1);
    check(tap_state == TAP_UPDATE_DR, "boundary update not in Update-DR");
    check(scan_en === 1'b1 && cut_scan_en === 1'b1,
          $sformatf("Update-DR in cycle %0d, outside the shift phase", cs_cycle));
    tap_move(1'b0);
  endtask

  task automatic test_cs_live_pins();
    lbist_cfg_t cfg = cs_cfg_from_plusargs();
    int patterns = plusarg_int("patterns", 6);
    int init = plusarg_int("init", CS_CODE_CYCLES);
    string name = "idcode";
    logic [IR_WIDTH-1:0] instruction;
    bit boundary;
    void'($value$plusargs("instruction=%s", name));
    cfg.length = plusarg_int("length", 40);
    case (name)
      "idcode": instruction = IR_IDCODE;
      "bypass": instruction = IR_BYPASS;
      "sample": instruction = IR_SAMPLE;
      "preload": instruction = IR_PRELOAD;
      "extest": instruction = IR_EXTEST;
      "extest_pulse": instruction = IR_EXTEST_PULSE;
      "extest_train": instruction = IR_EXTEST_TRAIN;
      "clamp": instruction = IR_CLAMP;
      "highz": instruction = IR_HIGHZ;
      default: begin
        fail($sformatf("unknown +instruction=%s", name));
        return;
      end
    endcase
    boundary = instruction inside {IR_EXTEST, IR_SAMPLE, IR_PRELOAD, IR_EXTEST_PULSE,
                                   IR_EXTEST_TRAIN};
    scan_out_record = 1'b1;
    cs_checking = 1'b1;
    cs_gap = plusarg_int("gap", 0);

    // random pads, and random update stages under every instruction
    pad_level = NUM_IO'($urandom);
    pad_held = 1'b1;
    clb_model_pins_pad_in(32'(pad_level), PAD_MASK);
    tap_set_ir(IR_PRELOAD);
    cs_boundary_shift(cs_random_cells());
    cs_boundary_update();
    if (instruction == IR_IDCODE) tap_reset_by_tms();
    else tap_set_ir(instruction);

    enter_test_mode(MASTER_APB, 1'b1);
    cs_configure(cfg, init);
    cs_pins_check = 1'b1;
    cs_start();
    for (int p = 0; p < patterns; p++) begin
      int high = cs_init + cfg.length;
      mask_op_e op = p % 3 == 2 ? MASK_OP_OBSERVE_ONE : MASK_OP_NONE;
      channel_words_t words = cs_with_code(cs_random_words(high), op,
                                           $urandom_range(0, NUM_CHAINS - 1));

      // the model takes this load's pin state once the last capture has ended
      cs_to_cycle(cs_ready);
      cs_pads_next = NUM_IO'($urandom);
      cs_pads_pending = 1'b1;
      clb_model_pins_pad_in(32'(cs_pads_next), PAD_MASK);
      if (boundary) begin
        cs_boundary_shift(cs_random_cells());
        clb_model_pins_update_dr(tap_dr_shift, tap_dr_count);
        fork
          cs_load(words, high, 0);
          cs_boundary_update_in_shift();
        join
      end else begin
        cs_load(words, high, 0);
      end
      check(!cs_pads_pending, $sformatf("load %0d had no shift phase for the pads", p));
      cs_check_plain_load($sformatf("load %0d", p));
    end
    cs_finish({"live pins under ", name});
    cs_pins_check = 1'b0;
    $display("%s: %0d capture pulses checked core_in, %0d with a pin at 1", name,
             cs_pins_checked, cs_pins_nonzero);
    check(cs_pins_checked > 0, "no capture pulse checked core_in");
    check(cs_pins_nonzero > 0, "core_in was 0 at every capture pulse");
    cs_report({"live pins under ", name});
    pad_held = 1'b0;
  endtask
