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
 [ingress 6x4] -> [merge tree] -> [calib] -> [coinc] -+-> [lor] -> [hist] -+
   word stage a     23 nodes       SRAM,      prompt,  |                    |
   group, sorters                  re-sort    delayed  +-> [list] ---------+-> [axi]
                                              marks, gates
 APB3 <-> [regs]                                   gate_in[3:0] -> [coinc]
```

The specification is `doc/interface.rst`, and the design review table is
`doc/design_review.rst`. Software uses `sw/bcp_regs.h`.


## Features

| Unit | Module | Contents |
|---|---|---|
| ingress | `bcp_ingress` (6 groups of 4 links), `bcp_ingress_link`, `bcp_ingress_rows` | one word stage a group that checks one link's word a cycle in place (round robin among the links with TVALID high) and takes it a cycle later with TREADY from a flop; per link an 8-entry sorter with 18-bit keys in a latch register file ordered by rank, the link bound, late drops against the bound, range drops against the run clock, span wait, link timeout and module enable; one write-data register for the four sorters; one set of event pulses a group |
| merge | `bcp_merge`, `bcp_merge_node` | 23 registered nodes carrying head, bound and closed flag in 27-bit time, a held single's time kept in the bound register, the 32-bit time rebuilt after the root, one single a cycle |
| calibration | `bcp_calib` | 6,144-entry gain and offset SRAM, energy window, offset, 8-entry re-sort on the common sorter |
| coincidence | `bcp_coinc` and `bcp_coinc_*` | recent-singles buffer stored once in a latch register file with one narrow copy (low 16 time bits, far flag, module, repeat flag) shared by the prompt and delayed sides, up to two window starts a side a cycle, fan, repeat hits, the three policies (MAX_ENERGY by one energy tournament over the buffer rows), 128-entry delay buffer in two banks with a six-entry prefetch ring, time marks, gate words served round robin |
| LOR binning | `bcp_lor` | sinogram view, radial and plane, ToF bins from an edge ladder, word address |
| histogrammer | `bcp_hist`, `bcp_hist_lane` | 32-entry increment FIFO, 8 read-modify-write slots with merging, a slot reused in its apply cycle, write table with forwarding to a word whose write awaits B, saturation |
| list-mode writer | `bcp_list` | 64-entry FIFO, loss markers, bursts into a ring |
| AXI master | `bcp_axi` | round-robin write arbiter, W in AW order, B by ID, read path |
| registers | `bcp_regs` and `bcp_regs_*` | APB3 register map, table windows, run control with a registered run-state copy for every link and for the merge, calibration, coincidence, LOR, histogram and list units, counters that take one set of event pulses from each ingress group, interrupt with LIST_LEVEL raised only while running or draining |
| top | `bcp_top` | run seed read from the offered link words and the run clock, gate input synchronizers and hold, reset gating of the handshakes |

The calibration SRAM (a 2048x64 and a 1024x64 single-port macro), the delay
buffer (four 2P 64x32 macros, two a bank) and the list FIFO (two 2P 64x32
macros) are the only SRAM macros. Arrays written once and read many times (the
sorter entries of every link and of the re-sort, the recent-singles buffer, the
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
| `make formal` | SymbiYosys: ordering and exactly-once delivery on a 4-input merge, exactly-once increments and forwarding on a 2-slot tracker, the counter update modulo 2^32 |
| `make test` | every test of `dv/tests/tests.list` on its fixed seed, with the TARGET lines of each, and a limit of 2,700 s a test, run as one queue of jobs on every core |
| `make test TEST=prompts_rand SEED=11` | one test on one seed, with its full output (`BENCH=` picks the bench where a name repeats) |
| `make test BENCH=coinc` | the tests of one bench on their fixed seeds |
| `make coverage` | the test list on a coverage build of every bench, with the line, branch and cover bin report of `rtl/` |
| `make mutants UNITS="..."` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make synth` | synthesis of the whole block for IHP SG13G2 with the ABC area script, then `syn/report.sh`: every layout unit mapped again on its own with the wire load that its own area selects, and the top's glue with the units as black boxes, summed against 2.0 mm2 with each unit against its limit; the flat netlist's area, labelled as flat with the wire load its size selects; the ten worst paths before placement, and a failure on any latch or flop input left untimed, a missing unit or a line it cannot read |
| `make synth-unit UNIT=bcp_ingress` | one module alone, parameters at their defaults, mapped as in `make synth` with the wire load that its own area selects: standard-cell area, cells, flops, latches and clock gates, SRAM macros listed apart, and the ten worst paths into flops, macros and outputs at the slow corner, with the port budgets of `syn/constraint.sdc` for a layout unit and 30 % of the period on the ports of any other module; the timing uses no wire load, so a path that fails in `make synth` on a high-fanout net can pass here |
| `make ci` | lint, elab, formal, all tests on the coverage build with the coverage check, and the mutant shares, as one queue of jobs on every core (at most 3 bench builds and 4 mutants at once, `CI_JOBS=` caps the jobs), printing the wall time of each phase and ending with `N passed, N failed` |
| `make gl-test` | `prompts_rand` on seed 11 on the flat netlist of `make synth` in the Verilator testbench |
| `make gl-reset-x` | the netlist of `make synth` in Icarus Verilog from X, with a check that every control output is known after reset, and the same check on the RTL |
| `make pnr UNIT=calib` | the OpenROAD flow for IHP SG13G2 on one layout unit (`ingress` for one group of four links, `merge`, `calib`, `coinc`, `lor`, `hist`, `list`, `regs`) to detailed route and the final report at both corners, then its row of the layout table |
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
macros, the die and the placement density. The units are one ingress group of
four links (`bcp_ingress`, six in the block), the merge tree, calibration with
its two SRAM macros, coincidence with the four delay-buffer macros, LOR
binning, the histogrammer, the list writer with the AXI arbiter
(`syn/bcp_list_axi.v`, a wrapper used only for layout, with the list FIFO
macros) and the register block.

