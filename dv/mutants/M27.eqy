# The mutant writes ones instead of zeros into bits 31 to 26 of the table RAM
# word. Those bits of the read registers are left unmatched, so a partition
# compares them only where a matched output reads them. The partition of the
# read registers is proved with sby, because the sat strategy passed it while
# its upper bits held different values after a read.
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

[match bcp_calib]
gold-nomatch /(table_ram\.array_rdata|ram_rdata)\[(2[6-9]|3[01])\]/

[partition bcp_calib]
name table_read table_ram.array_rdata[0]

[strategy sat]
use sat
depth 5
noapply bcp_calib.table_read

[strategy sby]
use sby
depth 5
apply bcp_calib.table_read
