  // mismatch report
  // printed with $display, because Verilator counts every $error among the
  // simulator's failures that the verdict adds
  function automatic void fail_check(string message);
    errors++;
    if (errors <= ERROR_PRINT_LIMIT) begin
      $display("ERROR %s at %0t: %s", test_name, $time, message);
    end
  endfunction

  function automatic void compare_bit(string name, int index, logic seen, int expected);
    if (seen !== logic'(expected[0])) begin
      fail_check($sformatf(
                 "%s[%0d] is %b, expected %0d (tap state %s, instruction %05b)",
                 name,
                 index,
                 seen,
                 expected,
                 tb_state.name(),
                 tb_instruction
                 ));
    end
  endfunction

  // model inputs follow the ports
  function automatic void update_model_inputs();
    for (int pin = 0; pin < NUM_IO; pin++) begin
      clb_bsr_model_set_pin(pin, int'(core_out[pin]), int'(core_oe[pin]), int'(pad_in[pin]));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      clb_bsr_model_set_lane(lane, int'(lane_rx_test_p[lane]), int'(lane_rx_test_n[lane]));
    end
  endfunction

  // every boundary output against the model
  function automatic void check_outputs();
    update_model_inputs();
    for (int pin = 0; pin < NUM_IO; pin++) begin
      compare_bit("pad_out", pin, pad_out[pin], clb_bsr_model_output(BSR_PAD_OUT, pin));
      compare_bit("pad_oe", pin, pad_oe[pin], clb_bsr_model_output(BSR_PAD_OE, pin));
      compare_bit("core_in", pin, core_in[pin], clb_bsr_model_output(BSR_CORE_IN, pin));
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      compare_bit("lane_tx_test_en", lane, lane_tx_test_en[lane], clb_bsr_model_output(
                  BSR_TX_TEST_EN, lane));
      compare_bit("lane_tx_test_data", lane, lane_tx_test_data[lane], clb_bsr_model_output(
                  BSR_TX_TEST_DATA, lane));
    end
    compare_bit("lane_tx_hiz", 0, lane_tx_hiz, clb_bsr_model_output(BSR_TX_HIZ, 0));
    compare_bit("lane_ac_mode", 0, lane_ac_mode, clb_bsr_model_output(BSR_AC_MODE, 0));
    compare_bit("lane_rx_init", 0, lane_rx_init, clb_bsr_model_output(BSR_RX_INIT, 0));
  endfunction

  function automatic void check_tdo();
    int expected_tdo;
    compare_bit("tdo_oe", 0, tdo_oe, clb_bsr_model_tdo_oe());
    if (clb_bsr_model_tdo_oe() != 0) begin
      expected_tdo = clb_bsr_model_tdo();
      if (expected_tdo != BSR_UNKNOWN) compare_bit("tdo", 0, tdo, expected_tdo);
    end
  endfunction

  // the driver's own state against the model's
  function automatic void check_state();
    if (int'(tb_state) != clb_bsr_model_state()) begin
      fail_check($sformatf(
                 "driver state %s, model state %0d", tb_state.name(), clb_bsr_model_state()));
    end
  endfunction
