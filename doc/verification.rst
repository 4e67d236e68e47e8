Clayton-LBIST verification
==========================

The block is verified at its ports by two SystemVerilog testbenches, ``tb``
for the engine, the register file and the pins, and ``tb_bsr`` for the
boundary register and the AC lanes. Each drives ``clb_large`` or ``clb_small``
and checks the results against a C reference model over DPI. The sequencer, the
clock controller and the register-access link also have testbenches of their
own, and three formal harnesses prove the register-access handshake, the clock
controller and the capture scheduler. The testbenches and the models are
written from the interface specification. Expected values come from a model
or from an independent computation in the testbench, never from the design.

Every testbench runs in the four-state simulator and in Verilator. Verilator
is two-state and measures line, branch and cover point coverage. The
four-state simulator also checks what only it can see, which is X reaching
the MISR or a channel. The commands of both are in ``tools/``.

Testbench structure
-------------------

Top-level testbench
~~~~~~~~~~~~~~~~~~~

``tb`` in ``dv/tb/tb.sv`` instantiates ``clb_small`` under the define
``CLB_SMALL`` and ``clb_large`` otherwise. The file lists are
``dv/tb/tb_large.f`` and ``dv/tb/tb_small.f``, and the model's C sources are
compiled with them.

.. list-table::
   :header-rows: 1

   * - Part
     - File
     - Function
   * - Clocks and resets
     - ``tb.sv``
     - ``tck`` 50 MHz, ``pclk`` 250 MHz, ``bist_clk`` 400 MHz and every
       ``func_clk`` 1 GHz by default. ``bist_clk`` and each ``func_clk`` can be
       set and stopped.
   * - JTAG driver
     - ``tb_jtag.svh``
     - TAP state kept by its own table of the IEEE Std 1149.1 state diagram,
       IR and DR scans, REG_ACCESS with the wait in Run-Test/Idle, ``tdo`` and
       ``tdo_oe`` in every cycle
   * - APB4 master
     - ``tb_apb.svh``
     - Transfers with latency counted from PSEL to PREADY, back-to-back
       streams, protocol assertions at the ports
   * - Tester driver
     - ``tb.sv``
     - ``scan_en`` and ``scan_in`` driven on the falling edge of
       ``bist_clk``, ``scan_out`` recorded on the rising edge
   * - Core under test
     - ``tb_core.sv``
     - Scan chains clocked by ``dom_clk``, described below
   * - Pins
     - ``tb.sv``
     - ``pad_out`` looped to ``pad_in``, random values on ``pad_in``, or pad
       levels set by the test, and random ``core_out`` and ``core_oe`` on every
       ``dom_clk[0]`` edge
   * - Monitors
     - ``tb_monitor.svh``
     - Source of every ``dom_clk`` pulse, capture pulses per domain per
       window, shifts per domain, ``chain_in`` against the model on every
       shift, transition rate of ``chain_in``, safe pins during a run
   * - Register checks
     - ``tb_regs.svh``
     - Every access of both masters passed to the model, and reads compared
       where the model knows the value
   * - Payload check
     - ``tb_payload_monitor.sv``
     - Bound to every ``clb_access_requester`` and active in every run. The
       payload sampled when the request is first seen high must not change
       until the request falls or, after a reset of the requester, until the
       engine's flush acknowledge is sampled
   * - Cover points
     - ``tb_cover.svh``
     - Covergroups and cover properties, described under `Cover points`_
   * - Tests
     - ``tb_tests_*.svh``
     - One task per test, chosen by ``+test=NAME``

Each master has one server process that performs its accesses, so both
masters can run at once but only one process uses a master at a time. APB
signals change 1 ps after the rising edge of ``pclk``, and a request made
right after the edge that completed the previous transfer runs back-to-back.
Each test runs in a process of its own, which keeps the Verilator build small.
A wait or event control inside a task that is called from many places must
not name a local of that task, because Verilator then evaluates one trigger
per call site at every time step.

Every clock half period is a multiple of 10 ps. ``bist_clk`` edges fall on
multiples of 10 ps and ``func_clk`` edges 3 ps past them, so each ``dom_clk``
edge can be traced to exactly one of its two clocks by its time.

A watchdog ends a test with ``$fatal`` after 400,000 ``pclk`` cycles
(``+max_cycles``). A test ends with one line, ``TEST PASSED name`` or
``TEST FAILED name: reason``, and a failed test then ends in ``$fatal``. The
verdict counts the testbench's own failed checks and the assertions that the
simulator saw fail, the design's among them, and the failed line gives both
counts.

Every testbench takes the simulator's count from ``sim_errors_pkg`` in
``dv/common``. It calls ``sim_errors_watch`` at time 0 and fails when nothing
is watched, and adds ``sim_errors_seen`` to its own errors at the verdict and
in its watchdog's message. In the four-state simulator the count is the sum of
the failures of every assert and assume of the design and the testbench, read
through the standard assertion interface (``sim_errors_vpi.c``) only when asked
for, because a callback on every assertion made the runs about ten times
slower. Verilator has no such interface, so there ``sim_errors_verilator.cpp``
reads its total error count and raises its error limit. A Verilator run then
no longer stops at its first error but goes on to its verdict, which must
therefore end in ``$fatal`` to leave a failing exit status. ``tb`` takes its
own ``$error`` calls off the Verilator count, and the other testbenches report
their own checks with ``$display``, so that nothing is counted twice. On copies
with one assertion of the design or harness negated, every testbench ended on
its ``TEST FAILED`` line with a failing exit status, in both simulators where
it runs in both, and so did every watchdog on a copy made to hang.

Reference model over DPI
~~~~~~~~~~~~~~~~~~~~~~~~

The C model in ``dv/model`` is reached through ``clb_model_dpi_pkg``. It steps
the ring generator as the specification gives it, from the connection list and
injector stages of ``dv/model/clb_ring_table.h``, and its encoder runs the
same step on linear forms over the channel bits. It runs the whole LBIST
schedule when START is served and gives the expected ``chain_in`` of every
shift, the capture results, the signature and RUN_CYCLES
(T = 6 + S + P(L + 2S + W) + L). Its register file refuses START unless
CTRL.TEST_MODE and TEST_ACTIVE are both set, clears TEST_ACTIVE on the write
that clears TEST_MODE, and refuses a CTRL write while a change of TEST_MODE is
open. A domain fault ends an LBIST run with DONE and FAIL and a
compressed-scan run as STOP.

The model sees every access in the order the engine serves it. START is given
to the model before it is written to the design, because the first shifts
come before the write completes. Where the two masters race, the testbench
finds the order from the outcome and gives the model both accesses in that
order, so a response that fits no order fails. The testbench tells the model
what it cannot time itself: TEST_ACTIVE seen, the close of a TEST_MODE change,
``bist_done`` risen, a capture timeout, a clock fault, BUSY low after STOP and
an engine reset. A change that leaves test mode shows no status bit when it
closes, so the testbench writes CTRL with the value it already holds until the
write is accepted. Such a write is refused exactly while a change is open, and
the model must agree with every refusal.

The model predicts ``core_in`` from the pin states of the specification. It is
0 in the LBIST safe state, the update stage of each input cell under EXTEST,
EXTEST_PULSE, EXTEST_TRAIN, CLAMP and HIGHZ, and ``pad_in`` otherwise. The
update stages are loaded at Update-DR while the boundary register is selected,
kept through changes of instruction and Test-Logic-Reset by TMS, and cleared
by ``trst_n``. The testbench passes the model the instruction at Update-IR and
Test-Logic-Reset, the bits shifted at each Update-DR, ``trst_n`` and the pad
values.

``dv/model/clb_bsr_model.c`` models the boundary register for ``tb_bsr`` and
is described with that testbench.

Core under test
~~~~~~~~~~~~~~~

``tb_core`` holds state b[c][i] for chains c = 0 to ``NUM_CHAINS`` - 1 and
positions i = 0 to L - 1, with L the CHAIN_LENGTH of the run. Position 0 takes
``chain_in[c]``, ``chain_out[c]`` is b[c][L-1], and chain c is clocked by
``dom_clk[c mod NUM_DOMAINS]``. On a rising edge of ``dom_clk[d]`` while
``cut_test_mode`` is 1, every chain c of domain d changes as follows, with
every right-hand value taken before the edge:

* with ``cut_scan_en`` 1 it shifts, b[c][0] taking ``chain_in[c]`` and b[c][i]
  taking b[c][i-1],
* with ``cut_scan_en`` 0 it captures, b[c][i] taking
  b[c][i] XOR (b[c][(i+1) mod L] AND NOT b[(c+1) mod NUM_CHAINS][i]), and
  b[c][p] also taking ``core_in[c mod NUM_IO]`` in the XOR, at position
  p = (c / ``NUM_IO``) mod L.

Chain (c+1) mod ``NUM_CHAINS`` lies in the next domain, so every capture has a
path between two domains. Each group of ``NUM_IO`` chains takes the pins at a
position of its own, so that the chains of one compactor channel do not cancel
a pin in one unload cycle. N capture pulses apply the capture N times. A chain
marked as an X source captures X into b[c][0] instead, and the model treats
that bit as unknown. While ``cut_test_mode`` is 0 the core ignores its clocks.
The core starts unknown, and a full load overwrites every bit before it is
observed. Each chain is kept as a ring with a head index, so a shift costs one
write per chain whatever its length.

Synchronizer delay
~~~~~~~~~~~~~~~~~~

In simulation, ``+clb_sync_random`` lets every bit of every ``clb_sync`` take a
random third cycle after its two. Each bit has its own extra flop and draws its
own choice, which it changes only while its last two stages agree, so a
transition of the bit is delayed by zero or one cycle and is never lost, split
or reordered. Two bits of one synchronizer can therefore be seen one cycle out
of step. Most lines of the test lists set the plusarg. The formal proofs give
each bit the same freedom, chosen by the solver (`Formal proofs`_).

Random start state
~~~~~~~~~~~~~~~~~~

A list line with ``+random_state`` starts every flop and latch of ``clb_top``
from a random two-state value drawn from the run's seed. Such lines run
``lbist``, ``cs_random``, ``reset_alone``, ``reg_write_read``,
``masters_race``, ``bsr_instructions``, ``bsr_lbist_safe``, ``bsr_trst_train``
and ``bsr_pin_timing``. From such a start a reset synchronizer can already hold
its reset level, so the logic behind it sees no falling edge and is cleared at
its first clock edge in reset. The reset value assertions therefore start at
the second ``bist_clk`` or ``pclk`` edge in reset, and the ``dom_clk`` checks
once the first reset has ended.

Boundary-scan testbench
~~~~~~~~~~~~~~~~~~~~~~~

``tb_bsr`` in ``dv/tb_bsr`` tests the boundary register, the pin states and the
AC lane signals, from the boundary-scan and interface sections of the
specification. Its file lists are ``dv/tb_bsr/tb_bsr_large.f`` and
``dv/tb_bsr/tb_bsr_small.f``.

