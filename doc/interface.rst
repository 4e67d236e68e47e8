Clayton-LBIST interface specification
=====================================

Clayton-LBIST is a logic BIST and scan-compression subsystem. A 64-bit ring
generator feeds the core's scan chains through a low-toggle hold register and a
phase shifter, and an XOR compactor observes the chains. In LBIST mode the ring
generator runs free from a seed and the compactor feeds a MISR, whose final
value is compared with an expected signature. In compressed-scan mode the tester
injects channel data into the same ring generator and observes the compactor on
``scan_out``. Per-domain clock controllers deliver shift clocks and at-speed
capture pulses. An IEEE 1149.1 TAP and an APB4 port both reach one register
file, and a boundary register with IEEE 1149.6 AC cells covers the SerDes lanes.

This document states everything that is visible at the ports and registers. The
reference model and the tests are written from it. Where two requests can meet
on one register or resource, the outcome is given here, or the order is stated
to be free.

Builds
------

``clb_top`` is parameterized. Two build tops fix its parameters and have the
same ports.

.. list-table::
   :header-rows: 1

   * - Parameter
     - ``clb_large``
     - ``clb_small``
   * - ``NUM_CHAINS``
     - 512
     - 128
   * - ``NUM_CHANNELS``
     - 8
     - 4
   * - ``NUM_DOMAINS``
     - 8
     - 4
   * - ``NUM_LANES``
     - 16
     - 8
   * - ``NUM_IO``
     - 32
     - 16
   * - ``IDCODE``
     - ``32'h1C1B_0001``
     - ``32'h1C1B_1001``

The manufacturer field of ``IDCODE`` (bits 11:1) is zero and must be set by the
integrator. Chain ``c`` belongs to clock domain ``c mod NUM_DOMAINS``, to hold
group ``c / (NUM_CHAINS/4)`` and to compactor channel ``c mod NUM_CHANNELS``.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Target frequency
   * - TAP
     - ``tck``
     - ``trst_n``
     - 50 MHz
   * - APB
     - ``pclk``
     - ``presetn``
     - 250 MHz
   * - Engine
     - ``bist_clk``
     - ``bist_rst_n``
     - 400 MHz
   * - Functional domain ``d``
     - ``func_clk[d]``
     - ``bist_rst_n``, synchronized to ``func_clk[d]``
     - 1.0 GHz

All resets are active low and asserted asynchronously. ``presetn`` and
``bist_rst_n`` are released through two-flop reset synchronizers, so the logic
behind them leaves reset on the second rising clock edge after the release.
``trst_n`` resets the TAP controller directly, without a release synchronizer.
The host must hold TMS high while it releases ``trst_n``, which keeps the
controller in Test-Logic-Reset at every following edge, so the first rising
edge of ``tck`` after the release is already acted on.

``bist_clk`` is the shift clock. The frequencies of the clocks are otherwise
unrelated, and any of them may stop.

Each ``dom_clk[d]`` output carries ``func_clk[d]`` or ``bist_clk`` through one
clock gate and the clock OR cell of its domain (see `Clock controllers`_). The
insertion delay from either source to ``dom_clk[d]`` stays within the budget
below in every domain, for rising and falling edges, at both the WC (slow) and
the BC (fast) corner of the ASAP7 libraries. The delays are measured in the
routed block with no load on the ``dom_clk`` pins and ideal transitions at
``func_clk`` and ``bist_clk``. The minimum is reached at BC and the maximum at
WC, and the chip-level clock tree must be balanced against this range. Two
``dom_clk`` outputs driven from the same source are therefore skewed by at most
the width of the range.

.. list-table::
   :header-rows: 1

   * - Insertion delay
     - Minimum (ps)
     - Maximum (ps)
   * - ``func_clk[d]`` to ``dom_clk[d]``
     - 25
     - 200
   * - ``bist_clk`` to ``dom_clk[d]``
     - 50
     - 400

Ports
-----

Every output listed with a reset value takes it asynchronously while the
named reset is asserted. Outputs of the boundary register follow the pin table
in `Boundary scan`_.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Clock
     - Reset value
     - Function
   * - ``tck``
     - in
     - 1
     - 
     - 
     - Test clock
   * - ``trst_n``
     - in
     - 1
     - async
     - 
     - Test reset
   * - ``tms``
     - in
     - 1
     - ``tck`` rise
     - 
     - Test mode select
   * - ``tdi``
     - in
     - 1
     - ``tck`` rise
     - 
     - Test data in
   * - ``tdo``
     - out
     - 1
     - ``tck`` fall
     - 0 (``trst_n``)
     - Test data out, changes on the falling edge
   * - ``tdo_oe``
     - out
     - 1
     - ``tck`` fall
     - 0 (``trst_n``)
     - High in Shift-IR and Shift-DR
   * - ``pclk``
     - in
     - 1
     - 
     - 
     - APB clock
   * - ``presetn``
     - in
     - 1
     - async
     - 
     - APB reset
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - ``pclk``
     - 
     - APB4 control
   * - ``paddr``
     - in
     - 12
     - ``pclk``
     - 
     - Byte address, bits 1:0 ignored
   * - ``pwdata``
     - in
     - 32
     - ``pclk``
     - 
     - Write data
   * - ``pstrb``
     - in
     - 4
     - ``pclk``
     - 
     - Write byte strobes
   * - ``pprot``
     - in
     - 3
     - ``pclk``
     - 
     - Ignored
   * - ``prdata``
     - out
     - 32
     - ``pclk``
     - 0 (``presetn``)
     - Read data, 0 except while PREADY is high on a read without error
   * - ``pready``
     - out
     - 1
     - ``pclk``
     - 0 (``presetn``)
     - Transfer complete
   * - ``pslverr``
     - out
     - 1
     - ``pclk``
     - 0 (``presetn``)
     - Transfer error, only while PREADY is high
   * - ``irq``
     - out
     - 1
     - ``pclk``
     - 0 (``presetn``)
     - STATUS.DONE and IRQ_ENABLE.DONE, synchronized to ``pclk``, following
       them within one ``bist_clk`` period plus four ``pclk`` periods
   * - ``bist_clk``
     - in
     - 1
     - 
     - 
     - Engine and shift clock
   * - ``bist_rst_n``
     - in
     - 1
     - async
     - 
     - Engine reset
   * - ``bist_done``
     - out
     - 1
     - ``bist_clk``
     - 0 (``bist_rst_n``)
     - Copy of STATUS.DONE
   * - ``bist_pass``
     - out
     - 1
     - ``bist_clk``
     - 0 (``bist_rst_n``)
     - Copy of STATUS.PASS
   * - ``scan_en``
     - in
     - 1
     - ``bist_clk``
     - 
     - Tester load enable, registered once
   * - ``scan_in``
     - in
     - ``NUM_CHANNELS``
     - ``bist_clk``
     - 
     - Tester channel data, registered once
   * - ``scan_out``
     - out
     - ``NUM_CHANNELS``
     - ``bist_clk``
     - 0 (``bist_rst_n``)
     - Compacted unload in compressed-scan mode, 0 otherwise
   * - ``chain_in``
     - out
     - ``NUM_CHAINS``
     - ``bist_clk`` rise
     - phase shifter of a zero hold register (0)
     - Scan chain inputs
   * - ``chain_out``
     - in
     - ``NUM_CHAINS``
     - ``bist_clk`` rise
     - 
     - Scan chain outputs, sampled on shift cycles
   * - ``cut_scan_en``
     - out
     - 1
     - ``bist_clk``
     - 0 (``bist_rst_n``)
     - Scan enable of the core
   * - ``cut_test_mode``
     - out
     - 1
     - ``bist_clk``
     - 0 (``bist_rst_n``)
     - CTRL.TEST_MODE, one ``bist_clk`` cycle later
   * - ``func_clk``
     - in
     - ``NUM_DOMAINS``
     - 
     - 
     - Functional clock of each domain
   * - ``dom_clk``
     - out
     - ``NUM_DOMAINS``
     - 
     - follows ``func_clk``
     - Clock of each core domain
   * - ``lane_tx_test_en``, ``lane_tx_test_data``
     - out
     - ``NUM_LANES``
     - ``tck``
     - 0 (``trst_n``)
     - AC driver test enable and data per lane
   * - ``lane_tx_hiz``
     - out
     - 1
     - ``tck``
     - see pin table
     - All lane transmitters high impedance
   * - ``lane_rx_test_p``, ``lane_rx_test_n``
     - in
     - ``NUM_LANES``
     - async
     - 
     - Test receiver outputs of each RX leg
   * - ``lane_ac_mode``
     - out
     - 1
     - ``tck``
     - 0 (``trst_n``)
     - Test receivers in AC mode
   * - ``lane_rx_init``
     - out
     - 1
     - ``tck``
     - 0 (``trst_n``)
     - Test receiver initialization strobe
   * - ``core_out``, ``core_oe``
     - in
     - ``NUM_IO``
     - 
     - 
     - Core's pin drive and enable
   * - ``core_in``
     - out
     - ``NUM_IO``
     - 
     - see pin table
     - Pin value to the core
   * - ``pad_out``, ``pad_oe``
     - out
     - ``NUM_IO``
     - 
     - see pin table
     - Pad drive and enable
   * - ``pad_in``
     - in
     - ``NUM_IO``
     - 
     - 
     - Pad receiver

