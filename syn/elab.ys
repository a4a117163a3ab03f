# expects the design loaded by read_slang with the top set

hierarchy -check
proc

# Latches are allowed in the latch register files (bcp_latch_rf, and
# bcp_ingress_rows, whose write data comes from the group's shared register)
# and in the bcp_clock_gate model of the simulation build only. read_slang
# flattens the design, so these modules are found by their source file.
select -set latch_modules a:src=*/bcp_latch_rf.v:* a:src=*/bcp_ingress_rows.v:* a:src=*/bcp_clock_gate.v:* %u %u

# latches elsewhere, reported by their output nets
select -set latches t:$*latch* t:$sr %u @latch_modules %d %co:+[Q] w:* %i
select -list @latches

# loops, undriven and multiply driven nets
check -assert

select -assert-none @latches