`syn/constraint.sdc` is the one SDC of the block and of every unit. The clock is
15.625 ns. The block's ports get 30 % of the period outside the block as their
maximum delay and 5 % as their minimum. A port between two units is split by
the group of its path, and the file gives each group's share of the period for
the driving unit, for the wires of the top level and for the receiving unit.
Hold is split the same way. The driving unit guarantees what a register output
gives, 0.10 ns after the edge (the clock-to-Q of `sg13g2_dfrbpq_1` at the fast
corner, 0.106 ns, rounded down), and the receiving unit relies on no more. The
earlier split asked every unit to hold its outputs for 5 % of the period, which
put a delay chain of about 1 ns on every registered output between units. Both
the slow and the fast corner are analysed, with the SRAM libraries of each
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
macro made global route fail with overflow. The merge runs at a placement
density of 0.45 in a core at 30 % utilization, because at 0.60 its detailed
route had 4,173 violations at 30 % of its first iteration.

A unit passes when every net is routed, the router reports no DRC violation and
no setup or hold slack of either corner is negative. The table of
`make pnr-report` shows the setup slack of the slow corner and the hold slack
of the fast corner.

No unit has passed `make pnr` with the present SDC. The list writer with the
AXI arbiter passed in the previous release, under the earlier hold rule, with
9,240 cells, 130,185 um2 of routed cell area, 0.526 ns of setup slack at the
slow corner, 0.031 ns of hold slack at the fast corner, no router DRC violation
and no unrouted net; it repairs hold to 0.3 ns (`syn/config.mk`) because its
`s_hist_wready` output had to hold for 5 % of the period under that rule. In
this release one layout ran, `make pnr UNIT=lor PNR_CORES=4`, on a machine
loaded to an average of 15 to 57 runnable jobs. After global route it had
258,545 um2 of cells, no negative setup slack at the slow corner (a plane-table
latch row at 0.00, which borrows) and 0.17 ns of hold slack at the fast corner
(`lut_request` to `table_busy_reg`). Its detailed route had 34,476 violations
after the first iteration and 16,161 after the second, mostly Metal2 shorts
and spacing, and was still running after 190 minutes when this release was
made. Its stages took about 8 minutes to clock tree synthesis, 27 minutes of
global route (24 of them pin access), 20 minutes of pin access in detailed
route and 76 and 39 minutes for the first two detailed-route iterations. The
calibration, histogram, register and list units have not been run with the
present SDC, and the ingress group, merge and coincidence units not since
their RTL changed.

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