Register map
------------

Registers are 32 bits wide and reached from both masters at the same word
address. The APB byte address is four times the word address. Reserved bits
read 0 and ignore writes. Bits of a field that belong to a domain or chain the
build does not have read 0 and ignore writes. Reads have no side effects.

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Name
     - Access
     - Reset
     - Locked while busy
   * - 0x000
     - ID
     - RO
     - build
     - 
   * - 0x004
     - ID_CHAINS
     - RO
     - build
     - 
   * - 0x008
     - COMMAND
     - WO, reads 0
     - 0
     - no
   * - 0x00C
     - CTRL
     - RW
     - 0
     - yes
   * - 0x010
     - IRQ_ENABLE
     - RW
     - 0
     - no
   * - 0x014
     - STATUS
     - RO and W1C
     - 0
     - no
   * - 0x018
     - CHAIN_CFG
     - RW
     - 0
     - yes
   * - 0x01C
     - PATTERN_COUNT
     - RW
     - 0
     - yes
   * - 0x020
     - CAPTURE_CFG
     - RW
     - 0
     - yes
   * - 0x024
     - PULSE_CFG
     - RW
     - 0
     - yes
   * - 0x028
     - TOGGLE_CFG
     - RW
     - 0
     - yes
   * - 0x030, 0x034
     - SEED_LO, SEED_HI
     - RW
     - 0
     - yes
   * - 0x038, 0x03C
     - EXPECT_LO, EXPECT_HI
     - RW
     - 0
     - yes
   * - 0x040, 0x044
     - SIGNATURE_LO, SIGNATURE_HI
     - RO
     - 0
     - 
   * - 0x048
     - PATTERN_INDEX
     - RO
     - 0
     - 
   * - 0x04C
     - RUN_CYCLES
     - RO
     - 0
     - 
   * - 0x100 + 4w
     - MASK[w], w = 0 to ``NUM_CHAINS``/32 - 1
     - RW
     - 0
     - yes

Every other address is unmapped. The fields are:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ID
     - 7:0
     - NUM_CHANNELS
     - 
   * - ID
     - 15:8
     - NUM_DOMAINS
     - 
   * - ID
     - 23:16
     - NUM_LANES
     - 
   * - ID
     - 31:24
     - NUM_IO
     - 
   * - ID_CHAINS
     - 15:0
     - NUM_CHAINS
     - 
   * - ID_CHAINS
     - 31:16
     - MAX_CHAIN_LENGTH
     - 4096
   * - COMMAND
     - 0
     - START
     - Write 1 to start a run
   * - COMMAND
     - 1
     - STOP
     - Write 1 to end the run
   * - CTRL
     - 0
     - MODE
     - 0 LBIST, 1 compressed scan
   * - CTRL
     - 1
     - TEST_MODE
     - 1 hands the domain clocks to the engine
   * - IRQ_ENABLE
     - 0
     - DONE
     - Enables ``irq`` for STATUS.DONE
   * - STATUS
     - 0
     - BUSY
     - RO, a run is in progress
   * - STATUS
     - 1
     - DONE
     - W1C, an LBIST run has ended with a result
   * - STATUS
     - 2
     - PASS
     - RO, the last result was a match
   * - STATUS
     - 3
     - FAIL
     - RO, the last result was a mismatch or a capture timeout
   * - STATUS
     - 4
     - TEST_ACTIVE
     - RO, test mode is set and every domain has acknowledged it
   * - STATUS
     - 8
     - CONFIG_ERROR
     - W1C, a START was refused for its configuration
   * - STATUS
     - 9
     - CLOCK_ERROR
     - W1C, a domain missed a clock handshake
   * - STATUS
     - 10
     - CAPTURE_TIMEOUT
     - W1C, a capture window closed before its handshakes
   * - STATUS
     - 11
     - CAPTURE_OVERRUN
     - W1C, ``scan_en`` rose during a compressed-scan capture sequence (never
       set in LBIST mode)
   * - STATUS
     - 23:16
     - DOMAIN_FAULT
     - W1C per bit, set for every domain that a CLOCK_ERROR event reports
   * - CHAIN_CFG
     - 12:0
     - CHAIN_LENGTH
     - L, shift cycles per load in LBIST, 1 to 4096
   * - CHAIN_CFG
     - 20:16
     - SE_SETTLE
     - Cycles for ``cut_scan_en`` to settle, 0 to 31
   * - CHAIN_CFG
     - 31:24
     - INIT_CYCLES
     - Compressed-scan init cycles per load
   * - PATTERN_COUNT
     - 23:0
     - PATTERN_COUNT
     - P, patterns per LBIST run
   * - CAPTURE_CFG
     - 11:0
     - WINDOW
     - CAPTURE_WINDOW, cycles per capture window
   * - CAPTURE_CFG
     - 12
     - MODE
     - 0 SEQUENTIAL, 1 ROTATE
   * - CAPTURE_CFG
     - 23:16
     - DOMAIN_ENABLE
     - 1 per domain that captures
   * - PULSE_CFG
     - 2d+1:2d
     - PULSES[d]
     - At-speed pulses of domain ``d`` per capture, minus one
   * - TOGGLE_CFG
     - 0
     - ENABLE
     - Low-toggle on
   * - TOGGLE_CFG
     - 6:4
     - WEIGHT
     - k, update probability 2^-k, 0 to 4
   * - TOGGLE_CFG
     - 31:16
     - SEED
     - Toggle-control LFSR seed
   * - SEED_LO, SEED_HI
     - 31:0
     - SEED
     - Ring generator seed, bits 31:0 and 63:32
   * - EXPECT_LO, EXPECT_HI
     - 31:0
     - EXPECT
     - Expected signature, bits 31:0 and 63:32
   * - SIGNATURE_LO, SIGNATURE_HI
     - 31:0
     - SIGNATURE
     - MISR contents, bits 31:0 and 63:32
   * - PATTERN_INDEX
     - 23:0
     - PATTERN_INDEX
     - Capture windows ended since START, modulo 2^24
   * - RUN_CYCLES
     - 31:0
     - RUN_CYCLES
     - Cycles since START was served, modulo 2^32, frozen when BUSY drops
   * - MASK[w]
     - b
     - MASK
     - 1 masks chain 32w + b

Write rules
~~~~~~~~~~~

A write changes only the bytes whose strobe is set. Writes from the TAP have
every strobe set. A write that is refused changes nothing and ends with an
error response: PSLVERR on the APB, status ERROR on the TAP. These writes are
refused:

* a write to ID, ID_CHAINS, SIGNATURE, PATTERN_INDEX or RUN_CYCLES,
* a write to a register locked while busy, while STATUS.BUSY is set, whatever
  its strobes,
* a write to COMMAND with START set and STOP clear while STATUS.BUSY is set
  (this does not set STATUS.CONFIG_ERROR, whatever the configuration),
* a write to COMMAND with START set and STOP clear whose configuration is
  invalid (this also sets STATUS.CONFIG_ERROR),
* a write to CTRL with byte 0 strobed while a change of TEST_MODE is open (see
  `CTRL and test mode`_).

START and STOP are in byte 0 of COMMAND, so a COMMAND write with PSTRB[0] clear
starts and stops nothing and is not refused.

Every access to an unmapped address ends with an error response and reads 0.
Writes to STATUS clear each W1C bit written with 1 and ignore the read-only
bits. IRQ_ENABLE and STATUS can be written at any time.

COMMAND
~~~~~~~

START and STOP are write-1 pulses. Both are registered once in the register
file, so the sequencer acts on them in the cycle after the cycle in which the
write is served. A write with STOP set performs STOP and ignores START. STOP is
always accepted. STOP with no run in progress has no effect.

START is accepted when STATUS.BUSY is clear and the configuration is valid. In
the cycle it is served it clears STATUS.DONE, PASS and FAIL. From the next
cycle BUSY reads 1, PATTERN_INDEX reads 0 and RUN_CYCLES counts from 1, so a
second START served in that cycle is refused as busy and a configuration write
in that cycle is refused as locked. A STOP served in the cycle after an
accepted START ends that run. The configuration is valid when all of these
hold in the cycle START is served:

* CTRL.TEST_MODE is set and STATUS.TEST_ACTIVE is set,
* TOGGLE_CFG.WEIGHT is at most 4,
* TOGGLE_CFG.SEED is not 0, if TOGGLE_CFG.ENABLE is set and WEIGHT is not 0,
* in LBIST mode, CHAIN_LENGTH is 1 to 4096, PATTERN_COUNT is not 0 and SEED is
  not 0,
* in compressed-scan mode, INIT_CYCLES is at least the mask code's cycle count
  (2 in ``clb_large``, 3 in ``clb_small``, see `Mask code`_).

CTRL and test mode
~~~~~~~~~~~~~~~~~~

