Design review
=============

The plan was reviewed before design work by reviewers who had no part in it,
with only the requirements and the plan in hand. They worked concrete cases
through it and reported the faults they could show. A second review of the plan
added six more cases, and the implementation found one more. Every row gives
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
       shut. A done that never falls sets DOMAIN_FAULT after 1024 cycles.
     - ``lbist_stop_slow_domain`` (STOP and timeout with a 100 MHz domain at 4
       pulses, immediate START, second signature against the model, every
       ``dom_clk`` pulse from one clock), clock controller unit testbench
   * - DR-2
     - TEST_MODE and START in one write, or START right after TEST_MODE, shift
       before the fast sides have shut their gates, so the chains get fewer
       shifts than the model assumes. A stopped ``func_clk`` never acknowledges.
     - high
     - STATUS.TEST_ACTIVE, START refused with CONFIG_ERROR while it is clear,
       CLOCK_ERROR and DOMAIN_FAULT after 1024 cycles without acknowledge, run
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
       stopped), ``review_reset_tap_write`` (the pulse swept across a TAP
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
     - compressed-scan tests with a code per pattern and X sources on the
       masked chains (see ``doc/verification.rst``)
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
     - ``pins_safe``, ``review_pins_toggle``
   * - R2-2
     - A release synchronizer on ``trst_n`` makes the TAP ignore the first two
       TCK edges, so a host that goes straight to Shift-IR walks the
       controller through wrong states.
     - high
     - The TAP is reset by ``trst_n`` directly. The host holds TMS high at
       release, which keeps every TCK flop at its reset value.
     - ``bsr_trst_train``, ``review_trst_release``
   * - R2-3
     - A late acknowledge from a timed-out write completes the next write,
       which is then lost. A short ``presetn`` pulse allows the same.
     - high
     - A requester that times out holds its request until the engine answers or
       resets and discards that answer. A requester reset also resets that
       master's responder in the engine, so no acknowledge from before it can
       arrive. The first fix for the reset half, one discarded read after the
       requester reset, was shown insufficient by the formal proof (a stale
       acknowledge completed the read and the next access took the read's).
     - ``review_late_ack``, ``review_tap_reset_access``, formal proof of the
       handshake with resets of both sides (bounded, 100 steps)
   * - R2-4
     - In compressed mode the shifting of a new load could begin before
       ``cut_scan_en`` had settled after the capture.
     - high
     - A load begins only after the whole capture sequence of 2S + W cycles.
       An earlier rise of ``scan_en`` sets CAPTURE_OVERRUN and the load waits.
     - compressed-scan overrun test (see ``doc/verification.rst``)
   * - R2-5
     - An engine reset just before the APB takes an acknowledged read gives
       PREADY and PSLVERR flops different views of the unsynchronized flag, so
       the read can end without error and with cleared data.
     - high
     - The flag reaches the requester's logic only through a synchronizer, and
       the engine's read-data and error registers are not reset.
     - ``review_reset_read``
   * - R2-6
     - With a 20 ns tester ``bist_clk`` the engine first samples the request
       after the requester has raised it, never sees it low and ignores the
       first access after a reset.
     - high
     - The engine reports when it has seen the request low (armed), and the
       requester waits for that before it clears its engine-reset flag.
     - ``slow_tester``, ``review_slow_tester``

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
