# store_reg and outcome_link_reg are left unmatched, so that the partition
# that reads them keeps both resets. That partition is proved with sby,
# because the sat strategy can pass a register whose two reset values differ.
[options]
splitnets on

[gold]
read_verilog -Igold/rtl gold/rtl/bcp_ingress.v gold/rtl/bcp_ingress_link.v gold/rtl/bcp_ingress_rows.v gold/rtl/bcp_clock_gate.v
hierarchy -top bcp_ingress
proc
flatten
opt_clean -purge
memory -nomap
opt -full
opt_mem
opt_clean -purge

[gate]
read_verilog -Igate/rtl gate/rtl/bcp_ingress.v gate/rtl/bcp_ingress_link.v gate/rtl/bcp_ingress_rows.v gate/rtl/bcp_clock_gate.v
hierarchy -top bcp_ingress
proc
flatten
opt_clean -purge
memory -nomap
opt -full
opt_mem
opt_clean -purge

[match bcp_ingress]
gold-nomatch store_reg
gold-nomatch outcome_link_reg*

[strategy sat]
use sat
depth 5
noapply bcp_ingress.link_insert.0

[strategy sby]
use sby
depth 5
apply bcp_ingress.link_insert.0