CTRL.TEST_MODE hands the domain clocks to the engine. STATUS.TEST_ACTIVE is set
from the cycle after every domain has acknowledged TEST_MODE = 1 with its fast
gate shut, and reads 0 from the cycle after a write that clears TEST_MODE, even
while the domains are still switching back. A domain with a DOMAIN_FAULT from a
capture handshake holds TEST_ACTIVE clear until that handshake has closed, or
until test mode has been left and acknowledged and then entered again.
``cut_scan_en`` is high only while TEST_ACTIVE is set.

A change of TEST_MODE is open from the cycle after the write that changed it
until every domain has acknowledged the new value or has reported CLOCK_ERROR
for it. While it is open, a write to CTRL with byte 0 strobed is refused with
an error response and changes neither MODE nor TEST_MODE. It does not set
CONFIG_ERROR. A write that leaves TEST_MODE unchanged opens no change. A quick
1, 0, 1 sequence therefore has its middle write refused until the domains have
acknowledged the first, so no acknowledge of an older change can be taken for a
newer one. CTRL is also locked while busy, so TEST_MODE never changes during a
run.

Requests that meet
~~~~~~~~~~~~~~~~~~

The engine serves at most one access per ``bist_clk`` cycle. Each access reads
the register values of the cycle it is served in and its write takes effect at
the end of that cycle.

* When a TAP access and an APB access are both presented in one engine cycle,
  the TAP access is served in that cycle and the APB access in the next. Two
  writes to one register therefore leave the APB's value, and a read from one
  master served after a write from the other sees the write.
* START from both masters in one cycle: the TAP's START is served first. If it
  is accepted, the APB's START, served in the next cycle, is refused because
  BUSY is set.
* START from one master and STOP from the other in one cycle, in either order
  of service: a START served one cycle before the STOP ends at the end of
  cycle 2 without a result. A STOP served before the START has no effect on it.
* TEST_MODE = 0 and START in one cycle or in consecutive cycles. If the CTRL
  write is served first, START is refused with CONFIG_ERROR because TEST_MODE
  is clear in its cycle. If START is served first and accepted, the CTRL write
  is refused because BUSY is set. In neither case does a shift happen with
  TEST_MODE clear.
* A W1C write and the hardware setting the same status bit in one cycle: the
  bit stays set.
* STOP and the end of a run: an LBIST run whose compare cycle is the cycle
  after the one in which STOP is served ends with its result, and the STOP has
  no effect. STOP served after a capture timeout, while the run waits for its
  handshakes to close, changes nothing, and the run still ends with DONE and
  FAIL.
* STOP served in the second to last cycle of a capture window: the STOP wins,
  that window is not counted in PATTERN_INDEX and no CAPTURE_TIMEOUT is set.
* START served in the last cycle in which BUSY reads 1: START is refused.
* Which of two accesses presented in different engine cycles is served first
  follows their arrival in the engine, which depends on the synchronizer delay.
  Software that needs an order between the masters must wait for the first
  access to complete.

APB4 port
---------

Each transfer starts with its setup phase (PSEL high, PENABLE low) and is
forwarded to the engine. PREADY stays low in the access phase until the engine
responds, then is high for one cycle with PRDATA and PSLVERR. PPROT is ignored.
PSTRB is used on writes and ignored on reads.

The transfer ends with PSLVERR for every refused write, for an unmapped
address, when the engine has not responded within 256 ``pclk`` cycles, and when
an engine reset ends it as `Resets in mid-access`_ sets out. Counting the first
cycle with PSEL high as cycle 1, PREADY is high no later than cycle 256, also
when the transfer has waited for the engine to leave reset. A stopped
``bist_clk`` therefore never stalls the bus.

With ``pclk`` at 250 MHz and ``bist_clk`` at 400 MHz, an isolated access has
PREADY high no later than cycle 10, and each of a stream of back-to-back
accesses no later than cycle 14 of its own transfer. These bounds hold for every
synchronizer latency of `Clock domain crossings`_ once the flush that follows a
reset has closed. The first transfer after a reset has its own bound, given in
`First access after a reset`_.

A write that timed out may still be applied once by the engine. It is never
applied twice. A transfer that follows a timed-out transfer waits until the
engine has answered or reset, so it never takes the late response of the
previous one.

TAP
---

The TAP controller is the 16-state controller of IEEE Std 1149.1, clause 6,
clocked on the rising edge of ``tck``. TDO changes on the falling edge and
``tdo_oe`` is high from the falling edge that enters Shift-IR or Shift-DR to the
falling edge that leaves it. Test-Logic-Reset selects IDCODE.

The instruction register is 5 bits and captures ``00001``. Opcodes that are not
listed select BYPASS.

.. list-table::
   :header-rows: 1

   * - Instruction
     - Opcode
     - Data register
   * - EXTEST
     - 00000
     - boundary register
   * - IDCODE
     - 00001
     - IDCODE (32 bits)
   * - SAMPLE
     - 00010
     - boundary register
   * - PRELOAD
     - 00011
     - boundary register
   * - CLAMP
     - 00100
     - BYPASS
   * - HIGHZ
     - 00101
     - BYPASS
   * - EXTEST_PULSE
     - 00110
     - boundary register
   * - EXTEST_TRAIN
     - 00111
     - boundary register
   * - REG_ACCESS
     - 10000
     - register access (43 bits)
   * - BYPASS
     - 11111
     - BYPASS (1 bit, captures 0)

Register access data register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register access DR is 43 bits, shifted least significant bit first.

.. list-table::
   :header-rows: 1

   * - Bits
     - Shifted in
     - Captured in Capture-DR
   * - 31:0
     - Write data
     - Read data of the last completed access (0 after a write or an error)
   * - 33:32
     - Word address bits 1:0
     - STATUS code
   * - 41:34
     - Word address bits 9:2
     - 0
   * - 42
     - 1 write, 0 read
     - 0

The status codes are 0 OK, 1 PENDING (the last access started has not
completed), 2 ERROR (the last access ended with an error response or was ended
by an engine reset) and 3 IGNORED (an Update-DR came while an access was
pending and was dropped). IGNORED stays until the next Update-DR that starts an
access, and is reported ahead of PENDING.
Test-Logic-Reset clears the status to OK and the read data to 0. ``tdo`` is 0
outside Shift-IR and Shift-DR.

Update-DR starts an access with the shifted fields when no access is pending.
The access has completed when at least 4 ``tck`` periods plus 6 ``bist_clk``
periods have passed after the later of the rising edge of ``tck`` that leaves
Update-DR and the end of the previous access's four-phase handshake. That end
comes no later than 4 ``tck`` periods plus 5 ``bist_clk`` periods after the
previous access completed. At 50 MHz TCK and 400 MHz ``bist_clk`` the scan that
starts an access outlasts the previous handshake, so a host that spends 4 TCK
cycles in Run-Test/Idle between Update-DR and Capture-DR finds the access
completed. This holds once the flush that follows a reset has closed, and the
first access after a reset has the bound of `First access after a reset`_. A
stopped ``bist_clk`` leaves the access PENDING until the engine is reset, and
the engine reset then ends it with ERROR.

Test-Logic-Reset, entered by TMS or by ``trst_n``, drops a pending access with
the outcome that `Resets in mid-access`_ gives, and the next access waits for
the flush.

Clock domain crossings
----------------------

Each master reaches the engine through a requester on its own clock and a
responder in the engine. The requester presents each access as a four-phase
level handshake. The write bit, address, data and strobes come from holding
flops that no reset clears and that load only in the cycle the request rises,
so they are stable while the request is high and after a reset of the
requester until its flush has been acknowledged. Every data synchronizer is two
flops, and each of its bits can take one cycle more. Two bits of one
synchronizer can therefore be seen up to one cycle out of step, in either
order. The simulation model draws the third cycle at random for each bit when
the plusarg ``+clb_sync_random`` is given.

The responder serves a request when it is armed, that is when it has seen the
request low since its last flush. It serves it once, answers with an
acknowledge, and drops the acknowledge when the request falls. The requester
issues a request only when the acknowledge is low, the engine is armed and its
flush has closed. The response register (error and read data) has no reset and
changes only when a request is served, so a response stays stable from its
acknowledge until the next request of the same master. Each master has its own
responder and response register.

Reset reach
~~~~~~~~~~~

A reset clears asynchronously only the flops of its own domain. It reaches the
other domains through one flop each, which is read through a synchronizer.

.. list-table::
   :header-rows: 1

   * - Reset
     - Flops it clears or sets
     - Seen by the engine or the requesters as
   * - ``presetn``
     - the APB port and its requester, through the port's reset synchronizer,
       and the APB flush flag in the engine (set, through the flush request)
     - the APB flush flag, read through a synchronizer
   * - ``trst_n`` and Test-Logic-Reset
     - the TAP controller, instruction and data registers and the TAP
       requester, and the TAP flush flag in the engine (set, through the
       flush request)
     - the TAP flush flag, read through a synchronizer
   * - ``bist_rst_n``
     - every engine flop except the two flush flags, through the engine reset
       synchronizer, and the engine-reset flag of each requester (set)
     - the engine-reset flag, read through a synchronizer

