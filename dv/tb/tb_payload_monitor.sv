module tb_payload_monitor
  import clb_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        engine_req,
    input access_req_t engine_payload,
    input logic        engine_flush_ack
);

  // The payload is held from the first edge that samples its request high until the request
  // falls, or after a reset of the requester until the engine's flush acknowledge is sampled.
  // The acknowledge is sampled raw, ahead of the requester's synchronizer, so the window
  // checked never outlasts the one the requester must keep.
  bit          holding = 1'b0;
  bit          reset_seen = 1'b0;
  access_req_t issued;

  always @(negedge rst_n) if (holding) reset_seen = 1'b1;

  always @(posedge clk) begin
    if (!tb.reset_done) begin
      holding = 1'b0;
    end else begin
      if (holding && rst_n !== 1'b1) reset_seen = 1'b1;
      if (holding && engine_payload !== issued) begin
        tb.fail($sformatf("%m: payload %h changed to %h before the %s", issued, engine_payload,
                          reset_seen ? "flush acknowledge" : "request fell"));
        holding = 1'b0;
      end
      if (holding && (reset_seen ? engine_flush_ack === 1'b1 : engine_req !== 1'b1))
        holding = 1'b0;
      if (!holding && engine_req === 1'b1 && rst_n === 1'b1) begin
        issued = engine_payload;
        holding = 1'b1;
        reset_seen = 1'b0;
      end
    end
  end

endmodule

// every requester, on either master's side
bind clb_access_requester tb_payload_monitor u_payload_monitor (
    .clk             (clk),
    .rst_n           (rst_n),
    .engine_req      (engine_req),
    .engine_payload  (engine_payload),
    .engine_flush_ack(engine_flush_ack)
);
