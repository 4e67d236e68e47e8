Clayton-LBIST verification
==========================

The block is verified at the top level by one SystemVerilog testbench, ``tb``
in ``dv/tb/tb.sv``, which drives every port of ``clb_large`` or ``clb_small``
and checks the results against the C reference model over DPI. The testbench
and the model are both written from the interface specification. Expected
values come from the model or from a computation in the testbench, never from
the design. The testbench runs in the four-state simulator and in Verilator.

Testbench structure
-------------------

The build is chosen at compile time. The define ``CLB_SMALL`` selects
``clb_small``, and without it ``clb_large`` is instantiated. The file lists are
``dv/tb/tb_large.f`` and ``dv/tb/tb_small.f``, with paths relative to the
repository root, and the model's C sources are compiled with them.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Function
   * - Clocks and resets
     - ``tb.sv``
     - ``tck`` 50 MHz, ``pclk`` 250 MHz, ``bist_clk`` 400 MHz (settable and
       stoppable), ``func_clk[d]`` 1 GHz by default, settable and stoppable per
       domain
   * - JTAG driver
     - ``tb_jtag.svh``
     - TAP state tracking by its own table of the IEEE Std 1149.1 state
       diagram, IR and DR scans, the REG_ACCESS protocol with the wait in
       Run-Test/Idle, status codes
   * - APB4 master
     - ``tb_apb.svh``
     - Transfers with latency measured from PSEL to PREADY, back-to-back
       streams, protocol assertions at the ports
   * - Tester driver
     - ``tb.sv``
     - ``scan_en`` and ``scan_in`` on the falling edge of ``bist_clk``,
       ``scan_out`` recorded on the rising edge
   * - Core under test
     - ``tb_core.sv``
     - Behavioral scan chains clocked by ``dom_clk`` (see below)
   * - Pins
     - ``tb.sv``
     - ``pad_out`` looped to ``pad_in``, or random values on ``pad_in``,
       random ``core_out`` and ``core_oe`` on every shift
   * - Monitors
     - ``tb_monitor.svh``
     - Source of every ``dom_clk`` pulse, capture pulses per domain per window,
       shifts per domain, ``chain_in`` on every shift, transition rate of
       ``chain_in``, ``core_in`` and safe pins during a run
   * - Register checks
     - ``tb_regs.svh``
     - Every access of both masters passed to the model, reads compared where
       the model knows the value
   * - Tests
     - ``tb_tests_*.svh``
     - One task per test, selected by ``+test=NAME``

Each master has one server process that performs its accesses, and tests
request accesses from it. Both masters can therefore run at the same time, but
only one process may use a master at a time. APB signals change 1 ps after the
rising edge of ``pclk``, and a request made right after the edge that completed
the previous transfer runs back-to-back without an idle cycle. Each test runs
in a process of its own, which keeps the compiled testbench small in
Verilator.

The model sees every access in the order the engine serves it. START is given
to the model before it is written to the design, because the first shifts come
before the write completes. Where two masters race, the testbench finds the
order from the outcome and then gives the model both accesses in that order.
The model is told the events that it cannot time itself: TEST_ACTIVE seen,
the end of an open change of TEST_MODE, ``bist_done`` risen, a capture timeout,
a clock fault, BUSY low after STOP, and an engine reset. A change of TEST_MODE
that leaves test mode shows no status bit when it closes, so the testbench
writes CTRL with the value it already holds until the write is accepted. Such a
write changes nothing and is refused exactly while a change is open, and the
model must agree that one was open for every refusal.

Every clock half period is a multiple of 10 ps. The edges of ``bist_clk`` fall
on multiples of 10 ps and those of ``func_clk`` on 3 ps past them, so that each
``dom_clk`` edge can be traced to exactly one of its two clocks by its time.

A watchdog ends a test with ``$fatal`` after a bound of ``pclk`` cycles (400,000
unless ``+max_cycles`` sets it), so a hang fails the test instead of reaching a
wall-clock time-out. Every test ends with one line, ``TEST PASSED name`` or
``TEST FAILED name: reason``, and calls ``$finish``. Any ``$error`` fails the
test, including those of the design's own assertions, so a run passes only
when it prints ``TEST PASSED`` and exits with status 0.

Core under test
---------------

The core has state b[c][i] for chains c = 0 to ``NUM_CHAINS`` - 1 and positions
i = 0 to L - 1, with L the CHAIN_LENGTH of the run. Position 0 is the flop that
takes ``chain_in[c]``, and ``chain_out[c]`` is b[c][L-1]. Chain c is clocked by
``dom_clk[c mod NUM_DOMAINS]``.

On a rising edge of ``dom_clk[d]`` while ``cut_test_mode`` is 1, every chain c
of domain d changes as follows, all right-hand values being taken before the
edge:

* with ``cut_scan_en`` 1 it shifts: b[c][0] takes ``chain_in[c]`` and b[c][i]
  takes b[c][i-1],
* with ``cut_scan_en`` 0 it captures: b[c][i] takes
  b[c][i] XOR (b[c][(i+1) mod L] AND NOT b[(c+1) mod NUM_CHAINS][i]), and
  b[c][0] also takes ``core_in[c mod NUM_IO]`` in the XOR.

Chain (c+1) mod ``NUM_CHAINS`` lies in the next domain, so every capture has a
path between two domains. With N pulses the capture is applied N times. The
domains capture one after another in SEQUENTIAL mode, which makes the result
deterministic. A chain marked as an X source captures X into b[c][0] at every
capture instead, and the model treats that bit as unknown. While
``cut_test_mode`` is 0 the core ignores its clocks. The core starts in an
unknown state, and a full load overwrites every bit before it is observed.

Each chain keeps its bits in a ring with a head index, so a shift costs one
write per chain and the length of the chain does not matter. ``core_in`` is 0
in LBIST mode by specification, and compressed-scan tests will hold ``pad_in``
at 0.

Running the tests
-----------------

``dv/tests.list`` holds one run a line: the test name, the build (``large`` or
``small``), the seed, and plusargs. ``make test`` runs every line in both
simulators, and ``make test ONLY=REGEX`` runs only the runs and checks whose
names match, with the compiles they need. A run is named
TEST/BUILD/SIMULATOR/SEED, for example ``lbist/small/verilator/20``. The seed
goes to the simulator's own seed option. A Verilator run stops at its first
error with a non-zero exit and no result line, so an assertion of the design
fails the run in both simulators. Most runs set ``+clb_sync_random``, which makes
every synchronizer add a random third cycle. The notes in ``tools/`` give the
simulator commands. A run fails after 600 s, and a compile or a whole step
(lint, elab, the proofs, the mutants) after 1800 s (``TEST_TIMEOUT`` and
``COMPILE_TIMEOUT``). The runner names every run and step that took more than
a third of its time-out.

LBIST runs take their setup from plusargs.

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+length``
     - 16
     - CHAIN_LENGTH
   * - ``+patterns``
     - 4
     - PATTERN_COUNT
   * - ``+settle``
     - 2
     - SE_SETTLE
   * - ``+window``
     - computed
     - CAPTURE_WINDOW, by default long enough for every handshake
   * - ``+rotate``
     - 0
     - capture mode ROTATE
   * - ``+domains``
     - all
     - DOMAIN_ENABLE
   * - ``+pulses``
     - 0
     - PULSE_CFG in hexadecimal
   * - ``+toggle``, ``+weight``
     - 0, 3
     - low-toggle enable and weight
   * - ``+func_period``
     - 1000
     - ``func_clk`` period of every domain in ps
   * - ``+slow_domain``, ``+slow_period``
     - 1, none
     - one domain at another period
   * - ``+master``
     - ``apb``
     - master that configures and starts the run
   * - ``+runs``
     - 2
     - runs in a row, the second with the model's signature as EXPECT