``presetn``, ``trst_n`` and Test-Logic-Reset clear no engine flop and set only
their own flush flag, which nothing but its synchronizer reads, so a write is
applied to every bit of its register in one ``bist_clk`` cycle or not at all.
The engine-reset flag is the only requester flop that ``bist_rst_n`` reaches.

Flush
~~~~~

A requester runs a flush after its own reset and after it has seen the
engine-reset flag, and issues nothing before the flush has closed:

#. The requester raises its flush request. A reset of the requester raises it
   asynchronously and holds it while the reset lasts.
#. The flush request sets a flush flag in the engine asynchronously, so even a
   request cut short by a reset of the requester is never missed. The flag is
   the flush acknowledge. While the responder sees the flag set through its
   synchronizer, it clears its acknowledge and armed state and ignores the
   access request.
#. The requester drops the flush request once it sees the flag set. The
   responder clears the flag after it has cleared its own state.
   ``bist_rst_n`` leaves the flag as it is, so a flush asked for while the
   engine is in reset is carried out after it.
#. The flush has closed when the requester sees the flag clear. Because the
   request itself sets the flag, a clear flag seen after the request always
   follows a flush that began after it.
#. The responder arms again once it sees the flag clear and the access request
   low. For three ``bist_clk`` cycles after it has cleared the flag it neither
   arms nor clears the flag again, because its synchronizer can still show
   the flag from before the clear.

The requester synchronizes the flag and the armed state in one synchronizer,
and the responder clears its armed state one ``bist_clk`` cycle or more before
it clears the flag. The requester reads armed only from the cycle after the one
in which it first sees the flag clear, so an armed state from before the flush
is never used, even where the two bits reach the requester one of its cycles
apart.

After an engine reset the responder's request synchronizer reads high and the
responder stays unarmed until a flush has run, so no request issued before the
requester saw the flag is served after the reset. The engine-reset flag is set
by ``bist_rst_n`` however short the pulse. The requester clears it once its
request and the acknowledge are low, waits until the flag reads clear, and then
raises its flush request. A ``bist_rst_n`` pulse after that sets the flag again
and gives a second flush.

Resets in mid-access
~~~~~~~~~~~~~~~~~~~~

An access is taken at the rising clock edge of its master that ends the APB
setup phase or leaves Update-DR. The table gives the outcome of a reset that
meets it. Every outcome applies a write to all bits of its register in one
``bist_clk`` cycle or not at all, and never applies it twice.

.. list-table::
   :header-rows: 1
   :widths: 20 35 45

   * - Reset
     - When it is asserted
     - Outcome
   * - ``presetn``
     - during a transfer
     - The transfer is lost with the port. A write was applied once before the
       flush closed, or never.
   * - ``trst_n`` or Test-Logic-Reset
     - while an access is PENDING
     - The access is dropped and the status reads OK. A write was applied once
       before the flush closed, or never.
   * - ``bist_rst_n``
     - before the take, so that the access waits for the engine to leave reset
       and for its flush
     - The access waits and completes normally, executed once after the reset.
       An APB transfer still waiting at cycle 256 ends with PSLVERR and is
       never executed.
   * - ``bist_rst_n``
     - after the take and before the next rising edge of its master's clock
     - Either outcome of the row before or of the row after. The access
       completes normally only if the engine had not served it before the
       reset, and is then executed after the reset within the bound of
       `First access after a reset`_.
   * - ``bist_rst_n``
     - later, before the engine's acknowledge has reached the requester, also
       while the access still waits for the flush of an earlier reset
     - The access ends with an error (PSLVERR, or status ERROR with read data
       0). A write was applied once before the reset, or never.
   * - ``bist_rst_n``
     - after the acknowledge has reached the requester, which for the APB is
       within the last three ``pclk`` cycles before PREADY
     - The access completes normally with the response given before the
       reset. A write is then undone by the reset.

A read that completes normally returns the value its register held in the
cycle it was served, so a read served after an engine reset returns the reset
value. The other master's accesses are not affected by a flush. Whether a write
dropped by a requester reset was applied before or after an access of the other
master served in the same few cycles is free.

A requester that gives up on an access (APB timeout) keeps its request, address
and data until the engine acknowledges or the engine-reset flag is seen,
discards that response and completes the return to zero before the next
access.

First access after a reset
~~~~~~~~~~~~~~~~~~~~~~~~~~

The first access after a reset waits for the flush, and after ``bist_rst_n``
also for the flag to clear. It then completes without error, unless a later
reset or the APB time-out ends it. The bounds below hold for every
synchronizer latency, with A the period of the master's clock and B the
``bist_clk`` period. The APB transfer starts in the first ``pclk`` cycle after
``presetn`` or ``bist_rst_n`` rises. The TAP access is taken at any rising edge
of ``tck`` after ``bist_rst_n`` rises, or after ``trst_n`` or Test-Logic-Reset
at any rising edge from the fifth after leaving Test-Logic-Reset on.

.. list-table::
   :header-rows: 1

   * - Reset
     - Request issued no later than
     - APB at 250 MHz ``pclk`` and 400 MHz ``bist_clk``
     - TAP access completed after the rising edge of ``tck`` that leaves
       Update-DR
   * - ``presetn``
     - 11 A + 9 B after ``presetn`` rises
     - PREADY by cycle 21
     - not affected
   * - ``trst_n`` or Test-Logic-Reset
     - 10 A + 9 B after the rising edge of ``tck`` that leaves
       Test-Logic-Reset
     - not affected
     - 9 ``tck`` plus 15 ``bist_clk`` periods
   * - ``bist_rst_n``
     - 19 A + 10 B after ``bist_rst_n`` rises, counting A from the first
       rising edge of the master's clock after that if the clock was stopped
     - PREADY by cycle 31
     - 22 ``tck`` plus 16 ``bist_clk`` periods

At 50 MHz TCK and 400 MHz ``bist_clk`` a host that spends 11 TCK cycles in
Run-Test/Idle after the first Update-DR after Test-Logic-Reset, or 24 after
``bist_rst_n``, finds the access completed.

Crossing path delays
~~~~~~~~~~~~~~~~~~~~

Every path from a flop of one clock domain to the first flop of another has a
maximum delay, counted from the clock pin of the launching flop to the data,
set or clear pin at the end, with the latency of both clocks left out. A path
that ends at an output port counts the port's output delay as well. The
bounds hold at both the WC and the BC corner and take the target periods of
`Clocks and resets`_. No minimum delay is given, because no edge of one clock
is tied to an edge of another.

.. list-table::
   :header-rows: 1
   :widths: 30 12 58

   * - Crossing
     - Bound (ps)
     - Argument
   * - Access request, requester to the responder's request synchronizer
     - 1,250
     - A level that reaches the first flop of a synchronizer within one period
       of its clock, less the setup time, is seen at the second or third edge
       after it changes. That is the latency of the simulation model, on which
       the bounds of `First access after a reset`_ rest. Half a ``bist_clk``
       period leaves the other half as margin.
   * - Payload (write bit, address, data, strobes), payload register to every
       engine flop that decodes, checks or stores it
     - 2,500
     - The payload is loaded at the edge that raises the request, and the
       engine first uses it at the ``bist_clk`` edge after the output of the
       request synchronizer rises. That edge comes two ``bist_clk`` periods
       (5,000 ps) or more after the request reaches the synchronizer, so the
       payload settles with one period to spare.
   * - Flush request, to the set of the engine's flush flag and through the
       flag to the responder's flush synchronizer
     - 1,250
     - The set acts asynchronously and the flag is read only through
       synchronizers, so no order depends on this delay. Its release and the
       path on to the synchronizer are bounded as a synchronizer input.
   * - Acknowledge and serve toggle, responder to the requester's
       synchronizers
     - 625
     - Far inside one ``tck`` or ``pclk`` period, so each synchronizer keeps
       the latency of the simulation model.
   * - Flush flag and armed, to the requester's two-bit synchronizer
     - 625
     - The responder clears armed one ``bist_clk`` period (2,500 ps) or more
       before it clears the flag. With both paths within 625 ps, armed falls
       at the synchronizer at least 1,875 ps before the flag, far more than
       the setup and hold window of a flop and the skew of the requester's
       clock between the two flops, so no requester edge takes the flag clear
       together with armed still set.
   * - Response (read data and error), response register to the TAP's read
       data and status flops, the APB port's PSLVERR and read flops, and
       PRDATA
     - 4,000
     - The response is loaded with the acknowledge and first used at the
       requester edge after the output of the acknowledge synchronizer rises,
       two requester periods (8,000 ps for ``pclk``) or more after the
       acknowledge arrives. The master samples PRDATA at the end of the PREADY
       cycle, three ``pclk`` periods or more after it, and the bound includes
       the 1,200 ps output delay of PRDATA.
   * - ``irq_status``, to the APB port's interrupt synchronizer
     - 625
     - As for the acknowledge.
   * - LBIST safe level, to ``pad_oe``, ``lane_tx_hiz`` and ``core_in``
     - 2,500, without the output delay of these ports
     - The level follows the CTRL write that enters or leaves LBIST test mode.
       START is accepted only after every domain has acknowledged test mode,
       many ``bist_clk`` periods later, so the pins are safe before the first
       shift clock of a run.
   * - Test mode, slow gate idle and capture request, slow side to the fast
       side's synchronizer
     - 500
     - Half a ``func_clk`` period, so the synchronizer keeps its two or three
       ``func_clk`` cycles, which the handshake time of an LBIST capture
       window counts.
   * - Pulse count, the slow side's copy to the fast side's pulse counter
     - 500
     - The copy is loaded at the ``bist_clk`` edge at which the slow side
       passes the capture request on, and holds still while the slow side
       holds the request, until done has been seen. The fast side loads it
       two ``func_clk`` periods or more after the request reaches its
       synchronizer, so the copy has been stable for at least one and a half
       ``func_clk`` periods and stays stable through the pulse train. A
       PULSE_CFG write reaches only the copy, within ``bist_clk``.
   * - Fast acknowledge, fast idle and done, fast side to the slow side's
       synchronizer
     - 1,250
     - As for the access request.
   * - Engine-reset flag, ``bist_rst_n`` to the set of each requester's flag
     - none
     - The path starts at the ``bist_rst_n`` port, whose timing belongs to the
       chip. The set acts asynchronously and the flag is read only through a
       synchronizer.

