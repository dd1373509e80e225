// ============================================================================
// lyr_dvfs_fmax.sv : highest table frequency allowed at a voltage code
// ============================================================================

module lyr_dvfs_fmax
  import lyr_pkg::*;
#(
    // With no fitting entry the result is the fcode of entry 0 instead of 0
    parameter bit FIRST_IF_NONE = 1'b0
) (
    input  logic      clk,
    input  logic      rst_n,
    input  vcode_t    code,
    input  vcode_t    guard,
    input  vf_table_t vf,
    input  logic      refresh,
    input  logic      restart,
    input  logic      hold,
    output fcode_t    fmax,
    output logic      current
);

  // --------------------------------------------------------------------------
  // Stage 1: guarded code compares
  // --------------------------------------------------------------------------
  logic   [VF_ENTRIES-1:0] fits;
  logic   [VF_ENTRIES-1:0] fits_q;
  vcode_t                  code_q;
  vcode_t                  guard_q;
  logic                    stage1_valid_q;
  logic                    stage1_load;
  logic                    stage1_new_q;

  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      fits[j] = ({1'b0, vf[j].vcode} + {1'b0, guard}) <= {1'b0, code};
    end
  end

  // Nothing is loaded while the sequencer is off, and the first lookup after
  // that starts from scratch, because the table may have changed meanwhile. A
  // table write also drops both stages, including a compare of the old table
  // still on its way to stage 2, so no result of the old table stays current.
  // Writes come only while disabled, when the lookups refresh every cycle.
  assign stage1_load = !hold && (refresh || !stage1_valid_q || (code != code_q) ||
                                 (guard != guard_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fits_q         <= '0;
      code_q         <= '0;
      guard_q        <= '0;
      stage1_valid_q <= 1'b0;
      stage1_new_q   <= 1'b0;
    end else if (restart) begin
      stage1_valid_q <= 1'b0;
      stage1_new_q   <= 1'b0;
    end else begin
      stage1_new_q <= stage1_load;
      if (hold) begin
        stage1_valid_q <= 1'b0;
      end else if (stage1_load) begin
        fits_q         <= fits;
        code_q         <= code;
        guard_q        <= guard;
        stage1_valid_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: highest fitting entry
  // --------------------------------------------------------------------------
  logic   [VF_ENTRIES-1:0] highest;
  fcode_t                  select;
  fcode_t                  fmax_q;
  vcode_t                  code2_q;
  vcode_t                  guard2_q;
  logic                    stage2_valid_q;

  // The highest fitting entry is decoded in parallel. A chain of 32 selects
  // was synthesized as a chain of gates with the late table write at its head.
  // Entry 0 also stands for no fitting entry when FIRST_IF_NONE is set.
  always_comb begin
    highest[0] = (fits_q[0] || FIRST_IF_NONE) && ((fits_q >> 1) == '0);
    for (int j = 1; j < VF_ENTRIES; j++) begin
      highest[j] = fits_q[j] && ((fits_q >> (j + 1)) == '0);
    end
    select = '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      select = select | (highest[j] ? vf[j].fcode : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fmax_q         <= '0;
      code2_q        <= '0;
      guard2_q       <= '0;
      stage2_valid_q <= 1'b0;
    end else if (hold || restart) begin
      stage2_valid_q <= 1'b0;
    end else if (stage1_new_q) begin
      fmax_q         <= select;
      code2_q        <= code_q;
      guard2_q       <= guard_q;
      stage2_valid_q <= 1'b1;
    end
  end

  // A result is current only while its own code and guard are still the
  // inputs, so a change holds every use until the new value has arrived.
  assign fmax    = fmax_q;
  assign current = stage2_valid_q && (code2_q == code) && (guard2_q == guard);

endmodule
