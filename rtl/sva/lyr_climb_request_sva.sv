// ============================================================================
// lyr_climb_request_sva.sv : climber requests inside the pair entry
// ============================================================================

module lyr_climb_request_sva
  import lyr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         pair_active,
    input logic      [    VF_IDX_W-1:0] entry,
    input fcode_t    [NUM_CLUSTERS-1:0] base,
    input fcode_t    [NUM_CLUSTERS-1:0] request,
    input vf_table_t                    vf
);

  typedef logic [FCODE_W:0] wide_t;

  // ==========================================================================
  // Entry edges
  // ==========================================================================
  wide_t                    entry_top;
  wide_t                    entry_low;
  logic  [NUM_CLUSTERS-1:0] request_inside;

  always_comb begin
    entry_top = wide_t'(vf[entry].fcode);
    if (entry != '0) begin
      entry_low = wide_t'(vf[entry-VF_IDX_W'(1)].fcode) + wide_t'(1);
    end else if (vf[0].fcode == '0) begin
      entry_low = wide_t'(1);
    end else begin
      entry_low = wide_t'(vf[0].fcode);
    end

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      request_inside[c] = (wide_t'(request[c]) <= entry_top) &&
                          ((wide_t'(base[c]) < entry_low) || (wide_t'(request[c]) >= entry_low));
    end
  end

  // ==========================================================================
  // Requests of both halves
  // ==========================================================================
  // The entry, the bases and the + requests change together at a pair start,
  // and the - requests at the mid tick come from the same pair codes, so the
  // check holds in every cycle from the first pair start to a stop.
  a_request_in_entry :
  assert property (@(posedge clk) disable iff (!rst_n) pair_active |-> (request_inside == '1))
  else
    $error(
        "requests outside entry %0d (%0d to %0d), clusters %b",
        entry,
        entry_low,
        entry_top,
        ~request_inside
    );

endmodule

bind lyr_climb lyr_climb_request_sva u_request_sva (
    .clk        (clk),
    .rst_n      (rst_n),
    .pair_active(climb.pair_active),
    .entry      (climb.entry),
    .base       (climb.base),
    .request    (climb.request),
    .vf         (cfg.vf[RAIL_COMPUTE])
);
