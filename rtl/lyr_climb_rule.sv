// ============================================================================
// lyr_climb_rule.sv : climber step rule products and dead bands
// ============================================================================

module lyr_climb_rule
  import lyr_pkg::*;
#(
    parameter int unsigned PROD_W = 32,
    parameter int unsigned MANT_W = 15,
    parameter int unsigned RULE_W = PROD_W + 2
) (
    input logic clk,
    input logic rst_n,

    // Gradient pass
    input logic [       5:0] grad_state,
    input logic [PROD_W-1:0] product,
    input logic [       3:0] cfg_lambda_shift,

    // Gradients and sums of the cluster
    input logic                     gt_raw_sign,
    input logic                     gp_raw_sign,
    input logic                     gt_new_sign,
    input logic                     gp_new_sign,
    input logic                     dm_sign,
    input logic        [MANT_W-1:0] te,
    input logic signed [RULE_W-1:0] left_raw,
    input logic signed [RULE_W-1:0] left_filt,
    input logic signed [RULE_W-1:0] cap_band,

    // Rule terms for the step
    output logic signed [RULE_W-1:0] x_raw,
    output logic signed [RULE_W-1:0] x_filt,
    output logic signed [RULE_W-1:0] y_raw,
    output logic signed [RULE_W-1:0] y_filt,
    output logic                     cap_rule,
    output logic signed [RULE_W-1:0] eff_band,
    output logic signed [RULE_W-1:0] cap_band_neg,
    output logic signed [RULE_W-1:0] eff_band_neg,
    output logic                     elastic_low,
    output logic        [      12:0] kappa_f
);

  localparam int unsigned ELAS_W = PROD_W + 1;
  localparam int unsigned KAPPA_F_W = 13;

  typedef logic signed [RULE_W-1:0] rule_t;
  typedef logic signed [PROD_W:0] term_t;

  function automatic logic at(input logic [5:0] state, input logic [4:0] k);
    return state == {1'b1, k};
  endfunction

  function automatic term_t signed_term(input logic negative, input logic [PROD_W-1:0] value);
    term_t term;
    term = $signed({1'b0, value});
    return negative ? -term : term;
  endfunction

  term_t                       cap_term_raw_q;
  term_t                       cap_term_filt_q;
  rule_t                       x_raw_q;
  rule_t                       x_filt_q;
  logic                        cap_rule_q;
  term_t                       eff_t_raw_q;
  term_t                       eff_p_raw_q;
  term_t                       eff_t_filt_q;
  term_t                       eff_p_filt_q;
  rule_t                       y_raw_q;
  rule_t                       y_filt_q;
  rule_t                       eff_band_q;
  rule_t                       cap_band_neg_q;
  rule_t                       eff_band_neg_q;
  logic signed [   ELAS_W-1:0] elas_left_q;
  logic        [KAPPA_F_W-1:0] kappa_f_q;
  logic                        elastic_low_q;

  // Slots 9 and 10: lambda * G_P with its sign
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_term_raw_q <= '0;
    end else if (at(grad_state, 9)) begin
      cap_term_raw_q <= signed_term(!gp_raw_sign, product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_term_filt_q <= '0;
    end else if (at(grad_state, 10)) begin
      cap_term_filt_q <= signed_term(!gp_new_sign, product);
    end
  end

  // Slots 10 and 11: cap rule, G_T * 2^L - lambda * G_P
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_raw_q <= '0;
    end else if (at(grad_state, 10)) begin
      x_raw_q <= left_raw + RULE_W'(cap_term_raw_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      x_filt_q <= '0;
    end else if (at(grad_state, 11)) begin
      x_filt_q <= left_filt + RULE_W'(cap_term_filt_q);
    end
  end

  // Slot 11: lambda against the pair's throughput per watt
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_rule_q <= 1'b0;
    end else if (at(grad_state, 11)) begin
      cap_rule_q <= product >= (PROD_W'(te) << cfg_lambda_shift);
    end
  end

  // Slots 12 to 16: G_T * P - G_P * T, raw then filtered
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eff_t_raw_q <= '0;
    end else if (at(grad_state, 12)) begin
      eff_t_raw_q <= signed_term(gt_raw_sign, product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eff_p_raw_q <= '0;
    end else if (at(grad_state, 13)) begin
      eff_p_raw_q <= signed_term(!gp_raw_sign, product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eff_t_filt_q <= '0;
    end else if (at(grad_state, 14)) begin
      eff_t_filt_q <= signed_term(gt_new_sign, product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eff_p_filt_q <= '0;
    end else if (at(grad_state, 15)) begin
      eff_p_filt_q <= signed_term(!gp_new_sign, product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_raw_q <= '0;
    end else if (at(grad_state, 14)) begin
      y_raw_q <= RULE_W'(eff_t_raw_q) + RULE_W'(eff_p_raw_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      y_filt_q <= '0;
    end else if (at(grad_state, 16)) begin
      y_filt_q <= RULE_W'(eff_t_filt_q) + RULE_W'(eff_p_filt_q);
    end
  end

  // Slots 16 and 17: dead bands and their negatives
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eff_band_q <= '0;
    end else if (at(grad_state, 16)) begin
      eff_band_q <= RULE_W'($signed({1'b0, product}));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_band_neg_q <= '0;
      eff_band_neg_q <= '0;
    end else if (at(grad_state, 17)) begin
      cap_band_neg_q <= -cap_band;
      eff_band_neg_q <= -eff_band_q;
    end
  end

  // Slots 17, 18 and 21: elasticity against kappa
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elas_left_q <= '0;
    end else if (at(grad_state, 17)) begin
      elas_left_q <= dm_sign ? -$signed({1'b0, product << 6}) : $signed({1'b0, product << 6});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kappa_f_q <= '0;
    end else if (at(grad_state, 18)) begin
      kappa_f_q <= KAPPA_F_W'(product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      elastic_low_q <= 1'b0;
    end else if (at(grad_state, 21)) begin
      elastic_low_q <= elas_left_q < $signed({1'b0, product});
    end
  end

  assign x_raw        = x_raw_q;
  assign x_filt       = x_filt_q;
  assign y_raw        = y_raw_q;
  assign y_filt       = y_filt_q;
  assign cap_rule     = cap_rule_q;
  assign eff_band     = eff_band_q;
  assign cap_band_neg = cap_band_neg_q;
  assign eff_band_neg = eff_band_neg_q;
  assign elastic_low  = elastic_low_q;
  assign kappa_f      = kappa_f_q;

endmodule