LBIST mode
----------

Set CTRL.MODE to 0 and CTRL.TEST_MODE to 1, wait for STATUS.TEST_ACTIVE, write
the configuration and then COMMAND.START. Cycles below are ``bist_clk`` cycles,
and cycle 0 is the cycle in which START is served. In cycle 1 the sequencer
takes the registered START and ``cut_scan_en`` is still 0. L is CHAIN_LENGTH,
P is PATTERN_COUNT, S is SE_SETTLE and W is CAPTURE_WINDOW.

.. list-table::
   :header-rows: 1

   * - Cycles
     - Step
     - ``cut_scan_en``
   * - 2
     - Load: ring generator takes SEED, toggle LFSR takes TOGGLE_CFG.SEED, MISR
       and PATTERN_INDEX are cleared
     - 1
   * - 3
     - Fill: every hold group takes the ring generator
     - 1
   * - 4 to 3 + S
     - Settle
     - 1
   * - B(p) to B(p) + L - 1
     - Shift of pattern p, one shift per cycle
     - 1
   * - B(p) + L to B(p) + L + S - 1
     - Settle
     - 0
   * - B(p) + L + S to B(p) + L + S + W - 1
     - Capture window of pattern p
     - 0
   * - B(p) + L + S + W to B(p) + L + 2S + W - 1
     - Settle
     - 1
   * - F to F + L - 1
     - Final unload
     - 1
   * - F + L
     - MISR takes the last value
     - 0
   * - F + L + 1
     - Compare with EXPECT
     - 0

with B(p) = 4 + S + p(L + 2S + W) for p = 0 to P - 1 and F = B(P). The ring
generator and the toggle LFSR step only in shift cycles, so with every group
updating, the first two shifts carry the same ``chain_in``. STATUS.DONE,
``bist_done`` and the result are set at the end of cycle F + L + 1, so DONE
first reads 1 in cycle T = 6 + S + P(L + 2S + W) + L, and RUN_CYCLES then reads
T modulo 2^32 (T can exceed 2^32 for the longest runs). The per-pattern overhead is exactly 2S + W cycles, and no cycle inside a
load is idle.

On a shift cycle every domain clock that is in test mode pulses once at the
rising edge of ``bist_clk`` that ends the cycle. At that edge:

* every chain takes ``chain_in`` as driven during the cycle,
* the value on ``chain_out`` during the cycle is taken into the compactor,
* each hold group whose update enable is set takes the ring generator's current
  value of its 16 stages,
* the ring generator and the toggle LFSR advance one step.

The shifts of pattern 0 unload the core's unknown state and are not compacted.
The shifts of patterns 1 to P - 1 and of the final unload are compacted, so the
MISR takes exactly P x L values. At the compare, PASS is set and FAIL cleared if
SIGNATURE equals EXPECT, and the reverse if not. ``bist_pass`` follows PASS.
PATTERN_INDEX counts capture windows that have ended.

Capture
~~~~~~~

In a capture window the domains in CAPTURE_CFG.DOMAIN_ENABLE capture. In
SEQUENTIAL mode every enabled domain captures, one after another in ascending
order, and the handshake of one domain closes before the next domain's request
is raised. In ROTATE mode pattern p captures only the enabled domain at
position p mod m in the ascending list of the m enabled domains (in compressed
scan, p numbers the capture sequences from 0 at START). A domain captures with
exactly PULSES[d] + 1 consecutive rising edges of ``dom_clk[d]`` at the
``func_clk[d]`` rate. Domains that do not capture keep their state. With
DOMAIN_ENABLE zero no domain captures.

The window has a fixed length. Every handshake must have closed (request
raised, done seen, request dropped, done seen low with the fast side idle)
within it. If it has not, the engine raises no further request, sets
STATUS.CAPTURE_TIMEOUT, and ends the run with DONE and FAIL set once every
open handshake has closed. A window of 0 cycles with a domain to capture
therefore always times out. Every window of 0 cycles ends in the cycle before
its place, where its time-out and its count in PATTERN_INDEX are taken, so a
STOP acting in that cycle leaves it uncounted and without a time-out. A
handshake of domain d closes at most 10 ``bist_clk`` cycles plus
PULSES[d] + 9 periods of ``func_clk[d]``, rounded up to whole ``bist_clk``
cycles, after the cycle in which its request is raised. A request can be raised
in the first window cycle, and in SEQUENTIAL mode in the cycle in which the
previous domain's handshake is seen closed, so a window one cycle longer than
the sum of these bounds over the domains it captures never times out while
every ``func_clk`` runs.

STOP and the end of a run
~~~~~~~~~~~~~~~~~~~~~~~~~

STOP acts in the cycle after the one in which it is served. STOP acting in a
load, fill, settle, shift, init or waiting cycle, or in cycle F + L, ends the
run at the end of that cycle. A shift cycle in which STOP acts still pulses the
domain clocks, and its unload value still reaches the MISR, or ``scan_out`` in
compressed scan, as it would without the STOP. STOP acting in a capture window
raises no further request and ends the run once the open handshake has closed.
A run ended by STOP has no result: DONE, PASS and FAIL stay clear and
``bist_done`` stays low. However a run ends, BUSY stays set until every capture
handshake has closed. ``cut_scan_en`` is 0 while the engine is idle.

A DOMAIN_FAULT raised by a capture handshake during a run (see
`Clock controllers`_) ends the run in the same way in either mode. The engine
raises no further request, takes the faulted domain's handshake as closed and
ends the run once every other open handshake has closed. An LBIST run then
ends with DONE and FAIL set, as after a capture timeout, but the fault itself
does not set CAPTURE_TIMEOUT. A compressed-scan run ends as if STOP had been
written, with no result. A late capture of the faulted domain therefore never
overlaps the pulses of another domain, and START stays refused while the
faulted domain holds TEST_ACTIVE clear.

The engine acts on a capture fault in the cycle after its watchdog reports it
(see `Watchdogs`_), one cycle before DOMAIN_FAULT reads 1. A STOP that acts in
that cycle or earlier wins, so the run has no result, while CLOCK_ERROR and
DOMAIN_FAULT are still set.

Compressed-scan mode
--------------------

Set CTRL.MODE to 1 and CTRL.TEST_MODE to 1, wait for STATUS.TEST_ACTIVE, write
the configuration and then COMMAND.START. START sets the active mask code to
mask all chains and raises ``cut_scan_en``, both from cycle 2 when START is
served in cycle 0. The engine is ready for the first load S + 1 cycles after
the cycle that served START. The mode ends with
COMMAND.STOP.

The ``scan_en`` pin and the channel word on ``scan_in`` are registered at every
rising edge of ``bist_clk``. The pin and channel words are ignored in LBIST
mode. Let t0 be the first cycle in which the pin is high while the engine is
ready, which after START is any cycle from S + 1 on and after a capture sequence
any cycle from t1 + 2S + W on (below). Then:

* Cycles t0 + 1 to t0 + I are the init cycles, with I the INIT_CYCLES. Init
  cycle i uses the channel word driven in cycle t0 + i. In init cycle 0 the ring
  generator is cleared and takes the injection of that word, the hold register
  is cleared and the toggle LFSR takes TOGGLE_CFG.SEED. In init cycles 1 to
  I - 1 the ring generator advances with injection and every hold group takes
  the ring generator's current value, and the toggle LFSR holds. In every init
  cycle the shadow mask code shifts in the word. The shadow code is not
  cleared between patterns. No domain clock pulses.
* Cycles t0 + 1 + I + s, for s = 0, 1, and so on while the pin stays high, are
  shift cycles. Shift s injects the word driven in cycle t0 + I + s into the
  ring generator as it advances, and is otherwise as in LBIST. The unload value
  of shift s is driven on ``scan_out`` during cycle t0 + 3 + I + s.

