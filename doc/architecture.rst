Clayton-LBIST microarchitecture
===============================

The block is split by clock domain. The TAP and the boundary register run on
``tck``, the APB port on ``pclk``, and everything that shifts, compacts or
schedules runs on ``bist_clk``. Each clock controller straddles ``bist_clk``
and its own ``func_clk``. The only paths between the domains are the two
register-access handshakes, the interrupt, the LBIST safe-state level, and the
clock controllers' own handshakes.

Block diagram
-------------

::

                 tck domain                 pclk domain
            +-----------------+        +------------------+
   JTAG --->| clb_tap         |        | clb_apb_port     |<--- APB4
            |  requester      |        |  requester       |---> irq
            +--+-----------+--+        +--------+---------+
               |           |                    |
               | bsr ctl   | 4-phase            | 4-phase
               v           v  handshake         v  handshake
   pins <->+-------+   +---------------------------------------+
   lanes<->|clb_bsr|<--| clb_csr (responders, arbiter, regs)   |
            +-------+   +-----+-----------------------+---------+
            safe level        | cfg, start, stop      ^ status
                              v                       |
                        +-----------------------------+--+
   scan_en, scan_in --->| clb_sequencer                   |---> cut_scan_en
                        +--+-------------+-------------+--+
                           | dp_ctrl     | shift_en    | capture req/done
                           v             v             v
   +--------------------+  +-----------------------------------------+
   | clb_ring_generator |  | clb_clock_controller x NUM_DOMAINS      |
   +---------+----------+  |  slow gate (bist_clk) + fast gate       |
             v             |  (func_clk) -> clock OR -> dom_clk      |
   +--------------------+  +-----------------------------------------+
   | clb_low_toggle     |
   +---------+----------+
             v
   +--------------------+
   | clb_phase_shifter  |---> chain_in
   +--------------------+

   chain_out ---> clb_xmask ---> clb_compactor ---> clb_misr
                                       |
                                       +----------> scan_out

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Clock
     - Contents
   * - ``clb_tap``
     - ``tck``
     - IEEE 1149.1 controller, instruction register, IDCODE, BYPASS and
       register-access data registers, TDO on the falling edge, the TAP's
       access requester
   * - ``clb_bsr``
     - ``tck``
     - DC cells of the digital pins, AC driver cells of the lane TX pairs, AC
       observe cells of the RX legs, pulse and train generation, receiver mode
       and initialization, pin override for the LBIST safe state
   * - ``clb_apb_port``
     - ``pclk``
     - APB4 slave, 256-cycle timeout, the APB's access requester, ``irq``
       synchronizer
   * - ``clb_csr``
     - ``bist_clk``
     - two access responders, arbiter, register map, START checks, status
   * - ``clb_sequencer``
     - ``bist_clk``
     - LBIST and compressed-scan schedules, capture handshakes, compare,
       tester pin registers
   * - ``clb_ring_generator``
     - ``bist_clk``
     - 64-stage ring generator with seed load, clear and channel injectors
   * - ``clb_low_toggle``
     - ``bist_clk``
     - hold register in four groups and the toggle LFSR
   * - ``clb_phase_shifter``
     - none
     - XOR3 per chain from the generated table
   * - ``clb_xmask``
     - ``bist_clk``
     - static mask, shadow and active mask code, decoded code mask register
   * - ``clb_compactor``
     - ``bist_clk``
     - XOR trees, compactor register, ``scan_out`` register
   * - ``clb_misr``
     - ``bist_clk``
     - 64-bit MISR
   * - ``clb_clock_controller``
     - ``bist_clk``, ``func_clk[d]``
     - slow and fast clock gates, clock OR, mode handshake, pulse counter,
       watchdogs counting ticks of the shared prescaler
   * - ``clb_watchdog_prescaler``
     - ``bist_clk``
     - 6-bit counter that gives every clock controller its watchdog tick

The wrappers ``clb_sync``, ``clb_reset_sync``, ``clb_clock_gate`` and
``clb_clock_or`` hold every synchronizer, reset synchronizer, clock gate and
clock OR, so that each maps to the cell the integrator chooses. The access
handshake is the pair ``clb_access_requester`` and ``clb_access_responder``.
Shared parameters, addresses, fields and encodings are in ``clb_pkg``. The
generated ``clb_ring_table_pkg`` holds the ring generator's feedback
connections and injector stages, and the generated
``clb_phase_shifter_table_pkg`` the phase shifter's taps.

Datapath control
----------------

