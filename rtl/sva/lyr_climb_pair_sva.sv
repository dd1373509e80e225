// ============================================================================
// lyr_climb_pair_sva.sv : climber pair entry and pair code checks
// ============================================================================

module lyr_climb_pair_sva
  import lyr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         start,
    input logic                         abort,
    input logic                         last,
    input fcode_t                       f_lo,
    input fcode_t                       held_top,
    input logic      [  VF_ENTRIES-1:0] usable,
    input logic      [    VF_IDX_W-1:0] top_entry,
    input vf_table_t                    vf,
    input fcode_t    [NUM_CLUSTERS-1:0] base,
    input fcode_t    [NUM_CLUSTERS-1:0] up_next,
    input fcode_t    [NUM_CLUSTERS-1:0] down_next,
    input logic      [    VF_IDX_W-1:0] entry
);

  typedef logic [FCODE_W:0] wide_t;

  // ==========================================================================
  // Expected entry
  // ==========================================================================
  fcode_t                    pair_high;
  logic   [    VF_IDX_W-1:0] pair_entry;
  logic                      found;
  wide_t                     entry_top;
  wide_t                     entry_low;
  logic   [NUM_CLUSTERS-1:0] codes_inside;
  logic                      pair_started;

  always_comb begin
    pair_high = held_top;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (base[c] > pair_high) begin
        pair_high = base[c];
      end
    end

    // Lowest usable entry that reaches the highest code, else the top entry
    pair_entry = top_entry;
    found      = 1'b0;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (!found && usable[i] && (vf[i].fcode >= pair_high)) begin
        pair_entry = VF_IDX_W'(i);
        found      = 1'b1;
      end
    end

    entry_top = wide_t'(vf[pair_entry].fcode);
    entry_low = (pair_entry == '0) ? wide_t'(f_lo) :
                wide_t'(vf[pair_entry-VF_IDX_W'(1)].fcode) + wide_t'(1);

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      codes_inside[c] = (wide_t'(up_next[c]) <= entry_top) && (wide_t'(down_next[c]) <= entry_top);
      if (wide_t'(base[c]) >= entry_low) begin
        codes_inside[c] = codes_inside[c] && (wide_t'(up_next[c]) >= entry_low) &&
                          (wide_t'(down_next[c]) >= entry_low);
      end
    end
  end

  assign pair_started = last && !start && !abort;

  // ==========================================================================
  // Pair entry and codes
  // ==========================================================================
  // Checked in the cycle after the pair start, when the base codes show the
  // new bases and the limits still hold the values of the computation.
  a_pair_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pair_started |=> (entry == pair_entry))
  else $error("pair entry %0d, expected %0d", entry, pair_entry);

  a_pair_in_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && pair_started |=> (codes_inside == '1))
  else
    $error(
        "pair codes outside entry %0d (%0d to %0d), clusters %b",
        pair_entry,
        entry_low,
        entry_top,
        ~codes_inside
    );

endmodule

bind lyr_climb_pair lyr_climb_pair_sva u_pair_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .start    (start),
    .abort    (abort),
    .last     (last),
    .f_lo     (f_lo),
    .held_top (held_top),
    .usable   (usable),
    .top_entry(top_entry),
    .vf       (vf),
    .base     (base),
    .up_next  (up_next),
    .down_next(down_next),
    .entry    (entry)
);
