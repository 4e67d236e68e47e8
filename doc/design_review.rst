Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
with only the requirements and the plan in hand. They worked concrete cases
through it and reported the faults they could show. A second review of the plan
added six more cases, and the implementation found three more. The revised plan
was reviewed again in the same way, and a review of the code of the first full
design added eleven cases. Every row gives
the failing case, its severity, the fix now in the design, and the test or run
that covers it. Tests are named as in ``dv/tests.list``, ``dv/tests_bsr.list``
and the unit testbenches, and are described in ``doc/verification.rst``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-1
     - STOP or a capture timeout ends a run while a slow domain (100 MHz, 4
       pulses) is still pulsing. BUSY drops, a new START opens the slow gate
       and ``dom_clk`` ORs two unrelated clocks. A new request raised before the
       old done falls is taken as done at once.
     - high
     - BUSY stays set until every capture request is low and every done seen is
       low again. STOP in a capture window acts after the open handshake closes.
       Each slow gate opens only while its fast side reports idle with its gate
       shut. A done that never falls sets DOMAIN_FAULT within 1024 cycles.
     - ``lbist_stop_slow_domain`` (STOP and timeout with a 100 MHz domain at 4
       pulses, immediate START, second signature against the model, every
       ``dom_clk`` pulse from one clock), clock controller unit testbench
   * - DR-2
     - TEST_MODE and START in one write, or START right after TEST_MODE, shift
       before the fast sides have shut their gates, so the chains get fewer
       shifts than the model assumes. A stopped ``func_clk`` never acknowledges.
     - high
     - STATUS.TEST_ACTIVE, START refused with CONFIG_ERROR while it is clear,
       CLOCK_ERROR and DOMAIN_FAULT within 1024 cycles without acknowledge, run
       length counted from START served.
     - ``lbist_config_error``, ``lbist_clock_fault``, RUN_CYCLES against the
       model's T in every ``lbist`` run
   * - DR-3
     - START and STOP sat in CTRL beside MODE and TEST_MODE. Under busy
       protection STOP is refused and compressed mode cannot end. Without it, a
       whole-word STOP from the TAP rewrites TEST_MODE mid-shift.
     - high
     - COMMAND register with write-1 START and STOP that read 0. STOP always
       accepted. MODE and TEST_MODE locked while busy. IRQ_ENABLE separate.
     - ``reg_busy_refused``, ``lbist_stop`` (STOP from each master in shift and
       in capture), ``lbist`` with ``+master=tap``
   * - DR-4
     - A ``bist_rst_n`` pulse shorter than a TCK or ``pclk`` period lands while
       a request is high. Both sides wait forever, or the stale request runs
       after reset while the APB reports an error and software retries, so the
       write is applied twice. A stopped ``bist_clk`` contradicts "wait for
       reset to end".
     - high
     - Engine request synchronizers reset high and need the request seen low.
       Each requester has an engine-reset flag set asynchronously and cleared
       only after the return to zero with the engine armed. The APB timeout
       counts from PSEL. Test-Logic-Reset clears the TAP's request side.
     - ``engine_reset_pulse`` (APB write, TAP access with TCK running and
       stopped), ``engine_reset_tap_write`` (the pulse swept across a TAP
       write), ``apb_bist_clk_stopped``, ``reset_alone``, formal proof of the
       handshake (``make formal``)
   * - DR-5
     - POST LBIST runs with ``trst_n`` held low. Every shift drives
       pseudo-random ``core_oe`` and ``core_out`` to the pins, giving bus
       contention on the board.
     - high
     - In LBIST mode with TEST_MODE set, ``pad_oe`` is forced inactive and
       ``lane_tx_hiz`` high without TCK. EXTEST-class instructions, CLAMP and
       HIGHZ take precedence. The pin table covers every combination.
     - ``pins_safe``, ``bsr_lbist_safe`` (with EXTEST loaded)
   * - DR-6
     - Simultaneous capture of domains 0 and 1 with a path from 0 to 1. Each
       fast side synchronizes the request on its own clock, so the order of
       capture and launch varies from run to run and the signature with it.
     - high
     - SEQUENTIAL capture (the default) runs enabled domains one after another
       in ascending order. ROTATE stays. No simultaneous mode.
     - ``lbist`` seeds 40 to 43 (every chain has a path to the next domain,
       random synchronizer delay, signature against the model)
   * - DR-7
     - In compressed mode the mask code loaded with pattern 2 overwrites pattern
       1's before unload 1 begins, and the designer and the model writer can
       pick opposite conventions.
     - medium
     - Shadow register. The code loaded with pattern i becomes active at the
       ``scan_en`` fall that starts capture i and masks unload i. The first
       unload is fully masked.
     - ``cs_mask_code`` (a code per pattern, X sources on the masked chains)
   * - DR-8
     - The large build needs 128 phase shifter outputs per 16-bit group, 4111
       cycles apart. A group that is a pure delay line offers only about 105.
     - high
     - Ring generator with a feedback connection ending strictly inside every
       group (a polynomial of seven terms). The table generator computes
       phases by discrete logarithm from the ring generator's own transition
       matrix and rejects pairs closer than 4111.
     - ``scripts/phase_shifter_table.py --check`` and the galois check, both in
       ``make test``
   * - DR-9
     - At update probability 1/8 the mean transition rate is 6.25 percent, and
       over 1,000 shift cycles the worst of 512 chains is about 8.5 percent.
       Adjacent LFSR stages in one group's AND make updates bursty.
     - medium
     - The target is measured over at least 16,384 shift cycles, and each
       group's AND takes stages four apart.
     - ``low_toggle_rate``
   * - DR-10
     - Back-to-back APB accesses wait for the previous handshake to return to
       zero, so the second takes 12 to 13 ``pclk`` cycles at worst, above 10.
       Ideal synchronizers in simulation hide it.
     - medium
     - Targets of 10 ``pclk`` cycles isolated and 14 back-to-back. The
       synchronizer model adds a random extra cycle under a plusarg.
     - ``apb_latency`` with ``+clb_sync_random``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R2-1
     - Only the outputs were made safe in LBIST. ``core_in`` followed
       ``pad_in``, so two POST runs with the board driving different pin values
       gave different signatures.
     - high
     - ``core_in`` is forced to 0 in LBIST mode with TEST_MODE set, whatever the
       instruction.
     - ``pins_safe``, ``pins_lbist_toggle``
   * - R2-2
     - A release synchronizer on ``trst_n`` makes the TAP ignore the first two
       TCK edges, so a host that goes straight to Shift-IR walks the
       controller through wrong states.
     - high
     - The TAP is reset by ``trst_n`` directly. The host holds TMS high at
       release, which keeps every TCK flop at its reset value.
     - ``bsr_trst_train``, ``tap_trst_release``
   * - R2-3
     - A late acknowledge from a timed-out write completes the next write,
       which is then lost. A short ``presetn`` pulse allows the same.
     - high
     - A requester that times out holds its request until the engine answers or
       resets and discards that answer. After a requester reset a flush
       handshake clears that master's responder in the engine before the next
       access, so no acknowledge from before the reset can complete it (CR-4).
     - ``access_late_ack``, ``tap_reset_write``, formal proof of the
       handshake with resets of both sides (bounded, 64 steps)
   * - R2-4
     - In compressed mode the shifting of a new load could begin before
       ``cut_scan_en`` had settled after the capture.
     - high
     - A load begins only after the whole capture sequence of 2S + W cycles.
       An earlier rise of ``scan_en`` sets CAPTURE_OVERRUN and the load waits.
     - ``cs_overrun``, sequencer unit testbench (early rises)
   * - R2-5
     - An engine reset just before the APB takes an acknowledged read gives
       PREADY and PSLVERR flops different views of the unsynchronized flag, so
       the read can end without error and with cleared data.
     - high
     - The flag reaches the requester's logic only through a synchronizer, and
       the engine's read-data and error registers are not reset.
     - ``engine_reset_read``
   * - R2-6
     - With a 20 ns tester ``bist_clk`` the engine first samples the request
       after the requester has raised it, never sees it low and ignores the
       first access after a reset.
     - high
     - The engine reports when it has seen the request low (armed), and the
       requester waits for that before it clears its engine-reset flag.
     - ``slow_tester``, ``slow_tester_release``

