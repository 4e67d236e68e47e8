module clb_formal_sequencer
  import clb_pkg::*;
#(
    parameter int unsigned NUM_DOMAINS = 2
) (
    input logic                      clk,
    input logic                      rst_n_pin,
    input config_t                   cfg_pin,
    input logic                      start_pin,
    input logic                      stop_pin,
    input logic                      scan_en,
    input logic                      scan_in,
    input logic    [ RING_WIDTH-1:0] signature,
    input logic    [NUM_DOMAINS-1:0] capture_done,
    input logic    [NUM_DOMAINS-1:0] fast_idle,
    input logic    [NUM_DOMAINS-1:0] test_ack,
    input logic    [NUM_DOMAINS-1:0] done_fault
);

  // reset, asserted in the first cycle
  logic first_cycle = 1'b1;
  logic rst_n;

  always_ff @(posedge clk) begin
    first_cycle <= 1'b0;
  end

  assign rst_n = rst_n_pin && !first_cycle;

  // register file side
  // As in the register file, START is accepted only when idle, in test mode with the domains
  // acknowledged and a valid configuration, and both commands reach the sequencer one cycle
  // after they are served. The configuration changes only while neither the sequencer nor an
  // accepted START is pending.
  config_t           cfg;
  logic              cmd_start;
  logic              cmd_stop;
  sequencer_status_t status;
  logic              test_active;
  logic              config_valid;
  logic              busy;
  logic              start_accept;

  assign config_valid = cfg.pattern_count != '0 && cfg.chain_length != '0 &&
      cfg.chain_length <= CHAIN_LENGTH_WIDTH'(MAX_CHAIN_LENGTH) &&
      (cfg.mode != MODE_COMPRESSED ||
       cfg.init_cycles >= INIT_CYCLES_WIDTH'(mask_code_cycles(
      NUM_DOMAINS, 1
  )));
  assign busy = status.busy || cmd_start;
  assign start_accept = start_pin && !busy && cfg.test_mode && test_active && config_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_start <= 1'b0;
      cmd_stop  <= 1'b0;
    end else begin
      cmd_start <= start_accept;
      cmd_stop  <= stop_pin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg <= '0;
    end else if (!busy && !start_accept) begin
      cfg <= cfg_pin;
    end
  end

  logic           [            0:0] channel_data;
  datapath_ctrl_t                   dp_ctrl;
  logic                             cut_scan_en;
  logic                             cut_test_mode;
  logic                             shift_en;
  logic           [NUM_DOMAINS-1:0] capture_req;

  clb_sequencer #(
      .NUM_CHAINS  (NUM_DOMAINS),
      .NUM_CHANNELS(1),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) u_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cmd_start    (cmd_start),
      .cmd_stop     (cmd_stop),
      .scan_en      (scan_en),
      .scan_in      (scan_in),
      .channel_data (channel_data),
      .dp_ctrl      (dp_ctrl),
      .signature    (signature),
      .status       (status),
      .test_active  (test_active),
      .cut_scan_en  (cut_scan_en),
      .cut_test_mode(cut_test_mode),
      .shift_en     (shift_en),
      .capture_req  (capture_req),
      .capture_done (capture_done),
      .fast_idle    (fast_idle),
      .test_ack     (test_ack),
      .done_fault   (done_fault)
  );

  // previous cycle, for the rise of a request
  logic [NUM_DOMAINS-1:0] request_before = '0;
  logic [NUM_DOMAINS-1:0] done_before = '0;
  logic                   shift_before = 1'b0;
  logic                   reset_before = 1'b1;
  logic [NUM_DOMAINS-1:0] request_rise;

  always_ff @(posedge clk) begin
    request_before <= capture_req;
    done_before    <= capture_done;
    shift_before   <= shift_en;
    reset_before   <= !rst_n;
  end

  assign request_rise = capture_req & ~request_before;

  // a domain fault seen during the current run
  logic fault_in_run = 1'b0;

  always_ff @(posedge clk) begin
    if (!rst_n || !status.busy) fault_in_run <= 1'b0;
    else if (done_fault != '0) fault_in_run <= 1'b1;
  end

  // at most one bit set
  logic single_request;

  assign single_request = (capture_req & (capture_req - 1'b1)) == '0;

`ifdef FORMAL
  one_request :
  assert property (@(posedge clk) !rst_n || single_request);

  no_shift_with_request :
  assert property (@(posedge clk) !rst_n || capture_req == '0 || !shift_en);

  request_after_done_low :
  assert property (@(posedge clk) !rst_n || reset_before ||
      (request_rise & done_before) == '0 && (request_rise == '0 || !shift_before));

  scan_enable_in_test_mode :
  assert property (@(posedge clk) !rst_n || !cut_scan_en || test_active);

  start_when_idle :
  assert property (@(posedge clk) !rst_n || !cmd_start || !status.busy);

  no_request_after_fault :
  assert property (@(posedge clk) !rst_n || !fault_in_run || request_rise == '0);

  fault_result_is_fail :
  assert property (@(posedge clk) !rst_n || !fault_in_run || !status.done_set || !status.pass);

  second_domain_requested :
  cover property (@(posedge clk) rst_n && request_rise[NUM_DOMAINS-1] && request_before == '0 &&
      u_sequencer.status.pattern_index != '0);

  lbist_ended_by_fault :
  cover property (@(posedge clk) rst_n && fault_in_run && cfg.mode == MODE_LBIST &&
      status.done_set);

  compressed_ended_by_fault :
  cover property (@(posedge clk) rst_n && fault_in_run && cfg.mode == MODE_COMPRESSED &&
      status.busy && u_sequencer.phase_next == 4'd0);
`else
  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(capture_req))
  else $error("two capture requests at once");

  no_shift_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) capture_req != '0 |-> !shift_en)
  else $error("shift with a capture request");

  request_after_done_low :
  assert property (@(posedge clk) disable iff (!rst_n || reset_before)
      request_rise != '0 |-> (request_rise & done_before) == '0 && !shift_before)
  else $error("capture request raised over a high done or a shift");

  scan_enable_in_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) cut_scan_en |-> test_active)
  else $error("cut_scan_en high without test_active");

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> !status.busy)
  else $error("start reached a busy sequencer");

  no_request_after_fault :
  assert property (@(posedge clk) disable iff (!rst_n) fault_in_run |-> request_rise == '0)
  else $error("capture request raised after a domain fault in the run");

  fault_result_is_fail :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_in_run && status.done_set |-> !status.pass)
  else $error("run with a domain fault ended with a pass");
`endif

endmodule
