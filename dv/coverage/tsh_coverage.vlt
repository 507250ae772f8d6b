`verilator_config

// the testbench and the macro simulation models are not measured, so they are not instrumented
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/rtl/common/macros/*"
