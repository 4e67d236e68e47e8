module clb_csr
  import clb_pkg::*;
#(
    parameter int unsigned NUM_CHAINS   = 512,
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned NUM_DOMAINS  = 8,
    parameter int unsigned NUM_LANES    = 16,
    parameter int unsigned NUM_IO       = 32
) (
    input  logic                                clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                tap_req,
    input  access_req_t                         tap_payload,
    input  logic                                tap_flush_req,
    output logic                                tap_ack,
    output logic                                tap_armed,
    output logic                                tap_flush_ack,
    output logic                                tap_serve_toggle,
    output access_rsp_t                         tap_rsp,
    input  logic                                apb_req,
    input  access_req_t                         apb_payload,
    input  logic                                apb_flush_req,
    output logic                                apb_ack,
    output logic                                apb_armed,
    output logic                                apb_flush_ack,
    output logic                                apb_serve_toggle,
    output access_rsp_t                         apb_rsp,
    output config_t                             cfg,
    output logic              [ NUM_CHAINS-1:0] static_mask,
    output logic                                cmd_start,
    output logic                                cmd_stop,
    input  sequencer_status_t                   seq_status,
    input  logic              [ RING_WIDTH-1:0] signature,
    input  logic                                test_active,
    input  logic              [NUM_DOMAINS-1:0] clock_fault_set,
    input  logic              [NUM_DOMAINS-1:0] mode_open,
    output logic                                irq_status,
    output logic                                lbist_safe,
    output logic                                bist_done,
    output logic                                bist_pass
);

  localparam int unsigned MASK_WORDS = NUM_CHAINS / DATA_WIDTH;
  localparam int unsigned MASK_INDEX_WIDTH = MASK_WORDS > 1 ? $clog2(MASK_WORDS) : 1;
  localparam int unsigned CODE_CYCLES = mask_code_cycles(NUM_CHAINS, NUM_CHANNELS);
  localparam int unsigned ID_FIELD_WIDTH = 8;
  localparam int unsigned ID_CHAINS_FIELD_WIDTH = 16;
  localparam int unsigned PULSE_CFG_WIDTH = PULSE_FIELD_WIDTH * NUM_DOMAINS;

  localparam logic [DATA_WIDTH-1:0] ID_VALUE = {
    ID_FIELD_WIDTH'(NUM_IO),
    ID_FIELD_WIDTH'(NUM_LANES),
    ID_FIELD_WIDTH'(NUM_DOMAINS),
    ID_FIELD_WIDTH'(NUM_CHANNELS)
  };
  localparam logic [DATA_WIDTH-1:0] ID_CHAINS_VALUE = {
    ID_CHAINS_FIELD_WIDTH'(MAX_CHAIN_LENGTH), ID_CHAINS_FIELD_WIDTH'(NUM_CHAINS)
  };

  // responders
  logic        tap_valid;
  logic        tap_serve;
  access_req_t tap_access;
  logic        apb_valid;
  logic        apb_serve;
  access_req_t apb_access;
  access_rsp_t response;

  clb_access_responder u_tap_responder (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (tap_req),
      .payload      (tap_payload),
      .flush_req    (tap_flush_req),
      .ack          (tap_ack),
      .armed        (tap_armed),
      .flush_ack    (tap_flush_ack),
      .serve_toggle (tap_serve_toggle),
      .rsp          (tap_rsp),
      .valid        (tap_valid),
      .valid_payload(tap_access),
      .serve        (tap_serve),
      .serve_rsp    (response)
  );

  clb_access_responder u_apb_responder (
      .clk          (clk),
      .rst_n        (rst_n),
      .req          (apb_req),
      .payload      (apb_payload),
      .flush_req    (apb_flush_req),
      .ack          (apb_ack),
      .armed        (apb_armed),
      .flush_ack    (apb_flush_ack),
      .serve_toggle (apb_serve_toggle),
      .rsp          (apb_rsp),
      .valid        (apb_valid),
      .valid_payload(apb_access),
      .serve        (apb_serve),
      .serve_rsp    (response)
  );

  // arbiter, tap first
  logic        served;
  access_req_t access;

  assign tap_serve = tap_valid;
  assign apb_serve = apb_valid && !tap_valid;
  assign served = tap_serve || apb_serve;
  assign access = tap_valid ? tap_access : apb_access;

  // register state
  logic                                   start_q;
  logic                                   stop_q;
  logic                                   mode_written_q;
  logic                                   mode_open_q;
  logic                                   irq_enable_done;
  logic                                   status_done;
  logic                                   status_pass;
  logic                                   status_fail;
  logic                                   status_config_error;
  logic                                   status_clock_error;
  logic                                   status_capture_timeout;
  logic                                   status_capture_overrun;
  logic [NUM_DOMAINS-1:0]                 status_domain_fault;
  logic [ MASK_WORDS-1:0][DATA_WIDTH-1:0] mask_words;

  // an accepted START counts as busy until the sequencer has taken it
  logic                                   busy;
  logic                                   mode_change_open;

  assign busy = seq_status.busy || start_q;
  assign mode_change_open = mode_written_q || mode_open_q;

  // register views
  logic [DATA_WIDTH-1:0] ctrl_value;
  logic [DATA_WIDTH-1:0] irq_enable_value;
  logic [DATA_WIDTH-1:0] status_value;
  logic [DATA_WIDTH-1:0] chain_cfg_value;
  logic [DATA_WIDTH-1:0] capture_cfg_value;
  logic [DATA_WIDTH-1:0] pulse_cfg_value;
  logic [DATA_WIDTH-1:0] toggle_cfg_value;

  always_comb begin
    ctrl_value = '0;
    ctrl_value[CTRL_MODE_BIT] = cfg.mode;
    ctrl_value[CTRL_TEST_MODE_BIT] = cfg.test_mode;

    irq_enable_value = '0;
    irq_enable_value[IRQ_ENABLE_DONE_BIT] = irq_enable_done;

    status_value = '0;
    status_value[STATUS_BUSY_BIT] = busy;
    status_value[STATUS_DONE_BIT] = status_done;
    status_value[STATUS_PASS_BIT] = status_pass;
    status_value[STATUS_FAIL_BIT] = status_fail;
    status_value[STATUS_TEST_ACTIVE_BIT] = test_active;
    status_value[STATUS_CONFIG_ERROR_BIT] = status_config_error;
    status_value[STATUS_CLOCK_ERROR_BIT] = status_clock_error;
    status_value[STATUS_CAPTURE_TIMEOUT_BIT] = status_capture_timeout;
    status_value[STATUS_CAPTURE_OVERRUN_BIT] = status_capture_overrun;
    status_value[STATUS_DOMAIN_FAULT_LSB+:NUM_DOMAINS] = status_domain_fault;

    chain_cfg_value = '0;
    chain_cfg_value[CHAIN_CFG_LENGTH_LSB+:CHAIN_LENGTH_WIDTH] = cfg.chain_length;
    chain_cfg_value[CHAIN_CFG_SE_SETTLE_LSB+:SE_SETTLE_WIDTH] = cfg.se_settle;
    chain_cfg_value[CHAIN_CFG_INIT_CYCLES_LSB+:INIT_CYCLES_WIDTH] = cfg.init_cycles;

    capture_cfg_value = '0;
    capture_cfg_value[CAPTURE_CFG_WINDOW_LSB+:CAPTURE_WINDOW_WIDTH] = cfg.capture_window;
    capture_cfg_value[CAPTURE_CFG_MODE_BIT] = cfg.capture_mode;
    capture_cfg_value[CAPTURE_CFG_DOMAIN_ENABLE_LSB+:NUM_DOMAINS]    = cfg.domain_enable[NUM_DOMAINS-1:0];

    pulse_cfg_value = '0;
    pulse_cfg_value[PULSE_CFG_WIDTH-1:0] = cfg.pulses[NUM_DOMAINS-1:0];

    toggle_cfg_value = '0;
    toggle_cfg_value[TOGGLE_CFG_ENABLE_BIT] = cfg.toggle_enable;
    toggle_cfg_value[TOGGLE_CFG_WEIGHT_LSB+:TOGGLE_WEIGHT_WIDTH] = cfg.toggle_weight;
    toggle_cfg_value[TOGGLE_CFG_SEED_LSB+:TOGGLE_WIDTH] = cfg.toggle_seed;
  end

  // address decode
  typedef struct packed {
    logic                        mapped;
    logic                        read_only;
    logic                        locked;
    logic                        ctrl;
    logic                        command;
    logic                        status;
    logic                        irq_enable;
    logic                        chain_cfg;
    logic                        pattern_count;
    logic                        capture_cfg;
    logic                        pulse_cfg;
    logic                        toggle_cfg;
    logic                        seed_low;
    logic                        seed_high;
    logic                        expect_low;
    logic                        expect_high;
    logic                        in_mask;
    logic [MASK_INDEX_WIDTH-1:0] mask_index;
  } target_t;

  function automatic target_t decode(word_addr_t addr);
    target_t    target;
    word_addr_t offset;
    offset = addr - ADDR_MASK_BASE;
    target = '0;
    target.mapped = 1'b1;
    target.mask_index = offset[MASK_INDEX_WIDTH-1:0];
    case (addr)
      ADDR_ID, ADDR_ID_CHAINS, ADDR_SIGNATURE_LO, ADDR_SIGNATURE_HI, ADDR_PATTERN_INDEX,
          ADDR_RUN_CYCLES:
      target.read_only = 1'b1;
      ADDR_COMMAND: target.command = 1'b1;
      ADDR_CTRL: begin
        target.locked = 1'b1;
        target.ctrl   = 1'b1;
      end
      ADDR_IRQ_ENABLE: target.irq_enable = 1'b1;
      ADDR_STATUS: target.status = 1'b1;
      ADDR_CHAIN_CFG: begin
        target.locked    = 1'b1;
        target.chain_cfg = 1'b1;
      end
      ADDR_PATTERN_COUNT: begin
        target.locked        = 1'b1;
        target.pattern_count = 1'b1;
      end
      ADDR_CAPTURE_CFG: begin
        target.locked      = 1'b1;
        target.capture_cfg = 1'b1;
      end
      ADDR_PULSE_CFG: begin
        target.locked    = 1'b1;
        target.pulse_cfg = 1'b1;
      end
      ADDR_TOGGLE_CFG: begin
        target.locked     = 1'b1;
        target.toggle_cfg = 1'b1;
      end
      ADDR_SEED_LO: begin
        target.locked   = 1'b1;
        target.seed_low = 1'b1;
      end
      ADDR_SEED_HI: begin
        target.locked    = 1'b1;
        target.seed_high = 1'b1;
      end
      ADDR_EXPECT_LO: begin
        target.locked     = 1'b1;
        target.expect_low = 1'b1;
      end
      ADDR_EXPECT_HI: begin
        target.locked      = 1'b1;
        target.expect_high = 1'b1;
      end
      default: begin
        if (addr >= ADDR_MASK_BASE && offset < word_addr_t'(MASK_WORDS)) begin
          target.locked  = 1'b1;
          target.in_mask = 1'b1;
        end else begin
          target.mapped = 1'b0;
        end
      end
    endcase
    return target;
  endfunction

  // start check
  logic lbist_config_valid;
  logic compressed_config_valid;
  logic toggle_config_valid;
  logic config_valid;

  assign lbist_config_valid = cfg.chain_length != '0 &&
      cfg.chain_length <= CHAIN_LENGTH_WIDTH'(MAX_CHAIN_LENGTH) &&
      cfg.pattern_count != '0 && cfg.seed != '0;
  assign compressed_config_valid = cfg.init_cycles >= INIT_CYCLES_WIDTH'(CODE_CYCLES);
  assign toggle_config_valid = cfg.toggle_weight <= TOGGLE_WEIGHT_WIDTH'(MAX_TOGGLE_WEIGHT) &&
      (!cfg.toggle_enable || cfg.toggle_weight == '0 || cfg.toggle_seed != '0);
  assign config_valid = cfg.test_mode && test_active && toggle_config_valid &&
      (cfg.mode == MODE_LBIST ? lbist_config_valid : compressed_config_valid);

  // write checks
  // Each master's request is decoded and checked before the arbiter picks one, because its
  // payload is stable long before the request is valid and only the pick is late in the cycle.
  typedef struct packed {
    target_t target;
    logic    start;
    logic    stop;
    logic    refused;
    logic    enable;
    logic    mask_enable;
  } check_t;

  function automatic check_t check_request(access_req_t request, logic engine_busy,
                                           logic start_allowed, logic mode_locked);
    check_t result;
    logic   start_bit;
    logic   stop_bit;
    logic   mode_write;
    result.target = decode(request.addr);
    start_bit = request.wdata[COMMAND_START_BIT] && request.wstrb[COMMAND_START_BIT/8];
    stop_bit = request.wdata[COMMAND_STOP_BIT] && request.wstrb[COMMAND_STOP_BIT/8];
    mode_write = result.target.ctrl && request.wstrb[0];
    result.start = request.write && result.target.command && start_bit && !stop_bit;
    result.stop = request.write && result.target.command && stop_bit;
    result.refused = request.write &&
        (result.target.read_only || (result.target.locked && engine_busy) ||
         (mode_write && mode_locked) || (result.start && (engine_busy || !start_allowed)));
    result.enable = request.write && result.target.mapped && !result.refused;
    result.mask_enable = request.write && result.target.in_mask && !engine_busy;
    return result;
  endfunction

  check_t  tap_check;
  check_t  apb_check;
  check_t  check;

  // the write checks have used the rest of the decode
  /* verilator lint_off UNUSEDSIGNAL */
  target_t target;
  /* verilator lint_on UNUSEDSIGNAL */

  assign tap_check = check_request(tap_access, busy, config_valid, mode_change_open);
  assign apb_check = check_request(apb_access, busy, config_valid, mode_change_open);
  assign check     = tap_valid ? tap_check : apb_check;
  assign target    = check.target;

  // read
  logic [DATA_WIDTH-1:0] read_value;

  always_comb begin
    read_value = '0;
    case (access.addr)
      ADDR_ID: begin
        read_value = ID_VALUE;
      end
      ADDR_ID_CHAINS: begin
        read_value = ID_CHAINS_VALUE;
      end
      ADDR_CTRL: begin
        read_value = ctrl_value;
      end
      ADDR_IRQ_ENABLE: read_value = irq_enable_value;
      ADDR_STATUS: read_value = status_value;
      ADDR_CHAIN_CFG: begin
        read_value = chain_cfg_value;
      end
      ADDR_PATTERN_COUNT: begin
        read_value = DATA_WIDTH'(cfg.pattern_count);
      end
      ADDR_CAPTURE_CFG: begin
        read_value = capture_cfg_value;
      end
      ADDR_PULSE_CFG: begin
        read_value = pulse_cfg_value;
      end
      ADDR_TOGGLE_CFG: begin
        read_value = toggle_cfg_value;
      end
      ADDR_SEED_LO: begin
        read_value = cfg.seed[DATA_WIDTH-1:0];
      end
      ADDR_SEED_HI: begin
        read_value = cfg.seed[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_EXPECT_LO: begin
        read_value = cfg.expect_signature[DATA_WIDTH-1:0];
      end
      ADDR_EXPECT_HI: begin
        read_value = cfg.expect_signature[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_SIGNATURE_LO: begin
        read_value = signature[DATA_WIDTH-1:0];
      end
      ADDR_SIGNATURE_HI: begin
        read_value = signature[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_PATTERN_INDEX: begin
        read_value = start_q ? '0 : DATA_WIDTH'(seq_status.pattern_index);
      end
      ADDR_RUN_CYCLES: begin
        read_value = start_q ? DATA_WIDTH'(1) : seq_status.run_cycles;
      end
      default: begin
        if (target.in_mask) read_value = mask_words[target.mask_index];
      end
    endcase
  end

  // write rules
  logic [DATA_WIDTH-1:0] byte_mask;
  logic [DATA_WIDTH-1:0] write_data;
  logic [DATA_WIDTH-1:0] written;
  logic                  start_accept;
  logic                  mode_write;
  logic                  write_enable;
  logic                  mask_write;
  logic                  config_refused;
  logic [DATA_WIDTH-1:0] status_clear;

  always_comb begin
    for (int i = 0; i < STRB_WIDTH; i++) begin
      byte_mask[8*i+:8] = {8{access.wstrb[i]}};
    end
  end

  assign write_data = access.wdata & byte_mask;
  assign written = (read_value & ~byte_mask) | write_data;
  assign mode_write = target.ctrl && access.wstrb[0];
  assign write_enable = served && check.enable;
  assign mask_write = served && check.mask_enable;
  assign config_refused = served && check.start && !busy && !config_valid;
  assign start_accept = served && check.start && !busy && config_valid;
  assign status_clear = write_enable && target.status ? write_data & STATUS_W1C_MASK : '0;

  assign response = '{
          error: !target.mapped || check.refused,
          rdata: access.write || !target.mapped ? '0 : read_value
      };

  // commands
  // START and STOP reach the sequencer one cycle after they are served, so that the access
  // decode and the sequencer's next-phase logic are timed in separate cycles.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_q <= 1'b0;
      stop_q  <= 1'b0;
    end else begin
      start_q <= start_accept;
      stop_q  <= served && check.stop;
    end
  end

  assign cmd_start = start_q;
  assign cmd_stop  = stop_q;

  // mode change
  // A CTRL write is refused while the last change of TEST_MODE is open in any domain. The
  // domains report the change from the cycle after the write, so the write itself covers
  // that first cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_written_q <= 1'b0;
      mode_open_q    <= 1'b0;
    end else begin
      mode_written_q <= write_enable && mode_write &&
          (access.wdata[CTRL_TEST_MODE_BIT] != cfg.test_mode);
      mode_open_q <= |mode_open;
    end
  end

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (write_enable) begin
      if (target.ctrl) begin
        cfg.mode      <= test_mode_e'(written[CTRL_MODE_BIT]);
        cfg.test_mode <= written[CTRL_TEST_MODE_BIT];
      end
      if (target.chain_cfg) begin
        cfg.chain_length <= written[CHAIN_CFG_LENGTH_LSB+:CHAIN_LENGTH_WIDTH];
        cfg.se_settle    <= written[CHAIN_CFG_SE_SETTLE_LSB+:SE_SETTLE_WIDTH];
        cfg.init_cycles  <= written[CHAIN_CFG_INIT_CYCLES_LSB+:INIT_CYCLES_WIDTH];
      end
      if (target.pattern_count) cfg.pattern_count <= written[PATTERN_COUNT_WIDTH-1:0];
      if (target.capture_cfg) begin
        cfg.capture_window <= written[CAPTURE_CFG_WINDOW_LSB+:CAPTURE_WINDOW_WIDTH];
        cfg.capture_mode <= capture_mode_e'(written[CAPTURE_CFG_MODE_BIT]);
        cfg.domain_enable[NUM_DOMAINS-1:0] <= written[CAPTURE_CFG_DOMAIN_ENABLE_LSB+:NUM_DOMAINS];
      end
      if (target.pulse_cfg) cfg.pulses[NUM_DOMAINS-1:0] <= written[PULSE_CFG_WIDTH-1:0];
      if (target.toggle_cfg) begin
        cfg.toggle_enable <= written[TOGGLE_CFG_ENABLE_BIT];
        cfg.toggle_weight <= written[TOGGLE_CFG_WEIGHT_LSB+:TOGGLE_WEIGHT_WIDTH];
        cfg.toggle_seed   <= written[TOGGLE_CFG_SEED_LSB+:TOGGLE_WIDTH];
      end
      if (target.seed_low) cfg.seed[DATA_WIDTH-1:0] <= written;
      if (target.seed_high) cfg.seed[RING_WIDTH-1:DATA_WIDTH] <= written;
      if (target.expect_low) cfg.expect_signature[DATA_WIDTH-1:0] <= written;
      if (target.expect_high) cfg.expect_signature[RING_WIDTH-1:DATA_WIDTH] <= written;
    end
  end

  // mask words take whole bytes, so no merge with the old value is needed
  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask_word
    logic selected;

    assign selected = mask_write && target.mask_index == MASK_INDEX_WIDTH'(w);

    for (genvar b = 0; b < STRB_WIDTH; b++) begin : g_byte
      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          mask_words[w][8*b+:8] <= '0;
        end else if (selected && access.wstrb[b]) begin
          mask_words[w][8*b+:8] <= access.wdata[8*b+:8];
        end
      end
    end
  end

  assign static_mask = mask_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_done <= 1'b0;
    end else if (write_enable && target.irq_enable) begin
      irq_enable_done <= written[IRQ_ENABLE_DONE_BIT];
    end
  end

  // status, a hardware set wins over a clear in the same cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_done            <= 1'b0;
      status_pass            <= 1'b0;
      status_fail            <= 1'b0;
      status_config_error    <= 1'b0;
      status_clock_error     <= 1'b0;
      status_capture_timeout <= 1'b0;
      status_capture_overrun <= 1'b0;
      status_domain_fault    <= '0;
    end else begin
      if (seq_status.done_set) begin
        status_done <= 1'b1;
        status_pass <= seq_status.pass;
        status_fail <= !seq_status.pass;
      end else if (start_accept) begin
        status_done <= 1'b0;
        status_pass <= 1'b0;
        status_fail <= 1'b0;
      end else if (status_clear[STATUS_DONE_BIT]) begin
        status_done <= 1'b0;
      end

      if (config_refused) begin
        status_config_error <= 1'b1;
      end else if (status_clear[STATUS_CONFIG_ERROR_BIT]) begin
        status_config_error <= 1'b0;
      end

      if (|clock_fault_set) begin
        status_clock_error <= 1'b1;
      end else if (status_clear[STATUS_CLOCK_ERROR_BIT]) begin
        status_clock_error <= 1'b0;
      end

      if (seq_status.capture_timeout_set) begin
        status_capture_timeout <= 1'b1;
      end else if (status_clear[STATUS_CAPTURE_TIMEOUT_BIT]) begin
        status_capture_timeout <= 1'b0;
      end

      if (seq_status.capture_overrun_set) begin
        status_capture_overrun <= 1'b1;
      end else if (status_clear[STATUS_CAPTURE_OVERRUN_BIT]) begin
        status_capture_overrun <= 1'b0;
      end

      status_domain_fault <= clock_fault_set |
          (status_domain_fault & ~status_clear[STATUS_DOMAIN_FAULT_LSB+:NUM_DOMAINS]);
    end
  end

  // outputs to other domains, registered so that they never glitch
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= 1'b0;
      lbist_safe <= 1'b0;
    end else begin
      irq_status <= status_done && irq_enable_done;
      lbist_safe <= cfg.mode == MODE_LBIST && cfg.test_mode;
    end
  end

  assign bist_done = status_done;
  assign bist_pass = status_pass;

`ifndef SYNTHESIS
  a_one_served :
  assert property (@(posedge clk) disable iff (!rst_n) !(tap_serve && apb_serve))
  else $error("two accesses served in one cycle");

  a_tap_first :
  assert property (@(posedge clk) disable iff (!rst_n) tap_valid && apb_valid |-> tap_serve)
  else $error("apb served ahead of a waiting tap access");

  a_apb_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_valid && apb_valid |=> apb_serve || !apb_valid)
  else $error("apb access not served in the cycle after the tap access");

  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |-> !busy)
  else $error("start accepted while busy");

  a_start_next_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) start_accept |=> cmd_start && busy)
  else $error("accepted start not passed on in the next cycle");

  a_start_needs_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_accept |-> cfg.test_mode && test_active)
  else $error("start accepted outside test mode");

  a_mode_write_while_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      served && access.write && mode_write && mode_change_open |-> !write_enable)
  else $error("ctrl written while a mode change is open");

  a_mode_stable_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) mode_change_open |=> $stable(cfg.test_mode))
  else $error("test mode changed while a mode change is open");

  a_locked_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(cfg))
  else $error("configuration changed while busy");
`endif

endmodule
