  // tests that reach cover points no other test reaches
  `TB_TEST(tap_instruction_states)
  `TB_TEST(capture_domains)
  `TB_TEST(phase_events)

  // every instruction held through every tap state but Test-Logic-Reset
  task automatic test_tap_instruction_states();
    logic [IR_WIDTH-1:0] opcodes[11] = '{
        IR_EXTEST, IR_IDCODE, IR_SAMPLE, IR_PRELOAD, IR_CLAMP, IR_HIGHZ, IR_EXTEST_PULSE,
        IR_EXTEST_TRAIN, IR_REG_ACCESS, IR_BYPASS, 5'b01010
    };
    logic [IR_WIDTH-1:0] captured;
    logic unused;
    foreach (opcodes[i]) begin
      tap_load_ir(opcodes[i], captured);
      check(captured === IR_CAPTURE_VALUE, $sformatf("IR captured %b", captured));

      // data column with both pauses, shifting zeros, so REG_ACCESS starts only a read
      tap_walk(TAP_SHIFT_DR, 1'b0);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);

      // instruction column, shifting the same opcode back in
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      for (int b = 0; b < IR_WIDTH; b++) tap_step(b == IR_WIDTH - 1, opcodes[i][b], unused);
      tap_step(1'b0, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b1, 1'b0, unused);
      tap_step(1'b0, 1'b0, unused);
      check(tap_state == TAP_IDLE && tap_ir == opcodes[i],
            $sformatf("tap table in %s with IR %b after the walk", tap_state.name(), tap_ir));
      tap_idle(tap_access_idle());
    end
    tap_reset_by_tms();

    // an Update-DR while an access is pending is dropped and reported
    bist_clock_run = 1'b0;
    begin
      logic [63:0] data_out;
      tap_set_ir(IR_REG_ACCESS);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID_CHAINS) << DATA_WIDTH, data_out);
      tap_idle(4);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      check(data_out[33:32] === ACCESS_PENDING,
            $sformatf("status %0d with bist_clk stopped, expected PENDING", data_out[33:32]));
      tap_idle(4);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      check(data_out[33:32] === ACCESS_IGNORED,
            $sformatf("status %0d after an update while pending, expected IGNORED",
                      data_out[33:32]));
      bist_clock_run = 1'b1;
      tap_idle(tap_access_idle() + 8);
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      tap_idle(tap_access_idle());
      tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
      check(data_out[33:32] === ACCESS_OK && data_out[31:0] === id_value(),
            $sformatf("status %0d data %08h after bist_clk restarted", data_out[33:32],
                      data_out[31:0]));
    end
  endtask

  // both capture modes with every number of enabled domains, against the model
  task automatic test_capture_domains();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.length = plusarg_int("length", 8);
    cfg.patterns = plusarg_int("patterns", 3);
    enter_test_mode(MASTER_APB, 1'b0);
    for (int rotate = 0; rotate < 2; rotate++) begin
      for (int count = 1; count <= NUM_DOMAINS; count++) begin
        int order[NUM_DOMAINS];
        foreach (order[d]) order[d] = d;
        order.shuffle();
        cfg.rotate = rotate[0];
        cfg.domains = '0;
        for (int i = 0; i < count; i++) cfg.domains[order[i]] = 1'b1;
        cfg.pulses = $urandom;
        cfg.window = capture_window(cfg);
        lbist_run(MASTER_APB, cfg);
        $display("capture %s with domains %02h: signature %016h",
                 rotate != 0 ? "ROTATE" : "SEQUENTIAL", cfg.domains, clb_model_expected_signature());
      end
    end
  endtask

  // STOP, trst_n, Test-Logic-Reset by TMS, presetn and bist_rst_n in every phase of a run.
  // The accesses here bypass the model, which does not follow resets in mid-run.
  bit cover_tester_on = 1'b0;

  task automatic cover_raw_write(int word_addr, logic [31:0] wdata, string label);
    logic [31:0] rdata;
    bit error;
    int cycles;
    apb_transfer(1'b1, word_addr * 4, wdata, 4'hF, rdata, error, cycles);
    check(!error, $sformatf("%s: write %03h refused", label, word_addr * 4));
  endtask

  task automatic cover_raw_wait_status(int bit_index, bit value, string label);
    logic [31:0] status;
    for (int i = 0; i < 400; i++) begin
      status_peek(status);
      if (status[bit_index] == value) return;
    end
    fail($sformatf("%s: STATUS bit %0d not %0d", label, bit_index, value));
  endtask

  // a tester that keeps loading while the test runs, with random channel words
  task automatic cover_tester(int init_cycles, int length, int low_cycles);
    while (cover_tester_on) begin
      repeat (init_cycles + length) tester_drive(1'b1, NUM_CHANNELS'($urandom));
      repeat (low_cycles) tester_drive(1'b0, NUM_CHANNELS'($urandom));
    end
    tester_drive(1'b0, '0);
  endtask

  task automatic cover_setup(bit compressed, int init_cycles, int length, int settle, int window,
                             string label);
    cover_raw_write(ADDR_CTRL, {30'd0, 1'b1, compressed}, label);
    cover_raw_wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, label);
    cover_raw_write(ADDR_CHAIN_CFG, 32'(length) | (32'(settle) << 16) | (32'(init_cycles) << 24),
                    label);
    cover_raw_write(ADDR_PATTERN_COUNT, 32'd3, label);
    cover_raw_write(ADDR_CAPTURE_CFG, 32'(window) | (32'((1 << NUM_DOMAINS) - 1) << 16), label);
    cover_raw_write(ADDR_SEED_LO, $urandom | 32'd1, label);
  endtask

  task automatic test_phase_events();
    bit compressed = plusarg_int("compressed", 0) != 0;
    cover_phase_t phases[$];
    int settle = 12;
    int length = 24;
    int init_cycles = 12;
    int window;
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    cfg.settle = settle;
    cfg.pulses = '0;
    window = capture_window(cfg);
    if (compressed)
      phases = '{PHASE_LOAD, PHASE_INIT, PHASE_SHIFT, PHASE_SETTLE_LOW, PHASE_CAPTURE,
                 PHASE_SETTLE_HIGH};
    else
      phases = '{PHASE_LOAD, PHASE_SHIFT, PHASE_SETTLE_LOW, PHASE_CAPTURE, PHASE_SETTLE_HIGH};
    tap_set_ir(IR_CLAMP);
    for (int event_kind = EVENT_STOP; event_kind <= EVENT_ENGINE_RESET; event_kind++) begin
      foreach (phases[p]) begin
        cover_event_t kind = cover_event_t'(event_kind);
        string label = $sformatf("%s in %s of %s", kind.name(), phases[p].name(),
                                 compressed ? "compressed scan" : "LBIST");
        bit reached = 1'b0;
        bit run_goes_on = event_kind inside {EVENT_TRST, EVENT_TAP_RESET, EVENT_PRESET};
        int shifts_before;
        if (event_kind == EVENT_TAP_RESET) tap_walk(TAP_SELECT_IR, 1'b0);
        cover_setup(compressed, init_cycles, length, settle, window, label);
        cover_raw_write(ADDR_COMMAND, 32'd1 << COMMAND_START_BIT, label);
        // in the load phase of compressed scan the tester starts only after the event
        if (compressed) begin
          scan_out_record = 1'b1;
          cover_tester_on = 1'b1;
          wait_bist_cycles(settle + 4);
          if (phases[p] != PHASE_LOAD) begin
            fork
              cover_tester(init_cycles, length, 2 * settle + window + 2);
            join_none
          end
        end

        // the event once the phase is seen
        for (int i = 0; i < 20000 && !reached; i++) begin
          @(negedge bist_clk);
          reached = cover_phase == phases[p];
        end
        check(reached, {label, ": phase not reached"});
        shifts_before = cover_run_shifts;
        case (event_kind)
          EVENT_STOP: cover_raw_write(ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, label);
          EVENT_TRST: begin
            trst_n = 1'b0;
            tms = 1'b1;
            #10ns;
            trst_n = 1'b1;
            tap_set_ir(IR_CLAMP);
          end
          EVENT_TAP_RESET: begin
            tap_move(1'b1);
            tap_set_ir(IR_CLAMP);
          end
          EVENT_PRESET: begin
            presetn = 1'b0;
            #10ns;
            presetn = 1'b1;
          end
          default: begin
            bist_rst_n = 1'b0;
            #10ns;
            bist_rst_n = 1'b1;
          end
        endcase

        if (compressed && phases[p] == PHASE_LOAD) begin
          fork
            cover_tester(init_cycles, length, 2 * settle + window + 2);
          join_none
        end

        // the run goes on after a reset of a master, and ends after STOP or an engine reset
        if (run_goes_on) begin
          bit moved = 1'b0;
          for (int i = 0; i < 4000 && !moved; i++) begin
            @(negedge bist_clk);
            moved = cover_run_shifts > shifts_before || bist_done === 1'b1;
          end
          check(moved, {label, ": the run stopped after the reset of a master"});
          cover_raw_write(ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT, label);
        end
        cover_raw_wait_status(STATUS_BUSY_BIT, 1'b0, label);
        cover_tester_on = 1'b0;
        wait_bist_cycles(2 * settle + window + length + init_cycles + 8);
        scan_out_record = 1'b0;
        scan_out_log.delete();
        check(cut_scan_en === 1'b0, {label, ": cut_scan_en high after the run ended"});
        if (event_kind == EVENT_ENGINE_RESET) begin
          logic [31:0] ctrl;
          logic [31:0] rdata;
          bit error;
          int cycles;
          apb_transfer(1'b0, ADDR_CTRL * 4, 0, 0, ctrl, error, cycles);
          check(!error && ctrl === 32'd0, $sformatf("%s: CTRL reads %08h", label, ctrl));
          apb_transfer(1'b0, ADDR_STATUS * 4, 0, 0, rdata, error, cycles);
          check(rdata[STATUS_DONE_BIT+:3] === 3'b000,
                $sformatf("%s: STATUS %08h after the engine reset", label, rdata));
        end else if (event_kind == EVENT_STOP) begin
          check(bist_done === 1'b0, {label, ": bist_done after STOP"});
        end
        cover_raw_write(ADDR_STATUS, STATUS_W1C_MASK, label);
      end
    end
  endtask
