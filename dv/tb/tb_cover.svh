  // cover points, observed at the ports and from the testbench's own transactions

  typedef enum int {
    PHASE_IDLE,
    PHASE_LOAD,
    PHASE_INIT,
    PHASE_SHIFT,
    PHASE_SETTLE_LOW,
    PHASE_CAPTURE,
    PHASE_SETTLE_HIGH,
    PHASE_COMPARE,
    PHASE_DONE
  } cover_phase_t;

  typedef enum int {
    EVENT_STOP,
    EVENT_TRST,
    EVENT_TAP_RESET,
    EVENT_PRESET,
    EVENT_ENGINE_RESET
  } cover_event_t;

  typedef enum int {
    ERROR_UNMAPPED,
    ERROR_READ_ONLY,
    ERROR_LOCKED,
    ERROR_START_BUSY,
    ERROR_START_CONFIG,
    ERROR_ENGINE_RESET,
    ERROR_TIMEOUT
  } cover_error_t;

  localparam int MASK_CODE_WIDTH = 2 + $clog2(NUM_CHAINS);

  // configuration as written by either master
  logic [31:0] cover_regs[16];
  logic [31:0] cover_tap_write_data;
  int cover_tap_write_addr = -1;

  initial foreach (cover_regs[a]) cover_regs[a] = '0;

  function automatic void cover_apply_write(int word_addr, logic [31:0] wdata, logic [3:0] strb);
    if (word_addr >= 16) return;
    for (int b = 0; b < 4; b++) if (strb[b]) cover_regs[word_addr][8*b+:8] = wdata[8*b+:8];
  endfunction


  function automatic bit cover_read_only(int word_addr);
    return word_addr inside {ADDR_ID, ADDR_ID_CHAINS, ADDR_SIGNATURE_LO, ADDR_SIGNATURE_HI,
        ADDR_PATTERN_INDEX, ADDR_RUN_CYCLES};
  endfunction

  // engine phase per bist_clk cycle
  cover_phase_t cover_phase = PHASE_IDLE;
  bit cover_run_active = 1'b0;
  bit cover_run_compressed = 1'b0;
  bit cover_stop_requested = 1'b0;
  bit cover_busy_low_seen = 1'b0;
  int cover_run_shifts = 0;
  int cover_init_left = 0;
  bit cover_after_capture = 1'b0;
  bit cover_capture_seen = 1'b0;
  int cover_pulses[NUM_DOMAINS];
  logic [MASK_CODE_WIDTH-1:0] cover_mask_shadow = '0;
  time cover_shift_time = -1;
  bit edge_scan_enable;
  bit edge_test_mode;
  bit edge_done;
  bit edge_pin;
  bit previous_pin;
  logic [NUM_CHANNELS-1:0] edge_word;
  logic [NUM_CHANNELS-1:0] previous_word;
  bit previous_done = 1'b0;

  initial foreach (cover_pulses[d]) cover_pulses[d] = 0;

  always @(posedge bist_clk) begin
    previous_pin = edge_pin;
    previous_word = edge_word;
    edge_scan_enable = cut_scan_en === 1'b1;
    edge_test_mode = cut_test_mode === 1'b1;
    edge_done = bist_done === 1'b1;
    edge_pin = scan_en === 1'b1;
    edge_word = scan_in;
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_cover_pulse
    always @(posedge dom_clk[d]) begin
      if ($time == last_bist_rise) cover_shift_time = $time;
      else if (cover_run_active && cut_test_mode === 1'b1 && cut_scan_en === 1'b0) begin
        cover_pulses[d]++;
        cover_capture_seen = 1'b1;
      end
    end
  end

  // the cycle that ended at the last rising edge, classified half a cycle later
  always @(negedge bist_clk) begin
    automatic cover_phase_t phase_now = PHASE_IDLE;
    automatic bit shifted = cover_shift_time == last_bist_rise;
    if (bist_rst_n !== 1'b1 || !edge_test_mode) begin
      // the engine reset is sampled here, before this block ends the run in the same time step
      if (bist_rst_n !== 1'b1 && cover_run_active && reset_done)
        cover_sample_event(EVENT_ENGINE_RESET);
      cover_run_active = 1'b0;
    end else if (edge_scan_enable) begin
      if (!cover_run_active) begin
        cover_run_active = 1'b1;
        cover_run_compressed = cover_regs[ADDR_CTRL][CTRL_MODE_BIT];
        cover_run_shifts = 0;
        cover_init_left = 0;
        cover_after_capture = 1'b0;
        cover_busy_low_seen = 1'b0;
        cover_sample_run_start();
      end
      if (cover_init_left > 0) begin
        phase_now = PHASE_INIT;
        cover_mask_shadow = MASK_CODE_WIDTH'({cover_mask_shadow, previous_word});
        cover_init_left--;
      end else if (shifted) begin
        phase_now = PHASE_SHIFT;
        cover_run_shifts++;
      end else if (cover_run_compressed && previous_pin) begin
        phase_now = PHASE_INIT;
        cover_mask_shadow = MASK_CODE_WIDTH'({cover_mask_shadow, previous_word});
        cover_init_left = 32'(cover_regs[ADDR_CHAIN_CFG][CHAIN_CFG_INIT_CYCLES_LSB+:8]) - 1;
      end else if (cover_run_shifts == 0 && !cover_after_capture) begin
        phase_now = PHASE_LOAD;
      end else begin
        phase_now = PHASE_SETTLE_HIGH;
      end
    end else if (cover_run_active) begin
      if (edge_done && !previous_done) begin
        phase_now = PHASE_DONE;
        cover_run_active = 1'b0;
      end else if (cover_stop_requested || cover_busy_low_seen) begin
        cover_run_active = 1'b0;
      end else if (cover_capture_seen) begin
        phase_now = PHASE_CAPTURE;
      end else if (!cover_run_compressed && cover_run_shifts >= cover_lbist_shifts()) begin
        phase_now = PHASE_COMPARE;
      end else begin
        phase_now = PHASE_SETTLE_LOW;
      end
    end
    previous_done = edge_done;

    // a capture sequence ends where cut_scan_en rises again or the run ends
    if (cover_phase inside {PHASE_SETTLE_LOW, PHASE_CAPTURE} &&
        !(phase_now inside {PHASE_SETTLE_LOW, PHASE_CAPTURE})) begin
      cover_after_capture = 1'b1;
      for (int d = 0; d < NUM_DOMAINS; d++)
        if (cover_pulses[d] > 0) cover_sample_pulses(d, cover_pulses[d]);
    end
    if (phase_now != PHASE_SETTLE_LOW && phase_now != PHASE_CAPTURE) begin
      cover_capture_seen = 1'b0;
      foreach (cover_pulses[d]) cover_pulses[d] = 0;
    end
    if (cover_phase == PHASE_INIT && phase_now != PHASE_INIT && cover_run_compressed)
      cover_sample_mask(cover_mask_shadow[MASK_CODE_WIDTH-1-:2]);
    if (phase_now != cover_phase) cover_sample_transition(cover_run_compressed, cover_phase, phase_now);
    if (!cover_run_active) cover_stop_requested = 1'b0;
    cover_phase = phase_now;
  end

  function automatic int cover_lbist_shifts();
    int length = 32'(cover_regs[ADDR_CHAIN_CFG][CHAIN_CFG_LENGTH_LSB+:13]);
    int patterns = 32'(cover_regs[ADDR_PATTERN_COUNT][23:0]);
    return (patterns + 1) * length;
  endfunction

  // stop and resets
  always @(negedge trst_n) if (reset_done) cover_sample_event(EVENT_TRST);
  always @(negedge presetn) if (reset_done) cover_sample_event(EVENT_PRESET);

  // apb transfers at the ports
  time apb_start_time = 0;
  int apb_cover_cycles = 0;
  bit apb_engine_reset_seen = 1'b0;
  bit apb_in_transfer = 1'b0;

  always @(posedge pclk) begin
    if (bist_rst_n !== 1'b1) apb_engine_reset_seen = 1'b1;
    if (psel === 1'b1 && !apb_in_transfer) begin
      apb_in_transfer = 1'b1;
      apb_start_time = $time;
      apb_cover_cycles = 0;
      apb_engine_reset_seen = bist_rst_n !== 1'b1;
      if (pwrite === 1'b1 && paddr[11:2] == ADDR_COMMAND && pstrb[0] === 1'b1 &&
          pwdata[COMMAND_STOP_BIT] === 1'b1) begin
        cover_stop_requested = 1'b1;
        cover_sample_event(EVENT_STOP);
      end
    end
    if (apb_in_transfer) apb_cover_cycles++;
    if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && presetn === 1'b1) begin
      cover_apb_done(pwrite, 32'(paddr[11:2]), pwdata, pstrb, prdata, pslverr === 1'b1);
      apb_in_transfer = 1'b0;
    end
    if (presetn !== 1'b1) apb_in_transfer = 1'b0;
  end

  function automatic void cover_apb_done(bit write, int word_addr, logic [31:0] wdata,
                                         logic [3:0] strb, logic [31:0] rdata, bit error);
    if (!error && write) cover_apply_write(word_addr, wdata, strb);
    if (!error && !write && word_addr == ADDR_STATUS && rdata[STATUS_BUSY_BIT] == 1'b0)
      cover_busy_low_seen = cover_run_active;
    if (error)
      cover_sample_apb_error(cover_error_kind(write, word_addr, wdata, strb,
                                              apb_engine_reset_seen,
                                              apb_cover_cycles > APB_TIMEOUT_CYCLES / 2));
    if (write && (word_addr == ADDR_COMMAND || !cover_read_only(word_addr)) &&
        tap_flight_addr == word_addr && tap_flight_end >= apb_start_time)
      cover_sample_race(word_addr == ADDR_COMMAND);
  endfunction

  function automatic cover_error_t cover_error_kind(bit write, int word_addr, logic [31:0] wdata,
                                                    logic [3:0] strb, bit engine_reset,
                                                    bit timed_out);
    if (engine_reset) return ERROR_ENGINE_RESET;
    if (timed_out) return ERROR_TIMEOUT;
    if (!is_mapped(word_addr)) return ERROR_UNMAPPED;
    if (cover_read_only(word_addr)) return ERROR_READ_ONLY;
    if (write && word_addr == ADDR_COMMAND && strb[0] && wdata[COMMAND_START_BIT])
      return cover_run_active ? ERROR_START_BUSY : ERROR_START_CONFIG;
    return ERROR_LOCKED;
  endfunction

  // tap at the ports
  tap_state_t cover_tap_state = TAP_RESET;
  logic [IR_WIDTH-1:0] cover_ir = IR_IDCODE;
  logic [IR_WIDTH-1:0] cover_ir_shift = '0;
  logic [REG_ACCESS_DR_WIDTH-1:0] cover_dr_in = '0;
  logic [REG_ACCESS_DR_WIDTH-1:0] cover_dr_out = '0;
  int cover_dr_bits = 0;
  int tap_flight_addr = -1;
  time tap_flight_end = 0;
  bit tap_access_write = 1'b0;
  int tap_access_addr = 0;
  logic [31:0] tap_access_data = '0;
  bit tap_engine_reset_seen = 1'b0;
  bit tap_access_run_active = 1'b0;

  always @(negedge trst_n) begin
    cover_tap_state = TAP_RESET;
    cover_ir = IR_IDCODE;
  end

  // without the delta wait Verilator ran this block of constant assignments only at time 0
  always @(negedge bist_rst_n) begin
    #0;
    tap_engine_reset_seen = 1'b1;
    foreach (cover_regs[a]) cover_regs[a] = '0;
  end

  always @(posedge tck) begin
    if (trst_n === 1'b1) begin
      automatic tap_state_t state_next = TAP_NEXT[cover_tap_state][tms === 1'b1];
      if (cover_tap_state != TAP_RESET) cover_sample_tap(cover_ir, cover_tap_state);
      case (cover_tap_state)
        TAP_SHIFT_IR: cover_ir_shift = {tdi === 1'b1, cover_ir_shift[IR_WIDTH-1:1]};
        TAP_SHIFT_DR: begin
          cover_dr_in = {tdi === 1'b1, cover_dr_in[REG_ACCESS_DR_WIDTH-1:1]};
          cover_dr_out = {tdo === 1'b1, cover_dr_out[REG_ACCESS_DR_WIDTH-1:1]};
          cover_dr_bits++;
        end
        TAP_CAPTURE_DR: cover_dr_bits = 0;
        TAP_EXIT1_DR: if (cover_ir == IR_REG_ACCESS) cover_tap_captured();
        TAP_UPDATE_DR: if (cover_ir == IR_REG_ACCESS) cover_tap_update();
        default: ;
      endcase
      if (state_next == TAP_RESET && cover_tap_state != TAP_RESET) begin
        cover_ir = IR_IDCODE;
        if (reset_done) cover_sample_event(EVENT_TAP_RESET);
      end
      cover_tap_state = state_next;
    end
  end

  always @(negedge tck) if (trst_n === 1'b1 && cover_tap_state == TAP_UPDATE_IR) cover_ir = cover_ir_shift;

  // Update-DR starts an access, whose outcome is the status captured by the next scan
  function automatic void cover_tap_update();
    bit write = cover_dr_in[REG_ACCESS_DR_WIDTH-1];
    int word_addr = 32'(cover_dr_in[DATA_WIDTH+:WORD_ADDR_WIDTH]);
    tap_access_write = write;
    tap_access_addr = word_addr;
    tap_access_data = cover_dr_in[DATA_WIDTH-1:0];
    tap_engine_reset_seen = bist_rst_n !== 1'b1;
    tap_access_run_active = cover_run_active;
    tap_flight_addr = write ? word_addr : -1;
    tap_flight_end = $time + 4 * 2 * tck_half + 6 * 2 * bist_half;
    if (write && word_addr == ADDR_COMMAND && cover_dr_in[COMMAND_STOP_BIT]) begin
      cover_stop_requested = 1'b1;
      cover_sample_event(EVENT_STOP);
    end
  endfunction

  function automatic void cover_tap_captured();
    logic [1:0] status;
    if (cover_dr_bits < DATA_WIDTH + 2) return;
    status = cover_dr_out[REG_ACCESS_DR_WIDTH-cover_dr_bits+DATA_WIDTH+:2];
    cover_sample_tap_status(status);
    if (status == ACCESS_OK && tap_access_write) begin
      cover_apply_write(tap_access_addr, tap_access_data, 4'hF);
      tap_access_write = 1'b0;
    end
    if (status == ACCESS_ERROR) begin
      cover_error_t kind;
      if (tap_engine_reset_seen) kind = ERROR_ENGINE_RESET;
      else if (!is_mapped(tap_access_addr)) kind = ERROR_UNMAPPED;
      else if (cover_read_only(tap_access_addr)) kind = ERROR_READ_ONLY;
      else if (tap_access_write && tap_access_addr == ADDR_COMMAND && tap_access_data[0])
        kind = tap_access_run_active ? ERROR_START_BUSY : ERROR_START_CONFIG;
      else kind = ERROR_LOCKED;
      cover_sample_tap_error(kind);
    end
  endfunction

  // covergroups
  // Only plain bins and crosses are collected in Verilator, so every transition is one value of
  // an encoded coverpoint, and the report reads the bins from the coverage data.
  function automatic int transition_code(bit compressed, cover_phase_t from, cover_phase_t to);
    return 256 * int'(compressed) + 16 * int'(from) + int'(to);
  endfunction

  int cov_transition;
  int cov_phase;
  bit cov_compressed;

  covergroup cg_phase;
    cp_phase: coverpoint cov_phase {
      bins lbist_load = {16 * 0 + PHASE_LOAD};
      bins lbist_shift = {16 * 0 + PHASE_SHIFT};
      bins lbist_settle_low = {16 * 0 + PHASE_SETTLE_LOW};
      bins lbist_capture = {16 * 0 + PHASE_CAPTURE};
      bins lbist_settle_high = {16 * 0 + PHASE_SETTLE_HIGH};
      bins lbist_compare = {16 * 0 + PHASE_COMPARE};
      bins lbist_done = {16 * 0 + PHASE_DONE};
      bins compressed_load = {16 * 1 + PHASE_LOAD};
      bins compressed_init = {16 * 1 + PHASE_INIT};
      bins compressed_shift = {16 * 1 + PHASE_SHIFT};
      bins compressed_settle_low = {16 * 1 + PHASE_SETTLE_LOW};
      bins compressed_capture = {16 * 1 + PHASE_CAPTURE};
      bins compressed_settle_high = {16 * 1 + PHASE_SETTLE_HIGH};
    }
    cp_transition: coverpoint cov_transition {
      bins lbist_start = {256 * 0 + 16 * PHASE_IDLE + PHASE_LOAD};
      bins lbist_load_shift = {256 * 0 + 16 * PHASE_LOAD + PHASE_SHIFT};
      bins lbist_shift_settle = {256 * 0 + 16 * PHASE_SHIFT + PHASE_SETTLE_LOW};
      bins lbist_settle_capture = {256 * 0 + 16 * PHASE_SETTLE_LOW + PHASE_CAPTURE};
      bins lbist_capture_settle = {256 * 0 + 16 * PHASE_CAPTURE + PHASE_SETTLE_HIGH};
      bins lbist_settle_shift = {256 * 0 + 16 * PHASE_SETTLE_HIGH + PHASE_SHIFT};
      bins lbist_shift_compare = {256 * 0 + 16 * PHASE_SHIFT + PHASE_COMPARE};
      bins lbist_compare_done = {256 * 0 + 16 * PHASE_COMPARE + PHASE_DONE};
      bins lbist_done_idle = {256 * 0 + 16 * PHASE_DONE + PHASE_IDLE};
      bins lbist_capture_done = {256 * 0 + 16 * PHASE_CAPTURE + PHASE_DONE};
      bins lbist_load_idle = {256 * 0 + 16 * PHASE_LOAD + PHASE_IDLE};
      bins lbist_shift_idle = {256 * 0 + 16 * PHASE_SHIFT + PHASE_IDLE};
      bins lbist_capture_idle = {256 * 0 + 16 * PHASE_CAPTURE + PHASE_IDLE};
      bins compressed_start = {256 * 1 + 16 * PHASE_IDLE + PHASE_LOAD};
      bins compressed_load_init = {256 * 1 + 16 * PHASE_LOAD + PHASE_INIT};
      bins compressed_init_shift = {256 * 1 + 16 * PHASE_INIT + PHASE_SHIFT};
      bins compressed_init_settle = {256 * 1 + 16 * PHASE_INIT + PHASE_SETTLE_LOW};
      bins compressed_shift_settle = {256 * 1 + 16 * PHASE_SHIFT + PHASE_SETTLE_LOW};
      bins compressed_settle_capture = {256 * 1 + 16 * PHASE_SETTLE_LOW + PHASE_CAPTURE};
      bins compressed_capture_settle = {256 * 1 + 16 * PHASE_CAPTURE + PHASE_SETTLE_HIGH};
      bins compressed_settle_init = {256 * 1 + 16 * PHASE_SETTLE_HIGH + PHASE_INIT};
      bins compressed_load_idle = {256 * 1 + 16 * PHASE_LOAD + PHASE_IDLE};
      bins compressed_shift_idle = {256 * 1 + 16 * PHASE_SHIFT + PHASE_IDLE};
      bins compressed_capture_idle = {256 * 1 + 16 * PHASE_CAPTURE + PHASE_IDLE};
      bins compressed_settle_idle = {256 * 1 + 16 * PHASE_SETTLE_HIGH + PHASE_IDLE};
    }
  endgroup

  cg_phase cover_phase_group = new;

  function automatic void cover_sample_transition(bit compressed, cover_phase_t from,
                                                  cover_phase_t to);
    cov_transition = transition_code(compressed, from, to);
    cov_phase = 16 * int'(compressed) + int'(to);
    cover_phase_group.sample();
    if (trace) $display("%0t phase %s to %s", $time, from.name(), to.name());
  endfunction

  // run configuration at START
  int cov_capture_mode;
  int cov_domain_count;
  int cov_weight;

  covergroup cg_run;
    cp_capture_mode: coverpoint cov_capture_mode {
      bins sequential = {0};
      bins rotate = {1};
    }
    cp_domains: coverpoint cov_domain_count {bins count[] = {[1 : NUM_DOMAINS]};}
    x_capture_domains: cross cp_capture_mode, cp_domains;
    cp_weight: coverpoint cov_weight {
      bins off = {-1};
      bins weight[] = {[0 : 4]};
    }
  endgroup

  cg_run cover_run_group = new;

  function automatic void cover_sample_run_start();
    logic [31:0] capture = cover_regs[ADDR_CAPTURE_CFG];
    logic [31:0] toggle = cover_regs[ADDR_TOGGLE_CFG];
    cov_capture_mode = int'(capture[CAPTURE_CFG_MODE_BIT]);
    cov_domain_count = $countones(capture[CAPTURE_CFG_DOMAIN_ENABLE_LSB+:NUM_DOMAINS]);
    cov_weight = toggle[TOGGLE_CFG_ENABLE_BIT] ? 32'(toggle[TOGGLE_CFG_WEIGHT_LSB+:3]) : -1;
    cover_run_group.sample();
  endfunction

  // capture pulses per domain
  int cov_domain;
  int cov_pulses;

  covergroup cg_pulses;
    cp_domain: coverpoint cov_domain {bins domain[] = {[0 : NUM_DOMAINS - 1]};}
    cp_pulses: coverpoint cov_pulses {bins pulses[] = {[1 : 4]};}
    x_domain_pulses: cross cp_domain, cp_pulses;
  endgroup

  cg_pulses cover_pulse_group = new;

  function automatic void cover_sample_pulses(int domain, int pulses);
    cov_domain = domain;
    cov_pulses = pulses;
    cover_pulse_group.sample();
  endfunction

  // mask code operations
  int cov_mask_op;

  covergroup cg_mask;
    cp_operation: coverpoint cov_mask_op {
      bins none = {MASK_OP_NONE};
      bins mask_one = {MASK_OP_MASK_ONE};
      bins observe_one = {MASK_OP_OBSERVE_ONE};
      bins mask_all = {MASK_OP_MASK_ALL};
    }
  endgroup

  cg_mask cover_mask_group = new;

  function automatic void cover_sample_mask(logic [1:0] operation);
    cov_mask_op = 32'(operation);
    cover_mask_group.sample();
  endfunction

  // stop and each reset in each phase of each mode
  int cov_event;
  int cov_event_phase;

  covergroup cg_event;
    cp_event: coverpoint cov_event {
      bins stop = {EVENT_STOP};
      bins trst = {EVENT_TRST};
      bins tap_reset = {EVENT_TAP_RESET};
      bins preset = {EVENT_PRESET};
      bins engine_reset = {EVENT_ENGINE_RESET};
    }
    cp_phase: coverpoint cov_event_phase {
      bins lbist_load = {16 * 0 + PHASE_LOAD};
      bins lbist_shift = {16 * 0 + PHASE_SHIFT};
      bins lbist_settle_low = {16 * 0 + PHASE_SETTLE_LOW};
      bins lbist_capture = {16 * 0 + PHASE_CAPTURE};
      bins lbist_settle_high = {16 * 0 + PHASE_SETTLE_HIGH};
      bins compressed_load = {16 * 1 + PHASE_LOAD};
      bins compressed_init = {16 * 1 + PHASE_INIT};
      bins compressed_shift = {16 * 1 + PHASE_SHIFT};
      bins compressed_settle_low = {16 * 1 + PHASE_SETTLE_LOW};
      bins compressed_capture = {16 * 1 + PHASE_CAPTURE};
      bins compressed_settle_high = {16 * 1 + PHASE_SETTLE_HIGH};
    }
    x_event_phase: cross cp_event, cp_phase;
  endgroup

  cg_event cover_event_group = new;

  function automatic void cover_sample_event(cover_event_t kind);
    if (!cover_run_active) return;
    cov_event = int'(kind);
    cov_event_phase = 16 * int'(cover_run_compressed) + int'(cover_phase);
    cover_event_group.sample();
  endfunction

  // both masters on one register and on COMMAND
  int cov_race;

  covergroup cg_race;
    cp_race: coverpoint cov_race {
      bins register = {0};
      bins command = {1};
    }
  endgroup

  cg_race cover_race_group = new;

  function automatic void cover_sample_race(bit command);
    cov_race = int'(command);
    cover_race_group.sample();
  endfunction

  // errors of each master
  int cov_error;
  int cov_tap_status;

  covergroup cg_apb_error;
    cp_error: coverpoint cov_error {
      bins unmapped = {ERROR_UNMAPPED};
      bins read_only = {ERROR_READ_ONLY};
      bins locked = {ERROR_LOCKED};
      bins start_busy = {ERROR_START_BUSY};
      bins start_config = {ERROR_START_CONFIG};
      bins engine_reset = {ERROR_ENGINE_RESET};
      bins timeout = {ERROR_TIMEOUT};
    }
  endgroup

  covergroup cg_tap_error;
    cp_error: coverpoint cov_error {
      bins unmapped = {ERROR_UNMAPPED};
      bins read_only = {ERROR_READ_ONLY};
      bins locked = {ERROR_LOCKED};
      bins start_busy = {ERROR_START_BUSY};
      bins start_config = {ERROR_START_CONFIG};
      bins engine_reset = {ERROR_ENGINE_RESET};
    }
  endgroup

  covergroup cg_tap_status;
    cp_status: coverpoint cov_tap_status {
      bins ok = {ACCESS_OK};
      bins pending = {ACCESS_PENDING};
      bins error = {ACCESS_ERROR};
      bins ignored = {ACCESS_IGNORED};
    }
  endgroup

  cg_apb_error cover_apb_error_group = new;
  cg_tap_error cover_tap_error_group = new;
  cg_tap_status cover_tap_status_group = new;

  function automatic void cover_sample_apb_error(cover_error_t kind);
    cov_error = int'(kind);
    cover_apb_error_group.sample();
  endfunction

  function automatic void cover_sample_tap_error(cover_error_t kind);
    cov_error = int'(kind);
    cover_tap_error_group.sample();
  endfunction

  function automatic void cover_sample_tap_status(logic [1:0] status);
    cov_tap_status = 32'(status);
    cover_tap_status_group.sample();
  endfunction

  // every instruction in every tap state but Test-Logic-Reset, which always holds IDCODE
  int cov_instruction;
  int cov_tap_state;

  function automatic int instruction_index(logic [IR_WIDTH-1:0] ir);
    case (ir)
      IR_EXTEST: return 0;
      IR_IDCODE: return 1;
      IR_SAMPLE: return 2;
      IR_PRELOAD: return 3;
      IR_CLAMP: return 4;
      IR_HIGHZ: return 5;
      IR_EXTEST_PULSE: return 6;
      IR_EXTEST_TRAIN: return 7;
      IR_REG_ACCESS: return 8;
      IR_BYPASS: return 9;
      default: return 10;
    endcase
  endfunction

  covergroup cg_tap;
    cp_instruction: coverpoint cov_instruction {
      bins extest = {0};
      bins idcode = {1};
      bins sample = {2};
      bins preload = {3};
      bins clamp = {4};
      bins highz = {5};
      bins extest_pulse = {6};
      bins extest_train = {7};
      bins reg_access = {8};
      bins bypass = {9};
      bins unlisted = {10};
    }
    cp_state: coverpoint cov_tap_state {
      bins idle = {TAP_IDLE};
      bins select_dr = {TAP_SELECT_DR};
      bins capture_dr = {TAP_CAPTURE_DR};
      bins shift_dr = {TAP_SHIFT_DR};
      bins exit1_dr = {TAP_EXIT1_DR};
      bins pause_dr = {TAP_PAUSE_DR};
      bins exit2_dr = {TAP_EXIT2_DR};
      bins update_dr = {TAP_UPDATE_DR};
      bins select_ir = {TAP_SELECT_IR};
      bins capture_ir = {TAP_CAPTURE_IR};
      bins shift_ir = {TAP_SHIFT_IR};
      bins exit1_ir = {TAP_EXIT1_IR};
      bins pause_ir = {TAP_PAUSE_IR};
      bins exit2_ir = {TAP_EXIT2_IR};
      bins update_ir = {TAP_UPDATE_IR};
    }
    x_instruction_state: cross cp_instruction, cp_state;
  endgroup

  cg_tap cover_tap_group = new;

  function automatic void cover_sample_tap(logic [IR_WIDTH-1:0] ir, tap_state_t state);
    cov_instruction = instruction_index(ir);
    cov_tap_state = int'(state);
    cover_tap_group.sample();
  endfunction

  // sequences at the ports
  cover_capture_overrun :
  cover property (@(posedge bist_clk) disable iff (!bist_rst_n)
      cover_run_compressed && !cut_scan_en && $rose(scan_en));

  cover_done_interrupt :
  cover property (@(posedge pclk) disable iff (!presetn) $rose(bist_done) ##[1:16] $rose(irq));
