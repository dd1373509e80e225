// ============================================================================
// lyr_climb_pair.f : climber pair stage harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_climb_pkg.sv
lyr_climb_pair.sv
lyr_climb_pair_formal.sv