The sequencer drives the datapath through one bundle of per-cycle strobes
(``datapath_ctrl_t``). Each strobe acts at the rising edge that ends the cycle
in which it is high, so the ring generator, hold register, toggle LFSR, the
chains (through ``shift_en`` and the slow gates) and the compactor all move on
the same edge. The compactor registers the masked chain outputs every cycle and
carries the strobes ``compact_valid`` and ``scan_out_valid`` alongside, so the
MISR's enable is the shift flag delayed by exactly the compactor's one stage,
and ``scan_out`` is a second register behind it.

The phase shifter is combinational from the hold register to ``chain_in``, and
the mask and XOR trees are combinational from ``chain_out`` to the compactor
register. Both paths are kept to a few levels of logic, and the code-mask
decode is registered so that it is not in the ``chain_out`` path.

The register file decodes each master's request before the arbiter and
registers START and STOP once, so the sequencer takes them one cycle after
they are served and the access decode and the sequencer's next-state logic lie
in different cycles. An accepted START counts as busy from the next cycle.
The sequencer registers its configuration compares and holds its phases in
one-hot flops, which keeps its own ``bist_clk`` paths at synthesis well
inside the 15 percent margin. The PATTERN_INDEX counter also counts the LBIST patterns. The pattern being
shifted is the last one when the index plus one equals PATTERN_COUNT, so no
separate down-counter is kept.

Clock domain crossings
----------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - From
     - To
     - Method
     - Maximum delay (ps)
   * - access request, payload
     - ``tck``, ``pclk``
     - ``bist_clk``
     - request through ``clb_sync`` (reset high), payload held stable
     - 1,250 and 2,500
   * - acknowledge, response
     - ``bist_clk``
     - ``tck``, ``pclk``
     - ``clb_sync`` (acknowledge resets busy), response held stable
     - 625 and 4,000
   * - flush request
     - ``tck``, ``pclk``
     - ``bist_clk``
     - asynchronous set of the flush flag, then ``clb_sync``
     - 1,250
   * - flush flag with armed
     - ``bist_clk``
     - ``tck``, ``pclk``
     - one two-bit ``clb_sync`` (flag resets set), armed cleared before the
       flag and read a cycle after the flag
     - 625
   * - engine-reset flag
     - ``bist_rst_n``
     - ``tck``, ``pclk``
     - asynchronous set, then ``clb_sync``
     - none
   * - ``irq_status``
     - ``bist_clk``
     - ``pclk``
     - ``clb_sync``
     - 625
   * - LBIST safe level
     - ``bist_clk``
     - pins
     - combinational override from a register, no clock needed
     - 2,500
   * - test mode, capture request
     - ``bist_clk``
     - ``func_clk[d]``
     - ``clb_sync``, four-phase
     - 500
   * - acknowledge, done, fast idle
     - ``func_clk[d]``
     - ``bist_clk``
     - ``clb_sync``, four-phase
     - 1,250
   * - slow gate idle
     - ``bist_clk``
     - ``func_clk[d]``
     - ``clb_sync``
     - 500
   * - pulse count
     - ``bist_clk``
     - ``func_clk[d]``
     - slow side's copy, loaded with the capture request and held until done
       is seen
     - 500
   * - configuration
     - ``bist_clk``
     - engine
     - same domain
     - none

The maximum delay runs from the launching flop to the first flop of the
receiving domain, clock latency excluded, and the interface specification
gives the reason for each bound (Clock domain crossings, Crossing path
delays). The engine-reset flag is set from a port, whose timing belongs to the
chip.

The TAP's logic is reset by ``trst_n`` directly. A release synchronizer there
would make the controller ignore the first TCK edges after the release, which
IEEE Std 1149.1 does not allow. The release is safe because TMS is held high,
so every flop's next state equals its reset state at the first edge.

Reset-safe register access
--------------------------

Each requester presents one access at a time as a request level with a
payload from holding flops. The holding flops have no reset and load only in
the cycle the request rises, so the engine never serves an old request with a
new or cleared payload. The engine's responder synchronizes the request with
flops that reset high and executes only after it has seen the request low
(the armed state, reported back to the requester). Its read-data and error
registers have no reset and change only when a request is served, so a
response that is being taken stays stable while a reset lands.

