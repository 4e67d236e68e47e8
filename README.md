# Clayton-LBIST

Clayton-LBIST is a hybrid logic BIST and scan-compression subsystem in SystemVerilog. One 64-bit ring generator and one XOR compactor serve both LBIST and compressed scan, and per-domain clock controllers give the core its shift clocks and at-speed capture pulses. The block ships as a large build (`clb_large`) and a small build (`clb_small`). The specification is `doc/interface.rst`.

```
              tck/tms/tdi                  pclk/APB4
                  |                            |
             +----v----+                 +-----v-----+
             |   TAP   |---- register ---|  APB4 POST|
             +----+----+     access      |    port   |
                  |             |        +-----------+
       +----------v---+   +-----v------+
 pads -| boundary reg |   | register   |
 lanes-| (1149.6 AC)  |   | file       |
       +--------------+   +-----+------+
                                |
                          +-----v------+        +-------------------+
 scan_en, scan_in ------->| sequencer  |------->| clock controllers |--> dom_clk[d]
                          +-----+------+        +-------------------+
                                |                        ^ func_clk[d]
   +-----------+   +------------v--+   +---------+
   | ring      |-->| low-toggle    |-->| phase   |--> chain_in
   | generator |   | hold register |   | shifter |
   +-----------+   +---------------+   +---------+
                                                       core under test
   +------+   +-----------+   +--------+
   | MISR |<--| compactor |<--| X mask |<-- chain_out
   +------+   +-----+-----+   +--------+
                    +--> scan_out
```

## Features

- 64-bit primitive ring generator in ring form (one feedback connection per stage at most), with seed load and tester channel injection
- four-group hold register with toggle control at update probabilities 1 to 1/16
- XOR3 phase shifter from a generated table with a phase separation of at least 4111 cycles
- static and per-pattern X masking, XOR compactor and 64-bit MISR
- LBIST and compressed-scan schedules with SEQUENTIAL and ROTATE capture
- per-domain clock controllers with break-before-make mode change and 1 to 4 at-speed pulses
- IEEE 1149.1 TAP with a boundary register and IEEE 1149.6 AC lane cells
- APB4 port for power-on self-test, sharing the register file with the TAP

## Build and test