Review of the revised plan
--------------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-11
     - ``presetn`` pulses just after a write's request has reached the engine's
       synchronizer, with ``bist_clk`` at 50 MHz. The master then starts START,
       which changes address and data while the request is low, and the engine
       serves the old request with the new payload.
     - high
     - Address, data and write bit come from holding flops that no reset
       clears, loaded only as the request rises and kept after a requester
       reset until the flush acknowledge. The TAP's update stage is not reset
       either. An assertion holds the payload from request to acknowledge or
       flush acknowledge.
     - ``reset_write_cut`` (``presetn``, ``trst_n`` and TMS swept over the
       synchronizer window at 2.5 and 20 ns ``bist_clk``), ``access_late_ack``,
       ``tap_reset_write``, access proofs ``never_executed_after_flush``
       and ``payload_as_issued`` (bounded)
   * - DR-12
     - A read of SIGNATURE is acknowledged 2 ns before a ``bist_rst_n`` pulse,
       and the port completes it with OKAY and the cleared value.
     - high
     - The engine's read-data and error registers have no reset and change only
       when a request is served. An access acknowledged before the synchronized
       engine-reset flag completes normally. An assertion holds the response
       while the synchronized acknowledge is high.
     - ``reset_read_ack`` (``bist_rst_n`` swept across the acknowledge of a
       non-zero read from each master), ``engine_reset_read``
   * - DR-13
     - TEST_MODE = 0 from the TAP and START from the APB in the same engine
       cycle start a run while the fast gates reopen.
     - high
     - START also needs TEST_MODE in the cycle it is served. TEST_ACTIVE clears
       in the cycle after TEST_MODE is written to 0. A CTRL write is refused
       while the previous mode change is open. ``cut_scan_en`` is gated by
       TEST_ACTIVE.
     - ``race_mode_start`` (same and next cycle, both orders),
       ``race_mode_sequence`` (1, 0, 1 with a slow domain), sequencer unit
       testbench, sequencer proof ``scan_enable_in_test_mode``
   * - DR-14
     - A capture request for domain 3 reaches the fast side and ``func_clk[3]``
       stops. A retried START opens slow gate 3, and the late pulses merge with
       shift clocks when the clock resumes.
     - medium
     - A request is held until its done is seen, and the slow gate stays shut
       while a request or fault is held. A DOMAIN_FAULT ends the run in either
       mode (LBIST with FAIL, compressed scan as STOP). A faulted domain holds
       TEST_ACTIVE clear until its handshake closes or test mode has been left
       and acknowledged again.
     - ``capture_fault_lbist``, ``capture_fault_cs``, ``clock_fault_lbist``,
       ``clock_fault_cs``, ``clock_fault_mode``, clock controller and sequencer
       unit testbenches, clock proof (unbounded)
   * - DR-15
     - The first APB access after ``presetn`` waits for the flush and the
       re-arming and cannot meet the 10-cycle bound.
     - low
     - The 10 and 14 cycle bounds apply once the flush has closed. The
       specification gives separate bounds for the first access after each
       reset.
     - ``reset_first_access`` (measured from the first cycle after each reset),
       ``apb_latency``

