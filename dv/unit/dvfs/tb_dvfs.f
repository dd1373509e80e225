// ============================================================================
// tb_dvfs.f : sequencer unit testbench sources
// ============================================================================
// Paths are from the repository root.
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/unit/dvfs
rtl/lyr_pkg.sv
rtl/lyr_cfg_if.sv
rtl/lyr_tick_if.sv
rtl/lyr_grant_if.sv
rtl/lyr_therm_if.sv
rtl/lyr_droop_if.sv
rtl/lyr_dvfs_if.sv
rtl/lyr_stat_if.sv
rtl/lyr_event_if.sv
rtl/lyr_dvfs_rail.sv
rtl/lyr_dvfs_clk.sv
rtl/lyr_dvfs_fmax.sv
rtl/lyr_dvfs_ctrl.sv
rtl/lyr_dvfs_event.sv
rtl/lyr_dvfs.sv
dv/plant/lyr_plant_pkg.sv
dv/tb/lyr_regmap_pkg.sv
dv/model/lyr_model_pkg.sv
dv/plant/lyr_plant_regulator.sv
dv/plant/lyr_plant_clkgen.sv
dv/plant/lyr_plant_invariants.sv
dv/unit/dvfs/tb_dvfs.sv