Tests
-----

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``reg_reset``
     - Every mapped register read from both masters after reset, against the
       model and the reset values, ID and ID_CHAINS included
   * - ``reg_write_read``
     - Random writes with random PSTRB from one master, read back from the
       other, against the model and a copy kept from the register table.
       COMMAND reads 0, STOP without a run has no effect, and CONFIG_ERROR
       clears only when written with 1
   * - ``reg_busy_refused``
     - Writes to every locked register from both masters during a run are
       refused and change nothing, IRQ_ENABLE and STATUS stay writable, START
       while busy is refused (DR-3)
   * - ``reg_unmapped``
     - Unmapped addresses give an error response and read 0 from both masters,
       and APB byte address bits 1:0 are ignored
   * - ``tap_states``
     - Every one of the 32 transitions of the state diagram, each followed by
       a DR scan that shows IDCODE or BYPASS as the table predicts, and
       ``tdo_oe`` in every cycle
   * - ``tap_instructions``
     - IR capture value, IDCODE after Test-Logic-Reset by TMS and by
       ``trst_n``, BYPASS for its own opcode, CLAMP, HIGHZ and an unlisted
       opcode, a REG_ACCESS read, ``tdo`` changing only on the falling edge
   * - ``masters_race``
     - Writes to one register from both masters at 24 offsets leave one of the
       two values, both complete, and the model follows the order seen. START
       from both at 8 offsets is accepted exactly once
   * - ``apb_latency``
     - 200 isolated accesses within 10 ``pclk`` and 200 back-to-back accesses
       within 14 ``pclk`` each, printed as measured (DR-10)
   * - ``reset_alone``
     - ``trst_n`` during a TAP write and ``presetn`` during an APB write, each
       with the other master busy and a run going on, then an access in the
       first cycle after the reset. The run still matches the model.
       ``bist_rst_n`` during a run with both masters busy, then an access in the
       first cycle after it, reset values, no result, and a new run
   * - ``engine_reset_pulse``
     - A one-cycle ``bist_rst_n`` pulse during an APB write and during a TAP
       write with TCK running and with TCK stopped: error reported, or OK for
       a TAP write that the engine acknowledged before the reset, register at
       its reset value, next access succeeds (DR-4). With TCK stopped the pulse
       falls before the next rising edge after the take, so the write may also
       be served after the reset and stand
   * - ``apb_bist_clk_stopped``
     - APB read and write with ``bist_clk`` stopped end with PSLVERR within 256
       cycles, and the bus recovers when the clock restarts
   * - ``slow_tester``
     - ``bist_clk`` at 50 MHz, an APB and a TAP access right after an engine
       reset, then a run against the model
   * - ``lbist``
     - Full run against the model: ``chain_in`` on every shift, capture pulses
       per domain per window, shifts per domain, SIGNATURE, PASS and
       ``bist_pass``, PATTERN_INDEX, RUN_CYCLES against the formula for T,
       ``irq`` after DONE
   * - ``lbist_config_error``
     - START refused with CONFIG_ERROR for TEST_ACTIVE clear, PATTERN_COUNT 0,
       CHAIN_LENGTH 0 and 4097, SEED 0, WEIGHT 5 and toggle seed 0 (DR-2)
   * - ``lbist_clock_fault``
     - A stopped ``func_clk`` gives CLOCK_ERROR and its DOMAIN_FAULT bit, START
       is refused, and after the clock restarts a run matches the model (DR-2)
   * - ``lbist_stop``
     - STOP in shift and in capture from each master, no result, BUSY low, then
       a run that matches the model (DR-3)
   * - ``lbist_stop_slow_domain``
     - A domain at 100 MHz with 4 pulses: STOP while it pulses, and a capture
       timeout, each followed at once by START, with every ``dom_clk`` pulse
       from one clock and the second run matching the model (DR-1)
   * - ``low_toggle_rate``
     - Transition rate of every chain input over at least 16,384 shift cycles,
       at most 7.5 percent at weight 3 and a mean of 45 to 55 percent with
       low-toggle off, both printed as measured (DR-9)
   * - ``x_sources``
     - Unmasked X sources make the signature unknown (four-state simulator
       only), masked X sources leave it known and matching the model
   * - ``pins_safe``
     - During an APB-started run with ``trst_n`` held low and ``pad_in``
       toggling, ``pad_oe`` stays 0, ``lane_tx_hiz`` 1 and ``core_in`` 0, and
       the signature matches the model (DR-5)

Paths between domains are exercised by every LBIST run, and the runs of
``lbist`` with several seeds and ``+clb_sync_random`` cover DR-6. The lines of
``dv/tests.list`` cover L = 1, a typical L and L = 4096 with P = 1 in the small
build, P = 1 and many, every toggle weight, both capture modes, every pulse
count, and ``func_clk`` faster and slower than ``bist_clk``.

Clock controller unit testbench
-------------------------------

``dv/unit/clock_controller/tb_clock_controller.sv`` drives one
``clb_clock_controller`` as the engine would and checks ``dom_clk`` against the
requests. It runs 24 rounds, each with a new pair of clock periods (nominal,
``func_clk`` slower than ``bist_clk``, ``bist_clk`` 20 times slower and
random). At every edge of ``dom_clk`` it checks that the two gate latches are
not both open and that no phase is shorter than the faster clock's half period,
in functional mode that ``dom_clk`` equals ``func_clk``, and for every shift
burst and capture that the pulse count is exact. The watchdog faults are
checked against the limit of 1024 ``bist_clk`` cycles from their own edge.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - Engine resets in functional mode
     - ``dom_clk`` equals ``func_clk`` throughout
   * - Test sessions of shifts and captures, quick toggles of ``test_mode``,
       leaving test mode while shifting, engine reset in test mode
     - exact shift and capture pulse counts, capture pulses at the
       ``func_clk`` rate, no fault, ``mode_open`` high from the change until
       the acknowledge
   * - ``func_clk`` stopped before test mode is entered
     - test-mode fault after the limit, no acknowledge
   * - Done stuck high, request withdrawn, capture on a stopped clock resumed
       before and after the limit
     - fault timing, slow gate shut while the fault or launch is held, exact
       pulses once the clock resumes
   * - ``func_clk`` stopped after the first pulse of a train and resumed after
       the fault
     - fault after the limit, acknowledge low and slow gate shut while held,
       PULSES + 1 pulses in all, acknowledge back after the answer
   * - A stuck capture and then a stuck change to functional mode
     - one fault from each watchdog, each at its own limit, ``mode_open``
       closed by the fault, the request dropped on the way to functional mode,
       no pulse after re-entry until a new request
   * - A request withdrawn on a stopped clock and test mode left
     - no fault, the request never served, no pulse after re-entry until a new
       request

Assertions
----------

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``assert_setup_then_access``
     - A setup phase is followed by an access phase
   * - ``assert_request_stable``
     - Address, direction, data and strobes hold while PREADY is low
   * - ``assert_ready_in_access``
     - PREADY only in an access phase
   * - ``assert_error_with_ready``
     - PSLVERR only with PREADY
   * - ``assert_read_data_quiet``
     - PRDATA is 0 except on a successful read
   * - ``assert_outputs_known``
     - PREADY, PSLVERR and ``irq`` are never unknown out of reset
   * - ``assert_reset_values``
     - APB outputs at their reset values while ``presetn`` is low
   * - ``assert_engine_reset_values``
     - Engine outputs at their reset values while ``bist_rst_n`` is low
   * - ``assert_scan_out_quiet``
     - ``scan_out`` is 0 outside compressed scan

Cover points
------------

The cover points of the test plan are collected in ``dv/tb/tb_cover.svh``
from the ports and from the testbench's own transactions, never from inside
the RTL. Port monitors decode every APB transfer and every TAP scan (state by
the IEEE Std 1149.1 table, instruction, register access fields and captured
status), and keep a copy of the configuration that either master has written
with success. A phase tracker classifies every ``bist_clk`` cycle from
``cut_scan_en``, ``cut_test_mode``, the source of each ``dom_clk`` edge, the
registered ``scan_en`` pin, ``bist_done`` and STATUS reads.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycle seen at the ports
   * - LOAD
     - ``cut_scan_en`` high before the first shift of a run (LBIST load, fill
       and settle, compressed scan until the first load)
   * - INIT
     - compressed scan, the INIT_CYCLES cycles that follow a registered
       ``scan_en`` high without a shift pulse
   * - SHIFT
     - ``cut_scan_en`` high with a ``dom_clk`` edge from ``bist_clk``
   * - SETTLE_LOW
     - ``cut_scan_en`` low in a run, before any capture pulse
   * - CAPTURE
     - ``cut_scan_en`` low, after a ``dom_clk`` edge from ``func_clk``
   * - SETTLE_HIGH
     - ``cut_scan_en`` high after a capture, before the next shift or init
       cycle
   * - COMPARE
     - LBIST, ``cut_scan_en`` low after the last of (P + 1) L shifts
   * - DONE
     - the cycle in which ``bist_done`` rises
   * - IDLE
     - no run: test mode off, after ``bist_done``, an engine reset, a STOP
       request or a STATUS read with BUSY clear

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_phase``
     - Each phase of each mode, and 25 transitions: the normal sequence of
       each mode, a load without shift in compressed scan, STOP from load,
       shift, capture and (compressed scan) settle, and a capture timeout
     - at every change of phase
   * - ``cg_run``
     - SEQUENTIAL and ROTATE crossed with 1 to ``NUM_DOMAINS`` enabled
       domains, low-toggle off and weights 0 to 4
     - in the first cycle of each run
   * - ``cg_pulses``
     - Each domain crossed with 1 to 4 capture pulses
     - at the end of each capture sequence, for every domain that pulsed
   * - ``cg_mask``
     - NONE, MASK_ONE, OBSERVE_ONE and MASK_ALL
     - after the init cycles, from the channel words registered in them
   * - ``cg_event``
     - STOP, ``trst_n``, Test-Logic-Reset by TMS, ``presetn`` and
       ``bist_rst_n``, crossed with the five phases of an LBIST run and the
       six of compressed scan
     - at the STOP request (PSEL or Update-DR) and at each reset
   * - ``cg_race``
     - An APB write to the register of a TAP write in flight, and the same on
       COMMAND
     - at the end of the APB write. A TAP access is in flight for 4 ``tck``
       plus 6 ``bist_clk`` periods from Update-DR
   * - ``cg_apb_error``
     - PSLVERR for an unmapped address, a read-only register, a register
       locked while busy, START while busy, START with an invalid
       configuration, an engine reset and the timeout
     - at each PSLVERR
   * - ``cg_tap_error``
     - The same kinds for status ERROR, without the timeout, which the TAP
       does not have
     - at each captured ERROR, for the access it reports
   * - ``cg_tap_status``
     - OK, PENDING, ERROR and IGNORED
     - at each capture of the register access status
   * - ``cg_tap``
     - 11 instructions (the 10 listed and one unlisted opcode) crossed with
       the 15 states other than Test-Logic-Reset, which always holds IDCODE
     - at each rising edge of ``tck``

Two cover properties complete them: ``cover_capture_overrun`` (``scan_en``
rises while ``cut_scan_en`` is low in compressed scan) and
``cover_done_interrupt`` (``irq`` rises within 16 ``pclk`` cycles of
``bist_done``).

