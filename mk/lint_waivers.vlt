`verilator_config

// specify blocks only occur in the PDK models and carry no function
lint_off -rule SPECIFYIGN

// PDK models are libraries, so their own style is not ours to fix
lint_off -file "*/libs.ref/*" -match "*"

// In the macro build the register file rows are latches, which Verilator
// treats as combinational, so a row read that feeds the next write looks like
// a loop. The row latch and the clock gate latch are never open together.
lint_off -rule UNOPTFLAT -file "*" -match "*g_latches*"
