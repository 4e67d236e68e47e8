Sign-off
========

Both builds are synthesized, placed and routed whole on the ASAP7 kit, and
their netlists are checked against the RTL. None of these steps runs in CI.
``tools/README.rst`` says which tool runs each step.

Constraints
-----------

One constraint file, ``syn/clb.sdc``, serves synthesis and layout of both
builds. Times are in picoseconds.

.. list-table::
   :header-rows: 1

   * - Clock
     - Source
     - Period
   * - ``tck``
     - port ``tck``
     - 20,000
   * - ``pclk``
     - port ``pclk``
     - 4,000
   * - ``bist_clk``
     - port ``bist_clk``
     - 2,500
   * - ``func_clk_d``
     - port ``func_clk[d]``
     - 1,000
   * - ``dom_func_d``
     - output of the clock OR cell of domain d, from ``func_clk_d``
     - 1,000
   * - ``dom_bist_d``
     - output of the clock OR cell of domain d, from ``bist_clk``
     - 2,500

Every data port has a maximum delay of 30 percent of its clock's period. The
minimum delay is 5 percent of the period at inputs and -20 ps at outputs,
which stands for the hold time of the receiving flop. The clock inputs and the
``dom_clk`` outputs carry clocks and have no port delay. The insertion delay
of each ``dom_clk[d]`` is bounded instead by a minimum and a maximum delay from
``dom_func_d`` and from ``dom_bist_d`` to the port, set to the budget of the
specification (Clocks and resets). With propagated clocks the timer starts
these paths at the full source latency of the generated clock, so the arrival
at the port is the insertion delay from ``func_clk[d]`` or ``bist_clk``, and
the budget is the required time. Both bounds are checked at both corners.
Synthesis times ideal clocks and sees no insertion delay on these paths, and
its summary leaves them out.

Every path from one clock domain to another has a maximum delay, which the
timer checks at both corners from the clock pin of the launching flop to the
data, set or clear pin of the receiving flop, or to the output port, with the
latency of both clocks left out. The asynchronous set of each flush flag is
such an endpoint, timed as a recovery check. Between ``bist_clk`` and each of
the other clocks one bound applies to all paths, the bound of the synchronizer
inputs, and the payload, response and LBIST safe registers have looser bounds
of their own. At an output port the timer subtracts the port's output delay
from the bound. Hold is not timed across a crossing.

.. list-table::
   :header-rows: 1

   * - Exception
     - Reason
   * - Maximum delay without clock latency between ``bist_clk`` and each of
       ``tck``, ``pclk`` and the ``func_clk_d``, both ways: 1,250 ps into
       ``bist_clk``, 625 ps into ``tck`` and ``pclk``, 500 ps into
       ``func_clk_d``
     - The clocks are unrelated, so a crossing path has no clock edge to meet
       and gets the bound of the specification (Clock domain crossings,
       Crossing path delays) instead. An asynchronous clock group would
       override the bound.
   * - Maximum delay without clock latency from the payload registers to
       ``bist_clk`` (2,500 ps), from the response registers to ``tck`` and
       ``pclk`` (4,000 ps), and from the LBIST safe register to ``pad_oe``,
       ``core_in`` and ``lane_tx_hiz`` (2,500 ps plus the 6,000 ps output
       delay of these ports)
     - A held payload or response is used only a synchronizer's latency after
       its request or acknowledge, and the safe level long before the first
       shift of a run, so their bounds are looser than those of the
       synchronizer inputs. The registers are found by name, and a name that
       matches no register fails ``make synth`` and ``make pnr``, because the
       paths would otherwise keep the tighter bound of the clocks without a
       word.
   * - False hold paths between the same clocks
     - No edge of one clock is tied to an edge of the other, and every
       receiving flop is a synchronizer or samples a value that has been
       stable for two or more of its periods.
   * - ``dom_func_d`` and ``dom_bist_d`` are physically exclusive
     - The clock controller opens one gate only after the other has shut, so
       the OR cell never passes both clocks at once.
   * - Minimum and maximum delay from ``dom_func_d`` and ``dom_bist_d`` to
       ``dom_clk[d]``
     - The port carries a clock, which a port delay cannot bound, and the
       chip-level clock tree is balanced against its insertion delay.
   * - False paths from ``trst_n``, ``presetn`` and ``bist_rst_n``
     - ``presetn`` and ``bist_rst_n`` are released through reset
       synchronizers, and ``trst_n`` is released while TMS is high, which
       holds every ``tck`` flop at its reset value. The engine-reset flag of
       each requester, which ``bist_rst_n`` sets, is read only through a
       synchronizer.

