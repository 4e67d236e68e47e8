module clb_tap
  import clb_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h1C1B_0001
) (
    input  logic         tck,
    input  logic         trst_n,
    input  logic         tms,
    input  logic         tdi,
    output logic         tdo,
    output logic         tdo_oe,
    input  logic         bist_rst_n,
    output instruction_e instruction,
    output tap_state_e   tap_state,
    output pin_control_t pin_control,
    input  logic         bsr_tdo,
    output logic         engine_req,
    output access_req_t  engine_payload,
    output logic         engine_flush_req,
    input  logic         engine_ack,
    input  logic         engine_armed,
    input  logic         engine_flush_ack,
    input  logic         engine_toggle,
    input  access_rsp_t  engine_rsp
);

  localparam int unsigned IDCODE_WIDTH = 32;
  localparam int unsigned DR_WIDTH = REG_ACCESS_DR_WIDTH;
  localparam int unsigned DR_WRITE_BIT = DR_WIDTH - 1;
  localparam int unsigned DR_ADDR_LSB = DATA_WIDTH;

  // controller
  tap_state_e state_q;
  tap_state_e state_d;

  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_d = tms ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_d = tms ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // no release synchronizer: the host holds tms high while trst_n rises, so
  // the first tck edge after release is safe to act on
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      state_q <= TAP_TEST_LOGIC_RESET;
    end else begin
      state_q <= state_d;
    end
  end

  assign tap_state = state_q;

  logic test_logic_reset;
  logic shift_ir;
  logic shift_dr;

  assign test_logic_reset = state_q == TAP_TEST_LOGIC_RESET;
  assign shift_ir = state_q == TAP_SHIFT_IR;
  assign shift_dr = state_q == TAP_SHIFT_DR;

  // instruction register
  logic         [IR_WIDTH-1:0] ir_q;
  instruction_e                ir_decoded;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      ir_q <= IR_CAPTURE_VALUE;
    end else if (state_q == TAP_CAPTURE_IR) begin
      ir_q <= IR_CAPTURE_VALUE;
    end else if (shift_ir) begin
      ir_q <= {tdi, ir_q[IR_WIDTH-1:1]};
    end
  end

  always_comb begin
    unique case (ir_q)
      IR_EXTEST, IR_IDCODE, IR_SAMPLE, IR_PRELOAD, IR_CLAMP, IR_HIGHZ, IR_EXTEST_PULSE,
          IR_EXTEST_TRAIN, IR_REG_ACCESS:
      ir_decoded = instruction_e'(ir_q);
      default: ir_decoded = IR_BYPASS;
    endcase
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      instruction <= IR_IDCODE;
    end else if (test_logic_reset) begin
      instruction <= IR_IDCODE;
    end else if (state_q == TAP_UPDATE_IR) begin
      instruction <= ir_decoded;
    end
  end

  // pin controls
  // Drive is loaded ahead of isolate while the pins are functional and held when they return
  // to it, so that isolate and drive never change at the same edge and no pin select passes
  // through a wrong value.
  logic isolate_next;
  logic drive_next;
  logic ac_mode_next;
  logic isolate_q;
  logic drive_q;
  logic ac_mode_q;
  logic update_window_q;

  assign isolate_next = ir_decoded inside {IR_EXTEST, IR_EXTEST_PULSE, IR_EXTEST_TRAIN, IR_CLAMP,
                                           IR_HIGHZ};
  assign drive_next = ir_decoded inside {IR_EXTEST, IR_EXTEST_PULSE, IR_EXTEST_TRAIN, IR_CLAMP};
  assign ac_mode_next = ir_decoded inside {IR_EXTEST_PULSE, IR_EXTEST_TRAIN};

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      isolate_q <= 1'b0;
      ac_mode_q <= 1'b0;
    end else if (test_logic_reset) begin
      isolate_q <= 1'b0;
      ac_mode_q <= 1'b0;
    end else if (state_q == TAP_UPDATE_IR) begin
      isolate_q <= isolate_next;
      ac_mode_q <= ac_mode_next;
    end
  end

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      drive_q <= 1'b0;
    end else if (!isolate_q) begin
      drive_q <= drive_next;
    end else if (state_q == TAP_UPDATE_IR && isolate_next) begin
      drive_q <= drive_next;
    end
  end

  // The receiver strobe is this window gated by ac_mode. The two change on opposite tck edges,
  // so their AND cannot glitch.
  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      update_window_q <= 1'b0;
    end else begin
      update_window_q <= state_d inside {TAP_UPDATE_DR, TAP_UPDATE_IR};
    end
  end

  assign pin_control.isolate       = isolate_q;
  assign pin_control.drive         = drive_q;
  assign pin_control.ac_mode       = ac_mode_q;
  assign pin_control.update_window = update_window_q;

  logic bsr_selected;
  assign bsr_selected = instruction inside {IR_EXTEST, IR_SAMPLE, IR_PRELOAD, IR_EXTEST_PULSE,
                                            IR_EXTEST_TRAIN};

  // register access status
  logic                            access_start;
  access_req_t                     access_payload;
  logic                            access_pending;
  logic                            access_done;
  access_rsp_t                     access_rsp;
  logic                            engine_in_reset;
  logic                            access_write_q;
  logic                            access_error_q;
  logic                            access_ignored_q;
  logic           [DATA_WIDTH-1:0] read_data_q;
  access_status_e                  access_status;
  logic                            reg_access_update;

  assign reg_access_update = state_q == TAP_UPDATE_DR && instruction == IR_REG_ACCESS;
  assign access_start = reg_access_update && !access_pending;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      access_write_q   <= 1'b0;
      access_error_q   <= 1'b0;
      access_ignored_q <= 1'b0;
      read_data_q      <= '0;
    end else if (test_logic_reset) begin
      access_write_q   <= 1'b0;
      access_error_q   <= 1'b0;
      access_ignored_q <= 1'b0;
      read_data_q      <= '0;
    end else begin
      if (access_start) begin
        access_write_q   <= access_payload.write;
        access_ignored_q <= 1'b0;
      end else if (reg_access_update) begin
        access_ignored_q <= 1'b1;
      end

      if (access_done) begin
        access_error_q <= access_rsp.error;
        read_data_q    <= access_rsp.error || access_write_q ? '0 : access_rsp.rdata;
      end
    end
  end

  always_comb begin
    if (access_ignored_q) begin
      access_status = ACCESS_IGNORED;
    end else if (access_pending) begin
      access_status = ACCESS_PENDING;
    end else if (access_error_q) begin
      access_status = ACCESS_ERROR;
    end else begin
      access_status = ACCESS_OK;
    end
  end

  // data registers share one shift register: bypass uses bit 0, idcode bits 31:0
  logic [DR_WIDTH-1:0] dr_q;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      dr_q <= '0;
    end else if (state_q == TAP_CAPTURE_DR) begin
      unique case (instruction)
        IR_IDCODE:     dr_q <= DR_WIDTH'(IDCODE);
        IR_REG_ACCESS: dr_q <= DR_WIDTH'({access_status, read_data_q});
        default:       dr_q <= '0;
      endcase
    end else if (shift_dr) begin
      unique case (instruction)
        IR_IDCODE:     dr_q[IDCODE_WIDTH-1:0] <= {tdi, dr_q[IDCODE_WIDTH-1:1]};
        IR_REG_ACCESS: dr_q <= {tdi, dr_q[DR_WIDTH-1:1]};
        default:       dr_q[0] <= tdi;
      endcase
    end
  end

  assign access_payload.write = dr_q[DR_WRITE_BIT];
  assign access_payload.addr  = dr_q[DR_ADDR_LSB+:WORD_ADDR_WIDTH];
  assign access_payload.wdata = dr_q[DATA_WIDTH-1:0];
  assign access_payload.wstrb = '1;

  // crossing into the engine
  // Test-Logic-Reset resets the requester as trst_n does, and the requester
  // then flushes its responder in the engine. The flag is a register, so the
  // reset never glitches, and it trails the controller by one tck so that a
  // reset that began without an edge still acts on a clock edge before it is
  // released.
  logic test_logic_reset_q;
  logic requester_rst_n;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      test_logic_reset_q <= 1'b1;
    end else begin
      test_logic_reset_q <= test_logic_reset;
    end
  end

  assign requester_rst_n = trst_n && !test_logic_reset_q;

  clb_access_requester u_requester (
      .clk             (tck),
      .rst_n           (requester_rst_n),
      .bist_rst_n      (bist_rst_n),
      .start           (access_start),
      .start_payload   (access_payload),
      .abandon         (1'b0),
      .pending         (access_pending),
      .engine_in_reset (engine_in_reset),
      .done            (access_done),
      .done_rsp        (access_rsp),
      .engine_req      (engine_req),
      .engine_payload  (engine_payload),
      .engine_flush_req(engine_flush_req),
      .engine_ack      (engine_ack),
      .engine_armed    (engine_armed),
      .engine_flush_ack(engine_flush_ack),
      .engine_toggle   (engine_toggle),
      .engine_rsp      (engine_rsp)
  );

  // the requester already ends an access with an error while the engine is in
  // reset, so its flag is not needed here
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_engine_in_reset;
  assign unused_engine_in_reset = engine_in_reset;
  /* verilator lint_on UNUSEDSIGNAL */

  // tdo on the falling edge
  logic dr_out;
  assign dr_out = bsr_selected ? bsr_tdo : dr_q[0];

  always_ff @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo    <= 1'b0;
      tdo_oe <= 1'b0;
    end else begin
      tdo_oe <= shift_ir || shift_dr;
      if (shift_ir) begin
        tdo <= ir_q[0];
      end else if (shift_dr) begin
        tdo <= dr_out;
      end else begin
        tdo <= 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic in_reset;
  assign in_reset = !trst_n;

  // successor of every state, written independently of the controller
  localparam tap_state_e NEXT_TMS_LOW[16] = '{
      4'h0: TAP_SHIFT_DR,
      4'h1: TAP_PAUSE_DR,
      4'h2: TAP_SHIFT_DR,
      4'h3: TAP_PAUSE_DR,
      4'h4: TAP_CAPTURE_IR,
      4'h5: TAP_RUN_TEST_IDLE,
      4'h6: TAP_SHIFT_DR,
      4'h7: TAP_CAPTURE_DR,
      4'h8: TAP_SHIFT_IR,
      4'h9: TAP_PAUSE_IR,
      4'hA: TAP_SHIFT_IR,
      4'hB: TAP_PAUSE_IR,
      4'hC: TAP_RUN_TEST_IDLE,
      4'hD: TAP_RUN_TEST_IDLE,
      4'hE: TAP_SHIFT_IR,
      4'hF: TAP_RUN_TEST_IDLE
  };
  localparam tap_state_e NEXT_TMS_HIGH[16] = '{
      4'h0: TAP_UPDATE_DR,
      4'h1: TAP_UPDATE_DR,
      4'h2: TAP_EXIT1_DR,
      4'h3: TAP_EXIT2_DR,
      4'h4: TAP_TEST_LOGIC_RESET,
      4'h5: TAP_SELECT_DR_SCAN,
      4'h6: TAP_EXIT1_DR,
      4'h7: TAP_SELECT_IR_SCAN,
      4'h8: TAP_UPDATE_IR,
      4'h9: TAP_UPDATE_IR,
      4'hA: TAP_EXIT1_IR,
      4'hB: TAP_EXIT2_IR,
      4'hC: TAP_SELECT_DR_SCAN,
      4'hD: TAP_SELECT_DR_SCAN,
      4'hE: TAP_EXIT1_IR,
      4'hF: TAP_TEST_LOGIC_RESET
  };

  // A trst_n pulse between two edges must also cancel the check that spans
  // it, which not every simulator does for disable iff.
  logic reset_window;

  always_ff @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      reset_window <= 1'b1;
    end else begin
      reset_window <= 1'b0;
    end
  end

  property p_state_transition;
    @(posedge tck) disable iff (in_reset) 1'b1 |=> reset_window || state_q == ($past(
        tms
    ) ? NEXT_TMS_HIGH[$past(
        state_q
    )] : NEXT_TMS_LOW[$past(
        state_q
    )]);
  endproperty
  assert property (p_state_transition)
  else $error("tap state does not follow tms");

  property p_tdo_oe_in_shift;
    @(posedge tck) disable iff (in_reset) tdo_oe == (shift_ir || shift_dr);
  endproperty
  assert property (p_tdo_oe_in_shift)
  else $error("tdo_oe outside Shift-IR or Shift-DR");

  property p_isolate_alone;
    @(posedge tck) disable iff (in_reset) !reset_window && $changed(
        isolate_q
    ) |-> $stable(
        drive_q
    );
  endproperty
  assert property (p_isolate_alone)
  else $error("isolate and drive changed at the same edge");

  property p_start_when_idle;
    @(posedge tck) disable iff (in_reset) access_start |-> !access_pending;
  endproperty
  assert property (p_start_when_idle)
  else $error("access started while one is pending");
`endif

endmodule
