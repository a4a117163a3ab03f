# cd build/formal && TMPDIR=/tmp sby -f --prefix hist ../../formal/hist/hist.sby
# Source paths are taken from the working directory, so run it two levels down.

[tasks]
prove
cover
lane

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20
lane: mode prove
lane: depth 1

[engines]
prove: smtbmc yices
cover: smtbmc yices
lane: smtbmc yices

[script]
prove: read_slang --top bcp_hist_formal -I. bcp_fifo.v bcp_clock_gate.v bcp_latch_rf.v bcp_hist_lane.v bcp_hist.v bcp_hist_formal.sv
cover: read_slang --top bcp_hist_formal -I. bcp_fifo.v bcp_clock_gate.v bcp_latch_rf.v bcp_hist_lane.v bcp_hist.v bcp_hist_formal.sv
prove: prep -top bcp_hist_formal
cover: prep -top bcp_hist_formal
lane: read_slang --top bcp_hist_lane_formal bcp_hist_lane.v bcp_hist_lane_formal.sv
lane: prep -top bcp_hist_lane_formal

[files]
../../rtl/bcp_defs.vh
../../rtl/bcp_build.vh
../../rtl/bcp_fifo.v
../../rtl/bcp_clock_gate.v
../../rtl/bcp_latch_rf.v
../../rtl/bcp_hist_lane.v
../../rtl/bcp_hist.v
../../formal/hist/bcp_hist_formal.sv
../../formal/hist/bcp_hist_lane_formal.sv
