  // pin control timing
  // Every change of a boundary output must fall on one of the events that the pin control timing
  // table allows for it. A change is judged 1 ps later, once every event of its time step is seen.
  localparam int PIN_STEPS = 300;

  time pin_fall_update_ir = -1;
  time pin_fall_update_dr = -1;
  time pin_fall_reset = -1;
  time pin_rise_update = -1;
  time pin_bist_rise = -1;
  time pin_core_out_change = -1;
  time pin_core_oe_change = -1;
  time pin_pad_in_change = -1;
  time pin_trst_fall = -1;
  bit pin_monitor_on = 1'b0;
  int pin_changes = 0;
  tap_state_e pin_low_state = TAP_TEST_LOGIC_RESET;

  always @(negedge trst_n) begin
    pin_trst_fall = $time;
    pin_low_state = TAP_TEST_LOGIC_RESET;
    pin_monitor_on = 1'b1;
  end

  always @(negedge tck) begin
    pin_low_state = tb_state;
    case (tb_state)
      TAP_UPDATE_IR: pin_fall_update_ir = $time;
      TAP_UPDATE_DR: pin_fall_update_dr = $time;
      TAP_TEST_LOGIC_RESET: pin_fall_reset = $time;
      default: ;
    endcase
  end

  always @(posedge tck) begin
    if (tb_state inside {TAP_UPDATE_DR, TAP_UPDATE_IR} ||
        pin_low_state inside {TAP_UPDATE_DR, TAP_UPDATE_IR})
      pin_rise_update = $time;
  end

  always @(posedge bist_clk) pin_bist_rise = $time;
  // Without the delay Verilator ran these once at time 0 and never again.
  always @(core_out) #0 pin_core_out_change = $time;
  always @(core_oe) #0 pin_core_oe_change = $time;
  always @(pad_in) #0 pin_pad_in_change = $time;

  function automatic bit pin_instruction_edge(time at);
    return at == pin_fall_update_ir || at == pin_fall_reset;
  endfunction

  typedef enum int {
    PIN_PAD_OUT,
    PIN_PAD_OE,
    PIN_CORE_IN,
    PIN_TX_HIZ,
    PIN_TX_TEST_EN,
    PIN_AC_MODE,
    PIN_RX_INIT
  } pin_output_e;

  function automatic bit pin_change_allowed(pin_output_e output_name, time at,
                                            logic [IR_WIDTH-1:0] instruction);
    bit isolating = instruction inside {
        IR_EXTEST, IR_EXTEST_PULSE, IR_EXTEST_TRAIN, IR_CLAMP, IR_HIGHZ};
    bit extest_or_clamp = instruction inside {IR_EXTEST, IR_EXTEST_PULSE, IR_EXTEST_TRAIN, IR_CLAMP};
    case (output_name)
      PIN_PAD_OUT:
      return pin_instruction_edge(at) || (isolating && at == pin_fall_update_dr) ||
          (!isolating && at == pin_core_out_change);
      PIN_PAD_OE:
      return pin_instruction_edge(at) || (extest_or_clamp && at == pin_fall_update_dr) ||
          (!isolating && (at == pin_core_oe_change || at == pin_bist_rise));
      PIN_CORE_IN:
      return pin_instruction_edge(at) || at == pin_bist_rise ||
          (isolating && at == pin_fall_update_dr) || (!isolating && at == pin_pad_in_change);
      PIN_TX_HIZ: return pin_instruction_edge(at) || (!isolating && at == pin_bist_rise);
      PIN_TX_TEST_EN, PIN_AC_MODE: return pin_instruction_edge(at);
      default: return at == pin_rise_update || at == pin_fall_update_ir;
    endcase
  endfunction

  // trst_n clears the controls at once, in no defined order, and its release changes nothing
  // The instruction is taken at the change, before an Update-IR edge of the same time step.
  task automatic pin_judge(pin_output_e output_name, time at);
    logic [IR_WIDTH-1:0] instruction = tb_instruction;
    bit in_reset = trst_n !== 1'b1;
    #1;
    if (!pin_monitor_on || at == pin_trst_fall || in_reset) return;
    pin_changes++;
    if (!pin_change_allowed(output_name, at, instruction)) begin
      fail_check($sformatf(
                 "%s changed at %0t ps in %s with instruction %05b, at no edge allowed (last tck fall in Update-IR %0t, rise at an update state %0t)",
                 output_name.name(), at, tb_state.name(), instruction, pin_fall_update_ir,
                 pin_rise_update));
    end
  endtask

  always @(pad_out) pin_judge(PIN_PAD_OUT, $time);
  always @(pad_oe) pin_judge(PIN_PAD_OE, $time);
  always @(core_in) pin_judge(PIN_CORE_IN, $time);
  always @(lane_tx_hiz) pin_judge(PIN_TX_HIZ, $time);
  always @(lane_tx_test_en) pin_judge(PIN_TX_TEST_EN, $time);
  always @(lane_ac_mode) pin_judge(PIN_AC_MODE, $time);
  always @(lane_rx_init) pin_judge(PIN_RX_INIT, $time);

  // random instructions, tap walks, scans, trst_n pulses and safe state changes
  task automatic pin_walk_to_idle();
    while (tb_state != TAP_RUN_TEST_IDLE) begin
      case (tb_state)
        TAP_TEST_LOGIC_RESET, TAP_UPDATE_DR, TAP_UPDATE_IR, TAP_PAUSE_DR, TAP_PAUSE_IR,
            TAP_CAPTURE_DR, TAP_CAPTURE_IR:
        tms_cycle(tb_state inside {TAP_PAUSE_DR, TAP_PAUSE_IR, TAP_CAPTURE_DR, TAP_CAPTURE_IR});
        TAP_SELECT_DR_SCAN, TAP_SELECT_IR_SCAN: tms_cycle(1'b0);
        default: tms_cycle(1'b1);
      endcase
    end
  endtask

  task automatic test_pin_timing();
    logic [IR_WIDTH-1:0] opcodes[11] = '{
        IR_EXTEST, IR_IDCODE, IR_SAMPLE, IR_PRELOAD, IR_CLAMP, IR_HIGHZ, IR_EXTEST_PULSE,
        IR_EXTEST_TRAIN, IR_REG_ACCESS, IR_BYPASS, 5'b01100
    };
    logic [MAX_SCAN-1:0] data_out;
    logic safe = 1'b0;
    start_tap();
    core_toggle = 1'b1;
    for (int step = 0; step < PIN_STEPS; step++) begin
      case ($urandom_range(0, 9))
        0, 1: load_instruction(opcodes[$urandom_range(0, 10)], $urandom_range(0, 3));

        // a register access scan shifts zeros, which start only a read of word 0
        2, 3: begin
          logic [MAX_SCAN-1:0] data_in = random_vector();
          if (tb_instruction == IR_REG_ACCESS) data_in = '0;
          dr_scan(clb_bsr_model_dr_length(int'(tb_instruction)), data_in, $urandom_range(0, 3),
                  data_out);
        end

        // tdi stays 0 on a walk, so a register access update is a read
        4, 5, 6: begin
          repeat ($urandom_range(1, 12)) tms_cycle(1'($urandom));
          pin_walk_to_idle();
        end
        7: begin
          trst_pulse_begin();
          #($urandom_range(1, 3 * TCK_PERIOD));
          trst_release();
          #(SAMPLE_LEAD);
          idle(1);
        end
        8: begin
          safe = !safe;
          set_ctrl(safe ? 32'h1 << CTRL_TEST_MODE_BIT : 32'h0, safe);
        end
        default: idle($urandom_range(1, 6));
      endcase
    end
    core_toggle = 1'b0;
    if (safe) set_ctrl(32'h0, 1'b0);
    $display("pin timing: %0d output changes judged over %0d steps", pin_changes, PIN_STEPS);
    if (pin_changes < PIN_STEPS) fail_check("too few output changes to judge");
  endtask