Verilator collects covergroups with ``--coverage-user`` and writes their bins
to the coverage data file of each run. It collects plain bins and crosses only
and returns 0 from ``get_coverage()``, so every transition is a value of one
encoded coverpoint and the bins are read from the data files.
``dv/coverage.vlt`` turns coverage off for every testbench file except
``tb_cover.svh``, because ``coverage_off`` also drops cover properties.
``make coverage`` sums the bins of every Verilator run of ``make test`` per
build, prints each covergroup with the number of bins hit, names every bin not
hit, and fails when a bin is not hit in either build. The four-state simulator
compiles the same covergroups but writes no coverage data.

Three tests exist for cover points that no other test reaches.
``tap_instruction_states`` holds every instruction through every state of the
TAP, shifting zeros so that REG_ACCESS starts only reads, and ends with an
Update-DR while an access is pending with ``bist_clk`` stopped, which must give
PENDING, then IGNORED, then OK once the clock runs. ``capture_domains`` runs
both capture modes with every number of enabled domains, a random set of each
size and random pulse counts, against the model. ``phase_events`` (with
``+compressed=1`` for compressed scan) waits for each phase of a run and then
applies STOP, a ``trst_n`` pulse, Test-Logic-Reset by TMS, a ``presetn`` pulse
or a ``bist_rst_n`` pulse. After a reset of a master the run must go on
shifting, after STOP and the engine reset BUSY must fall with no result, and
after the engine reset CTRL must read 0. Its accesses are not given to the
model, which does not follow resets in the middle of a run.

``make coverage`` over the 193 Verilator runs of ``make test ONLY=verilator``
on the merged tree gave 97.8 percent of 1,044 lines and 97.8 percent of 1,250
branches, and every cover point bin hit in both builds.

These cover points cannot be collected, for the reasons given:

.. list-table::
   :header-rows: 1

   * - Cover point
     - Reason
   * - X source unmasked and masked, X on a chain the mask code masks
     - Verilator is two-state, so no X reaches the MISR. ``x_sources`` and
       ``cs_mask_code`` check both cases in the four-state simulator, which
       writes no coverage data
   * - Which master is served first when both meet in one engine cycle
     - The order is not visible at the ports. ``masters_race`` prints how often
       each order was found from the outcome

Simulators and run time
-----------------------

Every line of ``dv/tests.list`` and ``dv/tests_bsr.list`` runs in both
simulators, with the same seed and plusargs, so no sweep is split between
them. The four-state simulator also checks what only it can see: the unmasked
X sources of ``x_sources`` and the X sources under the mask code in
``cs_mask_code``, which are compiled out in Verilator. Verilator runs measure
line, branch and cover point coverage, and its first error ends the run.

Most of the time of the Verilator runs went into the testbench's own
scheduling. Each master's access task was inlined at every call site with a
wait on a local counter, which gave about 1,300 distinct triggers that
Verilator evaluated at every time step. One wait on the request flag of each
master leaves 34 triggers, and ``reg_write_read`` in the small build went from
150 s to 8 s of processor time. A new wait or event control inside a task
that is called from many places must not name a local of that task.

The runs below were made with ``make test ONLY=...`` at ``NPROC=2`` (two
jobs at a time) on the shared machine, with a load average of 5 to 30 on its
8 cores.

.. list-table::
   :header-rows: 1

   * - Runs
     - Result
   * - Every run in the four-state simulator with the unit benches, on the
       merged tree (191 runs)
     - all pass, 199 s in all, none longer than 11 s
   * - Every run in Verilator with the unit benches, on the merged tree (193
       runs)
     - all pass, 552 s in all, the longest 100 s (unit sequencer bench) and 33 s
       (``reg_write_read``, large build). ``tap_reset_write`` in the
       large build, which reached the 600 s time-out before, took 86 s in an
       earlier run
   * - Verilator compiles of ``tb`` (small, large) and ``tb_bsr`` (small,
       large), one job each
     - 597 s, 643 s, 118 s and 162 s

Every run took less than a third of its 600 s time-out. A compile has its own
time-out of 1800 s, because the compile of ``tb`` took up to 729 s on the
loaded machine. The proofs took 435 s and the mutants 285 s in the run below,
so the whole steps share the compiles' time-out.

``.ci/run`` on a clean clone of the merged design, on 8 otherwise idle cores
with an empty ``HOME``, ran ``make ci-full`` in 8.6 minutes, including the
Python environment, and ended with 396 passed, 0 failed. Every test run took
less than a third of its time-out. After the whole steps were given the
longer time-out, a second run on a clean clone took 11.1 minutes with the same
result and no run or step over a third of its time-out.

Random start state
------------------

A line of ``dv/tests.list`` or ``dv/tests_bsr.list`` with ``+random_state``
starts every flop and latch of ``clb_top`` from a random two-state value (see
``tools/``). The lines with it run ``lbist``, ``cs_random``, ``reset_alone``,
``reg_write_read``, ``masters_race`` and ``bsr_pin_timing`` in both builds,
and three other boundary-scan tests.

From such a start a reset synchronizer can already hold its reset level when
the reset is asserted, so the logic behind it sees no falling edge and is
cleared at its first clock edge in reset instead. The checks of reset values
(``assert_engine_reset_values`` and ``assert_reset_values``) therefore start
at the second ``bist_clk`` or ``pclk`` edge in reset, and the ``dom_clk``
checks start once the first reset has ended.

Coverage exclusions
-------------------

``dv/coverage_exclusions.list`` gives each excluded range as the file, the text
of its first line, the text of its last line and the reason, separated by
``|``. ``make coverage`` finds the range by the text, with leading and trailing
blanks ignored, so an edit elsewhere in the file moves the range with its code.
An exclusion fails ``make coverage`` when its first line is not found exactly
once, when no line after it matches its last line, or when the range holds no
coverage point.

.. list-table::
   :header-rows: 1

   * - Range
     - Reason
   * - ``input_stages`` in ``clb_misr.sv`` and the constant functions of
       ``clb_ring_generator.sv``
     - constant functions, evaluated only during elaboration for a localparam
   * - The named properties of ``clb_bsr.sv``
     - Verilator places their points at the declaration and never counts them,
       although the assertions are evaluated on every ``tck`` edge

Pin control timing
------------------

``dv/tb_bsr/tb_bsr_pins.svh`` judges every change of ``pad_out``, ``pad_oe``,
``core_in``, ``lane_tx_hiz``, ``lane_tx_test_en``, ``lane_ac_mode`` and
``lane_rx_init`` in every boundary-scan test. A change is judged 1 ps after it
happens, against the events of its own time step: the falling edge of ``tck``
in Update-IR, Update-DR or Test-Logic-Reset, a rising edge of ``tck`` entering
or leaving an update state, a rising edge of ``bist_clk``, and changes of
``core_out``, ``core_oe`` and ``pad_in``. Each output is allowed the events of
the pin control timing table for the instruction in effect at the change.
Changes while ``trst_n`` is low or at its falling edge are not judged,
and its release may change nothing.

``bsr_pin_timing`` drives 300 random steps: loads of a random instruction (the
ten listed and an unlisted opcode), DR scans with random data (zeros under
REG_ACCESS, so that only reads start), random TMS walks with TDI low, ``trst_n``
pulses, changes of the LBIST safe state through CTRL, and idle cycles, while
``core_out`` and ``core_oe`` change on every ``bist_clk`` cycle. The pins are
also compared with the boundary-scan model at every sample point. A change of
``lane_ac_mode`` forced by the testbench in Shift-DR, tried once on a copy of
the testbench, was reported by the monitor.

Not yet covered
---------------

Compressed-scan capture with live pins is not tested. The compressed-scan
tests load CLAMP so that ``core_in`` stays 0, which the model assumes.
``pins_safe`` holds ``trst_n`` low and loads no instruction. The precedence of
EXTEST, CLAMP and HIGHZ over the LBIST safe state is tested by
``pins_lbist_toggle`` and ``bsr_lbist_safe``.

Mutation testing
----------------

``make mutants`` applies one-line faults in the RTL, each to its own copy of
``rtl/`` under ``build/mutants/``, and runs the one test named for it in the
simulator. The table ``dv/mutants.tsv`` holds every fault with its unit, file,
line, kind (control or data), old text, new text, test and state.
``scripts/mutants.py draw`` picks the lines with ``shuf``, from control logic
(state machines, counters, handshakes and enables) and from the datapath, over
the units' own files without the packages, the wrappers and the build tops, and
the table holds 15 of each. It takes each fault from a fixed list of operators:
invert a condition, swap ``&&`` and ``||``, change a constant by one, swap
``==`` and ``!=``, drop a term of an XOR, AND or OR, replace a reset value, swap
the sides of a comparison, drop a negation, and tie a right-hand side to 0. A
row leaves the table only when it does not build or its line is gone, later
draws only add rows, and an id that has left is never given again. A row is
found by its old text, so a line that has moved is still run, and
``--update`` writes its new line number.

Each test is first run without a fault, and a fault counts only against a test
that passes. A failing test or the testbench's cycle watchdog kills a mutant. A
build error or a wall-clock time-out (120 s) is no kill. The runs use one copy
of ``dv/`` taken at the start, so that an edit in the work tree cannot break the
build of some mutants and not of others. All rows run in parallel. The target
prints one summary line and fails when more than two mutants survive without an
equivalence proof or a waiver, when more than two are waived, or when a test
fails without its fault.

