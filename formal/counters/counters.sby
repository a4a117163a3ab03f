# cd build/formal && TMPDIR=/tmp sby -f --prefix counters ../../formal/counters/counters.sby
# Source paths are taken from the working directory, so run it two levels down.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 3

[engines]
smtbmc yices

[script]
read_slang --top bcp_regs_count_formal -I. bcp_regs_count.v bcp_regs_count_formal.sv
prep -top bcp_regs_count_formal
setundef -undriven -anyseq

[files]
../../rtl/bcp_defs.vh
../../rtl/bcp_regmap.vh
../../rtl/bcp_regs_count.v
../../formal/counters/bcp_regs_count_formal.sv
