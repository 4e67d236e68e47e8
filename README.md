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
| `make synth` | synthesis of both builds at the ASAP7 slow corner, with cell count and worst setup slack of every clock |
| `make pnr` | place and route of each build whole under the stock OpenROAD flow, WC and BC timing with the `dom_clk` insertion delay budgets, and the routed netlists' equivalence with the RTL (outside CI) |
| `make synth-equiv`, `synth-gate-sim`, `synth-gate-test` | synthesized netlists of both builds against the RTL, through reset from unknown values, and in one `lbist` run of the top-level testbench |

`make test` creates the Python environment in `.venv/` from `dv/py/requirements.txt` on first use. Top-level tests are listed in `dv/tests.list` and `dv/tests_bsr.list`, one run a line as `NAME BUILD SEED [PLUSARGS]`. Tests named in `dv/known_failures.list` still run and are reported, but do not fail the run. Lines excluded from coverage are listed in `dv/coverage_exclusions.list`, each with its reason. `.ci/run` runs `make ci-full` when the formal and mutant make fragments are present, and `make ci` otherwise.

## Release

This is release 1.1 of the block. Both builds pass `make pnr` and the netlist checks on the RTL of this release, the known-issues list (`doc/known_issues.rst`) holds no failing test, missed target, data corruption or hang, and sign-off is described in `doc/signoff.rst`.

Release 1.1 differs from 1.0 as follows:

- The clock-controller watchdogs count ticks of one 64-cycle prescaler shared by every domain, and the sequencer finds the last pattern from its window index. The small build now meets its cell target. A watchdog reports 960 to 1023 `bist_clk` cycles after its edge instead of exactly 1023.
- The flush acknowledge of the register-access handshake is a flag that the flush request sets in the engine, so a flush closes only on a flush that began after its request. Before, a reset of a requester in mid-flush could strand that master's accesses until its next reset, or serve an access that the reset had dropped after the flush. The first-access bounds after a reset are restated for it.
- An APB transfer whose setup phase falls in the last cycle of `presetn` now ends with its time-out in cycle 256.
- `make pnr` constrains and reports the insertion delay of every `dom_clk` from `func_clk[d]` and `bist_clk` against the specification's budget at both corners.
- The testbench models `core_in` from the pins, and compressed-scan runs with live pads and boundary-scan updates check it. Reset tests compare the whole register file with the model after every cut, and a bound testbench check watches the held payload of each requester. Two hand-chosen payload faults run in `make mutants`. The access proofs are unbounded for seven of their eight properties, and two unit testbenches sweep the access link over wide clock ratios and time the first request after each reset.

## Measured results

Each figure names the make target that measured it. Targets are those of the specification (`doc/interface.rst`). Known misses and open points are in `doc/known_issues.rst`.

| result | target | large | small | measured by |
|---|---|---|---|---|
| standard cells after synthesis (ASAP7, slow corner) | at most 12,000 / 6,000 | 11,117 | 5,768 | `make synth` |
| worst setup slack at synthesis, bist_clk at 400 MHz | at least 375 ps (15 % of the period) | 483.0 ps | 669.5 ps | `make synth` |
| worst setup slack at synthesis, pclk at 250 MHz | 0 ps or more | 2,228.8 ps | 2,440.2 ps | `make synth` |
| worst setup slack at synthesis, tck at 50 MHz | 0 ps or more | 3,330.2 ps | 2,922.6 ps | `make synth` |
| worst setup slack at synthesis, func_clk at 1.0 GHz | 0 ps or more | 522.4 ps | 516.9 ps | `make synth` |
| nets routed, router DRC violations | all, none | 14,000 of 14,000, 0 | 7,227 of 7,227, 0 | `make pnr` |
| worst setup slack of clocked paths after routing, WC / BC | 0 ps or more | 562.20 / 790.53 ps | 595.80 / 810.04 ps | `make pnr` |
| worst hold slack of clocked paths after routing, WC / BC | 0 ps or more | 58.66 / 28.16 ps | 50.50 / 22.98 ps | `make pnr` |
| `dom_clk` insertion delay from `func_clk[d]`, BC min / WC max | 25 to 200 ps | 47.18 / 122.87 ps | 46.89 / 110.88 ps | `make pnr` |
| `dom_clk` insertion delay from `bist_clk`, BC min / WC max | 50 to 400 ps | 94.83 / 220.36 ps | 97.89 / 222.59 ps | `make pnr` |
| synthesized and routed netlists equal to the RTL | proved | proved | proved | `make synth-equiv`, `make pnr-equiv` |
| synthesized netlist leaves reset from unknown values with every control output known | yes | yes | yes | `make synth-gate-sim` |
| `lbist` run on the synthesized netlist against the model | passes | passes | passes | `make synth-gate-test` |
| isolated APB access, pclk cycles from PSEL | at most 10 | 10 | 10 | `make test` (`apb_latency`) |
| back-to-back APB access, pclk cycles each | at most 14 | 12 | 12 | `make test` (`apb_latency`) |
| first APB access after `presetn` / `bist_rst_n`, pclk cycles from PSEL | at most 21 / 31 | 12 to 16 / 19 to 26 (both builds, both simulators) | | `make test` (`reset_first_access`) |
| worst chain input transition rate at update probability 1/8, 16,384 shifts | at most 7.5 % | 6.76 to 6.99 % | 6.62 to 6.71 % | `make test` (`low_toggle_rate`) |
| mean chain input transition rate with low-toggle off | about 50 % | 49.98 to 50.00 % | 49.98 to 50.00 % | `make test` (`low_toggle_rate`) |
| LBIST run length against 6 + S + P(L + 2S + W) + L | exact | every run | every run | `make test` (`lbist`, RUN_CYCLES) |
| minimum phase separation of the phase shifter outputs (cycles) | at least 4,111 | 88,568,332,018,364 | 358,776,460,562,867 | `make test` (galois check) |
| line and branch coverage of `rtl/` | at least 90 % | 97.8 % of 1,056 lines, 97.9 % of 1,266 branches (both builds merged) | | `make coverage` |
| cover points of the test plan | every bin hit | every bin hit in both builds | | `make coverage` |
| drawn mutants of 30, hand-chosen faults of 2 | at most 2 survivors, every hand-chosen fault killed | 29 killed and 1 proved equivalent, both hand-chosen faults killed | | `make mutants` |
| access-handshake proofs | every task passes | seven properties unbounded, progress bounded at 144 steps | | `make formal` |
| `make ci-full` from a clean clone, 8 cores | half an hour | 20 minutes, 450 passed, 0 failed | | `.ci/run` |

`make pnr` lays out each build whole (both are under 40,000 cells) from one configuration, `syn/config.mk`, and one constraint file, `syn/clb.sdc`, shared by both builds.
