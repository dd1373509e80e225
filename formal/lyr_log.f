// ============================================================================
// lyr_log.f : collector and FIFO harness sources
// ============================================================================
// Paths are inside the proof's source folder.
lyr_pkg.sv
lyr_ram_1rw.sv
fakeram7_128x64.sv
lyr_log_collect.sv
lyr_log_fifo.sv
lyr_log_formal.sv
