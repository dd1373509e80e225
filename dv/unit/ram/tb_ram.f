// ============================================================================
// tb_ram.f : RAM wrapper unit test sources
// ============================================================================
// Paths are from the repository root.
rtl/lyr_ram_1rw.sv
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_128x64.sv
dv/unit/ram/tb_ram_port.sv
dv/unit/ram/tb_ram.sv