The boundary-scan model follows the TAP controller from TMS and holds the
instruction register, the capture and update stage of every cell, the bypass,
IDCODE and register access data registers, and the shared pulse state. It is
called at every ``tck`` edge and on ``trst_n`` with TMS, TDI and the capture
inputs, and returns the expected ``tdo``, ``tdo_oe`` and, for the current
inputs and LBIST safe state, every boundary output from the pin table. The 43
bits captured by the register access data register depend on the engine and
are returned as unknown, so only the bits shifted through it are compared.

The clocks run at the same rates as in ``tb``, with a different phase for each
``func_clk``. ``tck`` runs only while the JTAG driver clocks it, and every pin
and lane output is compared with the model 1 ns before each ``tck`` edge, with
``tdo_oe`` and any known ``tdo`` bit before each rising edge. The driver checks
its own TAP state against the model's. A small APB4 master sets CTRL and starts
LBIST runs.

The model board loops every pad to its own receiver. ``pad_in`` is ``pad_out``
while ``pad_oe`` is 1, an external drive while one is enabled, and otherwise a
weak pull-up that reads 1. Each lane has a differential transmitter, a board
wire and the two test receivers of its RX pair, TX lane l wired to RX lane l.
The transmitter drives ``lane_tx_test_data`` when ``lane_tx_test_en`` is 1, a
mission value otherwise, and nothing while ``lane_tx_hiz`` is 1. An undriven
leg rests at the common mode. In DC mode a receiver follows the level of its
leg and keeps its last output at the common mode. In AC mode
(``lane_ac_mode``) it reacts only to transitions. It clears its hysteresis
memory while ``lane_rx_init`` is 1 and then follows the direction of each
edge, so a steady level, even a stuck one, leaves it at 0.

.. list-table::
   :header-rows: 1

   * - Injectable fault
     - Effect
   * - Pin stuck at 0 or 1
     - ``pad_in`` of that pin holds the value
   * - Bridge between two pins
     - Both read the AND of the driven values, or the one driven value
   * - Lane leg open (P or N)
     - The leg rests at the common mode
   * - Lane legs shorted
     - Both legs rest at the common mode
   * - Lane leg stuck at 0 or 1
     - The leg holds the level

The pin monitor in ``tb_bsr_pins.svh`` judges every change of ``pad_out``,
``pad_oe``, ``core_in``, ``lane_tx_hiz``, ``lane_tx_test_en``,
``lane_ac_mode`` and ``lane_rx_init`` in every boundary-scan test, 1 ps after
it happens. The change must fall on an event that the pin control timing table
allows for that output under the instruction in effect: the falling edge of
``tck`` in Update-IR, Update-DR or Test-Logic-Reset, a rising edge of ``tck``
entering or leaving an update state, a rising edge of ``bist_clk``, or a
change of ``core_out``, ``core_oe`` or ``pad_in``. Changes while ``trst_n`` is
low or at its falling edge are not judged, and its release may change nothing.

A watchdog ends a run after 100,000 ``tck`` periods of simulated time, about
eight times the longest run. A test ends with ``TEST PASSED name`` or, through
``$fatal``, with ``TEST FAILED name`` and the counts of mismatches and failed
assertions.

Unit testbenches
~~~~~~~~~~~~~~~~

``dv/unit/sequencer/tb_sequencer.sv`` drives ``clb_sequencer`` with clock
controller handshakes of random latency and checks every cycle against a
schedule built from the cycle rules of the specification. It runs directed and
random LBIST and compressed-scan runs, STOP in shift, at a window start and in
a handshake, capture timeouts, stopped functional clocks in and after a
window, loads that rise early or fall in the init cycles, and an engine reset
in a load. A register file in front of a second sequencer checks the
registered START and STOP and the TEST_MODE rules with writes from both
masters in the same and the next cycle. Each test's line counts the assertion
failures seen during it, and a watchdog ends the run after 50,000 ``clk``
cycles, about four times the longest run seen.

``dv/unit/clock_controller/tb_clock_controller.sv`` drives one
``clb_clock_controller`` as the engine would over 24 rounds, each with a new
pair of clock periods (nominal, ``func_clk`` slower than ``bist_clk``,
``bist_clk`` 20 times slower, and random). At every ``dom_clk`` edge it checks
that the two gate latches are not both open and that no phase is shorter than
the faster clock's half period, that ``dom_clk`` equals ``func_clk`` in
functional mode, and that every shift burst and capture has its exact pulse
count.

The bench drives ``watchdog_tick`` from a prescaler of its own, which ticks
every 64 ``bist_clk`` cycles from a random phase drawn at every
``bist_rst_n``. Every test-mode, capture-rise and capture-fall report is
checked against the specification's range of t + 960 to t + 1023, with t the
watchdog's start cycle, and must come in the cycle of the sixteenth bench tick
from t, so that ``fault_set`` is seen exactly 2 cycles after that tick. Each
watchdog's starts are placed in turn in a cycle with a tick (report at
t + 960), in the cycle after a tick (report at t + 1023) and at any phase. The
bench fails unless every watchdog has reported at both ends of the range. A
run of 24 rounds takes about 230,000 ``bist_clk`` cycles, and the bench's own
watchdog ends it after 50,000 cycles a round.

.. list-table::
   :header-rows: 1

   * - Case
     - Checked
   * - Engine resets in functional mode
     - ``dom_clk`` equals ``func_clk`` throughout
   * - Shifts and captures, quick toggles of ``test_mode``, leaving test mode
       while shifting, engine reset in test mode
     - Exact pulse counts, capture pulses at the ``func_clk`` rate, no fault,
       ``mode_open`` high from the change until the acknowledge
   * - ``func_clk`` stopped before test mode is entered
     - Test-mode report at its tick, no acknowledge
   * - A stuck entry into test mode, then a change back with the clock still
       stopped (``stuck_mode_restarted``)
     - One report for each change, each timed from its own edge,
       ``mode_open`` closed by each report, and functional mode reached once
       the clock resumes
   * - Done stuck high
     - Capture-fall report at its tick, slow gate shut while done is held
   * - A request held 1 to 20 or 64 to 888 cycles on a stopped clock and
       then withdrawn (``withdrawn_capture``)
     - A capture-fall report timed from the fall when the clock stays
       stopped past the watchdog, so a long hold shows that the fall restarts
       the watchdog. Slow gate shut until the fast side has answered, exact
       pulses once the clock resumes
   * - Capture on a stopped clock, resumed after the report or within 8
       cycles of the report cycle that the prescaler's phase gives
       (``capture_on_stopped_clock``)
     - Report timing when the fault wins the race with done, slow gate shut
       and fault held while the clock is stopped, exact pulses once it
       resumes
   * - ``func_clk`` stopped after the first pulse of a train and resumed after
       the fault
     - Acknowledge low and slow gate shut while held, PULSES + 1 pulses in
       all, acknowledge back after the answer
   * - A request faulted on a stopped clock and dropped by the engine, with
       PULSES rewritten a few cycles before the clock resumes, at the resume
       edge, one to four ``func_clk`` periods after it or at a random point
       (``held_count_rewrite``)
     - PULSES + 1 pulses for the count at the request, whatever the phase of
       the write, and the written count for the next request. Every phase
       must be run at least once
   * - Done and idle reaching ``bist_clk`` a cycle apart, either one
       held on its extra synchronizer flop, with the request dropped when done
       is seen and a shift in the cycle after done is reported low
       (``done_idle_out_of_step``)
     - Done reported until idle has been seen, PULSES + 1 capture pulses, and
       a slow gate pulse in every shift cycle. Both orders must be run
   * - ``func_clk`` stopped in mid-train and test mode left before it resumes
       (``left_in_mid_train``)
     - The train finished, the handshake and the mode change closed although
       idle can be too short to be seen, one fault, no pulse after re-entry
   * - A stuck capture and then a stuck change to functional mode
     - One fault from each watchdog at its own limit, ``mode_open`` closed by
       the fault, the request dropped, no pulse after re-entry until a new
       request
   * - A request withdrawn on a stopped clock and test mode left
     - No fault, the request never served, no pulse after re-entry until a new
       request

``dv/unit/access_link/tb_access_link.sv`` wraps the access harness of
`Register-access handshake`_ in the APB wiring and runs it for 200,000 steps
with random accesses, stalls, refusals and time-outs. Every epoch of 3,000
steps draws its clocks anew. One epoch in three is steady, with a fixed chance
for each clock to toggle in every clock step, so that the ratio sweeps from a
requester 16 times faster than ``bist_clk`` to 16 times slower. In the others
each clock draws a new half period at each of its own edges, mostly 1 to 3
clock steps (the upper end drawn per clock and epoch) and one in eight 6 to 16,
as a clock that stalls now and then gives. Only such epochs often give a long
requester cycle just ahead of short ones, which is what a requester that
trusted an armed state from before the flush needs in order to reach the
responder before it arms again (h03 under `Hand-chosen mutants`_). The
specification sets no ratio between the clocks, and every half period stays
within the ratio of 16 of the steady epochs. Every access carries an id, and
the bench scores each execution and completion. An access must not be served
after the flush that follows its requester's reset has closed, served twice,
served after it ended with an error, or served before its payload has been
stable for two engine edges. One that completes without error must have been
served exactly once and return its own response. With both sides idle and every
synchronizer settled, the requester's expected serve toggle must equal the
responder's. ``+no_requester_reset`` and ``+no_engine_reset`` turn off the
random resets of either side, ``+reset_rate`` sets how often they come,
``+slow_requester`` makes every epoch steady with the requester 2 to 8 times
slower than ``bist_clk``, and ``+trace_from`` and ``+trace_to`` print a window
of steps. At the end the bench prints how often the requester saw the flush
flag clear while the armed bit of the same synchronizer still showed its state
from before the clear, and how many epochs were varying. A watchdog ends the
run after 400,000 step cycles, twice its length. The parameters
``RAW_REQUESTER_RESET`` and ``PAYLOAD_HELD`` give the TAP wiring, with
Test-Logic-Reset pulses among the requester resets. ``make test`` runs the
bench in the APB wiring with ``+clb_sync_random +reset_rate=40
+no_engine_reset`` (``UNIT_ARGS_access_link`` in the ``Makefile``). With these
arguments the bench was also run by hand on seeds 1 to 40 in the four-state
simulator and 1 to 8 in Verilator, and in the four-state simulator on seeds 1
to 3 in the TAP wiring, with engine resets at a rate of 150, with
``+slow_requester`` and at a reset rate of 600. Every run passed.

``dv/unit/access_first/tb_access_first.sv`` times the first request after 600
short reset pulses, taking ``presetn``, Test-Logic-Reset and ``bist_rst_n`` in
turn, against the bounds of the specification's table of the first access after
a reset (11 A + 9 B, 10 A + 9 B and 19 A + 10 B). ``+requester_period`` and
``+engine_period`` set A and B. ``make test`` runs it with A = 2 ns, B = 20 ns
and ``+clb_sync_random``. A watchdog counts cycles of the slower clock and ends
the run after 200 of them for each reset pulse, where a pulse whose first
request meets its bound takes at most 72. With the latency drawn for each bit
it was also run by hand on three seeds each at A and B of 4 and 2.5 ns, 20 and
2.5 ns, 40 and 2.5 ns, 10 and 10 ns, and 3 and 7 ns, and met every bound.

Tests
-----