Code review
-----------

A review of the RTL of the first full design, against the revised plan, found
the following. Each fix is in the design.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - CR-1
     - The ring generator was an internal-XOR LFSR, with stage 63 driving every
       feedback XOR, and not a ring generator.
     - medium
     - Ring generator built from one list of feedback connections, each moved
       along the ring until no stage drives more than one connection and no
       connection spans more than 27 stages. The phase shifter table is
       generated from its transition matrix.
     - ``python/galois`` (primitive polynomial, fan-out and one-XOR rules),
       ``phase_shifter_table``, every ``lbist`` and ``cs_*`` run against the
       model
   * - CR-2
     - The path from the TAP responder's acknowledge through the access decode
       and START into the sequencer was 28 levels deep, with 150 ps of slack
       at synthesis against the 375 ps margin.
     - medium
     - START and STOP are registered once in the register file, each master's
       request is decoded before the arbiter, and the sequencer's
       configuration compares and phase decodes are registered.
     - ``make synth`` (bist_clk slack in the README), ``race_start_command``,
       sequencer unit testbench
   * - CR-3
     - The START check read TEST_ACTIVE, which lagged a TEST_MODE write by two
       cycles (the RTL form of DR-13).
     - high
     - As DR-13.
     - ``race_mode_start``, ``race_mode_sequence``
   * - CR-4
     - A requester reset cleared that master's responder in the engine
       asynchronously, so a reset in the setup window of the serving edge could
       apply part of a write.
     - high
     - The master's reset reaches the engine only as a synchronized flush
       request, which clears the responder synchronously.
     - ``reset_write_cut``, ``tap_reset_write``, access proofs
       (bounded)
   * - CR-5
     - The requester's armed synchronizer was cleared asynchronously by
       ``bist_rst_n`` and fed several flops.
     - medium
     - On the requester side only the engine-reset flag takes ``bist_rst_n``,
       and it is read through a synchronizer.
     - ``engine_reset_pulse``, ``reset_read_ack``, ``engine_reset_tap_write``
   * - CR-6
     - A faulted domain was not skipped in later windows, so the run ended in
       CAPTURE_TIMEOUT, and a withdrawn request gave its pulses on re-entry to
       test mode.
     - medium
     - As DR-14. Leaving test mode drops the held request once functional mode
       is acknowledged.
     - ``capture_fault_lbist``, ``capture_fault_cs``, ``clock_fault_mode``,
       clock controller unit testbench
   * - CR-7
     - The test-mode and capture handshakes shared one watchdog, so a stuck
       mode change could report a capture fault early.
     - medium
     - Each handshake has its own watchdog.
     - ``clock_fault_mode`` (stuck mode change and stuck capture at once),
       clock controller unit testbench, clock proof
   * - CR-8
     - The pin multiplexer selects, ``lane_ac_mode`` and ``lane_rx_init`` were
       decoded from the instruction and TAP state, so a pad could see a decode
       glitch.
     - high
     - Each comes from a flop loaded with the instruction, and isolate and
       drive never change at the same edge.
     - ``bsr_pin_timing`` and the pin monitor in every boundary-scan test,
       assertion ``p_isolate_alone``
   * - CR-9
     - The top-level list had no runs from random initial state, because the
       monitors sampled before the reset had acted.
     - medium
     - The monitors wait until each reset has acted. Runs from random state are
       listed in both builds.
     - ``+random_state`` lines of ``lbist``, ``cs_random``, ``reset_alone``,
       ``reg_write_read``, ``masters_race`` and ``bsr_pin_timing``
   * - CR-10
     - The test plan's cover points were not collected.
     - medium
     - Covergroups and cover properties in the testbench, reported by
       ``make coverage``, which fails on a point not hit.
     - ``make coverage``, ``tap_instruction_states``, ``capture_domains``,
       ``phase_events``
   * - CR-11
     - ``reset_alone`` retried the first APB read after ``presetn`` when it
       failed, which hid the fault it was there to find.
     - low
     - The retry is gone. The first access must complete within the
       specification's bound.
     - ``reset_alone``, ``reset_first_access``

