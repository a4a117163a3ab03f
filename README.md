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
| ingress | `bcp_ingress` (24) | input register with TREADY from a flop, 8-entry sorter with 18-bit keys held in place and ordered by rank, lane bound from heartbeats and singles, late drops against the bound, range drops against the run clock, span wait, link timeout, module enable |
| merge | `bcp_merge`, `bcp_merge_node` | 23 registered nodes carrying head, bound and closed flag in 27-bit time, the 32-bit time rebuilt after the root, one single a cycle |
| calibration | `bcp_calib` | 6,144-entry gain and offset SRAM, energy window, offset, 8-entry re-sort on the common sorter |
| coincidence | `bcp_coinc` and `bcp_coinc_*` | recent-singles buffer stored once with narrow copies for the window decisions, prompt and delayed windows, fan, repeat hits with narrow history, the three policies (MAX_ENERGY by a comparison tree), 128-entry delay buffer in two banks with a six-entry prefetch ring, two delayed openers retired in a cycle when the second window is empty, time marks, gate words |
| LOR binning | `bcp_lor` | sinogram view, radial and plane, ToF bins from an edge ladder, word address |
| histogrammer | `bcp_hist`, `bcp_hist_lane` | 32-entry increment FIFO, 8 read-modify-write slots with merging, a slot reused in its apply cycle, write table with forwarding to a word whose write awaits B, saturation |
| list-mode writer | `bcp_list` | 64-entry FIFO, loss markers, bursts into a ring |
| AXI master | `bcp_axi` | round-robin write arbiter, W in AW order, B by ID, read path |
| registers | `bcp_regs` and `bcp_regs_*` | APB3 register map, table windows, run control with a registered run-state copy for every lane and for the merge, calibration, coincidence, LOR, histogram and list units, counters, interrupt |
| top | `bcp_top` | run seed and run clock, reset gating of the handshakes |

The calibration SRAM (a 2048x64 and a 1024x64 single-port macro), the delay
buffer (four 2P 64x32 macros, two a bank) and the list FIFO (two 2P 64x32
macros) are the only SRAM macros. Arrays written once and read many times (the
sorter entries of every lane and of the re-sort, the recent-singles buffer, the
plane table, the ToF edge ladder, the histogram FIFO and write table) are latch
register files behind `bcp_latch_rf`, with one clock gate per row. Every other
array is flops.

## Build and test

