// ============================================================================
// lyr_regs.f : register file harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_regs_pkg.sv
lyr_cfg_if.sv
lyr_tick_if.sv
lyr_telem_if.sv
lyr_limit_if.sv
lyr_proxy_if.sv
lyr_climb_if.sv
lyr_therm_if.sv
lyr_grant_if.sv
lyr_dvfs_if.sv
lyr_droop_if.sv
lyr_event_if.sv
lyr_stat_if.sv
lyr_log_bus_if.sv
lyr_regs_shadow.sv
lyr_regs_tables.sv
lyr_regs.sv
lyr_regs_formal.sv
