+incdir+rtl
rtl/bcp_sync2.v
rtl/bcp_clock_gate.v
rtl/bcp_latch_rf.v
rtl/bcp_fifo.v
rtl/bcp_sorter.v
rtl/bcp_ram_1p.v
rtl/bcp_ram_2p.v
rtl/bcp_ingress_rows.v
rtl/bcp_ingress_link.v
rtl/bcp_ingress.v
rtl/bcp_merge_node.v
rtl/bcp_merge.v
rtl/bcp_calib.v
rtl/bcp_coinc_window.v
rtl/bcp_coinc_rotate.v
rtl/bcp_coinc_examine.v
rtl/bcp_coinc_narrow.v
rtl/bcp_coinc_energy.v
rtl/bcp_coinc_result.v
rtl/bcp_coinc_delay.v
rtl/bcp_coinc_gate.v
rtl/bcp_coinc_repeat.v
rtl/bcp_coinc_prompt.v
rtl/bcp_coinc_delayed.v
rtl/bcp_coinc_output.v
rtl/bcp_coinc.v
rtl/bcp_lor.v
rtl/bcp_hist_lane.v
rtl/bcp_hist.v
rtl/bcp_list.v
rtl/bcp_skid.v
rtl/bcp_axi.v
rtl/bcp_regs_apb.v
rtl/bcp_regs_table.v
rtl/bcp_regs_count.v
rtl/bcp_regs_run.v
rtl/bcp_regs.v
rtl/bcp_top.v
