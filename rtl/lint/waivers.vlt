`verilator_config

// the package holds the register map and memory layout for the testbench and
// software too, so the design does not use every constant
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsh_pkg.sv"

// the writer stores only the vector-field fields of a block record
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_record_if.sv" -match "*'record'*"

// the ingress takes only the framing and decimation fields of a context
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_ctx_if.sv" -match "*'next'*"

// no unit needs the released count beside the line buffer itself
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_lb_status_if.sv" -match "*'released'*"

