  // run tracking, armed by the test just before START
  bit run_armed = 1'b0;
  bit window_open = 1'b0;
  int window_index = 0;
  int run_patterns = 0;
  int run_length = 1;
  logic [31:0] run_pulse_cfg = '0;
  int shift_index = 0;
  bit check_chain_in = 1'b0;
  int func_pulses[NUM_DOMAINS];
  int bist_pulses[NUM_DOMAINS];
  bit dom_from_bist[NUM_DOMAINS];
  int window_errors = 0;

  // transition counts of chain_in between consecutive shifts
  bit measure_toggle = 1'b0;
  int toggle_shifts = 0;
  int toggle_count[NUM_CHAINS];
  logic [NUM_CHAINS-1:0] previous_chain_in;

  function automatic void arm_run(int patterns, int length, logic [31:0] pulse_cfg);
    run_armed = 1'b1;
    window_open = 1'b0;
    window_index = 0;
    run_patterns = patterns;
    run_length = length;
    run_pulse_cfg = pulse_cfg;
    shift_index = 0;
    toggle_shifts = 0;
    foreach (toggle_count[c]) toggle_count[c] = 0;
    foreach (func_pulses[d]) begin
      func_pulses[d] = 0;
      bist_pulses[d] = 0;
    end
  endfunction

  // every dom_clk pulse comes whole from exactly one of its two clocks
  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_dom_clock
    always @(posedge dom_clk[d]) begin
      automatic bit from_bist = $time == last_bist_rise;
      automatic bit from_func = $time == last_func_rise[d];
      if (from_bist == from_func && bist_rst_n === 1'b1 && reset_done)
        fail($sformatf("dom_clk[%0d] rose at %0t from %s", d, $time,
                       from_bist ? "both clocks" : "neither clock"));
      dom_from_bist[d] = from_bist;
      if (run_armed && cut_test_mode === 1'b1) begin
        if (from_bist) bist_pulses[d]++;
        else func_pulses[d]++;
      end
    end

    always @(negedge dom_clk[d]) begin
      if (bist_rst_n === 1'b1 && reset_done) begin
        if (dom_from_bist[d] ? $time != last_bist_fall : $time != last_func_fall[d])
          fail($sformatf("dom_clk[%0d] pulse at %0t shorter or longer than its %s clock", d,
                         $time, dom_from_bist[d] ? "bist" : "func"));
      end
    end
  end

  // capture pulses per domain per window
  function automatic int expected_pulses(int domain);
    if (window_index >= run_patterns) return 0;
    if (((clb_model_capture_domains(window_index) >> domain) & 1) == 0) return 0;
    return 32'(run_pulse_cfg[2*domain+:2]) + 1;
  endfunction

  always @(negedge cut_scan_en) begin
    scan_en_falls++;
    if (run_armed) window_open = 1'b1;
  end

  always @(posedge cut_scan_en) begin
    scan_en_rises++;
    if (run_armed) begin
      if (window_open) begin
        for (int d = 0; d < NUM_DOMAINS; d++) begin
          if (func_pulses[d] != expected_pulses(d)) begin
            window_errors++;
            fail($sformatf("capture %0d: dom_clk[%0d] gave %0d pulses, expected %0d",
                           window_index, d, func_pulses[d], expected_pulses(d)));
          end
        end
        window_index++;
      end
      window_open = 1'b0;
      foreach (func_pulses[d]) func_pulses[d] = 0;
    end
  end

  // chain_in against the model on every shift
  always @(posedge dom_clk[0]) begin
    if (run_armed && cut_test_mode === 1'b1 && cut_scan_en === 1'b1 && $time == last_bist_rise)
    begin
      if (check_chain_in) begin
        bit [511:0] expected;
        clb_model_chain_in(shift_index, expected);
        if (chain_in !== expected[NUM_CHAINS-1:0])
          fail($sformatf("shift %0d: chain_in %0h, model %0h", shift_index, chain_in,
                         expected[NUM_CHAINS-1:0]));
      end
      if (measure_toggle) begin
        if (toggle_shifts > 0)
          for (int c = 0; c < NUM_CHAINS; c++)
            toggle_count[c] += int'(chain_in[c] != previous_chain_in[c]);
        previous_chain_in = chain_in;
        toggle_shifts++;
      end
      shift_index++;
    end
  end

  // pins during a run
  bit check_safe_pins = 1'b0;

  always @(posedge bist_clk) begin
    if (run_armed && cut_test_mode === 1'b1 && cut_scan_en === 1'b1)
      check(core_in === '0, $sformatf("core_in %0h during an LBIST run", core_in));
    if (check_safe_pins) begin
      check(pad_oe === '0, $sformatf("pad_oe %0h during a run with the pins held safe", pad_oe));
      check(lane_tx_hiz === 1'b1, "lane_tx_hiz low during a run with the pins held safe");
    end
  end

  // From a random start state a reset synchronizer can already hold its reset level, so the
  // logic behind it sees no falling edge and is cleared only at its first clock edge in reset.
  // The reset value checks therefore start one edge after that.
  bit engine_reset_acted = 1'b0;

  always @(posedge bist_clk) if (bist_rst_n === 1'b0) engine_reset_acted <= 1'b1;

  // engine outputs
  assert_engine_reset_values :
  assert property (@(posedge bist_clk) engine_reset_acted && !bist_rst_n |->
      !bist_done && !bist_pass && !cut_scan_en && !cut_test_mode && scan_out == '0)
  else fail("engine outputs not at reset values");

  assert_scan_out_quiet :
  assert property (@(posedge bist_clk) disable iff (!bist_rst_n) !scan_out_record |->
      scan_out == '0)
  else fail("scan_out not 0 outside compressed scan");
