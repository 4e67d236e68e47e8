`timescale 1ps / 1ps

module tb;
  import clb_pkg::*;
  import clb_model_dpi_pkg::*;
  import sim_errors_pkg::*;

`ifdef CLB_SMALL
  localparam int NUM_CHAINS = 128;
  localparam int NUM_CHANNELS = 4;
  localparam int NUM_DOMAINS = 4;
  localparam int NUM_LANES = 8;
  localparam int NUM_IO = 16;
  localparam logic [31:0] EXPECTED_IDCODE = 32'h1C1B_1001;
  localparam string BUILD = "small";
`else
  localparam int NUM_CHAINS = 512;
  localparam int NUM_CHANNELS = 8;
  localparam int NUM_DOMAINS = 8;
  localparam int NUM_LANES = 16;
  localparam int NUM_IO = 32;
  localparam logic [31:0] EXPECTED_IDCODE = 32'h1C1B_0001;
  localparam string BUILD = "large";
`endif

  localparam int MASK_WORDS = NUM_CHAINS / 32;
  localparam int MASTER_TAP = 0;
  localparam int MASTER_APB = 1;

  // ports
  logic tck;
  logic trst_n;
  logic tms;
  logic tdi;
  logic tdo;
  logic tdo_oe;
  logic pclk;
  logic presetn;
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [DATA_WIDTH-1:0] pwdata;
  logic [STRB_WIDTH-1:0] pstrb;
  logic [2:0] pprot;
  logic [DATA_WIDTH-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic bist_clk;
  logic bist_rst_n;
  logic bist_done;
  logic bist_pass;
  logic scan_en;
  logic [NUM_CHANNELS-1:0] scan_in;
  logic [NUM_CHANNELS-1:0] scan_out;
  logic [NUM_CHAINS-1:0] chain_in;
  logic [NUM_CHAINS-1:0] chain_out;
  logic cut_scan_en;
  logic cut_test_mode;
  logic [NUM_DOMAINS-1:0] func_clk;
  logic [NUM_DOMAINS-1:0] dom_clk;
  logic [NUM_LANES-1:0] lane_tx_test_en;
  logic [NUM_LANES-1:0] lane_tx_test_data;
  logic lane_tx_hiz;
  logic [NUM_LANES-1:0] lane_rx_test_p;
  logic [NUM_LANES-1:0] lane_rx_test_n;
  logic lane_ac_mode;
  logic lane_rx_init;
  logic [NUM_IO-1:0] core_out;
  logic [NUM_IO-1:0] core_oe;
  logic [NUM_IO-1:0] core_in;
  logic [NUM_IO-1:0] pad_out;
  logic [NUM_IO-1:0] pad_oe;
  logic [NUM_IO-1:0] pad_in;

  // test bookkeeping
  string test_name = "none";
  int error_count = 0;
  string first_error = "";
  int unsigned seed = 1;
  bit trace = 1'b0;
  bit reset_done = 1'b0;

  function automatic void fail(string message);
    error_count++;
    if (first_error == "") first_error = message;
    $error("%s", message);
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) fail(message);
  endfunction

  // the two-state simulator's error count also holds the $error of every fail()
  function automatic int assertion_failures();
`ifdef VERILATOR
    return sim_errors_seen() - error_count;
`else
    return sim_errors_seen();
