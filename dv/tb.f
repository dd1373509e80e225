// ============================================================================
// tb.f : top-level testbench sources
// ============================================================================
// Paths are from the repository root.
--timescale 1ns/1ps
+incdir+dv/tests
+incdir+dv/model
+incdir+dv/tb
-f rtl/lyr_pmc.f
-f rtl/lyr_pmc_sva.f
-f rtl/macro_models/macro_models.f
dv/plant/lyr_plant_pkg.sv
dv/plant/lyr_plant_regulator.sv
dv/plant/lyr_plant_clkgen.sv
dv/plant/lyr_plant_cluster.sv
dv/plant/lyr_plant_pdn.sv
dv/plant/lyr_plant_rail_sensor.sv
dv/plant/lyr_plant_thermal.sv
dv/plant/lyr_plant_invariants.sv
dv/plant/lyr_plant.sv
dv/tb/lyr_regmap_pkg.sv
dv/model/lyr_model_pkg.sv
dv/tb/lyr_apb_if.sv
dv/tb/lyr_droop_checker.sv
dv/tb/tb.sv
dv/tb/sva/lyr_apb_master_sva.sv
dv/tb/lyr_regmap_dpi.c
