// ============================================================================
// tb_climb.f : climber unit testbench sources
// ============================================================================
// Paths are from the repository root.
--timescale 1ns/1ps
+incdir+dv/model
+incdir+dv/tb
+incdir+dv/unit/climb
// The whole design list, so that a new climber file needs no edit here
-f rtl/lyr_pmc.f
rtl/sva/lyr_enable_census.sv
rtl/sva/lyr_sva_past.sv
rtl/sva/lyr_climb_sva.sv
rtl/sva/lyr_climb_cross_sva.sv
rtl/sva/lyr_climb_pair_sva.sv
rtl/sva/lyr_climb_request_sva.sv
rtl/sva/lyr_climb_headroom_sva.sv
rtl/sva/lyr_climb_facts_sva.sv
dv/tb/lyr_regmap_pkg.sv
dv/model/lyr_model_pkg.sv
dv/unit/climb/tb_climb.sv