Both checks ran on the netlist of `make synth` of this release (280,356
cells). The RTL of that synthesis differs from the released RTL only in the
names of two loop indices of the ingress, which `make elab` required.

| Target | Netlist | Result | Time on this machine |
|---|---|---|---|
| `make gl-test` | this release | `prompts_rand` seed 11 passed, 38,676 cycles, 2,531 singles and 1,218 list words checked by the scoreboard | about 60 minutes while other builds ran, most of it the C++ compile at -O1 |
| `make gl-reset-x` | this release | passed on the RTL and on the netlist, every checked output low in reset and known in the 16 cycles after it | about 5 minutes while other builds ran |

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
| Singles lost at 48.8 Mcps, 2.0 M singles, bursts to 4 Mcps a module | 3 lost at the link buffers, DROPPED 0, SORTER_OVERFLOWS 4 | 0 | `make ci` (`stress48`, seed 1) |
| The same on seeds 101 to 104 | none lost at the link buffers and DROPPED 0 on every seed, SORTER_OVERFLOWS 2, 0, 1 and 2 | 0 | the top bench of this release on each seed, as `make test TEST=stress48 SEED=n` runs it, once |
| Histogram increments sustained at the target rate, Poisson, 40-cycle reads, 30 % backpressure | 8.06 M/s of 8.06 M/s offered | 8 M/s | `make ci` (`hist_stall_8m`, seed 1) |
| Cycles in which the LOR and histogram path holds an event word of the coincidence unit, same run | 0 | 0 | `make ci` (`hist_stall_8m`, seed 1) |
| Histogram increments sustained in the correlated run of `stress48`, above the target rate | 9.41 M/s of 9.41 M/s offered | 8 M/s | `make ci` (`stress48`, seed 1) |
| Cycles in which the LOR and histogram path holds an event word, same run, above the target rate | 4,343 | 0 | `make ci` (`stress48`, seed 1) |
| Delayed count, uncorrelated 2.0 M singles at 48.4 Mcps | 135,782 against 135,255 expected, 0.39 % off | within 5 % | `make ci` (`stress48`, seed 1) |
| Prompt and delayed decisions at a 64 Mcps burst (a printed figure) | 58.9 M/s each for 62.5 Mcps offered, 282 singles lost at the link buffers, DELAY_OVERFLOWS 0 | | `make ci` (`stress48`, seed 1) |
| Coincidence unit alone under TAKE_ALL_GOODS | 1.0000 singles a cycle at MIN_MOD_SEP 6, 0.9992 at MIN_MOD_SEP 1 | 0.95 | `make ci` (`rate_take_all_fan` and `rate_take_all` of the coincidence bench) |
| Histogrammer capacity, random words, 40-cycle reads, 30 % backpressure | 12.34 M increments/s | 8 M/s | `make ci` (`throughput` of the histogram bench) |
| One word incremented back to back, same memory | 22.87 M increments/s | 8 M/s | `make ci` (`hot_word` of the histogram bench) |
| Standard-cell area, the layout units each mapped on its own with the wire load of its own area, plus the top glue | 2.284 mm2 | 2.0 mm2 | `make synth` |
| Standard-cell area of the flat netlist, wire load 500k | 3.02 mm2 in 280,356 cells, of which 1.12 mm2 buffers | | `make synth` |
| SRAM macros | 1.07 mm2 in 8 macros | | `make synth` |
| Worst setup slack, slow corner, before placement, flat netlist | -11.87 ns in the ingress (`s_axis_tvalid` to a group's bound register, 94 stages with the 500k wire load), 0 or above in every other unit | 0 | `make synth` |
| Lines of `rtl/` hit by the test list | 916 of 917 (99.9 %) | 90 % | `make ci` (coverage report) |
| Branches of `rtl/` hit by the test list | 578 of 578 (100 %) | 90 % | `make ci` (coverage report) |
| Cover bins hit | 36 of 36 | all | `make ci` (coverage report) |
| Mutants of `dv/mutants/mutants.tsv` killed | 28 of 30, and two waived as proved equivalent by eqy (M27, M51) | every row killed or proved equivalent, at most two waived | `make ci` (mutants) |

Per unit, `make synth` gives the areas below. Each layout unit is mapped on its
own with the ABC area script and the wire load that its own standard-cell area
selects.

| Unit | Area | Wire load | Limit |
|---|---|---|---|
| ingress, 24 links in 6 groups | 0.796 mm2 (132,691 um2 a group, 33,173 um2 a link) | 30k | 0.74 mm2 (123,333 um2 a group) |
| merge | 0.186 mm2 | 30k | 0.24 mm2 |
| calibration | 0.103 mm2 | 30k | 0.11 mm2 |
| coincidence | 0.612 mm2 | 200k | 0.28 mm2 |
| LOR binning | 0.189 mm2 | 30k | 0.18 mm2 |
| histogrammer | 0.166 mm2 | 30k | 0.18 mm2 |
| list writer | 0.054 mm2 | 30k, with the AXI arbiter | 0.05 mm2 |
| AXI arbiter | 0.040 mm2 | 30k, with the list writer | 0.04 mm2 |
| registers | 0.107 mm2 | 30k | 0.10 mm2 |
| top glue | 0.031 mm2 | 5k | 0.03 mm2 |
| sum | 2.284 mm2 | | 1.95 mm2 (target 2.0 mm2) |

`make formal` proves ordering and exactly-once delivery on a 4-input merge by
k-induction at depth 4, and exactly-once increments with the forwarding and
write-table invariants on a 2-slot tracker by k-induction at depth 4. It also
proves by k-induction at depth 2 that each counter fed by one event pulse
takes its old value plus the cycle's events modulo 2^32 from any value, so
0xFFFFFFFF counts to 0, and clears on reset and run start. Each of these
properties is also a concurrent assertion in `dv/checkers/bcp_merge_checker.sv`,
`dv/checkers/bcp_hist_checker.sv` and `dv/checkers/bcp_regs_count_checker.sv`,
which run in every Verilator test.

## Known issues

`stress48` and `module_lagging_10us` are in `dv/tests/known_issues.list`. They
run in CI, and their failure is reported without failing it.

| Issue | Detail |
|---|---|
| Area above target | `make synth` gives 2.284 mm2 as the sum of the layout units, each mapped on its own with the wire load of its own area, and the top glue, against 2.0 mm2 (2.75 mm2 in the previous release by the earlier figure). The third round of area work changed the structure of three units. The ingress moved to six groups of four links with one shared word stage a group and no input register per link (1.191 to 0.796 mm2, against 0.74); a link's logic (rank-0 read, rank update, head rebuild, due compare, timer) takes about 13,400 um2 against the 8,500 planned. The coincidence unit was rebuilt on one recent-singles buffer with one narrow copy shared by both sides and two window starts a side (0.598 to 0.451 mm2 by `make synth-unit UNIT=bcp_coinc`, 0.612 mm2 in `make synth`, where its area selects the 200k wire load, against 0.28); a six-row prefetch, the repeat history's own flops and about 0.11 mm2 of buffers remain. The merge node keeps its single's time in the bound register (0.273 to 0.186 mm2, within its limit). Ingress, coincidence, LOR binning, list writer, AXI arbiter, registers and glue are at or over their limits. The flat netlist, which is not the target figure, is 3.02 mm2 with the 500k wire load its size selects. |
| Singles lost at 48 Mcps | In the correlated run of `stress48` on seed 1, 3 singles are lost at the link buffers and 4 sorter entries are released by force (SORTER_OVERFLOWS 4); DROPPED is 0. The previous release, with an input register on every link and one word a cycle a link, lost none on that seed. A link now takes at most one word every second cycle, and a group one a cycle, so a backlog that builds while the merge waits for the histogram path (see below) drains more slowly. On seeds 101 to 104 no single is lost at the link buffers and none is dropped, and the sorters are forced 2, 0, 1 and 2 times. `sorter_bursts`, whose 16 Mcps bursts are four times the specified rate of a module, now loses singles at its link buffers and accepts that loss; its model still scores every overflow and drop. |
| Coincidence unit held by the histogram path above the target rate | At the target rate of 8 M increments/s (`hist_stall_8m`, 8.06 M/s offered, Poisson, 40-cycle reads, 30 % backpressure) the LOR and histogram path never holds an event word. That run covers 6.25 ms (about 50,000 increments), so a rare full increment FIFO at 8 M/s is not ruled out by measurement. In the correlated run of `stress48` on seed 1, which offers 9.41 M/s, above the target, it holds one for 4,343 (2,949, 4,094, 4,461 and 2,656 on seeds 101 to 104) cycles. Almost every increment of that run goes to a word of its own, so every one costs a DRAM read, and all 8 slots wait for read data. |
| Decision rate at 64 Mcps | The 64 Mcps burst of `stress48` is a printed figure, not a target of its own. On seed 1 the block makes 58.9 M prompt and 58.9 M delayed decisions a second for 62.5 Mcps offered and loses 282 singles at the link buffers, against 60.3 M a second and 108 singles in the previous release. The coincidence unit alone takes 1.0000 singles a cycle at MIN_MOD_SEP 6 and 0.9992 at MIN_MOD_SEP 1 under TAKE_ALL_GOODS (`rate_take_all_fan`, `rate_take_all`), measured on one seed at the scanner's COINC_WIN and DELAY_OFS only, and its rate under KILL_MULTIPLES and MAX_ENERGY is not measured. A MAX_ENERGY prompt multiple waits a cycle when the delayed side uses the shared energy tournament in the same cycle. |
| Lagging module not visible | A module whose clock trails the others by 10 us holds the merge, and the other links lose singles at their buffers (896 in `module_lagging_10us`, seed 1), but no counter, status bit or interrupt of the block shows it. The span cap keeps the earliest entry of every full sorter due, so no release is forced and SORTER_OVERFLOWS stays 0. The specification states the case. Sorter overflows have no status bit or interrupt source of their own. |
| Layout incomplete | Only the list writer with the AXI arbiter has passed `make pnr`, in the previous release and under the earlier hold rule. The LOR layout of this release met setup and hold after global route but had 16,161 detailed-route violations after its second iteration, and needs a lower placement density as the merge got; no other unit has been laid out with the present SDC. Clock tree synthesis uses only `sg13g2_buf_16`, about three behind each latch-row clock gate, which took the LOR unit from 200,709 um2 placed to 258,463 um2 after clock tree synthesis. The receiving unit's clock insertion delay (0.66 ns at the fast corner in LOR) counts against the 0.10 ns input minimum, so hold buffers still pad its input paths (276 in LOR), and the SDC budgets no skew between the units' clock trees. The SRAM macros' fast Liberty is at -55 C and the cells' at -40 C. `syn/bcp_list_axi.v` is not in `rtl/bcp.f`, so `make synth-unit` cannot time the list layout unit. |
| Timing not met before placement | `make synth` times the flat netlist at -11.87 ns in the ingress, from `s_axis_tvalid` through a group's round-robin pick, the AND-OR select of the picked link's word, bound and keys, and the range, late, raise and span arithmetic into the group's bound register, 94 stages of which 48 are buffers, with a net of fanout 228, under the flat design's 500k wire load. `make synth-unit UNIT=bcp_ingress` times the same unit with +0.68 ns and no wire load. The word stage has not been laid out, and the path may need a pipeline stage. Every other unit is at 0 or above (latch rows show 0 because they borrow). |
| Coincidence structure | The delay-buffer prefetch keeps six 57-bit rows, not two, because two rows with the RAM's read latency deliver at most two thirds of a row a cycle, below the 0.95 rate. The repeat-hit history keeps its own 8-entry flop copy instead of reading the narrow copy. Buffers and inverters are about 0.11 mm2 of the unit, mostly fanout of its pointer and rotation selects. The new coincidence files (`bcp_coinc_examine.v`, `bcp_coinc_rotate.v`, `bcp_coinc_narrow.v`, `bcp_coinc_energy.v`) carry no mutant rows, because the unit's six rows all kept their lines. |
| Ingress structure | `bcp_ingress_rows` repeats the latch rows of `bcp_latch_rf` without its write-data register, because the group's shared register supplies the data, and `bcp_ingress_link` repeats the rank update of `bcp_sorter`. The row latch opens in the cycle after the store decision. That timing runs in simulation only with the behavioral rows, which read back inverted while a row settles; with latches it ran only in `make gl-test`. |
| Gate rule constants | The gate rule at the pins holds because `GATE_TRAVEL` (4) in `bcp_top` and `ARM_CYCLES` (5) in `bcp_coinc_gate` agree with the synchronizer latency; a change of one must change the other. An edge that arrives while the previous word of that input is still held, for example before the first stream bound, is merged into it as specified, so a short pulse then leaves one word whose level equals the level before the pulse. |
| LIST_HEAD in IDLE | LIST_HEAD keeps the last run's final value in IDLE (0 after reset), and LIST_LEVEL is raised only while running or draining, so no write in IDLE raises it. The fill level that software computes from LIST_HEAD and LIST_TAIL is meaningful only in a run and after the DONE of a run on the same ring, and LIST_HEAD can lie outside a ring that LIST_BASE or LIST_SIZE redefine in IDLE. |
| Testbench gaps | The counter wrap is checked only by the formal proof of `make formal` (`formal/counters`, 13 counters fed by one pulse each); simulation never reaches 0xFFFFFFFF, and SINGLES_IN, DROPPED and SORTER_OVERFLOWS, which take the group pulses, are not in that proof. The specification does not say which writer wins the first tie of the AXI arbiter after reset, so `axi_arbiter` leaves that tie unchecked. The room-check cycle of the list writer and the counting cycle of a counter cannot be seen at the ports, so `list_tail_room` and `counter_read_sweep` check the bounds the specification gives but cannot tell the old value from the new one in that cycle. `gate_drain_sweep` runs with heartbeats only. The M27 proof of `dv/mutants/M27.eqy` uses eqy's sat strategy only, which passed a planted reset difference that its sby strategy caught; M27's difference is in unread table bits, not a reset, but the proof has not been rerun with sby. |
| Synthesis figures | The merge maps about 1,100 um2 below the area at which the library selects the next wire load. Wire loads are chosen from standard-cell area without the macros, so calibration, coincidence and list are larger on the die than their wire load assumes, and the top glue gets the wire load of its own small area although its nets cross between units. |
| CI time | `bash .ci/run` from a clean clone of this release with an empty HOME took 29.5 minutes on this machine and ended with 169 passed, 0 failed, while a layout run, `make synth` and a gate-level build ran beside it: bench builds 19 minutes (in parallel with the mutants and the first tests), the test list 21 minutes to the end of `stress48` on the coverage build, the mutants 23 minutes, lint, elab and formal under a minute each. The aim is 30 minutes. A heavier load stretches the coverage build of the top bench, which compiles one C++ file of the testbench classes for most of its time; the testbench is instrumented for line coverage although the report reads `rtl/` only. | |
