+incdir+rtl
rtl/bcp_sync2.v
rtl/bcp_clock_gate.v
rtl/bcp_fifo.v
rtl/bcp_sorter.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_2p.v