The flows use Verilator 5, slang, Yosys with `read_slang`, SymbiYosys, Python 3
and GNU make, with `PDK_ROOT` pointing at the IHP SG13G2 kit and `FLOW_HOME` at
the OpenROAD flow scripts for `make synth`.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys: ordering and exactly-once delivery on a 4-input merge, exactly-once increments and forwarding on a 2-slot tracker |
| `make test` | every test of `dv/tests/tests.list` on its fixed seed, with the TARGET lines of each, and a limit of 1,500 s a test |
| `make test TEST=prompts_rand SEED=11` | one test on one seed, with its full output (`BENCH=` picks the bench where a name repeats) |
| `make test BENCH=coinc` | the tests of one bench on their fixed seeds |
| `make coverage` | the test list on a coverage build of every bench, with the line, branch and cover bin report of `rtl/` |
| `make mutants UNITS="..."` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make synth` | synthesis for IHP SG13G2 with the ABC area script, then `syn/report.sh`: standard-cell area of the flat netlist and of each unit against its limit, the ten worst paths before placement, and a failure on any latch or flop input left untimed |
| `make synth-unit UNIT=bcp_ingress` | one module alone, parameters at their defaults, mapped as in `make synth`: standard-cell area, cells, flops, latches and clock gates, SRAM macros listed apart, and the ten worst paths into flops, macros and outputs at the slow corner, with the port budgets of `syn/constraint.sdc` for a layout unit and 30 % of the period on the ports of any other module, and no wire load, so a path that fails in `make synth` on a high-fanout net can pass here |
| `make ci` | lint, elab, formal, all tests on the coverage build with the coverage check, and the mutant shares, ending with `N passed, N failed` |
| `make gl-test` | `prompts_rand` on seed 11 on the flat netlist of `make synth` in the Verilator testbench |
| `make gl-reset-x` | the netlist of `make synth` in Icarus Verilog from X, with a check that every control output is known after reset, and the same check on the RTL |
| `make pnr UNIT=calib` | the OpenROAD flow for IHP SG13G2 on one layout unit (`ingress`, `merge`, `calib`, `coinc`, `lor`, `hist`, `list`, `regs`) to detailed route and the final report at both corners, then its row of the layout table |
| `make pnr` | every layout unit in turn, then the layout table of all eight |
| `make pnr-report` | the layout table from the flow's reports, failing on a missing report or a line it cannot parse |

CI runs `bash .ci/run`, which installs the packages that the checks use and
calls `make ci`. The full output of every test run is kept in
`build/logs/<bench>-<test>-<seed>.log` (`build/coverage/logs/` for coverage
runs).

## Layout

The block is laid out unit by unit, because it is far larger than one flat
run of the flow can take in reasonable time. One configuration,
`syn/config.mk`, serves every unit, and `UNIT=` picks the design, its SRAM
macros, the die and the placement density. The units are one ingress lane
(`bcp_ingress`), the merge tree, calibration with its two SRAM macros,
coincidence with the four delay-buffer macros, LOR binning, the histogrammer,
the list writer with the AXI arbiter (`syn/bcp_list_axi.v`, a wrapper used only
for layout, with the list FIFO macros) and the register block.

`syn/constraint.sdc` is the one SDC of the block and of every unit. The clock is
15.625 ns. The block's ports get 30 % of the period outside the block as their
maximum delay and 5 % as their minimum. A port between two units is split by
the group of its path, and the file gives each group's share of the period for
the driving unit, for the wires of the top level and for the receiving unit.
Both the slow and the fast corner are analysed, with the SRAM libraries of each
corner and a hold margin of 0.2 ns. `syn/pdn.tcl` joins the macros' VDD!,
VDDARRAY! and VSS! from Metal4 to Metal5 stripes, and `syn/macro_place.tcl`
places the macros at the left of the core with their pins facing the cells.

Timing in every stage of the flow runs without clock reconvergence pessimism
removal, which `syn/sta_setup.tcl` turns off through the flow's `PLATFORM_TCL`.
With it on, OpenSTA carries a separate arrival for each latch of the latch
register files and for every path behind them. On the placed calibration unit
of `make pnr UNIT=calib`, loaded in OpenROAD, this took the path count from
0.20 M to 4.25 M, a full timing update from 2.6 s to 17 s and ten iterations of
hold repair from 2.6 s to 256 s. The flow applies no derating, so the removal
credits nothing, and the setup and hold slacks of all 1,906 endpoints of that
unit were the same either way.

The list unit keeps its pins off the parts of the die edge that its two macros
cover (`PLACE_PINS_ARGS` in `syn/config.mk`), because pins under the bottom
macro made global route fail with overflow.

A unit passes when every net is routed, the router reports no DRC violation and
no setup or hold slack of either corner is negative. The table of
`make pnr-report` shows the setup slack of the slow corner and the hold slack
of the fast corner.

One unit, the list writer with the AXI arbiter, has passed. Every run below
used `make pnr UNIT=x PNR_CORES=2`, with up to nine layouts, a CI run and
`make synth` sharing one machine of 8 cores, so their run times say little
about the flow. `make pnr-report UNIT=list` gives:

| Unit | Cells | Cell area (um2) | Setup slack, slow (ns) | Hold slack, fast (ns) | Router DRC violations | Unrouted nets | Result |
|---|---:|---:|---:|---:|---:|---:|---|
| list | 9,240 | 130,185 | 0.526 | 0.031 | 0 | 0 | pass |

Its setup slack at the fast corner is 1.152 ns and its hold slack at the slow
corner 0.295 ns. The first run of this unit, with the hold repaired to the
common 0.2 ns margin, ended with 8,443 cells, setup 0.484 ns and hold
-0.021 ns, and failed on the `s_hist_wready` output from the arbiter's W
slice, which must hold for 5 % of the period plus the margin. That path met
hold with 0.205 ns after global route, so the routed wires took more than the
margin, and the unit now repairs hold to 0.3 ns (`syn/config.mk`).

The other runs stopped in detailed route or were still in it. Their worst
paths after global route, from the `5_global_route.rpt` report of each
`make pnr UNIT=x` run, timed with the parasitics estimated from the global
routes, are:

| Unit | Cells after synthesis | Setup slack, slow (ns) | Worst setup endpoint | Hold slack, fast (ns) | Worst hold endpoint | State of the run |
|---|---:|---:|---|---:|---|---|
| ingress | 3,810 | -0.55 | `m_single[51]` output, from the sorter's rank flops | 0.21 | a seed time flop | in detailed route |
| merge | 22,341 | 0.03 | `s_ready[22]` output, from the `s_valid[23]` input | 0.21 | a node's single flop | stopped after 85 minutes in the first detailed-route iteration |
| calib | 7,362 | 0.00 | a re-sort latch row | 0.20 | `m_single[6]` output | in detailed route |
| coinc | 47,394 | 0.00 | a recent-singles latch row | 0.20 | a prompt-side entry flop | in detailed route |
| lor | 11,259 | 0.00 | a plane-table latch row | 0.17 | `lut_rdata[1]` output | in detailed route |
| hist | 10,733 | 0.00 | a write-table latch row | 0.21 | a slot count flop | in detailed route |
| regs | 7,751 | 0.17 | `list_size[31]` output, from its APB register | 0.08 | `lane_run_state[17]` output, from a run-state copy | stopped in its last detailed-route pass |

A latch row shows 0.00 because its input borrows time from the next stage.
The merge run used the SDC before the `request` and `decided` port groups
and ran with the pessimism removal on, and the merge RTL has not changed
since. Every other row is from this release's RTL, SDC and flow settings.
The ingress
lane fails setup on its head output, which leaves for the merge leaf in 38 %
of the period, and it needs an RTL change. The merge's detailed route had
4,173 violations at 30 % of its first iteration, so its next run needs a
lower placement density.

Timing repair took less than 20 s in each stage of every run with the
pessimism removal off, against 2,421 s in clock tree synthesis and 2,149 s
after global route in the earlier calibration run with it on. Most of the
time before detailed route now goes to the router's pin access, 11 to 44
minutes a unit on the loaded machine.

## Gate-level checks

`make gl-test` and `make gl-reset-x` run on the netlist that `make synth`
leaves in `build/synth/results/ihp-sg13g2/bcp_top/base/1_2_yosys.v`, and fail
when it is missing. They are not part of `make ci`. `GL_NETLIST=` names another
netlist, and `GL_TEST=` and `GL_SEED=` pick another test of the top bench.

For `make gl-test`, Yosys builds every standard cell from the function in its
typical-corner Liberty file, flattens the cells into `build/gl/bcp_top_flat.v`
and keeps the SRAM macros and the clock gates as instances. The Liberty file
describes `sg13g2_lgcp_1` by a statetable, which `read_liberty` skips, so
`dv/gl/sg13g2_lgcp_1.v` models it as a latch that is transparent while CLK is
low, followed by an AND gate. Flops come out as edge-triggered registers with
their reset pins (tied inactive in this netlist), and `sg13g2_dlhq_1` comes out
as a latch transparent while GATE is high. The macros have behavioral models in
`dv/gl/` with the port names of the PDK macros. The output register is loaded
at the clock edge when MEN and REN are high and holds otherwise, and a write
applies the bit mask. The Verilator build in `build/gl/tb` defines
`BCP_GATE_LEVEL` and binds only the AXI4-Stream, AXI4 and APB checkers, because
the units that the other checkers, the coverage and the stall monitor are
bound to do not exist in a flat netlist. The scoreboard, the models and the
expected words are those of the RTL build.

For `make gl-reset-x`, Icarus Verilog reads the netlist with the PDK cell models
and the macro models of `dv/gl/`, so every flop, latch and SRAM word starts at X.
`dv/gl/bcp_gl_reset_tb.sv` holds `rst_n` low for 4 cycles with every input idle.
In reset cycles 1 to 3 it checks that every `s_axis_tready`, `m_axi_awvalid`,
`m_axi_wvalid`, `m_axi_bready`, `m_axi_arvalid`, `m_axi_rready` and
`s_apb_pready` is 0. The first reset cycle is not checked, because the state is
X until its closing edge. In each of the 16 cycles after `rst_n` rises, starting
with the first, it checks that these outputs are 0 or 1:

- `s_axis_tready` of all 24 links
- `m_axi_awvalid`, `m_axi_wvalid`, `m_axi_bready`, `m_axi_arvalid` and `m_axi_rready`
- `s_apb_pready` and `s_apb_pslverr`
- `irq`

It prints every output that is X, Z or not low in reset and fails. The same
testbench runs first on the RTL with the behavioral RAMs.

`make gl-reset-x` was run on the netlist of `make synth` of this release
(366,073 cells). `make gl-test` was last run on the netlist of the previous
release (369,155 cells), before the timing changes of the histogrammer,
coincidence, sorter and calibration units and the held gate levels, and its
run on this release's netlist had not finished when the release was made.

| Target | Netlist | Result | Time on this machine |
|---|---|---|---|
| `make gl-test` | previous release | `prompts_rand` seed 11 passed, 38,676 cycles, 2,531 singles and 1,218 list words checked by the scoreboard | about 30 minutes while other builds ran, most of it the C++ compile at -O1, the run 25 s |
| `make gl-reset-x` | this release | passed on the RTL and on the netlist, 31 outputs low in reset and 32 known in the 16 cycles after it | 2 minutes |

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
| Singles lost at 48.8 Mcps, 2.0 M singles, bursts to 4 Mcps a module | none lost at the link buffers, DROPPED 0, SORTER_OVERFLOWS 0 | 0 | `make ci` (`stress48`, seed 1) |
| Histogram increments sustained in the same run | 9.43 M/s of 9.43 M/s offered | 8 M/s | `make ci` (`stress48`, seed 1) |
| Cycles in which the LOR and histogram path holds an event word of the coincidence unit, same run | 3,304 | 0 | `make ci` (`stress48`, seed 1) |
| Delayed count, uncorrelated 2.0 M singles at 48.4 Mcps | 135,905 against 135,257 expected, 0.48 % off | within 5 % | `make ci` (`stress48`, seed 1) |
| Prompt and delayed decisions at a 64 Mcps burst | 60.3 M/s each for 62.5 Mcps offered, 108 singles lost at the link buffers | the offered rate | `make ci` (`stress48`, seed 1) |
| Coincidence unit alone under TAKE_ALL_GOODS | 1.0000 singles a cycle at MIN_MOD_SEP 6, 0.9992 at MIN_MOD_SEP 1 | 1 | `make ci` (`rate_take_all_fan` and `rate_take_all` of the coincidence bench) |
| Histogrammer capacity, random words, 40-cycle reads, 30 % backpressure | 12.34 M increments/s | 8 M/s | `make ci` (`throughput` of the histogram bench) |
| One word incremented back to back, same memory | 22.87 M increments/s | 8 M/s | `make ci` (`hot_word` of the histogram bench) |
| Standard-cell area of the flat netlist, SRAM macros excluded | 3.85 mm2 in 366,073 cells, of which 1.43 mm2 buffers | 2.0 mm2 | `make synth` |
| Sum of the units, each mapped flat on its own | 2.75 mm2 | 1.93 mm2 | `make synth` |
| SRAM macros | 1.07 mm2 in 8 macros | | `make synth` |
| Worst setup slack, slow corner, before placement | -2.41 ns (histogrammer), -1.23 ns (coincidence), -0.28 ns (calibration), every other unit 0 or above | 0 | `make synth` |
| Lines of `rtl/` hit by the test list | 917 of 918 (99.9 %) | 90 % | `make ci` (coverage report) |
| Branches of `rtl/` hit by the test list | 536 of 536 (100 %) | 90 % | `make ci` (coverage report) |
| Cover bins hit | 36 of 36 | all | `make ci` (coverage report) |
| Mutants of `dv/mutants/mutants.tsv` killed | 29 of 30, and one waived as proved equivalent by eqy | every row killed or proved equivalent, at most two waived | `make ci` (mutants) |

Per unit, `make synth` gives the areas below, each unit mapped flat on its own
with the same ABC area script. A lane is the largest item, and most of it is
its sorter with the latch register file.

| Unit | Area | Limit |
|---|---|---|
| ingress, 24 lanes | 1.191 mm2 (49,605 um2 a lane) | 0.72 mm2 (30,000 um2 a lane) |
| merge | 0.271 mm2 | 0.24 mm2 |
| calibration | 0.103 mm2 | 0.11 mm2 |
| coincidence | 0.602 mm2 | 0.29 mm2 |
| LOR binning | 0.189 mm2 | 0.18 mm2 |
| histogrammer | 0.167 mm2 | 0.18 mm2 |
| list writer | 0.053 mm2 | 0.05 mm2 |
| AXI arbiter | 0.040 mm2 | 0.04 mm2 |
| registers | 0.111 mm2 | 0.10 mm2 |
| top glue | 0.026 mm2 | 0.02 mm2 |

`make formal` proves ordering and exactly-once delivery on a 4-input merge by
k-induction at depth 4, and exactly-once increments with the forwarding and
write-table invariants on a 2-slot tracker by k-induction at depth 4. Each of
these properties is also a concurrent assertion in `dv/checkers/bcp_merge_checker.sv`
and `dv/checkers/bcp_hist_checker.sv`, which run in every Verilator test.

## Known issues

`stress48` and the coincidence bench's `rate_take_all` are in
`dv/tests/known_issues.list`. They run in CI, and their failure is reported
without failing it.

| Issue | Detail |
|---|---|
| Forced sorter release at 48 Mcps | Target (a) of `stress48` passes on seed 1 in this release: no single is lost at the link buffers, none is dropped and no sorter is forced to release (SORTER_OVERFLOWS 0). Runs of an earlier release on seeds 101 to 104 gave 1 or 2 forced releases each, and seed 101 lost 4 singles at the link buffers. Those seeds have not been run on this release, so a forced release at 48 Mcps is not ruled out. |
| Coincidence unit held by the histogram path | In the correlated run of `stress48` on seed 1 the LOR and histogram path holds an event word of the coincidence unit for 3,304 cycles (target 0), although the increment rate is met. Almost every increment of that run goes to a word of its own, so every one costs a DRAM read, and in the held cycles all 8 slots are waiting for read data, about 45 cycles each. No stall at all would need more reads in flight than the 8 slots allow. |
| Decision rate at 64 Mcps | At the 64 Mcps burst of `stress48` the block makes 60.3 M prompt and 60.3 M delayed decisions a second for 62.5 Mcps offered, and 108 singles are lost at the link buffers. The coincidence unit alone takes one single a cycle at the scanner's MIN_MOD_SEP of 6, and 0.9992 at MIN_MOD_SEP 1 (`rate_take_all`), where bursts of pairs meet the output's limit of one word a cycle. |
| Area above target | After two rounds of area work `make synth` gives 3.85 mm2 of standard cells for the flat netlist against 2.0 mm2, of which 1.43 mm2 are buffers that ABC's area script inserts for the wire-load model that the flat design's size selects (500k, about 141 um a net). The best figure, 3.65 mm2, came before the coincidence unit's delay buffer was split into two banks with a six-entry prefetch ring to close its timing, which raised that unit from 0.58 to 0.64 mm2. The work covered latch register files for the sorters, the recent-singles buffer, the plane table, the edge ladder and the histogram FIFO and write table, the rank-ordered sorter, 27-bit merge times, one recent-singles buffer, run-state copies and payload flops without reset. The units sum to 2.75 mm2, and ingress, merge, coincidence, LOR, list, registers and glue are over their limits. |
| Timing not met before placement | `make synth` reports negative setup slack at the slow corner before placement in three units: the histogrammer (-2.41 ns, a registered tail-holder flag with a fanout of 256 into the write table's data), the coincidence unit (-1.23 ns, the delay buffer's head slot into the delayed result queue) and the calibration unit (-0.28 ns, the re-sort's rank update). The flat netlist is timed with the wire-load model that its size selects and the area script sizes no cell for timing. In the unit layouts all three units met setup at the slow corner after global route (see Layout), but none of the three has a final report yet. |
| Layout incomplete | Only the list writer with the AXI arbiter has passed `make pnr`, on its second run. After global route the ingress lane fails setup by 0.55 ns on its head output to the merge leaf, which needs an RTL change; every other unit met setup at the slow corner and hold at the fast corner there (the register block with 0.08 ns of hold). The merge, calibration, coincidence, LOR, histogram and register block runs have no final report, and the merge's detailed route needs a lower placement density. The SDC's 5 % minimum output delay with the 0.2 ns hold margin puts hundreds of hold buffers on the registered outputs of each unit. |
| Gate input in the drain | The gate inputs are held at their level through the drain, so an edge in the drain gives no gate word and does not delay DONE (`gate_toggle_drain`). An input that changed level in the drain shows that change once the drain has ended. If RUN = 1 takes effect within about 3 cycles of DONE, the change can become a gate word at the start of the new run, as the specification allows for edges near the start of a run. The gate unit serves the lowest input first, so an input that toggles every cycle (pulses shorter than the two cycles the specification requires) takes every gate word and the edges of the other inputs merge. The top-level scoreboard expects only edges at least 8 cycles before RUN = 0 takes effect, while the RTL records edges up to 3 cycles before it, so an edge 4 to 8 cycles before RUN = 0 would be reported as an error; no test puts one there. |
| LIST_HEAD in IDLE | LIST_HEAD keeps its value from reset or from the last run until the next run starts. Writing LIST_TAIL in IDLE therefore compares it with that stale head, so after reset a write of LIST_TAIL = 0x80 with LIST_IRQ_LEVEL = 8 sets the list-level interrupt with no word written. LIST_SIZE can also be lowered in IDLE below the last run's LIST_HEAD, which then reads beyond the ring until the next run starts. Both follow the specification's text, which does not define LIST_HEAD in IDLE. |
| Testbench gaps | No top-level test checks the round-robin choice between list and histogram writes on the AXI master (it cannot be seen at the ports), a LIST_TAIL write in the cycle the list writer checks its room, an APB read in the cycle its counter counts, a counter wrap, or the reserved bits of RUN. `settings_rand`, `counters_all` and `stress48` do not score SORTER_OVERFLOWS against the model, and `counters_all` checks DELAY_OVERFLOWS only for being non-zero; `sorter_overflow`, `sorter_bursts` and `delay_buffer_full` score both exactly. `settings_rand` and `random_geometry` reach the ends of the register ranges only by chance, and `settings_extremes` and `hist_geometry_edges` set them directly. |
| CI time | `bash .ci/run` from a clean clone took 68 minutes on this machine while up to nine layouts, `make synth` and a gate-level build ran beside it: lint, elab and formal about a minute together, the builds and the test list on the coverage build 42.5 minutes (`stress48` alone about 20 minutes), and the mutants 24 minutes. It ended with 153 passed, 0 failed. The previous release's run took 49 minutes with one gate-level build beside it. The aim is 30 minutes. |