Synthesis
---------

``make synth`` synthesizes both builds with the RVT libraries of the slow
corner and prints the cell count against the target, the worst setup slack of
the paths within each clock, and the slack of the worst crossing path into
each clock against its bound. The large build uses the platform's list of cells. The small
build also uses the kit's half-drive gates, most of them inverting, and clock
gating of enables shared by four or more bits, because the platform's list
leaves one inverter behind every flop and one multiplexer in front of every
enabled bit. Storing registers inverted, which the equivalence check would
have had to match, was tried first and saved one cell.

Synthesis optimizes the crossing paths against their bounds, and its netlists
differ from those built with asynchronous clock groups. On the same RTL the
large build grew from 11,117 to 11,784 cells and the small build from 5,768 to
5,834, and the worst ``bist_clk`` setup slack moved from 483.0 to 756.8 ps and
from 669.5 to 431.4 ps. ``tools/README.rst`` gives the other variants that were
tried. The count moves with small changes of the RTL: the change of release 1.3,
which adds one flop and a few gates to each clock controller, took the large
build from 11,816 to 11,107 cells and the small build from 5,857 to 5,878.

Layout
------

``make pnr`` runs the stock OpenROAD flow on each build from floorplan to
GDS, with the synthesized netlist in place of the flow's own synthesis. The
settings are in ``syn/config.mk``, which serves both builds. The core
is square at 50 percent utilization, placement density is 0.60, and hold is
repaired to a margin of 10 ps. Timing is analyzed at two corners, WC (slow
libraries, 0.63 V, 100 C) and BC (fast libraries, 0.77 V, 25 C), with the
extracted parasitics of the routed design. The hook ``syn/signoff.tcl`` writes
the final figures, and ``scripts/pnr_report.py`` prints them and fails on a
missing report or figure, an unrouted net, a router DRC violation, a negative
setup or hold slack at either corner, or a ``dom_clk`` insertion delay outside
its budget, or a crossing path over its bound. The setup and hold slacks are
given for the paths within each clock, and the slack of every timed path,
which also takes in the crossings and the insertion delay budget, is checked
as well. For each corner the report gives the worst crossing path in each
direction between ``bist_clk`` and ``tck``, ``pclk`` and the ``func_clk``
clocks, as its delay from the launching clock pin against its required time,
which is the bound less the setup or recovery time, or less the output delay
at a port. The timer passes a set or clear pin only with its preset and clear
arcs turned on, so the hook turns them on for one more pair of lines, the
worst path from ``tck`` and from ``pclk`` through the set of the flush flag to
the responder's flush synchronizer, and off again. A report without these
lines fails. For each corner and each source
the report gives the smallest and the largest insertion delay over all
domains and both edges, with the budget read back from the timer as the
required time. The routed netlists are then checked for equivalence with the
RTL (``make pnr-equiv``). The flow's working files go to ``build/pnr``.

A missed insertion delay budget fails ``make pnr``. To show this, a copy of
``syn/clb.sdc`` in ``build/`` had the minimum from ``func_clk`` raised to
150 ps and the maximum from ``bist_clk`` lowered to 150 ps. The small build
was laid out with it by the flow command of ``make pnr-small`` and reported by
``scripts/pnr_report.py``. The report gave a smallest insertion delay from
``func_clk`` of 89.06 ps at WC and 46.68 ps at BC, and a largest from
``bist_clk`` of 256.93 ps at WC, so the slack of every timed path was
-106.93 ps (setup) and -60.94 ps (hold) at WC and -103.32 ps (hold) at BC. It
failed on both budgets at WC, on the ``func_clk`` budget at BC and on the
negative slack at both corners, while the slacks of the clocked paths stayed
positive.

