# cd build/merge && sby -f --prefix merge4 ../../formal/merge4/merge4.sby
# Source paths are taken from the working directory, so run it from build/merge.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
read_verilog -formal bcp_merge_node.v
read_verilog -formal bcp_merge4_formal.v
prep -top bcp_merge4_formal

[files]
../../rtl/bcp_defs.vh
../../rtl/bcp_merge_node.v
../../formal/merge4/bcp_merge4_formal.v
