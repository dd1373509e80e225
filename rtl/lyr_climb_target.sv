// ============================================================================
// lyr_climb_target.sv : full-step targets, crossing members, estimate request
// ============================================================================

module lyr_climb_target
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic       abort,
    input logic       pair_valid,
    input logic       prep_on,
    input logic [2:0] prep_count,

    // Settings and limits of the pair tick
    input logic                           effic,
    input vf_table_t                      vf,
    input vcode_t                         guard,
    input fcode_t                         f_lo,
    input fcode_t    [NUM_CLUSTERS-1:0]   top,
    input fcode_t                         held_top,
    input logic      [  VF_ENTRIES-1:0]   usable,
    input logic      [    VF_IDX_W-1:0]   top_entry,

    // Pair state and steps
    input fcode_t [NUM_CLUSTERS-1:0] base,
    input move_t  [NUM_CLUSTERS-1:0] move,
    input logic   [    VF_IDX_W-1:0] entry,
    input fcode_t                    entry_top,
    input fcode_t                    entry_below,
    input vcode_t                    entry_vcode,
    input logic                      entry_zero,

    // Rail estimate request
    output logic         est_req,
    output vcode_t [1:0] est_vcode,

    // Crossing candidates
    output fcode_t [NUM_CLUSTERS-1:0] target0,
    output logic                      cand_up,
    output logic                      cand_down,
    output logic   [NUM_CLUSTERS-1:0] member,
    output fcode_t [NUM_CLUSTERS-1:0] over,
    output logic   [             7:0] need_rise_v
);

  // Register enables
  logic en_target0;
  logic en_top0;
  logic en_cand;
  logic en_members;
  logic en_est;
  logic en_over;

  // ==========================================================================
  // Full-step targets and the entry they need
  // ==========================================================================
  fcode_t [NUM_CLUSTERS-1:0] target0_q;
  fcode_t                    top0_q;
  logic   [    VF_IDX_W-1:0] need_q;
  logic                      cand_up_q;
  logic                      cand_down_q;
  logic   [NUM_CLUSTERS-1:0] member_q;
  fcode_t [NUM_CLUSTERS-1:0] over_q;
  logic                      est_req_q;
  vcode_t [             1:0] est_vcode_q;
  logic   [             7:0] need_rise_v_q;
  fcode_t                    top0;

  assign en_target0 = prep_on && (prep_count == 3'd0);
  assign en_top0    = prep_on && (prep_count == 3'd1);
  assign en_cand    = prep_on && (prep_count == 3'd2);
  assign en_members = prep_on && (prep_count == 3'd3);
  assign en_est     = en_members || est_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target0_q <= '0;
    end else if (en_target0) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        target0_q[c] <= target(base[c], move[c], 4'd0, top[c], FCODE_MAX, f_lo);
      end
    end
  end

  fcode_t target0_max;

  assign target0_max = max_of_eight(target0_q);
  assign top0        = (target0_max > held_top) ? target0_max : held_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top0_q <= '0;
    end else if (en_top0) begin
      top0_q <= top0;
    end
  end

  // Entry of the full step and the second estimate code
  logic [VF_IDX_W-1:0] need_now;
  logic [VF_IDX_W-1:0] second_entry;

  assign need_now     = entry_of(top0_q, usable, top_entry, vf);
  assign second_entry = (need_q > entry) ? need_q : entry_zero ? '0 : entry - VF_IDX_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_q <= '0;
    end else if (en_cand) begin
      need_q <= need_now;
    end
  end

  // The request follows the entry search by a cycle, and the proxy takes the
  // codes in the cycle of the pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      est_vcode_q <= '0;
      est_req_q   <= 1'b0;
    end else if (en_est) begin
      if (en_members) begin
        est_vcode_q[0] <= guarded(entry_vcode, guard);
        est_vcode_q[1] <= guarded(vf[second_entry].vcode, guard);
      end
      est_req_q <= en_members && !abort;
    end
  end

  // ==========================================================================
  // Crossing candidates and members
  // ==========================================================================
  // The candidates first, then a cycle later the codes each member moves past
  // the entry edge, so that the entry's table read and the member sums do
  // not meet in one cycle
  fcode_t edge_code;
  logic   up_now;
  logic   up_q;
  fcode_t edge_q;
  fcode_t need_top_q;

  assign up_now    = need_q > entry;
  assign edge_code = up_now ? entry_top : entry_below;
  assign en_over   = prep_on && (prep_count == 3'd4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_up_q     <= 1'b0;
      cand_down_q   <= 1'b0;
      up_q          <= 1'b0;
      edge_q        <= '0;
      need_top_q    <= '0;
      need_rise_v_q <= '0;
    end else if (en_members) begin
      need_rise_v_q <= vf[need_q].vcode - entry_vcode;
      cand_up_q <= pair_valid && up_now;
      cand_down_q <= pair_valid && !effic && (need_q == entry) && !entry_zero &&
                     (held_top <= entry_below);
      up_q       <= up_now;
      edge_q     <= edge_code;
      need_top_q <= vf[need_q].fcode;
    end
  end

  // A crossing up opens every code of the entry it needs to its members, so
  // each is credited up to that entry's top or its own, whichever is lower.
  // Crediting only this pair's step priced a crossing below a poorer
  // cluster's own ratio, and the two waited on each other.
  fcode_t [NUM_CLUSTERS-1:0] gained;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      gained[c] = target0_q[c];
      if (up_q) begin
        gained[c] = (top[c] < need_top_q) ? top[c] : need_top_q;
        if (gained[c] < target0_q[c]) begin
          gained[c] = target0_q[c];
        end
      end
    end
  end

  // A cluster below the edge that steps up gains the same entry, so its
  // codes past the edge count in the crossing's gain and cost, though it is
  // no member
  logic [NUM_CLUSTERS-1:0] climbs;
  logic [NUM_CLUSTERS-1:0] credited;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      climbs[c]   = up_q && !move[c][CLIMB_MOVE_W-1] && (move[c] != '0);
      credited[c] = (target0_q[c] > edge_q) || (climbs[c] && (gained[c] > edge_q));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      member_q <= '0;
      over_q   <= '0;
    end else if (en_over) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        member_q[c] <= target0_q[c] > edge_q;
        over_q[c]   <= credited[c] ? gained[c] - edge_q : '0;
      end
    end
  end

  assign est_req     = est_req_q;
  assign est_vcode   = est_vcode_q;
  assign need_rise_v = need_rise_v_q;
  assign target0     = target0_q;
  assign cand_up     = cand_up_q;
  assign cand_down   = cand_down_q;
  assign member      = member_q;
  assign over        = over_q;

endmodule