A survivor that no test can see is proved equivalent with eqy.
``make mutants-proofs``, which ``make mutants`` runs first, writes the row's
copy of ``rtl/`` with ``scripts/mutants.py apply`` and runs
``dv/equivalence/ID.eqy`` on the unit. A row marked equivalent without that file
counts as a survivor.

Earlier draws
~~~~~~~~~~~~~

Three rows of the first draw left the table (one assigned ``'0`` to an
enumeration and did not build, and the lines of two were rewritten), and three
more control rows were drawn in their place. The first full run left four
survivors, each showing a missing check: the mask code faults m10 and m19 (no
compressed-scan test existed yet), m16 (CTRL.TEST_MODE was never read back) and
m29 (``tdo`` was not checked outside the shift states). The checks were added
and the four rows now name ``cs_mask_code``, ``lbist_clock_fault`` and
``tap_states``.

After the changes to the boundary register, the register file and the
sequencer, the lines of five rows were gone: m04, m30 and m32 in
``clb_bsr.sv``, m07 in ``clb_csr.sv`` and m13 in ``clb_sequencer.sv``. They left
the table. Four control rows and one data row (m34 to m38) were drawn in their
place and committed before they were run. m38, which clears one feedback
connection of the ring generator, failed the generator's elaboration checks and
did not build, so it left too and m39 was drawn in its place. The other 25 rows
were found by their text, 20 of them at a new line, and all were run again.

The APB timer row
~~~~~~~~~~~~~~~~~

m08 sets the reset value of the APB transfer timer to all ones. The timer is
loaded on the first cycle of every transfer and is read only while the transfer
is waiting, which reset clears, so no port can see the change.
``dv/equivalence/m08.eqy`` proves ``clb_apb_port`` equal to its mutated copy.
Both copies start from the state that one ``rst_n`` cycle gives, and flops that
sample an input in that cycle start at zero in both. The timer and its waiting
flag are kept out of the name matching, so that they stay inside one partition,
and every partition is proved unbounded with the ``abc pdr`` engine (344
partitions, about 2.5 minutes with ``make mutants-proofs NPROC=2``). To show
that the set-up can fail, the same proof was run once with the timer's load
value raised by one in the copy, and it failed on the time-out partition.

Mutant states
~~~~~~~~~~~~~

``make mutants NPROC=2`` (with ``make mutants-proofs``) was run on commit
8800360, after all branches were merged, in about 4 minutes. The states are:

.. list-table::
   :header-rows: 1

   * - State
     - Rows
   * - Killed
     - 29
   * - Equivalent
     - 1
   * - Waived
     - 0
   * - Survived
     - 0

The rows, each with the test that was run against it:

.. list-table::
   :header-rows: 1

   * - Row
     - Unit
     - Kind
     - Test
     - State
   * - m01
     - access
     - control
     - ``engine_reset_pulse/small/14``
     - killed
   * - m02
     - clock controller
     - control
     - ``lbist/small/20``
     - killed
   * - m03
     - sequencer
     - control
     - ``lbist/small/32``
     - killed
   * - m06
     - tap
     - control
     - ``lbist/small/39``
     - killed
   * - m08
     - apb port
     - control
     - ``reset_alone/small/12``
     - equivalent
   * - m09
     - csr
     - control
     - ``lbist_stop_slow_domain/small/56``
     - killed
   * - m10
     - xmask
     - control
     - ``cs_mask_code/small/79``
     - killed
   * - m12
     - tap
     - control
     - ``engine_reset_pulse/small/14``
     - killed
   * - m15
     - sequencer
     - control
     - ``unit/sequencer``
     - killed
   * - m16
     - csr
     - data
     - ``lbist_clock_fault/small/52``
     - killed
   * - m17
     - csr
     - data
     - ``reg_write_read/small/2``
     - killed
   * - m18
     - csr
     - data
     - ``reg_write_read/small/2``
     - killed
   * - m19
     - xmask
     - data
     - ``cs_mask_code/small/79``
     - killed
   * - m20
     - bsr
     - data
     - ``bsr_ac_train/large/11``
     - killed
   * - m21
     - bsr
     - data
     - ``bsr_cell_order/large/5``
     - killed
   * - m22
     - sequencer
     - data
     - ``unit/sequencer``
     - killed
   * - m23
     - csr
     - data
     - ``reg_write_read/small/2``
     - killed
   * - m24
     - xmask
     - data
     - ``lbist/small/20``
     - killed
   * - m25
     - bsr
     - data
     - ``bsr_cell_order/large/5``
     - killed
   * - m26
     - csr
     - data
     - ``reg_write_read/small/2``
     - killed
   * - m27
     - csr
     - data
     - ``reg_write_read/small/2``
     - killed
   * - m28
     - compactor
     - data
     - ``lbist/small/20``
     - killed
   * - m29
     - tap
     - data
     - ``tap_states/small/6``
     - killed
   * - m31
     - bsr
     - control
     - ``bsr_ac_train/large/11``
     - killed
   * - m33
     - sequencer
     - control
     - ``lbist/small/32``
     - killed
   * - m34
     - tap
     - control
     - ``tap_instructions/small/7``
     - killed
   * - m35
     - sequencer
     - control
     - ``unit/sequencer``
     - killed
   * - m36
     - sequencer
     - control
     - ``unit/sequencer``
     - killed
   * - m37
     - clock controller
     - control
     - ``unit/clock_controller``
     - killed
   * - m39
     - low toggle
     - data
     - ``lbist/small/28``
     - killed

Formal proofs
-------------

Three harnesses in ``dv/formal`` prove with SymbiYosys the properties that
random simulation reaches least often. Each property is written twice in its
harness. Under the define ``FORMAL`` it is a clocked assertion of one
expression, which is the form the proof reads. Without the define it is a
concurrent SVA property, which the simulator checks in a random-stimulus bench
of the same harness (``tb_formal_access``, ``tb_formal_clock`` and
``tb_formal_sequencer``, 40,000 steps or cycles each). ``make formal`` runs
every proof and the three benches, and fails on a failed or undecided proof. The proofs define ``SYNTHESIS``, so every ``clb_sync`` has
its fixed latency of two cycles.

The access and clock controller harnesses have two unrelated clocks, which are
made in the harness from the proof's global step clock (``multiclock on``).
Each clock toggles on a free input in even steps and is forced to toggle after
``MAX_HALF_PERIOD`` even steps, so the clocks take any phase and any frequency
ratio up to that bound. Every other free input changes only in odd steps, so
no input moves in the step of a clock edge. The access harness relaxes this in
its proof, where the clocks may toggle in every step: a flop there takes its
data as it was before the step of its edge, and the shorter periods halve the
depth that a flush needs. Resets are free inputs that are asserted in the
first step and can then start and end between any two clock edges, so pulses
shorter than a clock period are included.

Register-access handshake
~~~~~~~~~~~~~~~~~~~~~~~~~

``clb_formal_access`` contains one ``clb_access_requester`` and one
``clb_access_responder``, with the engine reset through ``clb_reset_sync`` as
in ``clb_top``. The responder is reset by the engine reset alone and is
flushed by the requester, as in ``clb_csr``. The requester is wired either as
the APB port has it (reset through ``clb_reset_sync``, payload held by the
master until the access ends, time-out that abandons a pending access) or as
the TAP has it (raw ``trst_n`` joined by a registered Test-Logic-Reset flag, no
time-out). A serving stub serves every valid request at once or one cycle
late, as the arbiter does when the other master wins, and answers with the
write data as read data and a free error bit. ``MAX_HALF_PERIOD`` is 2. In the
proof the requester's engine-reset flag is not reset in the first step and
starts free. A set flag only adds a second flush after power-up, which would
use most of the depth, and the free start value includes it.

One access, chosen by a free input, is tracked. It alone carries a marker in
the top data bit, so that every execution of it is seen. The properties are
about that access.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``executed_at_most_once``
     - The engine serves the access at most once.
   * - ``never_executed_after_failure``
     - The engine never serves it after the requester has ended it with the
       error of an engine reset.
   * - ``never_executed_after_flush``
     - The engine never serves it once the responder has raised its flush
       acknowledge after a requester reset.
   * - ``payload_as_issued``
     - In the cycle it serves the access, the engine sees the payload that was
       taken in every bit that a payload can vary in. The other bits are 0 in
       every payload.
   * - ``completed_executed_once``
     - An access that ends without error, or with the engine's own error, was
       served exactly once.
   * - ``read_data_of_access``
     - An access that ends without error returns its own read data.
   * - ``progress_bounded``
     - With no reset of either side after the take, the access ends within
       64 requester cycles, which includes the wait for the flushes after
       power-up.

Clock controller
~~~~~~~~~~~~~~~~

