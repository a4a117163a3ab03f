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
| `make test` | every test of `dv/tests/tests.list` on its fixed seed |
| `make test TEST=prompts_rand SEED=11` | one test on one seed (`BENCH=` picks the bench where a name repeats) |
| `make mutants UNITS="..."` | the deliberate one-line test bugs of `dv/mutants/mutants.tsv`, each on a copy |
| `make synth` | synthesis for IHP SG13G2 with the area and timing report |
| `make ci` | lint, elab, formal, all tests and the mutant shares, ending with `N passed, N failed` |

CI runs `bash .ci/run`, which calls `make ci`.

## Measured results

## Known issues
