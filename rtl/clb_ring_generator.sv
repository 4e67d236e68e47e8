module clb_ring_generator
  import clb_pkg::*;
  import clb_ring_table_pkg::*;
#(
    parameter int unsigned NUM_CHANNELS = 8
) (
    input  logic                              clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                              rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // the bundle carries the strobes of every datapath unit
    /* verilator lint_off UNUSEDSIGNAL */
    input  datapath_ctrl_t                    ctrl,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [  RING_WIDTH-1:0] seed,
    input  logic           [NUM_CHANNELS-1:0] channel_data,
    output logic           [  RING_WIDTH-1:0] state
);

  localparam bit SOURCE = 1'b0;
  localparam bit DESTINATION = 1'b1;

  typedef logic [NUM_CHANNELS-1:0][RING_WIDTH-1:0] channel_stages_t;

  // stage masks
  function automatic channel_stages_t channel_stages();
    channel_stages_t stages = '0;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      for (int unsigned tap = 0; tap < 2; tap++) begin
        if (NUM_CHANNELS == LARGE_CHANNELS) begin
          stages[k][LARGE_INJECTORS[k][tap]] = 1'b1;
        end else begin
          stages[k][SMALL_INJECTORS[k][tap]] = 1'b1;
        end
      end
    end
    return stages;
  endfunction

  function automatic logic [RING_WIDTH-1:0] injector_stages(channel_stages_t stages);
    logic [RING_WIDTH-1:0] all_stages = '0;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      if ($countones(stages[k]) != 2 || (all_stages & stages[k]) != '0) begin
        return '0;
      end
      all_stages |= stages[k];
    end
    return all_stages;
  endfunction

  function automatic logic [RING_WIDTH-1:0] feedback_stages(bit end_point);
    logic [RING_WIDTH-1:0] stages = '0;
    for (int unsigned k = 0; k < RING_FEEDBACK_COUNT; k++) begin
      stages[RING_FEEDBACK[k][end_point]] = 1'b1;
    end
    return stages;
  endfunction

  // a connection to the source's successor cancels its own shift
  function automatic bit has_cancelling_feedback();
    for (int unsigned k = 0; k < RING_FEEDBACK_COUNT; k++) begin
      if ((RING_FEEDBACK[k][SOURCE] + 1) % RING_WIDTH == RING_FEEDBACK[k][DESTINATION]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit groups_hold_feedback();
    for (int unsigned g = 0; g < HOLD_GROUPS; g++) begin
      bit found = 1'b0;
      for (int unsigned k = 0; k < RING_FEEDBACK_COUNT; k++) begin
        if (RING_FEEDBACK[k][DESTINATION] / GROUP_WIDTH == g &&
            RING_FEEDBACK[k][DESTINATION] % GROUP_WIDTH != 0) begin
          found = 1'b1;
        end
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  localparam channel_stages_t CHANNEL_STAGES = channel_stages();
  localparam logic [RING_WIDTH-1:0] INJECTOR_STAGES = injector_stages(CHANNEL_STAGES);
  localparam logic [RING_WIDTH-1:0] SOURCE_STAGES = feedback_stages(SOURCE);
  localparam logic [RING_WIDTH-1:0] DESTINATION_STAGES = feedback_stages(DESTINATION);

  // structure rules
  if (NUM_CHANNELS != LARGE_CHANNELS && NUM_CHANNELS != SMALL_CHANNELS) begin : g_no_table
    $error("no injector table for this number of channels");
  end

  if ($countones(SOURCE_STAGES) != RING_FEEDBACK_COUNT) begin : g_fanout_clash
    $error("ring generator stage drives two feedback connections");
  end

  if ($countones(DESTINATION_STAGES) != RING_FEEDBACK_COUNT) begin : g_feedback_clash
    $error("ring generator stage takes two feedback connections");
  end

  if ((INJECTOR_STAGES & DESTINATION_STAGES) != '0) begin : g_tap_clash
    $error("ring generator stage takes both feedback and injection");
  end

  if ($countones(INJECTOR_STAGES) != 2 * NUM_CHANNELS) begin : g_injector_clash
    $error("two channels inject into one ring generator stage");
  end

  if (has_cancelling_feedback()) begin : g_cancelling_feedback
    $error("ring generator feedback ends on its source's successor");
  end

  if (!groups_hold_feedback()) begin : g_group_without_feedback
    $error("hold group without a ring generator feedback inside it");
  end

  // injection
  logic [RING_WIDTH-1:0] injection;

  always_comb begin
    injection = '0;
    for (int unsigned k = 0; k < NUM_CHANNELS; k++) begin
      injection |= CHANNEL_STAGES[k] & {RING_WIDTH{ctrl.ring_inject & channel_data[k]}};
    end
  end

  // feedback
  logic [RING_WIDTH-1:0] feedback;

  always_comb begin
    feedback = '0;
    for (int unsigned k = 0; k < RING_FEEDBACK_COUNT; k++) begin
      feedback[RING_FEEDBACK[k][DESTINATION]] = state[RING_FEEDBACK[k][SOURCE]];
    end
  end

  // one step of the ring
  logic [RING_WIDTH-1:0] stepped;

  assign stepped = {state[RING_WIDTH-2:0], state[RING_WIDTH-1]} ^ feedback;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= '0;
    end else if (ctrl.ring_load) begin
      state <= seed;
    end else if (ctrl.ring_clear) begin
      state <= injection;
    end else if (ctrl.ring_advance) begin
      state <= stepped ^ injection;
    end
  end

`ifndef SYNTHESIS
  // feedback and injection never meet on one stage
  assert property (@(posedge clk) disable iff (!rst_n) (injection & DESTINATION_STAGES) == '0)
  else $error("ring generator injection on a feedback stage");

  assert property (@(posedge clk) disable iff (!rst_n) (injection & ~INJECTOR_STAGES) == '0)
  else $error("ring generator injection outside the injector stages");

  // the step is invertible, so a free-running ring never reaches zero
  nonzero_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      ctrl.ring_advance && !ctrl.ring_load && !ctrl.ring_clear && injection == '0 &&
      state != '0 |=> state != '0)
  else $error("ring generator stepped to zero");

  no_injection_in_reset :
  assert property (@(posedge clk) !rst_n |=> (injection == '0) && (state == '0));
`endif

endmodule