Found in implementation
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IM-1
     - A domain acknowledges test mode and then its ``func_clk`` stops. The
       capture request waits for a done that never rises, so BUSY stays set for
       ever.
     - high
     - A done that has not risen within 1024 cycles of its request sets
       CLOCK_ERROR and DOMAIN_FAULT. The request drops, the handshake counts
       as closed, and the domain's slow gate stays shut until its fast side is
       idle again.
     - sequencer and clock controller unit testbenches (stopped clock in a
       capture, restart near the watchdog limit)
   * - IM-2
     - The engine-reset flag is cleared only after the flush, as the plan has
       it. A second short ``bist_rst_n`` pulse that lands while the flush runs
       is then lost to the requester, and that master waits for ever.
     - high
     - The requester clears the flag once its request and the acknowledge are
       low, waits until it reads clear, and only then raises the flush
       request, so a later pulse sets the flag again and gives a second flush.
     - ``engine_reset_pulse``, ``reset_first_access``, access proofs
       ``progress_bounded`` (bounded)
   * - IM-3
     - One flag cannot tell an engine reset just before an access is taken
       from one just after it, so ending every access in flight with an error,
       as the plan has it, can report an error for an access that is then
       executed after the reset.
     - medium
     - The engine keeps a serve toggle that the flush clears and the reset does
       not. An access whose reset lands before the next edge of its master's
       clock after the take, and that the engine had not served, is issued
       again after the flush and executed once. The specification's table of
       resets in mid-access gives this outcome, and the known-issues list
       records the departure from the plan.
     - ``engine_reset_read``, ``engine_reset_tap_write``, ``reset_read_ack``,
       access proofs ``executed_at_most_once`` and
       ``never_executed_after_failure`` (bounded)

