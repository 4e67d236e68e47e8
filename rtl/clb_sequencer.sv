module clb_sequencer
  import clb_pkg::*;
#(
    // only the assertions read the chain count
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned NUM_CHAINS   = 512,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned NUM_CHANNELS = 8,
    parameter int unsigned NUM_DOMAINS  = 8
) (
    input  logic                                 clk,
    // the assertions' disable counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_n,
    /* verilator lint_on SYNCASYNCNET */
    // the datapath fields of the configuration go to other units
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                              cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                 cmd_start,
    input  logic                                 cmd_stop,
    input  logic                                 scan_en,
    input  logic              [NUM_CHANNELS-1:0] scan_in,
    output logic              [NUM_CHANNELS-1:0] channel_data,
    output datapath_ctrl_t                       dp_ctrl,
    input  logic              [  RING_WIDTH-1:0] signature,
    output sequencer_status_t                    status,
    output logic                                 test_active,
    output logic                                 cut_scan_en,
    output logic                                 cut_test_mode,
    output logic                                 shift_en,
    output logic              [ NUM_DOMAINS-1:0] capture_req,
    input  logic              [ NUM_DOMAINS-1:0] capture_done,
    input  logic              [ NUM_DOMAINS-1:0] fast_idle,
    input  logic              [ NUM_DOMAINS-1:0] test_ack,
    input  logic              [ NUM_DOMAINS-1:0] done_fault
);

  typedef enum logic [3:0] {
    PHASE_IDLE        = 4'd0,
    PHASE_LOAD        = 4'd1,
    PHASE_FILL        = 4'd2,
    PHASE_LEAD_SETTLE = 4'd3,
    PHASE_SHIFT       = 4'd4,
    PHASE_SETTLE_LOW  = 4'd5,
    PHASE_CAPTURE     = 4'd6,
    PHASE_SETTLE_HIGH = 4'd7,
    PHASE_TAKE        = 4'd8,
    PHASE_COMPARE     = 4'd9,
    PHASE_WAIT        = 4'd10,
    PHASE_INIT        = 4'd11,
    PHASE_SCAN        = 4'd12,
    PHASE_DRAIN       = 4'd13
  } phase_e;

  typedef logic [CHAIN_LENGTH_WIDTH-1:0] count_t;
  typedef logic [NUM_DOMAINS-1:0] domain_mask_t;

  function automatic domain_mask_t lowest_set(domain_mask_t vector);
    return vector & (~vector + 1'b1);
  endfunction

  // tester pins
  logic scan_en_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_q    <= 1'b0;
      channel_data <= '0;
    end else begin
      scan_en_q    <= scan_en;
      channel_data <= scan_in;
    end
  end

  // configuration terms
  // The compares are registered, which keeps them out of the next-phase logic. The
  // configuration cannot change from the cycle in which the register file serves START, one
  // cycle before the sequencer takes it, until the run ends.
  logic   lbist;
  logic   settle_zero;
  logic   window_zero;
  logic   chain_one;
  logic   settle_one;
  logic   window_one;
  logic   init_one;
  count_t chain_length;
  count_t settle_length;
  count_t window_length;
  count_t init_length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_zero <= 1'b1;
      window_zero <= 1'b1;
      chain_one   <= 1'b0;
      settle_one  <= 1'b0;
      window_one  <= 1'b0;
      init_one    <= 1'b0;
    end else begin
      settle_zero <= cfg.se_settle == '0;
      window_zero <= cfg.capture_window == '0;
      chain_one   <= cfg.chain_length == CHAIN_LENGTH_WIDTH'(1);
      settle_one  <= cfg.se_settle == SE_SETTLE_WIDTH'(1);
      window_one  <= cfg.capture_window == CAPTURE_WINDOW_WIDTH'(1);
      init_one    <= cfg.init_cycles == INIT_CYCLES_WIDTH'(1);
    end
  end

  assign lbist         = cfg.mode == MODE_LBIST;
  assign chain_length  = cfg.chain_length;
  assign settle_length = count_t'(cfg.se_settle);
  assign window_length = count_t'(cfg.capture_window);
  assign init_length   = count_t'(cfg.init_cycles);

  // phase state
  phase_e       phase_q;
  count_t       count_q;
  logic         last_q;
  logic         busy_q;
  logic         started_q;
  logic         result_pending_q;

  // LBIST pattern state
  logic         first_q;
  logic         final_q;
  logic         last_pattern;

  // capture handshakes
  domain_mask_t enabled;
  domain_mask_t pending_q;
  domain_mask_t rotate_q;
  domain_mask_t request_q;
  domain_mask_t seen_q;
  domain_mask_t open;
  domain_mask_t candidate;
  domain_mask_t raise;
  domain_mask_t rotate_next;
  logic         open_any;
  logic         raise_allowed;

  assign enabled  = cfg.domain_enable[NUM_DOMAINS-1:0];

  // A domain whose done is stuck high, or never rose, has been reported by its clock
  // controller and no longer holds the run.
  assign open     = request_q | (seen_q & capture_done & ~done_fault);
  assign open_any = |open;

  // one-hot copies of the datapath phases, set with phase_q
  logic   shift_phase_q;
  logic   scan_phase_q;
  logic   init_phase_q;
  logic   wait_phase_q;

  // the same phases combined with the pin, registered with it
  logic   scanning_q;
  logic   init_first_q;
  logic   load_end_q;

  // effective phase
  // The registered pin decides the cycle it is seen in: a low pin during a scan load is
  // already the first capture cycle, and a high pin while waiting is already init cycle 0.
  phase_e capture_entry;
  phase_e phase;
  logic   init_first;
  logic   load_end;

  assign capture_entry = !settle_zero ? PHASE_SETTLE_LOW :
      !window_zero ? PHASE_CAPTURE : PHASE_WAIT;
  assign init_first = init_first_q;
  assign load_end = load_end_q;

  always_comb begin
    phase = phase_q;
    if (load_end) phase = capture_entry;
    else if (init_first) phase = PHASE_INIT;
  end

  // phase successors, skipping empty settles and windows
  phase_e after_window;
  phase_e after_settle_low;
  phase_e after_shift;
  phase_e after_settle_high;

  assign after_settle_high = lbist ? PHASE_SHIFT : PHASE_WAIT;
  assign after_window = !settle_zero ? PHASE_SETTLE_HIGH : after_settle_high;
  assign after_settle_low = !window_zero ? PHASE_CAPTURE : after_window;
  assign after_shift = !settle_zero ? PHASE_SETTLE_LOW : after_settle_low;

  // next phase
  phase_e phase_next;
  logic   load_count;
  logic   hold_count;
  logic   window_end;
  logic   stop_now;
  logic   fault_now;
  logic   stoppable;
  logic   timeout_now;
  logic   overrun_now;
  logic   done_now;

  // A domain fault ends the run like STOP, and in LBIST mode with a fail once the open
  // handshakes have closed, so a late capture of that domain never meets another domain's
  // pulses.
  assign stoppable = (phase != PHASE_IDLE) && (phase != PHASE_COMPARE) && (phase != PHASE_DRAIN);
  assign stop_now  = cmd_stop && stoppable;
  assign fault_now = (done_fault != '0) && stoppable;

  always_comb begin
    phase_next = phase;
    load_count = 1'b0;
    hold_count = 1'b0;
    window_end = 1'b0;

    case (phase)
      PHASE_IDLE: begin
        hold_count = 1'b1;
        if (cmd_start) begin
          load_count = 1'b1;
          if (lbist) phase_next = PHASE_LOAD;
          else if (settle_zero) phase_next = PHASE_WAIT;
          else phase_next = PHASE_LEAD_SETTLE;
        end
      end
      PHASE_LOAD: begin
        load_count = 1'b1;
        phase_next = PHASE_FILL;
      end
      PHASE_FILL: begin
        load_count = 1'b1;
        phase_next = settle_zero ? PHASE_SHIFT : PHASE_LEAD_SETTLE;
      end
      PHASE_LEAD_SETTLE, PHASE_SETTLE_HIGH: begin
        if (last_q) begin
          load_count = 1'b1;
          phase_next = after_settle_high;
        end
      end
      PHASE_SHIFT: begin
        if (last_q) begin
          load_count = 1'b1;
          if (final_q) begin
            phase_next = PHASE_TAKE;
          end else begin
            phase_next = after_shift;
            window_end = settle_zero && window_zero;
          end
        end
      end
      PHASE_SETTLE_LOW: begin
        if (last_q) begin
          load_count = 1'b1;
          phase_next = after_settle_low;
          window_end = window_zero;
        end
      end
      PHASE_CAPTURE: begin
        if (last_q) begin
          load_count = 1'b1;
          phase_next = after_window;
          window_end = 1'b1;
        end
      end
      PHASE_TAKE: begin
        load_count = 1'b1;
        phase_next = PHASE_COMPARE;
      end
      PHASE_COMPARE: begin
        hold_count = 1'b1;
        phase_next = open_any ? PHASE_DRAIN : PHASE_IDLE;
      end
      PHASE_INIT: begin
        if (last_q) begin
          load_count = 1'b1;
          phase_next = PHASE_SCAN;
        end
      end
      PHASE_DRAIN: begin
        hold_count = 1'b1;
        if (!open_any) phase_next = PHASE_IDLE;
      end
      default: begin
        // waiting for the pin or scanning while it stays high
        hold_count = 1'b1;
      end
    endcase

    // an empty capture sequence ends its window in the cycle the pin is seen low
    if (load_end && settle_zero && window_zero) window_end = 1'b1;

    if (stop_now || (fault_now && !lbist)) begin
      window_end = 1'b0;
      phase_next = open_any ? PHASE_DRAIN : PHASE_IDLE;
    end else if (fault_now) begin
      window_end = 1'b0;
      phase_next = PHASE_DRAIN;
    end else if (window_end && ((pending_q != '0) || open_any)) begin
      phase_next = PHASE_DRAIN;
    end
  end

  assign timeout_now = window_end && ((pending_q != '0) || open_any);
  assign done_now = (phase == PHASE_COMPARE) ||
      ((phase == PHASE_DRAIN) && result_pending_q && !open_any);
  // A pin that rises in the last cycle of a capture sequence is registered in the first ready
  // cycle and is on time, like a rise in the last lead settle cycle after START.
  assign overrun_now = !lbist && scan_en_q &&
      ((phase_q == PHASE_SETTLE_LOW) || (phase_q == PHASE_CAPTURE) ||
       (phase_q == PHASE_SETTLE_HIGH));

  // phase counter
  count_t length_next;
  logic   length_one;

  always_comb begin
    length_next = count_t'(1);
    length_one  = 1'b1;
    case (phase_next)
      PHASE_SHIFT: begin
        length_next = chain_length;
        length_one  = chain_one;
      end
      PHASE_LEAD_SETTLE, PHASE_SETTLE_LOW, PHASE_SETTLE_HIGH: begin
        length_next = settle_length;
        length_one  = settle_one;
      end
      PHASE_CAPTURE: begin
        length_next = window_length;
        length_one  = window_one;
      end
      PHASE_WAIT, PHASE_INIT: begin
        length_next = init_length;
        length_one  = init_one;
      end
      PHASE_SCAN: begin
        if (!settle_zero) begin
          length_next = settle_length;
          length_one  = settle_one;
        end else if (!window_zero) begin
          length_next = window_length;
          length_one  = window_one;
        end else begin
          length_next = init_length;
          length_one  = init_one;
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q          <= PHASE_IDLE;
      count_q          <= '0;
      last_q           <= 1'b0;
      busy_q           <= 1'b0;
      started_q        <= 1'b0;
      result_pending_q <= 1'b0;
    end else begin
      phase_q   <= phase_next;
      busy_q    <= phase_next != PHASE_IDLE;
      started_q <= cmd_start;

      if (load_count) begin
        count_q <= length_next;
        last_q  <= length_one;
      end else if (!hold_count) begin
        count_q <= count_q - 1'b1;
        last_q  <= count_q == count_t'(2);
      end

      if (phase == PHASE_IDLE) result_pending_q <= 1'b0;
      else if (timeout_now || (fault_now && lbist && !stop_now)) result_pending_q <= 1'b1;
    end
  end

  // pattern counter
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= 1'b0;
      final_q <= 1'b0;
    end else if (cmd_start) begin
      first_q <= 1'b1;
      final_q <= 1'b0;
    end else if (window_end) begin
      first_q <= 1'b0;
      final_q <= last_pattern;
    end
  end

  // capture scheduler
  // Domains are requested one at a time in both orders, each handshake closing before the
  // next request, so SEQUENTIAL and ROTATE differ only in the set a window starts with.
  assign candidate = lowest_set(pending_q);
  assign raise_allowed = (phase == PHASE_CAPTURE) && !last_q && !cmd_stop && !open_any &&
      (done_fault == '0);
  assign raise = candidate & ~capture_done & ~done_fault & fast_idle & {NUM_DOMAINS{raise_allowed}};

  always_comb begin
    domain_mask_t above;
    above = ~((rotate_q << 1) - 1'b1);
    rotate_next = lowest_set(enabled & above);
    if (rotate_next == '0) rotate_next = lowest_set(enabled);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      rotate_q  <= '0;
      request_q <= '0;
      seen_q    <= '0;
    end else begin
      if (cmd_start) begin
        rotate_q  <= lowest_set(enabled);
        pending_q <= (cfg.capture_mode == CAPTURE_ROTATE) ? lowest_set(enabled) : enabled;
      end else if (window_end) begin
        rotate_q  <= rotate_next;
        pending_q <= (cfg.capture_mode == CAPTURE_ROTATE) ? rotate_next : enabled;
      end else begin
        pending_q <= pending_q & ~raise;
      end

      request_q <= (request_q & ~capture_done & ~done_fault) | raise;
      seen_q    <= (seen_q & capture_done) | (request_q & capture_done);
    end
  end

  assign capture_req = request_q;

  // status
  logic [PATTERN_COUNT_WIDTH-1:0] pattern_index_q;
  logic [PATTERN_COUNT_WIDTH-1:0] pattern_index_next;
  logic [         DATA_WIDTH-1:0] run_cycles_q;
  logic                           timeout_set_q;
  logic                           overrun_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_index_q <= '0;
      run_cycles_q    <= '0;
      timeout_set_q   <= 1'b0;
      overrun_set_q   <= 1'b0;
    end else begin
      if (cmd_start) pattern_index_q <= '0;
      else if (window_end) pattern_index_q <= pattern_index_next;

      // the register file served START in the cycle before
      if (cmd_start) run_cycles_q <= DATA_WIDTH'(2);
      else if (busy_q) run_cycles_q <= run_cycles_q + 1'b1;

      timeout_set_q <= timeout_now;
      overrun_set_q <= overrun_now;
    end
  end

  // PATTERN_INDEX also counts the patterns, so the pattern in shift is the last one when the
  // windows ended so far are one fewer than PATTERN_COUNT.
  assign pattern_index_next = pattern_index_q + 1'b1;
  assign last_pattern = pattern_index_next == cfg.pattern_count;

  always_comb begin
    status                     = '0;
    status.busy                = busy_q;
    status.done_set            = done_now;
    status.pass                = (phase == PHASE_COMPARE) && (signature == cfg.expect_signature);
    status.capture_timeout_set = timeout_set_q;
    status.capture_overrun_set = overrun_set_q;
    status.pattern_index       = pattern_index_q;
    status.run_cycles          = run_cycles_q;
  end

  // clock controller levels
  // A faulted domain keeps TEST_ACTIVE clear until its handshake has closed, and a cleared
  // TEST_MODE clears it at once rather than after the acknowledges fall.
  logic acknowledged_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acknowledged_q <= 1'b0;
      cut_test_mode  <= 1'b0;
    end else begin
      acknowledged_q <= &(test_ack & ~done_fault);
      cut_test_mode  <= cfg.test_mode;
    end
  end

  assign test_active = acknowledged_q && cfg.test_mode;

  // scan enables
  logic scan_phase;

  always_comb begin
    case (phase)
      PHASE_LOAD, PHASE_FILL, PHASE_LEAD_SETTLE, PHASE_SHIFT, PHASE_SETTLE_HIGH, PHASE_WAIT,
          PHASE_INIT, PHASE_SCAN:
      scan_phase = 1'b1;
      default: scan_phase = 1'b0;
    endcase
  end

  assign cut_scan_en = scan_phase && test_active;

  // datapath phases
  // The phases that strobe the 64-bit datapath registers are also held one-hot in flops, so
  // that no phase decode sits in front of those enables.
  logic scanning;
  logic init_rest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shift_phase_q <= 1'b0;
      scan_phase_q  <= 1'b0;
      init_phase_q  <= 1'b0;
      wait_phase_q  <= 1'b0;
      scanning_q    <= 1'b0;
      init_first_q  <= 1'b0;
      load_end_q    <= 1'b0;
    end else begin
      shift_phase_q <= phase_next == PHASE_SHIFT;
      scan_phase_q  <= phase_next == PHASE_SCAN;
      init_phase_q  <= phase_next == PHASE_INIT;
      wait_phase_q  <= phase_next == PHASE_WAIT;
      scanning_q    <= (phase_next == PHASE_SCAN) && scan_en;
      init_first_q  <= (phase_next == PHASE_WAIT) && scan_en;
      load_end_q    <= (phase_next == PHASE_SCAN) && !scan_en;
    end
  end

  assign scanning  = scanning_q;
  assign init_rest = init_phase_q;
  assign shift_en  = shift_phase_q || scanning;

  always_comb begin
    dp_ctrl                = '0;
    dp_ctrl.ring_load      = phase == PHASE_LOAD;
    dp_ctrl.ring_clear     = init_first;
    dp_ctrl.ring_advance   = shift_en || init_rest;
    dp_ctrl.ring_inject    = init_first || init_phase_q || scanning;
    dp_ctrl.hold_clear     = init_first;
    dp_ctrl.hold_fill      = (phase == PHASE_FILL) || init_rest;
    dp_ctrl.hold_update    = shift_en;
    dp_ctrl.toggle_load    = (phase == PHASE_LOAD) || init_first;
    dp_ctrl.toggle_advance = shift_en;
    dp_ctrl.code_shift     = init_first || init_phase_q;
    dp_ctrl.code_commit    = load_end;
    dp_ctrl.code_mask_all  = started_q && !lbist;
    dp_ctrl.code_none      = phase == PHASE_LOAD;
    dp_ctrl.misr_clear     = phase == PHASE_LOAD;
    dp_ctrl.compact_valid  = shift_phase_q && !first_q;
    dp_ctrl.scan_out_valid = scanning;
  end

`ifndef SYNTHESIS
  // the clock controller reports a missing done within its watchdog
  localparam int unsigned REQUEST_LIMIT = CLOCK_WATCHDOG_CYCLES + 4;
  localparam int unsigned REQUEST_AGE_WIDTH = $clog2(REQUEST_LIMIT + 2);

  // unload lengths
  // Unloads can follow each other without a gap when S and W are 0, so a run of compacted
  // cycles is counted up to the last shift of each unload.
  count_t compact_run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) compact_run_q <= '0;
    else if (dp_ctrl.compact_valid && !last_q) compact_run_q <= compact_run_q + 1'b1;
    else compact_run_q <= '0;
  end

  start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> !busy_q);

  config_settled_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_start |-> $stable(cfg));

  phase_flags_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      shift_phase_q == (phase_q == PHASE_SHIFT) && scan_phase_q == (phase_q == PHASE_SCAN) &&
      init_phase_q == (phase_q == PHASE_INIT) && wait_phase_q == (phase_q == PHASE_WAIT));

  pin_phases_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      scanning_q == (scan_phase_q && scan_en_q) && init_first_q == (wait_phase_q && scan_en_q) &&
      load_end_q == (scan_phase_q && !scan_en_q));

  config_static_in_run :
  assert property (@(posedge clk) disable iff (!rst_n) busy_q |-> $stable(cfg));

  init_covers_code :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_start && (cfg.mode == MODE_COMPRESSED) |->
      cfg.init_cycles >= INIT_CYCLES_WIDTH'(mask_code_cycles(
      NUM_CHAINS, NUM_CHANNELS
  )));

  one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(capture_req));

  request_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) raise != '0 |-> !open_any);

  no_shift_with_request :
  assert property (@(posedge clk) disable iff (!rst_n) capture_req != '0 |-> !shift_en);

  no_shift_in_window :
  assert property (@(posedge clk) disable iff (!rst_n) phase == PHASE_CAPTURE |-> !shift_en);

  shift_under_scan_enable :
  assert property (@(posedge clk) disable iff (!rst_n) shift_en |-> cut_scan_en);

  busy_while_open :
  assert property (@(posedge clk) disable iff (!rst_n) open_any |-> busy_q);

  scan_enable_in_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) cut_scan_en |-> test_active);

  no_request_on_fault :
  assert property (@(posedge clk) disable iff (!rst_n) done_fault != '0 |-> raise == '0);

  fault_ends_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_now |=> (phase_q == PHASE_DRAIN) || (phase_q == PHASE_IDLE));

  fault_without_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
      fault_now && lbist && !stop_now |=> result_pending_q);

  compacted_unload_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ctrl.compact_valid && last_q |-> compact_run_q + 1'b1 == cfg.chain_length);

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_handshake_check
    request_after_done_low :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        capture_req[d]
    ) |-> $past(
        !capture_done[d] && !shift_en
    ));

    request_held_until_done :
    assert property (@(posedge clk) disable iff (!rst_n)
        capture_req[d] && !capture_done[d] && !done_fault[d] |=> capture_req[d]);

    request_dropped_on_fault :
    assert property (@(posedge clk) disable iff (!rst_n)
        capture_req[d] && done_fault[d] |=> !capture_req[d]);

    request_after_fault_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        capture_req[d]
    ) |-> $past(
        !done_fault[d]
    ));

    // request without done
    logic [REQUEST_AGE_WIDTH-1:0] request_age_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) request_age_q <= '0;
      else if (!capture_req[d] || capture_done[d]) request_age_q <= '0;
      else if (request_age_q != '1) request_age_q <= request_age_q + 1'b1;
    end

    request_bounded :
    assert property (@(posedge clk) disable iff (!rst_n)
        request_age_q <= REQUEST_AGE_WIDTH'(REQUEST_LIMIT));
  end

  // compressed-scan capture sequences
  // The start of a sequence is found from the strobes and the registered pin alone, so that
  // these checks do not lean on the phase register they are meant to check.
  localparam int unsigned SEQUENCE_WIDTH = CHAIN_LENGTH_WIDTH + 1;

  typedef logic [SEQUENCE_WIDTH-1:0] sequence_count_t;

  sequence_count_t sequence_length;
  sequence_count_t sequence_left_q;
  logic            load_step_q;
  logic            capture_start;
  logic            in_sequence;
  logic            after_sequence_q;
  logic            ended;

  assign ended = cmd_stop || timeout_now || (done_fault != '0);
  assign sequence_length = SEQUENCE_WIDTH'(cfg.se_settle) + SEQUENCE_WIDTH'(cfg.se_settle) +
      SEQUENCE_WIDTH'(cfg.capture_window);
  assign capture_start = !lbist && load_step_q && !scan_en_q && !dp_ctrl.code_shift;
  assign in_sequence = (capture_start && (sequence_length != '0)) || (sequence_left_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_step_q      <= 1'b0;
      sequence_left_q  <= '0;
      after_sequence_q <= 1'b0;
    end else begin
      load_step_q      <= (dp_ctrl.code_shift || dp_ctrl.scan_out_valid) && !ended;
      after_sequence_q <= in_sequence && !ended;

      if (ended) sequence_left_q <= '0;
      else if (capture_start && (sequence_length != '0)) sequence_left_q <= sequence_length - 1'b1;
      else if (sequence_left_q != '0) sequence_left_q <= sequence_left_q - 1'b1;
    end
  end

  no_tester_input_in_reset :
  assert property (@(posedge clk) !rst_n |=>
      !scan_en_q && (channel_data == '0) && (dp_ctrl == '0) && !cut_scan_en);

  inject_only_in_load :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ctrl.ring_inject |-> !lbist && (dp_ctrl.code_shift || dp_ctrl.scan_out_valid));

  unload_only_in_compressed_shift :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_ctrl.scan_out_valid |-> !lbist && shift_en);

  code_commit_at_capture_start :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl.code_commit == capture_start);

  code_mask_all_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl.code_mask_all == ($past(
      cmd_start
  ) && !lbist));

  no_load_in_capture_sequence :
  assert property (@(posedge clk) disable iff (!rst_n) dp_ctrl.ring_clear |-> !in_sequence);

  load_after_deferred_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      after_sequence_q && !in_sequence && scan_en_q |-> dp_ctrl.ring_clear);

  overrun_on_early_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
      !lbist && in_sequence && scan_en_q |=> status.capture_overrun_set);

  overrun_only_on_early_rise :
  assert property (@(posedge clk) disable iff (!rst_n) status.capture_overrun_set |-> $past(
      !lbist && in_sequence && scan_en_q
  ));
`endif

endmodule
