// ============================================================================
// lyr_pmc.f : design sources in dependency order
// ============================================================================
// Paths are from the repository root.
rtl/lyr_pkg.sv
rtl/lyr_regs_pkg.sv
rtl/lyr_cfg_if.sv
rtl/lyr_tick_if.sv
rtl/lyr_telem_if.sv
rtl/lyr_limit_if.sv
rtl/lyr_proxy_if.sv
rtl/lyr_climb_if.sv
rtl/lyr_therm_if.sv
rtl/lyr_grant_if.sv
rtl/lyr_dvfs_if.sv
rtl/lyr_droop_if.sv
rtl/lyr_event_if.sv
rtl/lyr_stat_if.sv
rtl/lyr_log_bus_if.sv
rtl/lyr_ram_1rw.sv
rtl/lyr_timebase.sv
rtl/lyr_regs_shadow.sv
rtl/lyr_regs_tables.sv
rtl/lyr_regs.sv
rtl/lyr_telem.sv
rtl/lyr_limit_pkg.sv
rtl/lyr_limit_lambda.sv
rtl/lyr_limit_window.sv
rtl/lyr_limit_ceiling.sv
rtl/lyr_limit.sv
rtl/lyr_arb.sv
rtl/lyr_dvfs_ctrl.sv
rtl/lyr_dvfs_fmax.sv
rtl/lyr_dvfs_rail.sv
rtl/lyr_dvfs_clk.sv
rtl/lyr_dvfs_event.sv
rtl/lyr_dvfs.sv
rtl/lyr_proxy_capture.sv
rtl/lyr_proxy_cal.sv
rtl/lyr_proxy_event.sv
rtl/lyr_proxy_est.sv
rtl/lyr_proxy_mul.sv
rtl/lyr_proxy_round.sv
rtl/lyr_proxy_power.sv
rtl/lyr_proxy.sv
rtl/lyr_climb_pkg.sv
rtl/lyr_climb_settle.sv
rtl/lyr_climb_meas.sv
rtl/lyr_climb_seq.sv
rtl/lyr_climb_step.sv
rtl/lyr_climb_rule.sv
rtl/lyr_climb_grad.sv
rtl/lyr_climb_level.sv
rtl/lyr_climb_tick.sv
rtl/lyr_climb_headroom.sv
rtl/lyr_climb_delta.sv
rtl/lyr_climb_target.sv
rtl/lyr_climb_fit.sv
rtl/lyr_climb_cross.sv
rtl/lyr_climb_budget.sv
rtl/lyr_climb_pair.sv
rtl/lyr_climb_status.sv
rtl/lyr_climb.sv
rtl/lyr_therm_sensor.sv
rtl/lyr_therm_zone.sv
rtl/lyr_therm.sv
rtl/lyr_droop_channel.sv
rtl/lyr_droop.sv
rtl/lyr_log_lookup.sv
rtl/lyr_log_residency.sv
rtl/lyr_log_rail.sv
rtl/lyr_log_energy.sv
rtl/lyr_log_collect.sv
rtl/lyr_log_fifo.sv
rtl/lyr_log.sv
rtl/lyr_pmc.sv
