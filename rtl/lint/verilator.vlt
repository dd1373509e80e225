// ============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds every unit's constants and helpers, and no single build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*/lyr_pkg.sv"

// λ's update pulse is read only by the limiter's bound checker, and the
// clock channels' transition pulses by none of the units. Both stay on their
// links for the checkers and the testbench.
lint_off -rule UNUSEDSIGNAL -file "*/lyr_limit_if.sv" -match "*'lambda_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_dvfs_if.sv" -match "*'trans_done'*"

// The enable census totals in the bound checkers are read by the testbench
// through the hierarchy only.
lint_off -rule UNUSEDSIGNAL -file "*/sva/lyr_*_sva.sv" -match "*'flop_cycles*'*"
lint_off -rule UNUSEDSIGNAL -file "*/sva/lyr_*_sva.sv" -match "*'measured_cycles'*"