`endif
  endfunction

  function automatic string failure_counts();
    return $sformatf("%0d checks and %0d assertions failed", error_count, assertion_failures());
  endfunction

  // A failing run ends in $fatal, because Verilator exits 0 at $finish once sim_errors_watch has
  // raised its error limit.
  task automatic finish_test();
    int assertions = assertion_failures();

    if (error_count + assertions == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else if (error_count == 0) begin
      $display("TEST FAILED %s: %0d assertions failed", test_name, assertions);
      $fatal(1, "test failed");
    end else begin
      $display("TEST FAILED %s: %s (%s)", test_name, first_error, failure_counts());
      $fatal(1, "test failed");
    end
  endtask

  // clocks
  // Every clock half period is a multiple of 10 ps, bist_clk edges fall on multiples of 10 ps and
  // func_clk edges on 3 mod 10 ps, so a dom_clk edge can always be traced to exactly one source.
  int bist_half = 1250;
  bit bist_clock_run = 1;
  time last_bist_rise = -1;
  time last_bist_fall = -1;
  int pclk_half = 2000;
  int tck_half = 10000;
  int func_half[NUM_DOMAINS];
  bit func_clock_run[NUM_DOMAINS];
  time last_func_rise[NUM_DOMAINS];
  time last_func_fall[NUM_DOMAINS];

  initial begin
    bist_clk = 1'b0;
    forever begin
      #(bist_half);
      if (!bist_clock_run) begin
        wait (bist_clock_run);
        #((10 - ($time % 10)) % 10);
      end
      last_bist_rise = $time;
      bist_clk = 1'b1;
      #(bist_half);
      last_bist_fall = $time;
      bist_clk = 1'b0;
    end
  end

  initial begin
    pclk = 1'b0;
    forever begin
      #(pclk_half);
      pclk = ~pclk;
    end
  end

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_func_clock
    initial begin
      func_half[d] = 500;
      func_clock_run[d] = 1'b1;
      last_func_rise[d] = -1;
      last_func_fall[d] = -1;
      func_clk[d] = 1'b0;
      #(2003 + 130 * d);
      forever begin
        if (!func_clock_run[d]) begin
          wait (func_clock_run[d]);
          #((13 - ($time % 10)) % 10);
        end
        last_func_rise[d] = $time;
        func_clk[d] = 1'b1;
        #(func_half[d]);
        last_func_fall[d] = $time;
        func_clk[d] = 1'b0;
        #(func_half[d]);
      end
    end
  end

  function automatic void set_func_period(int domain, int period_ps);
    func_half[domain] = (period_ps / 20) * 10;
  endfunction

  task automatic wait_bist_cycles(int count);
    repeat (count) @(posedge bist_clk);
  endtask

  task automatic wait_pclk_cycles(int count);
    repeat (count) @(posedge pclk);
  endtask

  // design under test
`ifdef CLB_SMALL
  clb_small u_dut (
`else
  clb_large u_dut (
`endif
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

  // core under test
  tb_core #(
      .NUM_CHAINS(NUM_CHAINS),
      .NUM_DOMAINS(NUM_DOMAINS),
      .NUM_IO(NUM_IO)
  ) u_core (
      .dom_clk(dom_clk),
      .cut_scan_en(cut_scan_en),
      .cut_test_mode(cut_test_mode),
      .chain_in(chain_in),
      .chain_out(chain_out),
      .core_in(core_in)
  );

  // digital pins and lanes
  bit pad_toggle = 1'b0;
  logic [NUM_IO-1:0] pad_noise = '0;
  bit pad_held = 1'b0;
  logic [NUM_IO-1:0] pad_level = '0;

  assign pad_in = pad_held ? pad_level : pad_toggle ? pad_noise : pad_out;
  assign lane_rx_test_p = '0;
  assign lane_rx_test_n = '0;

  initial begin
    core_out = '0;
    core_oe = '0;
  end

  always @(posedge dom_clk[0]) begin
    core_out <= NUM_IO'($urandom);
    core_oe <= NUM_IO'($urandom);
  end

  always @(posedge pclk) if (pad_toggle) pad_noise <= NUM_IO'($urandom);

  // tester channels
  logic [NUM_CHANNELS-1:0] scan_out_log[$];
  bit scan_out_record = 1'b0;

  initial begin
    scan_en = 1'b0;
    scan_in = '0;
  end

  always @(posedge bist_clk) if (scan_out_record) scan_out_log.push_back(scan_out);

  task automatic tester_drive(bit enable, logic [NUM_CHANNELS-1:0] word);
    @(negedge bist_clk);
    scan_en = enable;
    scan_in = word;
  endtask

  `include "tb_jtag.svh"
  `include "tb_apb.svh"
  `include "tb_monitor.svh"
  `include "tb_regs.svh"
  `include "tb_cover.svh"
  `include "tb_tests_lbist.svh"
  `include "tb_tests_access.svh"
  `include "tb_tests_reset.svh"

  // resets
  // The resets start high for a moment, because a two-state simulator sees no falling edge
  // on a signal that starts at 0.
  task automatic reset_all();
    trst_n = 1'b1;
    presetn = 1'b1;
    bist_rst_n = 1'b1;
    #1ns;
    trst_n = 1'b0;
    presetn = 1'b0;
    bist_rst_n = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    tck = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    #50ns;
    trst_n = 1'b1;
    presetn = 1'b1;
    bist_rst_n = 1'b1;
    reset_done = 1'b1;
    tap_state = TAP_RESET;
    tap_ir = IR_IDCODE;
    wait_pclk_cycles(40);
  endtask

  // watchdog
  int unsigned max_cycles = 400_000;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (max_cycles) @(posedge pclk);
    $display("TEST FAILED %s: watchdog after %0d pclk cycles (%s)", test_name, max_cycles,
             failure_counts());
    $fatal(1, "watchdog");
  end

  // test selection
  // Every test runs in a process of its own. With one process holding every test, Verilator's
  // inlining made a single function of several megabytes that took minutes to compile.
  bit tests_go = 1'b0;
  string known_tests[$];

