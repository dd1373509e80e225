// ============================================================================
// lyr_droop.f : droop harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_regs_pkg.sv
lyr_cfg_if.sv
lyr_tick_if.sv
lyr_telem_if.sv
lyr_droop_if.sv
lyr_stat_if.sv
lyr_event_if.sv
lyr_droop_channel.sv
lyr_droop.sv
lyr_droop_formal.sv
