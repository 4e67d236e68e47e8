module clb_access_responder
  import clb_pkg::*;
(
    input  logic        clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic        rst_n,
    /* verilator lint_on SYNCASYNCNET */
    input  logic        req,
    input  access_req_t payload,
    input  logic        flush_req,
    output logic        ack,
    output logic        armed,
    output logic        flush_ack,
    output logic        serve_toggle,
    output access_rsp_t rsp,
    output logic        valid,
    output access_req_t valid_payload,
    input  logic        serve,
    input  access_rsp_t serve_rsp
);

  // synchronizers
  // The request synchronizer resets to high, so a request left high across an
  // engine reset is never taken before the requester has dropped it once.
  logic req_sync;
  logic flush_sync;

  clb_sync #(
      .RESET_VALUE(1'b1)
  ) u_req_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (req),
      .q    (req_sync)
  );

  // flush flag
  // Set asynchronously by the flush request, so a request cut short by a
  // reset of the requester is never missed, and cleared here once a flush has
  // cleared the responder. The requester reads the flag as its flush
  // acknowledge, so a low it sees after raising the request always follows a
  // flush that began after that request. For the synchronizer's depth after
  // each clear, flush_sync can still show the flag from before the clear, so
  // neither a further clear nor arming is decided on it.
  localparam int unsigned BLANK_CYCLES = 3;

  logic                              flush_pending;
  logic                              flush_clear;
  logic [$clog2(BLANK_CYCLES+1)-1:0] blank_count;
  logic                              fresh;

  assign fresh = blank_count == '0;
  assign flush_clear = flush_sync && fresh && !armed && !ack;
  assign flush_ack = flush_pending;

  // A reset of the requester raises the flush request and so sets the flag.
  // The engine reset leaves it alone, because a flush asked for while the
  // engine was in reset must still be carried out.
  always_ff @(posedge clk or posedge flush_req) begin
    if (flush_req) begin
      flush_pending <= 1'b1;
    end else if (flush_clear) begin
      flush_pending <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_count <= '0;
    end else if (flush_clear) begin
      blank_count <= ($clog2(BLANK_CYCLES + 1))'(BLANK_CYCLES);
    end else if (!fresh) begin
      blank_count <= blank_count - 1'b1;
    end
  end

  clb_sync u_flush_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (flush_pending),
      .q    (flush_sync)
  );

  // flush, arm and acknowledge
  // After an engine reset the responder arms only once the requester has run
  // a flush, because the requester may still trust an armed state from before
  // the reset until it has seen the reset flag.
  logic flush_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_seen <= 1'b0;
      armed      <= 1'b0;
      ack        <= 1'b0;
    end else if (flush_sync) begin
      flush_seen <= 1'b1;
      armed      <= 1'b0;
      ack        <= 1'b0;
    end else begin
      if (flush_seen && fresh && !req_sync) begin
        armed <= 1'b1;
      end

      if (serve) begin
        ack <= 1'b1;
      end else if (!req_sync) begin
        ack <= 1'b0;
      end
    end
  end

  // response, not reset so that it stays stable under an acknowledge
  always_ff @(posedge clk) begin
    if (serve) begin
      rsp <= serve_rsp;
    end
  end

  // serve toggle
  // Cleared by the flush and not by the engine reset, so after an engine
  // reset the requester can tell whether its last request was served.
  always_ff @(posedge clk) begin
    if (flush_sync) begin
      serve_toggle <= 1'b0;
    end else if (serve) begin
      serve_toggle <= !serve_toggle;
    end
  end

  assign valid         = armed && req_sync && !ack;
  assign valid_payload = payload;

`ifndef SYNTHESIS
  a_serve_only_valid :
  assert property (@(posedge clk) disable iff (!rst_n) serve |-> valid)
  else $error("access served without a valid request");

  a_ack_after_serve :
  assert property (@(posedge clk) disable iff (!rst_n) !ack && !serve |=> !ack)
  else $error("acknowledge raised without a serve");

  a_ack_held :
  assert property (@(posedge clk) disable iff (!rst_n) ack && req_sync && !flush_sync |=> ack)
  else $error("acknowledge dropped while the request is high");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !serve |=> valid || flush_sync || !req_sync)
  else $error("valid request withdrawn while still seen high");

  a_flush_clears :
  assert property (@(posedge clk) disable iff (!rst_n) flush_sync |=> !armed && !ack)
  else $error("flush did not clear the responder");

  a_armed_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) !armed && (flush_sync || !fresh || !flush_seen) |=> !armed)
  else $error("responder armed before the flush closed");
`endif

endmodule