The tools are listed in `tools/README.rst`, which also says which tool runs each step. Everything runs from the repository root and writes only into `build/` and `.venv/`.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make test` | top-level and unit testbenches in the simulator and in Verilator, model self-test, phase shifter table check, galois and kyupy checks |
| `make elab` | synthesis in lint mode on both builds, refusing latches, loops, undriven and multiply driven nets |
| `make ci` | all three, ending on one `N passed, N failed` line |
| `make coverage` | line and branch coverage of `rtl/` merged from the Verilator runs of `make test`, failing below 90 percent, after a failed test or when data is missing |
| `make ci-full` | `make ci` with coverage, formal proofs and mutants, again ending on one summary line |
| `make synth` | synthesis of both builds at the ASAP7 slow corner, with cell count, worst setup slack of every clock and worst crossing slack into each clock |
| `make pnr` | place and route of each build whole under the stock OpenROAD flow, WC and BC timing with the `dom_clk` insertion delay budgets and the crossing bounds, and the routed netlists' equivalence with the RTL (outside CI) |
| `make synth-equiv`, `synth-gate-sim`, `synth-gate-test` | synthesized netlists of both builds against the RTL, through reset from unknown values, and in one `lbist` run of the top-level testbench |

`make test` creates the Python environment in `.venv/` from `dv/py/requirements.txt` on first use. Top-level tests are listed in `dv/tests.list` and `dv/tests_bsr.list`, one run a line as `NAME BUILD SEED [PLUSARGS]`. Tests named in `dv/known_failures.list` still run and are reported, but do not fail the run. Lines excluded from coverage are listed in `dv/coverage_exclusions.list`, each with its reason. `.ci/run` runs `make ci-full` when the formal and mutant make fragments are present, and `make ci` otherwise.

## Release

This is release 1.2 of the block. Both builds pass `make pnr` and the netlist checks on the RTL and constraints of this release, the known-issues list (`doc/known_issues.rst`) holds no failing test, missed target, data corruption or hang, and sign-off is described in `doc/signoff.rst`.

Release 1.2 differs from 1.1 as follows:

- Every clock-domain crossing path has a maximum delay in the specification, each with the ordering argument it keeps. `syn/clb.sdc` bounds these paths in place of the asynchronous clock groups and leaves hold across them untimed, and `make pnr` reports and checks the worst crossing of each direction, and the flush request through the flush flag, at both corners. Synthesis now optimizes the crossing paths, which costs cells in both builds.
- A capture request held after a capture fault keeps the pulse count it was raised with. The clock controller's slow side holds a copy of the count from the launch until done has been seen. Before, a PULSE_CFG write after the fault had released BUSY changed the pulses of the late capture and could reach the fast side mid-change.
- The synchronizer wrapper's simulation model draws its random extra cycle for each bit, and the proofs leave that choice free for each bit, so two bits of one synchronizer can be seen a cycle apart. The design needed no change for it.
- The watchdog prescaler is a unit of its own, `clb_watchdog_prescaler`, so `clb_top` holds only instances and wires.
- New top-level tests cut traffic with each reset at master clocks from 80 times slower to 12.5 times faster than `bist_clk` (`reset_ratio`), and write PULSE_CFG while a faulted capture is held (`pulse_held`).

After the sign-off of release 1.2 only testbenches, proofs and documents changed, and no RTL or constraint file:

- Every testbench adds the assertion failures that the simulator counts to its own verdict, so its last line matches its exit status, and every testbench has a cycle watchdog.
- The access link bench mixes in epochs whose clock periods are drawn at every edge. They catch a requester that trusts the armed state in the cycle it first sees the flush closed, which is now the hand-chosen deliberate test bug h03.
- Progress of the access handshake is proved unbounded with the free synchronizer latency of each bit, through nineteen lemmas on the handshake state, in two proof tasks outside CI.

## Measured results

Each figure names the make target that measured it. Targets are those of the specification (`doc/interface.rst`). Known misses and open points are in `doc/known_issues.rst`.

| result | target | large | small | measured by |
|---|---|---|---|---|
| standard cells after synthesis (ASAP7, slow corner) | at most 12,000 / 6,000 | 11,816 | 5,857 | `make synth` |
| worst setup slack at synthesis, bist_clk at 400 MHz | at least 375 ps (15 % of the period) | 619.0 ps | 423.8 ps | `make synth` |
| worst setup slack at synthesis, pclk at 250 MHz | 0 ps or more | 2,198.9 ps | 2,019.5 ps | `make synth` |
| worst setup slack at synthesis, tck at 50 MHz | 0 ps or more | 3,326.4 ps | 2,922.6 ps | `make synth` |
| worst setup slack at synthesis, func_clk at 1.0 GHz | 0 ps or more | 574.3 ps | 571.5 ps | `make synth` |
| worst crossing slack at synthesis against the specification's bounds | 0 ps or more | 274.9 ps (into func_clk) | 274.6 ps (into func_clk) | `make synth` |
| nets routed, router DRC violations | all, none | 14,722 of 14,722, 0 | 7,149 of 7,149, 0 | `make pnr` |
| worst setup slack of the paths within each clock after routing, WC / BC | 0 ps or more | 570.30 / 790.13 ps | 551.76 / 794.66 ps | `make pnr` |
| worst hold slack of the paths within each clock after routing, WC / BC | 0 ps or more | 66.51 / 28.86 ps | 54.42 / 24.19 ps | `make pnr` |
| worst crossing path after routing, delay against its required time (the bound less setup), WC / BC | within the specification's bound | 181.12 / 462.84 and 84.28 / 486.21 ps | 171.05 / 467.51 and 78.81 / 486.84 ps | `make pnr` |
| `dom_clk` insertion delay from `func_clk[d]`, BC min / WC max | 25 to 200 ps | 47.40 / 120.77 ps | 45.28 / 108.89 ps | `make pnr` |
| `dom_clk` insertion delay from `bist_clk`, BC min / WC max | 50 to 400 ps | 100.94 / 228.37 ps | 98.77 / 230.29 ps | `make pnr` |
| synthesized and routed netlists equal to the RTL | proved | proved | proved | `make synth-equiv`, `make pnr-equiv` |
| synthesized netlist leaves reset from unknown values with every control output known | yes | yes | yes | `make synth-gate-sim` |
| `lbist` run on the synthesized netlist against the model | passes | passes | passes | `make synth-gate-test` |
| isolated APB access, pclk cycles from PSEL | at most 10 | 10 | 10 | `make test` (`apb_latency`) |
| back-to-back APB access, pclk cycles each | at most 14 | 12 | 12 | `make test` (`apb_latency`) |
| first APB access after `presetn` / `bist_rst_n`, pclk cycles from PSEL | at most 21 / 31 | 12 to 16 / 20 to 26 (both builds, both simulators) | | `make test` (`reset_first_access`) |
| worst chain input transition rate at update probability 1/8, 16,384 shifts | at most 7.5 % | 6.76 to 6.99 % | 6.62 to 6.71 % | `make test` (`low_toggle_rate`) |
| mean chain input transition rate with low-toggle off | about 50 % | 49.98 to 50.00 % | 49.98 to 50.00 % | `make test` (`low_toggle_rate`) |
| LBIST run length against 6 + S + P(L + 2S + W) + L | exact | every run | every run | `make test` (`lbist`, RUN_CYCLES) |
| minimum phase separation of the phase shifter outputs (cycles) | at least 4,111 | 88,568,332,018,364 | 358,776,460,562,867 | `make test` (galois check) |
| line and branch coverage of `rtl/` | at least 90 % | 97.8 % of 1,062 lines, 97.9 % of 1,273 branches (both builds merged) | | `make coverage` |
| cover points of the test plan | every bin hit | every bin hit in both builds | | `make coverage` |
| drawn mutants of 30, hand-chosen faults of 3 | at most 2 survivors, every hand-chosen fault killed | 29 killed and 1 proved equivalent, all three hand-chosen faults killed | | `make mutants` |
| access-handshake proofs | every task passes | seven properties unbounded, progress bounded at 144 steps | | `make formal` |
| access-handshake progress with the free synchronizer latency | proved | unbounded, APB 23 minutes, TAP 18 minutes (outside CI) | | `make formal-proof-access.apb_progress_lemmas`, `make formal-proof-access.tap_progress_lemmas` |
| `make ci-full` from a clean clone, 8 cores | half an hour | 26 minutes, 536 passed, 0 failed | | `.ci/run` |

`make pnr` lays out each build whole (both are under 40,000 cells) from one configuration, `syn/config.mk`, and one constraint file, `syn/clb.sdc`, shared by both builds.
