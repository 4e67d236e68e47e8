module tb_sequencer;
  timeunit 1ps; timeprecision 1ps;

  import clb_pkg::*;
  import sim_errors_pkg::*;

  localparam int unsigned NUM_CHAINS = 128;
  localparam int unsigned NUM_CHANNELS = 4;
  localparam int unsigned NUM_DOMAINS = 4;
  localparam int unsigned HALF_PERIOD = 1250;
  localparam int unsigned FAULT_DELAY = 20;
  localparam int unsigned MAX_RUN_CYCLES = 20000;
  localparam int unsigned WATCHDOG_CYCLES = 50_000;
  localparam int unsigned CODE_WIDTH = mask_code_width(NUM_CHAINS);

  typedef logic [NUM_DOMAINS-1:0] domain_mask_t;
  typedef logic [NUM_CHAINS-1:0] chain_mask_t;
  typedef logic [CODE_WIDTH-1:0] code_t;

  typedef enum int {
    STEP_NONE,
    STEP_START,
    STEP_LOAD,
    STEP_FILL,
    STEP_SETTLE_HIGH,
    STEP_SHIFT,
    STEP_SHIFT_COMPACT,
    STEP_SETTLE_LOW,
    STEP_WINDOW,
    STEP_TAKE,
    STEP_COMPARE,
    STEP_WAIT,
    STEP_INIT_FIRST,
    STEP_INIT,
    STEP_SCAN
  } step_e;

  // one observed cycle
  typedef struct {
    logic                    cut_scan_en;
    logic                    test_active;
    logic                    shift_en;
    datapath_ctrl_t          ctrl;
    domain_mask_t            request;
    domain_mask_t            done;
    domain_mask_t            fault;
    sequencer_status_t       status;
    logic [NUM_CHANNELS-1:0] channel_data;
    logic [NUM_CHANNELS-1:0] scan_in;
    logic                    stop;
    chain_mask_t             chain_out;
    logic [NUM_CHANNELS-1:0] scan_out;
  } cycle_t;

  // run configuration
  class run_config;
    test_mode_e                     mode;
    int unsigned                    chain_length;
    int unsigned                    settle;
    int unsigned                    window;
    int unsigned                    init_cycles;
    int unsigned                    patterns;
    capture_mode_e                  capture_mode;
    domain_mask_t                   domains;
    logic          [RING_WIDTH-1:0] expect_signature;
    int unsigned                    latency_low;
    int unsigned                    latency_high;

    function new();
      mode             = MODE_LBIST;
      chain_length     = 4;
      settle           = 1;
      window           = 0;
      init_cycles      = mask_code_cycles(NUM_CHAINS, NUM_CHANNELS);
      patterns         = 1;
      capture_mode     = CAPTURE_SEQUENTIAL;
      domains          = '0;
      expect_signature = {$urandom, $urandom};
      latency_low      = 1;
      latency_high     = 4;
    endfunction

    function int unsigned enabled_count();
      int unsigned count = 0;
      for (int d = 0; d < NUM_DOMAINS; d++) count += domains[d];
      return count;
    endfunction

    // a window long enough for every handshake at the slowest latency
    function int unsigned safe_window();
      int unsigned per_domain = 2 * latency_high + 8;
      int unsigned captured = (capture_mode == CAPTURE_ROTATE) ? 1 : enabled_count();
      return captured * per_domain + 2;
    endfunction

    function void pick(test_mode_e run_mode);
      mode         = run_mode;
      chain_length = $urandom_range(12, 1);
      settle       = $urandom_range(3, 0);
      init_cycles  = $urandom_range(5, mask_code_cycles(NUM_CHAINS, NUM_CHANNELS));
      patterns     = $urandom_range(5, 1);
      capture_mode = capture_mode_e'($urandom_range(1, 0));
      domains      = domain_mask_t'($urandom);
      latency_low  = $urandom_range(3, 1);
      latency_high = latency_low + $urandom_range(4, 0);
      window       = (domains == '0) ? $urandom_range(3, 0) : safe_window() + $urandom_range(6, 0);
    endfunction

    function config_t fields();
      config_t c = '0;
      c.mode             = mode;
      c.test_mode        = 1'b1;
      c.chain_length     = CHAIN_LENGTH_WIDTH'(chain_length);
      c.se_settle        = SE_SETTLE_WIDTH'(settle);
      c.init_cycles      = INIT_CYCLES_WIDTH'(init_cycles);
      c.pattern_count    = PATTERN_COUNT_WIDTH'(patterns);
      c.capture_window   = CAPTURE_WINDOW_WIDTH'(window);
      c.capture_mode     = capture_mode;
      c.domain_enable    = MAX_DOMAINS'(domains);
      c.seed             = 64'h1;
      c.expect_signature = expect_signature;
      return c;
    endfunction

    function string describe();
      return $sformatf(
          "mode %0d L %0d S %0d W %0d I %0d P %0d capture %0d domains %b",
          mode,
          chain_length,
          settle,
          window,
          init_cycles,
          patterns,
          capture_mode,
          domains
      );
    endfunction
  endclass

  // expected schedule, built from the cycle rules of the specification
  class schedule;
    step_e step          [$];
    int    commit_at     [$];
    int    window_of     [$];
    int    window_start  [$];
    int    window_end    [$];
    int    sequence_start[$];
    int    sequence_end  [$];
    bit    overrun       [$];
    int    done_cycle;
    int    last_busy;

    function void put(step_e what, int window_index);
      step.push_back(what);
      window_of.push_back(window_index);
    endfunction

    function void capture_sequence(run_config c, int pattern);
      sequence_start.push_back(step.size());
      for (int i = 0; i < c.settle; i++) put(STEP_SETTLE_LOW, -1);
      window_start.push_back(step.size());
      for (int i = 0; i < c.window; i++) put(STEP_WINDOW, pattern);
      window_end.push_back(step.size() - 1);
      for (int i = 0; i < c.settle; i++) put(STEP_SETTLE_HIGH, -1);
      sequence_end.push_back(step.size() - 1);
    endfunction

    // T = 6 + S + P(L + 2S + W) + L from the served START, which is the cycle before this
    // schedule's cycle 0
    function void lbist(run_config c);
      int pattern_length = c.chain_length + 2 * c.settle + c.window;
      put(STEP_START, -1);
      put(STEP_LOAD, -1);
      put(STEP_FILL, -1);
      for (int i = 0; i < c.settle; i++) put(STEP_SETTLE_HIGH, -1);
      for (int p = 0; p < c.patterns; p++) begin
        if (step.size() != 3 + c.settle + p * pattern_length) $fatal(1, "B(p) mismatch");
        for (int i = 0; i < c.chain_length; i++) put(p == 0 ? STEP_SHIFT : STEP_SHIFT_COMPACT, -1);
        capture_sequence(c, p);
      end
      for (int i = 0; i < c.chain_length; i++) put(STEP_SHIFT_COMPACT, -1);
      put(STEP_TAKE, -1);
      put(STEP_COMPARE, -1);
      done_cycle = step.size() - 1;
      last_busy  = done_cycle;
      if (done_cycle + 1 != 5 + c.settle + c.patterns * pattern_length + c.chain_length)
        $fatal(1, "T mismatch");
    endfunction

    // pin[n] is the scan_en level driven during cycle n, and stop ends the run
    function void compressed(run_config c, bit pin[$], int stop);
      int ready;
      int load_start;
      int cycle;
      int pattern = 0;
      bit early = 1'b0;
      put(STEP_START, -1);
      for (int i = 0; i < c.settle; i++) put(STEP_SETTLE_HIGH, -1);
      last_busy = stop;
      done_cycle = -1;

      // ready is the first cycle that can be init cycle 0, which takes the registered pin
      ready = c.settle + 1;
      forever begin
        cycle = ready;
        while (cycle < pin.size() && !pin[cycle-1]) cycle++;
        load_start = cycle;
        while (step.size() < load_start) put(STEP_WAIT, -1);
        if (load_start + c.init_cycles >= pin.size()) break;

        put(STEP_INIT_FIRST, -1);
        for (int i = 1; i < c.init_cycles; i++) put(STEP_INIT, -1);
        cycle = step.size();
        while (cycle < pin.size() && pin[cycle-1]) begin
          put(STEP_SCAN, -1);
          cycle++;
        end
        if (cycle + 2 * c.settle + c.window >= pin.size()) break;

        // t1 + 1
        commit_at.push_back(step.size());
        capture_sequence(c, pattern);
        ready = step.size();
        early = 1'b0;
        for (int n = sequence_start[pattern]; n < ready - 1; n++) early |= pin[n];
        overrun.push_back(early);
        pattern++;
      end
    endfunction
  endclass

  function automatic bit shifts(step_e s);
    return (s == STEP_SHIFT) || (s == STEP_SHIFT_COMPACT) || (s == STEP_SCAN);
  endfunction

  function automatic bit scan_enabled(step_e s);
    case (s)
      STEP_LOAD, STEP_FILL, STEP_SETTLE_HIGH, STEP_SHIFT, STEP_SHIFT_COMPACT, STEP_WAIT,
          STEP_INIT_FIRST, STEP_INIT, STEP_SCAN:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic datapath_ctrl_t strobes(step_e s, bit commit, bit mask_all);
    datapath_ctrl_t c = '0;
    case (s)
      STEP_LOAD: begin
        c.ring_load   = 1'b1;
        c.toggle_load = 1'b1;
        c.misr_clear  = 1'b1;
        c.code_none   = 1'b1;
      end
      STEP_FILL: c.hold_fill = 1'b1;
      STEP_SHIFT, STEP_SHIFT_COMPACT: begin
        c.ring_advance   = 1'b1;
        c.hold_update    = 1'b1;
        c.toggle_advance = 1'b1;
        c.compact_valid  = s == STEP_SHIFT_COMPACT;
      end
      STEP_INIT_FIRST: begin
        c.ring_clear  = 1'b1;
        c.ring_inject = 1'b1;
        c.hold_clear  = 1'b1;
        c.toggle_load = 1'b1;
        c.code_shift  = 1'b1;
      end
      STEP_INIT: begin
        c.ring_advance = 1'b1;
        c.ring_inject  = 1'b1;
        c.hold_fill    = 1'b1;
        c.code_shift   = 1'b1;
      end
      STEP_SCAN: begin
        c.ring_advance   = 1'b1;
        c.ring_inject    = 1'b1;
        c.hold_update    = 1'b1;
        c.toggle_advance = 1'b1;
        c.scan_out_valid = 1'b1;
      end
      default:   ;
    endcase
    c.code_commit   = commit;
    c.code_mask_all = mask_all;
    return c;
  endfunction

  // dut
  logic                                 clk = 1'b0;
  logic                                 rst_n = 1'b0;
  config_t                              cfg = '0;
  logic                                 cmd_start = 1'b0;
  logic                                 cmd_stop = 1'b0;
  logic                                 scan_en = 1'b0;
  logic              [NUM_CHANNELS-1:0] scan_in = '0;
  logic              [NUM_CHANNELS-1:0] channel_data;
  datapath_ctrl_t                       dp_ctrl;
  logic              [  RING_WIDTH-1:0] signature = '0;
  sequencer_status_t                    status;
  logic                                 test_active;
  logic                                 cut_scan_en;
  logic                                 cut_test_mode;
  logic                                 shift_en;
  domain_mask_t                         capture_req;
  domain_mask_t                         capture_done;
  domain_mask_t                         fast_idle;
  domain_mask_t                         test_ack = '1;
  domain_mask_t                         done_fault;
  domain_mask_t                         fault_forced = '0;
  chain_mask_t                          chain_out = '0;
  chain_mask_t                          static_mask = '0;
  chain_mask_t                          masked_out;
  logic              [NUM_CHANNELS-1:0] compacted;
  logic                                 compacted_valid;
  logic              [NUM_CHANNELS-1:0] scan_out;

  always #(HALF_PERIOD) clk = ~clk;

  clb_sequencer #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) u_dut (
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
      .done_fault   (done_fault | fault_forced)
  );

  // response path behind the sequencer, for the unload checks
  clb_xmask #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_xmask (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctrl        (dp_ctrl),
      .channel_data(channel_data),
      .static_mask (static_mask),
      .chain_out   (chain_out),
      .masked_out  (masked_out)
  );

  clb_compactor #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_compactor (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctrl           (dp_ctrl),
      .masked_out     (masked_out),
      .compacted      (compacted),
      .compacted_valid(compacted_valid),
      .scan_out       (scan_out)
  );


  function automatic chain_mask_t random_chains();
    chain_mask_t value;
    for (int i = 0; i < NUM_CHAINS; i += 32) value[i+:32] = $urandom;
    return value;
  endfunction

  // clock controller handshakes with random latency
  int unsigned  latency_low = 1;
  int unsigned  latency_high = 4;
  domain_mask_t slow_domains = '0;
  domain_mask_t stuck_domains = '0;
  domain_mask_t stopped_domains = '0;
  int unsigned  slow_latency = 0;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_domain
    typedef enum int {
      FAST_IDLE,
      FAST_STOPPED,
      FAST_PULSE,
      FAST_DONE,
      FAST_RELEASE
    } fast_e;

    fast_e       state;
    int unsigned remaining;

    function automatic int unsigned latency();
      if (slow_domains[d]) return slow_latency;
      return $urandom_range(latency_high, latency_low);
    endfunction

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state           <= FAST_IDLE;
        remaining       <= 0;
        capture_done[d] <= 1'b0;
        fast_idle[d]    <= 1'b1;
        done_fault[d]   <= 1'b0;
      end else begin
        case (state)
          FAST_IDLE: begin
            if (capture_req[d] && stopped_domains[d]) begin
              state     <= FAST_STOPPED;
              remaining <= 1;
            end else if (capture_req[d]) begin
              state        <= FAST_PULSE;
              remaining    <= latency();
              fast_idle[d] <= 1'b0;
            end
          end
          // a stopped func_clk leaves fast_idle at its old level and answers once it restarts
          FAST_STOPPED: begin
            if (!stopped_domains[d]) begin
              state        <= FAST_PULSE;
              remaining    <= latency();
              fast_idle[d] <= 1'b0;
            end else if (remaining == CLOCK_WATCHDOG_CYCLES - 1) begin
              done_fault[d] <= 1'b1;
            end else begin
              remaining <= remaining + 1;
            end
          end
          FAST_PULSE: begin
            if (remaining <= 1) begin
              state           <= FAST_DONE;
              capture_done[d] <= 1'b1;
              remaining       <= 0;
            end else begin
              remaining <= remaining - 1;
            end
          end
          FAST_DONE: begin
            if (!capture_req[d]) begin
              if (!stuck_domains[d]) begin
                state     <= FAST_RELEASE;
                remaining <= latency();
              end else if (remaining == FAULT_DELAY) begin
                done_fault[d] <= 1'b1;
              end else begin
                remaining <= remaining + 1;
              end
            end
          end
          default: begin
            if (remaining <= 1) begin
              state           <= FAST_IDLE;
              capture_done[d] <= 1'b0;
              done_fault[d]   <= 1'b0;
              fast_idle[d]    <= 1'b1;
            end else begin
              remaining <= remaining - 1;
            end
          end
        endcase
      end
    end
  end

  // restart stopped clocks a few cycles after their fault
  bit          restart_on_fault = 1'b0;
  int unsigned restart_wait = 0;

  always @(negedge clk) begin
    if (!restart_on_fault || (done_fault & stopped_domains) == '0) begin
      restart_wait = 0;
    end else if (restart_wait == 10) begin
      stopped_domains = '0;
    end else begin
      restart_wait++;
    end
  end

  // results
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned check_errors = 0;
  int unsigned assertions_before = 0;
  string       test_name;

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      errors++;
      if (errors < 40) $display("ERROR %s: %s", test_name, what);
    end
  endfunction

  // run driver
  cycle_t trace      [$];
  int     stop_cycle;

  typedef enum int {
    STOP_NEVER,
    STOP_AT_CYCLE,
    STOP_IN_HANDSHAKE
  } stop_e;

  task automatic run(config_t fields, bit pin[$], stop_e stop_kind, int stop_at,
                     logic [RING_WIDTH-1:0] final_signature);
    int idle_cycles = 0;
    bit stopped = 1'b0;
    trace.delete();
    stop_cycle = -1;

    @(negedge clk);
    cfg = fields;
    @(negedge clk);

    // START is served only with test_active set, so a fault left by the last test must close
    for (int n = 0; n < 200 && !test_active; n++) @(negedge clk);
    expect_true(test_active, "test_active clear before START");

    for (int n = 0; n < MAX_RUN_CYCLES; n++) begin
      cycle_t observed;

      @(negedge clk);
      cmd_start = n == 0;
      cmd_stop  = 1'b0;
      if (!stopped && (stop_kind == STOP_AT_CYCLE) && (n == stop_at)) cmd_stop = 1'b1;
      if (!stopped && (stop_kind == STOP_IN_HANDSHAKE) && (n > 0) &&
          (trace[n-1].request != '0) && (trace[n-1].done == '0))
        cmd_stop = 1'b1;
      if (cmd_stop) begin
        stopped    = 1'b1;
        stop_cycle = n;
      end
      scan_en   = (n < pin.size()) ? pin[n] : 1'b0;
      scan_in   = NUM_CHANNELS'($urandom);
      chain_out = random_chains();
      signature = final_signature;

      @(posedge clk);
      observed.cut_scan_en  = cut_scan_en;
      observed.test_active  = test_active;
      observed.shift_en     = shift_en;
      observed.ctrl         = dp_ctrl;
      observed.request      = capture_req;
      observed.done         = capture_done;
      observed.fault        = done_fault;
      observed.status       = status;
      observed.channel_data = channel_data;
      observed.scan_in      = scan_in;
      observed.stop         = cmd_stop;
      observed.chain_out    = chain_out;
      observed.scan_out     = scan_out;
      trace.push_back(observed);
      expect_true(!cut_scan_en || test_active, $sformatf(
                  "cycle %0d cut_scan_en without test_active", n));

      if (n > 0 && !status.busy) idle_cycles++;
      if (idle_cycles == 3) break;
    end

    @(negedge clk);
    cmd_start = 1'b0;
    cmd_stop  = 1'b0;
    scan_en   = 1'b0;
  endtask

  // checks against the expected schedule
  function automatic void check_schedule(schedule s, run_config c, int last);
    for (int n = 0; n <= last && n < trace.size(); n++) begin
      step_e          what = (n < s.step.size()) ? s.step[n] : STEP_NONE;
      bit             commit = 1'b0;
      bit             mask_all = (n == 1) && (c.mode == MODE_COMPRESSED);
      datapath_ctrl_t wanted;
      foreach (s.commit_at[i]) commit |= s.commit_at[i] == n;
      wanted = strobes(what, commit, mask_all);
      expect_true(trace[n].ctrl == wanted, $sformatf(
                  "cycle %0d step %s strobes %h, expected %h", n, what.name(), trace[n].ctrl, wanted
                  ));
      expect_true(trace[n].cut_scan_en == scan_enabled(what), $sformatf(
                  "cycle %0d step %s cut_scan_en %b", n, what.name(), trace[n].cut_scan_en));
      expect_true(trace[n].shift_en == shifts(what), $sformatf(
                  "cycle %0d step %s shift_en %b", n, what.name(), trace[n].shift_en));
      expect_true(trace[n].status.busy == (n > 0), $sformatf(
                  "cycle %0d busy %b", n, trace[n].status.busy));
      expect_true(trace[n].status.capture_timeout_set == 1'b0, $sformatf(
                  "cycle %0d unexpected timeout", n));
      if (n > 0)
        expect_true(trace[n].channel_data == trace[n-1].scan_in, $sformatf(
                    "cycle %0d channel data", n));
    end
  endfunction

  // requests stay inside windows, in the specified order, and close within them
  function automatic void check_captures(schedule s, run_config c, int windows);
    domain_mask_t enabled_list[$];
    for (int d = 0; d < NUM_DOMAINS; d++)
    if (c.domains[d]) enabled_list.push_back(domain_mask_t'(1) << d);

    for (int n = 1; n < trace.size(); n++) begin
      int window = (n - 1 < s.window_of.size()) ? s.window_of[n-1] : -1;
      if (trace[n].request != '0)
        expect_true(window >= 0 && s.window_of[n] == window, $sformatf(
                    "cycle %0d request %b outside a window", n, trace[n].request));
    end

    for (int p = 0; p < windows; p++) begin
      domain_mask_t wanted[$];
      domain_mask_t seen  [$];
      if (c.capture_mode == CAPTURE_SEQUENTIAL) wanted = enabled_list;
      else if (enabled_list.size() != 0) wanted.push_back(enabled_list[p%enabled_list.size()]);
      for (int n = s.window_start[p]; n <= s.window_end[p] + 1 && n < trace.size(); n++) begin
        domain_mask_t rose = trace[n].request & ~trace[n-1].request;
        if (rose != '0) seen.push_back(rose);
      end
      expect_true(same_order(seen, wanted), $sformatf(
                  "window %0d captured %p, expected %p", p, seen, wanted));
      if (s.window_end[p] < trace.size())
        expect_true(trace[s.window_end[p]].done == '0, $sformatf("window %0d ends with done high", p
                    ));
    end
  endfunction

  function automatic bit same_order(domain_mask_t seen[$], domain_mask_t wanted[$]);
    if (seen.size() != wanted.size()) return 1'b0;
    foreach (seen[i]) if (seen[i] != wanted[i]) return 1'b0;
    return 1'b1;
  endfunction

  function automatic void check_quiet(int from, int to);
    for (int n = from; n <= to && n < trace.size(); n++)
    expect_true(!trace[n].cut_scan_en && !trace[n].shift_en && trace[n].ctrl == '0, $sformatf(
                "cycle %0d active while the run ends", n));
  endfunction

  function automatic void check_end(int last_busy, bit with_result, bit pass, int windows);
    int first_idle = last_busy + 1;
    for (int n = 1; n < trace.size(); n++) begin
      expect_true(trace[n].status.busy == (n <= last_busy), $sformatf(
                  "cycle %0d busy %b, last busy cycle %0d", n, trace[n].status.busy, last_busy));
      expect_true(trace[n].status.done_set == (with_result && n == last_busy), $sformatf(
                  "cycle %0d done_set %b", n, trace[n].status.done_set));
      if (n > last_busy) begin
        expect_true(!trace[n].cut_scan_en && !trace[n].shift_en && trace[n].ctrl == '0, $sformatf(
                    "cycle %0d outputs active while idle", n));
      end
    end
    if (with_result && last_busy < trace.size())
      expect_true(trace[last_busy].status.pass == pass, $sformatf(
                  "pass %b, expected %b", trace[last_busy].status.pass, pass));
    if (first_idle < trace.size()) begin
      // counted from the served START, one cycle before cmd_start
      expect_true(
          trace[first_idle].status.run_cycles == DATA_WIDTH'(first_idle + 1), $sformatf(
          "run cycles %0d, expected %0d", trace[first_idle].status.run_cycles, first_idle + 1));
      expect_true(
          trace[first_idle].status.pattern_index == PATTERN_COUNT_WIDTH'(windows), $sformatf(
          "pattern index %0d, expected %0d", trace[first_idle].status.pattern_index, windows));
    end else begin
      expect_true(1'b0, "run did not end");
    end
  endfunction

  // chains masked by a mask code, from the operation table
  function automatic chain_mask_t code_chains(code_t code);
    mask_op_e    op = mask_op_e'(code[CODE_WIDTH-1-:MASK_OP_WIDTH]);
    int unsigned index = int'(code[CODE_WIDTH-MASK_OP_WIDTH-1:0]);
    chain_mask_t selected = '0;
    if (index < NUM_CHAINS) selected[index] = 1'b1;
    case (op)
      MASK_OP_MASK_ONE: return selected;
      MASK_OP_OBSERVE_ONE: return ~selected;
      MASK_OP_MASK_ALL: return '1;
      default: return '0;
    endcase
  endfunction

  // scan_out two cycles after each shift, masked by the code committed before it
  function automatic void check_unload(schedule s, int last);
    logic  [NUM_CHANNELS-1:0] expected    [] = new[trace.size()];
    code_t                    shadow = '0;
    code_t                    active = '1;
    foreach (expected[n]) expected[n] = '0;

    for (int n = 1; n <= last && n < trace.size() && n < s.step.size(); n++) begin
      if (s.step[n] == STEP_SCAN && n + 2 < trace.size()) begin
        chain_mask_t seen = trace[n].chain_out & ~(code_chains(active) | static_mask);
        for (int c = 0; c < NUM_CHAINS; c++) expected[n+2][c%NUM_CHANNELS] ^= seen[c];
      end
      if (s.step[n] == STEP_INIT_FIRST || s.step[n] == STEP_INIT)
        shadow = CODE_WIDTH'({shadow, trace[n-1].scan_in});
      foreach (s.commit_at[i]) if (s.commit_at[i] == n) active = shadow;
    end

    foreach (trace[n])
    expect_true(trace[n].scan_out == expected[n], $sformatf(
                "cycle %0d scan_out %h, expected %h", n, trace[n].scan_out, expected[n]));
  endfunction

  function automatic void check_scan_out_quiet();
    foreach (trace[n])
    expect_true(trace[n].scan_out == '0, $sformatf(
                "cycle %0d scan_out %h outside compressed mode", n, trace[n].scan_out));
  endfunction

  function automatic int count_compacts();
    int count = 0;
    foreach (trace[n]) count += trace[n].ctrl.compact_valid;
    return count;
  endfunction

  // every open handshake holds busy, and the end follows the last one closing
  function automatic int closing_cycle(int from);
    domain_mask_t seen = '0;
    for (int n = 0; n < trace.size(); n++) begin
      domain_mask_t open = trace[n].request | (seen & trace[n].done & ~trace[n].fault);
      if (n >= from && open == '0) return n;
      seen = (seen | trace[n].request) & trace[n].done;
    end
    return -1;
  endfunction

  function automatic void check_no_request_after(int from);
    for (int n = from + 1; n < trace.size(); n++)
    expect_true((trace[n].request & ~trace[n-1].request) == '0, $sformatf(
                "cycle %0d request raised after the run ended", n));
  endfunction

  // assertion failures count against the test that was running
  task automatic finish_test();
    int unsigned assertion_failures;
    assertion_failures = sim_errors_seen() - assertions_before;
    assertions_before  = sim_errors_seen();
    if (errors + assertion_failures == 0) tests_passed++;
    else tests_failed++;
    $display("%s %s (%0d checks, %0d errors, %0d assertion failures)",
             errors + assertion_failures == 0 ? "PASS" : "FAIL", test_name, checks, errors,
             assertion_failures);
    check_errors += errors;
    errors = 0;
    checks = 0;
    slow_domains = '0;
    stuck_domains = '0;
  endtask

  // register file in front of a second sequencer, for the command and test-mode rules
  logic                                 tap_req = 1'b0;
  logic                                 apb_req = 1'b0;
  access_req_t                          tap_payload = '0;
  access_req_t                          apb_payload = '0;
  // both stand-in requesters start in reset, which raises their flush requests
  logic                                 tap_flush_req = 1'b1;
  logic                                 apb_flush_req = 1'b1;
  logic                                 tap_ack;
  logic                                 tap_armed;
  logic                                 tap_flush_ack;
  logic                                 tap_serve_toggle;
  access_rsp_t                          tap_rsp;
  logic                                 apb_ack;
  logic                                 apb_armed;
  logic                                 apb_flush_ack;
  logic                                 apb_serve_toggle;
  access_rsp_t                          apb_rsp;
  config_t                              engine_cfg;
  chain_mask_t                          engine_static_mask;
  logic                                 engine_start;
  logic                                 engine_stop;
  sequencer_status_t                    engine_status;
  logic                                 engine_test_active;
  domain_mask_t                         engine_test_ack;
  domain_mask_t                         engine_mode_open;
  domain_mask_t                         engine_request;
  logic                                 engine_irq;
  logic                                 engine_safe;
  logic                                 engine_done;
  logic                                 engine_pass;
  logic              [NUM_CHANNELS-1:0] engine_channel_data;
  datapath_ctrl_t                       engine_ctrl;
  logic                                 engine_scan_en;
  logic                                 engine_cut_test_mode;
  logic                                 engine_shift_en;

  clb_csr #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS),
      .NUM_LANES   (8),
      .NUM_IO      (16)
  ) u_csr (
      .clk             (clk),
      .rst_n           (rst_n),
      .tap_req         (tap_req),
      .tap_payload     (tap_payload),
      .tap_flush_req   (tap_flush_req),
      .tap_ack         (tap_ack),
      .tap_armed       (tap_armed),
      .tap_flush_ack   (tap_flush_ack),
      .tap_serve_toggle(tap_serve_toggle),
      .tap_rsp         (tap_rsp),
      .apb_req         (apb_req),
      .apb_payload     (apb_payload),
      .apb_flush_req   (apb_flush_req),
      .apb_ack         (apb_ack),
      .apb_armed       (apb_armed),
      .apb_flush_ack   (apb_flush_ack),
      .apb_serve_toggle(apb_serve_toggle),
      .apb_rsp         (apb_rsp),
      .cfg             (engine_cfg),
      .static_mask     (engine_static_mask),
      .cmd_start       (engine_start),
      .cmd_stop        (engine_stop),
      .seq_status      (engine_status),
      .signature       ('0),
      .test_active     (engine_test_active),
      .clock_fault_set ('0),
      .mode_open       (engine_mode_open),
      .irq_status      (engine_irq),
      .lbist_safe      (engine_safe),
      .bist_done       (engine_done),
      .bist_pass       (engine_pass)
  );

  clb_sequencer #(
      .NUM_CHAINS  (NUM_CHAINS),
      .NUM_CHANNELS(NUM_CHANNELS),
      .NUM_DOMAINS (NUM_DOMAINS)
  ) u_engine_sequencer (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (engine_cfg),
      .cmd_start    (engine_start),
      .cmd_stop     (engine_stop),
      .scan_en      (1'b0),
      .scan_in      ('0),
      .channel_data (engine_channel_data),
      .dp_ctrl      (engine_ctrl),
      .signature    ('0),
      .status       (engine_status),
      .test_active  (engine_test_active),
      .cut_scan_en  (engine_scan_en),
      .cut_test_mode(engine_cut_test_mode),
      .shift_en     (engine_shift_en),
      .capture_req  (engine_request),
      .capture_done ('0),
      .fast_idle    ('1),
      .test_ack     (engine_test_ack),
      .done_fault   ('0)
  );

  // test-mode handshake of each domain, with its own delay
  domain_mask_t acknowledged_mode = '0;
  int unsigned  mode_delay             [NUM_DOMAINS];
  int unsigned  mode_wait              [NUM_DOMAINS];

  initial foreach (mode_delay[d]) mode_delay[d] = 3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acknowledged_mode <= '0;
      foreach (mode_wait[d]) mode_wait[d] <= 0;
    end else begin
      foreach (mode_wait[d]) begin
        if (engine_cfg.test_mode == acknowledged_mode[d]) begin
          mode_wait[d] <= 0;
        end else if (mode_wait[d] + 1 >= mode_delay[d]) begin
          acknowledged_mode[d] <= engine_cfg.test_mode;
          mode_wait[d]         <= 0;
        end else begin
          mode_wait[d] <= mode_wait[d] + 1;
        end
      end
    end
  end

  assign engine_mode_open = {NUM_DOMAINS{engine_cfg.test_mode}} ^ acknowledged_mode;
  assign engine_test_ack  = {NUM_DOMAINS{engine_cfg.test_mode}} & acknowledged_mode;

  // command monitor
  // The acknowledge rises at the edge that ends the serving cycle, so an accepted START must
  // reach the sequencer in the first cycle in which the acknowledge reads high.
  int unsigned start_pulses = 0;
  int unsigned stop_pulses = 0;
  bit          tap_ack_seen = 1'b0;
  bit          apb_ack_seen = 1'b0;
  logic        tap_first_cycle_start;
  logic        apb_first_cycle_start;
  logic        tap_first_cycle_active;
  logic        apb_first_cycle_active;

  always @(posedge clk) begin
    start_pulses += engine_start;
    stop_pulses += engine_stop;
    if (tap_ack && !tap_ack_seen) begin
      tap_first_cycle_start  = engine_start;
      tap_first_cycle_active = engine_test_active;
    end
    if (apb_ack && !apb_ack_seen) begin
      apb_first_cycle_start  = engine_start;
      apb_first_cycle_active = engine_test_active;
    end
    tap_ack_seen = tap_ack;
    apb_ack_seen = apb_ack;
    if (engine_scan_en && !engine_test_active) begin
      errors++;
      $display("ERROR %s: cut_scan_en without test_active", test_name);
    end
  end

  task automatic reg_access(bit from_tap, bit write, word_addr_t addr, logic [DATA_WIDTH-1:0] data,
                            output access_rsp_t rsp);
    access_req_t payload;
    payload = '{write: write, addr: addr, wdata: data, wstrb: '1};
    if (from_tap) begin
      tap_payload = payload;
      tap_req     = 1'b1;
      while (!tap_ack) @(negedge clk);
      rsp     = tap_rsp;
      tap_req = 1'b0;
      while (tap_ack) @(negedge clk);
    end else begin
      apb_payload = payload;
      apb_req     = 1'b1;
      while (!apb_ack) @(negedge clk);
      rsp     = apb_rsp;
      apb_req = 1'b0;
      while (apb_ack) @(negedge clk);
    end
  endtask

  task automatic reg_write(bit from_tap, word_addr_t addr, logic [DATA_WIDTH-1:0] data,
                           bit want_error = 1'b0);
    access_rsp_t rsp;
    reg_access(from_tap, 1'b1, addr, data, rsp);
    expect_true(rsp.error == want_error, $sformatf(
                "write %h to %h from %s, error %b", data, addr, from_tap ? "tap" : "apb", rsp.error
                ));
  endtask

  task automatic reg_read(bit from_tap, word_addr_t addr, output logic [DATA_WIDTH-1:0] data);
    access_rsp_t rsp;
    reg_access(from_tap, 1'b0, addr, '0, rsp);
    expect_true(!rsp.error, $sformatf("read of %h ends with an error", addr));
    data = rsp.rdata;
  endtask

  // two writes presented to the engine in one cycle, or the second one cycle later
  task automatic write_pair(word_addr_t tap_addr, logic [DATA_WIDTH-1:0] tap_data, bit tap_error,
                            word_addr_t apb_addr, logic [DATA_WIDTH-1:0] apb_data, bit apb_error,
                            int apb_lag);
    fork
      reg_write(1'b1, tap_addr, tap_data, tap_error);
      begin
        repeat (apb_lag) @(negedge clk);
        reg_write(1'b0, apb_addr, apb_data, apb_error);
      end
    join
  endtask

  localparam logic [DATA_WIDTH-1:0] START = DATA_WIDTH'(1) << COMMAND_START_BIT;
  localparam logic [DATA_WIDTH-1:0] STOP = DATA_WIDTH'(1) << COMMAND_STOP_BIT;
  localparam logic [DATA_WIDTH-1:0] TEST_MODE_ON = DATA_WIDTH'(1) << CTRL_TEST_MODE_BIT;

  function automatic bit status_bit(logic [DATA_WIDTH-1:0] status, int unsigned index);
    return status[index];
  endfunction

  task automatic wait_status(int unsigned index, bit level, int unsigned limit);
    logic [DATA_WIDTH-1:0] value;
    int unsigned tries = 0;
    do begin
      reg_read(1'b1, ADDR_STATUS, value);
      tries++;
    end while (status_bit(
        value, index
    ) != level && tries < limit);
    expect_true(status_bit(value, index) == level, $sformatf(
                "status bit %0d not %b after %0d reads", index, level, tries));
  endtask

  // both masters flush once after reset, which arms the responders
  task automatic engine_flush();
    tap_flush_req = 1'b1;
    apb_flush_req = 1'b1;
    for (int n = 0; n < 20 && !(tap_flush_ack && apb_flush_ack); n++) @(negedge clk);
    tap_flush_req = 1'b0;
    apb_flush_req = 1'b0;
    for (int n = 0; n < 20 && !(tap_armed && apb_armed); n++) @(negedge clk);
    expect_true(tap_armed && apb_armed, "responders not armed after the flush");
  endtask

  task automatic engine_configure(int unsigned length, int unsigned settle, int unsigned patterns);
    reg_write(1'b1, ADDR_CHAIN_CFG,
              DATA_WIDTH'(length) << CHAIN_CFG_LENGTH_LSB |
              DATA_WIDTH'(settle) << CHAIN_CFG_SE_SETTLE_LSB);
    reg_write(1'b1, ADDR_PATTERN_COUNT, DATA_WIDTH'(patterns));
    reg_write(1'b1, ADDR_CAPTURE_CFG, '0);
    reg_write(1'b1, ADDR_SEED_LO, 32'h1);
  endtask

  task automatic engine_enter_test_mode();
    reg_write(1'b1, ADDR_CTRL, TEST_MODE_ON);
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 20);
  endtask

  task automatic engine_idle();
    wait_status(STATUS_BUSY_BIT, 1'b0, 200);
    reg_write(1'b1, ADDR_STATUS, '1);
  endtask

  // START reaches the sequencer in the cycle after it is served, and the run length counts
  // from the served cycle
  task automatic command_registered_start();
    logic        [DATA_WIDTH-1:0] value;
    int unsigned                  length = 4;
    int unsigned                  settle = 1;
    int unsigned                  patterns = 2;
    test_name = "command_registered_start";
    engine_flush();
    engine_configure(length, settle, patterns);
    engine_enter_test_mode();
    start_pulses = 0;
    reg_write(1'b0, ADDR_COMMAND, START);
    expect_true(apb_first_cycle_start === 1'b1,
                "START not passed on in the cycle after it was served");
    wait_status(STATUS_DONE_BIT, 1'b1, 200);
    reg_read(1'b0, ADDR_RUN_CYCLES, value);
    expect_true(value == DATA_WIDTH'(6 + settle + patterns * (length + 2 * settle) + length),
                $sformatf("run cycles %0d", value));
    expect_true(start_pulses == 1, $sformatf("%0d start pulses", start_pulses));
    engine_idle();
    finish_test();
  endtask

  // a second START served in the cycle after an accepted START is refused as busy
  task automatic command_start_busy_gap();
    logic [DATA_WIDTH-1:0] value;
    test_name    = "command_start_busy_gap";
    start_pulses = 0;
    write_pair(ADDR_COMMAND, START, 1'b0, ADDR_COMMAND, START, 1'b1, 0);
    expect_true(tap_first_cycle_start === 1'b1, "TAP START not passed on in the next cycle");
    reg_read(1'b1, ADDR_STATUS, value);
    expect_true(!value[STATUS_CONFIG_ERROR_BIT], "busy START set CONFIG_ERROR");
    expect_true(start_pulses == 1, $sformatf("%0d start pulses", start_pulses));
    wait_status(STATUS_DONE_BIT, 1'b1, 200);
    engine_idle();
    finish_test();
  endtask

  // a STOP served in the cycle after START ends that run without a result
  task automatic command_stop_after_start();
    logic [DATA_WIDTH-1:0] value;
    test_name    = "command_stop_after_start";
    start_pulses = 0;
    stop_pulses  = 0;
    write_pair(ADDR_COMMAND, START, 1'b0, ADDR_COMMAND, STOP, 1'b0, 0);
    reg_read(1'b1, ADDR_STATUS, value);
    expect_true(!value[STATUS_BUSY_BIT] && !value[STATUS_DONE_BIT], $sformatf(
                "status %h after START and STOP", value));
    reg_read(1'b1, ADDR_RUN_CYCLES, value);
    expect_true(value == DATA_WIDTH'(3), $sformatf("run cycles %0d after START and STOP", value));
    expect_true(start_pulses == 1 && stop_pulses == 1, $sformatf(
                "%0d start and %0d stop pulses", start_pulses, stop_pulses));
    engine_idle();
    finish_test();
  endtask

  // TEST_MODE = 0 and START from the two masters, in the same and the next cycle, both orders
  task automatic command_test_mode_race(int lag);
    logic [DATA_WIDTH-1:0] value;
    test_name = $sformatf("command_test_mode_race_%0d", lag);

    // CTRL first: START is refused with CONFIG_ERROR
    start_pulses = 0;
    write_pair(ADDR_CTRL, '0, 1'b0, ADDR_COMMAND, START, 1'b1, lag);
    expect_true(tap_first_cycle_active === 1'b0,
                "test_active set in the cycle after TEST_MODE = 0");
    reg_read(1'b1, ADDR_STATUS, value);
    expect_true(value[STATUS_CONFIG_ERROR_BIT] && !value[STATUS_BUSY_BIT], $sformatf(
                "status %h after START without TEST_MODE", value));
    expect_true(start_pulses == 0, "START accepted without TEST_MODE");
    reg_write(1'b1, ADDR_STATUS, '1);
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b0, 20);
    repeat (10) @(negedge clk);
    engine_enter_test_mode();

    // START first: the CTRL write is refused while busy
    start_pulses = 0;
    write_pair(ADDR_COMMAND, START, 1'b0, ADDR_CTRL, '0, 1'b1, lag);
    reg_read(1'b1, ADDR_CTRL, value);
    expect_true(value[CTRL_TEST_MODE_BIT], "TEST_MODE cleared during a run");
    expect_true(start_pulses == 1, "START not accepted");
    wait_status(STATUS_DONE_BIT, 1'b1, 200);
    engine_idle();
    finish_test();
  endtask

  // a TEST_MODE write is refused while the previous change is open in a slow domain
  task automatic command_mode_change_open();
    logic [DATA_WIDTH-1:0] value;
    test_name = "command_mode_change_open";
    reg_write(1'b1, ADDR_CTRL, '0);
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b0, 20);
    repeat (10) @(negedge clk);
    mode_delay[2] = 40;

    // 1, 0, 1 with the middle write refused
    reg_write(1'b1, ADDR_CTRL, TEST_MODE_ON);
    reg_write(1'b0, ADDR_CTRL, '0, 1'b1);
    reg_read(1'b1, ADDR_CTRL, value);
    expect_true(value[CTRL_TEST_MODE_BIT], "refused write changed TEST_MODE");
    reg_write(1'b1, ADDR_COMMAND, START, 1'b1);
    reg_read(1'b1, ADDR_STATUS, value);
    expect_true(value[STATUS_CONFIG_ERROR_BIT],
                "START before TEST_ACTIVE did not set CONFIG_ERROR");
    reg_write(1'b1, ADDR_STATUS, '1);
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 40);
    reg_write(1'b1, ADDR_CTRL, TEST_MODE_ON);

    // leaving test mode is open in the same way
    reg_write(1'b1, ADDR_CTRL, '0);
    reg_write(1'b0, ADDR_CTRL, TEST_MODE_ON, 1'b1);
    for (int n = 0; n < 60 && engine_mode_open != '0; n++) @(negedge clk);
    @(negedge clk);
    reg_write(1'b0, ADDR_CTRL, TEST_MODE_ON);
    mode_delay[2] = 3;
    wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 60);
    finish_test();
  endtask

  // tests
  task automatic lbist_run(string name, run_config c, bit match);
    schedule s = new();
    bit      no_pins   [$];
    test_name    = name;
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    s.lbist(c);
    run(c.fields(), no_pins, STOP_NEVER, 0, match ? c.expect_signature : ~c.expect_signature);
    check_schedule(s, c, s.last_busy);
    check_captures(s, c, c.patterns);
    check_end(s.last_busy, 1'b1, match, c.patterns);
    expect_true(count_compacts() == c.patterns * c.chain_length, $sformatf(
                "%0d compacted cycles, expected P x L", count_compacts()));
    check_scan_out_quiet();
    if (errors != 0) $display("  %s", c.describe());
    finish_test();
  endtask

  task automatic lbist_stop_in_shift(run_config c);
    schedule s = new();
    bit      no_pins   [$];
    int      stop_at;
    test_name = "lbist_stop_in_shift";
    s.lbist(c);
    stop_at = 3 + c.settle + (c.chain_length + 2 * c.settle + c.window) + c.chain_length / 2;
    run(c.fields(), no_pins, STOP_AT_CYCLE, stop_at, c.expect_signature);
    check_schedule(s, c, stop_at);
    check_end(stop_at, 1'b0, 1'b0, 1);
    finish_test();
  endtask

  // a stop in a window cycle that would raise the next request
  task automatic lbist_stop_at_window_start(run_config c);
    schedule s = new();
    bit      no_pins   [$];
    int      stop_at;
    test_name    = "lbist_stop_at_window_start";
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    s.lbist(c);
    stop_at = s.window_start[1];
    run(c.fields(), no_pins, STOP_AT_CYCLE, stop_at, c.expect_signature);
    check_schedule(s, c, stop_at);
    check_no_request_after(stop_at - 1);
    check_end(stop_at, 1'b0, 1'b0, 1);
    finish_test();
  endtask

  task automatic stop_in_handshake(run_config c, bit [NUM_DOMAINS-1:0] slow);
    schedule s = new();
    bit      no_pins   [$];
    int      closed;
    test_name    = "lbist_stop_in_handshake";
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    slow_domains = slow;
    slow_latency = 30;
    s.lbist(c);
    run(c.fields(), no_pins, STOP_IN_HANDSHAKE, 0, c.expect_signature);
    expect_true(stop_cycle > 0, "no handshake to stop in");
    check_schedule(s, c, stop_cycle);
    check_no_request_after(stop_cycle);
    closed = closing_cycle(stop_cycle);
    check_quiet(stop_cycle + 1, closed);
    expect_true(closed > stop_cycle + slow_latency / 2, "stop did not wait for the handshake");
    check_end(closed, 1'b0, 1'b0, s.window_of[stop_cycle]);
    finish_test();
  endtask

  task automatic lbist_timeout(string name, run_config c, domain_mask_t slow, domain_mask_t stuck);
    schedule s = new();
    bit      no_pins      [$];
    int      window_last;
    int      closed;
    int      timeouts = 0;
    test_name     = name;
    latency_low   = c.latency_low;
    latency_high  = c.latency_high;
    slow_domains  = slow;
    stuck_domains = stuck;
    slow_latency  = c.window + 10;
    s.lbist(c);
    run(c.fields(), no_pins, STOP_NEVER, 0, c.expect_signature);
    window_last = s.window_end[0];
    foreach (trace[n]) timeouts += trace[n].status.capture_timeout_set;
    expect_true(timeouts == 1, $sformatf("%0d timeout pulses", timeouts));
    expect_true(trace[window_last+1].status.capture_timeout_set,
                "timeout not flagged at window end");
    check_schedule(s, c, window_last);
    check_no_request_after(window_last);
    closed = closing_cycle(window_last + 1);
    check_quiet(window_last + 1, closed);
    check_end(closed, 1'b1, 1'b0, 1);
    finish_test();
  endtask

  // every request that meets done_fault without done is dropped in the next cycle
  function automatic int count_fault_drops();
    int drops = 0;
    for (int n = 0; n + 1 < trace.size(); n++) begin
      domain_mask_t dropped = trace[n].request & trace[n].fault & ~trace[n].done;
      if (dropped != '0) begin
        drops++;
        expect_true((trace[n+1].request & dropped) == '0, $sformatf(
                    "cycle %0d request held after done_fault", n + 1));
      end
    end
    return drops;
  endfunction

  task automatic restart_clocks();
    stopped_domains = '0;
    for (int n = 0; n < 100 && (done_fault != '0 || capture_done != '0); n++) @(negedge clk);
    expect_true(done_fault == '0 && capture_done == '0,
                "done_fault not cleared after the clock restarted");
  endtask

  // the fault comes after the window, so the run ends on a timeout once it is seen
  task automatic lbist_stopped_clock(run_config c, domain_mask_t stopped);
    schedule s = new();
    bit      no_pins      [$];
    int      window_last;
    int      closed;
    int      timeouts = 0;
    test_name       = "lbist_stopped_clock";
    latency_low     = c.latency_low;
    latency_high    = c.latency_high;
    stopped_domains = stopped;
    s.lbist(c);
    run(c.fields(), no_pins, STOP_NEVER, 0, c.expect_signature);
    window_last = s.window_end[0];
    foreach (trace[n]) timeouts += trace[n].status.capture_timeout_set;
    expect_true(timeouts == 1, $sformatf("%0d timeout pulses", timeouts));
    expect_true(trace[window_last+1].status.capture_timeout_set,
                "timeout not flagged at window end");
    check_schedule(s, c, window_last);
    check_no_request_after(window_last);
    closed = closing_cycle(window_last + 1);
    expect_true(closed > s.window_start[0] + CLOCK_WATCHDOG_CYCLES, $sformatf(
                "run ended in cycle %0d before the fault", closed));
    expect_true(count_fault_drops() == 1, "request not dropped once on done_fault");
    check_quiet(window_last + 1, closed);
    check_end(closed, 1'b1, 1'b0, 1);
    restart_clocks();
    finish_test();
    lbist_run("lbist_after_clock_restart", c, 1'b1);
  endtask

  // A clock that stops in a window faults inside it, and the fault ends the run once the other
  // handshakes have closed: LBIST with a fail and compressed scan without a result. The clock
  // restarts after the run, and test_active stays clear until the late handshake has closed.
  task automatic stopped_clock_in_window(string name, run_config c, bit pin[$],
                                         domain_mask_t stopped);
    schedule s = new();
    bit      lbist = c.mode == MODE_LBIST;
    int      fault_at = -1;
    int      closed;
    int      timeouts = 0;
    test_name       = name;
    latency_low     = c.latency_low;
    latency_high    = c.latency_high;
    stopped_domains = stopped;
    if (lbist) s.lbist(c);
    else s.compressed(c, pin, pin.size() - 2);
    restart_on_fault = 1'b1;
    run(c.fields(), pin, STOP_NEVER, 0, c.expect_signature);
    restart_on_fault = 1'b0;

    foreach (trace[n]) if (fault_at < 0 && trace[n].fault != '0) fault_at = n;
    foreach (trace[n]) timeouts += trace[n].status.capture_timeout_set;
    expect_true(fault_at > s.window_start[0] && fault_at <= s.window_end[0], $sformatf(
                "fault in cycle %0d, outside the first window", fault_at));
    expect_true(timeouts == 0, "capture timeout flagged for a domain fault");
    check_schedule(s, c, fault_at);
    check_no_request_after(fault_at);
    closed = closing_cycle(fault_at);
    expect_true(closed == fault_at + 1, $sformatf(
                "run ended in cycle %0d, fault in cycle %0d", closed, fault_at));
    check_quiet(fault_at + 1, closed);
    expect_true(count_fault_drops() == 1, "request not dropped once on done_fault");
    check_end(closed, lbist, 1'b0, 0);
    for (int n = fault_at + 1; n < trace.size(); n++)
      if (trace[n-1].fault != '0)
        expect_true(!trace[n].test_active, $sformatf(
                    "cycle %0d test_active set while a domain is faulted", n));

    restart_clocks();
    @(negedge clk);
    @(negedge clk);
    expect_true(test_active, "test_active not restored after the late handshake closed");
    if (errors != 0) $display("  %s", c.describe());
    finish_test();
  endtask

  // a stop waits for the fault like a window end does
  task automatic stop_on_stopped_clock(run_config c, domain_mask_t stopped);
    schedule s = new();
    bit      no_pins   [$];
    int      closed;
    test_name       = "lbist_stop_on_stopped_clock";
    latency_low     = c.latency_low;
    latency_high    = c.latency_high;
    stopped_domains = stopped;
    s.lbist(c);
    run(c.fields(), no_pins, STOP_IN_HANDSHAKE, 0, c.expect_signature);
    expect_true(stop_cycle > 0, "no handshake to stop in");
    check_schedule(s, c, stop_cycle);
    check_no_request_after(stop_cycle);
    closed = closing_cycle(stop_cycle);
    check_quiet(stop_cycle + 1, closed);
    expect_true(count_fault_drops() == 1, "request not dropped once on done_fault");
    check_end(closed, 1'b0, 1'b0, s.window_of[stop_cycle]);
    restart_clocks();
    finish_test();
  endtask

  // compressed loads: pin high for init plus shifts, then low for the gap
  function automatic void add_load(ref bit pin[$], input int high, input int low);
    for (int i = 0; i < high; i++) pin.push_back(1'b1);
    for (int i = 0; i < low; i++) pin.push_back(1'b0);
  endfunction

  function automatic void add_level(ref bit pin[$], input bit level, input int cycles);
    for (int i = 0; i < cycles; i++) pin.push_back(level);
  endfunction

  // want_overrun is 1 or 0 where the pins are made for one case, and -1 for random pins
  task automatic compressed_run(string name, run_config c, bit pin[$], int want_overrun);
    schedule s = new();
    int      stop_at;
    int      windows;
    int      overruns = 0;
    bit      any_overrun = 1'b0;
    test_name    = name;
    latency_low  = c.latency_low;
    latency_high = c.latency_high;

    // stop in the final wait, after the last capture sequence
    stop_at = pin.size() - 2;
    static_mask = random_chains() & random_chains() & random_chains();
    s.compressed(c, pin, stop_at);
    windows = s.window_start.size();
    while (s.step.size() <= stop_at) s.put(STEP_WAIT, -1);
    run(c.fields(), pin, STOP_AT_CYCLE, stop_at, c.expect_signature);

    for (int p = 0; p < windows; p++) begin
      bit flagged = 1'b0;
      for (int n = s.sequence_start[p] + 1; n <= s.sequence_end[p] + 2 && n < trace.size(); n++)
      flagged |= trace[n].status.capture_overrun_set;
      expect_true(flagged == s.overrun[p], $sformatf(
                  "capture sequence %0d overrun %b, expected %b", p, flagged, s.overrun[p]));
      any_overrun |= s.overrun[p];
    end
    foreach (trace[n]) overruns += trace[n].status.capture_overrun_set;
    expect_true((overruns != 0) == any_overrun, "overrun flagged outside a capture sequence");
    if (want_overrun >= 0)
      expect_true(int'(any_overrun) == want_overrun, "test pins do not exercise the intended case");
    expect_true(windows > 0, "no capture sequence");
    for (int n = 0; n < trace.size(); n++) trace[n].status.capture_overrun_set = 1'b0;

    check_schedule(s, c, stop_at);
    check_captures(s, c, windows);
    check_end(stop_at, 1'b0, 1'b0, windows);
    check_unload(s, stop_at);
    expect_true(count_compacts() == 0, "compacted cycles in compressed mode");
    if (errors != 0) $display("  %s", c.describe());
    finish_test();
  endtask

  task automatic compressed_stop_in_scan(run_config c);
    schedule s = new();
    bit      pin         [$];
    int      stop_at;
    int      windows = 0;
    test_name    = "compressed_stop_in_scan";
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    add_load(pin, c.init_cycles + 4, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles + 9, 2 * c.settle + c.window + 2);
    s.compressed(c, pin, pin.size() - 2);
    stop_at = s.sequence_end[0] + 1;
    while (s.step[stop_at] != STEP_SCAN) stop_at++;
    stop_at += 3;
    foreach (s.window_end[p]) windows += s.window_end[p] < stop_at;
    run(c.fields(), pin, STOP_AT_CYCLE, stop_at, c.expect_signature);
    check_schedule(s, c, stop_at);
    check_end(stop_at, 1'b0, 1'b0, windows);
    check_unload(s, stop_at);
    finish_test();
  endtask

  task automatic compressed_timeout(run_config c, domain_mask_t slow);
    schedule s = new();
    bit      pin          [$];
    int      window_last;
    int      closed;
    int      timeouts = 0;
    test_name    = "compressed_timeout";
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    slow_domains = slow;
    slow_latency = c.window + 10;
    add_load(pin, c.init_cycles + 4, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles + 9, 2 * c.settle + c.window + 2);
    s.compressed(c, pin, pin.size() - 2);
    window_last = s.window_end[0];
    run(c.fields(), pin, STOP_NEVER, 0, c.expect_signature);
    foreach (trace[n]) timeouts += trace[n].status.capture_timeout_set;
    expect_true(timeouts == 1, $sformatf("%0d timeout pulses", timeouts));
    expect_true(trace[window_last+1].status.capture_timeout_set,
                "timeout not flagged at window end");
    check_schedule(s, c, window_last);
    check_no_request_after(window_last);
    closed = closing_cycle(window_last + 1);
    check_quiet(window_last + 1, closed);
    check_end(closed, 1'b1, 1'b0, 1);
    finish_test();
  endtask

  task automatic compressed_random(int index);
    run_config c = new();
    bit        pin           [$];
    int        loads;
    int        settle_window;
    c.pick(MODE_COMPRESSED);
    settle_window = 2 * c.settle + c.window;
    loads = $urandom_range(4, 1);
    add_load(pin, $urandom_range(c.settle + 4, 0), $urandom_range(3, 0));
    // the first full load must not end before the engine is ready
    while (pin.size() < c.settle + 2) pin.push_back(1'b0);
    for (int k = 0; k < loads; k++)
      add_load(pin, c.init_cycles + $urandom_range(8, 0), settle_window + $urandom_range(4, 1));
    add_load(pin, 0, 4);
    pin[0] = 1'b0;
    compressed_run($sformatf("compressed_random_%0d", index), c, pin, -1);
  endtask

  // an engine reset in a compressed load, with the tester pins moving through it
  task automatic compressed_reset_in_load(run_config c);
    bit pin[$];
    test_name    = "compressed_reset_in_load";
    latency_low  = c.latency_low;
    latency_high = c.latency_high;
    static_mask  = '0;

    // the register file holds the configuration for a cycle before START reaches the sequencer
    @(negedge clk);
    cfg = c.fields();
    @(negedge clk);
    cmd_start = 1'b1;
    @(negedge clk);
    cmd_start = 1'b0;
    scan_en   = 1'b1;
    repeat (c.settle + c.init_cycles + 4) @(negedge clk);
    expect_true(shift_en && dp_ctrl.scan_out_valid, "load not shifting before the reset");

    rst_n = 1'b0;
    for (int n = 0; n < 4; n++) begin
      scan_en   = 1'($urandom);
      scan_in   = NUM_CHANNELS'($urandom);
      chain_out = random_chains();
      @(negedge clk);
      expect_true(channel_data == '0, $sformatf("reset cycle %0d takes tester input", n));
      expect_true(dp_ctrl == '0 && !cut_scan_en && !shift_en && capture_req == '0, $sformatf(
                  "reset cycle %0d drives the datapath", n));
      expect_true(scan_out == '0 && !status.busy, $sformatf(
                  "reset cycle %0d scan_out %h busy %b", n, scan_out, status.busy));
    end

    // the pin is high from the release, and only START may begin a load
    rst_n   = 1'b1;
    scan_en = 1'b1;
    for (int n = 0; n < 8; n++) begin
      scan_in   = NUM_CHANNELS'($urandom);
      chain_out = random_chains();
      @(negedge clk);
      expect_true(channel_data == scan_in, $sformatf("cycle %0d after reset channel data", n));
      expect_true(dp_ctrl == '0 && !cut_scan_en && !status.busy && scan_out == '0, $sformatf(
                  "cycle %0d after reset engine not idle", n));
    end
    scan_en = 1'b0;
    finish_test();

    add_load(pin, c.init_cycles + 5, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window + 3);
    add_load(pin, 0, 4);
    compressed_run("compressed_after_reset", c, pin, 0);
  endtask

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
  endtask

  task automatic levels_test();
    test_name = "levels";
    test_ack = '1;
    cfg.test_mode = 1'b1;
    @(negedge clk);
    @(negedge clk);
    expect_true(test_active && cut_test_mode, "test_active or cut_test_mode not set");
    test_ack[1]   = 1'b0;
    cfg.test_mode = 1'b0;
    @(negedge clk);
    expect_true(!test_active && !cut_test_mode, "test_active or cut_test_mode not cleared");
    test_ack = '1;
    @(negedge clk);
    expect_true(!test_active, "test_active set with test_mode clear");
    cfg.test_mode = 1'b1;
    @(negedge clk);
    expect_true(test_active, "test_active not restored");

    // a cleared test_mode clears test_active before the acknowledges fall
    cfg.test_mode = 1'b0;
    #1;
    expect_true(!test_active, "test_active still set after test_mode cleared");
    @(negedge clk);
    cfg.test_mode = 1'b1;
    @(negedge clk);
    expect_true(test_active, "test_active not restored");

    // a faulted domain holds test_active clear
    fault_forced = 4'b0100;
    @(negedge clk);
    expect_true(!test_active, "test_active set with a faulted domain");
    fault_forced = '0;
    @(negedge clk);
    @(negedge clk);
    expect_true(test_active, "test_active not restored after the fault cleared");
    finish_test();
  endtask

  // run watchdog
  int unsigned clk_cycles = 0;

  always @(posedge clk) begin
    clk_cycles++;
    if (clk_cycles == WATCHDOG_CYCLES)
      $fatal(
          1,
          "TEST FAILED sequencer: watchdog after %0d clk cycles, %s",
          clk_cycles,
          sim_errors_summary(
              check_errors + errors
          )
      );
  end

  initial begin
    run_config c;
    bit        pin  [$];
    int        seed;

    if (sim_errors_watch() == 0)
      $fatal(1, "TEST FAILED sequencer: no assertion of the design can be watched");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_dut();
    levels_test();

    // lbist directed
    c = new();
    c.chain_length = 5;
    c.settle = 2;
    c.patterns = 3;
    c.domains = 4'b1011;
    c.window = c.safe_window();
    lbist_run("lbist_sequential", c, 1'b1);

    c = new();
    c.chain_length = 7;
    c.settle = 1;
    c.patterns = 5;
    c.capture_mode = CAPTURE_ROTATE;
    c.domains = 4'b0110;
    c.window = c.safe_window();
    lbist_run("lbist_rotate_mismatch", c, 1'b0);

    c = new();
    c.chain_length = 1;
    c.settle = 0;
    c.window = 0;
    c.patterns = 4;
    lbist_run("lbist_no_settle_no_window", c, 1'b1);

    c = new();
    c.chain_length = 3;
    c.settle = 3;
    c.window = 0;
    c.patterns = 2;
    lbist_run("lbist_settle_no_window", c, 1'b1);

    c = new();
    c.chain_length = 2;
    c.settle = 0;
    c.patterns = 3;
    c.domains = 4'b1111;
    c.window = c.safe_window();
    lbist_run("lbist_window_no_settle", c, 1'b1);

    for (int i = 0; i < 16; i++) begin
      c = new();
      c.pick(MODE_LBIST);
      lbist_run($sformatf("lbist_random_%0d", i), c, 1'($urandom_range(1, 0)));
    end

    // stop and timeout
    c = new();
    c.chain_length = 6;
    c.settle = 2;
    c.patterns = 3;
    c.domains = 4'b0101;
    c.window = c.safe_window();
    lbist_stop_in_shift(c);

    c = new();
    c.chain_length = 4;
    c.settle = 1;
    c.patterns = 3;
    c.domains = 4'b1010;
    c.window = c.safe_window();
    stop_in_handshake(c, 4'b1010);
    lbist_stop_at_window_start(c);

    c = new();
    c.chain_length = 4;
    c.settle = 2;
    c.patterns = 3;
    c.domains = 4'b0111;
    c.window = c.safe_window();
    lbist_timeout("lbist_timeout_slow_domain", c, 4'b0010, 4'b0000);

    c = new();
    c.chain_length = 4;
    c.settle = 1;
    c.patterns = 2;
    c.domains = 4'b0001;
    c.window = c.safe_window();
    lbist_timeout("lbist_timeout_stuck_done", c, 4'b0000, 4'b0001);

    // stopped functional clock
    c = new();
    c.chain_length = 4;
    c.settle = 1;
    c.patterns = 3;
    c.domains = 4'b0110;
    c.window = c.safe_window();
    lbist_stopped_clock(c, 4'b0010);
    stop_on_stopped_clock(c, 4'b0010);

    c = new();
    c.chain_length = 3;
    c.settle = 1;
    c.patterns = 2;
    c.domains = 4'b0111;
    c.window = CLOCK_WATCHDOG_CYCLES + c.safe_window() + 16;
    pin.delete();
    stopped_clock_in_window("lbist_stopped_clock_in_window", c, pin, 4'b0010);
    lbist_run("lbist_after_domain_fault", c, 1'b1);

    c.mode = MODE_COMPRESSED;
    c.init_cycles = 3;
    pin.delete();
    add_load(pin, c.init_cycles + 4, 2 * c.settle + c.window + 2);
    add_load(pin, 0, 4);
    stopped_clock_in_window("compressed_stopped_clock_in_window", c, pin, 4'b0010);

    // compressed directed
    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 2;
    c.init_cycles = 4;
    c.domains = 4'b0011;
    c.window = c.safe_window();
    pin.delete();
    add_load(pin, 5, 2 * c.settle + c.window + 3);
    add_load(pin, c.init_cycles + 6, 2 * c.settle + c.window + 1);
    add_load(pin, c.init_cycles + 1, 2 * c.settle + c.window + 3);
    add_load(pin, 2, c.init_cycles + 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles, 2 * c.settle + c.window + 4);
    add_load(pin, 0, 4);
    compressed_run("compressed_loads", c, pin, 0);

    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 1;
    c.init_cycles = 3;
    c.domains = 4'b1000;
    c.window = c.safe_window();
    pin.delete();
    add_load(pin, 1, 2);
    add_load(pin, c.init_cycles + 3, 2 * c.settle + c.window - 3);
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window - 1);
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window + 4);
    add_load(pin, 0, 4);
    compressed_run("compressed_overrun", c, pin, 1);

    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 0;
    c.window = 0;
    c.init_cycles = 3;
    pin.delete();
    add_load(pin, c.init_cycles + 4, 1);
    add_load(pin, c.init_cycles + 1, 2);
    add_load(pin, c.init_cycles + 2, 3);
    add_load(pin, 0, 4);
    compressed_run("compressed_no_settle_no_window", c, pin, 0);

    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 2;
    c.init_cycles = 3;
    c.domains = 4'b0101;
    c.window = c.safe_window();
    compressed_stop_in_scan(c);
    compressed_timeout(c, 4'b0100);

    // pin falls in the init cycles: no shift, or shifts once it is high again after them
    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 1;
    c.init_cycles = 5;
    c.domains = 4'b0010;
    c.window = c.safe_window();
    pin.delete();
    add_level(pin, 1'b0, 2);
    add_load(pin, 2, 2 * c.settle + c.window + c.init_cycles + 2);
    add_load(pin, 1, 1);
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles - 1, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles, 2 * c.settle + c.window + 2);
    add_load(pin, c.init_cycles + 1, 2 * c.settle + c.window + 2);
    add_load(pin, 3, 1);
    add_load(pin, 1, 2 * c.settle + c.window + 4);
    add_load(pin, 0, 4);
    compressed_run("compressed_fall_in_init", c, pin, 0);

    // early rises at each end of the capture sequence and inside it
    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 2;
    c.init_cycles = 3;
    c.domains = 4'b0101;
    c.window = c.safe_window();
    pin.delete();
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window - 1);
    add_load(pin, c.init_cycles + 2, 2 * c.settle + c.window);
    add_load(pin, c.init_cycles + 3, 1);
    add_load(pin, 1, 2 * c.settle + c.window + 3);
    add_load(pin, c.init_cycles + 1, c.settle + 1);
    add_load(pin, 2, c.settle + c.window + 5);
    add_load(pin, c.init_cycles + 2, 2);
    add_load(pin, 2 * c.settle + c.window + c.init_cycles + 3, 2 * c.settle + c.window + 2);
    add_load(pin, 0, 4);
    compressed_run("compressed_overrun_edges", c, pin, 1);

    c = new();
    c.mode = MODE_COMPRESSED;
    c.settle = 1;
    c.init_cycles = 4;
    c.domains = 4'b1001;
    c.window = c.safe_window();
    compressed_reset_in_load(c);

    for (int i = 0; i < 16; i++) compressed_random(i);

    // register file and sequencer
    command_registered_start();
    command_start_busy_gap();
    command_stop_after_start();
    command_test_mode_race(0);
    command_test_mode_race(1);
    command_mode_change_open();

    $display("sequencer: %0d passed, %0d failed, %0d clk cycles", tests_passed, tests_failed,
             clk_cycles);
    if (check_errors + errors + sim_errors_seen() != 0)
      $fatal(1, "TEST FAILED sequencer: %s", sim_errors_summary(check_errors + errors));
    $display("TEST PASSED sequencer");
    $finish;
  end

endmodule