``dv/tests.list`` (``tb``) and ``dv/tests_bsr.list`` (``tb_bsr``) hold one run
a line: test, build, seed and plusargs. Every test has lines in both builds,
and every line runs in both simulators with the same seed, which goes to the
simulator's own seed option. The three unit testbenches, in both simulators,
and the checks of `Independent checks`_ also run in ``make test``.

A review row (DR, R2, CR or IM) in the table is a row of the design review.
The sweep tests print how often each outcome of their sweep occurred.

.. list-table::
   :header-rows: 1
   :widths: 20 62 18

   * - Test
     - Checks
     - Covers
   * - ``reg_reset``
     - Every mapped register read from both masters after reset, against the
       model and the reset values, ID and ID_CHAINS included
     - register map
   * - ``reg_write_read``
     - Random writes with random PSTRB from one master read back from the
       other, against the model and a copy kept from the register table.
       COMMAND reads 0, STOP without a run has no effect, CONFIG_ERROR clears
       only when written with 1
     - register map
   * - ``reg_busy_refused``
     - Writes to every locked register from both masters during a run are
       refused and change nothing, IRQ_ENABLE and STATUS stay writable, START
       while busy is refused
     - DR-3
   * - ``reg_unmapped``
     - Unmapped addresses give an error and read 0 from both masters, APB
       address bits 1:0 are ignored
     - register map
   * - ``tap_states``
     - Each of the 32 transitions of the state diagram, followed by a DR scan
       that shows IDCODE or BYPASS as the table predicts, ``tdo_oe`` in every
       cycle and ``tdo`` outside the shift states
     - TAP
   * - ``tap_instructions``
     - IR capture value, IDCODE after Test-Logic-Reset by TMS and by
       ``trst_n``, BYPASS, CLAMP, HIGHZ, an unlisted opcode, a REG_ACCESS read,
       ``tdo`` changing only on the falling edge
     - TAP
   * - ``tap_trst_release``
     - ``trst_n`` released with TMS high and ``tck`` stopped, the first rising
       edge 1 to 10.5 ns later, then straight to Shift-IR. The IR captures
       ``00001`` and IDCODE or BYPASS is loaded and scanned. The same after a
       ``trst_n`` pulse in the low and in the high phase of a running ``tck``
     - R2-2
   * - ``masters_race``
     - Writes to one register from both masters at 24 offsets leave one of the
       two values, both complete, and the model follows the order seen. START
       from both at 8 offsets is accepted exactly once
     - two masters
   * - ``race_mode_start``
     - CTRL = 0 from one master against START from the other, swept by 1 ns
       steps over 24 offsets after the TAP's Update-DR, both assignments.
       Exactly one is accepted. If CTRL wins, START gets CONFIG_ERROR,
       ``cut_scan_en`` stays low, no ``dom_clk`` pulse comes from ``bist_clk``
       for 64 cycles and ``cut_test_mode`` falls. If START wins, CTRL is
       refused and TEST_MODE stays set
     - DR-13, CR-3
   * - ``race_mode_sequence``
     - Domain 1 at 100 ns. TEST_MODE 1, 0, 1 and START in a row, from the APB
       and then from the TAP with the APB 60 ns after its Update-DR. The three
       writes after the first are refused and TEST_ACTIVE reads 0. When leaving
       test mode, no functional pulse of domain 1 comes before the last APB
       write completes
     - DR-13, CR-3
   * - ``race_start_command``
     - START from one master against START or STOP from the other over the
       same sweep. Two STARTs give exactly one accepted. START and STOP are
       both accepted, and a run ended by the STOP has no result and one
       ``bist_clk`` pulse per shift cycle. Each sweep with STOP must include a
       STOP served in the cycle after START
     - CR-2
   * - ``apb_latency``
     - 200 isolated accesses within 10 ``pclk`` cycles and 200 back-to-back
       accesses within 14 each, printed as measured
     - DR-10
   * - ``reset_alone``
     - ``trst_n`` in a TAP write and ``presetn`` in an APB write, each with
       the other master busy and a run going on, then an access in the first
       cycle after the reset, and the run still matches the model.
       ``bist_rst_n`` in a run with both masters busy, then an access in the
       first cycle after it, reset values, no result and a new run. ``+part``
       picks one reset
     - reset alone, CR-11
   * - ``reset_first_access``
     - The first access after each reset (``+source``) as early as the host
       can. APB PREADY without error by cycle 21 after ``presetn`` and 31 after
       ``bist_rst_n``, 8 times at random ``bist_clk`` phases. A TAP write
       after Test-Logic-Reset by ``trst_n`` or TMS within 4 ``tck`` and 6
       ``bist_clk`` periods, and after ``bist_rst_n`` from Pause-DR within 22
       ``tck`` and 16 ``bist_clk`` periods. The first TAP write is checked on
       every trial, also when the next scan finds it PENDING or IGNORED. It
       must not end with ERROR and must be applied with its own payload. After
       Test-Logic-Reset, writes with the flush held past the next scan apply
       their own payloads. ``+source=bist`` adds 4 trials in which
       ``bist_rst_n`` pulses after the take and before the next rising edge of
       ``tck`` with ``bist_clk`` held, and the next scan is shifted whole and
       parked in Pause-DR while the flush runs. SEED_LO reads the written or
       the reset value, every register matches the model before and after the
       parked scan's Update-DR, and that scan ends OK
     - DR-15, IM-2, CR-11
   * - ``engine_reset_pulse``
     - A one-cycle ``bist_rst_n`` pulse in an APB write and in a TAP write
       with ``tck`` running and stopped. Error, or OK for a TAP write that the
       engine acknowledged before the reset, register at its reset value, next
       access succeeds
     - DR-4, CR-5, IM-2
   * - ``engine_reset_read``
     - SEED_LO nonzero. A ``bist_rst_n`` pulse of 1 ns or one ``bist_clk``
       period swept in 1 ns steps across an APB read, at 2.5 and 20 ns
       ``bist_clk``, gives PSLVERR or the value. TAP reads swept 0 to 140 ns
       after Update-DR with ``tck`` running and 0 to 60 ns with it stopped
       give ERROR or OK with the value, or OK with 0 where the pulse came
       before the next rising edge of ``tck`` after the take. ``+part`` picks
       the APB (0) or TAP (1) sweep
     - R2-5, IM-3
   * - ``engine_reset_tap_write``
     - The TAP sweep of ``engine_reset_read`` for writes. OK or ERROR, the
       register reads 0 after the reset unless the pulse came before the next
       rising edge of ``tck`` after the take and the write ended OK, and the
       next TAP access succeeds. ``+part`` picks ``tck`` running (0) or stopped
       (1)
     - DR-4, CR-5, IM-3
   * - ``reset_read_ack``
     - SEED_HI nonzero. ``bist_rst_n`` swept across the acknowledge of an APB
       read (from six cycles before the shortest latency to one after the
       longest) or a TAP read (48 points up to 20 ns past 4 ``tck`` plus 6
       ``bist_clk`` periods). The read gives an error or the value, or 0
       without error where the table of resets in mid-access allows it, and
       the next read gives 0. ``+master``, ``+bist_mhz`` (400 or 50)
     - DR-12, IM-3
   * - ``reset_write_cut``
     - A write of the complement of SEED_LO cut by its master's reset
       (``+source`` ``presetn``, ``trst`` or ``tms``) swept over the
       synchronizer window, then at once a write of SEED_HI or START from the
       same master, which succeeds. SEED_LO holds the old or the new value
       whole, the new one if the cut write completed, SEED_HI what was last
       written, and a third value still stands a few hundred cycles later.
       EXPECT_LO, EXPECT_HI and every MASK word get random values at setup.
       Every write whose outcome the test has seen is passed to the model, and
       every mapped register is compared with the model after each cut and at
       the end of the sweep, except the bits that the model leaves unknown
       after a stopped run. ``+bist_mhz`` (400 or 50)
     - DR-11, CR-4
   * - ``access_late_ack``
     - With a 20 ns ``bist_clk`` stopped, write A is issued and the clock
       restarts in one of 21 cycles from 200 to 280. Writes B to two
       registers, a refused write to ID and a read of ID_CHAINS follow at
       once, each with its own response, and B reads back then and 300 cycles
       later. A ``presetn`` pulse over one or three ``pclk`` edges 0 to 13
       cycles into a write, at ``bist_clk`` periods of 2.5, 4.02, 6.02, 8 and
       20 ns, is followed by a write to the same register that completes and
       stands. ``+part`` picks the timeout part (0) or one period (1 to 5)
     - R2-3, DR-11
   * - ``tap_reset_write``
     - A TAP write A to SEED_LO cut by Test-Logic-Reset, from a 3 ns
       ``trst_n`` pulse at 14 points across the access, from five TMS-high
       clocks after 0 to 5 idle cycles, or straight after Update-DR with
       ``bist_clk`` held and restarted 0 to 80 ns later, at 2.5, 8 and 20 ns
       ``bist_clk``. An APB read gives A or the old value, TAP writes B to
       SEED_LO and SEED_HI end OK, reads of both from each master give an
       error or B, and B stands 100 cycles later. ``+part`` picks one period
     - R2-3, DR-11, CR-4
   * - ``apb_bist_clk_stopped``
     - APB read and write with ``bist_clk`` stopped end with PSLVERR within
       256 cycles, and the bus recovers when the clock restarts
     - DR-4
   * - ``slow_tester``
     - ``bist_clk`` at 50 MHz, an APB and a TAP access right after an engine
       reset, then a run against the model
     - R2-6
   * - ``slow_tester_release``
     - With a 20 ns ``bist_clk`` the engine reset is released at ten phases
       and the first APB access follows in the next ``pclk`` cycle without
       error (a write reads back, a read returns ID_CHAINS). A TAP write whose
       Update-DR comes 10 to 25 ns after the release ends OK and stands
     - R2-6
   * - ``lbist``
     - Full run against the model: ``chain_in`` on every shift, capture
       pulses per domain per window, shifts per domain, SIGNATURE, PASS and
       ``bist_pass``, PATTERN_INDEX, RUN_CYCLES against T, ``irq`` after DONE.
       The lines cover L = 1, 16, 37, 64 and 4096, P = 1 and many, every
       toggle weight, both capture modes, every pulse count, ``func_clk``
       faster and slower than ``bist_clk``, and ``+master=tap``. Seeds 40 to
       43 repeat one configuration with the random synchronizer delay
     - DR-2, DR-6, CR-1
   * - ``lbist_config_error``
     - START refused with CONFIG_ERROR for TEST_ACTIVE clear, PATTERN_COUNT 0,
       CHAIN_LENGTH 0 and 4097, SEED 0, WEIGHT 5 and toggle seed 0
     - DR-2
   * - ``config_accept_table``
     - START at both sides of every rule of a valid configuration. The toggle
       rule is walked over TOGGLE_CFG.ENABLE, WEIGHT 0, 1, 2 or 3, 4 and 5
       with a toggle seed of 0 or not, and WEIGHT 6 and 7 with a seed set. A
       toggle seed of 0x8000 is also tried with ENABLE set and WEIGHT 4. The
       other edges are CHAIN_LENGTH 0, 1, 4096, 4097 and 8191, PATTERN_COUNT
       0, 1 and 0xFFFFFF, SEED 0, set in one half only, bit 63 only and bit 31
       only, INIT_CYCLES 0, one below the mask code's count, at it and 255,
       and TEST_MODE clear. The LBIST rules are also tried in compressed scan
       and INIT_CYCLES in LBIST, where they must not refuse. START with
       TEST_MODE set and TEST_ACTIVE clear is tried in ``lbist_clock_fault``.
       The model's answer must match a table of the rules written in the test,
       and the design must match both. A refused START ends with an error,
       sets CONFIG_ERROR and leaves BUSY clear and the chains still. An
       accepted one sets BUSY and runs. It runs to the end against the model
       with ENABLE set, with ENABLE clear at WEIGHT 2 or 3 and a toggle seed of
       0, and in LBIST at CHAIN_LENGTH 1 and 4096 (with PATTERN_COUNT 1),
       PATTERN_COUNT 1 and every SEED that is not 0. Every other accepted
       START, PATTERN_COUNT 0xFFFFFF included, is stopped as soon as it has
       started. The lines cover both modes from both masters in each build
     - register map
   * - ``lbist_clock_fault``
     - A stopped ``func_clk`` gives CLOCK_ERROR and its DOMAIN_FAULT bit,
       START is refused, and after the restart a run matches the model
     - DR-2
   * - ``lbist_stop``
     - STOP in shift and in capture from each master, no result, BUSY low,
       then a run that matches the model
     - DR-3
   * - ``start_clears_result``
     - Fifteen runs in a row, each failing, passing (EXPECT set to the
       model's signature), stopped early or stopped in its final unload, with
       DONE left set or cleared before the next START, so that a run and a
       STOP follow each kind of result. ``bist_done`` and ``bist_pass`` are 0
       at every ``bist_clk`` cycle from the one before ``cut_scan_en`` rises
       (cycle 1) until the run ends. STATUS reads DONE, PASS and FAIL as 0 at
       every poll while BUSY is set, in a stopped run before and after the
       STOP. The late STOP is written T - 3 - L/4 cycles after START and must
       act in the final unload, which the count of shifts confirms. A stopped
       run leaves DONE, PASS, FAIL and the pins clear with BUSY low, and a
       finished one gives the model's result. After each result left set, a
       STOP with no run in progress changes neither STATUS nor the pins. The
       compressed-scan lines run their failing and early-stopped runs in
       compressed scan, with a capture timeout as the result, and clear
       CAPTURE_TIMEOUT before each of them and check it clear after START.
       Both masters, both builds
     - register map
   * - ``command_without_start``
     - COMMAND writes that start and stop nothing: data 0, every bit but
       START and STOP, and from the APB START or STOP in the data with
       PSTRB[0] clear (PSTRB 0xE, 0x2 and 0x0). Idle with a valid
       configuration, with no result and after a failing and a passing run,
       each write ends without error and leaves BUSY, CONFIG_ERROR, DONE,
       PASS, FAIL, ``bist_done`` and ``bist_pass`` as they were, with no rise
       of ``cut_scan_en``. With PATTERN_COUNT 0 they set no CONFIG_ERROR,
       while START is refused. During an LBIST run, and a compressed-scan run
       in the compressed lines, BUSY stays set and the run ends with the
       model's result. A last START runs against the model. Both masters,
       both builds
     - register map
   * - ``lbist_stop_slow_domain``
     - A domain at 100 MHz with 4 pulses. STOP while it pulses, and a capture
       timeout, each followed at once by START. Every ``dom_clk`` pulse comes
       from one clock and the second run matches the model
     - DR-1
   * - ``low_toggle_rate``
     - Transition rate of every chain input over at least 16,384 shift
       cycles, at most 7.5 percent at weight 3 and a mean of 45 to 55 percent
       with low-toggle off, printed as measured
     - DR-9
   * - ``x_sources``
     - Unmasked X sources make the signature unknown (four-state simulator
       only), masked ones leave it known and matching the model
     - X masking
   * - ``pins_safe``
     - An APB-started run with ``trst_n`` low and ``pad_in`` toggling keeps
       ``pad_oe`` 0, ``lane_tx_hiz`` 1 and ``core_in`` 0, and the signature
       matches the model
     - DR-5, R2-1
   * - ``pins_lbist_toggle``
     - ``pad_in`` changes every 0.1 to 1.6 ns off every clock grid, also
       inside capture windows. The model's signature is written as EXPECT for
       two more runs and a third with EXTEST loaded. Each passes, and
       ``core_in`` stays 0 from TEST_ACTIVE to the end
     - R2-1, DR-5
   * - ``capture_fault_lbist``
     - Domains d and d + 1 capture with 4 and 2 pulses, and ``func_clk[d]``
       stops at the start of the capture or after two pulses, in a window of
       2000 cycles. DONE, FAIL, CLOCK_ERROR and DOMAIN_FAULT without
       CAPTURE_TIMEOUT, no pulse of d + 1, TEST_ACTIVE 0 and START refused while
       held. On resume, the rest of the 4 pulses from ``func_clk`` alone,
       TEST_ACTIVE back, and a run against the model
     - DR-14, CR-6
   * - ``capture_fault_cs``
     - The same stop after two pulses of the third load's capture. The run
       ends as after STOP, and a new compressed-scan run matches the model
     - DR-14, CR-6
   * - ``clock_fault_lbist``
     - The lowest enabled domain (``+fault_domain``) stops ``+stop_at`` ps into
       the second window. DONE, FAIL, CLOCK_ERROR and DOMAIN_FAULT, with
       CAPTURE_TIMEOUT only when the window is shorter than the watchdog
       (``+long_window``). START from the TAP is refused, START from the APB
       is retried while the clock resumes (``+resume``), every refusal agrees
       with the model, and the accepted run matches it
     - DR-14
   * - ``clock_fault_cs``
     - The same fault in compressed scan. The mode ends as after STOP with
       CLOCK_ERROR and DOMAIN_FAULT, START is refused while stopped, no later
       domain pulses from its ``func_clk`` when the clock resumes, the faulted
       domain gives exactly its 4 pulses, and a new run matches the model
     - DR-14
   * - ``clock_fault_mode``
     - The LBIST fault, then TEST_MODE cleared with the clock stopped.
       TEST_ACTIVE reads 0 at once and CTRL writes are refused while the
       change is open. With t the cycle after the write is served, every
       STATUS read of CLOCK_ERROR 0 must be one that could have been served
       before t + 1025, and the first read of 1 one that could have been
       served at or after t + 962. The cycles in which the write and each read
       can have been served are bounded by their synchronizers. The test fails
       if CLOCK_ERROR is never read as 1, and the change is not reported again
       in the next 1088 cycles. Test mode is entered again with the clock
       resumed before or after (``+resume``), no domain pulses from
       ``func_clk`` for 150 ``pclk`` cycles, and a run matches the model
     - DR-14, CR-6, CR-7
   * - ``pulse_held``
     - A domain's ``func_clk`` stops after 0 to P - 1 edges of its capture in
       the second window or load, in LBIST or with ``+compressed`` in
       compressed scan, and the capture watchdog ends the run. With BUSY
       clear, PULSE_CFG is written with another count for that domain from
       the TAP or the APB, and the clock resumes 1 to 200 cycles after the
       write (``+write_phase=early``) or at a random point from the start of
       the write to a quarter past its length (``close``). The domain gives
       exactly the P of the request at ``dom_clk``, counting the edges before
       the stop and those from the resumed clock. No domain gives a
       ``bist_clk`` edge after the stop, no other domain a capture edge, and
       none a ``func_clk`` edge for 150 ``pclk`` cycles after the release. The
       next run gives the new count in every capture and matches the model
     - DR-14
   * - ``capture_close_shift``
     - LBIST with SE_SETTLE 0 and ``+clb_sync_random``, ``bist_clk`` at
       2.5 ns, first the configuration of IM-5 and then three random ones of
       one to three domains with ``func_clk`` between 1.75 and 3.25 ns, random
       pulses, SEQUENTIAL or ROTATE. A bisection finds the least window that
       completes, which must not exceed the specification's bound, and windows
       from 3 below to 3 above it are run, about 106 runs a line. No window at
       or above the bound may time out. Every shift cycle pulses every domain once and every other
       cycle none. A run without CAPTURE_TIMEOUT matches the model's STATUS
       and signature, RUN_CYCLES and the cycle of ``bist_done`` follow the
       formula, and a run with it stops shifting after whole loads
     - IM-5
   * - ``cs_capture_close_shift``
     - The same in compressed scan with the least INIT_CYCLES, the pin raised
       in the earliest cycle after each capture sequence, and the window
       stepped down after 10 clean loads and up after a time-out, at least 80
       completed capture sequences a line. No window at or above the
       specification's bound may time out. Shift pulses, capture pulses of
       the model's domains, ``scan_out`` and the chains against the model,
       and the state after each time-out
     - IM-5
   * - ``cs_random``
     - Random channel data over several patterns, with a half-length load, a
       load of three extra shifts, and loads that rise 0, 1 or 2 cycles after
       the earliest. L = 1, 16 and 4096, and low-toggle on
     - compressed scan
   * - ``cs_encode``
     - Random cubes of 10 to 80 percent of a load's channel bits, encoded by
       the model, with INIT_CYCLES the mask code's count plus
       64 / ``NUM_CHANNELS``. Care bits are compared in the core. A cube
       without a solution is counted and replaced by a random load
     - compressed scan
   * - ``cs_mask_code``
     - One code per pattern (MASK_ONE, OBSERVE_ONE, MASK_ALL, NONE), an X
       source on a chain that most codes mask and a second one masked by its
       MASK bit. Every unload whose code masks the source is known in as many
       cycles as the model predicts (four-state simulator only)
     - DR-7
   * - ``cs_init_cycles``
     - START refused one below the mask code's count, loads at the minimum (2
       large, 3 small) and at 200, a pin that falls after one cycle, and a
       load of init cycles only
     - compressed scan
   * - ``cs_overrun``
     - SE_SETTLE 16. The pin rises from one cycle after the last capture
       pulse to the last cycle of the capture sequence, and 1, 2, S and S + 1
       cycles early. Each early load sets CAPTURE_OVERRUN and starts after the
       sequence, and the next load on time does not set it
     - R2-4
   * - ``cs_stop``
     - STOP in a shift while the tester keeps loading, and in a capture
       window. The chains do not shift while stopped, and a new run matches
       the model
     - compressed scan
   * - ``cs_alone``
     - One pattern in sequence and the same pattern first in a new run give
       the same chain contents and unload, compared with each other
     - compressed scan
   * - ``cs_engine_reset``
     - ``bist_rst_n`` for three cycles in a shift with the tester loading on
       into the first cycles after it. No chain shifts, CAPTURE_OVERRUN stays
       clear, a new run matches the model, and an LBIST run with random
       channel words keeps ``scan_out`` at 0
     - reset alone
   * - ``cs_live_pins``
     - Compressed scan with live pins under the instruction given by
       ``+instruction`` (IDCODE, BYPASS, SAMPLE, EXTEST, EXTEST_TRAIN, HIGHZ
       or CLAMP), six patterns and L = 40. Before every load the test draws
       new random pads, applied in the load's first shift cycle. Where the
       boundary register is selected it also scans new random cells, with
       their Update-DR inside that load's shift phase. ``core_in`` is
       compared with the model at every capture pulse, and every unload with
       the model. The test fails if no capture pulse saw a pin at 1
     - compressed scan
   * - ``tap_instruction_states``
     - Every instruction held through every TAP state but Test-Logic-Reset,
       shifting zeros. An Update-DR while an access is pending with
       ``bist_clk`` stopped gives PENDING, then IGNORED, then OK
     - CR-10
   * - ``capture_domains``
     - Both capture modes with every number of enabled domains, a random set
       of each size and random pulse counts, against the model
     - CR-10
   * - ``phase_events``
     - STOP, a ``trst_n`` pulse, Test-Logic-Reset by TMS, a ``presetn`` pulse
       or a ``bist_rst_n`` pulse in each phase of a run (``+compressed=1`` for
       compressed scan). After a master's reset the run goes on shifting,
       after STOP and the engine reset BUSY falls with no result, and after
       the engine reset CTRL reads 0. These accesses bypass the model
     - CR-10, reset alone
   * - ``bsr_instructions``
     - Each of the ten instructions and two unlisted opcodes after a random
       PRELOAD, in functional, compressed-scan and LBIST (safe state) modes,
       two scans each with random core and pin values, then a reset by TMS.
       Pin states against the pin table, captures on ``tdo``, register
       lengths, IDCODE after the reset
     - boundary scan
   * - ``bsr_dr_select``
     - All 32 opcodes, each followed by a reset by TMS and a data scan.
       Register length per opcode (boundary register, IDCODE 32, register
       access 43, otherwise BYPASS 1), BYPASS captures 0, IR captures
       ``00001``
     - boundary scan
   * - ``bsr_cell_order``
     - A walking one and zero through twice the register length under SAMPLE,
       four capture scans, and 16 EXTEST scans in which cell k holds bit b of
       k + 1 and its complement. The bit leaves after exactly the register
       length, and every capture and update stage is on its own pin
     - boundary scan
   * - ``bsr_interconnect``
     - EXTEST with a counting sequence and its complement, all pads driven,
       then all released, on a good board, with each pin stuck at 0 and 1,
       and with two adjacent and two distant pins bridged. Each fault is found
       on exactly its pins, and the DC lanes pass on every board
     - boundary scan
   * - ``bsr_ac_pulse``
     - EXTEST_PULSE with five driver vectors, each scan entering
       Run-Test/Idle for 1 to 3 ``tck`` periods, on a good board and with each
       lane fault on a random lane. Each receiver captures the previous
       driver value on P and its complement on N, and each fault is found on
       exactly its lane
     - boundary scan
   * - ``bsr_ac_train``
     - As ``bsr_ac_pulse`` with EXTEST_TRAIN and 3 or 4 ``tck`` periods in
       Run-Test/Idle
     - boundary scan
   * - ``bsr_lbist_safe``
     - With ``trst_n`` low, a 400-pattern LBIST run started over the APB
       while ``core_out``, ``core_oe`` and the pads toggle, checked every 1 ns
       for 2 us (``pad_oe`` 0, ``lane_tx_hiz`` 1, ``core_in`` 0). After the
       release, EXTEST, CLAMP, HIGHZ and EXTEST_PULSE drive the pins from the
       update stages with ``core_in`` 0, SAMPLE returns to the safe state, and
       the run is still busy
     - DR-5
   * - ``bsr_trst_train``
     - EXTEST_TRAIN with ``trst_n`` asserted in Update-DR, in Run-Test/Idle
       and with ``tck`` high, each released with TMS high. Every output at its
       reset value at once, ``tdo`` and ``tdo_oe`` 0, the instruction loaded
       on the first edges after the release, IDCODE at the end
     - R2-2
   * - ``bsr_pin_timing``
     - 300 random steps of instruction loads, DR scans (zeros under
       REG_ACCESS), TMS walks, ``trst_n`` pulses, changes of the LBIST safe
       state and idle cycles, with ``core_out`` and ``core_oe`` changing every
       ``bist_clk`` cycle. Pins against the model and the pin monitor
     - CR-8
   * - ``unit/sequencer``
     - The sequencer unit testbench
     - DR-13, IM-1, CR-2
   * - ``unit/clock_controller``
     - The clock controller unit testbench
     - DR-1, IM-1, CR-7
   * - ``unit/access_link``
     - The access link unit testbench
     - AF-1, R4-1, R4-3
   * - ``unit/access_first``
     - The first-request unit testbench
     - DR-15, R5-1, R5-2
   * - ``reset_in_flush``
     - ``presetn`` (APB) or Test-Logic-Reset by ``trst_n`` or TMS (TAP), then
       a short ``bist_rst_n`` pulse or a second reset of that master swept over
       the flush (``+second``, ``+start``, ``+window``, ``+step``,
       ``+power_up``), with ``bist_clk`` at ``+ratio`` percent of the master's
       period. An access at once and a few more, including a partial-strobe
       write and a write to ID. No PSLVERR, PREADY by cycle 256, TAP status OK
       within 9 ``tck`` and 15 ``bist_clk`` periods of the last reset (for a
       ``bist_rst_n`` pulse in the flush of Test-Logic-Reset, the two bounds
       added), reads equal to the model, nothing applied late or twice
     - reset alone, DR-15, IM-2, AF-1
   * - ``reset_in_flush_bound``
     - The same sweep against the bound of the last reset alone
     - DR-15 (known failure)
   * - ``apb_reset_timeout``
     - ``bist_clk`` stopped, ``presetn`` or ``bist_rst_n``, then transfers from
       the first ``pclk`` cycle after. Each ends with PSLVERR by cycle 256
     - APB port, reset alone, IM-4
   * - ``reset_ratio``
     - Each reset (``+source``) in mid-traffic at the periods set by
       ``+pclk_mhz``, ``+tck_mhz`` and ``+bist_mhz``, with the master's clock
       from 80 times slower than ``bist_clk`` to 12.5 times faster.
       ``presetn`` cuts an APB write and ``trst_n`` or TMS a TAP write at a
       random point, while the other master keeps writing and reading a
       register of its own without an error. The first access starts in the
       first ``pclk`` cycle after the reset, or as early as the host can after
       Test-Logic-Reset, and must complete within its bound. ``bist_rst_n``
       lands in turn in an APB write, with a TAP write taken at the first
       ``tck`` edge after the release, and in a TAP write, with an APB
       transfer from the first ``pclk`` cycle after it. Each cut write ends as
       the table of resets in mid-access gives for the time of the reset, is
       applied whole or not at all, and is never applied late or twice
     - reset alone, DR-15
   * - ``irq_engine_reset``
     - ``bist_rst_n`` alone at a random phase, for a little over one
       ``bist_clk`` period up to many. With ``irq`` high after a run with
       IRQ_ENABLE.DONE set, ``irq`` must read 0 at every ``pclk`` edge from one
       ``bist_clk`` period plus four ``pclk`` periods after the assertion, and
       must not rise again through the release, eight times that bound after
       the next ``bist_clk`` edge and the reads that follow. With ``irq`` low,
       in mid-run or with DONE set and IRQ_ENABLE clear, it must read 0
       throughout. DONE and IRQ_ENABLE read 0 afterwards, and a last run raises
       ``irq`` within the bound of DONE rising. ``pclk`` runs faster and slower
       than ``bist_clk``
     - reset alone, ``irq``

