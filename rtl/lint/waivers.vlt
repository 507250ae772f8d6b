`verilator_config

// package constants of units that are not yet built
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/tsh_pkg.sv"

// the correlation unit, which consumes the window-row events, is not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_window_if.sv"

// no read client is built yet, so read responses have no consumer
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_axi_rd_if.sv"

// the matcher and filter, which read the noise table, are not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_lut_if.sv"

// the writer stores only the vector-field fields of a block record
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_record_if.sv" -match "*'record'*"

// the ingress takes only the framing and decimation fields of a context, and
// the live mask is for units that are not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_ctx_if.sv" -match "*'next'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_ctx_if.sv" -match "*'live'*"

// the released count is for the matcher and filter, which are not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/tsh_lb_status_if.sv" -match "*'released'*"

// the statistics unit, which owns the histogram, is not yet built
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/tsh_top.sv" -match "*'hist_index'*"

// the matcher does not yet take the scene-cut restart from the statistics unit
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/tsh_top.sv" -match "*'restart_next'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/tsh_top.sv" -match "*'restart_tag'*"