Review of the closure changes
-----------------------------

Two later changes were reviewed in the same way, each by a reviewer with only
the requirements, the specification and the change: the shared watchdog
prescaler with the merged pattern counter, which brought the small build
within its cell target, and the flush of the register-access handshake, whose
first fix was withdrawn after its review. The proof of a stranded request that
started the second change is listed first.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R3-1
     - The clock controller's unit testbench left the new ``watchdog_tick``
       input open, so no watchdog ever expired and every stopped-clock case
       failed.
     - medium
     - The testbench drives a 64-cycle prescaler at a random phase and checks
       every report to the cycle, with both ends of the range reached.
     - ``unit/clock_controller``
   * - R3-2
     - ``clock_fault_mode`` still required CLOCK_ERROR at least 1008 cycles
       after the CTRL write, while the watchdog may now report from t + 962.
     - medium
     - The test checks the specification's range from the cycles in which
       the write and each read can have been served.
     - ``clock_fault_mode``
   * - R3-3
     - RUN_CYCLES is 32 bits wide, but the longest run the configuration
       allows lasts about 1.4 x 10^11 cycles. PATTERN_INDEX wraps in compressed
       scan, where the number of loads has no limit.
     - low
     - The specification states that both registers count modulo their width.
       The RTL is unchanged.
     - none (arithmetic)
   * - AF-1
     - A flush closes on the acknowledge of an earlier flush request that a
       requester reset cut short. The late request then clears the armed state
       after the requester has issued an access, and the responder does not arm
       again while that request is high, so the master hangs until a reset.
       The proof reaches it after a ``bist_rst_n`` pulse during the flush that
       follows ``presetn``, and after a Test-Logic-Reset shortly after a flush
       acknowledge, with the master's clock up to twice as fast as
       ``bist_clk``.
     - high
     - The flush acknowledge is a flag that the flush request sets in the
       engine asynchronously and the responder clears after its own state, so
       a flush closes only on a flush that began after its request (R4-1).
     - access proofs ``request_never_stranded`` (``access.apb``,
       ``access.tap``), ``unit/access_link``
   * - R4-1
     - First fix of AF-1: the responder held a flush while it served a
       request and armed after every closed flush whatever the access request.
       With the requester's clock four times as fast as ``bist_clk`` and
       frequent ``presetn``, a flush closed on a late acknowledge again, a
       request dropped by the reset was served after the flush, and its
       acknowledge completed the next access with the wrong read data.
     - high
     - Withdrawn. The root cause is a flush acknowledge that does not answer
       its own request, which the flush flag removes.
     - ``unit/access_link`` (seed 313 with ``+clb_sync_random +reset_rate=40
       +no_engine_reset`` and seeds 301 to 400)
   * - R4-2
     - The responder's assertion that a valid request is held until served
       fired when a requester reset withdrew a request before its flush was
       seen, which the protocol allows.
     - medium
     - The assertion also accepts a request seen low.
     - ``unit/access_link``, ``make formal-sim-access``
   * - R4-3
     - The proofs bound the clock ratio to 2 and fix the synchronizer latency,
       so they could not reach R4-1.
     - low
     - The access link bench sweeps the ratio from 16 to 1/16 with the random
       synchronizer delay. The proofs keep their bound, which the known-issues
       list gives.
     - ``unit/access_link``
   * - R5-1
     - With the flush flag, the first request after a short ``presetn`` or
       after leaving Test-Logic-Reset came later than 11 A + 8 B and
       10 A + 8 B when the master's clock is much faster than ``bist_clk`` and
       a synchronizer takes its third cycle (362.5 ns against 331 ns with
       A = 1 ns and B = 40 ns). The flush before the change gave the same.
     - low
     - The specification's bounds are 11 A + 9 B and 10 A + 9 B, and the TAP
       completes within 9 ``tck`` plus 15 ``bist_clk`` periods.
     - ``unit/access_first``, ``reset_first_access``, ``reset_in_flush``
   * - R5-2
     - The first request after a short ``bist_rst_n`` missed 19 A + 8 B with a
       slow ``bist_clk`` (403 ns against 339 ns with A = 1 ns and B = 40 ns),
       partly because the blanking count started at three after the reset.
     - medium
     - The blanking count starts at zero after the engine reset, and the
       bounds are 19 A + 10 B and 22 ``tck`` plus 16 ``bist_clk`` periods.
     - ``unit/access_first``, ``reset_first_access``
   * - R5-3
     - The specification's reset reach and the crossing table did not name the
       flush flag, an engine flop that a master's reset sets and
       ``bist_rst_n`` leaves alone.
     - low
     - Both now give it.
     - none (document)
   * - IM-4
     - An APB transfer whose setup phase falls in the last cycle of
       ``presetn`` while ``bist_clk`` is stopped ended with PSLVERR in cycle
       257, one late, because its timer started in the access phase.
     - low
     - The timer counts a setup phase lost to the reset.
     - ``apb_reset_timeout``

