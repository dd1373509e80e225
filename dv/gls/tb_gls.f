// ============================================================================
// tb_gls.f : top-level testbench around the routed netlist
// ============================================================================
// Paths are from the repository root. The netlist, renamed lyr_pmc_gate, and
// the cell models are added by the layout target.
-f dv/tb.f
dv/gls/lyr_gls_harness.sv
