// ============================================================================
// lyr_climb.f : climber harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_cfg_if.sv
lyr_tick_if.sv
lyr_telem_if.sv
lyr_limit_if.sv
lyr_proxy_if.sv
lyr_climb_if.sv
lyr_therm_if.sv
lyr_grant_if.sv
lyr_dvfs_if.sv
lyr_event_if.sv
lyr_stat_if.sv
lyr_climb_pkg.sv
lyr_climb_settle.sv
lyr_climb_meas.sv
lyr_climb_seq.sv
lyr_climb_step.sv
lyr_climb_rule.sv
lyr_climb_grad.sv
lyr_climb_level.sv
lyr_climb_tick.sv
lyr_climb_headroom.sv
lyr_climb_delta.sv
lyr_climb_target.sv
lyr_climb_fit.sv
lyr_climb_cross.sv
lyr_climb_budget.sv
lyr_climb_pair_abstract.sv
lyr_climb_status.sv
lyr_climb.sv
lyr_climb_formal.sv