A crossing path over its bound fails ``make pnr`` as well. To show this, a
copy of ``syn/clb.sdc`` in ``build/`` had the bound into ``tck`` and ``pclk``
and the bound into the ``func_clk`` clocks lowered to 50 ps, and the bound of
the payload registers to 500 ps. The small build was laid out with it by the
flow command of ``make pnr-small`` and reported by ``scripts/pnr_report.py``.
The repair of the flow grew the build to 7,174 cells but met none of these
bounds at WC. The worst crossings were 689.57 ps from ``tck`` to ``bist_clk``
(a payload path) against a required time of 469.37 ps, 111.64 ps from
``bist_clk`` to ``tck`` against 24.92 ps, and 168.92 ps from ``bist_clk`` to
a ``func_clk`` against 23.53 ps. At BC the crossings out of ``bist_clk`` still
missed, by up to 39.60 ps, and the payload paths met theirs. The report
failed on five crossing directions at WC and three at BC and on the negative
slack of every timed path at both corners (-220.20 ps at WC, -39.60 ps at BC),
while the slacks of the paths within each clock stayed positive.

XOR2 and XNOR2 cells at BC
~~~~~~~~~~~~~~~~~~~~~~~~~~

For each input of the XOR2 and XNOR2 cells, the fast library holds a timing
group without a condition beside the two conditional groups, one for each
state of the other input, that both libraries have. The timer links the slow
library's cells and passes the extra groups by at BC. It warns about the group
from input A only, but drops the one from input B as well. An extra group adds
no arc of its own, because its tables repeat those of the conditional groups,
each paired with both input edges. Every arc of these cells, from each edge of A
and of B to each edge of Y, is timed at BC by the conditional groups.

This was checked by hand in two ways, outside any make target. On a netlist of
one cell of each drive (xp5, x1 and x2), the BC delays of all 48 arcs in the
two-corner analysis equal those of the same conditional arcs when the fast
library is linked alone. Linked alone, the extra groups count as well and
lower some minimum delays by up to 11.1 ps and raise some maximum delays by up
to 8.6 ps (20 ps input slew, 1 fF load). On the routed netlists of both
builds, timing with the fast libraries alone gives the same worst setup and
hold slacks as the BC corner of ``make pnr``.

Netlist checks
--------------

.. list-table::
   :header-rows: 1

   * - Target
     - Check
   * - ``make synth-equiv``
     - The synthesized netlist of each build is equivalent to its RTL.
   * - ``make pnr-equiv``
     - The routed netlist of each build is equivalent to its RTL.
   * - ``make synth-gate-sim``
     - The synthesized netlist of each build, with the kit's cell models and
       every flop unknown at the start, leaves reset with every control output
       known (``syn/tb_gate_reset.sv``).
   * - ``make synth-gate-test``
     - The synthesized netlist of each build runs the top-level test ``lbist``
       (seed 20) in the top-level testbench against the model.

The equivalence checks compare registers freely and do not look for glitches
on clocks and resets, because the block has several clocks. The gate-level
runs use the typical-corner cell models without timing.

Results
-------

