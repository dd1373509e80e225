// ============================================================================
// macro_models.f : RAM macro simulation models
// ============================================================================
// Paths are from the repository root.
rtl/macro_models/fakeram7_256x32.sv
rtl/macro_models/fakeram7_128x64.sv