``reset_ratio`` captures the status of the first TAP access exactly at the
specification's bound (9 ``tck`` plus 15 ``bist_clk`` periods after
Test-Logic-Reset, 22 plus 16 after ``bist_rst_n``), so a PENDING status
there fails the run. The specification gives the APB bound in ``pclk``
cycles only at 250 MHz and 400 MHz, where the test uses its 21 and 31 cycles.
At other periods the bound is the request bound of the specification, counted
from the release, plus 4 A + 6 B rounded up to whole ``pclk`` cycles and one
cycle for PREADY, which gives the 10 cycles of an isolated access at 250 MHz
and 400 MHz. Where that bound passes cycle 256, the time-out may end the
transfer instead. Each master's half period is longer than its nominal value
by ``+drift`` ps (10 by default, 0 on the lines at 250 MHz and 400 MHz), so
its edges move against ``bist_clk`` from one access to the next.

The compressed-scan tests act as the tester. A load drives ``scan_en`` high
for I + S cycles with one channel word per cycle, and the unload of shift s is
expected on ``scan_out`` in cycle t0 + 3 + I + s. ``scan_out`` is compared in
every cycle and must be 0 in every cycle without an unload value, and channels
that the model reports as unknown are not compared. While the pin is low or
the engine is idle the channels carry random data. After every full load the
core is compared with the model's loaded state (every 61st bit above 16,384
bits). The compressed-scan tests other than ``cs_live_pins`` load CLAMP
first, which holds ``core_in`` at the input cells' update stages, 0 after
``trst_n``. Every run ends with a STATUS read in which
CAPTURE_OVERRUN is set only after a planned early rise. The mask code's index
field is log2(``NUM_CHAINS``) bits wide, so no index at or above
``NUM_CHAINS`` can be sent.

