Known issues
============

Every failing test, missed target, feature not yet built and weakness found by
a probe, a review or by reasoning is listed here, one line and a reason each.
Tests listed in ``dv/known_failures.list`` run in ``make test`` and are
reported there, but do not fail it.

Failing tests
-------------

None at present.

Missed targets
--------------

None at present.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Weakness
     - Reason or consequence
   * - The equivalence checks of the netlists do not look for glitches on
       clocks and resets or check clock crossings.
     - The block has several clocks, which the checker handles only with that
       rule off. The clock gates that synthesis adds to the small build are
       therefore checked for function, and by the gate-level runs, but not for
       glitches.
   * - The netlists run one top-level test in a make target, without timing.
     - ``make synth-gate-test`` runs ``lbist`` on the synthesized netlists
       with the typical-corner cell models and no delays. Six more runs passed
       when started by hand. The routed netlists are not simulated.
   * - The layout's DRC is the router's own.
     - The merged GDS of ``make pnr`` is not checked by a separate DRC or LVS
       run.
   * - ``lane_rx_init`` is asserted in Update-DR and Update-IR while AC mode is
       selected.
     - The timing follows the design's reading of IEEE Std 1149.6 and has not
       been checked against the standard's text, which was not available.
   * - Asserting ``trst_n`` clears several pin-control and update flops at
       once.
     - A pin can show 0 (``lane_tx_hiz`` 1) for the propagation delay of the
       reset before it settles to its functional value.
   * - The pin selects are free of glitches only because isolate and drive
       never change at the same ``tck`` edge.
     - Zero-delay simulation cannot show such a glitch, so the rule is checked
       by an assertion in ``clb_tap`` rather than at the pins.
   * - The AC observe cells sample the test receiver outputs without a
       synchronizer.
     - The receivers must hold their outputs stable around the rising edge of
       ``tck`` in Capture-DR.
   * - The isolated APB access latency is measured at exactly the target of 10
       ``pclk`` cycles.
     - There is no margin for a slower synchronizer.
   * - The reference model runs the LBIST schedule when START is served, and
       only up to 262,144 shifts.
     - A longer run stalls the simulation for about 1.5 s at the largest P and
       has no known signature in the model. ``lbist_check_result`` then skips
       the signature comparison, as it does for unmasked X sources. No line of
       the test lists runs that long to the end; ``config_accept_table``
       starts one and stops it.
   * - The unmasked-X half of ``x_sources`` runs only in the four-state
       simulator.
     - Verilator is two-state and cannot carry X.
   * - The access proofs cover clock ratios up to 2, and the clock
       controller's proof up to 3.
     - The TAP at 50 MHz against a 400 MHz ``bist_clk`` lies outside that
       range. Wider ratios, and periods that change from cycle to cycle, are
       exercised by the access link bench only.
   * - ``make formal`` checks ``progress_bounded`` of the access handshake to
       144 steps.
     - The unbounded proofs with their lemmas take 17 to 24 minutes each and
       stay outside ``make formal``, which would otherwise pass half an hour. A
       change of the access link must be followed by a run of
       ``access.apb_progress_lemmas`` and ``access.tap_progress_lemmas``.
   * - The unit testbenches and the formal benches run at one seed in
       ``make test`` and ``make formal``.
     - A sweep by hand of 192 runs over seeds 1 to 20 found two faults of the
       testbenches that seed 1 did not show, both mended. A fault of the
       design that only another seed shows would be missed the same way.
   * - The counts in a failed line of ``tb`` differ between the simulators
       when one of the testbench's own assertions fails.
     - Such an assertion calls ``fail()``, so the four-state simulator counts
       it as a failed check and again as a failed assertion, while the count
       read from Verilator, which is its total of errors, loses it when the
       checks are taken off. The verdict is the same in both.
   * - A payload cleared by a reset of its requester is seen only by a
       testbench check inside the block.
     - Such a payload would be a read of ID, which changes no register, and the
       flushed requester discards its response, so nothing at the ports shows
       it. The check is bound to ``clb_access_requester`` by its module and
       port names.
   * - A copy of the design runs with its own assertions off only in the
       four-state simulator.
     - Verilator applies ``$assertoff`` to the whole model whatever its scope,
       which would also turn off the testbench's assertions, so there the
       plusarg fails the run.
   * - ``reset_first_access`` does not approach the bound of the first TAP
       access after Test-Logic-Reset.
     - The host needs an IR scan of about 60 TCK cycles after Test-Logic-Reset
       before the first REG_ACCESS Update-DR, which outlasts the flush.
   * - An access whose engine reset lands after the take and before the next
       edge of its master's clock may be executed after the reset.
     - The architecture ends every access in flight at the engine-reset flag
       with an error. One flag cannot tell a reset just before the take from
       one just after it, so such an access, if the engine had not served it,
       is issued again after the flush and executed once. The specification's
       table of resets in mid-access gives this outcome.
   * - The engine-reset flag is cleared before the flush, not after it.
     - The architecture clears it only after the engine has been seen out of
       reset. Clearing it once request and acknowledge are low, and then
       running the flush, keeps a second short pulse from being lost, which
       could otherwise stop that master for good.
   * - The layout report gives the worst crossing path of each direction
       between two clocks, not of each crossing of the specification's table.
     - A synchronizer input and a held value that cross in the same direction
       share one figure, which is checked against the bound that the timer
       applies to the worse of the two.
   * - The looser bounds of the payload, response and LBIST safe registers
       are applied to the cells whose names match a pattern.
     - A name that matches nothing fails ``make synth`` and ``make pnr``, but a
       renamed register that matched a pattern by chance would get the looser
       bound without a warning.
   * - No minimum delay or hold check is applied to a crossing path.
     - The clocks are unrelated, so no hold edge exists. A path faster than
       the receiving flop's hold time only moves the sample by one cycle,
       which the synchronizers allow for.
   * - The per-bit synchronizer model lets two bits of one synchronizer
       arrive one cycle out of order even where the first changed a whole
       source cycle before the second.
     - Silicon can reorder only bits that change near the same receiving
       edge, so the model adds cases that cannot occur. It cannot hide a
       fault, and the design passes with it.
   * - The top-level testbench seeds its own stimulus from ``+seed``, which is
       1 where a line of ``dv/tests.list`` does not give it.
     - The seed of a line sets only the simulator's random start state and
       synchronizer latencies, so the random stimulus of a test is drawn from
       seed 1 in every line that lacks ``+seed``, and two such lines that
       differ only in their seed (two in the list) repeat it. The lines of
       ``capture_close_shift`` and ``cs_capture_close_shift`` carry ``+seed``.
   * - The clock controller's unit testbench runs with the fixed synchronizer
       latency.
     - Only ``done_idle_out_of_step`` puts one bit of the synchronizer towards
       ``bist_clk`` a cycle behind the other, by forcing its output, and only
       for done and idle. The other pairs of that synchronizer were worked
       through by reasoning, and the clock proof leaves every bit's latency
       free.
   * - ``reset_ratio`` checks the first APB access away from 250 MHz
       ``pclk`` and 400 MHz ``bist_clk`` against a bound that it derives.
     - The specification gives that access's PREADY cycle only at those
       clocks. The test adds 4 A + 6 B and one cycle to the specification's
       request bound, which at the nominal clocks gives 25 and 33 cycles
       against 21 and 31, so a small overrun at other ratios could pass.
   * - ``reset_in_flush`` reaches the stranded access of the flush handshake
       without the flush flag only in narrow windows.
     - Against that handshake, the APB case with ``presetn`` twice failed one
       of the four runs of ``make test`` that sweep it in the four-state
       simulator, and three of the four in Verilator, where only the small
       build was run. The APB case with a
       ``bist_rst_n`` pulse after a power-up reset needs ``bist_clk`` about
       1.1 to 1.2 times slower than ``pclk``, pulses shorter than a ``pclk``
       period and the random synchronizer latency, and failed one of its two
       runs. The TAP case needs ``bist_clk`` about 30 or more times slower
       than ``tck``, because the IR scan after Test-Logic-Reset otherwise
       outlasts the late flush, and failed both of its runs. The runs with
       ``bist_clk`` at a half and a third of the master's clock did not reach
       it for the TAP.
   * - The top-level test of the watchdog range places the report only
       within about 30 ``bist_clk`` cycles.
     - ``clock_fault_mode`` sees CLOCK_ERROR through APB reads, and each read
       and the CTRL write are placed in their engine cycle only within the
       bounds of their synchronizers. In its runs under ``make test`` the CTRL
       write fell in a window of up to 11 cycles, and the last read of 0 and
       the first read of 1 were up to 26 cycles apart. The prescaler's phase
       is not set from the ports, so the ends of the range are reached only
       in the clock controller's unit testbench, which checks every report to
       the cycle.
   * - The draw of ``scripts/mutants.py`` never picks a line of a statement
       that spans several lines.
     - A line is a candidate only if it holds a whole statement, so of the
       start check in ``clb_csr`` only the INIT_CYCLES line can be drawn.
       Faults of the toggle rule in that check are hand-chosen rows instead.
   * - The draw's comparison swap splits a sized cast such as
       ``INIT_CYCLES_WIDTH'(CODE_CYCLES)``.
     - The changed line does not build, so a row drawn there would leave the
       table and the fault it stands for would not be tried.
   * - ``start_clears_result`` ends its pin watch of a finished run at the
       first rise of ``bist_done``, not at the model's end cycle.
     - A ``bist_done`` that rose early on its own would end the watch and
       pass. STATUS.DONE, of which the pin is a copy, is polled while BUSY is
       set and must read 0 there.