`define TB_TEST(NAME) \
  initial begin \
    known_tests.push_back(`"NAME`"); \
    wait (tests_go); \
    if (test_name == `"NAME`") begin \
      test_``NAME(); \
      finish_test(); \
    end \
  end

  `TB_TEST(reg_reset)
  `TB_TEST(reg_write_read)
  `TB_TEST(reg_busy_refused)
  `TB_TEST(reg_unmapped)
  `TB_TEST(tap_states)
  `TB_TEST(tap_instructions)
  `TB_TEST(masters_race)
  `TB_TEST(apb_latency)
  `TB_TEST(reset_alone)
  `TB_TEST(engine_reset_pulse)
  `TB_TEST(apb_bist_clk_stopped)
  `TB_TEST(slow_tester)
  `TB_TEST(lbist)
  `TB_TEST(lbist_config_error)
  `TB_TEST(lbist_clock_fault)
  `TB_TEST(lbist_stop)
  `TB_TEST(lbist_stop_slow_domain)
  `TB_TEST(low_toggle_rate)
  `TB_TEST(x_sources)
  `TB_TEST(pins_safe)

  `include "tb_tests_cs.svh"
  `include "tb_tests_sweep.svh"
  `include "tb_tests_resets.svh"
  `include "tb_tests_flush.svh"
  `include "tb_tests_race.svh"
  `include "tb_tests_fault.svh"
  `include "tb_tests_cover.svh"
  `include "tb_tests_ratio.svh"
  `include "tb_tests_pulse.svh"
  `include "tb_tests_close.svh"
  `include "tb_tests_cs_close.svh"
  `include "tb_tests_config.svh"
  `include "tb_tests_result.svh"
  `include "tb_tests_command.svh"
  `include "tb_tests_irq.svh"

  initial begin
    int assertions_watched;

    if (!$value$plusargs("test=%s", test_name)) test_name = "reg_reset";
    assertions_watched = sim_errors_watch();
    if (assertions_watched == 0) fail("the simulator watches no assertions");
`ifndef VERILATOR
    $display("%0d assertions watched", assertions_watched);
`endif
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    // $assertoff acts on the whole model in Verilator, whatever its scope, which would also
    // turn off the testbench's own assertions.
    if ($test$plusargs("design_assertions_off")) begin
`ifdef VERILATOR
      fail("+design_assertions_off needs a simulator that limits $assertoff to its scope");
      finish_test();
`else
      $assertoff(0, u_dut);
      $display("assertions of the design turned off");
`endif
    end
    clb_model_init(NUM_CHAINS, NUM_CHANNELS, NUM_DOMAINS, NUM_LANES, NUM_IO);
    reset_all();
    if (!(test_name inside {known_tests})) begin
      fail($sformatf("unknown test %s", test_name));
      finish_test();
    end
    tests_go = 1'b1;
  end

endmodule