``clb_formal_clock`` contains one ``clb_clock_controller`` with its gate, OR
and reset wrappers, with ``bist_clk`` and ``func_clk`` made as above and
``MAX_HALF_PERIOD`` 3. A free input can also stop ``func_clk`` for any number
of steps, and the watchdogs are shortened to 16 ``bist_clk`` cycles so that
they fire within the proof's reach. The sequencer side is a set of ``bist_clk``
registers that keep the engine's rules: test mode changes only while nothing
shifts or captures and no mode change is open, a capture request rises only in
acknowledged test mode with done low, no fault and no shift, and is held until
done rises or the domain is faulted, and shifting waits until the request is
low and done is low or faulted. The pulse count is constant.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``gates_exclusive``
     - The enables held by the latches of the fast and the slow gate are never
       both 1. The half ``bist_clk`` period after an engine reset starts is
       excluded, because the slow latch can still hold its enable there and
       the specification allows a runt pulse for a reset in test mode.
   * - ``slow_gate_on_shift``
     - The slow gate's latch holds 1 only while ``shift_en``, latched in the
       same phase, is 1.
   * - ``slow_gate_with_fast_idle``
     - The slow gate's latch holds 1 only while the fast side is idle in test
       mode, so a late or held capture never overlaps shift clocks (same
       exclusion as above).
   * - ``pulse_on_request``
     - The fast side starts a pulse train only for a request raised in the
       current test mode and not yet served, so a request left over from an
       earlier test mode, or one already answered, gives no pulse.
   * - ``fault_holds_ack``
     - The test acknowledge is low while the domain holds a capture fault.
   * - ``capture_fault_not_early``
     - A capture fault is raised only when the request or its fall has been
       open for at least the watchdog's cycles.
   * - ``mode_fault_not_early``
     - A test-mode fault is raised only when the change of ``test_mode`` is at
       least the watchdog's cycles old.
   * - ``capture_fault_in_time``
     - A request whose done has not risen for the watchdog's cycles is
       reported by then.

Capture scheduler
~~~~~~~~~~~~~~~~~

``clb_formal_sequencer`` contains ``clb_sequencer`` with two domains and one
channel on a single clock. Every input from the clock controllers and the
tester is free. The harness serves START and STOP as the register file does.
START is accepted only while neither the sequencer nor an accepted START is
busy, with TEST_MODE and TEST_ACTIVE set and a valid pattern count and chain
length, and both commands reach the sequencer one cycle after they are served.
The configuration changes only while nothing is busy. Cover runs reach a
request of the second domain after the first pattern, an LBIST run ended by a
domain fault, and a compressed-scan run ended by one, so the proof is not
vacuous.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``one_request``
     - At most one domain's capture request is high.
   * - ``no_shift_with_request``
     - ``shift_en`` is low while any capture request is high.
   * - ``request_after_done_low``
     - A request rises only after a cycle with that domain's done low and
       ``shift_en`` low.
   * - ``scan_enable_in_test_mode``
     - ``cut_scan_en`` is high only while TEST_ACTIVE is set.
   * - ``start_when_idle``
     - The registered START reaches the sequencer only while it is idle.
   * - ``no_request_after_fault``
     - No capture request rises after a domain fault until the run has ended.
   * - ``fault_result_is_fail``
     - A run with a domain fault never ends with a pass.

Results
~~~~~~~

The results below were measured with ``make formal`` on the current RTL.
Every proof reads the harness with the design's own assertions left out,
because ``SYNTHESIS`` is defined. A bounded depth counts proof steps. In the
access proof a clock may toggle in every step, and in 64 steps each clock of
the access harness has at least 15 rising edges.

.. list-table::
   :header-rows: 1

   * - Task
     - Setting
     - Engine
     - Kind
     - Result
     - Time
   * - ``access`` ``apb``
     - APB wiring, resets of both sides
     - abc bmc3
     - bounded, 64 steps
     - all seven hold
     - 4 s
   * - ``access`` ``tap``
     - TAP wiring, resets of both sides
     - abc bmc3
     - bounded, 64 steps
     - all seven hold
     - 5 s
   * - ``access`` ``apb_engine_reset``
     - APB wiring, engine resets only
     - abc bmc3
     - bounded, 64 steps
     - all seven hold
     - 3 s
   * - ``access`` ``tap_engine_reset``
     - TAP wiring, engine resets only
     - abc bmc3
     - bounded, 64 steps
     - all seven hold
     - 3 s
   * - ``access`` ``apb_deep``
     - APB wiring, resets of both sides, four properties
     - abc bmc3
     - bounded, 80 steps
     - all four hold
     - 20 s
   * - ``access`` ``tap_deep``
     - TAP wiring, resets of both sides, four properties
     - abc bmc3
     - bounded, 80 steps
     - all four hold
     - 38 s
   * - ``clock`` ``prove``
     - as described above
     - abc pdr
     - unbounded
     - all eight hold
     - 404 s
   * - ``sequencer`` ``prove``
     - as described above
     - abc pdr
     - unbounded
     - all seven hold
     - 1 s
   * - ``sequencer`` ``cover``
     - as described above
     - smtbmc yices
     - cover, 40 steps
     - all three reached, in 6, 10 and 13 steps
     - 2 s

The access proofs are bounded because abc pdr did not converge on the apb
task: it passed frame 100 without a result in 9 minutes on the whole harness,
in 14 minutes with the payload bits that never vary set to 0, and in 4 minutes
on ``executed_at_most_once`` alone. With the fastest clocks the requester's
flush after power-up closes at about step 50 and a tracked access can first
complete at about step 73. The depth of 64 covers power-up, the flush, the take
of a tracked access, its issue and a reset of either side that meets it while
the request crosses. Beyond it, each further step of ``payload_as_issued``,
``read_data_of_access`` and ``progress_bounded`` took minutes with both abc
bmc3 and smtbmc yices, so the deep tasks leave these three out and take the
other four (``executed_at_most_once``, ``never_executed_after_failure``,
``never_executed_after_flush`` and ``completed_executed_once``) to 80
steps, past the first served and completed access. A flush that follows a
reset in mid-access, and the access after it, need about 120 steps and lie
beyond both bounds. They are covered by the random-stimulus bench and by the
top-level reset tests (``reset_write_cut``, ``reset_read_ack``,
``reset_first_access``, ``engine_reset_pulse``, ``access_late_ack``,
``tap_reset_write``).

The proofs cover clock ratios up to 2 in either direction. The TAP at its
nominal 50 MHz against a 400 MHz ``bist_clk`` lies outside that range.

Design review tests
-------------------

The tests in ``dv/tb/tb_tests_sweep.svh`` cover the cases of the second design
review and add timing sweeps to DR-4. They were written from the interface
specification and the ports of the top alone. Each sweeps the event that the
review found dangerous across the step it could corrupt, so that the event
lands before, during and after that step. Register values in the access tests
are written by the test itself and checked against the specification, so those
tests do not pass their accesses to the model. The LBIST test checks its
signatures against the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``pins_lbist_toggle``
     - ``pad_in`` takes a new random value every 0.1 to 1.6 ns, on no clock's
       grid, so it also moves inside capture windows. A first LBIST run gives
       the model's signature, which is written as EXPECT for two more runs with
       the same SEED and configuration and a third with EXTEST loaded. Each
       must pass, and ``core_in`` must stay 0 at every change from
       TEST_ACTIVE to the end (R2-1)
   * - ``tap_trst_release``
     - ``trst_n`` is released with TMS high and TCK stopped, the first rising
       edge follows 1 to 10.5 ns later, and TMS 0, 1, 1, 0, 0 goes straight to
       Shift-IR. The IR must capture ``00001``, and IDCODE or BYPASS is loaded
       and its DR scanned. The same follows a ``trst_n`` pulse inside the low
       and inside the high phase of a running TCK (R2-2)
   * - ``access_late_ack``
     - With a 20 ns ``bist_clk`` stopped, an APB write A is issued and the
       clock restarts in one of 21 cycles from 200 to 280 of A. Write B to
       another register, then to A's register, a refused write to ID and a
       read of ID_CHAINS follow at once. Each must end with its own response,
       and B's values must read back, also 300 cycles later. A ``presetn``
       pulse over one or three ``pclk`` edges, 0 to 13 cycles into a write's
       access phase, is followed at once by a write to the same register,
       which must complete and stand. The ``presetn`` part runs with
       ``bist_clk`` periods of 2.5, 4.02, 6.02, 8 and 20 ns (R2-3)
   * - ``engine_reset_read``
     - SEED_LO holds a known nonzero value. A ``bist_rst_n`` pulse of 1 ns or
       one ``bist_clk`` period is swept in 1 ns steps from five cycles before
       the shortest measured read latency to one cycle after the longest, with
       ``bist_clk`` at 2.5 ns and at 20 ns. Every read must end with PSLVERR or
       return the value. TAP reads are swept likewise, 0 to 140 ns after the
       edge that leaves Update-DR with TCK running and 0 to 60 ns with TCK
       stopped, and must give status ERROR, or OK with the value. A pulse
       before the next rising edge of TCK after the take, which with TCK
       stopped is every pulse, may also leave the read to be served after the
       reset, so OK with 0 is accepted there, and the status is captured after
       the bound of the first access after ``bist_rst_n`` (R2-5)
   * - ``engine_reset_tap_write``
     - The TAP sweep of ``engine_reset_read`` for writes. The status must be
       OK or ERROR, and the register must read 0 after the reset, so the write
       was not applied after it, except where the pulse came before the next
       rising edge of TCK after the take and the write ended OK, where it must
       read the written value. The next TAP access must succeed (DR-4)
   * - ``slow_tester_release``
     - With a 20 ns ``bist_clk``, the engine reset is released at ten phases
       and the first APB access follows in the next ``pclk`` cycle. A write
       must complete without error and read back, and a read must return
       ID_CHAINS without error. A TAP write whose Update-DR comes 10 to 25 ns
       after the release must end with status OK and stand (R2-6)
   * - ``tap_reset_write``
     - SEED_LO and SEED_HI hold known values when a TAP write A to SEED_LO is
       cut by Test-Logic-Reset. The reset comes from a 3 ns ``trst_n`` pulse
       at 14 points from the edge that enters Update-DR to past the end of the
       access, or from five TMS-high clocks after 0 to 5 cycles in
       Run-Test/Idle, or from five TMS-high clocks straight after Update-DR
       with ``bist_clk`` held from before Update-DR and restarted 0 to 80 ns
       after it. Each runs with ``bist_clk`` periods of 2.5, 8 and 20 ns. An
       APB read right after the reset must return A or the old value. The TAP
       then writes B to SEED_LO and to SEED_HI at once, and both writes must
       end with status OK. TAP reads of both must give ERROR or OK with B, APB
       reads must give PSLVERR or B, and B must still stand 100 ``pclk``
       cycles later

