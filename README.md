# Browallia-CP

Browallia-CP is the coincidence processor of a 24-module MRI-compatible brain
PET insert. It takes singles from 24 detector modules over AXI4-Stream, sorts
each link and merges the lanes into one time-ordered stream, calibrates the
singles, pairs them in a prompt and a delayed window, and writes list-mode words
and ToF sinogram increments to DRAM over one AXI4 master. It is Verilog-2005 for
IHP SG13G2 at 64 MHz, with a class-based SystemVerilog testbench in Verilator.

```
 24 x AXI4-Stream                                                 AXI4 master
    |                                                                  ^
 [ingress x24] -> [merge tree] -> [calib] -> [coinc] -+-> [lor] -> [hist] -+
   input register,  23 nodes       SRAM,      prompt,  |                    |
   sorter, bounds                  re-sort    delayed  +-> [list] ---------+-> [axi]
                                              marks, gates
 APB3 <-> [regs]                                   gate_in[3:0] -> [coinc]
```

The specification is `doc/interface.rst`, and the design review table is
`doc/design_review.rst`. Software uses `sw/bcp_regs.h`.

## Features

| Unit | Module | Contents |
|---|---|---|
| ingress | `bcp_ingress` (24) | input register, 8-entry sorter with 18-bit time, lane bound from heartbeats and singles, late and range drops, span wait, link timeout, module enable |
| merge | `bcp_merge`, `bcp_merge_node` | 23 registered nodes carrying head, bound and closed flag, one single a cycle |
| calibration | `bcp_calib` | 6,144-entry gain and offset SRAM, energy window, offset, 8-entry re-sort |
| coincidence | `bcp_coinc` | prompt and delayed windows, fan, repeat hits, the three policies, 128-entry delay buffer, time marks, gate words |
| LOR binning | `bcp_lor` | sinogram view, radial and plane, ToF bins from an edge ladder, word address |
| histogrammer | `bcp_hist` | 32-entry increment FIFO, 8 read-modify-write slots with merging, write table, saturation |
| list-mode writer | `bcp_list` | 64-entry FIFO, loss markers, bursts into a ring |
| AXI master | `bcp_axi` | round-robin write arbiter, W in AW order, B by ID, read path |
| registers | `bcp_regs` | APB3 register map, table windows, run control, counters, interrupt |

The calibration SRAM (a 2048x64 and a 1024x64 single-port macro), the delay
buffer (two 2P 256x32 macros) and the list FIFO (two 2P 64x32 macros) are the
only SRAM macros. Every other array is flops.

## Build and test

