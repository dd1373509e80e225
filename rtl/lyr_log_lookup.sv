// ============================================================================
// lyr_log_lookup.sv : lowest V/F entry covering a code
// ============================================================================

module lyr_log_lookup
  import lyr_pkg::*;
(
    input  logic [VF_ENTRIES-1:0][7:0] key,
    input  logic [           7:0]      bound,
    output logic [  VF_IDX_W-1:0]      entry
);

  logic [VF_ENTRIES-1:0] covers;

  for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_cover
    assign covers[i] = (key[i] >= bound);
  end

  // Entry 31 also stands for no entry at all
  always_comb begin
    entry = VF_IDX_W'(VF_ENTRIES - 1);
    for (int i = VF_ENTRIES - 1; i >= 0; i--) begin
      if (covers[i]) begin
        entry = VF_IDX_W'(i);
      end
    end
  end

endmodule
