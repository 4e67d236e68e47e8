module clb_bsr
  import clb_pkg::*;
#(
    parameter int unsigned NUM_LANES = 16,
    parameter int unsigned NUM_IO    = 32
) (
    input  logic                         tck,
    input  logic                         trst_n,
    input  logic                         tdi,
    input  instruction_e                 instruction,
    input  tap_state_e                   tap_state,
    input  pin_control_t                 pin_control,
    output logic                         bsr_tdo,
    input  logic                         lbist_safe,
    input  logic         [   NUM_IO-1:0] core_out,
    input  logic         [   NUM_IO-1:0] core_oe,
    output logic         [   NUM_IO-1:0] core_in,
    output logic         [   NUM_IO-1:0] pad_out,
    output logic         [   NUM_IO-1:0] pad_oe,
    input  logic         [   NUM_IO-1:0] pad_in,
    output logic         [NUM_LANES-1:0] lane_tx_test_en,
    output logic         [NUM_LANES-1:0] lane_tx_test_data,
    output logic                         lane_tx_hiz,
    input  logic         [NUM_LANES-1:0] lane_rx_test_p,
    input  logic         [NUM_LANES-1:0] lane_rx_test_n,
    output logic                         lane_ac_mode,
    output logic                         lane_rx_init
);

  localparam int unsigned CELLS_PER_PIN = 3;
  localparam int unsigned CELLS_PER_LANE = 3;
  localparam int unsigned LANE_BASE = CELLS_PER_PIN * NUM_IO;
  localparam int unsigned NUM_CELLS = LANE_BASE + CELLS_PER_LANE * NUM_LANES;

  // register selection
  logic selected;

  assign selected = instruction inside {IR_EXTEST, IR_SAMPLE, IR_PRELOAD, IR_EXTEST_PULSE,
                                        IR_EXTEST_TRAIN};

  // register strobes
  logic capture;
  logic shift;
  logic update;

  assign capture = selected && tap_state == TAP_CAPTURE_DR;
  assign shift   = selected && tap_state == TAP_SHIFT_DR;
  assign update  = selected && tap_state == TAP_UPDATE_DR;

  // ac pulse and train, on falling edges in run-test/idle
  logic invert;

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      invert <= 1'b0;
    end else if (tap_state != TAP_RUN_TEST_IDLE) begin
      invert <= 1'b0;
    end else if (instruction == IR_EXTEST_TRAIN) begin
      invert <= !invert;
    end else begin
      invert <= instruction == IR_EXTEST_PULSE;
    end
  end

  // test receivers
  assign lane_ac_mode = pin_control.ac_mode;
  assign lane_rx_init = pin_control.ac_mode && pin_control.update_window;

  // serial path, cell 0 nearest tdo
  logic [NUM_CELLS:0] chain;

  assign chain[NUM_CELLS] = tdi;
  assign bsr_tdo = chain[0];

  // digital pin cells
  logic [NUM_IO-1:0] in_update;
  logic [NUM_IO-1:0] out_update;
  logic [NUM_IO-1:0] oe_update;

  for (genvar i = 0; i < NUM_IO; i++) begin : g_pin
    clb_bsr_dc_cell u_input_cell (
        .tck        (tck),
        .trst_n     (trst_n),
        .capture    (capture),
        .shift      (shift),
        .update     (update),
        .serial_in  (chain[CELLS_PER_PIN*i+1]),
        .parallel_in(pad_in[i]),
        .serial_out (chain[CELLS_PER_PIN*i]),
        .update_out (in_update[i])
    );

    clb_bsr_dc_cell u_output_cell (
        .tck        (tck),
        .trst_n     (trst_n),
        .capture    (capture),
        .shift      (shift),
        .update     (update),
        .serial_in  (chain[CELLS_PER_PIN*i+2]),
        .parallel_in(core_out[i]),
        .serial_out (chain[CELLS_PER_PIN*i+1]),
        .update_out (out_update[i])
    );

    clb_bsr_dc_cell u_control_cell (
        .tck        (tck),
        .trst_n     (trst_n),
        .capture    (capture),
        .shift      (shift),
        .update     (update),
        .serial_in  (chain[CELLS_PER_PIN*i+3]),
        .parallel_in(core_oe[i]),
        .serial_out (chain[CELLS_PER_PIN*i+2]),
        .update_out (oe_update[i])
    );
  end

  // lane cells
  logic lane_drive;

  assign lane_drive = pin_control.isolate && pin_control.drive;

  for (genvar l = 0; l < NUM_LANES; l++) begin : g_lane
    clb_bsr_ac_driver_cell u_driver_cell (
        .tck       (tck),
        .trst_n    (trst_n),
        .capture   (capture),
        .shift     (shift),
        .update    (update),
        .serial_in (chain[LANE_BASE+CELLS_PER_LANE*l+1]),
        .serial_out(chain[LANE_BASE+CELLS_PER_LANE*l]),
        .drive     (lane_drive),
        .invert    (invert),
        .test_en   (lane_tx_test_en[l]),
        .test_data (lane_tx_test_data[l])
    );

    clb_bsr_ac_observe_cell u_observe_p_cell (
        .tck       (tck),
        .trst_n    (trst_n),
        .capture   (capture),
        .shift     (shift),
        .serial_in (chain[LANE_BASE+CELLS_PER_LANE*l+2]),
        .receiver  (lane_rx_test_p[l]),
        .serial_out(chain[LANE_BASE+CELLS_PER_LANE*l+1])
    );

    clb_bsr_ac_observe_cell u_observe_n_cell (
        .tck       (tck),
        .trst_n    (trst_n),
        .capture   (capture),
        .shift     (shift),
        .serial_in (chain[LANE_BASE+CELLS_PER_LANE*l+3]),
        .receiver  (lane_rx_test_n[l]),
        .serial_out(chain[LANE_BASE+CELLS_PER_LANE*l+2])
    );
  end

  // pins
  // Every select is one flop. The tap never changes isolate and drive at the same edge, and the
  // update stages change only in Update-DR, so no pin passes through a wrong value. The lbist
  // safe state acts without tck because a power-on run can start with the tap held in reset.
  assign pad_out = pin_control.isolate ? out_update : core_out;
  assign pad_oe = pin_control.isolate ? oe_update & {NUM_IO{pin_control.drive}} :
      core_oe & {NUM_IO{!lbist_safe}};
  assign lane_tx_hiz = pin_control.isolate ? !pin_control.drive : lbist_safe;
  assign core_in = (pin_control.isolate ? in_update : pad_in) & {NUM_IO{!lbist_safe}};

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !trst_n;

  // pin controls against the instruction in effect
  logic ac_test;
  logic drive_pins;
  logic isolate;

  assign ac_test = instruction inside {IR_EXTEST_PULSE, IR_EXTEST_TRAIN};
  assign drive_pins = ac_test || instruction inside {IR_EXTEST, IR_CLAMP};
  assign isolate = drive_pins || instruction == IR_HIGHZ;

  property p_controls_follow_instruction;
    @(posedge tck) disable iff (in_reset)
      pin_control.isolate == isolate && pin_control.ac_mode == ac_test &&
      (!isolate || pin_control.drive == drive_pins);
  endproperty
  assert property (p_controls_follow_instruction)
  else $error("pin controls differ from the instruction");

  // pulse and train timing
  property p_pulse_in_idle;
    @(posedge tck) disable iff (in_reset)
      instruction == IR_EXTEST_PULSE && tap_state == TAP_RUN_TEST_IDLE
      |-> invert;
  endproperty
  assert property (p_pulse_in_idle)
  else $error("pulse not inverted in Run-Test/Idle");

  property p_no_invert_outside_idle;
    @(posedge tck) disable iff (in_reset) tap_state != TAP_RUN_TEST_IDLE || !ac_test |-> !invert;
  endproperty
  assert property (p_no_invert_outside_idle)
  else $error("lane test data inverted outside an ac test in Run-Test/Idle");

  property p_train_toggles;
    @(posedge tck) disable iff (in_reset)
      instruction == IR_EXTEST_TRAIN && tap_state == TAP_RUN_TEST_IDLE
      && $past(
        tap_state
    ) == TAP_RUN_TEST_IDLE |-> lane_tx_test_data != $past(
        lane_tx_test_data
    );
  endproperty
  assert property (p_train_toggles)
  else $error("train did not toggle");

  property p_train_first_edge;
    @(posedge tck) disable iff (in_reset)
      instruction == IR_EXTEST_TRAIN && tap_state == TAP_RUN_TEST_IDLE
      && $past(
        tap_state
    ) != TAP_RUN_TEST_IDLE |-> invert;
  endproperty
  assert property (p_train_first_edge)
  else $error("train did not start inverted");

  // receiver initialization
  property p_init_window;
    @(posedge tck) disable iff (in_reset)
      lane_rx_init |-> lane_ac_mode && tap_state inside {TAP_UPDATE_DR, TAP_UPDATE_IR};
  endproperty
  assert property (p_init_window)
  else $error("lane_rx_init outside Update-DR or Update-IR");

  // lbist safe state
  property p_safe_pins;
    @(posedge tck) lbist_safe && !pin_control.isolate |-> pad_oe == '0 && lane_tx_hiz;
  endproperty
  assert property (p_safe_pins)
  else $error("pins not safe during lbist");

  property p_safe_core;
    @(posedge tck) lbist_safe |-> core_in == '0;
  endproperty
  assert property (p_safe_core)
  else $error("pin values reach the core during lbist");
`endif

endmodule
