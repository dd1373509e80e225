// ============================================================================
// lyr_pmc_sva.f : bound checker sources
// ============================================================================
// Paths are from the repository root.
rtl/sva/lyr_enable_census.sv
rtl/sva/lyr_sva_past.sv
rtl/sva/lyr_timebase_sva.sv
rtl/sva/lyr_regs_sva.sv
rtl/sva/lyr_telem_sva.sv
rtl/sva/lyr_limit_sva.sv
rtl/sva/lyr_arb_sva.sv
rtl/sva/lyr_dvfs_sva.sv
rtl/sva/lyr_proxy_sva.sv
rtl/sva/lyr_climb_sva.sv
rtl/sva/lyr_climb_cross_sva.sv
rtl/sva/lyr_climb_pair_sva.sv
rtl/sva/lyr_climb_request_sva.sv
rtl/sva/lyr_climb_facts_sva.sv
rtl/sva/lyr_climb_headroom_sva.sv
rtl/sva/lyr_therm_sva.sv
rtl/sva/lyr_droop_sva.sv
rtl/sva/lyr_log_sva.sv
