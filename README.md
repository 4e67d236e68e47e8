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

This is release 1.3 of the block. Both builds pass `make pnr` and the netlist checks on the RTL and constraints of this release, the known-issues list (`doc/known_issues.rst`) holds no failing test, missed target, data corruption or hang, and sign-off is described in `doc/signoff.rst`.

Release 1.3 differs from 1.2 as follows:

- A clock controller reports capture done to the engine until its fast side has also been seen idle again, or has been seen to leave test mode. Done and idle change at one `func_clk` edge but can cross a cycle apart, and the slow gate opens on idle. Before, with SE_SETTLE 0, a handshake taken as closed in the last window cycle could leave that domain without its pulse in the first shift cycle, so a good core failed without CAPTURE_TIMEOUT. The capture watchdog's fall uses the same report.
- New top-level tests sweep the capture window around the least length that completes, in LBIST (`capture_close_shift`) and compressed scan (`cs_capture_close_shift`), with a pulse check of every cycle. The clock controller's assertions and its proof check that a shift in acknowledged test mode with no capture open and no fault opens the slow gate.
- `make mutants` fails on a compile that times out or is killed and keeps the row, gives compiles their own limit, and fails on any survivor without a proof or waiver. Rows m05 and m14, which had left the table on compile time-outs, are back and killed.
- The specification corrects the TAP access bound, the ERROR status code, the compressed-scan init cycles and the table of resets in mid-access, gives the capture handshake's length as a bound, and closes several gaps around STOP, empty windows and the port descriptions.

## Measured results

Each figure names the make target that measured it. Targets are those of the specification (`doc/interface.rst`). Known misses and open points are in `doc/known_issues.rst`.

| result | target | large | small | measured by |
|---|---|---|---|---|
| standard cells after synthesis (ASAP7, slow corner) | at most 12,000 / 6,000 | 11,107 | 5,878 | `make synth` |
| worst setup slack at synthesis, bist_clk at 400 MHz | at least 375 ps (15 % of the period) | 617.0 ps | 483.9 ps | `make synth` |
| worst setup slack at synthesis, pclk at 250 MHz | 0 ps or more | 2,306.2 ps | 2,179.5 ps | `make synth` |
| worst setup slack at synthesis, tck at 50 MHz | 0 ps or more | 3,329.3 ps | 2,922.5 ps | `make synth` |
| worst setup slack at synthesis, func_clk at 1.0 GHz | 0 ps or more | 581.5 ps | 571.5 ps | `make synth` |
| worst crossing slack at synthesis against the specification's bounds | 0 ps or more | 282.4 ps (into func_clk) | 273.9 ps (into func_clk) | `make synth` |
| nets routed, router DRC violations | all, none | 14,071 of 14,071, 0 | 7,208 of 7,208, 0 | `make pnr` |
| worst setup slack of the paths within each clock after routing, WC / BC | 0 ps or more | 608.40 / 815.55 ps | 547.71 / 793.18 ps | `make pnr` |
| worst hold slack of the paths within each clock after routing, WC / BC | 0 ps or more | 67.88 / 31.55 ps | 57.91 / 24.93 ps | `make pnr` |
| worst crossing path after routing, delay against its required time (the bound less setup), WC / BC | within the specification's bound | 171.00 / 460.14 and 78.55 / 485.65 ps | 166.65 / 467.65 and 76.73 / 486.97 ps | `make pnr` |
| `dom_clk` insertion delay from `func_clk[d]`, BC min / WC max | 25 to 200 ps | 46.93 / 114.22 ps | 46.81 / 111.23 ps | `make pnr` |
| `dom_clk` insertion delay from `bist_clk`, BC min / WC max | 50 to 400 ps | 98.50 / 221.82 ps | 93.00 / 217.95 ps | `make pnr` |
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
| line and branch coverage of `rtl/` | at least 90 % | 97.8 % of 1,068 lines, 97.9 % of 1,281 branches (both builds merged) | | `make coverage` |
| cover points of the test plan | every bin hit | every bin hit in both builds | | `make coverage` |
| drawn mutants (32 rows), hand-chosen faults of 12 | every survivor proved equivalent or waived, at most 2 waived, every hand-chosen fault killed | 31 killed and 1 proved equivalent, all 12 hand-chosen faults killed | | `make mutants` |
| access-handshake proofs | every task passes | seven properties unbounded, progress bounded at 144 steps | | `make formal` |
| access-handshake progress with the free synchronizer latency | proved | unbounded, APB 23 minutes, TAP 18 minutes (outside CI) | | `make formal-proof-access.apb_progress_lemmas`, `make formal-proof-access.tap_progress_lemmas` |
| `make ci-full` from a clean clone, 8 cores | half an hour | 17 minutes, 610 passed, 0 failed | | `.ci/run` |

`make pnr` lays out each build whole (both are under 40,000 cells) from one configuration, `syn/config.mk`, and one constraint file, `syn/clb.sdc`, shared by both builds.