``cs_live_pins`` changes the pads only in shift cycles, on a falling edge of
``bist_clk``, so no pad changes while the core captures. The pins reach
``scan_out`` only while the chain length is at least 16 in ``clb_large`` and 8
in ``clb_small``, and its runs use 40.

Plusargs
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Plusarg
     - Default
     - Meaning
   * - ``+length``, ``+patterns``, ``+settle``, ``+window``
     - 16, 4, 2, computed
     - CHAIN_LENGTH, PATTERN_COUNT, SE_SETTLE and CAPTURE_WINDOW. The default
       window is long enough for every handshake
   * - ``+rotate``, ``+domains``, ``+pulses``
     - 0, all, 0
     - ROTATE capture, DOMAIN_ENABLE, PULSE_CFG in hexadecimal
   * - ``+toggle``, ``+weight``
     - 0, 3
     - Low-toggle enable and weight
   * - ``+func_period``, ``+slow_domain``, ``+slow_period``
     - 1000, 1, none
     - ``func_clk`` period in ps, and one domain at another period
   * - ``+master``
     - ``apb``
     - Master that configures and starts the run
   * - ``+runs``
     - 2
     - Runs in a row, the second with the model's signature as EXPECT
   * - ``+compressed``
     - 0
     - ``phase_events`` in compressed scan
   * - ``+source``, ``+bist_mhz``
     - per test
     - Reset under test, and ``bist_clk`` at 400 or 50 MHz
   * - ``+pclk_mhz``, ``+tck_mhz``, ``+drift``, ``+trials``
     - 250, 50, 10, per test
     - Clock frequencies of ``reset_ratio`` (with ``+bist_mhz``), the
       lengthening of each master's half period in ps, and the number of
       trials. ``irq_engine_reset`` takes ``+pclk_mhz`` and ``+bist_mhz``
   * - ``+rounds``
     - 3
     - Resets with ``irq`` high and low in ``irq_engine_reset``
   * - ``+instruction``
     - ``idcode``
     - Instruction loaded for ``cs_live_pins``
   * - ``+fault_domain``, ``+stop_at``, ``+resume``, ``+long_window``
     - per test
     - Faulted domain, stop time, resume time or order, window of 2000 cycles
   * - ``+write_phase``, ``+write_master``, ``+held_pulses``, ``+stop_after``
     - random
     - ``pulse_held``: the resume against the PULSE_CFG write, the master of
       the write, PULSES of the held request and its edges before the stop
   * - ``+part``
     - all
     - One part of a sweep, as given in the table
   * - ``+slices``, ``+sweep``
     - 1, 0
     - The points p of a sweep with p mod ``+slices`` equal to ``+sweep``
   * - ``+steps``, ``+step_ps``
     - 24, 1000
     - Offsets of the race sweeps
   * - ``+clb_sync_random``, ``+random_state``
     - off
     - `Synchronizer delay`_ and `Random start state`_
   * - ``+max_cycles``
     - 400,000
     - Watchdog of ``tb`` in ``pclk`` cycles
   * - ``+design_assertions_off``
     - off
     - ``$assertoff`` on the design in the four-state simulator. Verilator
       applies ``$assertoff`` to the whole model, so there the plusarg fails
       the run

