# cd build/hist && TMPDIR=/tmp sby -f --prefix hist ../../formal/hist/hist.sby
# Source paths are taken from the working directory, so run it from build/hist.

[tasks]
prove
bmc
lane

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 16
lane: mode prove
lane: depth 1

[engines]
prove: abc pdr
bmc: smtbmc boolector
lane: smtbmc yices

[script]
prove: read_slang --top bcp_hist_formal -I. bcp_fifo.v bcp_hist_lane.v bcp_hist.v bcp_hist_formal.sv
prove: prep -top bcp_hist_formal
bmc: read_slang --top bcp_hist_formal -I. bcp_fifo.v bcp_hist_lane.v bcp_hist.v bcp_hist_formal.sv
bmc: prep -top bcp_hist_formal
lane: read_slang --top bcp_hist_lane_formal bcp_hist_lane.v bcp_hist_lane_formal.sv
lane: prep -top bcp_hist_lane_formal

[files]
../../rtl/bcp_defs.vh
../../rtl/bcp_fifo.v
../../rtl/bcp_hist_lane.v
../../rtl/bcp_hist.v
../../formal/hist/bcp_hist_formal.sv
../../formal/hist/bcp_hist_lane_formal.sv