``engine_reset_pulse`` places its one-cycle ``bist_rst_n`` pulse at one point of
a TAP write with TCK running and at one point with TCK stopped.
``engine_reset_tap_write`` and the TAP part of ``engine_reset_read`` sweep that
point over the whole access for both directions. ``slow_tester`` accepts an
error on the first APB access after the engine reset and does not check the
status of the first TAP access, so ``slow_tester_release`` makes both checks
strict.

Each test was run in both builds with the seeds of ``dv/tests.list``, in the
four-state simulator and in Verilator. The four-state simulator also ran every
test with seeds 201 to 203 and ``+clb_sync_random``. Verilator ran
``access_late_ack`` only in its earlier form, whose ``presetn`` part used
``bist_clk`` at 2.5 and 20 ns and pulses over one edge. Every run passed
except ``access_late_ack`` with the wider ``presetn`` part, which failed in the
small build with seeds 103 and 201 and in the large build with seeds 404 and
406 of the ten tried, on the design as it then stood. There a ``presetn`` pulse
over one ``pclk`` edge, 6 or 9 cycles into write A, with ``bist_clk`` at 8 ns,
was followed by write B, which ended without error. The read of the register
that followed returned 0 without error, and from then on every access ended
with the response of the access before it. This matched the counterexample of
the register-access proof in `Formal proofs`_. Since each requester reset also
resets that master's responder in the engine, the test passes with seeds 103,
113, 201, 202, 203 and 404 in the four-state simulator.

``tap_reset_write`` passes in both builds in the four-state simulator
with the seeds of ``dv/tests.list``, on the design before and after that
change, and also with seeds 501 and 512 after it. Verilator ran it in the small
build with seeds 108 and 501 after that change, and it passed.

The access tests of this section (``access_late_ack``, ``engine_reset_read``,
``engine_reset_tap_write`` and ``tap_reset_write``) run the functional
clocks at 50 MHz, which play no part in them. With ``+part=N`` these tests and
``reset_alone`` run one part: the timeout part (0) or one ``bist_clk`` period of
the ``presetn`` part (1 to 5) of ``access_late_ack``, the APB (0) or TAP (1)
part of ``engine_reset_read``, TCK running (0) or stopped (1) in
``engine_reset_tap_write``, one ``bist_clk`` period (0 to 2) of
``tap_reset_write``, and one reset (0 to 2) of ``reset_alone``. On the design with the flush
handshake every listed run of this section, ``reset_alone``,
``engine_reset_pulse``, ``slow_tester`` and ``apb_bist_clk_stopped`` passes in
both simulators and both builds, and each Verilator run takes at most 10 s of
wall time, except ``reset_alone`` with 18 to 22 s in the large build.

A sweep only shows something if it reaches both outcomes, so the tests print
how often each occurred.

.. list-table::
   :header-rows: 1

   * - Test
     - Outcomes seen in the sweeps
   * - ``access_late_ack``
     - 6 or 7 of the 21 writes A completed before the timeout, the rest ended
       with PSLVERR
   * - ``engine_reset_read``
     - Between a third and two thirds of the APB reads ended with PSLVERR and
       the rest returned the value. With TCK running 4 or 5 of 18 TAP reads
       ended with ERROR, and with TCK stopped all 16 did
   * - ``engine_reset_tap_write``
     - With TCK running 4 or 5 of 18 TAP writes ended with ERROR, and with TCK
       stopped all 16 did
   * - ``slow_tester_release``
     - The first APB access after the engine reset completed in 43 to 56
       ``pclk`` cycles with the 20 ns ``bist_clk``
   * - ``tap_reset_write``
     - A was applied in 10 to 12 of the 14 ``trst_n`` cuts at each period. A
       TMS reset applied A in every cut except up to one at 20 ns, because
       Test-Logic-Reset comes three TCK cycles after Update-DR at the
       earliest. With ``bist_clk`` held, A was applied in 9 or 10, 7 or 8 and
       2 to 5 of 10 cuts at 2.5, 8 and 20 ns

Register-file races
-------------------

The tests in ``dv/tb/tb_tests_race.svh`` cover the races of DR-13 and of the
registered START and STOP between the two masters. Each trial starts a TAP
write and, a chosen time after the TAP enters Update-DR, an APB write, as in
``masters_race``. A sweep of 24 trials moves the APB write by 1 ns steps from
0 to 23 ns (``+steps`` and ``+step_ps`` change this). Both orders of service
occur in every sweep. With the TAP first to write, the outcome changes between
two neighbouring offsets, less than an engine cycle apart, so the trials near
the change present both requests in one engine cycle or in neighbouring ones.
With the APB first, the synchronizers' random extra cycle mixes the two
outcomes over the whole sweep. Which
access was served first is found from the outcome, and the model then gets both
accesses in that order and must agree with both responses. A rule of the
specification that the design broke would make the two responses disagree with
every order, which the model reports.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``race_mode_start``
     - CTRL = 0 (TEST_MODE cleared) from one master and START from the other,
       for each assignment of the two writes to the masters. Exactly one of the
       two is accepted. If the CTRL write wins, START is refused with
       CONFIG_ERROR, ``cut_scan_en`` stays low and no ``dom_clk`` pulse comes
       from ``bist_clk`` for 64 cycles after both writes, and ``cut_test_mode``
       falls. If START wins, the CTRL write is refused as busy and TEST_MODE
       stays set. A run against the model follows the sweeps (DR-13)
   * - ``race_mode_sequence``
     - Domain 1 at a 100 ns period. TEST_MODE = 1, then at once TEST_MODE = 0,
       TEST_MODE = 1 again and START from the APB, then a read of STATUS. The
       three writes are refused, and TEST_ACTIVE still reads 0 in the read,
       which shows that the entry was still open. The same for leaving test
       mode, where no functional ``dom_clk`` pulse of domain 1 may come before
       the last APB write completes, which shows that the change was still
       open. The first write comes from the APB and then from the TAP, with the
       APB following the TAP's Update-DR by 60 ns. The test waits for each
       change to close and ends with a run against the model (DR-13)
   * - ``race_start_command``
     - START from one master against START or STOP from the other, for each
       assignment. For two STARTs exactly one is accepted and the other is
       refused without CONFIG_ERROR. For START and STOP both are accepted. If
       BUSY is clear after both, the STOP followed the START, the run has no
       result and its ``bist_clk`` pulses must equal the shifts of the
       ``cut_scan_en`` cycles after the load, fill and settle cycles.
       Otherwise the STOP came first and the run goes on. The sweeps with STOP
       must include a run that ended with ``cut_scan_en`` high for one cycle,
       which is the run of a STOP served in the cycle after START

The counts of each order and the lengths of the runs ended by STOP are
printed. In the four-state simulator with the seeds of ``dv/tests.list`` and
with seeds 220, 224 and 225, every sweep reached both orders, with 9 to 15
trials in each, and the runs ended by STOP had ``cut_scan_en`` high for 1 to 7
cycles, for one cycle in 1 to 7 trials of each sweep.

Two more tests in ``dv/tb/tb_tests_fault.svh`` cover DR-14. Domains d and
d + 1 capture in SEQUENTIAL mode with 4 and 2 pulses, and ``func_clk[d]`` stops
in a capture window, with a window of 2000 cycles that outlasts the capture
watchdog.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``capture_fault_lbist``
     - The clock stops at the fall of ``cut_scan_en`` before the request, and
       in a second run after two of the four pulses. The run must end with DONE
       and FAIL, CLOCK_ERROR and the domain's DOMAIN_FAULT bit, and no
       CAPTURE_TIMEOUT, and domain d + 1 must not pulse. TEST_ACTIVE must read
       0 and START must be refused while the fault is held. When the clock
       resumes, the domain must give the rest of its pulses, 4 in all, from
       ``func_clk`` alone, and TEST_ACTIVE must return. A run against the model
       follows
   * - ``capture_fault_cs``
     - Two loads of a compressed-scan run, then the clock stops after two
       pulses of the third load's capture. The run must end as if STOP had been
       written, with no result, and the rest as in ``capture_fault_lbist``. A
       new compressed-scan run must then match the model

Every ``dom_clk`` pulse is checked throughout to come whole from one of its
two clocks.

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - The ten lines of ``race_*`` and ``capture_fault_*`` in ``dv/tests.list``
       in the four-state simulator, and ``race_mode_start`` with seed 220 and
       ``race_start_command`` with seeds 224 and 225
     - All pass
   * - The same ten lines in Verilator
     - All pass, the longest being ``race_start_command`` in the large build
       at 24 to 31 s
   * - ``lbist`` (seeds 20, 21 and 22 with L = 1), ``cs_random`` (70),
       ``cs_encode`` (76) and ``cs_mask_code`` (79) with the model of the ring
       form and of the registered commands, in both simulators
     - All pass

