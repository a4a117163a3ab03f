# Browallia-CP

Browallia-CP is the coincidence processor of a 24-module MRI-compatible brain
PET insert. It takes singles from 24 detector modules over AXI4-Stream, sorts
each link and merges the lanes into one time-ordered stream, pairs the singles
in a prompt and a delayed window, and writes list-mode words to a ring in DRAM
over one AXI4 master. It is Verilog-2005 for IHP SG13G2 at 64 MHz, with a
class-based SystemVerilog testbench in Verilator.

```
 24 x AXI4-Stream
    |
 [ingress x24] -> [merge tree] -> [coinc] --> [list] --> [axi] --> AXI4 master
   sorter,         23 nodes        prompt,      FIFO,      arbiter
   bounds                          delayed,     bursts
                                   marks, gates
 APB3 <-> [regs]                      gate_in[3:0]
```

The specification is `doc/interface.rst`, and the design review table is
`doc/design_review.rst`.

## Features

| Unit | State |
|---|---|
| ingress (`bcp_ingress`) | 8-entry sorter with 18-bit time, lane bound, late and range drops, span wait, link timeout, module enable |
| merge (`bcp_merge`, `bcp_merge_node`) | 23 registered nodes, bounds and closed flags, one single a cycle |
| coincidence (`bcp_coinc`) | prompt and delayed windows, fan, repeat hits, three policies, 128-entry delay buffer, time marks, gate words |
| list-mode writer (`bcp_list`) | 64-entry FIFO, loss markers, 16-beat bursts into a ring |
| AXI master (`bcp_axi`) | round-robin write arbiter, W in AW order, B by ID, read path |
| registers (`bcp_regs`) | APB3 register map, run control, counters, interrupt |
| calibration, LOR binning, histogrammer | not built yet |

## Build and test

The tools are Verilator 5, slang, Yosys with `read_slang`, Python 3 and GNU
make, with `PDK_ROOT` pointing at the IHP SG13G2 kit.

| Command | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the simulation and the synthesis build |
| `make elab` | Yosys reads the whole design and checks for latches, loops, undriven and multiply driven nets |
| `make test` | every test of `dv/tests/tests.list` on its fixed seed |
| `make test TEST=prompts_rand SEED=11` | one test on one seed |
| `make mutants UNITS="..."` | the one-line mutants of `dv/mutants/mutants.tsv` |
| `make formal` | SymbiYosys proof of ordering on a 4-input merge |
| `make ci` | lint, elab, formal, all tests and the mutant shares, ending with `N passed, N failed` |

CI runs `bash .ci/run`, which calls `make ci`.

## Measured results

## Known issues
