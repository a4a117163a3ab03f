# expects the design loaded by read_slang with the top set

hierarchy -check
proc

# latches outside the clock gate model, reported by their output nets
select -set latches t:$*latch* t:$sr %u a:src=*/bcp_clock_gate.v:* %d %co:+[Q] w:* %i

# loops, undriven and multiply driven nets
check -assert

select -assert-none @latches