Assertions
----------

The RTL carries concurrent assertions on its handshakes, payloads, gates and
pin controls, in the access requester and responder, the APB port, the
register file, the clock controller, the sequencer, the TAP, the boundary
register and the datapath units. They are compiled in every simulation run,
so any of them fails the test that trips it unless
``+design_assertions_off`` is given. Among them, ``tick_single`` in
the clock controller requires that ``watchdog_tick`` is never high in two
cycles running. The testbenches add the following at the ports.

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

``tb_bsr`` checks the AC signals 1 ns before each ``tck`` edge, disabled while
``trst_n`` is low.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``a_tx_data_holds_after_fall``, ``a_tx_data_holds_at_rise``
     - ``lane_tx_test_data`` changes only on the falling edge of ``tck``
   * - ``a_ac_mode_follows_instruction``
     - ``lane_ac_mode`` is 1 exactly while EXTEST_PULSE or EXTEST_TRAIN is in
       effect
   * - ``a_init_needs_ac_mode``
     - ``lane_rx_init`` is 1 only with ``lane_ac_mode``
   * - ``a_init_spans_update_dr``, ``a_init_high_at_update_dr_fall``
     - In AC mode ``lane_rx_init`` is 1 before the falling edge in Update-DR
       and before the rising edge that leaves it
   * - ``a_init_low_in_idle``
     - ``lane_rx_init`` is 0 before every falling edge in Run-Test/Idle
   * - ``a_pulse_starts``, ``a_pulse_holds``, ``a_pulse_ends``
     - Under EXTEST_PULSE every lane inverts at the first falling edge in
       Run-Test/Idle, holds there and returns at the first falling edge
       outside it
   * - ``a_train_toggles``
     - Under EXTEST_TRAIN every lane inverts at every falling edge in
       Run-Test/Idle
   * - ``a_tx_data_needs_enable``
     - No lane drives test data without its test enable

Cover points
------------

The cover points are collected in ``dv/tb/tb_cover.svh`` from the ports and
the testbench's own transactions, never from inside the RTL. Port monitors
decode every APB transfer and TAP scan, and keep the configuration that
either master has written with success. A phase tracker classifies every
``bist_clk`` cycle from ``cut_scan_en``, ``cut_test_mode``, the source of each
``dom_clk`` edge, the registered ``scan_en``, ``bist_done`` and STATUS reads.

.. list-table::
   :header-rows: 1

   * - Phase
     - Cycle seen at the ports
   * - LOAD
     - ``cut_scan_en`` high before the first shift of a run
   * - INIT
     - Compressed scan, the INIT_CYCLES cycles after a registered ``scan_en``
       high without a shift pulse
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
     - The cycle in which ``bist_done`` rises
   * - IDLE
     - No run

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Bins
     - Sampled
   * - ``cg_phase``
     - Each phase of each mode, and 25 transitions (the normal sequence of
       each mode, a load without shift, STOP from load, shift, capture and
       settle, a capture timeout)
     - At every change of phase
   * - ``cg_run``
     - SEQUENTIAL and ROTATE crossed with 1 to ``NUM_DOMAINS`` domains,
       low-toggle off and weights 0 to 4
     - In the first cycle of each run
   * - ``cg_pulses``
     - Each domain crossed with 1 to 4 capture pulses
     - At the end of each capture sequence
   * - ``cg_mask``
     - NONE, MASK_ONE, OBSERVE_ONE and MASK_ALL
     - After the init cycles
   * - ``cg_event``
     - STOP, ``trst_n``, Test-Logic-Reset by TMS, ``presetn`` and
       ``bist_rst_n``, crossed with the five phases of an LBIST run and the six
       of compressed scan
     - At the STOP request and at each reset
   * - ``cg_race``
     - An APB write to the register of a TAP write in flight (4 ``tck`` plus 6
       ``bist_clk`` periods from Update-DR), and the same on COMMAND
     - At the end of the APB write
   * - ``cg_apb_error``
     - PSLVERR for an unmapped address, a read-only register, a locked
       register, START while busy, an invalid configuration, an engine reset
       and the timeout
     - At each PSLVERR
   * - ``cg_tap_error``
     - The same kinds for status ERROR, without the timeout
     - At each captured ERROR
   * - ``cg_tap_status``
     - OK, PENDING, ERROR and IGNORED
     - At each capture of the access status
   * - ``cg_tap``
     - 11 instructions (the 10 listed and one unlisted) crossed with the 15
       states other than Test-Logic-Reset
     - At each rising edge of ``tck``

Two cover properties complete them: ``scan_en`` rising while ``cut_scan_en``
is low in compressed scan, and ``irq`` rising within 16 ``pclk`` cycles of
``bist_done``. Every transition is one value of an encoded coverpoint, because
Verilator collects only plain bins and crosses. ``dv/coverage.vlt`` turns
coverage off in every testbench file except ``tb_cover.svh``.

Two points cannot be collected. X reaching the MISR, masked or not, is
invisible to the two-state Verilator, and the four-state simulator writes no
coverage data, so ``x_sources`` and ``cs_mask_code`` check those cases
directly. Which master is served first when both meet in one engine cycle is
not visible at the ports, and ``masters_race`` prints how often each order was
found.

Formal proofs
-------------

Each harness in ``dv/formal`` writes every property twice. Under the define
``FORMAL`` it is a clocked assertion of one expression, which SymbiYosys reads.
Otherwise it is concurrent SVA, checked by a random-stimulus bench of the same
harness in the simulator (``tb_formal_access``, ``tb_formal_clock`` and
``tb_formal_sequencer``, 40,000 steps or cycles each, seed 1). Each of them
also fails when its stimulus has not reached what the properties are about (a
tracked access, a shift, a capture and both watchdog faults, or a capture
request). The proofs read the
design with ``SYNTHESIS`` defined, which leaves its own assertions out.

The proofs also define ``FORMAL``, under which ``clb_sync`` keeps the rule of
its simulation model with the choice of each bit on an undriven wire that the
proof flow makes a free input. Every bit of every synchronizer can so take two
or three cycles, and two bits of one synchronizer can be seen one cycle out of
step. The access and clock proofs both get this latency, because the clock
controller's two synchronizers each carry three handshake bits that can
arrive apart in the same way as the flush flag and the armed state. The
capture scheduler's harness holds no synchronizer.

The access and clock harnesses make two unrelated clocks from the proof's
step clock (``multiclock on``). Each clock toggles on a free input and is
forced to toggle after ``MAX_HALF_PERIOD`` steps, so any phase and any ratio up
to that bound occurs. In the clock harness clocks toggle in even steps and
other inputs change in odd ones. In the access harness a clock may toggle in
every step, and a flop takes its data as it was before the step of its edge.
Resets are free inputs, asserted in the first step, that can start and end
between any two clock edges.

Register-access handshake
~~~~~~~~~~~~~~~~~~~~~~~~~

``clb_formal_access`` holds one ``clb_access_requester`` and one
``clb_access_responder`` with the engine reset through ``clb_reset_sync``. The
responder is reset by the engine reset alone and flushed by the requester. The
requester is wired as the APB port has it (reset through ``clb_reset_sync``,
payload held by the master, time-out) or as the TAP has it (raw ``trst_n``
joined by a registered Test-Logic-Reset flag, no time-out). A stub serves every
valid request at once or one cycle late and answers with the write data as
read data and a free error bit. ``MAX_HALF_PERIOD`` is 2, so each clock rises
at least once in every 4 steps. The requester's engine-reset flag starts free,
which includes a second flush after power-up. One access, chosen by a free
input, carries a marker in its top data bit, and the properties are about it.
The resets are ``presetn`` in the APB wiring, ``trst_n`` or Test-Logic-Reset
in the TAP wiring, and ``bist_rst_n`` in both. Every reset changes only at a
step, and every access task maps the step clock to the solver's own step
with ``formalff -clk2ff``, so one solver step is one harness step.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``executed_at_most_once``
     - The engine serves the access at most once
   * - ``never_executed_after_failure``
     - Never served after the requester has ended it with an engine-reset
       error
   * - ``never_executed_after_flush``
     - Never served once the responder has acknowledged the flush that
       follows a requester reset
   * - ``completed_executed_once``
     - An access that ends without error, or with the engine's own error, was
       served exactly once
   * - ``request_never_stranded``
     - The request never stays high for two ``bist_clk`` cycles at an
       unarmed responder whose flush has closed, with no acknowledge and no
       engine-reset flag on the way
   * - ``payload_as_issued``
     - When served, the engine sees the payload as taken in every bit that can
       vary, and 0 in the others
   * - ``read_data_of_access``
     - An access that ends without error returns its own read data
   * - ``progress_bounded``
     - With no reset after the take, the access ends within 64 requester
       cycles, including the wait for the flushes after power-up

.. list-table::
   :header-rows: 1

   * - Cover property
     - Reached
   * - ``tracked_executed``
     - The access ends without error
   * - ``tracked_failed``
     - The access ends with an engine-reset error
   * - ``completed_after_requester_cut``
     - A reset of the requester meets a pending access, and an access taken
       after the flush that follows it ends without error
   * - ``completed_after_engine_cut``
     - The same after ``bist_rst_n``
   * - ``armed_seen_behind_flag``
     - The requester sees the flush flag clear from the last stage of its
       synchronizer and the armed bit still set from the extra flop, after
       the last stage has dropped it. Only a latency chosen for each bit
       reaches this.

Clock controller
~~~~~~~~~~~~~~~~