These figures were measured on the RTL and constraints of commit 120c51b.
Times are in picoseconds, areas in square micrometres. An insertion delay is
given as the smallest and the largest over all domains and both edges, and
each crossing of the other directions is printed by ``make pnr`` as well.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``clb_large``
     - ``clb_small``
     - Target
     - Make target
   * - Cells after synthesis
     - 11,107
     - 5,878
     - at most 12,000 and 6,000
     - ``make synth``
   * - Worst ``bist_clk`` setup slack at synthesis
     - 617.0
     - 483.9
     - at least 375 (15 percent)
     - ``make synth``
   * - Worst ``pclk``, ``tck`` and ``func_clk`` setup slack at synthesis
     - 2,306.2, 3,329.3 and 581.5
     - 2,179.5, 2,922.5 and 571.5
     - not negative
     - ``make synth``
   * - Worst crossing slack at synthesis into ``bist_clk``, ``tck``, ``pclk``
       and ``func_clk``
     - 1,046.2, 458.3, 442.5 and 282.4
     - 1,010.3, 442.5, 450.7 and 273.9
     - not negative
     - ``make synth``
   * - Synthesized netlist equivalent to the RTL
     - yes
     - yes
     - yes
     - ``make synth-equiv``
   * - Control outputs known after reset from an unknown state
     - yes
     - yes
     - yes
     - ``make synth-gate-sim``
   * - Top-level test ``lbist`` on the synthesized netlist
     - passed
     - passed
     - passed
     - ``make synth-gate-test``
   * - Cells after layout, without fill and tap cells
     - 13,357
     - 6,950
     - none
     - ``make pnr``
   * - Cell area after layout
     - 1,890.5
     - 989.5
     - none
     - ``make pnr``
   * - Nets routed
     - 14,071 of 14,071
     - 7,208 of 7,208
     - all
     - ``make pnr``
   * - Router DRC violations
     - 0
     - 0
     - 0
     - ``make pnr``
   * - Worst setup slack of the paths within each clock, WC and BC
     - 608.40 and 815.55
     - 547.71 and 793.18
     - not negative
     - ``make pnr``
   * - Worst hold slack of the paths within each clock, WC and BC
     - 67.88 and 31.55
     - 57.91 and 24.93
     - not negative
     - ``make pnr``
   * - Worst setup and hold slack of every timed path, WC
     - 85.78 and 64.27
     - 88.77 and 57.91
     - not negative
     - ``make pnr``
   * - Worst setup and hold slack of every timed path, BC
     - 143.92 and 21.93
     - 145.99 and 21.81
     - not negative
     - ``make pnr``
   * - Worst crossing, WC (``bist_clk`` to ``func_clk``), delay against
       required time
     - 171.00 against 460.14
     - 166.65 against 467.65
     - within the specification's bound
     - ``make pnr``
   * - Worst crossing, BC (``bist_clk`` to ``func_clk``), delay against
       required time
     - 78.55 against 485.65
     - 76.73 against 486.97
     - within the specification's bound
     - ``make pnr``
   * - Flush request through the flush flag, worst of ``tck`` and ``pclk``, WC
       and BC
     - 347.90 and 167.43 against 1,222.70 and 1,238.31
     - 352.27 and 167.37 against 1,224.13 and 1,239.15
     - within the specification's bound
     - ``make pnr``
   * - ``dom_clk`` insertion delay from ``func_clk``, WC
     - 89.27 to 114.22
     - 88.29 to 111.23
     - within the specification's budget
     - ``make pnr``
   * - ``dom_clk`` insertion delay from ``func_clk``, BC
     - 46.93 to 56.08
     - 46.81 to 54.01
     - within the specification's budget
     - ``make pnr``
   * - ``dom_clk`` insertion delay from ``bist_clk``, WC
     - 181.68 to 221.82
     - 173.27 to 217.95
     - within the specification's budget
     - ``make pnr``
   * - ``dom_clk`` insertion delay from ``bist_clk``, BC
     - 98.50 to 113.14
     - 93.00 to 113.27
     - within the specification's budget
     - ``make pnr``
   * - Routed netlist equivalent to the RTL
     - yes
     - yes
     - yes
     - ``make pnr-equiv``

The layout of both builds and the equivalence of their routed netlists took
about five minutes on six cores. The top-level
test ``lbist`` is the only one run on the synthesized netlists of this RTL,
and the routed netlists were not simulated. Timing was not checked at the
typical corner, and the GDS was not checked by a separate DRC or LVS run.
