`timescale 1ps / 1ps

module tb_core #(
    parameter int NUM_CHAINS = 512,
    parameter int NUM_DOMAINS = 8,
    parameter int NUM_IO = 32,
    parameter int MAX_LENGTH = 4096
) (
    input logic [NUM_DOMAINS-1:0] dom_clk,
    input logic cut_scan_en,
    input logic cut_test_mode,
    input logic [NUM_CHAINS-1:0] chain_in,
    output logic [NUM_CHAINS-1:0] chain_out,
    input logic [NUM_IO-1:0] core_in
);

  // Chain c keeps its bits in a ring, position i of the chain stored at (head[c] + i) mod length,
  // so a shift only moves the head.
  int length = 1;
  logic bits[NUM_CHAINS][MAX_LENGTH];
  int head[NUM_CHAINS];
  bit x_source[NUM_CHAINS];
  int shift_count[NUM_DOMAINS];
  int capture_count[NUM_DOMAINS];
  logic captured[MAX_LENGTH];
  logic [NUM_CHAINS-1:0] domain_out[NUM_DOMAINS];

  // each domain drives its own copy, so that no variable has two clocked writers
  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_chain_out
    assign chain_out[c] = domain_out[c%NUM_DOMAINS][c];
  end

  initial begin
    foreach (domain_out[d]) domain_out[d] = 'x;
    foreach (head[c]) begin
      head[c] = 0;
      x_source[c] = 1'b0;
    end
    foreach (shift_count[d]) begin
      shift_count[d]   = 0;
      capture_count[d] = 0;
    end
  end

  function automatic void set_length(int new_length);
    length = new_length;
    foreach (head[c]) head[c] = 0;
  endfunction

  function automatic void set_x_source(int chain, bit is_x);
    x_source[chain] = is_x;
  endfunction

  function automatic int slot(int chain, int position);
    int index = head[chain] + position;
    return index >= length ? index - length : index;
  endfunction

  function automatic logic chain_bit(int chain, int position);
    return bits[chain][slot(chain, position)];
  endfunction

  task automatic shift_domain(int domain);
    for (int c = domain; c < NUM_CHAINS; c += NUM_DOMAINS) begin
      head[c] = head[c] == 0 ? length - 1 : head[c] - 1;
      bits[c][head[c]] = chain_in[c];
      domain_out[domain][c] <= bits[c][slot(c, length-1)];
    end
    shift_count[domain]++;
  endtask

  task automatic capture_domain(int domain);
    for (int c = domain; c < NUM_CHAINS; c += NUM_DOMAINS) begin
      int neighbour = c + 1 == NUM_CHAINS ? 0 : c + 1;
      // Pin c mod NUM_IO enters a different position for each group of NUM_IO chains, so that
      // the chains of one compactor channel do not cancel a pin in one unload cycle.
      int pin_position = (c / NUM_IO) % length;
      for (int i = 0; i < length; i++) begin
        int next = i + 1 == length ? 0 : i + 1;
        captured[i] = chain_bit(c, i) ^ (chain_bit(c, next) & ~chain_bit(neighbour, i));
      end
      captured[pin_position] = captured[pin_position] ^ core_in[c%NUM_IO];
      if (x_source[c]) captured[0] = 1'bx;
      for (int i = 0; i < length; i++) bits[c][slot(c, i)] = captured[i];
      domain_out[domain][c] <= captured[length-1];
    end
    capture_count[domain]++;
  endtask

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    always @(posedge dom_clk[d]) begin
      if (cut_test_mode === 1'b1) begin
        scan_enable_known :
        assert (!$isunknown(cut_scan_en))
        else $error("cut_scan_en unknown at a dom_clk[%0d] edge in test mode", d);
        if (cut_scan_en === 1'b1) shift_domain(d);
        else if (cut_scan_en === 1'b0) capture_domain(d);
      end else begin
        test_mode_known :
        assert (cut_test_mode === 1'b0)
        else $error("cut_test_mode unknown at a dom_clk[%0d] edge", d);
      end
    end
  end

endmodule
