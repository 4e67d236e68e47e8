  // register-file races between the two masters
  `TB_TEST(race_mode_start)
  `TB_TEST(race_mode_sequence)
  `TB_TEST(race_start_command)

  // cycles with cut_scan_en high when a STOP served in the cycle after START ends the run
  localparam int RACE_STOP_NEXT_CYCLE_SCAN = 1;

  // shift activity since the start of a trial
  int race_scan_cycles = 0;
  int race_bist_pulses = 0;

  always @(posedge bist_clk) if (cut_scan_en === 1'b1) race_scan_cycles++;

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_race_pulses
    always @(posedge dom_clk[d]) if ($time == last_bist_rise) race_bist_pulses++;
  end

  function automatic void race_clear_activity();
    race_scan_cycles = 0;
    race_bist_pulses = 0;
  endfunction

  // A run ended by STOP has cut_scan_en high from its load cycle on, and the shifts of its
  // first pattern begin after the load, the fill and S settle cycles.
  function automatic int race_shifts_before_stop(lbist_cfg_t cfg);
    int shifts = race_scan_cycles - 2 - cfg.settle;
    return shifts > 0 ? shifts : 0;
  endfunction

  time race_apb_done;

  // A wait on a task's local variable is polled at every time step in Verilator, so the
  // racing APB write waits on this event instead.
  event race_update_dr;

  always @(tap_updates_dr) ->race_update_dr;

  // One write from each master. The APB transfer starts a chosen time after the TAP enters
  // Update-DR, so that over a sweep the two requests meet in one engine cycle and in
  // neighbouring cycles, in both orders.
  task automatic race_writes(int tap_addr, logic [31:0] tap_data, int apb_addr,
                             logic [31:0] apb_data, int offset_ps, output bit tap_error,
                             output bit apb_error);
    logic [31:0] rdata;
    logic [31:0] tap_rdata;
    logic [1:0] tap_status;
    int cycles;
    fork
      tap_access_raw(1'b1, tap_addr, tap_data, tap_rdata, tap_status);
      begin
        @(race_update_dr);
        #(offset_ps);
        apb_transfer(1'b1, apb_addr * 4, apb_data, 4'hF, rdata, apb_error, cycles);
        race_apb_done = $time;
      end
    join
    check(tap_status == ACCESS_OK || tap_status == ACCESS_ERROR,
          $sformatf("racing tap write status %0d", tap_status));
    tap_error = tap_status != ACCESS_OK;
  endtask

  function automatic void race_model_pair(int first_master, int first_addr,
                                          logic [31:0] first_data, bit first_error,
                                          int second_master, int second_addr,
                                          logic [31:0] second_data, bit second_error);
    model_write(first_master, first_addr, first_data, 4'hF, first_error);
    model_write(second_master, second_addr, second_data, 4'hF, second_error);
  endfunction

  function automatic string race_master_name(int master);
    return master == MASTER_TAP ? "tap" : "apb";
  endfunction

  task automatic race_stop_run();
    reg_write_ok(MASTER_APB, ADDR_COMMAND, 32'd1 << COMMAND_STOP_BIT);
    wait_stopped(400);
  endtask

  // DR-13: TEST_MODE = 0 from one master against START from the other
  task automatic test_race_mode_start();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int steps = plusarg_int("steps", 24);
    int step_ps = plusarg_int("step_ps", 1000);
    logic [31:0] rdata;
    logic [31:0] start_word = 32'd1 << COMMAND_START_BIT;
    bit error;
    cfg.length = plusarg_int("length", 1024);
    cfg.patterns = 1;
    cfg.window = capture_window(cfg);
    u_core.set_length(cfg.length);
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_configure(MASTER_APB, cfg);

    for (int mode_master = 0; mode_master < 2; mode_master++) begin
      int start_master = 1 - mode_master;
      int refused = 0;
      int accepted = 0;
      int first_refused = -1;
      int last_accepted = -1;
      for (int step = 0; step < steps; step++) begin
        bit tap_error;
        bit apb_error;
        bit mode_error;
        bit start_error;
        race_clear_activity();
        if (mode_master == MASTER_TAP)
          race_writes(ADDR_CTRL, 32'd0, ADDR_COMMAND, start_word, step * step_ps, tap_error,
                      apb_error);
        else
          race_writes(ADDR_COMMAND, start_word, ADDR_CTRL, 32'd0, step * step_ps, tap_error,
                      apb_error);
        mode_error = mode_master == MASTER_TAP ? tap_error : apb_error;
        start_error = mode_master == MASTER_TAP ? apb_error : tap_error;
        check(mode_error != start_error,
              $sformatf("TEST_MODE = 0 from %s and START at %0d ps: %s", race_master_name(
                        mode_master), step * step_ps, mode_error ? "both refused" :
                        "both accepted"));

        // the mode change went first, so START must find TEST_MODE clear
        if (!mode_error) begin
          refused++;
          if (first_refused < 0) first_refused = step;
          race_model_pair(mode_master, ADDR_CTRL, 32'd0, 1'b0, start_master, ADDR_COMMAND,
                          start_word, 1'b1);
          wait_bist_cycles(64);
          check(race_scan_cycles == 0 && race_bist_pulses == 0,
                $sformatf("refused START at %0d ps: cut_scan_en high %0d cycles, %0d shift pulses",
                          step * step_ps, race_scan_cycles, race_bist_pulses));
          check(cut_test_mode === 1'b0, "cut_test_mode high after TEST_MODE = 0");
          reg_read(MASTER_APB, ADDR_STATUS, rdata, error);
          check(rdata[STATUS_CONFIG_ERROR_BIT] === 1'b1 && rdata[STATUS_BUSY_BIT] === 1'b0,
                $sformatf("STATUS %08h after a START refused by TEST_MODE = 0", rdata));
          reg_write_ok(MASTER_APB, ADDR_STATUS, 32'd1 << STATUS_CONFIG_ERROR_BIT);
          wait_mode_change_closed(MASTER_APB, 200);
          enter_test_mode(MASTER_APB, 1'b0);
        end else begin
          accepted++;
          last_accepted = step;
          race_model_pair(start_master, ADDR_COMMAND, start_word, 1'b0, mode_master, ADDR_CTRL,
                          32'd0, 1'b1);
          reg_read(MASTER_APB, ADDR_CTRL, rdata, error);
          check(cut_test_mode === 1'b1, "cut_test_mode low during a run");
          race_stop_run();
        end
      end
      $display("TEST_MODE = 0 from %s, START from %s: START refused %0d, START first %0d",
               race_master_name(mode_master), race_master_name(start_master), refused, accepted);
      $display("  refused from %0d ps, accepted up to %0d ps", first_refused * step_ps,
               last_accepted * step_ps);
      check(refused > 0 && accepted > 0,
            $sformatf("sweep with TEST_MODE = 0 from %s reached only one order",
                      race_master_name(mode_master)));
    end

    cfg.length = 16;
    cfg.patterns = 2;
    cfg.window = capture_window(cfg);
    lbist_run(MASTER_APB, cfg);
  endtask

  // DR-13: a 1, 0, 1 sequence of TEST_MODE while a slow domain has not yet acknowledged
  // first functional pulse of each domain after a mark, 0 while none
  time race_func_first[NUM_DOMAINS];

  for (genvar d = 0; d < NUM_DOMAINS; d++) begin : g_race_func
    always @(posedge dom_clk[d])
      if ($time == last_func_rise[d] && race_func_first[d] == 0) race_func_first[d] = $time;
  end

  // The first write comes from the given master, and the APB follows with the opposite value,
  // the first value again, START and a read of STATUS, all of which must find the change open.
  // A TAP write returns long after it has been served, so the APB follows the TAP's Update-DR
  // by a fixed time instead.
  task automatic race_change_then_writes(int master, logic [31:0] first, logic [31:0] second,
                                         string what, output logic [31:0] status);
    logic [31:0] apb_data[3] = '{second, first, 32'd1 << COMMAND_START_BIT};
    int apb_addr[3] = '{ADDR_CTRL, ADDR_CTRL, ADDR_COMMAND};
    bit apb_error[4];
    bit first_error;
    logic [31:0] rdata;
    logic [31:0] tap_rdata;
    logic [1:0] tap_status;
    int cycles;
    if (master == MASTER_TAP) begin
      fork
        tap_access_raw(1'b1, ADDR_CTRL, first, tap_rdata, tap_status);
        begin
          @(race_update_dr);
          #60ns;
          for (int i = 0; i < 3; i++)
            apb_transfer(1'b1, apb_addr[i] * 4, apb_data[i], 4'hF, rdata, apb_error[i], cycles);
          apb_transfer(1'b0, ADDR_STATUS * 4, 0, 0, status, apb_error[3], cycles);
          race_apb_done = $time;
        end
      join
      first_error = tap_status != ACCESS_OK;
      model_write(MASTER_TAP, ADDR_CTRL, first, 4'hF, first_error);
      for (int i = 0; i < 3; i++) model_write(MASTER_APB, apb_addr[i], apb_data[i], 4'hF,
                                              apb_error[i]);
      model_read(MASTER_APB, ADDR_STATUS, status, apb_error[3]);
    end else begin
      reg_write(MASTER_APB, ADDR_CTRL, first, first_error);
      for (int i = 0; i < 3; i++) reg_write(MASTER_APB, apb_addr[i], apb_data[i], apb_error[i]);
      reg_read(MASTER_APB, ADDR_STATUS, status, apb_error[3]);
      race_apb_done = $time;
    end
    check(!first_error, {"CTRL write refused ", what});
    check(apb_error[0], {"CTRL write of the other value accepted while ", what});
    check(apb_error[1], {"CTRL write of the same value accepted while ", what});
    check(apb_error[2], {"START accepted while ", what});
  endtask

  task automatic test_race_mode_sequence();
    lbist_cfg_t cfg;
    int slow = plusarg_int("slow_domain", 1);
    logic [31:0] rdata;
    logic [31:0] test_mode = 32'd1 << CTRL_TEST_MODE_BIT;
    bit error;
    bit seen;
    time leave_time;
    if (plusarg_int("slow_period", 0) == 0) set_func_period(slow, 100000);
    cfg = lbist_cfg_from_plusargs();
    $display("domain %0d at %0d ps", slow, 2 * func_half[slow]);

    for (int master = 0; master < 2; master++) begin
      // entry still open, shown by TEST_ACTIVE clear after the refused writes
      race_change_then_writes(master, test_mode, 32'd0, "entering test mode", rdata);
      check(rdata[STATUS_TEST_ACTIVE_BIT] === 1'b0, "TEST_ACTIVE set too early for the check");
      check(cut_test_mode === 1'b1, "cut_test_mode low after the refused writes");
      reg_write_ok(MASTER_APB, ADDR_STATUS, 32'd1 << STATUS_CONFIG_ERROR_BIT);
      wait_status(STATUS_TEST_ACTIVE_BIT, 1'b1, 400, seen);
      check(seen, "TEST_ACTIVE not set after the refused writes");
      clb_model_set_test_active(1);
      reg_read(MASTER_APB, ADDR_CTRL, rdata, error);

      // leaving still open, shown by no functional pulse of the slow domain yet
      leave_time = $time;
      foreach (race_func_first[d]) race_func_first[d] = 0;
      race_change_then_writes(master, 32'd0, test_mode, "leaving test mode", rdata);
      check(race_func_first[slow] == 0 || race_func_first[slow] > race_apb_done,
            "slow domain back in functional mode too early for the check");
      reg_write_ok(MASTER_APB, ADDR_STATUS, 32'd1 << STATUS_CONFIG_ERROR_BIT);
      wait_mode_change_closed(MASTER_APB, 400);
      $display("%s first: leaving test mode closed %0t ps after the write",
               race_master_name(master), $time - leave_time);
    end

    // the clock controllers must still give a run that matches the model
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_run(MASTER_APB, cfg);
  endtask

  // START from one master against START or STOP from the other
  task automatic test_race_start_command();
    lbist_cfg_t cfg = lbist_cfg_from_plusargs();
    int steps = plusarg_int("steps", 24);
    int step_ps = plusarg_int("step_ps", 1000);
    logic [31:0] rdata;
    logic [31:0] start_word = 32'd1 << COMMAND_START_BIT;
    logic [31:0] stop_word = 32'd1 << COMMAND_STOP_BIT;
    bit error;
    cfg.length = plusarg_int("length", 1024);
    cfg.patterns = 1;
    cfg.window = capture_window(cfg);
    u_core.set_length(cfg.length);
    enter_test_mode(MASTER_APB, 1'b0);
    lbist_configure(MASTER_APB, cfg);

    for (int second = 0; second < 2; second++) begin
      logic [31:0] other_word = second == 0 ? start_word : stop_word;
      for (int start_master = 0; start_master < 2; start_master++) begin
        int other_master = 1 - start_master;
        int start_first = 0;
        int other_first = 0;
        int shortest = -1;
        int ended_at[int];
        for (int step = 0; step < steps; step++) begin
          bit tap_error;
          bit apb_error;
          bit start_error;
          bit other_error;
          logic [31:0] status;
          race_clear_activity();
          if (start_master == MASTER_TAP)
            race_writes(ADDR_COMMAND, start_word, ADDR_COMMAND, other_word, step * step_ps,
                        tap_error, apb_error);
          else
            race_writes(ADDR_COMMAND, other_word, ADDR_COMMAND, start_word, step * step_ps,
                        tap_error, apb_error);
          start_error = start_master == MASTER_TAP ? tap_error : apb_error;
          other_error = start_master == MASTER_TAP ? apb_error : tap_error;

          if (second == 0) begin
            // exactly one START runs, the other is refused as busy
            check(start_error != other_error,
                  $sformatf("START from both at %0d ps: errors %0d and %0d", step * step_ps,
                            start_error, other_error));
            if (!start_error) begin
              start_first++;
              race_model_pair(start_master, ADDR_COMMAND, start_word, 1'b0, other_master,
                              ADDR_COMMAND, start_word, 1'b1);
            end else begin
              other_first++;
              race_model_pair(other_master, ADDR_COMMAND, start_word, 1'b0, start_master,
                              ADDR_COMMAND, start_word, 1'b1);
            end
            reg_read(MASTER_APB, ADDR_STATUS, rdata, error);
            check(rdata[STATUS_CONFIG_ERROR_BIT] === 1'b0, "START refused as busy set CONFIG_ERROR");
            race_stop_run();
          end else begin
            // STOP is always accepted, and ends the run unless it came before START
            check(!start_error && !other_error,
                  $sformatf("START and STOP at %0d ps: errors %0d and %0d", step * step_ps,
                            start_error, other_error));
            status_peek(status);
            if (status[STATUS_BUSY_BIT] === 1'b0) begin
              start_first++;
              race_model_pair(start_master, ADDR_COMMAND, start_word, 1'b0, other_master,
                              ADDR_COMMAND, stop_word, 1'b0);
              clb_model_run_idle();
              reg_read(MASTER_APB, ADDR_STATUS, rdata, error);
              check(rdata[STATUS_DONE_BIT+:3] === 3'b000, "result after a run ended by STOP");
              check(race_bist_pulses == NUM_DOMAINS * race_shifts_before_stop(cfg),
                    $sformatf("%0d shift pulses in %0d cycles with cut_scan_en high",
                              race_bist_pulses, race_scan_cycles));
              ended_at[race_scan_cycles]++;
              if (shortest < 0 || race_scan_cycles < shortest) shortest = race_scan_cycles;
            end else begin
              other_first++;
              race_model_pair(other_master, ADDR_COMMAND, stop_word, 1'b0, start_master,
                              ADDR_COMMAND, start_word, 1'b0);
              race_stop_run();
            end
          end
        end
        $display("START from %s, %s from %s: START first %0d, other first %0d",
                 race_master_name(start_master), second == 0 ? "START" : "STOP",
                 race_master_name(other_master), start_first, other_first);
        foreach (ended_at[cycles])
          $display("  run ended by STOP after %0d cycles with cut_scan_en high: %0d", cycles,
                   ended_at[cycles]);
        check(start_first > 0 && other_first > 0,
              $sformatf("sweep of START from %s reached only one order",
                        race_master_name(start_master)));
        if (second == 1)
          check(shortest >= 0 && shortest <= RACE_STOP_NEXT_CYCLE_SCAN,
                $sformatf("no run ended by a STOP in the cycle after START (shortest %0d)",
                          shortest));
      end
    end

    cfg.length = 16;
    cfg.patterns = 2;
    cfg.window = capture_window(cfg);
    lbist_run(MASTER_APB, cfg);
  endtask