On the register file before the rules of DR-13, ``race_mode_start`` failed in
the small build: with TEST_MODE = 0 from the TAP and START from the APB, both
writes were accepted at several offsets from 10 to 17 ns, and ``cut_scan_en``
then went high with TEST_MODE clear. ``race_mode_sequence`` failed there too,
with every CTRL write of the sequence accepted.

Reset and clock-fault tests
---------------------------

The tests in ``dv/tb/tb_tests_resets.svh`` cover the cases of the review of
the revised architecture (DR-11, DR-12, DR-14 and DR-15). They were written
from the interface specification, the package constants and the ports of the
top. The access tests write and check their own register values against the
specification and do not pass their accesses to the model. The clock-fault
tests check their runs against the model.

Every listed run covers one whole sweep. ``+slices=N`` and ``+sweep=K`` can
split a sweep over several runs, each of which then takes the points p with
p mod N equal to K, so that it still spans the whole window. ``+bist_mhz`` sets
``bist_clk`` to 400 or 50 MHz. The access tests run the functional clocks at 50 MHz, because they play
no part there and at 1 GHz they take most of the simulation time.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``reset_write_cut``
     - SEED_LO holds a random value and a write of its complement (every bit
       flips) is cut by the reset of its own master (``+source``). For
       ``presetn`` the pulse starts 0 to two cycles past the measured write
       latency after PSEL, in steps of 0.5 ns (1.25 ns at 50 MHz), and spans one
       or two rising edges of ``pclk``. For ``trst`` a 3 ns pulse lands 0 to
       4 TCK plus 6 ``bist_clk`` periods after the edge that enters Update-DR,
       in 48 points. For ``tms`` five TMS-high clocks follow Update-DR. At
       400 MHz ``bist_clk`` is held from before Update-DR and restarted at 40
       points up to 3 TCK plus 6 ``bist_clk`` periods after it. At 50 MHz every
       other point delays the first of the five clocks by 0 to 8 ``bist_clk``
       periods instead, and the points between hold ``bist_clk`` and restart
       it 0 to 4 periods after Update-DR. The same master then at once writes SEED_HI or, at every other
       pair of points, writes START to a configured LBIST run. That access must
       end without error, and after START, STATUS.BUSY must read 1. SEED_LO
       must read the old or the new value whole, the new value if the cut write
       completed, and SEED_HI must hold what was last written to it. A third
       value is then written to SEED_LO and must still stand, with SEED_HI, a
       few hundred ``pclk`` cycles later, so no write was applied twice or late
       (DR-11)
   * - ``reset_read_ack``
     - SEED_HI holds a nonzero value. For the APB the read latency is measured,
       and a ``bist_rst_n`` pulse of 1 ns or one ``bist_clk`` period starts
       from six cycles before the shortest latency to one after the longest,
       in 1 ns steps. The read must end with PSLVERR or return the value, and
       the next read must end without error and return 0. For the TAP a pulse
       of one ``bist_clk`` period lands at 48 points from the edge that leaves
       Update-DR to 20 ns past 4 TCK plus 6 ``bist_clk`` periods after it. The
       captured status must be ERROR, or OK with the value, and the next TAP
       read must give OK with 0. A pulse that starts before the take, or before
       the next rising edge of the master's clock after it, may also give a
       read served after the reset, which returns 0 without error, as the
       outcome table of the specification allows. The TAP then waits for the
       bound of the first access after ``bist_rst_n`` before it captures
       (DR-12)
   * - ``reset_first_access``
     - The first access after a reset is started as early as the host can.
       For ``presetn`` and ``bist_rst_n`` PSEL rises in the first ``pclk``
       cycle after the release, 8 times at random phases of ``bist_clk``,
       alternating a write and a read. PREADY must come without error by cycle
       21 after ``presetn`` and by cycle 31 after ``bist_rst_n``, the bounds of
       the specification at 250 and 400 MHz. For Test-Logic-Reset by ``trst_n``
       and by TMS the host loads REG_ACCESS and scans a write at once, and the
       IR scan outlasts the flush, so the normal bound of 4 TCK and 6
       ``bist_clk`` periods applies. For ``bist_rst_n`` the write waits in
       Pause-DR across the reset and Update-DR follows in the next TCK cycle,
       and the bound is 22 TCK and 14 ``bist_clk`` periods (24 Run-Test/Idle
       cycles). The status is captured after 1, 2 and more Run-Test/Idle cycles
       until it is OK, which is printed, and then twice at the bound, where it
       must be OK. After Test-Logic-Reset two more writes follow with
       ``bist_clk`` held from before the reset, so the flush closes only after
       the write's Update-DR, while the next scan shifts a write of another
       register. The first write must apply its own payload, and the next one
       its own after its Update-DR (DR-15, DR-11)
   * - ``clock_fault_lbist``
     - The faulted domain (``+fault_domain``, default 1) is the lowest enabled
       domain and captures with 4 pulses, so its request rises as the window
       opens. Its ``func_clk`` stops ``+stop_at`` ps into the second capture
       window. The run must end with DONE, FAIL, CLOCK_ERROR and that
       domain's DOMAIN_FAULT bit, with CAPTURE_TIMEOUT set only when the
       window is shorter than the watchdog (``+long_window`` gives a window of
       2000 cycles), and TEST_ACTIVE clear. START from the TAP is refused with
       CONFIG_ERROR. START is then retried from the APB while the clock
       resumes ``+resume`` ns into the retries, every refusal must agree with
       the model, and the run that is accepted must match the model in every
       capture window and in its signature (DR-14)
   * - ``clock_fault_cs``
     - The same fault in compressed scan, with a window of 2000 cycles and the
       domains above the faulted one enabled. The mode must end as after STOP
       (BUSY, DONE, PASS and FAIL clear, ``cut_scan_en`` low) with CLOCK_ERROR
       and the DOMAIN_FAULT bit and without CAPTURE_TIMEOUT, and START must be
       refused while the clock is stopped. The clock resumes ``+resume``
       ``bist_clk`` cycles after it stopped, where a later domain would
       capture once the watchdog had given up. No later domain may pulse from
       its ``func_clk``, and the faulted domain must give exactly its 4 pulses
       in all. TEST_ACTIVE must return, no domain may pulse for 50 ``pclk``
       cycles, and a new compressed-scan run must match the model (DR-14)
   * - ``clock_fault_mode``
     - The LBIST fault above, then TEST_MODE cleared while the clock is still
       stopped. TEST_ACTIVE must read 0 at once, a CTRL write must be refused
       while the change is open, and the stuck mode change must be reported
       1008 to 1088 ``bist_clk`` cycles after the write completed, so it was
       not reported early by the capture watchdog. Neither watchdog may report
       again in the next 1088 cycles. Test mode is then entered again, with the
       clock resumed before (``+resume=before``) or after (``+resume=after``)
       that write. From the STATUS read that shows TEST_ACTIVE until 150
       ``pclk`` cycles later no domain may pulse from its ``func_clk``, and an
       LBIST run must then match the model (DR-14)

Every ``dom_clk`` edge in these tests is also checked by the monitor of DR-1,
which fails an edge that matches neither or both of its clocks and a pulse
that is shorter or longer than its source clock's.

``capture_fault_lbist`` and ``capture_fault_cs`` in ``dv/tb/tb_tests_fault.svh``
cover the same DR-14 faults with the stop counted in capture pulses and one
other domain enabled.

Reset and clock-fault results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The 39 runs of these tests in ``dv/tests.list`` pass in the four-state
simulator on the design with the flush handshake, the clock controller's two
watchdogs and the run end on a domain fault. The sweeps of ``reset_write_cut``
and ``reset_read_ack`` also passed whole in both builds with seeds 21 and 22,
and the clock-fault tests with ``+stop_at`` from 0 to 8 ns and several
``+resume`` values in both builds, and every listed run with its seed moved by
1000 and by 2000. In Verilator the 39 runs pass in their builds, each in 6 s of
wall time or less on the shared machine.

A sweep only shows something if it reaches both outcomes, so the tests print
how often each occurred. The figures below are from the runs of
``dv/tests.list`` in the four-state simulator.

.. list-table::
   :header-rows: 1

   * - Run
     - Outcomes and measurements
   * - ``reset_write_cut``, ``presetn``
     - The new value stood in 61 of 80 and 77 of 104 points at 400 MHz and in
       71 or 72 of 131 at 50 MHz, the old value in the rest
   * - ``reset_write_cut``, ``trst``
     - The new value stood in 40 or 41 of 48 points at each clock
   * - ``reset_write_cut``, ``tms``
     - The new value stood in 26 or 27 of 40 points at 400 MHz and in 38 or
       39 of 40 at 50 MHz
   * - ``reset_read_ack``
     - 7 to 35 reads per run ended with an error and the rest returned the
       value
   * - ``reset_first_access``
     - At 250 and 400 MHz with ``+clb_sync_random``, the first APB access took
       15 to 18 ``pclk`` cycles after ``presetn`` (bound 21) and 21 to 26 after
       ``bist_rst_n`` (bound 31). The first TAP write was complete after 2 or
       3 Run-Test/Idle cycles after Test-Logic-Reset (bound 6) and after 13 to
       16 after ``bist_rst_n`` (bound 24)
   * - ``clock_fault_lbist``
     - 1 to 27 STARTs were refused before the clock resumed and the fault was
       released
   * - ``clock_fault_mode``
     - The stuck mode change was reported 1031 to 1037 ``bist_clk`` cycles
       after its write completed