Let t1 be the first cycle from t0 + I on in which the pin is low. The capture
sequence then takes cycles t1 + 1 to t1 + 2S + W: S cycles with ``cut_scan_en``
low, the capture window of W cycles, and S cycles with ``cut_scan_en`` high.
When S and W are both 0, the empty window ends in cycle t1 + 1. In cycle
t1 + 1 the shadow mask code becomes the active code, which masks this pattern's
unload during the next load. The engine is ready for the next load when the
pin is high in cycle t1 + 2S + W or later, whose init cycle 0 is then cycle
t1 + 1 + 2S + W, so the pin must stay low for at least 2S + W cycles. If the pin
rises earlier, STATUS.CAPTURE_OVERRUN is set and the load begins in the first
cycle after the capture sequence in which the registered pin is high, with init
cycle 0 using the word registered in that cycle. The I init cycles always run
to the end, whatever the pin does before the last of them. If the pin is low in
the last init cycle (t0 + I), the load has no shift, and t1 is that cycle.

The first unload after START is fully masked, so ``scan_out`` is 0 during the
first load. ``scan_out`` is 0 in every cycle that carries no unload value.
Every load starts from cleared state, so each pattern can be encoded alone.
A capture timeout sets CAPTURE_TIMEOUT and ends the mode with DONE and FAIL set.
The MISR holds its value in this mode.

Mask code
~~~~~~~~~

The mask code has W_c = 2 + log2(``NUM_CHAINS``) bits: 11 in ``clb_large`` and 9
in ``clb_small``. Each init cycle shifts the shadow code left by
``NUM_CHANNELS`` bits and puts the channel word, channel 0 in the least
significant bit, into the low bits, keeping the low W_c bits. The code is thus
the last ceil(W_c / ``NUM_CHANNELS``) words of the init cycles, the last word
in the low bits. Its top 2 bits are the operation and the rest is a chain
index.

.. list-table::
   :header-rows: 1

   * - Operation
     - Value
     - Chains masked
   * - NONE
     - 0
     - none
   * - MASK_ONE
     - 1
     - the indexed chain
   * - OBSERVE_ONE
     - 2
     - every chain but the indexed one
   * - MASK_ALL
     - 3
     - all

An index at or above ``NUM_CHAINS`` selects no chain. The MASK registers mask
chains in both modes on top of the code, and in LBIST mode the code is NONE.

Datapath
--------

All state below is in the engine domain. Bits are numbered from 0.

Ring generator
~~~~~~~~~~~~~~

The ring generator has the ring structure of Mrugalski, Rajski and Tyszer
(Ring Generators, New Devices for Embedded Test Applications, IEEE
Transactions on Computer-Aided Design, vol. 23, no. 9). Its 64 stages form a
ring in which stage i - 1 drives stage i and stage 63 drives stage 0. Five
feedback connections each take a source stage s to a two-input XOR in front of
a destination stage d:

.. list-table::
   :header-rows: 1

   * - Source s
     - Destination d
     - Span (stages)
   * - 3
     - 14
     - 11
   * - 5
     - 26
     - 21
   * - 11
     - 38
     - 27
   * - 13
     - 50
     - 27
   * - 7
     - 63
     - 8

The span is the distance between s and d the short way round the ring. One
step is:

* ``next[i] = r[(i + 63) mod 64] ^ f[i] ^ j[i]`` for i = 0 to 63,

with ``f[d] = r[s]`` for each connection (s, d), ``f[i]`` = 0 on every other
stage, and ``j[i]`` the injection. As a matrix over GF(2), with the state a
column vector whose element i is stage i, one step is ``r' = A r ^ B u``, where
``A[i][(i + 63) mod 64]`` = 1, ``A[d][s]`` = 1 for each connection and every
other element is 0, and u is the channel word with channel k in element k.
``B[i][k]`` = 1 exactly when stage i is an injector stage of channel k.

The characteristic polynomial of A is
x^64 + x^55 + x^36 + x^26 + x^20 + x^10 + 1, which is primitive. The structure
is the internal-XOR form of that polynomial, in which stage 63 drives the XOR in
front of stage t for every term x^t, with each connection then moved forward
along the ring by 4, 6, 12, 14 and 8 stages for the terms x^10, x^20, x^26,
x^36 and x^55. Every source is below every destination, so each cycle through
a connection passes stage 63 to stage 0 once and the polynomial is kept. Every
stage drives at most one connection besides its successor, at most one XOR is
in front of any stage, and every hold group has a destination other than its
first stage, so no hold group is a plain delay line.

Channel k injects its registered word bit into stages
``(32 / NUM_CHANNELS) k + 1`` and ``(32 / NUM_CHANNELS) k + 33``, and into no
other stage. No injector stage is a destination.

.. list-table::
   :header-rows: 1

   * - Build
     - Injector stages of channel k
     - Stages
   * - ``clb_large``
     - 4k + 1, 4k + 33
     - every fourth stage from 1 to 61
   * - ``clb_small``
     - 8k + 1, 8k + 33
     - every eighth stage from 1 to 57

Injection is 0 in LBIST mode. The connections and the injector stages are
generated, with the phase shifter table, by ``scripts/phase_shifter_table.py``
into ``rtl/clb_ring_table_pkg.sv`` and ``dv/model/clb_ring_table.h``, which
the RTL and the model read.

Low-toggle control
~~~~~~~~~~~~~~~~~~

The hold register is 64 bits in four groups, group g being bits 16g to 16g + 15.
The toggle LFSR is 16 bits with polynomial x^16 + x^5 + x^3 + x^2 + 1:
``next[0] = q[15]`` and ``next[i] = q[i-1] ^ (u[i] & q[15])`` with ``u[i]`` = 1
for i in {2, 3, 5}. Group g's update enable on a shift cycle is 1 when
TOGGLE_CFG.ENABLE is clear, and otherwise the AND of ``q[g + 4j]`` for j = 0 to
WEIGHT - 1 (1 when WEIGHT is 0). The enables use the LFSR value before its
step. With update probability 1/8, the transition rate of every chain input over
16,384 or more shift cycles is at most 7.5 percent.

Phase shifter
~~~~~~~~~~~~~

``chain_in[c]`` is the XOR of three distinct hold register bits of chain c's
hold group, listed for each build in ``rtl/clb_phase_shifter_table_pkg.sv`` and
in its C twin ``dv/model/clb_phase_shifter_table.h``, both generated by
``scripts/phase_shifter_table.py``. No two chains of a build share a tap set.

An output's phase is measured on the free-running ring generator with every
group updating. Its value is ``f r`` for a row vector f over GF(2), and
because the polynomial is primitive, f equals ``e_0 A^p`` for exactly one p
modulo 2^64 - 1, where ``e_0`` selects stage 0. The output's value in cycle t
is then that of stage 0 in cycle t + p, and p is its phase. The generator
writes f as ``e_0 q(A)`` with q of degree below 64 and takes p as the discrete
logarithm of q(x) to the base x modulo the ring polynomial. The phases of any
two outputs of one build are at least 4111 cycles apart on the cycle of
2^64 - 1 states, which is the longest chain (4096) plus the width of a hold
group less one. ``python3 scripts/phase_shifter_table.py --check`` regenerates
every table, checks it and reports these separations in ``make test``.

.. list-table::
   :header-rows: 1

   * - Build
     - Minimum phase separation (cycles)
   * - ``clb_large``
     - 88,568,332,018,364
   * - ``clb_small``
     - 358,776,460,562,867

Decompressor equations
~~~~~~~~~~~~~~~~~~~~~~

A compressed-scan load is linear over GF(2) in its channel words. Let I be the
INIT_CYCLES, ``u_i`` the word of init cycle i, ``v_s`` the word of shift s,
``R_i`` the ring generator after init cycle i, and A and B as under `Ring
generator`_. Then:

* ``R_0 = B u_0``, and ``R_i = A R_(i-1) ^ B u_i`` for i = 1 to I - 1.
* During shift s the ring generator holds
  ``Q_s = A^s R_(I-1) ^ sum over m < s of A^(s-1-m) B v_m``.
* During shift 0 the hold register holds ``H_0 = R_(I-2)``, or 0 when I is 1.
* During shift s > 0, hold group g holds group g of ``Q_m``, where m is the
  last shift before s whose update enable for group g was set, or group g of
  ``H_0`` when there was none. With TOGGLE_CFG.ENABLE clear every group updates
  in every shift, so the hold register holds ``Q_(s-1)``.
* ``chain_in[c]`` during shift s is the XOR of the hold register bits at chain
  c's three taps. It is the bit that shift s loads into chain c, and after a
  load of N shifts it lies N - 1 - s cells from the chain input.

The update enables come from the toggle LFSR, which takes TOGGLE_CFG.SEED in
init cycle 0, holds through the init cycles and steps once in every shift, and
do not depend on the channel words. The mask code of a load is its own words of
the last init cycles, as given under `Mask code`_. ATPG solves these equations
for the care bits of a pattern and the mask code it needs.

X mask and compactor
~~~~~~~~~~~~~~~~~~~~

A chain that is masked by its MASK bit or by the active mask code contributes 0.
Compactor output k is the XOR of every chain c with ``c mod NUM_CHANNELS = k``,
registered once.

MISR
~~~~

