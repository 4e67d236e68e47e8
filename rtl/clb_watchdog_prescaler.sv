module clb_watchdog_prescaler #(
    parameter int unsigned TICK_CYCLES = clb_pkg::CLOCK_WATCHDOG_TICK_CYCLES
) (
    input  logic clk,
    input  logic rst_n,
    output logic tick
);

  localparam int unsigned COUNT_WIDTH = $clog2(TICK_CYCLES);

  logic [COUNT_WIDTH-1:0] count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else begin
      count <= count + 1'b1;
    end
  end

  assign tick = count == '1;

`ifndef SYNTHESIS
  initial begin
    if (TICK_CYCLES < 2 || (1 << COUNT_WIDTH) != TICK_CYCLES) begin
      $fatal(1, "clb_watchdog_prescaler needs a power of two of at least 2 cycles");
    end
  end
`endif

endmodule
