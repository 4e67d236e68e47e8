module clb_apb_port
  import clb_pkg::*;
(
    input  logic                             pclk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    // bits 1:0 select a byte inside the word and are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [APB_ADDR_WIDTH-1:0] paddr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        [    DATA_WIDTH-1:0] pwdata,
    input  logic        [    STRB_WIDTH-1:0] pstrb,
    // protection attributes are ignored, every master may reach every register
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic        [               2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        [    DATA_WIDTH-1:0] prdata,
    output logic                             pready,
    output logic                             pslverr,
    output logic                             irq,
    input  logic                             irq_status,
    input  logic                             bist_rst_n,
    output logic                             engine_req,
    output access_req_t                      engine_payload,
    output logic                             engine_flush_req,
    input  logic                             engine_ack,
    input  logic                             engine_armed,
    input  logic                             engine_flush_ack,
    input  logic                             engine_toggle,
    input  access_rsp_t                      engine_rsp
);

  localparam int unsigned CYCLE_WIDTH = $clog2(APB_TIMEOUT_CYCLES);
  localparam logic [CYCLE_WIDTH-1:0] FIRST_ACCESS_CYCLE = CYCLE_WIDTH'(2);
  localparam logic [CYCLE_WIDTH-1:0] LAST_WAIT_CYCLE = CYCLE_WIDTH'(APB_TIMEOUT_CYCLES - 1);

  // transfer phases
  logic                          setup;
  logic                          begin_transfer;
  logic                          waiting;
  logic        [CYCLE_WIDTH-1:0] cycle;
  logic                          timeout;
  logic                          finish;
  access_req_t                   start_payload;

  // requester
  logic                          pending;
  logic                          engine_in_reset;
  logic                          done;
  // read data comes from the engine's held response, only the error is used
  /* verilator lint_off UNUSEDSIGNAL */
  access_rsp_t                   done_rsp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          abandon;

  assign setup = psel && !penable;

  // A setup phase that fell into the last cycle of reset is taken up in its
  // access phase instead, so that the bus never hangs.
  assign begin_transfer = psel && !waiting && !pready;

  assign timeout = waiting && cycle == LAST_WAIT_CYCLE;
  assign finish = (begin_transfer || waiting) && (done || timeout);
  assign abandon = timeout && !done;

  assign start_payload = '{
          write: pwrite,
          addr: paddr[APB_ADDR_WIDTH-1:2],
          wdata: pwdata,
          wstrb: pwrite ? pstrb : '0
      };

  // the bus holds the transfer stable until PREADY, so no queued copy is kept
  clb_access_requester #(
      .PAYLOAD_HELD(1'b1)
  ) u_requester (
      .clk             (pclk),
      .rst_n           (rst_n),
      .bist_rst_n      (bist_rst_n),
      .start           (begin_transfer),
      .start_payload   (start_payload),
      .abandon         (abandon),
      .pending         (pending),
      .engine_in_reset (engine_in_reset),
      .done            (done),
      .done_rsp        (done_rsp),
      .engine_req      (engine_req),
      .engine_payload  (engine_payload),
      .engine_flush_req(engine_flush_req),
      .engine_ack      (engine_ack),
      .engine_armed    (engine_armed),
      .engine_flush_ack(engine_flush_ack),
      .engine_toggle   (engine_toggle),
      .engine_rsp      (engine_rsp)
  );

  // transfer timer, counting the setup cycle as cycle 1
  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      waiting <= 1'b0;
      cycle   <= '0;
    end else begin
      if (finish) begin
        waiting <= 1'b0;
      end else if (begin_transfer) begin
        waiting <= 1'b1;
      end

      // A setup phase lost to the last cycle of reset has already counted.
      if (begin_transfer) begin
        cycle <= penable ? FIRST_ACCESS_CYCLE + 1'b1 : FIRST_ACCESS_CYCLE;
      end else if (waiting) begin
        cycle <= cycle + 1'b1;
      end
    end
  end

  // response
  // Read data is taken straight from the engine's response register, which
  // stays unchanged until the next request, so only its qualifier is stored.
  logic read_valid;

  always_ff @(posedge pclk or negedge rst_n) begin
    if (!rst_n) begin
      pready     <= 1'b0;
      pslverr    <= 1'b0;
      read_valid <= 1'b0;
    end else begin
      pready     <= finish;
      pslverr    <= finish && (!done || done_rsp.error);
      read_valid <= finish && done && !done_rsp.error && !pwrite;
    end
  end

  assign prdata = read_valid ? engine_rsp.rdata : '0;

  // interrupt
  clb_sync u_irq_sync (
      .clk  (pclk),
      .rst_n(rst_n),
      .d    (irq_status),
      .q    (irq)
  );

`ifndef SYNTHESIS
  logic [APB_ADDR_WIDTH+DATA_WIDTH+STRB_WIDTH+3:0] transfer;
  logic                                            access_wait;

  assign transfer = {pwrite, paddr, pwdata, pstrb, pprot};
  assign access_wait = psel && penable && !pready;

  a_psel_held :
  assert property (@(posedge pclk) disable iff (!rst_n) psel && !(penable && pready) |=> psel)
  else $error("PSEL dropped before the transfer completed");

  a_access_follows_setup :
  assert property (@(posedge pclk) disable iff (!rst_n) psel && !penable |=> penable)
  else $error("PENABLE not raised after the setup phase");

  a_enable_after_setup :
  assert property (@(posedge pclk) disable iff (!rst_n) !penable && !setup |=> !penable)
  else $error("PENABLE raised without a setup phase");

  a_enable_with_select :
  assert property (@(posedge pclk) disable iff (!rst_n) penable |-> psel)
  else $error("PENABLE high without PSEL");

  a_access_stable :
  assert property (@(posedge pclk) disable iff (!rst_n) access_wait |=> $stable(transfer))
  else $error("transfer signals changed during the access phase");

  a_slverr_with_ready :
  assert property (@(posedge pclk) disable iff (!rst_n) pslverr |-> pready)
  else $error("PSLVERR without PREADY");

  a_prdata_idle :
  assert property (@(posedge pclk) disable iff (!rst_n) !pready || pslverr |-> prdata == '0)
  else $error("PRDATA not zero outside a good read");

  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("PREADY outside an access phase");

  a_single_access :
  assert property (@(posedge pclk) disable iff (!rst_n) begin_transfer |-> !pending)
  else $error("transfer begun while an access is still pending");

  a_no_request_in_reset :
  assert property (@(posedge pclk) disable iff (!rst_n) engine_in_reset && !engine_req |=> !engine_req)
  else $error("request raised while the engine reset flag is set");

  a_timeout_ends :
  assert property (@(posedge pclk) disable iff (!rst_n) timeout |=> pready)
  else $error("transfer ran past the timeout");
`endif

endmodule
