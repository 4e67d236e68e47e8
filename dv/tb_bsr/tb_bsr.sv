`timescale 1ps / 1ps

`ifdef CLB_SMALL
`define TB_BSR_DUT clb_small
`else
`define TB_BSR_DUT clb_large
`endif

module tb_bsr;
  import clb_pkg::*;
  import clb_bsr_model_dpi_pkg::*;
  import tb_bsr_pkg::*;
  import sim_errors_pkg::*;

`ifdef CLB_SMALL
  localparam int NUM_CHAINS = 128;
  localparam int NUM_CHANNELS = 4;
  localparam int NUM_DOMAINS = 4;
  localparam int NUM_LANES = 8;
  localparam int NUM_IO = 16;
  localparam logic [31:0] EXPECTED_IDCODE = 32'h1C1B_1001;
`else
  localparam int NUM_CHAINS = 512;
  localparam int NUM_CHANNELS = 8;
  localparam int NUM_DOMAINS = 8;
  localparam int NUM_LANES = 16;
  localparam int NUM_IO = 32;
  localparam logic [31:0] EXPECTED_IDCODE = 32'h1C1B_0001;
`endif

  localparam int CELLS = 3 * NUM_IO + 3 * NUM_LANES;
  localparam int LANE_BASE = 3 * NUM_IO;
  localparam int MAX_SCAN = 256;

  // periods in ps
  localparam int TCK_PERIOD = 20000;
  localparam int PCLK_PERIOD = 4000;
  localparam int BIST_PERIOD = 2500;
  localparam int FUNC_PERIOD = 1000;

  // outputs are sampled this long before each tck edge
  localparam int SAMPLE_LEAD = 1000;
  localparam int WATCHDOG_TCK_CYCLES = 100000;
  localparam int ERROR_PRINT_LIMIT = 20;

  // ports
  logic tck = 1'b0;
  logic trst_n = 1'b1;
  logic tms = 1'b1;
  logic tdi = 1'b0;
  logic tdo;
  logic tdo_oe;
  logic pclk = 1'b0;
  logic presetn = 1'b1;
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [APB_ADDR_WIDTH-1:0] paddr = '0;
  logic [DATA_WIDTH-1:0] pwdata = '0;
  logic [STRB_WIDTH-1:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic [DATA_WIDTH-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic bist_clk = 1'b0;
  logic bist_rst_n = 1'b1;
  logic bist_done;
  logic bist_pass;
  logic scan_en = 1'b0;
  logic [NUM_CHANNELS-1:0] scan_in = '0;
  logic [NUM_CHANNELS-1:0] scan_out;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [NUM_CHAINS-1:0] chain_out = '0;
  logic cut_scan_en;
  logic cut_test_mode;
  logic [NUM_DOMAINS-1:0] func_clk = '0;
  logic [NUM_DOMAINS-1:0] dom_clk;
  logic [NUM_LANES-1:0] lane_tx_test_en;
  logic [NUM_LANES-1:0] lane_tx_test_data;
  logic lane_tx_hiz;
  logic [NUM_LANES-1:0] lane_rx_test_p;
  logic [NUM_LANES-1:0] lane_rx_test_n;
  logic lane_ac_mode;
  logic lane_rx_init;
  logic [NUM_IO-1:0] core_out = '0;
  logic [NUM_IO-1:0] core_oe = '0;
  logic [NUM_IO-1:0] core_in;
  logic [NUM_IO-1:0] pad_out;
  logic [NUM_IO-1:0] pad_oe;
  logic [NUM_IO-1:0] pad_in;

  // board controls
  logic [NUM_IO-1:0] external_enable = '0;
  logic [NUM_IO-1:0] external_value = '0;
  logic stuck_enable = 1'b0;
  int stuck_pin = 0;
  logic stuck_value = 1'b0;
  logic bridge_enable = 1'b0;
  int bridge_first = 0;
  int bridge_second = 1;
  logic [NUM_LANES-1:0] mission_data = '0;
  lane_fault_e lane_fault[NUM_LANES];

  // driver state
  logic sample_clk = 1'b0;
  tap_state_e tb_state = TAP_TEST_LOGIC_RESET;
  logic [IR_WIDTH-1:0] tb_ir_shift = IR_CAPTURE_VALUE;
  logic [IR_WIDTH-1:0] tb_instruction = IR_IDCODE;
  logic core_toggle = 1'b0;
  int tck_count = 0;
  int errors = 0;
  int assertion_failures = 0;
  string test_name = "";

  // clocks
  // clocks start once the resets are asserted
  initial begin
    #(2 * SAMPLE_LEAD);
    forever #(PCLK_PERIOD / 2) pclk = !pclk;
  end

  initial begin
    #(2 * SAMPLE_LEAD);
    forever #(BIST_PERIOD / 2) bist_clk = !bist_clk;
  end

  for (genvar domain = 0; domain < NUM_DOMAINS; domain++) begin : g_func_clk
    initial begin
      #(2 * SAMPLE_LEAD + 97 * domain);
      forever #(FUNC_PERIOD / 2) func_clk[domain] = !func_clk[domain];
    end
  end

  // design
  `TB_BSR_DUT u_dut (
      .tck(tck),
      .trst_n(trst_n),
      .tms(tms),
      .tdi(tdi),
      .tdo(tdo),
      .tdo_oe(tdo_oe),
      .pclk(pclk),
      .presetn(presetn),
      .psel(psel),
      .penable(penable),
      .pwrite(pwrite),
      .paddr(paddr),
      .pwdata(pwdata),
      .pstrb(pstrb),
      .pprot(pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq),
      .bist_clk(bist_clk),
      .bist_rst_n(bist_rst_n),
      .bist_done(bist_done),
      .bist_pass(bist_pass),
      .scan_en(scan_en),
      .scan_in(scan_in),
      .scan_out(scan_out),
      .chain_in(chain_in),
      .chain_out(chain_out),
      .cut_scan_en(cut_scan_en),
      .cut_test_mode(cut_test_mode),
      .func_clk(func_clk),
      .dom_clk(dom_clk),
      .lane_tx_test_en(lane_tx_test_en),
      .lane_tx_test_data(lane_tx_test_data),
      .lane_tx_hiz(lane_tx_hiz),
      .lane_rx_test_p(lane_rx_test_p),
      .lane_rx_test_n(lane_rx_test_n),
      .lane_ac_mode(lane_ac_mode),
      .lane_rx_init(lane_rx_init),
      .core_out(core_out),
      .core_oe(core_oe),
      .core_in(core_in),
      .pad_out(pad_out),
      .pad_oe(pad_oe),
      .pad_in(pad_in)
  );

  // model board
  tb_bsr_board #(
      .NUM_IO(NUM_IO)
  ) u_board (
      .pad_out(pad_out),
      .pad_oe(pad_oe),
      .external_enable(external_enable),
      .external_value(external_value),
      .stuck_enable(stuck_enable),
      .stuck_pin(stuck_pin),
      .stuck_value(stuck_value),
      .bridge_enable(bridge_enable),
      .bridge_first(bridge_first),
      .bridge_second(bridge_second),
      .pad_in(pad_in)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    initial lane_fault[lane] = LANE_GOOD;

    tb_bsr_lane u_lane (
        .test_en(lane_tx_test_en[lane]),
        .test_data(lane_tx_test_data[lane]),
        .hiz(lane_tx_hiz),
        .mission_data(mission_data[lane]),
        .ac_mode(lane_ac_mode),
        .rx_init(lane_rx_init),
        .fault(lane_fault[lane]),
        .rx_p(lane_rx_test_p[lane]),
        .rx_n(lane_rx_test_n[lane])
    );
  end

  // core drives pseudo-random pin values while core_toggle is set
  always @(negedge bist_clk) begin
    if (core_toggle) begin
      core_out <= NUM_IO'($urandom);
      core_oe <= NUM_IO'($urandom);
      external_value <= NUM_IO'($urandom);
    end
  end

  `include "tb_bsr_check.svh"
  `include "tb_bsr_jtag.svh"
  `include "tb_bsr_apb.svh"
  `include "tb_bsr_tests.svh"
  `include "tb_bsr_assertions.svh"
  `include "tb_bsr_pins.svh"

  // watchdog
  // tck only runs while the driver asks for a cycle, so the limit counts tck
  // periods of simulated time rather than tck edges
  initial begin
    repeat (WATCHDOG_TCK_CYCLES) #(TCK_PERIOD);
    $fatal(1,
           "TEST FAILED %s: watchdog after %0d tck cycles, %0d mismatches, %0d assertion failures",
           test_name, WATCHDOG_TCK_CYCLES, errors, sim_errors_seen());
  end

  // test selection
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "bsr_instructions";
    if (sim_errors_watch() == 0) $fatal(1, "TEST FAILED %s: no assertion is watched", test_name);
    clb_bsr_model_init(NUM_IO, NUM_LANES, EXPECTED_IDCODE);
    reset_all();

    case (test_name)
      "bsr_instructions": test_instructions();
      "bsr_dr_select": test_dr_select();
      "bsr_cell_order": test_cell_order();
      "bsr_interconnect": test_interconnect();
      "bsr_ac_pulse": test_ac_lanes(IR_EXTEST_PULSE);
      "bsr_ac_train": test_ac_lanes(IR_EXTEST_TRAIN);
      "bsr_lbist_safe": test_lbist_safe();
      "bsr_trst_train": test_trst_train();
      "bsr_pin_timing": test_pin_timing();
      default: fail_check($sformatf("unknown test %s", test_name));
    endcase

    // verdict
    assertion_failures = sim_errors_seen();
    if (assertion_failures + errors != 0) begin
      $fatal(1, "TEST FAILED %s: %0d mismatches, %0d assertion failures", test_name, errors,
             assertion_failures);
    end
    $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
