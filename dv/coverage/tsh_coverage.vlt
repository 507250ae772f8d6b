`verilator_config

// Only rtl/ is measured. The checkers keep their cover properties, because
// coverage_off leaves user points in place.
coverage_off -file "*/dv/tb/*"
coverage_off -file "*/dv/tests/*"
coverage_off -file "*/dv/checkers/*"
coverage_off -file "*/rtl/common/macros/*"
