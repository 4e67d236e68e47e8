// delays come from the random clock plan and are never zero
/* verilator lint_off ZERODLY */
module tb_clock_controller;
  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned TICK_CYCLES = CLOCK_WATCHDOG_TICK_CYCLES;
  localparam int unsigned WATCHDOG_TICKS = CLOCK_WATCHDOG_TICKS;
  localparam int unsigned WATCHDOG_SLACK = 4;

  // report cycle counted from the start cycle, by the prescaler's phase
  localparam int unsigned REPORT_EARLIEST = (WATCHDOG_TICKS - 1) * TICK_CYCLES;
  localparam int unsigned REPORT_LATEST = WATCHDOG_TICKS * TICK_CYCLES - 1;

  // fault_set is registered, so it is high in the cycle after the report and seen at the edge
  // that ends that cycle
  localparam int unsigned FAULT_SEEN_EARLIEST = REPORT_EARLIEST + 2;
  localparam int unsigned FAULT_SEEN_LATEST = REPORT_LATEST + 2;

  // PULSE_CFG rewrites around the resume of a held request, from several bist_clk cycles before
  // it, at the resume edge, one to four func_clk periods after it, and at a random point
  localparam int unsigned REWRITE_PHASES = 7;

  // done bit and last stage of the synchronizer towards bist_clk, and the extra-flop choices
  // that put done or idle one cycle behind the other
  localparam int unsigned SYNC_DONE = 0;
  localparam int unsigned SYNC_LAST = 1;
  localparam logic [2:0] SYNC_DONE_LATE = 3'b001;
  localparam logic [2:0] SYNC_IDLE_LATE = 3'b010;

  // a round takes up to about 14,000 bist_clk cycles
  localparam int unsigned ROUND_WATCHDOG_CYCLES = 50_000;

  // watchdogs and the prescaler phases of their starts
  typedef enum int {
    WATCH_MODE,
    WATCH_RISE,
    WATCH_FALL
  } watch_e;

  typedef enum int {
    ALIGN_EARLIEST,
    ALIGN_LATEST,
    ALIGN_ANY
  } align_e;

  // clock plans
  typedef enum int {
    PLAN_NOMINAL,
    PLAN_FUNC_SLOWER,
    PLAN_BIST_TWENTY_SLOWER,
    PLAN_RANDOM
  } plan_e;

  class clock_plan;
    plan_e       kind;
    int unsigned func_half;
    int unsigned bist_half;

    function void pick(plan_e plan_kind);
      kind = plan_kind;
      case (kind)
        PLAN_NOMINAL: begin
          func_half = 500;
          bist_half = 1250;
        end
        PLAN_FUNC_SLOWER: begin
          func_half = $urandom_range(5000, 1400);
          bist_half = $urandom_range(1300, 1000);
        end
        PLAN_BIST_TWENTY_SLOWER: begin
          func_half = $urandom_range(600, 400);
          bist_half = 20 * func_half;
        end
        default: begin
          func_half = $urandom_range(5000, 250);
          bist_half = $urandom_range(5000, 250);
        end
      endcase
    endfunction

    function int unsigned shorter_half();
      return (func_half < bist_half) ? func_half : bist_half;
    endfunction
  endclass

  // checks and counts
  class check_log;
    int unsigned errors;
    int unsigned checks;
    int unsigned captures[MAX_PULSES];
    int unsigned shifts;
    int unsigned functional_resets;
    int unsigned test_resets;
    int unsigned mode_switches;
    int unsigned watchdog_faults;
    int unsigned late_restarts;
    int unsigned late_answers;
    int unsigned mid_train_stops;
    int unsigned held_rewrites[REWRITE_PHASES];
    int unsigned double_faults;
    int unsigned discarded_requests;
    int unsigned mode_restarts;
    int unsigned out_of_step[2];
    int unsigned mid_train_leaves;
    int unsigned ends_reached[3][2];

    function void expect_true(bit condition, string what);
      checks++;
      if (!condition) begin
        errors++;
        $display("%t ERROR %s", $time, what);
      end
    endfunction
  endclass

  clock_plan                         plan;
  check_log                          log;

  // dut
  logic                              bist_clk;
  logic                              func_clk;
  logic                              bist_rst_n;
  logic                              engine_rst_n;
  logic                              dom_clk;
  logic                              test_mode;
  logic                              shift_en;
  logic                              capture_req;
  logic      [PULSE_FIELD_WIDTH-1:0] pulse_count;
  logic                              test_ack;
  logic                              mode_open;
  logic                              capture_done;
  logic                              fast_idle;
  logic                              fault_set;
  logic                              done_fault;
  logic                              watchdog_tick;

  clb_reset_sync u_engine_reset_sync (
      .clk      (bist_clk),
      .rst_n_in (bist_rst_n),
      .rst_n_out(engine_rst_n)
  );

  clb_clock_controller dut (
      .bist_clk     (bist_clk),
      .engine_rst_n (engine_rst_n),
      .bist_rst_n   (bist_rst_n),
      .watchdog_tick(watchdog_tick),
      .func_clk     (func_clk),
      .dom_clk      (dom_clk),
      .test_mode    (test_mode),
      .shift_en     (shift_en),
      .capture_req  (capture_req),
      .pulse_count  (pulse_count),
      .test_ack     (test_ack),
      .mode_open    (mode_open),
      .capture_done (capture_done),
      .fast_idle    (fast_idle),
      .fault_set    (fault_set),
      .done_fault   (done_fault)
  );

  // clocks
  int unsigned func_half = 500;
  int unsigned bist_half = 1250;
  bit          func_running = 1'b1;

  // Each case below holds the request as the engine does, until done or done_fault.
  task automatic hold_request_until_answer(time start, output bit faulted);
    int unsigned limit;
    time         latest;
    limit  = FAULT_SEEN_LATEST + WATCHDOG_SLACK;
    latest = start + limit * bist_period();
    while (capture_done !== 1'b1 && done_fault !== 1'b1 && $time <= latest) @(posedge bist_clk);
    faulted = done_fault === 1'b1;
    capture_req <= 1'b0;
  endtask

  task automatic expect_no_shift_pulses(string what);
    int unsigned rises_before;
    #1;
    rises_before = dom_rises;
    @(posedge bist_clk);
    shift_en <= 1'b1;
    bist_cycles(4);
    shift_en <= 1'b0;
    bist_cycles(2);
    log.expect_true(dom_rises == rises_before, {what, ": slow gate open"});
  endtask

  task automatic wait_for_closed_handshake(int unsigned pulses, string what);
    int unsigned answer_cycles;
    time         deadline;
    answer_cycles = pulses + 16;
    deadline = $time + 16 * bist_period() + answer_cycles * func_period();
    while ((capture_done !== 1'b0 || done_fault !== 1'b0 || fast_idle !== 1'b1) && $time < deadline)
      @(posedge bist_clk);
    bist_cycles(2);
    log.expect_true(capture_done === 1'b0 && done_fault === 1'b0 && fast_idle === 1'b1, {
                    what, ": handshake not closed after func_clk resumed"});
  endtask

  // func_clk stops after the first pulse of a train and resumes after the fault
  task automatic capture_stopped_mid_train();
    int unsigned rises_before;
    int unsigned pulses;
    int unsigned faults_before;
    time         start;
    bit          faulted;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 1);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    faults_before = fault_pulses;
    #1;
    rises_before = dom_rises;
    capture_rise_seen = 1'b0;
    in_capture = 1'b1;
    start_edge(WATCH_RISE);
    capture_req <= 1'b1;
    start = $time;
    wait (dom_rises != rises_before);
    @(negedge func_clk);
    func_running = 1'b0;
    log.expect_true(dom_rises - rises_before < pulses + 1, "mid-train stop came too late");

    hold_request_until_answer(start, faulted);
    log.expect_true(faulted, "mid-train stop: no done_fault");
    check_report(start, WATCH_RISE, "mid-train stop");
    bist_cycles(2);
    log.expect_true(fault_pulses == faults_before + 1, "mid-train stop: fault_set count");
    log.expect_true(test_ack === 1'b0, "mid-train stop: test_ack with the fault held");
    expect_no_shift_pulses("mid-train stop");
    log.expect_true(done_fault === 1'b1 && test_ack === 1'b0,
                    "mid-train stop: fault not held while stopped");

    // the rest of the train comes on the fast gate alone
    capture_rise_seen = 1'b0;
    func_running = 1'b1;
    wait_for_closed_handshake(pulses, "mid-train stop");
    in_capture = 1'b0;
    log.expect_true(dom_rises - rises_before == pulses + 1, $sformatf(
                    "mid-train stop: %0d pulses for PULSES %0d", dom_rises - rises_before, pulses));
    log.expect_true(test_ack === 1'b1, "mid-train stop: test_ack not back after the answer");
    log.expect_true(fault_pulses == faults_before + 1,
                    "mid-train stop: fault_set after the answer");
    log.mid_train_stops++;
    log.watchdog_faults++;

    capture($urandom_range(MAX_PULSES - 1, 0), 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  // func_clk stops in mid-train and test mode is left before it resumes. The fast side then
  // finishes the train and passes its idle state for as little as one func_clk cycle on the way
  // to functional mode, which must still close the handshake.
  task automatic left_in_mid_train();
    int unsigned rises_before;
    int unsigned pulses;
    int unsigned faults_before;
    int unsigned answer_cycles;
    time         start;
    time         deadline;
    bit          faulted;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 1);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    answer_cycles = pulses + 16;
    faults_before = fault_pulses;
    #1;
    rises_before = dom_rises;
    @(posedge bist_clk);
    capture_req <= 1'b1;
    start = $time;
    wait (dom_rises != rises_before);
    @(negedge func_clk);
    func_running = 1'b0;
    hold_request_until_answer(start, faulted);
    log.expect_true(faulted, "left in mid-train: no done_fault");

    @(posedge bist_clk);
    test_mode <= 1'b0;
    bist_cycles($urandom_range(8, 1));
    func_running = 1'b1;

    // the train ends before done rises, and the fast gate opens only after done has been seen
    deadline = $time + 16 * bist_period() + answer_cycles * func_period();
    while (capture_done !== 1'b1 && $time < deadline) @(posedge bist_clk);
    log.expect_true(capture_done === 1'b1, "left in mid-train: train not finished");
    log.expect_true(dom_rises - rises_before == pulses + 1, $sformatf(
                    "left in mid-train: %0d pulses for PULSES %0d", dom_rises - rises_before, pulses
                    ));

    deadline = $time + 24 * bist_period() + 24 * func_period();
    while ((capture_done !== 1'b0 || done_fault !== 1'b0 || mode_open !== 1'b0) && $time < deadline)
      @(posedge bist_clk);
    log.expect_true(capture_done === 1'b0 && done_fault === 1'b0 && mode_open === 1'b0,
                    "left in mid-train: handshake or leave not closed");
    finish_leave();
    log.expect_true(fault_pulses == faults_before + 1, "left in mid-train: fault_set count");
    log.mid_train_leaves++;
    log.watchdog_faults++;

    expect_quiet_reentry("left in mid-train");
    capture($urandom_range(MAX_PULSES - 1, 0), 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  // A request faulted on a stopped func_clk is still held when the engine has dropped it, so a
  // PULSE_CFG write then accepted must not change its pulses once the clock resumes.
  task automatic held_count_rewrite(int unsigned phase);
    int unsigned rises_before;
    int unsigned pulses;
    int unsigned rewritten;
    int unsigned faults_before;
    time         start;
    bit          faulted;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 0);
    rewritten = (pulses + $urandom_range(MAX_PULSES - 1, 1)) % MAX_PULSES;
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    faults_before = fault_pulses;
    @(negedge func_clk);
    func_running = 1'b0;
    #1;
    rises_before = dom_rises;
    @(posedge bist_clk);
    capture_req <= 1'b1;
    start = $time;
    hold_request_until_answer(start, faulted);
    log.expect_true(faulted, "held count: no done_fault");
    bist_cycles($urandom_range(12, 2));
    log.expect_true(done_fault === 1'b1 && capture_req === 1'b0,
                    "held count: request not dropped on the fault");

    // the write, placed around the resume
    capture_rise_seen = 1'b0;
    in_capture = 1'b1;
    case (phase)
      0: begin
        @(posedge bist_clk);
        pulse_count <= PULSE_FIELD_WIDTH'(rewritten);
        bist_cycles($urandom_range(6, 1));
        func_running = 1'b1;
      end
      1: begin
        @(posedge bist_clk);
        pulse_count <= PULSE_FIELD_WIDTH'(rewritten);
        func_running = 1'b1;
      end
      default: begin
        @(posedge bist_clk);
        func_running = 1'b1;
        if (phase < REWRITE_PHASES - 1) #((phase - 1) * func_period());
        else #($urandom_range(8 * func_period(), 1));
        @(posedge bist_clk);
        pulse_count <= PULSE_FIELD_WIDTH'(rewritten);
      end
    endcase

    wait_for_closed_handshake(pulses, "held count");
    in_capture = 1'b0;
    log.expect_true(dom_rises - rises_before == pulses + 1, $sformatf(
                    "held count: %0d pulses for PULSES %0d at the request, %0d written at phase %0d",
                    dom_rises - rises_before,
                    pulses,
                    rewritten,
                    phase
                    ));
    log.expect_true(fault_pulses == faults_before + 1, "held count: fault_set count");
    log.held_rewrites[phase]++;
    log.watchdog_faults++;

    // the next request takes the written count
    capture(rewritten, 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  // no pulse after re-entry until the engine asks for one
  task automatic expect_quiet_reentry(string what);
    int unsigned rises_before;
    enter_test_mode();
    #1;
    rises_before = dom_rises;
    bist_cycles($urandom_range(60, 24));
    #(8 * func_period());
    log.expect_true(dom_rises == rises_before, {what, ": dom_clk pulse after re-entry"});
    log.expect_true(test_ack === 1'b1 && done_fault === 1'b0, {what, ": fault still held"});
  endtask

  // A stopped func_clk holds a capture and then the mode change back to functional, so both
  // watchdogs run, each from its own edge.
  task automatic stuck_mode_and_capture();
    int unsigned faults_before;
    int unsigned done_rises_before;
    time         start;
    bit          faulted;
    enter_test_mode();
    pulse_count   = PULSE_FIELD_WIDTH'($urandom_range(MAX_PULSES - 1, 0));
    faults_before = fault_pulses;
    @(negedge func_clk);
    func_running = 1'b0;
    start_edge(WATCH_RISE);
    capture_req <= 1'b1;
    start = $time;
    hold_request_until_answer(start, faulted);
    log.expect_true(faulted, "stuck capture: no done_fault");
    check_report(start, WATCH_RISE, "stuck capture");
    bist_cycles($urandom_range(300, 1));

    start_edge(WATCH_MODE);
    test_mode <= 1'b0;
    start = $time;
    #1;
    log.expect_true(mode_open === 1'b1, "stuck mode change: mode_open low");
    expect_fault_after(start, WATCH_MODE, "stuck mode change");
    log.expect_true(mode_open === 1'b0, "stuck mode change: mode_open high after the fault");
    log.expect_true(fault_pulses == faults_before + 2, "stuck mode and capture: fault_set count");
    log.expect_true(done_fault === 1'b1, "stuck mode and capture: done_fault dropped");
    expect_no_shift_pulses("stuck mode and capture");

    // the request never reached the fast side's state, so leaving test mode drops it
    done_rises_before = done_rises;
    func_running = 1'b1;
    finish_leave();
    bist_cycles(4);
    log.expect_true(done_rises == done_rises_before, "stuck mode and capture: request served");
    log.expect_true(done_fault === 1'b0, "stuck mode and capture: fault not released");
    log.expect_true(mode_open === 1'b0, "stuck mode and capture: mode_open after the leave");
    log.double_faults++;
    log.watchdog_faults += 2;

    expect_quiet_reentry("stuck mode and capture");
    capture($urandom_range(MAX_PULSES - 1, 0), 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  // A request withdrawn before its answer, then test mode left and entered again. The engine
  // never withdraws a request without done_fault, but the controller must drop it either way.
  task automatic leave_with_open_request();
    int unsigned faults_before;
    int unsigned done_rises_before;
    enter_test_mode();
    pulse_count   = PULSE_FIELD_WIDTH'($urandom_range(MAX_PULSES - 1, 0));
    faults_before = fault_pulses;
    @(negedge func_clk);
    func_running = 1'b0;
    @(posedge bist_clk);
    capture_req <= 1'b1;
    bist_cycles($urandom_range(20, 2));
    capture_req <= 1'b0;
    bist_cycles($urandom_range(10, 0));
    test_mode <= 1'b0;
    bist_cycles($urandom_range(50, 0));
    expect_no_shift_pulses("open request left");

    done_rises_before = done_rises;
    func_running = 1'b1;
    finish_leave();
    bist_cycles(4);
    log.expect_true(done_rises == done_rises_before, "open request left: request served");
    log.expect_true(fault_pulses == faults_before, "open request left: fault_set");
    log.discarded_requests++;

    expect_quiet_reentry("open request left");
    capture($urandom_range(MAX_PULSES - 1, 0), 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  initial begin
    func_clk = 1'b0;
    forever begin
      #(func_half);
      if (func_running || func_clk) func_clk = !func_clk;
    end
  end

  initial begin
    bist_clk = 1'b0;
    forever begin
      #(bist_half);
      bist_clk = !bist_clk;
    end
  end

  // watchdog prescaler
  // The phase is drawn again at every bist_rst_n, as the one in the block restarts with it.
  int unsigned tick_phase;
  int unsigned tick_countdown;
  time         tick_times     [$];

  always @(posedge bist_clk or negedge bist_rst_n) begin
    if (!bist_rst_n) begin
      watchdog_tick  <= 1'b0;
      tick_countdown <= tick_phase;
      tick_times.delete();
    end else begin
      watchdog_tick  <= tick_countdown == 0;
      tick_countdown <= (tick_countdown == 0) ? TICK_CYCLES - 1 : tick_countdown - 1;
      if (tick_countdown == 0) tick_times.push_back($time);
    end
  end

  // gate enables as latched in the gates
  logic fast_latched;
  logic slow_latched;

  always_latch begin
    if (!func_clk) fast_latched = dut.u_fast_gate.enable;
  end

  always_latch begin
    if (!bist_clk) slow_latched = dut.u_slow_gate.enable;
  end

  // dom_clk monitors
  bit          glitch_armed;
  bit          compare_armed;
  bit          last_edge_valid;
  time         last_edge_time;
  int unsigned dom_rises;
  int unsigned fault_pulses;
  bit          in_capture;
  time         last_capture_rise;
  bit          capture_rise_seen;

  always @(posedge dom_clk or negedge dom_clk) begin
    if (glitch_armed) begin
      if (last_edge_valid) begin
        log.expect_true($time - last_edge_time >= time'(plan.shorter_half()), $sformatf(
                        "dom_clk phase of %0t", $time - last_edge_time));
      end
      log.expect_true(!(fast_latched && slow_latched), "dom_clk edge with both gates open");
      last_edge_valid = 1'b1;
    end
    last_edge_time = $time;
  end

  always @(posedge dom_clk) begin
    dom_rises++;
    if (in_capture && glitch_armed) begin
      if (capture_rise_seen) begin
        log.expect_true($time - last_capture_rise == time'(2 * plan.func_half),
                        "capture pulses not at the func_clk rate");
      end
      capture_rise_seen = 1'b1;
      last_capture_rise = $time;
    end
  end

  always @(func_clk or dom_clk) begin
    if (compare_armed) begin
      #1;
      if (compare_armed) log.expect_true(dom_clk === func_clk, "dom_clk differs from func_clk");
    end
  end

  int unsigned done_rises;

  time last_fault_seen;

  always @(posedge bist_clk) begin
    if (fault_set === 1'b1) begin
      fault_pulses++;
      last_fault_seen = $time;
    end
  end

  always @(posedge capture_done) done_rises++;

  // run watchdog
  int unsigned rounds;
  int unsigned bist_cycle_count = 0;

  always @(posedge bist_clk) begin
    bist_cycle_count++;
    if (bist_cycle_count == rounds * ROUND_WATCHDOG_CYCLES)
      $fatal(
          1,
          "TEST FAILED clock_controller: watchdog after %0d bist_clk cycles, %s",
          bist_cycle_count,
          sim_errors_summary(
              log.errors
          )
      );
  end

  // helpers
  function automatic int unsigned bist_period();
    return 2 * plan.bist_half;
  endfunction

  function automatic int unsigned func_period();
    return 2 * plan.func_half;
  endfunction

  task automatic bist_cycles(int unsigned count);
    repeat (count) @(posedge bist_clk);
  endtask

  task automatic arm_glitch_check();
    last_edge_valid = 1'b0;
    glitch_armed = 1'b1;
  endtask

  task automatic drive_idle();
    test_mode   = 1'b0;
    shift_en    = 1'b0;
    capture_req = 1'b0;
  endtask

  // The engine's own registers reset with bist_rst_n, so the drivers go idle with it.
  task automatic engine_reset(int unsigned low_time, bit keep_checks);
    if (!keep_checks) begin
      glitch_armed  = 1'b0;
      compare_armed = 1'b0;
    end
    tick_phase = $urandom_range(TICK_CYCLES - 1, 0);
    bist_rst_n = 1'b0;
    drive_idle();
    #(low_time);
    bist_rst_n = 1'b1;
    wait (engine_rst_n === 1'b1);
    bist_cycles(2);
    if (!keep_checks) begin
      #(2 * func_period());
      compare_armed = 1'b1;
      arm_glitch_check();
    end
  endtask

  task automatic new_clock_plan(plan_e kind);
    glitch_armed  = 1'b0;
    compare_armed = 1'b0;
    tick_phase    = $urandom_range(TICK_CYCLES - 1, 0);
    bist_rst_n    = 1'b0;
    drive_idle();
    plan.pick(kind);
    func_half = plan.func_half;
    bist_half = plan.bist_half;
    #(4 * (func_period() + bist_period()));
    bist_rst_n = 1'b1;
    wait (engine_rst_n === 1'b1);
    bist_cycles(2);
    compare_armed = 1'b1;
    arm_glitch_check();
    $display("%t clock plan %s: func_clk half %0d, bist_clk half %0d", $time, kind.name(),
             plan.func_half, plan.bist_half);
  endtask

  // mode switches
  task automatic enter_test_mode();
    time deadline;
    compare_armed = 1'b0;
    @(posedge bist_clk);
    test_mode <= 1'b1;
    // after a quick toggle the previous handshake has to finish first
    deadline = $time + 20 * bist_period() + 20 * func_period();
    while (test_ack !== 1'b1 && $time < deadline) @(posedge bist_clk);
    log.expect_true(test_ack === 1'b1, "test mode not acknowledged");
    log.mode_switches++;
  endtask

  task automatic leave_test_mode();
    bit was_active;
    @(posedge bist_clk);
    was_active = test_ack === 1'b1;
    test_mode <= 1'b0;
    #1;
    if (was_active) log.expect_true(mode_open === 1'b1, "mode_open low after leaving test mode");
    finish_leave();
    if (was_active) log.expect_true(mode_open === 1'b0, "mode_open high after the leave finished");
  endtask

  // Dropping test mode in the middle of a shift burst checks break before make on its own.
  task automatic leave_while_shifting();
    @(posedge bist_clk);
    shift_en <= 1'b1;
    bist_cycles($urandom_range(3, 1));
    test_mode <= 1'b0;
    bist_cycles($urandom_range(4, 0));
    shift_en <= 1'b0;
    finish_leave();
  endtask

  task automatic finish_leave();
    #(8 * bist_period() + 8 * func_period());
    @(negedge func_clk);
    compare_armed = 1'b1;
    log.mode_switches++;
  endtask

  // Toggling test mode faster than the handshake exercises the stale acknowledge case.
  task automatic toggle_test_mode();
    repeat ($urandom_range(
        4, 1
    )) begin
      @(posedge bist_clk);
      compare_armed = 1'b0;
      test_mode <= !test_mode;
      bist_cycles($urandom_range(12, 0));
    end
    enter_test_mode();
  endtask

  // engine operations in test mode
  // at_edge starts the burst at the current bist_clk edge, as the engine shifts in the cycle
  // right after a window
  task automatic shift_burst(int unsigned length, bit at_edge = 1'b0);
    int unsigned rises_before;
    if (!at_edge) @(posedge bist_clk);
    shift_en <= 1'b1;
    #1;
    rises_before = dom_rises;
    bist_cycles(length - 1);
    @(posedge bist_clk);
    shift_en <= 1'b0;
    #1;
    log.expect_true(dom_rises - rises_before == length, $sformatf(
                    "%0d dom_clk pulses for %0d shifts", dom_rises - rises_before, length));
    log.shifts += length;
  endtask

  task automatic capture(int unsigned pulses, bit right_after_shift);
    int unsigned rises_before;
    time         deadline;
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    if (right_after_shift) begin
      @(posedge bist_clk);
      shift_en <= 1'b1;
    end
    @(posedge bist_clk);
    shift_en <= 1'b0;
    capture_req <= 1'b1;
    #1;
    rises_before = dom_rises;
    capture_rise_seen = 1'b0;
    in_capture = 1'b1;
    deadline = $time + 12 * bist_period() + pulses * func_period() + 12 * func_period();
    while (capture_done !== 1'b1 && $time < deadline) @(posedge bist_clk);
    log.expect_true(capture_done === 1'b1, "capture done not raised");
    log.expect_true(dom_rises - rises_before == pulses + 1, $sformatf(
                    "%0d capture pulses for PULSES %0d", dom_rises - rises_before, pulses));
    bist_cycles($urandom_range(4, 0));
    capture_req <= 1'b0;
    deadline = $time + 8 * bist_period() + 8 * func_period();
    while (capture_done !== 1'b0 && $time < deadline) @(posedge bist_clk);
    log.expect_true(capture_done === 1'b0, "capture done not dropped");
    in_capture = 1'b0;
    log.expect_true(dom_rises - rises_before == pulses + 1, "dom_clk pulse after capture done");
    log.captures[pulses]++;
  endtask

  // A start in a cycle with a tick gives the earliest report, a start in the cycle after a tick
  // the latest. Each watchdog takes the three kinds of start in turn.
  int unsigned align_turn[3];

  task automatic start_edge(watch_e kind);
    align_e align;
    align = align_e'(align_turn[kind] % 3);
    align_turn[kind]++;
    do
      @(posedge bist_clk);
    while ((align == ALIGN_EARLIEST && tick_countdown != 0) ||
           (align == ALIGN_LATEST && tick_countdown != TICK_CYCLES - 1));
  endtask

  // start of the report cycle, the cycle of the sixteenth tick from the start cycle on
  function automatic time expected_report(time start);
    int unsigned ticks;
    ticks = 0;
    foreach (tick_times[i]) begin
      if (tick_times[i] >= start) ticks++;
      if (ticks == WATCHDOG_TICKS) return tick_times[i];
    end
    return 0;
  endfunction

  // Checks the last fault_set against the range and against this bench's own prescaler.
  task automatic check_report(time start, watch_e kind, string what);
    time         period;
    time         expected;
    int unsigned seen_cycles;
    int unsigned expected_cycles;
    bit          in_range;
    bit          on_tick;
    string       seen;
    #1;
    period = time'(bist_period());
    expected = expected_report(start);
    seen_cycles = int'((last_fault_seen - start) / period);
    expected_cycles = (expected > start) ? int'((expected - start) / period) + 2 : 0;
    in_range = last_fault_seen > start && seen_cycles >= FAULT_SEEN_EARLIEST &&
        seen_cycles <= FAULT_SEEN_LATEST;
    on_tick = expected != 0 && last_fault_seen == expected + 2 * period;
    seen = $sformatf("%s: fault_set seen %0d cycles after the start", what, seen_cycles);
    log.expect_true(in_range, $sformatf(
                    "%s, not %0d to %0d", seen, FAULT_SEEN_EARLIEST, FAULT_SEEN_LATEST));
    log.expect_true(on_tick, $sformatf("%s, not %0d", seen, expected_cycles));
    if (on_tick && seen_cycles == FAULT_SEEN_EARLIEST) log.ends_reached[kind][0]++;
    if (on_tick && seen_cycles == FAULT_SEEN_LATEST) log.ends_reached[kind][1]++;
  endtask

  task automatic expect_fault_after(time start, watch_e kind, string what);
    int unsigned faults_before;
    time         latest;
    faults_before = fault_pulses;
    latest = start + time'(FAULT_SEEN_LATEST + WATCHDOG_SLACK) * time'(bist_period());
    while (fault_pulses == faults_before && $time <= latest) @(posedge bist_clk);
    log.expect_true(fault_pulses == faults_before + 1, {what, ": no fault_set"});
    check_report(start, kind, what);
    bist_cycles(REPORT_LATEST / 4);
    log.expect_true(fault_pulses == faults_before + 1, {what, ": fault_set more than once"});
    log.watchdog_faults++;
  endtask

  // scenarios
  task automatic functional_resets();
    repeat ($urandom_range(
        4, 1
    )) begin
      #($urandom_range(4 * bist_period(), 1));
      engine_reset($urandom_range(3 * bist_period(), 10), 1'b1);
      log.functional_resets++;
    end
  endtask

  task automatic test_session();
    int unsigned rises_before;
    int unsigned expected;
    int unsigned faults_before;
    faults_before = fault_pulses;
    if ($urandom_range(3, 0) == 0) toggle_test_mode();
    else enter_test_mode();
    #1;
    rises_before = dom_rises;
    expected = 0;
    repeat ($urandom_range(
        8, 2
    )) begin
      if ($urandom_range(1, 0) == 0) begin
        int unsigned length = $urandom_range(12, 1);
        shift_burst(length);
        expected += length;
      end else begin
        int unsigned pulses = $urandom_range(MAX_PULSES - 1, 0);
        bit after_shift = $urandom_range(1, 0) == 1;
        capture(pulses, after_shift);
        expected += pulses + (after_shift ? 2 : 1);
      end
      bist_cycles($urandom_range(3, 0));
    end
    log.expect_true(dom_rises - rises_before == expected, "dom_clk pulses in test session");
    log.expect_true(fault_pulses == faults_before, "fault_set in a clean test session");
    if ($urandom_range(3, 0) == 0) begin
      // reset at a random point, possibly in the middle of a capture
      if ($urandom_range(1, 0) == 1) begin
        pulse_count = PULSE_FIELD_WIDTH'($urandom_range(MAX_PULSES - 1, 0));
        @(posedge bist_clk);
        capture_req <= 1'b1;
      end
      #($urandom_range(12 * bist_period(), 1));
      in_capture = 1'b0;
      engine_reset($urandom_range(3 * bist_period(), 10), 1'b0);
      log.test_resets++;
    end else if ($urandom_range(2, 0) == 0) begin
      leave_while_shifting();
    end else begin
      leave_test_mode();
    end
  endtask

  task automatic stopped_func_clk();
    time start;
    @(negedge func_clk);
    func_running  = 1'b0;
    compare_armed = 1'b0;
    start_edge(WATCH_MODE);
    test_mode <= 1'b1;
    start = $time;
    expect_fault_after(start, WATCH_MODE, "stopped func_clk");
    log.expect_true(test_ack === 1'b0, "test_ack with func_clk stopped");
    func_running = 1'b1;
    enter_test_mode();
    shift_burst(3);
    leave_test_mode();
  endtask

  // After a test-mode report, a further change of test_mode with the clock still stopped
  // restarts the watchdog from its own edge and is reported again.
  task automatic stuck_mode_restarted();
    int unsigned faults_before;
    time         start;
    @(negedge func_clk);
    func_running  = 1'b0;
    compare_armed = 1'b0;
    faults_before = fault_pulses;
    start_edge(WATCH_MODE);
    test_mode <= 1'b1;
    start = $time;
    expect_fault_after(start, WATCH_MODE, "stuck entry");
    log.expect_true(mode_open === 1'b0, "stuck entry: mode_open high after the fault");
    bist_cycles($urandom_range(200, 1));

    start_edge(WATCH_MODE);
    test_mode <= 1'b0;
    start = $time;
    #1;
    log.expect_true(mode_open === 1'b1, "stuck leave: mode_open low");
    expect_fault_after(start, WATCH_MODE, "stuck leave");
    log.expect_true(mode_open === 1'b0, "stuck leave: mode_open high after the fault");
    log.expect_true(fault_pulses == faults_before + 2, "stuck entry and leave: fault_set count");
    log.expect_true(test_ack === 1'b0, "stuck entry and leave: test_ack with func_clk stopped");

    // the late handshake ends in functional mode
    func_running = 1'b1;
    #(12 * bist_period() + 12 * func_period());
    finish_leave();
    bist_cycles(4);
    log.expect_true(test_ack === 1'b0 && mode_open === 1'b0,
                    "stuck entry and leave: not back in functional mode");
    log.expect_true(fault_pulses == faults_before + 2,
                    "stuck entry and leave: fault_set after the clock resumed");
    log.mode_restarts++;

    enter_test_mode();
    shift_burst(2);
    leave_test_mode();
  endtask

  task automatic done_never_falls();
    int unsigned rises_before;
    int unsigned pulses;
    time         start;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 0);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    @(posedge bist_clk);
    capture_req <= 1'b1;
    wait (capture_done === 1'b1);
    @(negedge func_clk);
    func_running = 1'b0;
    start_edge(WATCH_FALL);
    capture_req <= 1'b0;
    start = $time;
    expect_fault_after(start, WATCH_FALL, "done never falls");
    log.expect_true(done_fault === 1'b1 && capture_done === 1'b1, "done_fault not held");

    // the slow gate stays shut while done is stuck
    #1;
    rises_before = dom_rises;
    @(posedge bist_clk);
    shift_en <= 1'b1;
    bist_cycles(4);
    shift_en <= 1'b0;
    bist_cycles(2);
    log.expect_true(dom_rises == rises_before, "slow gate open with done stuck");

    func_running = 1'b1;
    bist_cycles(8);
    #(8 * func_period());
    log.expect_true(capture_done === 1'b0 && done_fault === 1'b0, "done_fault not cleared");
    shift_burst(2);
    leave_test_mode();
  endtask

  task automatic withdrawn_capture();
    int unsigned rises_before;
    int unsigned pulses;
    int unsigned faults_before;
    time         start;
    time         deadline;
    bit          past_watchdog;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 0);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    faults_before = fault_pulses;
    @(negedge func_clk);
    func_running = 1'b0;
    @(posedge bist_clk);
    capture_req <= 1'b1;

    // A hold of many ticks checks that the falling edge restarts the watchdog. The alignment to
    // a tick below can add up to TICK_CYCLES, and the whole hold must end before the request's
    // own watchdog can report.
    if ($urandom_range(1, 0) == 1) bist_cycles($urandom_range(20, 1));
    else bist_cycles($urandom_range(REPORT_EARLIEST - 8 - TICK_CYCLES, TICK_CYCLES));
    past_watchdog = $urandom_range(1, 0) == 1;
    if (past_watchdog) start_edge(WATCH_FALL);
    else @(posedge bist_clk);
    capture_req <= 1'b0;
    start = $time;
    if (past_watchdog) begin
      expect_fault_after(start, WATCH_FALL, "withdrawn capture");
      log.expect_true(done_fault === 1'b1, "done_fault not set for a withdrawn capture");
    end else begin
      bist_cycles($urandom_range(60, 4));
    end

    // the slow gate stays shut until the fast side has answered
    #1;
    rises_before = dom_rises;
    @(posedge bist_clk);
    shift_en <= 1'b1;
    bist_cycles(4);
    shift_en <= 1'b0;
    bist_cycles(2);
    log.expect_true(dom_rises == rises_before, "slow gate open with a capture outstanding");

    func_running = 1'b1;
    deadline = $time + 12 * bist_period() + pulses * func_period() + 12 * func_period();
    while (capture_done !== 1'b1 && $time < deadline) @(posedge bist_clk);
    log.expect_true(capture_done === 1'b1, "withdrawn capture not answered");
    deadline = $time + 8 * bist_period() + 8 * func_period();
    while (capture_done !== 1'b0 && $time < deadline) @(posedge bist_clk);
    bist_cycles(2);
    log.expect_true(capture_done === 1'b0 && done_fault === 1'b0, "withdrawn capture not closed");
    log.expect_true(dom_rises - rises_before == pulses + 1, "pulses of a withdrawn capture");
    log.expect_true(fault_pulses == faults_before + (past_watchdog ? 1 : 0),
                    "fault_set count for a withdrawn capture");
    shift_burst(2);
    leave_test_mode();
  endtask

  // The request is held like the engine holds it, until done or done_fault. With
  // restart_late the clock comes back near the watchdog limit, so done and the fault race.
  task automatic capture_on_stopped_clock(bit restart_late);
    int unsigned rises_before;
    int unsigned pulses;
    int unsigned faults_before;
    int unsigned watch_cycles;
    int unsigned answer_cycles;
    time         start;
    int unsigned report_cycles;
    time         restart_at;
    time         latest;
    time         deadline;
    bit          faulted;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 0);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    faults_before = fault_pulses;
    @(negedge func_clk);
    func_running = 1'b0;
    #1;
    rises_before = dom_rises;
    if (restart_late) @(posedge bist_clk);
    else start_edge(WATCH_RISE);
    capture_req <= 1'b1;
    start = $time;
    watch_cycles = FAULT_SEEN_LATEST + WATCHDOG_SLACK;

    // the countdown gives the cycle of the next tick, so the restart lands near the report
    report_cycles = tick_countdown + REPORT_EARLIEST;
    restart_at = start + $urandom_range(report_cycles + 8, report_cycles - 8) * bist_period();
    latest = start + watch_cycles * bist_period();
    while (capture_done !== 1'b1 && done_fault !== 1'b1 && $time <= latest) begin
      if (restart_late && $time >= restart_at) func_running = 1'b1;
      @(posedge bist_clk);
    end
    capture_req <= 1'b0;
    #1;
    faulted = done_fault === 1'b1;
    log.expect_true(faulted || (restart_late && capture_done === 1'b1),
                    "stopped capture: request neither answered nor faulted");
    if (faulted) check_report(start, WATCH_RISE, "stopped capture");

    if (!restart_late) begin
      log.expect_true(fault_pulses == faults_before + 1, "stopped capture: no fault_set");

      // the slow gate stays shut and the fault stays put while the clock is stopped
      @(posedge bist_clk);
      shift_en <= 1'b1;
      bist_cycles(4);
      shift_en <= 1'b0;
      bist_cycles(REPORT_LATEST + WATCHDOG_SLACK);
      log.expect_true(dom_rises == rises_before, "stopped capture: slow gate open after the fault");
      log.expect_true(done_fault === 1'b1 && fast_idle === 1'b1,
                      "stopped capture: done_fault not held");
    end

    // the fast side answers the withdrawn request on its own gate
    capture_rise_seen = 1'b0;
    in_capture = 1'b1;
    func_running = 1'b1;
    answer_cycles = pulses + 16;
    deadline = $time + 16 * bist_period() + answer_cycles * func_period();
    while ((capture_done !== 1'b0 || done_fault !== 1'b0 || fast_idle !== 1'b1) && $time < deadline)
      @(posedge bist_clk);
    bist_cycles(2);
    in_capture = 1'b0;
    log.expect_true(capture_done === 1'b0 && done_fault === 1'b0 && fast_idle === 1'b1,
                    "stopped capture: fault not cleared after the clock restarted");
    log.expect_true(dom_rises - rises_before == pulses + 1, $sformatf(
                    "stopped capture: %0d pulses for PULSES %0d", dom_rises - rises_before, pulses
                    ));
    log.expect_true(fault_pulses == faults_before + (faulted ? 1 : 0),
                    "stopped capture: fault_set count");
    if (faulted) log.watchdog_faults++;
    if (restart_late) begin
      log.late_restarts++;
      if (!faulted) log.late_answers++;
    end

    capture($urandom_range(MAX_PULSES - 1, 0), 1'b0);
    shift_burst(2);
    leave_test_mode();
  endtask

  // Done falls and idle rises at one func_clk edge, and either bit may cross a cycle after the
  // other. One of them is held on its extra synchronizer flop for a whole capture, and the
  // shift starts in the cycle after done is seen low, as after a last capture-window cycle.
  task automatic done_idle_out_of_step(bit idle_late);
    int unsigned pulses;
    int unsigned length;
    int unsigned rises_before;
    int unsigned answer_cycles;
    time         deadline;
    bit          apart;
    enter_test_mode();
    pulses = $urandom_range(MAX_PULSES - 1, 0);
    length = $urandom_range(4, 1);
    pulse_count = PULSE_FIELD_WIDTH'(pulses);
    answer_cycles = pulses + 12;
    bist_cycles(4);

    // Both bits are steady, so moving one onto its extra flop drops no transition. The
    // output is forced rather than the choice, which is a variable of the synchronizer model.
    @(negedge bist_clk);
    if (idle_late)
      force dut.u_to_slow_sync.q = (dut.u_to_slow_sync.stage[SYNC_LAST] & ~SYNC_IDLE_LATE) |
          (dut.u_to_slow_sync.extra & SYNC_IDLE_LATE);
    else
      force dut.u_to_slow_sync.q = (dut.u_to_slow_sync.stage[SYNC_LAST] & ~SYNC_DONE_LATE) |
          (dut.u_to_slow_sync.extra & SYNC_DONE_LATE);

    // the request is dropped at the edge that first sees done, as the engine drops it
    @(posedge bist_clk);
    capture_req <= 1'b1;
    #1;
    rises_before = dom_rises;
    capture_rise_seen = 1'b0;
    in_capture = 1'b1;
    deadline = $time + 12 * bist_period() + answer_cycles * func_period();
    do @(posedge bist_clk); while (capture_done !== 1'b1 && $time < deadline);
    log.expect_true(capture_done === 1'b1, "out of step: done not raised");
    capture_req <= 1'b0;

    // each edge reads the levels of the cycle that it ends
    apart = 1'b0;
    deadline = $time + 12 * bist_period() + 12 * func_period();
    do begin
      @(posedge bist_clk);
      if (idle_late) apart |= dut.u_to_slow_sync.q[SYNC_DONE] === 1'b0 && fast_idle === 1'b0;
      else apart |= dut.u_to_slow_sync.q[SYNC_DONE] === 1'b1 && fast_idle === 1'b1;
    end while (capture_done !== 1'b0 && $time < deadline);
    log.expect_true(capture_done === 1'b0, "out of step: done not dropped");
    log.expect_true(fast_idle === 1'b1, "out of step: done reported low before idle was seen");
    log.expect_true(apart, $sformatf(
                    "out of step: %s not seen a cycle late", idle_late ? "idle" : "done"));
    if (apart) log.out_of_step[idle_late]++;
    in_capture = 1'b0;
    log.expect_true(
        dom_rises - rises_before == pulses + 1, $sformatf(
        "out of step: %0d capture pulses for PULSES %0d", dom_rises - rises_before, pulses));

    // shift in the very next cycle
    shift_burst(length, 1'b1);

    bist_cycles(2);
    @(negedge bist_clk);
    release dut.u_to_slow_sync.q;
    leave_test_mode();
  endtask

  initial begin
    int unsigned seed;
    int unsigned assertions;
    plan = new();
    log = new();
    assertions = sim_errors_watch();
    if (assertions == 0)
      $fatal(1, "TEST FAILED clock_controller: no assertion of the design can be watched");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 24;
    glitch_armed  = 1'b0;
    compare_armed = 1'b0;
    pulse_count   = '0;
    drive_idle();
    bist_rst_n = 1'b0;

    for (int unsigned round = 0; round < rounds; round++) begin
      new_clock_plan(plan_e'(round % 4));
      functional_resets();
      repeat ($urandom_range(
          4, 2
      )) begin
        test_session();
        functional_resets();
      end
      done_idle_out_of_step(round % 2 == 0);
      if (round % 4 == 1) stopped_func_clk();
      if (round % 4 == 2) done_never_falls();
      if (round % 4 != 0) withdrawn_capture();
      capture_on_stopped_clock(1'b0);
      capture_on_stopped_clock(1'b1);
      capture_stopped_mid_train();
      left_in_mid_train();
      held_count_rewrite(round % REWRITE_PHASES);
      leave_with_open_request();
      if (round % 2 == 1) stuck_mode_and_capture();
      if (round % 4 == 3) stuck_mode_restarted();
    end

    $display("captures per PULSES: %0d %0d %0d %0d", log.captures[0], log.captures[1],
             log.captures[2], log.captures[3]);
    $display("shifts %0d, mode switches %0d, functional resets %0d, test mode resets %0d",
             log.shifts, log.mode_switches, log.functional_resets, log.test_resets);
    $display("watchdog faults %0d, restarts at the limit answered %0d of %0d", log.watchdog_faults,
             log.late_answers, log.late_restarts);
    $display("mid-train stops %0d, stuck mode and capture %0d, open requests left %0d",
             log.mid_train_stops, log.double_faults, log.discarded_requests);
    $display("test-mode watchdog restarts %0d, test mode left in mid-train %0d", log.mode_restarts,
             log.mid_train_leaves);
    $display("done and idle out of step, idle late %0d, done late %0d", log.out_of_step[1],
             log.out_of_step[0]);
    log.expect_true(log.out_of_step[0] != 0 && log.out_of_step[1] != 0,
                    "done and idle not seen out of step in both orders");
    foreach (log.held_rewrites[phase]) begin
      $display("held count rewrites at phase %0d: %0d", phase, log.held_rewrites[phase]);
      log.expect_true(log.held_rewrites[phase] != 0, $sformatf(
                      "held count: no rewrite at phase %0d", phase));
    end
    foreach (log.ends_reached[kind]) begin
      watch_e watch;
      watch = watch_e'(kind);
      $display("%s reports at the earliest cycle %0d, at the latest %0d", watch.name(),
               log.ends_reached[kind][0], log.ends_reached[kind][1]);
      log.expect_true(log.ends_reached[kind][0] != 0 && log.ends_reached[kind][1] != 0, {
                      watch.name(), ": an end of the report range not reached"});
    end
    $display("checks %0d, errors %0d, assertion failures %0d, bist_clk cycles %0d", log.checks,
             log.errors, sim_errors_seen(), bist_cycle_count);
    if (log.errors + sim_errors_seen() != 0)
      $fatal(1, "TEST FAILED clock_controller: %s", sim_errors_summary(log.errors));
    $display("TEST PASSED clock_controller");
    $finish;
  end

endmodule
