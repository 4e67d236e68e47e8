  // tap state diagram of IEEE Std 1149.1, kept apart from the design's encoding
  typedef enum int {
    TAP_RESET,
    TAP_IDLE,
    TAP_SELECT_DR,
    TAP_CAPTURE_DR,
    TAP_SHIFT_DR,
    TAP_EXIT1_DR,
    TAP_PAUSE_DR,
    TAP_EXIT2_DR,
    TAP_UPDATE_DR,
    TAP_SELECT_IR,
    TAP_CAPTURE_IR,
    TAP_SHIFT_IR,
    TAP_EXIT1_IR,
    TAP_PAUSE_IR,
    TAP_EXIT2_IR,
    TAP_UPDATE_IR
  } tap_state_t;

  localparam int TAP_STATES = 16;

  // next state for tms 0 and tms 1
  localparam tap_state_t TAP_NEXT[TAP_STATES][2] = '{
      '{TAP_IDLE, TAP_RESET},
      '{TAP_IDLE, TAP_SELECT_DR},
      '{TAP_CAPTURE_DR, TAP_SELECT_IR},
      '{TAP_SHIFT_DR, TAP_EXIT1_DR},
      '{TAP_SHIFT_DR, TAP_EXIT1_DR},
      '{TAP_PAUSE_DR, TAP_UPDATE_DR},
      '{TAP_PAUSE_DR, TAP_EXIT2_DR},
      '{TAP_SHIFT_DR, TAP_UPDATE_DR},
      '{TAP_IDLE, TAP_SELECT_DR},
      '{TAP_CAPTURE_IR, TAP_RESET},
      '{TAP_SHIFT_IR, TAP_EXIT1_IR},
      '{TAP_SHIFT_IR, TAP_EXIT1_IR},
      '{TAP_PAUSE_IR, TAP_UPDATE_IR},
      '{TAP_PAUSE_IR, TAP_EXIT2_IR},
      '{TAP_SHIFT_IR, TAP_UPDATE_IR},
      '{TAP_IDLE, TAP_SELECT_DR}
  };

  tap_state_t tap_state = TAP_RESET;
  logic [IR_WIDTH-1:0] tap_ir = IR_IDCODE;
  logic [IR_WIDTH-1:0] tap_ir_shift = IR_CAPTURE_VALUE;
  int tap_updates_dr = 0;
  bit [DR_WINDOW-1:0] tap_dr_shift = '0;
  int tap_dr_count = 0;
  time last_tck_rise = -1;
  time last_tck_fall = -1;
  int tap_idle_cycles = 4;
  int scan_en_rises = 0;
  int scan_en_falls = 0;

  function automatic bit tap_shifting(tap_state_t state);
    return state == TAP_SHIFT_DR || state == TAP_SHIFT_IR;
  endfunction

  // one tck cycle: tms and tdi change after the falling edge, tdo is sampled before the rising edge
  task automatic tap_step(bit tms_value, bit tdi_value, output logic tdo_value);
    tms = tms_value;
    tdi = tdi_value;
    #(tck_half);
    tdo_value = tdo;
    last_tck_rise = $time;
    tck = 1'b1;
    if (trst_n) begin
      if (tap_state == TAP_SHIFT_IR) tap_ir_shift = {tdi_value, tap_ir_shift[IR_WIDTH-1:1]};
      if (tap_state == TAP_SHIFT_DR) begin
        tap_dr_shift = {tdi_value, tap_dr_shift[DR_WINDOW-1:1]};
        tap_dr_count++;
      end
      tap_state = TAP_NEXT[tap_state][tms_value];
      case (tap_state)
        TAP_RESET: tap_ir = IR_IDCODE;
        TAP_CAPTURE_IR: tap_ir_shift = IR_CAPTURE_VALUE;
        TAP_CAPTURE_DR: tap_dr_count = 0;
        TAP_UPDATE_IR: tap_ir = tap_ir_shift;
        TAP_UPDATE_DR: tap_updates_dr++;
        default: ;
      endcase
    end
    #(tck_half);
    last_tck_fall = $time;
    tck = 1'b0;

    // the pins change on this falling edge
    if (trst_n) begin
      case (tap_state)
        TAP_RESET, TAP_UPDATE_IR: clb_model_pins_instruction(int'(tap_ir));
        TAP_UPDATE_DR: clb_model_pins_update_dr(tap_dr_shift, tap_dr_count);
        default: ;
      endcase
    end
  endtask

  task automatic tap_move(bit tms_value);
    logic unused;
    tap_step(tms_value, 1'b0, unused);
  endtask

  task automatic tap_reset_by_tms();
    repeat (5) tap_move(1'b1);
    check(tap_state == TAP_RESET, "tap table did not reach Test-Logic-Reset");
  endtask

  task automatic tap_goto_idle();
    if (tap_state == TAP_RESET) tap_move(1'b0);
    while (tap_state != TAP_IDLE) begin
      case (tap_state)
        TAP_SHIFT_DR, TAP_SHIFT_IR, TAP_PAUSE_DR, TAP_PAUSE_IR, TAP_EXIT2_DR, TAP_EXIT2_IR,
            TAP_EXIT1_DR, TAP_EXIT1_IR, TAP_CAPTURE_DR, TAP_CAPTURE_IR:
        tap_move(1'b1);
        default: tap_move(1'b0);
      endcase
    end
  endtask

  task automatic tap_idle(int cycles);
    tap_goto_idle();
    repeat (cycles) tap_move(1'b0);
  endtask

  // shift from Run-Test/Idle and back, least significant bit first
  task automatic tap_scan(bit instruction, int width, logic [63:0] data_in,
                          output logic [63:0] data_out);
    logic bit_out;
    tap_goto_idle();
    tap_move(1'b1);
    if (instruction) tap_move(1'b1);
    tap_move(1'b0);
    tap_move(1'b0);
    data_out = '0;
    for (int i = 0; i < width; i++) begin
      tap_step(i == width - 1, data_in[i], bit_out);
      data_out[i] = bit_out;
    end
    tap_move(1'b1);
    tap_move(1'b0);
  endtask

  task automatic tap_load_ir(logic [IR_WIDTH-1:0] instruction, output logic [IR_WIDTH-1:0] captured);
    logic [63:0] data_out;
    tap_scan(1'b1, IR_WIDTH, 64'(instruction), data_out);
    captured = data_out[IR_WIDTH-1:0];
  endtask

  task automatic tap_set_ir(logic [IR_WIDTH-1:0] instruction);
    logic [IR_WIDTH-1:0] captured;
    if (tap_ir != instruction || tap_state == TAP_RESET) begin
      tap_load_ir(instruction, captured);
      check(captured == IR_CAPTURE_VALUE,
            $sformatf("IR captured %b, expected %b", captured, IR_CAPTURE_VALUE));
    end
  endtask

  // Run-Test/Idle time that covers 4 tck plus 6 bist_clk periods with margin
  function automatic int tap_access_idle();
    return tap_idle_cycles + (12 * bist_half + 2 * tck_half - 1) / (2 * tck_half) + 1;
  endfunction

  // One register access through the REG_ACCESS DR. The first scan starts it, the second captures
  // its result and starts a read of ID, which has no side effect.
  task automatic tap_access_serve(bit write, int word_addr, logic [31:0] wdata,
                                  output logic [31:0] rdata, output logic [1:0] status);
    logic [63:0] data_in;
    logic [63:0] data_out;
    tap_set_ir(IR_REG_ACCESS);
    data_in = {21'd0, write, WORD_ADDR_WIDTH'(word_addr), wdata};
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, data_in, data_out);
    tap_idle(tap_access_idle());
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    rdata = data_out[31:0];
    status = data_out[33:32];
  endtask

  // Every access runs in one server process. Verilator inlines tasks at each call, and the scan
  // code inlined at every register access made the build take many minutes.
  bit tap_request = 1'b0;
  bit tap_request_write;
  int tap_request_addr;
  logic [31:0] tap_request_wdata;
  logic [31:0] tap_response_rdata;
  logic [1:0] tap_response_status;

  initial begin
    forever begin
      wait (tap_request);
      tap_access_serve(tap_request_write, tap_request_addr, tap_request_wdata, tap_response_rdata,
                       tap_response_status);
      tap_request = 1'b0;
    end
  end

  task automatic tap_access_raw(bit write, int word_addr, logic [31:0] wdata,
                                output logic [31:0] rdata, output logic [1:0] status);
    if (tap_request) $fatal(1, "two processes share the tap master");
    tap_request_write = write;
    tap_request_addr = word_addr;
    tap_request_wdata = wdata;
    tap_request = 1'b1;
    // One wait expression for every caller. Verilator inlines this task at each call, and a
    // wait on a local made one trigger per call site, each polled at every time step.
    wait (!tap_request);
    rdata = tap_response_rdata;
    status = tap_response_status;
  endtask

  task automatic tap_write(int word_addr, logic [31:0] wdata, output bit error);
    logic [31:0] rdata;
    logic [1:0] status;
    tap_access_raw(1'b1, word_addr, wdata, rdata, status);
    check(status == ACCESS_OK || status == ACCESS_ERROR,
          $sformatf("tap write %0h status %0d", word_addr, status));
    error = status != ACCESS_OK;
    model_write(MASTER_TAP, word_addr, wdata, 4'hF, error);
  endtask

  task automatic tap_read(int word_addr, output logic [31:0] rdata, output bit error);
    logic [1:0] status;
    tap_access_raw(1'b0, word_addr, 32'd0, rdata, status);
    check(status == ACCESS_OK || status == ACCESS_ERROR,
          $sformatf("tap read %0h status %0d", word_addr, status));
    error = status != ACCESS_OK;
    model_read(MASTER_TAP, word_addr, rdata, error);
  endtask

  // tdo and tdo_oe
  always @(tdo) begin
    if (trst_n === 1'b1 && $time != last_tck_fall && $time != 0)
      fail($sformatf("tdo changed at %0t, not on a tck falling edge", $time));
  end

  always @(negedge tck) begin
    #1;
    if (trst_n === 1'b1) begin
      check(tdo_oe === tap_shifting(tap_state),
            $sformatf("tdo_oe %b in tap state %s", tdo_oe, tap_state.name()));
      if (!tap_shifting(tap_state))
        check(tdo === 1'b0, $sformatf("tdo %b outside the shift states, in %s", tdo,
                                      tap_state.name()));
    end
  end

  always @(negedge trst_n) begin
    tap_state = TAP_RESET;
    tap_ir = IR_IDCODE;
    clb_model_pins_trst();
  end

  // shortest tms sequence between two states of the table
  function automatic void tap_path(tap_state_t from, tap_state_t to, output bit path[$]);
    tap_state_t previous[TAP_STATES];
    bit previous_tms[TAP_STATES];
    bit seen[TAP_STATES];
    tap_state_t frontier[$];
    path = {};
    foreach (seen[s]) seen[s] = 1'b0;
    seen[from] = 1'b1;
    frontier.push_back(from);
    while (frontier.size() > 0) begin
      tap_state_t state = frontier.pop_front();
      for (int t = 0; t < 2; t++) begin
        tap_state_t next = TAP_NEXT[state][t];
        if (!seen[next]) begin
          seen[next] = 1'b1;
          previous[next] = state;
          previous_tms[next] = t[0];
          frontier.push_back(next);
        end
      end
    end
    for (tap_state_t state = to; state != from; state = previous[state])
      path.push_front(previous_tms[state]);
  endfunction

  task automatic tap_walk(tap_state_t to, bit tdi_value);
    bit path[$];
    logic unused;
    tap_path(tap_state, to, path);
    foreach (path[i]) tap_step(path[i], tdi_value, unused);
  endtask

  // A register access whose Update-DR waits in Pause-DR until cut_scan_en has changed to the
  // given level, so that the access is served in a chosen phase of a run.
  task automatic tap_access_when(bit write, int word_addr, logic [31:0] wdata, bit scan_enable,
                                 output logic [31:0] rdata, output logic [1:0] status);
    logic [63:0] data_in;
    logic [63:0] data_out;
    logic bit_out;
    int edges;
    tap_set_ir(IR_REG_ACCESS);
    data_in = {21'd0, write, WORD_ADDR_WIDTH'(word_addr), wdata};
    tap_walk(TAP_SHIFT_DR, 1'b0);
    for (int i = 0; i < REG_ACCESS_DR_WIDTH; i++)
      tap_step(i == REG_ACCESS_DR_WIDTH - 1, data_in[i], bit_out);
    tap_move(1'b0);
    edges = scan_enable ? scan_en_rises : scan_en_falls;
    while ((scan_enable ? scan_en_rises : scan_en_falls) == edges) tap_move(1'b0);
    tap_move(1'b1);
    tap_move(1'b1);
    tap_idle(tap_access_idle());
    tap_scan(1'b0, REG_ACCESS_DR_WIDTH, 64'(ADDR_ID) << DATA_WIDTH, data_out);
    tap_idle(tap_access_idle());
    rdata = data_out[31:0];
    status = data_out[33:32];
  endtask
