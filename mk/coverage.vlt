`verilator_config

// testbench, checkers, PDK and simulator library
coverage_off -file "dv/*"
coverage_off -file "*/dv/unit/*"
coverage_off -file "*/dv/checkers/*"
coverage_off -file "*/libs.ref/*"
coverage_off -file "*/verilated_std.sv"