Review of the crossing bounds
-----------------------------

The bounds on every clock-domain crossing path, the synchronizer model that
draws its extra cycle for each bit, and the watchdog prescaler's own unit were
reviewed in the same way, by a reviewer with only the requirements, the
specification and the change. The first row was a fault of release 1.1,
found by recomputing the argument of the pulse count's bound.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R6-1
     - A capture request is launched and ``func_clk[d]`` stops before the fast
       side sees it. The capture watchdog reports the domain, the run ends and
       BUSY falls, and PULSE_CFG is written. When the clock resumes, the fast
       side loads the new count, with no synchronizer, at an edge unrelated to
       the write, so the late capture gave 4 pulses where the held request
       asked for 1, and a write near that edge could be taken mid-change.
     - medium
     - The slow side keeps its own copy of the count, which follows PULSE_CFG
       while no launch is held and is frozen from the launch until done has
       been seen. The fast side loads only the copy. The specification says
       that a held request keeps the count it was raised with.
     - ``unit/clock_controller`` (``held_count_rewrite``), ``pulse_held``,
       clock proof ``pulse_count_of_request``
   * - R6-2
     - The bound on the flush request covers the path through the set of the
       flush flag to the responder's flush synchronizer, but the timer passes
       a set or clear pin only with its preset and clear arcs on, so the
       layout report never timed that path.
     - low
     - The layout hook turns the arcs on for one report of that path from
       ``tck`` and ``pclk`` at each corner, which ``make pnr`` checks against
       the bound.
     - ``make pnr``
   * - R6-3
     - The payload, response and LBIST safe registers get their bounds by a
       name pattern. A pattern that matched nothing left the paths on the
       tighter bound of the clocks and still passed, contrary to the
       sign-off document.
     - low
     - A pattern that matches no register fails ``make synth`` and
       ``make pnr``.
     - a copy of the constraints with a renamed pattern, read by the timer
       and by synthesis


Review of the capture close
---------------------------

A probe of release 1.2 found the fault below. Its fix was reviewed by a
reviewer with only the requirements, the specification and the change, who
worked the out-of-step cases, TEST_MODE cleared in mid-capture, fault release,
stopped clocks and resets through a model of one controller and its engine and
found no further fault.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - IM-5
     - LBIST with SE_SETTLE 0, ``bist_clk`` 2.5 ns, ``func_clk[1]`` 2.18 ns,
       PULSES[1] 3 and a window of about the least length that completes.
       Leaving FAST_DONE clears done and sets idle at one ``func_clk`` edge,
       and the two bits can reach ``bist_clk`` a cycle apart. The engine took
       the handshake as closed when done was seen low in the last window
       cycle, while the slow gate opened on idle a cycle later, so
       ``dom_clk[1]`` missed the first shift pulse of the unload and a good
       core ended with FAIL and no CAPTURE_TIMEOUT.
     - high
     - The controller reports done to the engine until the fast side has
       also been seen idle, or has been seen to leave test mode, since on its
       way to functional mode it can show idle too briefly to be seen. The
       capture watchdog's fall uses the same report. A handshake that closes
       too late for its window now ends the run with CAPTURE_TIMEOUT.
     - ``capture_close_shift``, ``cs_capture_close_shift``,
       ``unit/clock_controller`` (``done_idle_out_of_step``,
       ``left_in_mid_train``), clock proof ``shift_opens_slow_gate``
