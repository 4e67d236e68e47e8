  // apb4 master
  time apb_edge_time = 0;
  time apb_take_time = 0;
  int apb_last_cycles = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // One transfer. Signals are driven 1 ps after the rising edge of pclk with blocking
  // assignments, which keeps them clear of the edge in every simulator. A call made right after
  // the edge that completed the previous transfer continues the stream without an idle cycle.
  // cycles counts from the setup phase as cycle 1 to the cycle with PREADY high.
  task automatic apb_serve(bit write, int byte_addr, logic [31:0] wdata, logic [3:0] strb,
                           output logic [31:0] rdata, output bit error, output int cycles);
    if (apb_edge_time == 0 || $time != apb_edge_time + 1) begin
      @(posedge pclk);
      #1;
    end
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = APB_ADDR_WIDTH'(byte_addr);
    pwdata = write ? wdata : 32'(~0);
    pstrb = write ? strb : 4'h0;
    pprot = 3'(~0);
    cycles = 1;
    @(posedge pclk);
    apb_take_time = $time;
    #1;
    penable = 1'b1;
    cycles = 2;
    forever begin
      @(posedge pclk);
      if (pready === 1'b1) break;
      cycles++;
    end
    rdata = prdata;
    error = pslverr;
    apb_edge_time = $time;
    #1;
    psel = 1'b0;
    penable = 1'b0;
    apb_last_cycles = cycles;
    if (trace)
      $display("%0t apb %s %03h error %0d after %0d pclk", $time, write ? "write" : "read",
               byte_addr, error, cycles);
  endtask

  // one server process, as for the tap
  bit apb_request = 1'b0;
  bit apb_request_write;
  int apb_request_addr;
  logic [31:0] apb_request_wdata;
  logic [3:0] apb_request_strb;
  logic [31:0] apb_response_rdata;
  bit apb_response_error;
  int apb_response_cycles;

  initial begin
    forever begin
      wait (apb_request);
      apb_serve(apb_request_write, apb_request_addr, apb_request_wdata, apb_request_strb,
                apb_response_rdata, apb_response_error, apb_response_cycles);
      apb_request = 1'b0;
    end
  end

  task automatic apb_transfer(bit write, int byte_addr, logic [31:0] wdata, logic [3:0] strb,
                              output logic [31:0] rdata, output bit error, output int cycles);
    if (apb_request) $fatal(1, "two processes share the apb master");
    apb_request_write = write;
    apb_request_addr = byte_addr;
    apb_request_wdata = wdata;
    apb_request_strb = strb;
    apb_request = 1'b1;
    // One wait expression for every caller. Verilator inlines this task at each call, and a
    // wait on a local made one trigger per call site, each polled at every time step.
    wait (!apb_request);
    rdata = apb_response_rdata;
    error = apb_response_error;
    cycles = apb_response_cycles;
  endtask

  task automatic apb_write_strb(int word_addr, logic [31:0] wdata, logic [3:0] strb,
                                output bit error);
    logic [31:0] rdata;
    int cycles;
    apb_transfer(1'b1, word_addr * 4, wdata, strb, rdata, error, cycles);
    model_write(MASTER_APB, word_addr, wdata, strb, error);
  endtask

  task automatic apb_write(int word_addr, logic [31:0] wdata, output bit error);
    apb_write_strb(word_addr, wdata, 4'hF, error);
  endtask

  task automatic apb_read(int word_addr, output logic [31:0] rdata, output bit error);
    int cycles;
    apb_transfer(1'b0, word_addr * 4, 32'd0, 4'h0, rdata, error, cycles);
    model_read(MASTER_APB, word_addr, rdata, error);
  endtask

  // apb4 protocol at the ports
  default clocking apb_clock @(posedge pclk);
  endclocking

  // reset values are checked from the edge after the first one in reset, as in tb_monitor.svh
  bit apb_reset_acted = 1'b0;

  always @(posedge pclk) if (presetn === 1'b0) apb_reset_acted <= 1'b1;

  assert_setup_then_access :
  assert property (disable iff (!presetn) psel && !penable |=> psel && penable)
  else fail("apb setup phase not followed by access phase");

  assert_request_stable :
  assert property (disable iff (!presetn) psel && penable && !pready |=>
      psel && penable && $stable(paddr) && $stable(pwrite) && $stable(pwdata) && $stable(pstrb))
  else fail("apb request changed while waiting");

  assert_ready_in_access :
  assert property (disable iff (!presetn) pready |-> psel && penable)
  else fail("pready outside an access phase");

  assert_error_with_ready :
  assert property (disable iff (!presetn) pslverr |-> pready)
  else fail("pslverr without pready");

  assert_read_data_quiet :
  assert property (disable iff (!presetn) !(pready && !pwrite && !pslverr) |-> prdata == '0)
  else fail("prdata not 0 outside a successful read");

  assert_outputs_known :
  assert property (disable iff (!presetn) !$isunknown({pready, pslverr, irq}))
  else fail("apb outputs unknown");

  assert_reset_values :
  assert property (apb_reset_acted && !presetn |-> !pready && !pslverr && !irq && prdata == '0)
  else fail("apb outputs not at reset values");
