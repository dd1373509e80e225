// ============================================================================
// lyr_climb_cross_sva.sv : crossing decision and fit checks
// ============================================================================

module lyr_climb_cross_sva
  import lyr_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned HEAD_W = 34
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         effic,
    input logic                                         en_clamp,
    input logic                                         cand_up,
    input logic                                         pass_up,
    input logic                                         fits,
    input logic                                         taken_up,
    input logic                                         take_up,
    input logic   [NUM_CLUSTERS-1:0]                    member,
    input logic   [NUM_CLUSTERS-1:0]                    parked_now,
    input fcode_t [NUM_CLUSTERS-1:0]                    clamp,
    input fcode_t                                       entry_top,
    input logic   [CLUSTER_IDX_W-1:0]                   best,
    input logic                                         mul_en,
    input logic   [       MUL_W-1:0]                    mul_x,
    input logic   [       MUL_W-1:0]                    mul_y,
    input logic                                         en_limit,
    input logic signed [HEAD_W-1:0]                     headroom,
    input logic   [              15:0]                  cross_room,
    input logic signed [HEAD_W-1:0]                     limit_room
);

  // ==========================================================================
  // Decision
  // ==========================================================================
  a_refused_parks :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && en_clamp && cand_up && !taken_up |=> (!take_up && (parked_now == member)))
  else $error("refused crossing up not parked, or still taken");

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    a_refused_clamp :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && en_clamp && cand_up && !taken_up && member[c] |=> (clamp[c] == entry_top))
    else $error("member %0d of a refused crossing not clamped to the entry top", c);
  end : g_cluster

  // Only the cap rule's fit refuses a crossing that passed its λ test
  a_fit_refusal :
  assert property (@(posedge clk) disable iff (!rst_n)
    en_clamp && pass_up && !taken_up |-> (!effic && !fits))
  else $error("crossing that passed its λ test refused without a failed fit");

  // A positive gain needs a member, so a crossing that passed the cap rule's
  // λ test has one
  a_best_member :
  assert property (@(posedge clk) disable iff (!rst_n)
    en_clamp && pass_up && !effic |-> member[best])
  else $error("best member %0d of the crossing is not a member", best);

  // The multiplier ORs these operands into the others
  a_operands_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mul_en |-> ((mul_x == '0) && (mul_y == '0)))
  else $error("crossing multiplier operands not zero outside its slots");

  // The fit takes the lower of H and H_X, and H_X of 65535 leaves it H
  a_limit_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && en_limit |=> ((limit_room <= $past(headroom)) &&
                  (($past(cross_room) == 16'hFFFF) ? (limit_room == $past(headroom))
                                                    : (limit_room <= HEAD_W'($signed({1'b0, $past(cross_room)}))))))
  else $error("fit room %0d is not the lower of H and H_X", limit_room);

  // ==========================================================================
  // Coverage
  // ==========================================================================
  c_refused_for_fit :
  cover property (@(posedge clk) disable iff (!rst_n) en_clamp && pass_up && !effic && !fits);

  c_fit_taken :
  cover property (@(posedge clk) disable iff (!rst_n) en_clamp && pass_up && !effic && fits);

endmodule

bind lyr_climb_cross lyr_climb_cross_sva #(
    .MUL_W (MUL_W),
    .HEAD_W(HEAD_W)
) u_cross_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .effic     (effic),
    .en_clamp  (en_clamp),
    .cand_up   (cand_up_q),
    .pass_up   (pass_up_q),
    .fits      (fits),
    .taken_up  (taken_up),
    .take_up   (take_up_q),
    .member    (member_q),
    .parked_now(parked_now_q),
    .clamp     (clamp_q),
    .entry_top (entry_top),
    .best      (best),
    .mul_en    (mul_en),
    .mul_x     (mul_x),
    .mul_y       (mul_y),
    .en_limit    (u_fit.en_limit),
    .headroom    (headroom),
    .cross_room  (cross_room),
    .limit_room  (u_fit.limit_room_q)
);