The flows use Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3
and GNU make, with `PDK_ROOT` pointing at the IHP SG13G2 kit and `FLOW_HOME` at
the OpenROAD flow scripts for `make synth`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys: ordering on a 4-input merge, and the 2-slot tracker |
| `make test` | every test of `dv/tests/tests.list` on its fixed seed, with the TARGET lines of each |
| `make test TEST=prompts_rand SEED=11` | one test on one seed, with its full output (`BENCH=` picks the bench where a name repeats) |
| `make coverage` | the test list on a coverage build of every bench, with the line, branch and cover bin report of `rtl/` |
| `make mutants UNITS="..."` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make synth` | synthesis for IHP SG13G2 with the ABC area script, then `syn/report.sh`: standard-cell area of the flat netlist and of each unit against its limit, the ten worst paths before placement, and a failure on any latch or flop input left untimed |
| `make synth-unit UNIT=bcp_ingress` | one module alone, parameters at their defaults, mapped as in `make synth`: standard-cell area, cells, flops, latches and clock gates, SRAM macros listed apart |
| `make ci` | lint, elab, formal, all tests on the coverage build with the coverage check, and the mutant shares, ending with `N passed, N failed` |

CI runs `bash .ci/run`, which installs the packages that the checks use and
calls `make ci`. The full output of every test run is kept in
`build/logs/<bench>-<test>-<seed>.log` (`build/coverage/logs/` for coverage
runs).

## Coverage

`make coverage` builds every bench again under `build/coverage/` with
`--coverage-line --coverage-user`, runs the test list, merges the data files
with `verilator_coverage` and reports `rtl/` per file and in total. It fails
when lines or branches are below 90 % or when a cover bin was never hit. The
merged data, the annotated sources and a list of the lines and branches not
hit are left in `build/coverage/`.

Verilator 5.052 has two kinds of point under `--coverage-line`. A line point
is a block of statements and spans the source lines of that block. The line
figure counts source lines, and a line is hit when a block that spans it has
run. Case items and the arms of an else-if chain are line points in this
version. A branch point is one arm of an `if` (an `if` without `else` gets a
point for the implied else) or of a `?:` operator, and the branch figure
counts arms. Continuous assignments carry no point. Points at one source
position are merged over instances and benches. Every exclusion is a row of
`dv/coverage/exclusions.tsv` with its reason.

The cover bins are sampled at the ports of `bcp_top` and at the ports of its
unit instances, never inside a unit.

| Bin | Hit when |
|---|---|
| `wrap_cg` inside prompt window | a single at the `coinc` input lies at most COINC_WIN after one of the 8 singles before it, and its 32-bit time is numerically smaller |
| `repeat_cg` same crystal | one of the 8 singles before it has the same global crystal and lies at most COINC_WIN before it |
| `edge_cg` at edge, one past edge | one of the 8 singles before it lies exactly COINC_WIN (or COINC_WIN + 1) before it |
| `window_cg` policy x multiplicity | a prompt window, rebuilt from the `coinc` input by the opener and follower rules of the specification, closes with one follower, with two to eight, or with a ninth single inside its range, under each POLICY |
| `silence_cg` | an enabled link takes no word for 6,400 cycles of a run while the other links take at least 1,000 singles |
| `same_word_cg` read in flight, write awaiting B | two consecutive increments at the `hist` input name one word while a read of it (or a write of it awaiting B) is outstanding |
| `stop_cg` | the run state goes from RUNNING to DRAINING with at least 16 singles taken on the links in the 64 cycles before |
| `full_cg` delay buffer | `coinc` pulses `delay_overflow` |
| `full_cg` list ring | LIST_HEAD moves to within 128 bytes of a full ring, or to exactly LIST_SIZE - 8 unread bytes |
| `lane_cg` link timeout | a lane times out |
| `lane_cg` range, late and closed-lane drops | a lane drops a word. It counts as a range drop when one of the last two singles of the link lies 2^24 LSB or more from a run clock rebuilt from the first word of the run, as a closed-lane drop when the lane timed out earlier in the run, and as late otherwise |
| `axi_error_cg` | an error response on B with ID 0 (list), on B with ID 1 (histogram) or on R |
| `reset_cg` | `rst_n` falls while running with link words in the last 64 cycles, while draining, or with an AXI transaction outstanding |

## Measured results

| Figure | Result | Target | Measured by |
|---|---|---|---|
| Singles lost at 48.9 Mcps, 2.0 M singles, bursts to 4 Mcps a module | 0 (no link overflow, DROPPED 0, SORTER_OVERFLOWS 0) | 0 | `make test TEST=stress48 SEED=1` |
| Histogram increments sustained in the same run | 9.43 M/s of 9.43 M/s offered | 8 M/s | `make test TEST=stress48 SEED=1` |
| Cycles in which the LOR and histogram path holds an event word of the coincidence unit, same run | 6,265 | 0 | `make test TEST=stress48 SEED=1` |
| Delayed count, uncorrelated 2.0 M singles, TAKE_ALL_GOODS | 135,519 against 135,373 predicted (0.11 %) | within 5 % | `make test TEST=stress48 SEED=1` |
| Decisions at a 64 Mcps burst, TAKE_ALL_GOODS | 52.9 M prompt and 52.9 M delayed a second, singles lost at the links | 64 M/s | `make test TEST=stress48 SEED=1` |
| Histogrammer capacity, 40-cycle reads, 30 % backpressure | 12.05 M increments/s | 8 M/s | `make test TEST=throughput BENCH=hist` |
| Standard-cell area, SRAM macros excluded | 5.35 mm2 (3.32 mm2 in a hierarchical mapping without buffers) | 2.0 mm2 | `make synth` |
| SRAM macros | 1.05 mm2 in 6 macros | | `make synth` |
| Worst setup slack, slow corner, before placement | -15.3 ns | 0 | `make synth` |
| Lines of `rtl/` hit by the test list | 782 of 783 (99.9 %) | 90 % | `make coverage` |
| Branches of `rtl/` hit by the test list | 458 of 458 (100 %) | 90 % | `make coverage` |
| Cover bins hit | 34 of 36 | all | `make coverage` |

Per unit, `make synth` maps ingress (24 lanes) to 1.75 mm2, merge 0.28, calib
0.13, coinc 0.46, lor 0.28, hist 0.21, list 0.06, axi 0.04 and regs 0.11,
without buffers. `make formal` proves ordering and exactly-once delivery on a
4-input merge by k-induction at depth 4, and checks exactly-once increments on
a 2-slot tracker to depth 16. Of the 30 mutants of `dv/mutants/mutants.tsv`, 27
run in CI and all are killed but one that is waived as equivalent.

## Known issues

| Issue | Detail |
|---|---|
| Area above target | `make synth` gives 5.35 mm2 of standard cells (3.32 mm2 in a hierarchical mapping without buffers) against 2.0 mm2. Applied so far: SRAM macros for the three named arrays, payload flops without reset, the 18-bit sorter time. The latch register files for small arrays, a narrower coincidence buffer and a smaller ingress lane are not done. |
| Timing not met | After two rounds of re-pipelining (coincidence unit, ingress input register, registered plane-table address, run-state flags), `make synth` reports -15.3 ns at the slow corner before placement (first run -41.9 ns). The worst paths are the 256:1 read of the LOR plane table, a flop array whose address bits drive about 580 loads unbuffered (-15.3 ns), the coincidence repeat-hit check into the delay-buffer write (-10.2 ns) and the run-state net of the register block into the merge and ingress (-4.1 ns). No placement was run, so the buffering of high-fanout nets is not reflected. |
| Decision rate at 64 Mcps | The coincidence unit sustains about 0.83 singles a cycle under TAKE_ALL_GOODS, so a 64 Mcps burst backs up into the link buffers (`stress48`, target d). KILL_MULTIPLES and MAX_ENERGY reach 63.1 M/s. `stress48` is listed in `dv/tests/known_issues.list` and runs in CI without failing it. |
| Coincidence unit held by the histogram path | A monitor bound to `bcp_top` counts the cycles in which `coinc` offers an event word that it cannot hand over while `lor` is not ready. `stress48` counts 6,265 such cycles in its correlated run (about 0.24 % of the run) against a target of 0, so target (b) fails although the increment rate is met. |
| One hot histogram word | Increments that all hit one word are served at about one per 30 cycles, because a word is held while its write awaits B. A source that concentrates on one word backpressures the links, which can then overflow. |
| Calibration mutant share not in CI | Mutant M26 survives. Analysis shows it differs only in a state that cannot be reached, but neither eqy nor mcy has proved it, and the two allowed waivers are taken by M07 and M27. |
| Tracker proof bounded | The exactly-once property of the 2-slot tracker is checked to depth 16 only. An unbounded proof with abc pdr did not finish. |
| File length | `rtl/bcp_coinc.v` has about 1,000 lines and is not yet split. |
| Not run | `make pnr` and the gate-level simulation from X are not set up. |
| CI time | On a shared and heavily loaded machine (load average near 30 on 8 cores) the stages took: lint 18 s, elab 37 s, formal 14 min, tests with coverage 11 min with the benches already built (`stress48` alone 10.5 min on the coverage build, the common bench build 8 min when it is needed) and mutants 31 min, of which mutant M19 ran into its 900 s limit. The aim is 30 minutes. `make ci` already runs the tests once, on the coverage build, for both checks. The two sby runs of `make formal` can run at the same time, the 15 common bench models can share one build, and `stress48` can move to the head of `dv/tests/tests.list` so that it does not run alone at the end. |
| Cover bins missed | No test gets a write error response for the histogram (every test that injects errors into the histogram region fails the read first, and the write is skipped), and no test resets the block while it drains. `make coverage` and `make ci` fail on these bins until such tests exist. |
