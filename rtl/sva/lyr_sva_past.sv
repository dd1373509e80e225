// ============================================================================
// lyr_sva_past.sv : edge-out-of-reset flag for the checkers
// ============================================================================

module lyr_sva_past (
    input  logic clk,
    input  logic rst_n,
    output logic valid
);

  // Low in the first cycle out of reset, because the values sampled at the
  // edge that releases reset come from a reset cycle or from before it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid <= 1'b0;
    end else begin
      valid <= 1'b1;
    end
  end

endmodule
