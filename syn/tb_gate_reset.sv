`timescale 1ns / 10ps

`ifdef CLB_LARGE
`define GATE_TOP clb_large
`else
`define GATE_TOP clb_small
`endif

module tb_gate_reset;

`ifdef CLB_LARGE
  localparam int NumChains = 512;
  localparam int NumChannels = 8;
  localparam int NumDomains = 8;
  localparam int NumLanes = 16;
  localparam int NumIo = 32;
`else
  localparam int NumChains = 128;
  localparam int NumChannels = 4;
  localparam int NumDomains = 4;
  localparam int NumLanes = 8;
  localparam int NumIo = 16;
`endif

  localparam realtime ResetTime = 200ns;
  localparam realtime SettleTime = 150ns;
  localparam realtime CheckTime = 1000ns;

  logic                   tck = 1'b0;
  logic                   trst_n = 1'b0;
  logic                   tms = 1'b1;
  logic                   tdi = 1'b0;
  logic                   tdo;
  logic                   tdo_oe;
  logic                   pclk = 1'b0;
  logic                   presetn = 1'b0;
  logic                   psel = 1'b0;
  logic                   penable = 1'b0;
  logic                   pwrite = 1'b0;
  logic [           11:0] paddr = '0;
  logic [           31:0] pwdata = '0;
  logic [            3:0] pstrb = '0;
  logic [            2:0] pprot = '0;
  logic [           31:0] prdata;
  logic                   pready;
  logic                   pslverr;
  logic                   irq;
  logic                   bist_clk = 1'b0;
  logic                   bist_rst_n = 1'b0;
  logic                   bist_done;
  logic                   bist_pass;
  logic                   scan_en = 1'b0;
  logic [NumChannels-1:0] scan_in = '0;
  logic [NumChannels-1:0] scan_out;
  logic [  NumChains-1:0] chain_in;
  logic [  NumChains-1:0] chain_out = '0;
  logic                   cut_scan_en;
  logic                   cut_test_mode;
  logic [ NumDomains-1:0] func_clk = '0;
  logic [ NumDomains-1:0] dom_clk;
  logic [   NumLanes-1:0] lane_tx_test_en;
  logic [   NumLanes-1:0] lane_tx_test_data;
  logic                   lane_tx_hiz;
  logic [   NumLanes-1:0] lane_rx_test_p = '0;
  logic [   NumLanes-1:0] lane_rx_test_n = '1;
  logic                   lane_ac_mode;
  logic                   lane_rx_init;
  logic [      NumIo-1:0] core_out = '0;
  logic [      NumIo-1:0] core_oe = '0;
  logic [      NumIo-1:0] core_in;
  logic [      NumIo-1:0] pad_out;
  logic [      NumIo-1:0] pad_oe;
  logic [      NumIo-1:0] pad_in = '0;

  // clocks at the stated rates, functional clocks out of phase
  always #10ns tck = ~tck;
  always #2ns pclk = ~pclk;
  always #1.25ns bist_clk = ~bist_clk;

  for (genvar domain = 0; domain < NumDomains; domain++) begin : g_func_clk
    initial begin
      #(0.13ns * (domain + 1));
      forever #0.5ns func_clk[domain] = ~func_clk[domain];
    end
  end

  `GATE_TOP dut (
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

  // control outputs, then data outputs
  logic [NumDomains+NumLanes+NumIo+11:0] control;
  logic [NumChannels+NumChains+NumLanes+2*NumIo+32:0] data;

  assign control = {
    tdo_oe,
    pready,
    pslverr,
    irq,
    bist_done,
    bist_pass,
    cut_scan_en,
    cut_test_mode,
    dom_clk,
    lane_tx_test_en,
    lane_tx_hiz,
    lane_ac_mode,
    lane_rx_init,
    pad_oe
  };

  assign data = {tdo, prdata, scan_out, chain_in, lane_tx_test_data, core_in, pad_out};

  int unsigned control_errors = 0;
  int unsigned data_unknown = 0;

  task automatic check_outputs(string phase);
    if ($isunknown(control)) begin
      control_errors++;
      if (control_errors <= 10) begin
        $error("%s: unknown control output at %0t, %b", phase, $realtime, control);
      end
    end
    if ($isunknown(data)) begin
      data_unknown++;
    end
  endtask

  // resets released between clock edges, tms high keeps the tap in reset
  initial begin
    #(ResetTime);
    #0.6ns;
    bist_rst_n = 1'b1;
    presetn = 1'b1;
    trst_n = 1'b1;
  end

  initial begin
    $timeformat(-9, 2, " ns", 0);
    #(ResetTime + SettleTime);
    while ($realtime < ResetTime + SettleTime + CheckTime) begin
      @(negedge bist_clk);
      check_outputs("after reset");
    end

    if (data_unknown != 0) begin
      $display("data outputs unknown on %0d of the checked cycles", data_unknown);
    end
    if (control_errors == 0) begin
      $display("PASS every control output known after reset");
    end else begin
      $error("FAIL %0d cycles with an unknown control output", control_errors);
    end
    $finish;
  end

endmodule