``clb_formal_clock`` holds one ``clb_clock_controller`` with its gate, OR and
reset wrappers, ``MAX_HALF_PERIOD`` 3, and a free input that can stop
``func_clk`` for any number of steps. The harness's ``clb_watchdog_prescaler``
is set to tick every 4 ``bist_clk`` cycles and the watchdogs report on the
fourth tick, so a report comes 12 to 15 cycles after the watchdog starts. A handshake's age counts
``bist_clk`` cycles from its last edge, 1 in the first cycle after it. The
sequencer side keeps the engine's rules. Test mode
changes only while nothing shifts or captures and no change is open. A capture
request rises only in acknowledged test mode with done low, no fault and no
shift, and is held until done rises or the domain is faulted. Shifting waits
until the request and done are low or the domain is faulted. The pulse count
can change at any ``bist_clk`` edge that ends a cycle without a request.
A copy of the controller that reports done low as soon as done is seen low,
before the fast side is seen idle, fails ``shift_opens_slow_gate`` at step 233.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``gates_exclusive``
     - The enables held by the fast and slow gate latches are never both 1,
       except in the half ``bist_clk`` period after an engine reset starts,
       where the specification allows a runt pulse
   * - ``slow_gate_on_shift``
     - The slow latch holds 1 only while ``shift_en``, latched in the same
       phase, is 1
   * - ``slow_gate_with_fast_idle``
     - The slow latch holds 1 only while the fast side is idle in test mode
       (same exception)
   * - ``pulse_on_request``
     - The fast side starts a pulse train only for a request raised in the
       current test mode and not yet served
   * - ``pulse_count_of_request``
     - A pulse train starts with the count that stood in the first cycle of
       its request
   * - ``fault_holds_ack``
     - The test acknowledge is low while the domain holds a capture fault
   * - ``capture_fault_not_early``
     - A capture fault rises only at an age of the request or its fall of at
       least 13
   * - ``mode_fault_not_early``
     - A test-mode fault rises only at an age of the change of at least 13
   * - ``capture_fault_on_tick``
     - A capture fault rises only in the cycle after a tick
   * - ``mode_fault_on_tick``
     - A test-mode fault rises only in the cycle after a tick
   * - ``capture_fault_in_time``
     - A request whose done has not risen is reported by age 16
   * - ``shift_opens_slow_gate``
     - A shift in test mode, with the acknowledge high in the cycle before as
       the engine registers it for TEST_ACTIVE, the request and done low and
       no fault, opens the slow gate

Capture scheduler
~~~~~~~~~~~~~~~~~

``clb_formal_sequencer`` holds ``clb_sequencer`` with two domains and one
channel on one clock, every clock controller and tester input free. The
harness serves START and STOP as the register file does. START is accepted
only while nothing is busy, with TEST_MODE and TEST_ACTIVE set and a valid
pattern count and chain length, and both commands reach the sequencer one
cycle after they are served. The configuration changes only while nothing is
busy. Three cover properties show the proof is not vacuous: a request of the
second domain after the first pattern, and an LBIST and a compressed-scan run
each ended by a domain fault. The proof leaves each domain fault free, but
``tb_formal_sequencer`` holds a fault until that domain's done has fallen, as a
clock controller does. A fault that drops while done is still high ends the
run with ``open_any`` high and BUSY low, which the design's assertion
``busy_while_open`` refuses, and which no clock controller produces.

.. list-table::
   :header-rows: 1

   * - Property
     - Requirement
   * - ``one_request``
     - At most one capture request is high
   * - ``no_shift_with_request``
     - ``shift_en`` is low while a request is high
   * - ``request_after_done_low``
     - A request rises only after a cycle with its done low and ``shift_en``
       low
   * - ``scan_enable_in_test_mode``
     - ``cut_scan_en`` is high only while TEST_ACTIVE is set
   * - ``start_when_idle``
     - The registered START reaches the sequencer only while it is idle
   * - ``no_request_after_fault``
     - No request rises after a domain fault until the run has ended
   * - ``fault_result_is_fail``
     - A run with a domain fault never ends with a pass

Proof tasks
~~~~~~~~~~~

``make formal`` runs every task below and the three benches side by side, as
many at once as the machine has cores, the longest proofs first, and fails on
a failed, unknown or unfinished proof. A depth counts proof steps. In
``make ci-full`` the mutants run at a lower priority, because the clock proof,
about 14 minutes of one core, decides when the run ends.

.. list-table::
   :header-rows: 1

   * - Task
     - Setting
     - Engine
     - Kind
     - Properties
   * - ``access.apb``, ``access.tap``
     - APB or TAP wiring
     - abc pdr
     - unbounded
     - ``executed_at_most_once``, ``never_executed_after_failure``,
       ``never_executed_after_flush``, ``completed_executed_once``,
       ``request_never_stranded``
   * - ``access.apb_data``, ``access.tap_data``
     - APB or TAP wiring
     - abc pdr
     - unbounded
     - ``payload_as_issued``, ``read_data_of_access``
   * - ``access.apb_progress``, ``access.tap_progress``
     - APB or TAP wiring
     - abc bmc3
     - bounded, 144 steps
     - ``progress_bounded``
   * - ``access.apb_cover``, ``access.tap_cover``
     - APB or TAP wiring
     - smtbmc yices
     - cover, 144 steps
     - the five cover properties
   * - ``clock.prove``
     - harness as described
     - abc pdr
     - unbounded
     - all eleven
   * - ``sequencer.prove``
     - harness as described
     - abc pdr
     - unbounded
     - all seven
   * - ``sequencer.cover``
     - harness as described
     - smtbmc yices
     - cover, 40 steps
     - the three cover properties

``access.apb_progress_lemmas`` and ``access.tap_progress_lemmas`` prove
``progress_bounded`` unbounded with abc pdr and stand outside ``make formal``
because of their run time. They read the harness with the define
``PROGRESS_LEMMAS``, which adds the lemmas below as further assertions, and
prove the lemmas and ``progress_bounded`` together. The five properties of
``access.apb`` and ``access.tap`` are taken as assumptions there, which is
sound because those tasks prove them on the same model. Each lemma is also
written as concurrent SVA and checked by ``tb_formal_access`` and
``unit/access_link``. On this release, with the free latency of each
synchronizer bit and a limit of two hours, the APB wiring was proved in 23
minutes (20 minutes of processor time) and the TAP wiring in 18 minutes (15).
Earlier runs of the same lemmas took 17 to 24 minutes. With k-induction (smtbmc
yices, 24 steps) the same lemmas do not close, because the induction step
starts from wait counts that no run reaches. A bounded search reached a wait
count of 59 requester cycles with the request issued, against the limit of 64.

.. list-table::
   :header-rows: 1

   * - Lemma
     - Holds because
   * - ``tracked_open_pending``
     - The tracked access opens with the take that sets ``pending``, and done,
       abandon and reset clear both
   * - ``requester_hold_range``, ``engine_hold_range``
     - Each clock is forced to toggle after ``MAX_HALF_PERIOD`` steps
   * - ``engine_reset_sync_ordered``
     - The engine's reset synchronizer fills from its first stage
   * - ``owner_with_request``
     - The request owner is set and cleared with the request and never takes
       its unused encoding
   * - ``owned_request_pending``
     - A request is issued only for a pending access, and abandon moves it to
       the abandoned owner
   * - ``request_in_ready``
     - A request rises only in the ready link state, which it leaves only with
       the request low
   * - ``orphan_awaits_recovery``
     - A cut request becomes an orphan only with the engine-reset flag seen,
       and the flag holds until the recovery state resolves it
   * - ``flush_request_in_flush``
     - The flush request is registered from the next link state and resets
       high with the flush state
   * - ``flush_flag_in_flush``
     - The flush request sets the responder's flush flag asynchronously
   * - ``flush_closed_when_ready``
     - The link reaches ready or recovery only after the flag has been seen
       low through its synchronizer, and nothing sets it outside a flush
   * - ``ready_after_flush``
     - A ready link with no engine reset flagged follows a flush that the
       responder has seen
   * - ``armed_after_flush_seen``, ``ack_when_armed``
     - The responder arms only after a flush, acknowledges only a served
       request, and a flush or reset clears all three
   * - ``flush_sync_empty``
     - The blank of 3 cycles after a clear outlasts the flush synchronizer
   * - ``armed_outside_blank``
     - Arming waits for the blank, which starts only with armed low
   * - ``armed_seen_is_current``, ``issued_when_armed``
     - Once the flush has closed, armed falls only through a flush or an
       engine reset, and either is flagged
   * - ``idle_handshake_settled``
     - With the request low and the acknowledge seen low at an armed
       responder, the four-phase handshake has returned to zero on both sides

The proofs cover clock ratios up to 2 (3 for the clock controller), and the
TAP at 50 MHz against a 400 MHz ``bist_clk`` lies outside that range.
``unit/access_link`` runs the access harness at ratios up to 16.

Every task of ``make formal`` has been run with the free latency of each
synchronizer bit and passes. As a check that the proof reaches bits arriving
apart, a copy of the requester that may issue in the cycle it sees the flush
closed, instead of the cycle after, fails ``request_never_stranded`` in
``access.apb`` at step 41, and passes when the choice of every bit is tied to
the last stage.

Mutants
-------

``make mutants`` applies one-line faults, each to its own copy of ``rtl/``
under ``build/mutants/``, and runs the test named for it in the four-state
simulator. It runs the drawn and the hand-chosen table and reports them
separately, and ``make mutants-hand`` runs the hand-chosen table alone. Each
test is first run without a fault, and a fault counts only against a test that
passes. A failing test or the testbench watchdog kills a mutant. A run that
reaches its 120 s limit (``MUTANTS_TIMEOUT``) is no kill. A compile has 600 s
(``MUTANTS_COMPILE_TIMEOUT``), because every job compiles at once. A compile
that runs out of time or is ended by a signal is reported as
``compile timeout`` or ``compile aborted``, fails the target and keeps its row.
Only a compiler that stops with an error makes a row ``no build``, and its
first error lines are printed under the row. All rows run from one copy of
``dv/`` taken at the start. The target fails when a test fails without its
fault, when a compile did not finish, when a drawn mutant survives without an
equivalence proof or a waiver, when more than two are waived, or when a
hand-chosen row is not killed.

``scripts/mutants.py run`` takes ``--table`` (``drawn``, ``hand`` or
``all``), ``--only`` with the rows to run, and ``--plusarg``, which adds a
plusarg to every top-level run, the run without a fault included. The make
targets pass it further options in ``MUTANTS_EXTRA``.

Drawn mutants
~~~~~~~~~~~~~

``dv/mutants.tsv`` holds 32 rows with id, unit, file, line, kind (control or
data), old text, new text, test and state. ``scripts/mutants.py draw`` picks
lines with ``shuf``, 15 from control logic (state machines, counters,
handshakes and enables) and 15 from the datapath, over the units' own files
without packages, wrappers and build tops. Each fault comes from a fixed list
of operators: invert a condition, swap ``&&`` and ``||``, change a constant by
one, swap ``==`` and ``!=``, drop a term of an XOR, AND or OR, replace a reset
value, swap the sides of a comparison, drop a negation, and tie a right-hand
side to 0. A row is found by its old text, compared without spaces, so a moved
or realigned line is still run, and
``--update`` writes its new line number. A row leaves the table only when it
does not build or its line is gone, later draws only add rows, and an id that
has left is never given again.

A survivor that no test can see is proved equivalent. ``make mutants-proofs``,
which ``make mutants`` runs first, writes the row's copy of ``rtl/`` with
``scripts/mutants.py apply`` and runs ``dv/equivalence/ID.eqy`` with eqy. A row
marked equivalent without that file counts as a survivor. m08, which sets the
reset value of the APB transfer timer to all ones, is proved this way. The
timer is loaded in the first cycle of every transfer and read only while the
transfer waits, which reset clears. Both copies of ``clb_apb_port`` start from
the state that one ``rst_n`` cycle gives, the timer and its waiting flag are
kept in one partition, and every partition is proved unbounded with abc pdr.