No engine flop is cleared by ``presetn``, ``trst_n`` or Test-Logic-Reset. A
master's reset reaches the engine only as a flush request, a level that the
requester raises during and after its own reset. The request sets a flush
flag in the engine asynchronously, and that flag is the flush acknowledge. It
is the one engine flop that a master's reset reaches, and the responder reads
it only through a synchronizer. While the responder sees it set, it clears its
request, acknowledge and armed state. The requester drops the flush request
once it sees the flag set, and the responder clears the flag after its own
state. The engine reset leaves the flag as it is, and a reset of the
requester sets it through the flush request, which is what defines it at
power-up. Because the request itself sets the flag, a clear flag seen by the
requester after raising the request always follows a flush that began after
it, even when an earlier flush request was cut short by a reset. For the
synchronizer's depth after each clear the responder decides nothing on the
flag, and it arms again once it sees the flag clear and the access request
low. The requester synchronizes the flag together with the armed state, and
the responder clears armed first. The requester reads armed only from the
cycle after it has seen the flush closed, which covers the one cycle by which
the two bits can arrive apart, so a closed flush is never taken with an armed
state from before it. Until the flush has closed the requester trusts neither
acknowledge nor armed. A write is therefore applied to every bit of
its register in one ``bist_clk`` cycle or not at all, and a request dropped by
the master's reset was executed once before the flush or never.

On the requester side only the engine-reset flag takes ``bist_rst_n``. It is
set asynchronously however short the pulse, read through a synchronizer, and
cleared once the request and the acknowledge are low. The requester then runs
a flush, which confirms that the engine is out of reset, so a second pulse
during the recovery sets the flag again and is never lost. An access that the
engine had not served when the reset landed, within one requester clock of
the take, is issued again after the flush. The engine keeps a serve toggle,
cleared by the flush and not by the reset, so an access it had served is
never executed a second time and ends with an error instead.

A requester that times out holds its request until the engine answers or
resets. With ``bist_clk`` stopped, the responder never arms, and an APB
access ends with its time-out.

Clock controller
----------------

Each ``dom_clk`` is the OR of a gated ``func_clk`` and a gated ``bist_clk``.
Mode changes are break before make in both directions. The fast side shuts its
gate before it acknowledges test mode, and reopens it only after the slow side
reports that its gate has been shut for a full ``bist_clk`` cycle, whatever the
ratio of the two clocks. At reset the fast gate's enable flop is already in its
functional value, so an engine reset in functional mode moves nothing.

A capture is a four-phase handshake per domain. The fast side counts exactly N
``func_clk`` cycles with its gate open, then raises done. The sequencer waits
for done to fall before it raises the domain's next request, and holds BUSY
until every handshake has closed, so the slow gate of a domain never opens
while its fast gate may still pulse.

The slow side holds a launched request until it has seen done, even when the
engine drops its request after a fault, and keeps the slow gate shut
meanwhile. The held request is dropped only once the fast side has
acknowledged functional mode, and the fast side acknowledges test mode again
only while it sees no request, so a request left from an earlier test mode is
never served. The test-mode and capture handshakes have separate watchdogs,
each restarted by its own edge, and a capture fault holds the domain's test
acknowledge low until the handshake closes or functional mode is acknowledged.

The slow side keeps its own copy of the domain's pulse count. The copy
follows PULSE_CFG while no request is launched, is frozen at the edge that
launches one and stays frozen while the launch is held, and the fast side
loads its pulse counter from the copy alone. A PULSE_CFG write that is
accepted after a capture fault has released BUSY therefore does not change
the pulses of a request that is still held, and the fast side does not sample
the register while it can change.

One 6-bit prescaler, ``clb_watchdog_prescaler``, reset with the engine, sends every clock
controller a ``watchdog_tick`` pulse once every 64 ``bist_clk`` cycles. Each
watchdog is a 4-bit count of these ticks, loaded with the tick of its start
cycle, and reports on the sixteenth tick. The prescaler's phase is free with
respect to the handshakes, so the report falls between 960 and 1023 cycles
after the start.

Boundary register pin controls
------------------------------

The TAP loads the pin controls with the instruction on the falling edge of
``tck`` in Update-IR and clears them in Test-Logic-Reset: isolate (EXTEST
class, CLAMP, HIGHZ), drive (EXTEST class, CLAMP) and AC mode. Each pin
multiplexer takes one of these flops as its select, and the LBIST safe state,
one flop in the register file, gates the functional values. While the pins are
functional, drive is loaded ahead of isolate at every falling edge, and it
holds its value when the pins return to functional mode, so isolate and drive
never change at the same edge and ``pad_oe`` never passes through a wrong
value. The receiver strobe is a rising-edge flop that marks Update-DR and
Update-IR, ANDed with the AC mode flop. The two change on opposite edges, so
the AND does not glitch.