The MISR is 64 bits with polynomial
x^64 + x^51 + x^35 + x^19 + x^14 + x^11 + 1. One step is
``next[0] = m[63] ^ e[0]`` and ``next[i] = m[i-1] ^ (v[i] & m[63]) ^ e[i]``, with
``v[i]`` = 1 for i in {11, 14, 19, 35, 51}. Compactor output k enters stage
``(64 / NUM_CHANNELS) k + 32 / NUM_CHANNELS``. The MISR steps once for every
compacted value and is read as SIGNATURE.

Clock controllers
-----------------

Each ``dom_clk[d]`` is ``func_clk[d]`` through a fast gate ORed with
``bist_clk`` through a slow gate. Both are latch-based clock gates, so an
enable change takes effect at the next rising edge of the gate's own clock and
never shortens a pulse. After reset the fast gate is open and the slow gate
shut, so ``dom_clk`` follows ``func_clk``, and an engine reset in that state
neither adds, drops nor shortens a pulse. The fast gate and the slow gate are
never enabled at the same time, so no edge of ``dom_clk`` comes from both
clocks.

Test mode
~~~~~~~~~

Setting CTRL.TEST_MODE makes each domain's fast side shut its gate and
acknowledge. A fast side acknowledges test mode only while it sees no capture
request, so a request left over from an earlier test mode is never served.
Clearing TEST_MODE reverses the sequence: the slow gate is shut first, and the
fast gate opens only after the fast side has seen it shut. A domain passes a
new value of TEST_MODE to its fast side only after the fast side has
acknowledged the previous one.

The slow gate passes ``bist_clk`` in shift cycles only, and only while the
domain has acknowledged test mode, its fast side reports idle with its gate
shut, no capture is open and the domain holds no capture fault.

Capture
~~~~~~~

For a capture the engine raises the domain's request with the slow gate shut
and only when the domain's done is low. The fast side opens its gate for
exactly PULSES[d] + 1 ``func_clk`` cycles, raises done, and drops done after
the request falls. Once a request has been passed to the fast side, the
controller holds it there until done has been seen, even if the engine drops
its request earlier, and keeps the slow gate shut meanwhile. A late capture is
therefore completed on the fast gate alone and never overlaps shift clocks.
The held request is dropped unserved only when the fast side has acknowledged
functional mode after TEST_MODE was cleared.

Watchdogs
~~~~~~~~~

Each domain has two watchdogs, one for the test-mode handshake and one for
the capture handshake, so one handshake can never be reported early because of
the other. The watchdogs count ticks of one prescaler that every domain
shares. The prescaler is reset by ``bist_rst_n`` and ticks once every 64
``bist_clk`` cycles. A watchdog starts in the cycle t given below and reports
the domain if its handshake is still open in the cycle of the sixteenth tick
from cycle t on, a tick in cycle t itself counting as the first. That is a
cycle from t + 960 to t + 1023, depending on the prescaler's phase. CLOCK_ERROR and the domain's DOMAIN_FAULT bit then read
1 two cycles later, so from a cycle between t + 962 and t + 1025. A handshake
reported once is not reported again until a new edge restarts its watchdog.

.. list-table::
   :header-rows: 1

   * - Watchdog
     - Cycle t
     - Open until
   * - test mode
     - the first cycle with the new value of TEST_MODE
     - the domain has acknowledged that value
   * - capture, rise
     - the first cycle with the request high
     - done has been seen high
   * - capture, fall
     - the first cycle with the request low
     - the handshake has closed

A test-mode report closes the mode change for the CTRL write rules, but the
domain keeps its acknowledge, and so TEST_ACTIVE, clear. If its ``func_clk``
resumes, the domain completes the change late. A further change of TEST_MODE
restarts the watchdog and is reported again if the domain is still stuck.

A capture report sets the domain's capture fault. The engine then drops the
request and counts the handshake as closed, so a stopped ``func_clk`` never
holds BUSY. While the fault is held the domain keeps its slow gate shut and its
acknowledge clear, so TEST_ACTIVE reads 0 and START is refused. The fault is
released when either of these happens:

* the fast side answers the held request, which means that done rises and
  falls and the fast side reports idle again,
* TEST_MODE is cleared and the domain acknowledges functional mode, which
  drops the held request unserved.

After the second, entering test mode again gives no ``dom_clk`` pulse until
the engine raises a new request.

Outcomes
~~~~~~~~

The table gives the outcome at the domain clock for the cases in which a
``func_clk`` stops or a handshake is left open. P is PULSES[d] + 1 as it
stood in the cycle the request was raised. The request carries that count
until its done has been seen, so a PULSE_CFG write after a fault has released
BUSY does not change the pulses of a request still held. The end of the run
itself is given in `STOP and the end of a run`_.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``func_clk[d]`` stops after the request was raised and resumes before
       the capture watchdog expires
     - The capture completes late with exactly P pulses. No fault is reported.
       In LBIST the run may end with CAPTURE_TIMEOUT, and BUSY stays set until
       the handshake has closed.
   * - ``func_clk[d]`` stops after the request was raised and resumes after
       the capture watchdog expired, in test mode (for example while a retried
       START is refused)
     - The domain is reported. START is refused with CONFIG_ERROR while the
       fault is held. When ``func_clk[d]`` resumes, the fast side delivers the
       pulses of the held request that it has not yet delivered on its own
       gate, so that the capture has P pulses in all, with the slow gate shut.
       The fault is then released and TEST_ACTIVE returns.
   * - As above in compressed scan, with a later domain enabled
     - The run ends as if STOP had been written, and no later domain's request
       is raised in that run. The late pulses of domain d fall where no other
       domain pulses.
   * - ``func_clk[d]`` stops in mid-capture, the capture watchdog expires, and
       TEST_MODE is then cleared while it is still stopped
     - Both watchdogs report, each once. When ``func_clk[d]`` resumes, the
       fast side finishes a pulse train that it had begun, and otherwise acts
       on the request and mode levels in the order its synchronizer shows them.
       A request seen before the mode change is served with P pulses, and a
       request seen after it or in the same ``func_clk`` cycle is dropped
       unserved. The domain then acknowledges functional mode and its fault is
       released.
   * - TEST_MODE is cleared with a request held, and set again
     - The held request is dropped when the domain acknowledges functional
       mode. After re-entry ``dom_clk[d]`` gives no pulse until a new request.
   * - ``func_clk[d]`` is stopped when TEST_MODE changes
     - The test-mode watchdog reports the domain. The change completes when
       the clock resumes.
   * - ``bist_rst_n`` in functional mode
     - ``dom_clk[d]`` keeps following ``func_clk[d]`` without a change.

Boundary scan
-------------

The boundary register has one input cell, one output cell and one control
cell for every digital pin, one AC driver cell for the TX pair of every lane
and one AC observe cell for each leg of every RX pair. It is
3 x ``NUM_IO`` + 3 x ``NUM_LANES`` cells long, which is 144 cells in
``clb_large`` and 72 in ``clb_small``. The register is selected by EXTEST,
SAMPLE, PRELOAD, EXTEST_PULSE and EXTEST_TRAIN, and the pulse, train and
receiver timing follow IEEE Std 1149.6, Standard for Boundary-Scan Testing of
Advanced Digital Networks.

Every cell has a capture and shift stage. While the register is selected, the
stage takes its captured value on the rising edge of ``tck`` in Capture-DR and
takes the next cell towards TDI on every rising edge in Shift-DR. The input,
output, control and driver cells also have an update stage, which takes the
shift stage on the falling edge of ``tck`` in Update-DR while the register is
selected. Update stages keep their values through instruction changes and
through Test-Logic-Reset entered by TMS. ``trst_n`` clears every stage of every
cell to 0.

Cell order
~~~~~~~~~~

Cell 0 is nearest TDO. Each rising edge in Shift-DR moves cell k + 1 into
cell k and TDI into the last cell, and ``tdo`` shows cell 0 from the following
falling edge. Bit j of a scan, counted from 0 in shift order, is therefore the
captured value of cell j on ``tdo`` and is left in cell j when the scan covers
the whole register. Pin i is 0 to ``NUM_IO`` - 1, lane l is 0 to
``NUM_LANES`` - 1, and B = 3 x ``NUM_IO``.

.. list-table::
   :header-rows: 1

   * - Cell
     - Kind
     - Captures
     - Update stage drives
   * - 3i
     - Input cell of pin i
     - ``pad_in[i]``
     - ``core_in[i]`` under the instructions that isolate the core
   * - 3i + 1
     - Output cell of pin i
     - ``core_out[i]``
     - ``pad_out[i]``
   * - 3i + 2
     - Control cell of pin i
     - ``core_oe[i]``
     - ``pad_oe[i]``, 1 drives the pad
   * - B + 3l
     - AC driver cell of lane l
     - its own update stage
     - ``lane_tx_test_data[l]``
   * - B + 3l + 1
     - AC observe cell of lane l, P leg
     - ``lane_rx_test_p[l]``
     - no update stage
   * - B + 3l + 2
     - AC observe cell of lane l, N leg
     - ``lane_rx_test_n[l]``
     - no update stage

SAMPLE and PRELOAD behave alike. Both capture, shift and update the register
and leave the pins in functional mode. The observe cells take the test
receiver outputs directly, without a synchronizer, so the receivers must hold
them stable around the rising edge of ``tck`` in Capture-DR.

