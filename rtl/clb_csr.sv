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

  // register views
  logic [ DATA_WIDTH-1:0]                 ctrl_value;
  logic [ DATA_WIDTH-1:0]                 irq_enable_value;
  logic [ DATA_WIDTH-1:0]                 status_value;
  logic [ DATA_WIDTH-1:0]                 chain_cfg_value;
  logic [ DATA_WIDTH-1:0]                 capture_cfg_value;
  logic [ DATA_WIDTH-1:0]                 pulse_cfg_value;
  logic [ DATA_WIDTH-1:0]                 toggle_cfg_value;

  always_comb begin
    ctrl_value = '0;
    ctrl_value[CTRL_MODE_BIT] = cfg.mode;
    ctrl_value[CTRL_TEST_MODE_BIT] = cfg.test_mode;

    irq_enable_value = '0;
    irq_enable_value[IRQ_ENABLE_DONE_BIT] = irq_enable_done;

    status_value = '0;
    status_value[STATUS_BUSY_BIT] = seq_status.busy;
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

  // address decode and read
  word_addr_t                        mask_offset;
  logic                              in_mask;
  logic       [MASK_INDEX_WIDTH-1:0] mask_index;
  logic                              mapped;
  logic                              read_only;
  logic                              locked;
  logic       [      DATA_WIDTH-1:0] read_value;

  assign mask_offset = access.addr - ADDR_MASK_BASE;
  assign in_mask = access.addr >= ADDR_MASK_BASE && mask_offset < word_addr_t'(MASK_WORDS);
  assign mask_index = mask_offset[MASK_INDEX_WIDTH-1:0];

  always_comb begin
    mapped     = 1'b1;
    read_only  = 1'b0;
    locked     = 1'b0;
    read_value = '0;
    case (access.addr)
      ADDR_ID: begin
        read_only  = 1'b1;
        read_value = ID_VALUE;
      end
      ADDR_ID_CHAINS: begin
        read_only  = 1'b1;
        read_value = ID_CHAINS_VALUE;
      end
      ADDR_COMMAND:    read_value = '0;
      ADDR_CTRL: begin
        locked     = 1'b1;
        read_value = ctrl_value;
      end
      ADDR_IRQ_ENABLE: read_value = irq_enable_value;
      ADDR_STATUS:     read_value = status_value;
      ADDR_CHAIN_CFG: begin
        locked     = 1'b1;
        read_value = chain_cfg_value;
      end
      ADDR_PATTERN_COUNT: begin
        locked     = 1'b1;
        read_value = DATA_WIDTH'(cfg.pattern_count);
      end
      ADDR_CAPTURE_CFG: begin
        locked     = 1'b1;
        read_value = capture_cfg_value;
      end
      ADDR_PULSE_CFG: begin
        locked     = 1'b1;
        read_value = pulse_cfg_value;
      end
      ADDR_TOGGLE_CFG: begin
        locked     = 1'b1;
        read_value = toggle_cfg_value;
      end
      ADDR_SEED_LO: begin
        locked     = 1'b1;
        read_value = cfg.seed[DATA_WIDTH-1:0];
      end
      ADDR_SEED_HI: begin
        locked     = 1'b1;
        read_value = cfg.seed[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_EXPECT_LO: begin
        locked     = 1'b1;
        read_value = cfg.expect_signature[DATA_WIDTH-1:0];
      end
      ADDR_EXPECT_HI: begin
        locked     = 1'b1;
        read_value = cfg.expect_signature[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_SIGNATURE_LO: begin
        read_only  = 1'b1;
        read_value = signature[DATA_WIDTH-1:0];
      end
      ADDR_SIGNATURE_HI: begin
        read_only  = 1'b1;
        read_value = signature[RING_WIDTH-1:DATA_WIDTH];
      end
      ADDR_PATTERN_INDEX: begin
        read_only  = 1'b1;
        read_value = DATA_WIDTH'(seq_status.pattern_index);
      end
      ADDR_RUN_CYCLES: begin
        read_only  = 1'b1;
        read_value = seq_status.run_cycles;
      end
      default: begin
        if (in_mask) begin
          locked     = 1'b1;
          read_value = mask_words[mask_index];
        end else begin
          mapped = 1'b0;
        end
      end
    endcase
  end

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
  assign config_valid = test_active && toggle_config_valid &&
      (cfg.mode == MODE_LBIST ? lbist_config_valid : compressed_config_valid);

  // write rules
  logic [DATA_WIDTH-1:0] byte_mask;
  logic [DATA_WIDTH-1:0] written;
  logic                  busy;
  logic                  command_write;
  logic                  start_bit;
  logic                  stop_bit;
  logic                  start_request;
  logic                  write_refused;
  logic                  write_enable;
  logic                  config_refused;
  logic [DATA_WIDTH-1:0] status_clear;

  always_comb begin
    for (int i = 0; i < STRB_WIDTH; i++) begin
      byte_mask[8*i+:8] = {8{access.wstrb[i]}};
    end
  end

  assign written = (read_value & ~byte_mask) | (access.wdata & byte_mask);
  assign busy = seq_status.busy;
  assign command_write = access.write && access.addr == ADDR_COMMAND;
  assign start_bit = access.wdata[COMMAND_START_BIT] && byte_mask[COMMAND_START_BIT];
  assign stop_bit = access.wdata[COMMAND_STOP_BIT] && byte_mask[COMMAND_STOP_BIT];
  assign start_request = command_write && start_bit && !stop_bit;
  assign write_refused = access.write &&
      (read_only || (locked && busy) || (start_request && (busy || !config_valid)));
  assign write_enable = served && access.write && mapped && !write_refused;
  assign config_refused = served && start_request && !busy && !config_valid;

  assign cmd_start = served && start_request && !busy && config_valid;
  assign cmd_stop = served && command_write && stop_bit;
  assign status_clear = write_enable && access.addr == ADDR_STATUS ?
      access.wdata & byte_mask & STATUS_W1C_MASK : '0;

  assign response = '{
          error: !mapped || write_refused,
          rdata: access.write || !mapped ? '0 : read_value
      };

  // configuration registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (write_enable) begin
      case (access.addr)
        ADDR_CTRL: begin
          cfg.mode      <= test_mode_e'(written[CTRL_MODE_BIT]);
          cfg.test_mode <= written[CTRL_TEST_MODE_BIT];
        end
        ADDR_CHAIN_CFG: begin
          cfg.chain_length <= written[CHAIN_CFG_LENGTH_LSB+:CHAIN_LENGTH_WIDTH];
          cfg.se_settle    <= written[CHAIN_CFG_SE_SETTLE_LSB+:SE_SETTLE_WIDTH];
          cfg.init_cycles  <= written[CHAIN_CFG_INIT_CYCLES_LSB+:INIT_CYCLES_WIDTH];
        end
        ADDR_PATTERN_COUNT: cfg.pattern_count <= written[PATTERN_COUNT_WIDTH-1:0];
        ADDR_CAPTURE_CFG: begin
          cfg.capture_window <= written[CAPTURE_CFG_WINDOW_LSB+:CAPTURE_WINDOW_WIDTH];
          cfg.capture_mode <= capture_mode_e'(written[CAPTURE_CFG_MODE_BIT]);
          cfg.domain_enable[NUM_DOMAINS-1:0] <= written[CAPTURE_CFG_DOMAIN_ENABLE_LSB+:NUM_DOMAINS];
        end
        ADDR_PULSE_CFG: cfg.pulses[NUM_DOMAINS-1:0] <= written[PULSE_CFG_WIDTH-1:0];
        ADDR_TOGGLE_CFG: begin
          cfg.toggle_enable <= written[TOGGLE_CFG_ENABLE_BIT];
          cfg.toggle_weight <= written[TOGGLE_CFG_WEIGHT_LSB+:TOGGLE_WEIGHT_WIDTH];
          cfg.toggle_seed   <= written[TOGGLE_CFG_SEED_LSB+:TOGGLE_WIDTH];
        end
        ADDR_SEED_LO: cfg.seed[DATA_WIDTH-1:0] <= written;
        ADDR_SEED_HI: cfg.seed[RING_WIDTH-1:DATA_WIDTH] <= written;
        ADDR_EXPECT_LO: cfg.expect_signature[DATA_WIDTH-1:0] <= written;
        ADDR_EXPECT_HI: cfg.expect_signature[RING_WIDTH-1:DATA_WIDTH] <= written;
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mask_words <= '0;
    end else if (write_enable && in_mask) begin
      mask_words[mask_index] <= written;
    end
  end

  assign static_mask = mask_words;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_done <= 1'b0;
    end else if (write_enable && access.addr == ADDR_IRQ_ENABLE) begin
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
      end else if (cmd_start) begin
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
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> !busy && !cmd_stop)
  else $error("start issued while busy or with stop");

  a_locked_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |=> $stable(cfg))
  else $error("configuration changed while busy");
`endif

endmodule
