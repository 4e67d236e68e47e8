module clb_sync #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic [STAGES-1:0][WIDTH-1:0] stage;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage <= {STAGES{RESET_VALUE}};
    end else begin
      stage <= {stage[STAGES-2:0], d};
    end
  end

`ifndef SYNTHESIS
  // random crossing latency
  // Each bit switches between its last stage and its extra flop only while
  // both stages hold the same value, so every transition of a bit is delayed
  // by 0 or 1 cycle and none is dropped, reordered or glitched.
  logic             random_delay;
  logic [WIDTH-1:0] extra;
  logic [WIDTH-1:0] use_extra;

  initial random_delay = $test$plusargs("clb_sync_random");

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra     <= RESET_VALUE;
      use_extra <= '0;
    end else begin
      extra <= stage[STAGES-1];
      for (int i = 0; i < WIDTH; i++) begin
        if (random_delay && stage[STAGES-1][i] == stage[STAGES-2][i]) begin
          use_extra[i] <= 1'($urandom);
        end
      end
    end
  end

  assign q = (use_extra & extra) | (~use_extra & stage[STAGES-1]);

  initial begin
    if (STAGES < 2) $fatal(1, "clb_sync needs at least two stages");
  end
`elsif FORMAL
  // free crossing latency
  // The same rule as in simulation, with the choice of each bit left to the
  // solver.
  (* anyseq *)logic [WIDTH-1:0] extra_choice;
  logic [WIDTH-1:0] extra;
  logic [WIDTH-1:0] use_extra;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      extra     <= RESET_VALUE;
      use_extra <= '0;
    end else begin
      extra <= stage[STAGES-1];
      for (int i = 0; i < WIDTH; i++) begin
        if (stage[STAGES-1][i] == stage[STAGES-2][i]) begin
          use_extra[i] <= extra_choice[i];
        end
      end
    end
  end

  assign q = (use_extra & extra) | (~use_extra & stage[STAGES-1]);
`else
  assign q = stage[STAGES-1];
`endif

endmodule