Pin states
~~~~~~~~~~

The pins follow the instruction in effect, which changes on the falling edge
of ``tck`` in Update-IR and becomes IDCODE on the falling edge in
Test-Logic-Reset or at once when ``trst_n`` is asserted. EXTEST, EXTEST_PULSE
and EXTEST_TRAIN are the EXTEST class. CLAMP and HIGHZ select BYPASS. Every
other instruction, including IDCODE, BYPASS, REG_ACCESS and unlisted opcodes,
leaves the pins in functional mode.

The engine mode enters through the LBIST safe state, which is set while
CTRL.MODE is LBIST and CTRL.TEST_MODE is 1. It acts on the outputs
combinationally and needs no ``tck``, because a POST run can start with the
TAP held in reset. It forces ``pad_oe`` to 0 and ``lane_tx_hiz`` to 1 unless
an EXTEST-class instruction, CLAMP or HIGHZ is in effect, and it forces
``core_in`` to 0 under every instruction, so that live pin values never reach
the core during LBIST.

In the table, U is the update stage of the named cell and P is the pulse
state described below, which is 0 under EXTEST and CLAMP.

.. list-table::
   :header-rows: 1

   * - Instruction
     - LBIST safe
     - ``pad_out``
     - ``pad_oe``
     - ``core_in``
     - ``lane_tx_test_en``
     - ``lane_tx_test_data``
     - ``lane_tx_hiz``
     - ``lane_ac_mode``
   * - functional
     - 0
     - ``core_out``
     - ``core_oe``
     - ``pad_in``
     - 0
     - 0
     - 0
     - 0
   * - functional
     - 1
     - ``core_out``
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0
   * - EXTEST
     - 0
     - U output
     - U control
     - U input
     - 1
     - U driver
     - 0
     - 0
   * - EXTEST
     - 1
     - U output
     - U control
     - 0
     - 1
     - U driver
     - 0
     - 0
   * - EXTEST_PULSE, EXTEST_TRAIN
     - 0
     - U output
     - U control
     - U input
     - 1
     - U driver XOR P
     - 0
     - 1
   * - EXTEST_PULSE, EXTEST_TRAIN
     - 1
     - U output
     - U control
     - 0
     - 1
     - U driver XOR P
     - 0
     - 1
   * - CLAMP
     - 0
     - U output
     - U control
     - U input
     - 1
     - U driver
     - 0
     - 0
   * - CLAMP
     - 1
     - U output
     - U control
     - 0
     - 1
     - U driver
     - 0
     - 0
   * - HIGHZ
     - 0
     - U output
     - 0
     - U input
     - 0
     - 0
     - 1
     - 0
   * - HIGHZ
     - 1
     - U output
     - 0
     - 0
     - 0
     - 0
     - 1
     - 0

A PRELOAD scan followed by EXTEST or CLAMP drives the preloaded values from the
falling edge of ``tck`` in Update-IR.

Pin control timing
~~~~~~~~~~~~~~~~~~

The pin selects, ``lane_ac_mode`` and the receiver strobe come from flops,
never from a decode of the instruction or the TAP state, so a pin does not
glitch while the instruction or the state changes. Each pin output is a
multiplexer whose select is one such flop, or the LBIST safe state, which is a
single flop on ``bist_clk``. The isolating instructions are the EXTEST class,
CLAMP and HIGHZ. An output changes only at the events listed for it, and only
when the pin table gives it a different value there. "Test-Logic-Reset" below
means the falling edge of ``tck`` in Test-Logic-Reset entered by TMS.

.. list-table::
   :header-rows: 1

   * - Output
     - May change at
   * - ``pad_out`` select (update stage or ``core_out``)
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset
   * - ``pad_out`` under an isolating instruction
     - the select's events, falling edge of ``tck`` in Update-DR
   * - ``pad_oe``
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset, falling edge of
       ``tck`` in Update-DR under the EXTEST class or CLAMP, and without an
       isolating instruction a change of ``core_oe`` or a rising edge of
       ``bist_clk`` that changes the LBIST safe state
   * - ``core_in`` select (update stage or ``pad_in``)
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset
   * - ``core_in`` under an isolating instruction
     - the select's events, falling edge of ``tck`` in Update-DR
   * - ``core_in`` forced to 0
     - rising edge of ``bist_clk`` that changes the LBIST safe state
   * - ``lane_tx_hiz``
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset, and without an
       isolating instruction a rising edge of ``bist_clk`` that changes the
       LBIST safe state
   * - ``lane_tx_test_en``
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset
   * - ``lane_ac_mode``
     - falling edge of ``tck`` in Update-IR, Test-Logic-Reset
   * - ``lane_rx_init``
     - rising edge of ``tck`` that enters or leaves Update-DR or Update-IR,
       falling edge of ``tck`` in Update-IR

``lane_tx_test_data`` changes only at falling edges of ``tck``, as given in
`AC pulse and train`_.

Asserting ``trst_n`` clears the instruction, the pin controls and every update
stage at once, without a ``tck`` edge, so the pins take the functional rows of
the pin table while ``trst_n`` is low. The cleared flops reach the pins in no
defined order, so for the propagation delay of the reset ``pad_out``,
``pad_oe``, ``core_in`` and ``lane_tx_test_en`` can show 0 and ``lane_tx_hiz``
can show 1 before they settle. Releasing ``trst_n`` changes no pin.

AC pulse and train
~~~~~~~~~~~~~~~~~~

All lanes share one pulse state P, a flop on the falling edge of ``tck``. On
every falling edge outside Run-Test/Idle, P is cleared. On a falling edge in
Run-Test/Idle, P is set under EXTEST_PULSE, inverted under EXTEST_TRAIN and
cleared under any other instruction. With D the driver cell's update stage,
``lane_tx_test_data`` is therefore:

.. list-table::
   :header-rows: 1

   * - Falling edge of ``tck``
     - EXTEST_PULSE
     - EXTEST_TRAIN
   * - in Update-DR or Update-IR
     - D, the new update value or the value held on entry
     - D
   * - the k-th in Run-Test/Idle, k = 1, 2, and so on
     - not D
     - not D for odd k, D for even k
   * - the first after Run-Test/Idle (in Select-DR-Scan)
     - D
     - D

The pulse thus starts on the first falling edge in Run-Test/Idle and lasts one
``tck`` period for every falling edge spent there. Leaving Run-Test/Idle always
returns the lane to D, so the last edge a receiver sees before the next
Capture-DR sets it to the level D. An instruction never changes in
Run-Test/Idle, so P is 0 whenever the instruction changes.

Test receivers
~~~~~~~~~~~~~~

``lane_ac_mode`` is 1 while EXTEST_PULSE or EXTEST_TRAIN is in effect and puts
the test receivers in AC mode, in which they detect edges with hysteresis. In
every other instruction the receivers are in DC mode and report the level on
the leg.

``lane_rx_init`` is 1 while ``lane_ac_mode`` is 1 and the TAP is in Update-DR
or Update-IR. In Update-DR it therefore spans the whole state, from the rising
edge of ``tck`` that enters it to the rising edge that leaves it. In the
Update-IR that loads EXTEST_PULSE or EXTEST_TRAIN it starts at the falling
edge, when ``lane_ac_mode`` rises, and in the Update-IR that leaves them it
ends at the falling edge. The receivers initialize their hysteresis memory
while ``lane_rx_init`` is 1 and detect edges only after it has fallen, so the
driver's change to D at the falling edge in Update-DR is not counted, and the
edges of the pulse or train that follow in Run-Test/Idle decide the captured
value. ``trst_n`` clears ``lane_ac_mode`` and ``lane_rx_init`` asynchronously.

A typical AC test loads the driver values with PRELOAD, loads EXTEST_PULSE,
then repeats a boundary-register scan that enters Run-Test/Idle after
Update-DR for at least one ``tck`` period before the next Capture-DR. A
receiver connected to a working AC-coupled lane then captures the D of its
driver in that scan, and an open lane keeps the value its hysteresis memory
was initialized to.

Each reset alone
----------------

``trst_n``
  The TAP enters Test-Logic-Reset with IDCODE selected, the pins return to the
  states that the pin table gives for no boundary-scan instruction, and the AC
  outputs go idle. A register access in flight is applied once or not at all,
  and the TAP flushes its responder before its next access. The engine and any
  run carry on.

``presetn``
  The APB port resets and ``irq`` reads 0 until STATUS.DONE and IRQ_ENABLE have
  passed the synchronizer again. A write in flight is applied once or not at
  all, and the port flushes its responder before its next access. The engine
  and any run carry on. No transfer is accepted while ``presetn`` is low.

``bist_rst_n``
  Every register returns to its reset value, any run ends without a result,
  ``cut_scan_en`` and ``scan_out`` go low, test mode ends and every clock
  controller returns to functional mode. A ``dom_clk`` runt pulse is possible
  only if the reset lands in test mode, and the core's state is then undefined.
  Accesses in flight end as `Resets in mid-access`_ gives. No tester input is
  taken while the engine is in reset.
