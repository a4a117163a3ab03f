# Unused table bits are removed on both sides before matching, because that
# is the only place where the two designs differ.
[options]
splitnets on

[gold]
read_verilog -Igold/rtl gold/rtl/bcp_calib.v gold/rtl/bcp_ram_1p.v gold/rtl/bcp_sorter.v gold/rtl/bcp_latch_rf.v gold/rtl/bcp_clock_gate.v
hierarchy -top bcp_calib
proc
flatten
opt_clean -purge
memory -nomap
opt -full
opt_mem
opt_clean -purge

[gate]
read_verilog -Igate/rtl gate/rtl/bcp_calib.v gate/rtl/bcp_ram_1p.v gate/rtl/bcp_sorter.v gate/rtl/bcp_latch_rf.v gate/rtl/bcp_clock_gate.v
hierarchy -top bcp_calib
proc
flatten
opt_clean -purge
memory -nomap
opt -full
opt_mem
opt_clean -purge

[strategy sat]
use sat
depth 5