.. list-table::
   :header-rows: 1

   * - Test
     - Rows
   * - ``reg_write_read/small/2``, ``reg_reset/small/1``
     - m05, m17, m18, m23, m26, m27, then m14
   * - ``lbist/small/20``
     - m02, m24, m28
   * - ``lbist/small/28``, ``lbist/small/32``, ``lbist/small/39``
     - m39, then m03 and m33, then m06
   * - ``engine_reset_pulse/small/14``
     - m01, m12
   * - ``reset_alone/small/12``
     - m08
   * - ``lbist_stop_slow_domain/small/56``, ``lbist_clock_fault/small/52``
     - m09, then m16
   * - ``cs_mask_code/small/79``
     - m10, m19
   * - ``tap_states/small/6``, ``tap_instructions/small/7``
     - m29, then m34
   * - ``bsr_ac_train/large/11``, ``bsr_cell_order/large/5``
     - m20 and m31, then m21 and m25
   * - ``unit/sequencer``
     - m15, m22, m35, m36
   * - ``unit/clock_controller``
     - m37

Hand-chosen mutants
~~~~~~~~~~~~~~~~~~~

``dv/mutants_hand.tsv`` holds faults chosen by hand to show that a test sees
a specific weakness, with the same columns and the ids h01 onward. They are
not part of the drawn rows. h01 to h03 lie in ``clb_access_requester`` and
h04 onward in ``clb_csr``.

.. list-table::
   :header-rows: 1

   * - Row
     - Fault
     - Test
     - State
   * - h01
     - The TAP requester takes the payload from the live register-access
       shift register instead of its update stage when an access is issued
       after the Update-DR cycle (``next_payload`` always takes
       ``start_payload``)
     - ``reset_first_access/small/172`` (``+source=bist``)
     - killed
   * - h02
     - The requester's payload holding flops (``engine_payload``) are cleared
       by the requester's own reset
     - ``reset_write_cut/small/150`` (``+source=presetn``)
     - killed
   * - h03
     - The requester trusts armed in the cycle it first sees the flush closed
       (``can_issue`` takes ``link_next == LINK_READY`` in place of
       ``link_ready``)
     - ``unit/access_link``
     - killed
   * - h04
     - START leaves STATUS.PASS as it was (its clear at START deleted)
     - ``start_clears_result/small/500``
     - killed
   * - h05
     - The toggle rule of a valid configuration takes ENABLE clear and WEIGHT
       0 together (``!cfg.toggle_enable && cfg.toggle_weight == '0``), so
       START is refused for ENABLE clear with WEIGHT not 0, and for ENABLE set
       with WEIGHT 0, when the toggle seed is 0
     - ``config_accept_table/small/510``
     - killed
   * - h06
     - START leaves STATUS.DONE as it was
     - ``start_clears_result/small/500``
     - killed
   * - h07
     - START leaves STATUS.FAIL as it was
     - ``start_clears_result/small/500``
     - killed
   * - h08
     - The toggle rule drops its WEIGHT 0 term, so START is refused for
       ENABLE set, WEIGHT 0 and a toggle seed of 0
     - ``config_accept_table/small/510``
     - killed
   * - h09
     - START is decoded from its data bit or its byte strobe, in place of
       both, so a COMMAND write of 0 starts a run
     - ``command_without_start/small/520``
     - killed
   * - h10
     - STOP is decoded the same way, so a COMMAND write of 0 stops a run
     - ``command_without_start/small/520``
     - killed
   * - h11
     - The flop that carries DONE and IRQ_ENABLE.DONE towards ``irq`` resets
       to 1
     - ``irq_engine_reset/small/530``
     - killed
   * - h12
     - The same flop is not reset by ``bist_rst_n``
     - ``irq_engine_reset/small/530``
     - killed

With the design's assertions off, h01 also fails runs 173 to 177 of
``reset_first_access``, and h02 fails every run of ``reset_write_cut``,
``access_late_ack`` and ``tap_reset_write``, where only the payload check sees
it. ``python3 scripts/mutants.py apply ID DIR`` writes a copy of ``rtl/`` with
one fault of either table, and
``make mutants-hand MUTANTS_EXTRA=--plusarg=+design_assertions_off`` runs the
hand-chosen rows with the design's assertions off.

h03 strands a request only when the armed bit arrives a cycle behind the
flush flag, in a requester cycle longer than a ``bist_clk`` period, and the
next two requester cycles are together shorter than two ``bist_clk`` periods.
Only then does the request reach the responder before it arms again, so no
run with fixed clock periods shows it. It fails ``request_never_stranded`` in
``access.apb`` and ``access.tap``. In ``unit/access_link`` it is caught by
``issued_when_armed`` and ``request_never_stranded`` at each of seeds 1 to 40
in both simulators. With ``request_never_stranded`` alone, as the harness
had it before the progress lemmas, the varying epochs caught it at 33 of those
seeds in the four-state simulator and 31 in Verilator, seed 1 among them,
where the steady epochs alone had caught it at 3 of 40 and not at seed 1.

A second fault in the same order was tried and is not a row. The responder
clears the flag in the same cycle as armed (``!armed`` dropped from
``flush_clear``). It passes both proofs, and ``unit/access_link`` with its
varying epochs at seeds 1 to 40 in the four-state simulator, because the
requester reads armed only from the cycle after it sees the flush closed and
the two bits arrive at most one cycle apart. The fault is harmless, so no
test can kill it.

Coverage
--------

``make coverage`` merges the line and branch coverage of ``rtl/`` from the
Verilator runs of ``make test`` (running it first when no results exist) and
fails below 90 percent, after a failed test, or when data is missing. It also
sums the cover point bins per build, names every bin not hit, and fails when a
bin is not hit in each build.

``dv/coverage_exclusions.list`` gives each excluded range as the file, the text
of its first line, the text of its last line and the reason, separated by
``|``. A range is found by its text with leading and trailing blanks ignored,
so it moves with its code. An exclusion fails ``make coverage`` when its first
line is not found exactly once, when no later line matches its last line, or
when the range holds no coverage point.

.. list-table::
   :header-rows: 1

   * - Range
     - Reason
   * - ``input_stages`` in ``clb_misr.sv`` and the five constant functions of
       ``clb_ring_generator.sv``
     - Evaluated only during elaboration, for a localparam or a structure
       check
   * - The named properties of ``clb_bsr.sv``
     - Verilator places their points at the declaration and never counts
       them, although the assertions are evaluated on every ``tck`` edge

Independent checks
------------------

These checks run in ``make test`` and do not involve the RTL.

.. list-table::
   :header-rows: 1

   * - Check
     - Run name
     - Checks
   * - ``model_selftest``
     - ``model_selftest``
     - The ring step bit by bit against the specification's equations, the
       generated header against its table and injector formula, stage 0
       against the ring polynomial's recurrence, period 2^64 - 1 of the ring
       generator and the MISR, an independent LBIST computation against the
       model's signature, the CTRL and test-mode rules, the encoder against
       ranks measured on the model's own loads, a load shorter than the init
       cycles, a capture on a stopped domain, and the pin states that give
       ``core_in`` under each instruction, in the LBIST safe state and after
       ``trst_n``
   * - ``scripts/phase_shifter_table.py --check``
     - ``phase_shifter_table``
     - The committed phase shifter table against one generated from the ring
       generator's transition matrix
   * - ``dv/py/check_galois.py``
     - ``python/galois``
     - The SystemVerilog and C connection lists agree. Characteristic
       polynomial x^64 + x^55 + x^36 + x^26 + x^20 + x^10 + 1, primitive. No
       stage drives more than one connection, one XOR in front of any stage,
       injector stages by formula, a destination inside every hold group, no
       connection longer than 27 stages. Minimum phase separation of at least
       4,111 cycles in each build, by discrete logarithm. MISR polynomial
       x^64 + x^51 + x^35 + x^19 + x^14 + x^11 + 1, primitive. 200 ring steps
       with injection and 8 MISR streams per build against the model
   * - ``dv/py/check_decompressor.py``
     - ``python/decompressor``
     - The equations of a load over GF(2), built from the specification
       without the model, for ``clb_small`` with I = 3 and 24 shifts. Rank
       4(i + 1) after init cycle i, 8 for shift 0 and 100 of 108 channel bits
       over the load. Every model solution of a random cube meets its care
       bits, carries mask code NONE and loads as the equations give, and every
       rejected cube is inconsistent in the equations
   * - ``dv/py/check_kyupy.py``
     - ``python/kyupy``
     - The testbench core's capture function (``dv/tests/cases/core_capture.v``)
       synthesized to gates and simulated with kyupy for 512 random states in
       three configurations, against the model's capture function. In the
       third, the position at which a pin enters wraps around the chain

Running
-------

A run is named TEST/BUILD/SIMULATOR/SEED, for example
``lbist/small/verilator/20``, and ``ONLY=REGEX`` restricts ``make test`` to
the runs and checks whose names match, with the compiles they need. A run
fails after ``TEST_TIMEOUT`` (600 s), and a compile or a whole step after
``COMPILE_TIMEOUT`` (1800 s). The runner names every run and step that took
more than a third of its time-out. Tests named in ``dv/known_failures.list``
run and are reported but do not fail ``make test``.

.. list-table::
   :header-rows: 1

   * - Target
     - Runs
   * - ``make test``
     - Every line of both test lists in both simulators, the unit testbenches
       (``sequencer``, ``clock_controller``, ``access_link`` and
       ``access_first``) in both simulators, and the independent checks
   * - ``make test ONLY='^lbist/small/'``
     - The matching runs only
   * - ``make coverage``
     - `Coverage`_
   * - ``make formal``
     - Every proof task and the three formal benches
   * - ``make mutants``
     - ``make mutants-proofs``, then every row of ``dv/mutants.tsv`` and
       ``dv/mutants_hand.tsv``
   * - ``make mutants-hand``
     - Every row of ``dv/mutants_hand.tsv``
   * - ``make model``
     - The model library and ``model_selftest`` outside a simulator
   * - ``make ci``
     - ``make test`` with lint and elab in one summary
   * - ``make ci-full``
     - ``make ci`` with formal and mutants, then coverage

Results
-------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Result
     - Make target
   * - Line and branch coverage of ``rtl/``, both builds merged
     - at least 90 percent
     - 97.8 percent of 1,068 lines, 97.9 percent of 1,281 branches
     - ``make coverage``
   * - Cover point bins
     - every bin in each build
     - every bin hit
     - ``make coverage``
   * - Drawn mutants
     - every survivor proved equivalent or waived, at most 2 waived
     - 31 killed, 1 proved equivalent (m08)
     - ``make mutants``
   * - Hand-chosen faults
     - every one killed
     - h01 to h12 killed
     - ``make mutants``
   * - Formal proofs
     - every task passes
     - every task of ``make formal`` passes, seven access properties
       unbounded and ``progress_bounded`` to 144 steps
     - ``make formal``
   * - Progress of the access handshake
     - proved
     - unbounded in both wirings with the free synchronizer latency, in 23
       and 18 minutes
     - ``make formal-proof-access.apb_progress_lemmas``,
       ``make formal-proof-access.tap_progress_lemmas``