Three faults were planted, each in a copy of the design with the flush
handshake, and the listed runs of these tests were run on them in the
four-state simulator. Read data cleared by ``bist_rst_n`` failed
``reset_read_ack`` in the three runs tried. APB holding flops cleared by
``presetn`` failed both ``reset_write_cut`` runs at 50 MHz, but through the
design's own payload assertion, and the test's checks passed. A TAP requester
that took its payload from the shift register instead of the update stage
passed ``reset_write_cut``, and the held-flush writes of
``reset_first_access`` were added for it afterwards. They have not been run
on that fault.

On the design before these fixes (the clock controller with one watchdog and
no run end on a domain fault), ``clock_fault_lbist``, ``clock_fault_cs`` and
``clock_fault_mode`` failed: TEST_ACTIVE read 1 while the faulted domain's
handshake was open, compressed scan stayed busy after the fault, and a window
longer than the watchdog still set CAPTURE_TIMEOUT. The access tests passed
on the design before the flush handshake as well.

Compressed-scan tests
---------------------

The compressed-scan tests in ``dv/tb/tb_tests_cs.svh`` act as the tester. They
were written from the compressed-scan, mask code and datapath sections of the
interface specification and from the ports of the top. A load drives
``scan_en`` high for I + S cycles with one channel word per cycle, counting
cycles from the rising edges of ``bist_clk`` and changing the pins on the
falling edge. Before each load the words go to the model, and the unload value
of shift s is expected on ``scan_out`` in cycle t0 + 3 + I + s. ``scan_out``
is compared in every cycle of the test, and it must be 0 in every cycle that
carries no unload value, including engine reset and LBIST runs. Channels that
the model reports as unknown are not compared. While the pin is low, and while
the engine is idle, the channels carry random data that must be ignored.

After every load that fills the chains, and before its capture, the testbench
core is compared with the model's loaded state bit by bit (every 61st bit when
the core holds more than 16,384 bits). Care bits of encoded cubes are also
compared with the cube itself. The core's capture function takes ``core_in``,
which the model assumes to be 0, so the tests load CLAMP into the TAP first.
The input cells' update stages are 0 after ``trst_n``, so ``core_in`` is 0.

A load rises as soon as the pin has been low for 2S + W cycles, except in
``cs_random``, which waits 0, 1 or 2 more cycles in turn. Every run ends with
a read of STATUS, in which CAPTURE_OVERRUN must be set only after a planned
early rise.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus and checks
   * - ``cs_random``
     - Random channel data over several patterns, including a load of half the
       chain length and one of three extra shifts. Run at chain lengths 1, 16
       and 4096, and with low-toggle on.
   * - ``cs_encode``
     - Random cubes of 10 to 80 percent of the channel bits of a load, encoded
       by the model. INIT_CYCLES is the mask code's count plus 64 /
       ``NUM_CHANNELS``, so that the ring generator holds free bits before the
       first shift. A cube without a solution is reported and counted, and a
       random load takes its place.
   * - ``cs_mask_code``
     - One code per pattern (MASK_ONE, OBSERVE_ONE, MASK_ALL, NONE), with an X
       source on a chain that most codes mask and a second one masked by its
       MASK bit. Every unload whose code masks the X source must be known in
       as many cycles as the model predicts (four-state simulator only). A
       capture can carry the X into the chain below the source, whose capture
       reads it, so a masked source does not always give a fully known
       unload.
   * - ``cs_init_cycles``
     - START refused with CONFIG_ERROR one below the mask code's cycle count.
       Loads at the minimum (2 large, 3 small) and at 200, a pin that falls
       after one cycle, and a load of init cycles only.
   * - ``cs_overrun``
     - SE_SETTLE 16 and INIT_CYCLES at the minimum. The pin rises from one
       cycle after the last capture pulse (measured on the first pattern) to
       the last cycle of the capture sequence, and 1, 2, S and S + 1 cycles
       early. Each early load must set CAPTURE_OVERRUN and be taken from the
       first cycle after the capture sequence, and the next load, on time,
       must not set it.
   * - ``cs_stop``
     - STOP in a shift while the tester keeps loading, and STOP in a capture
       window. The chains must not shift while the engine is stopped, and a
       new run must match the model.
   * - ``cs_alone``
     - One pattern in sequence and the same pattern as the first of a new run
       must give the same chain contents and the same following unload,
       compared with each other and not with the model.
   * - ``cs_engine_reset``
     - ``bist_rst_n`` for three cycles in a shift, with the tester loading on
       into the first cycles after it. No chain may shift and CAPTURE_OVERRUN
       must stay clear. A new run must match the model, and an LBIST run with
       random channel words must keep ``scan_out`` at 0.

The index field of the mask code is log2(``NUM_CHAINS``) bits wide, so no code
can carry an index at or above ``NUM_CHAINS``, and that case is not tested.

Decompressor equations
~~~~~~~~~~~~~~~~~~~~~~

``dv/py/check_decompressor.py`` runs in ``make test``. It builds the equations
of a load over GF(2) from the decompressor equations of the specification,
without the model. The equations cover the ring generator with the connections
and injector stages of ``dv/model/clb_ring_table.h``, the hold register with
low-toggle off and the phase shifter table in
``dv/model/clb_phase_shifter_table.h``. For ``clb_small`` with I = 3 and 24
shifts it reports these ranks.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Rank
   * - Init cycle i, ring generator
     - 4(i + 1): 4, 8 and 12
   * - Shift 0, ``chain_in``
     - 8, from the words of init cycles 0 and 1 only
   * - All 24 shifts, every chain bit
     - 100 of the 108 channel bits, the last two words reaching no chain

With I at the mask code's minimum, the first shifts depend on a few channel
bits, and the mask code fixes most of them. Cubes with care bits near the
chain outputs therefore often have no solution, which is why ``cs_encode``
uses a longer init. The check then has the model encode random cubes through
its shared library. Every solution must meet its care bits and carry the mask
code NONE, and the model's load of it must match the equations in every chain
bit. Every cube that the encoder rejects must be inconsistent in the
equations.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - Run
     - Result
   * - The 21 compressed-scan entries of ``dv/tests.list`` in the four-state
       simulator
     - All pass
   * - The same entries in Verilator
     - All pass
   * - ``check_decompressor.py``, seed 1
     - Passes. 9 of 18 random cubes have a solution, and each of the other 9
       is inconsistent in the equations
   * - Model self-test
     - Passes, with the checks of a load shorter than the init cycles and of
       a capture on a stopped domain

Reference model and independent checks
---------------------------------------

The C model in ``dv/model`` steps the ring generator as the specification
gives it, every stage taking its predecessor and each destination also its
source, from the connection list and the injector stages of
``dv/model/clb_ring_table.h``. Its encoder runs the same step on linear forms
over the channel bits. Its register file serves START and STOP as single
accesses, so the registered commands change only the timing it reports:
T = 6 + S + P(L + 2S + W) + L for RUN_CYCLES. It refuses START unless both
CTRL.TEST_MODE and TEST_ACTIVE are set, clears TEST_ACTIVE on the write that
clears TEST_MODE, and refuses a CTRL write with byte 0 strobed from a write
that changed TEST_MODE until it is told that every domain has acknowledged, or
that a domain has been reported by its watchdog. A stopped domain that a
capture reaches ends an LBIST run with DONE and FAIL and a compressed-scan run
as STOP.

``model_selftest`` checks the ring step bit by bit against the specification's
equations with the connections typed in from its table, that the generated
header holds that table and the injector formula, that stage 0 of the
free-running ring obeys the recurrence of the ring polynomial, and that the
ring generator and the MISR have period 2^64 - 1. It also runs an independent
LBIST computation against the model's signature, checks the rules of CTRL and
test mode above, and checks the encoder against ranks measured on the model's
own loads.

``dv/py/check_galois.py`` builds the transition matrix A of the ring generator
from the C header, after checking that the SystemVerilog package holds the same
list, and checks these properties with the galois package:

.. list-table::
   :header-rows: 1

   * - Check
     - Result (``make test``, ``python/galois``)
   * - Characteristic polynomial of A
     - x^64 + x^55 + x^36 + x^26 + x^20 + x^10 + 1, primitive of degree 64
   * - Fan-out, no stage driving more than one connection besides its successor
     - holds, sources 3, 5, 7, 11 and 13
   * - One XOR in front of any stage, no stage with both a connection and an
       injector, injector stages by the specification's formula
     - holds in both builds
   * - A destination strictly inside every hold group
     - 14, 26, 38, and 50 and 63
   * - Longest connection
     - 27 of 64 stages
   * - Minimum phase separation, ``clb_large``
     - 88,568,332,018,364 cycles (at least 4,111)
   * - Minimum phase separation, ``clb_small``
     - 358,776,460,562,867 cycles (at least 4,111)
   * - Characteristic polynomial of the MISR
     - x^64 + x^51 + x^35 + x^19 + x^14 + x^11 + 1, primitive
   * - Ring steps with injection (200 per build) and MISR signatures (8 streams
       per build) against the model
     - match

The phases are discrete logarithms in GF(2^64) computed by Pohlig-Hellman from
the Krylov basis of stage 0 under A. Every phase is confirmed as a power of the
primitive element, one against the galois package's own logarithm, and four
outputs of each build by raising A to the phase and comparing stage 0 with the
output's taps.

``dv/py/check_kyupy.py`` synthesizes the testbench core's capture function
(``dv/tests/cases/core_capture.v``) to a gate netlist, simulates it with kyupy
for 512 random states in two configurations and compares every captured bit
with the model's capture function. It does not involve the ring generator.

