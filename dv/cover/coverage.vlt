`verilator_config

// The testbench, its tests and unit benches count no lines or branches. The
// checkers count none either, but the one that holds cover points of the plan
// stays instrumented for them.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/unit/*"
coverage_off -file "*/bench/*"
coverage_off -file "dv/checkers/*"
coverage_on -file "dv/checkers/ihn_dp_outbound_chk.sv"
