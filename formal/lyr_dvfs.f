// ============================================================================
// lyr_dvfs.f : sequencer harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_cfg_if.sv
lyr_tick_if.sv
lyr_therm_if.sv
lyr_grant_if.sv
lyr_dvfs_if.sv
lyr_droop_if.sv
lyr_event_if.sv
lyr_stat_if.sv
lyr_dvfs_ctrl.sv
lyr_dvfs_fmax.sv
lyr_dvfs_rail.sv
lyr_dvfs_clk.sv
lyr_dvfs_event.sv
lyr_dvfs.sv
lyr_dvfs_formal.sv
