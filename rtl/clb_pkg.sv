package clb_pkg;

  // datapath geometry shared by both builds
  localparam int unsigned RING_WIDTH = 64;
  localparam int unsigned HOLD_GROUPS = 4;
  localparam int unsigned GROUP_WIDTH = RING_WIDTH / HOLD_GROUPS;
  localparam int unsigned TOGGLE_WIDTH = 16;
  localparam int unsigned MAX_TOGGLE_WEIGHT = 4;
  localparam int unsigned MAX_CHAIN_LENGTH = 4096;
  localparam int unsigned MAX_DOMAINS = 8;
  localparam int unsigned MAX_PULSES = 4;
  localparam int unsigned CLOCK_WATCHDOG_TICK_CYCLES = 64;
  localparam int unsigned CLOCK_WATCHDOG_TICKS = 16;
  localparam int unsigned CLOCK_WATCHDOG_CYCLES = CLOCK_WATCHDOG_TICK_CYCLES * CLOCK_WATCHDOG_TICKS;

  // polynomials, bit i set for each x^i term below the leading one
  localparam logic [RING_WIDTH-1:0] MISR_TAPS =
      (64'd1 << 51) | (64'd1 << 35) | (64'd1 << 19) | (64'd1 << 14) | (64'd1 << 11);
  localparam logic [TOGGLE_WIDTH-1:0] TOGGLE_TAPS = (16'd1 << 5) | (16'd1 << 3) | (16'd1 << 2);

  // field widths
  localparam int unsigned CHAIN_LENGTH_WIDTH = 13;
  localparam int unsigned INIT_CYCLES_WIDTH = 8;
  localparam int unsigned SE_SETTLE_WIDTH = 5;
  localparam int unsigned PATTERN_COUNT_WIDTH = 24;
  localparam int unsigned CAPTURE_WINDOW_WIDTH = 12;
  localparam int unsigned PULSE_FIELD_WIDTH = 2;
  localparam int unsigned TOGGLE_WEIGHT_WIDTH = 3;
  localparam int unsigned MASK_OP_WIDTH = 2;

  // register access
  localparam int unsigned DATA_WIDTH = 32;
  localparam int unsigned STRB_WIDTH = DATA_WIDTH / 8;
  localparam int unsigned WORD_ADDR_WIDTH = 10;
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_TIMEOUT_CYCLES = 256;

  typedef logic [WORD_ADDR_WIDTH-1:0] word_addr_t;

  // word addresses (byte offset / 4)
  localparam word_addr_t ADDR_ID = 10'h000;
  localparam word_addr_t ADDR_ID_CHAINS = 10'h001;
  localparam word_addr_t ADDR_COMMAND = 10'h002;
  localparam word_addr_t ADDR_CTRL = 10'h003;
  localparam word_addr_t ADDR_IRQ_ENABLE = 10'h004;
  localparam word_addr_t ADDR_STATUS = 10'h005;
  localparam word_addr_t ADDR_CHAIN_CFG = 10'h006;
  localparam word_addr_t ADDR_PATTERN_COUNT = 10'h007;
  localparam word_addr_t ADDR_CAPTURE_CFG = 10'h008;
  localparam word_addr_t ADDR_PULSE_CFG = 10'h009;
  localparam word_addr_t ADDR_TOGGLE_CFG = 10'h00A;
  localparam word_addr_t ADDR_SEED_LO = 10'h00C;
  localparam word_addr_t ADDR_SEED_HI = 10'h00D;
  localparam word_addr_t ADDR_EXPECT_LO = 10'h00E;
  localparam word_addr_t ADDR_EXPECT_HI = 10'h00F;
  localparam word_addr_t ADDR_SIGNATURE_LO = 10'h010;
  localparam word_addr_t ADDR_SIGNATURE_HI = 10'h011;
  localparam word_addr_t ADDR_PATTERN_INDEX = 10'h012;
  localparam word_addr_t ADDR_RUN_CYCLES = 10'h013;
  localparam word_addr_t ADDR_MASK_BASE = 10'h040;

  // COMMAND
  localparam int unsigned COMMAND_START_BIT = 0;
  localparam int unsigned COMMAND_STOP_BIT = 1;

  // CTRL
  localparam int unsigned CTRL_MODE_BIT = 0;
  localparam int unsigned CTRL_TEST_MODE_BIT = 1;

  // IRQ_ENABLE
  localparam int unsigned IRQ_ENABLE_DONE_BIT = 0;

  // STATUS
  localparam int unsigned STATUS_BUSY_BIT = 0;
  localparam int unsigned STATUS_DONE_BIT = 1;
  localparam int unsigned STATUS_PASS_BIT = 2;
  localparam int unsigned STATUS_FAIL_BIT = 3;
  localparam int unsigned STATUS_TEST_ACTIVE_BIT = 4;
  localparam int unsigned STATUS_CONFIG_ERROR_BIT = 8;
  localparam int unsigned STATUS_CLOCK_ERROR_BIT = 9;
  localparam int unsigned STATUS_CAPTURE_TIMEOUT_BIT = 10;
  localparam int unsigned STATUS_CAPTURE_OVERRUN_BIT = 11;
  localparam int unsigned STATUS_DOMAIN_FAULT_LSB = 16;
  localparam logic [DATA_WIDTH-1:0] STATUS_W1C_MASK = 32'h00FF_0F02;

  // CHAIN_CFG
  localparam int unsigned CHAIN_CFG_LENGTH_LSB = 0;
  localparam int unsigned CHAIN_CFG_SE_SETTLE_LSB = 16;
  localparam int unsigned CHAIN_CFG_INIT_CYCLES_LSB = 24;

  // CAPTURE_CFG
  localparam int unsigned CAPTURE_CFG_WINDOW_LSB = 0;
  localparam int unsigned CAPTURE_CFG_MODE_BIT = 12;
  localparam int unsigned CAPTURE_CFG_DOMAIN_ENABLE_LSB = 16;

  // TOGGLE_CFG
  localparam int unsigned TOGGLE_CFG_ENABLE_BIT = 0;
  localparam int unsigned TOGGLE_CFG_WEIGHT_LSB = 4;
  localparam int unsigned TOGGLE_CFG_SEED_LSB = 16;

  typedef enum logic {
    MODE_LBIST = 1'b0,
    MODE_COMPRESSED = 1'b1
  } test_mode_e;

  typedef enum logic {
    CAPTURE_SEQUENTIAL = 1'b0,
    CAPTURE_ROTATE = 1'b1
  } capture_mode_e;

  typedef enum logic [MASK_OP_WIDTH-1:0] {
    MASK_OP_NONE = 2'd0,
    MASK_OP_MASK_ONE = 2'd1,
    MASK_OP_OBSERVE_ONE = 2'd2,
    MASK_OP_MASK_ALL = 2'd3
  } mask_op_e;

  // TAP instructions
  localparam int unsigned IR_WIDTH = 5;
  typedef enum logic [IR_WIDTH-1:0] {
    IR_EXTEST = 5'b00000,
    IR_IDCODE = 5'b00001,
    IR_SAMPLE = 5'b00010,
    IR_PRELOAD = 5'b00011,
    IR_CLAMP = 5'b00100,
    IR_HIGHZ = 5'b00101,
    IR_EXTEST_PULSE = 5'b00110,
    IR_EXTEST_TRAIN = 5'b00111,
    IR_REG_ACCESS = 5'b10000,
    IR_BYPASS = 5'b11111
  } instruction_e;

  localparam logic [IR_WIDTH-1:0] IR_CAPTURE_VALUE = 5'b00001;

  typedef enum logic [3:0] {
    TAP_TEST_LOGIC_RESET = 4'hF,
    TAP_RUN_TEST_IDLE = 4'hC,
    TAP_SELECT_DR_SCAN = 4'h7,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SHIFT_DR = 4'h2,
    TAP_EXIT1_DR = 4'h1,
    TAP_PAUSE_DR = 4'h3,
    TAP_EXIT2_DR = 4'h0,
    TAP_UPDATE_DR = 4'h5,
    TAP_SELECT_IR_SCAN = 4'h4,
    TAP_CAPTURE_IR = 4'hE,
    TAP_SHIFT_IR = 4'hA,
    TAP_EXIT1_IR = 4'h9,
    TAP_PAUSE_IR = 4'hB,
    TAP_EXIT2_IR = 4'h8,
    TAP_UPDATE_IR = 4'hD
  } tap_state_e;

  // boundary pin controls, each a flop
  typedef struct packed {
    logic isolate;
    logic drive;
    logic ac_mode;
    logic update_window;
  } pin_control_t;

  // register access DR: {write, word address, data}
  localparam int unsigned REG_ACCESS_DR_WIDTH = 1 + WORD_ADDR_WIDTH + DATA_WIDTH;
  localparam int unsigned REG_ACCESS_STATUS_WIDTH = 2;

  typedef enum logic [REG_ACCESS_STATUS_WIDTH-1:0] {
    ACCESS_OK = 2'd0,
    ACCESS_PENDING = 2'd1,
    ACCESS_ERROR = 2'd2,
    ACCESS_IGNORED = 2'd3
  } access_status_e;

  // one register access crossing into the engine
  typedef struct packed {
    logic write;
    word_addr_t addr;
    logic [DATA_WIDTH-1:0] wdata;
    logic [STRB_WIDTH-1:0] wstrb;
  } access_req_t;

  typedef struct packed {
    logic error;
    logic [DATA_WIDTH-1:0] rdata;
  } access_rsp_t;

  // configuration held by the register file, static while busy
  typedef struct packed {
    test_mode_e mode;
    logic test_mode;
    logic [CHAIN_LENGTH_WIDTH-1:0] chain_length;
    logic [SE_SETTLE_WIDTH-1:0] se_settle;
    logic [INIT_CYCLES_WIDTH-1:0] init_cycles;
    logic [PATTERN_COUNT_WIDTH-1:0] pattern_count;
    logic [CAPTURE_WINDOW_WIDTH-1:0] capture_window;
    capture_mode_e capture_mode;
    logic [MAX_DOMAINS-1:0] domain_enable;
    logic [MAX_DOMAINS-1:0][PULSE_FIELD_WIDTH-1:0] pulses;
    logic toggle_enable;
    logic [TOGGLE_WEIGHT_WIDTH-1:0] toggle_weight;
    logic [TOGGLE_WIDTH-1:0] toggle_seed;
    logic [RING_WIDTH-1:0] seed;
    logic [RING_WIDTH-1:0] expect_signature;
  } config_t;

  // sequencer to datapath, valid for the cycle in which it is high
  typedef struct packed {
    logic ring_load;
    logic ring_clear;
    logic ring_advance;
    logic ring_inject;
    logic hold_clear;
    logic hold_fill;
    logic hold_update;
    logic toggle_load;
    logic toggle_advance;
    logic code_shift;
    logic code_commit;
    logic code_mask_all;
    logic code_none;
    logic misr_clear;
    logic compact_valid;
    logic scan_out_valid;
  } datapath_ctrl_t;

  // sequencer to register file
  typedef struct packed {
    logic busy;
    logic done_set;
    logic pass;
    logic capture_timeout_set;
    logic capture_overrun_set;
    logic [PATTERN_COUNT_WIDTH-1:0] pattern_index;
    logic [DATA_WIDTH-1:0] run_cycles;
  } sequencer_status_t;

  function automatic int unsigned mask_code_width(int unsigned num_chains);
    return MASK_OP_WIDTH + $clog2(num_chains);
  endfunction

  function automatic int unsigned mask_code_cycles(int unsigned num_chains,
                                                   int unsigned num_channels);
    return (mask_code_width(num_chains) + num_channels - 1) / num_channels;
  endfunction

  // MISR stage that takes compactor output k
  function automatic int unsigned misr_stage(int unsigned num_channels, int unsigned channel);
    return (RING_WIDTH / num_channels) * channel + RING_WIDTH / 2 / num_channels;
  endfunction

  // toggle LFSR stage that gates hold group g at weight term j
  function automatic int unsigned toggle_stage(int unsigned group, int unsigned term);
    return group + HOLD_GROUPS * term;
  endfunction

endpackage
