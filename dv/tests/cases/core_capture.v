module core_capture #(
    parameter NUM_CHAINS  = 8,
    parameter NUM_DOMAINS = 4,
    parameter NUM_IO      = 8,
    parameter LENGTH      = 4
) (
    input  [NUM_CHAINS*LENGTH-1:0] state,
    input  [NUM_IO-1:0]            core_in,
    input  [NUM_DOMAINS-1:0]       capture,
    output [NUM_CHAINS*LENGTH-1:0] next
);

  genvar chain, bit_index;
  generate
    for (chain = 0; chain < NUM_CHAINS; chain = chain + 1) begin : g_chain
      for (bit_index = 0; bit_index < LENGTH; bit_index = bit_index + 1) begin : g_bit
        wire current = state[chain*LENGTH+bit_index];
        wire follower = state[chain*LENGTH+(bit_index+1)%LENGTH];
        wire neighbour = state[((chain+1)%NUM_CHAINS)*LENGTH+bit_index];
        wire pin = (bit_index == (chain / NUM_IO) % LENGTH) ? core_in[chain%NUM_IO] : 1'b0;
        wire captured = current ^ (follower & ~neighbour) ^ pin;
        assign next[chain*LENGTH+bit_index] = capture[chain%NUM_DOMAINS] ? captured : current;
      end
    end
  endgenerate

endmodule
