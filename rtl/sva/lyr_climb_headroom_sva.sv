// ============================================================================
// lyr_climb_headroom_sva.sv : climber current term and crossing room
// ============================================================================

module lyr_climb_headroom_sva
  import lyr_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned IN_W   = 28
) (
    input logic              clk,
    input logic              rst_n,
    input logic              grad_on,
    input logic              est_req,
    input logic              mul_en,
    input logic [ MUL_W-1:0] mul_x,
    input logic [ MUL_W-1:0] mul_y,
    input logic [PROD_W-1:0] product,
    input logic              en_current_in,
    input logic              en_scale_first,
    input logic              en_allowance,
    input logic              en_cross_room,
    input logic [ MUL_W-1:0] scale,
    input logic [       7:0] code_rise,
    input logic [ IN_W-1:0]  limit_n,
    input logic [      15:0] current_term,
    input logic [      15:0] cross_room,
    input sample_t           limit_current,
    input sample_t           current_limit
);

  // ==========================================================================
  // Multiplier slots
  // ==========================================================================
  // The budget ORs these operands into the gradient pass, so they must be
  // zero outside the unit's own slots
  a_operands_in_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    mul_en |-> (grad_on || est_req))
  else $error("current term operands outside the gradient pass and the estimate request");

  a_operands_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !mul_en |-> ((mul_x == '0) && (mul_y == '0)))
  else $error("current term operands not zero outside their slots");

  // The allowance is selected in the request cycle and read at post slot 1.
  // No other product may land in between, whenever the estimates arrive.
  a_allowance_product :
  assert property (@(posedge clk) disable iff (!rst_n)
    en_allowance |-> (product == (PROD_W'(scale) * PROD_W'(code_rise))))
  else $error("product at the crossing room is %0d, not the allowance %0d times %0d", product,
              scale, code_rise);

  // ==========================================================================
  // Values
  // ==========================================================================
  a_mantissa_normal :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && en_scale_first |=> (scale[MUL_W-1] || (limit_n == '0)))
  else $error("limit mantissa %04h without its top bit", scale);

  // A crossing never has less room than the present current term
  a_cross_room_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && en_cross_room |=> (cross_room >= current_term))
  else $error("crossing room %0d below the current term %0d", cross_room, current_term);

  a_guarded_limit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && en_current_in |=> (limit_current <= $past(current_limit)))
  else $error("guarded current limit %0d above ILIMIT %0d", limit_current, $past(current_limit));

endmodule

bind lyr_climb_headroom lyr_climb_headroom_sva #(
    .MUL_W (MUL_W),
    .PROD_W(PROD_W),
    .IN_W  (IN_W)
) u_headroom_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .grad_on       (grad_on),
    .est_req       (est_req),
    .mul_en        (mul_en),
    .mul_x         (mul_x),
    .mul_y         (mul_y),
    .product       (product),
    .en_current_in (en_current_in),
    .en_scale_first(en_exponent),
    .en_allowance  (en_allowance),
    .en_cross_room (en_cross_room),
    .scale         (scale_q),
    .code_rise     (code_rise),
    .limit_n       (limit_n_q),
    .current_term  (current_term_q),
    .cross_room    (cross_room_q),
    .limit_current (limit_current_q),
    .current_limit (current_limit)
);
