// ============================================================================
// rtl/lint/verilator.vlt : lint waivers, each with its reason
// ============================================================================

`verilator_config

// The package holds every unit's constants and helpers, and no single build
// uses all of them.
lint_off -rule UNUSEDPARAM -file "*/lyr_pkg.sv"

// Link signals whose only readers are the units not built yet (proxy,
// climber, thermal, droop response, log). Each line goes when its reader
// is built.
lint_off -rule UNUSEDSIGNAL -file "*/lyr_proxy_if.sv" -match "*'cluster_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_event_if.sv" -match "*'ev_proxy'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_event_if.sv" -match "*'ev_climb'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_event_if.sv" -match "*'ev_therm'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_event_if.sv" -match "*'ev_droop'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_log_bus_if.sv" -match "*'req'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_log_bus_if.sv" -match "*'addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'droop_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'climb_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'therm_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'proxy_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'log_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'leak'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'act_weight'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'zone_map'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_cfg_if.sv" -match "*'commit'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_limit_if.sv" -match "*'i_headroom'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_limit_if.sv" -match "*'lambda_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/lyr_dvfs_if.sv" -match "*'trans_done'*"
