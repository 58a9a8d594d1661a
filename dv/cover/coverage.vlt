`verilator_config

// The testbench, its tests and unit benches count no lines or branches. The
// checkers and the cover modules stay instrumented for their cover points.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/tests/*"
coverage_off -file "dv/unit/*"
coverage_off -file "*/bench/*"
