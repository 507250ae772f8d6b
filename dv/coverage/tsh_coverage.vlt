`verilator_config

// the testbench is not measured, so it is not instrumented
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
