// ============================================================================
// lyr_climb_grad.sv : climber gradients, step rule and base codes
// ============================================================================

module lyr_climb_grad
  import lyr_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned PSUM_W = 32,
    parameter int unsigned REF_W  = WORK_SUM_W + 1,
    parameter int unsigned MOVE_W = FCODE_W + 1,
    parameter int unsigned COST_W = 15
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                     first,
    input logic                     grad_on,
    input logic [              4:0] grad_slot,
    input logic [CLUSTER_IDX_W-1:0] grad_cluster,
    input logic [       PROD_W-1:0] product,
    input logic                     start,

    // Pair data
    input work_sum_t [             1:0][NUM_CLUSTERS-1:0]             work_sum,
    input logic      [             1:0][NUM_CLUSTERS-1:0][PSUM_W-1:0] pwr_sum,
    input logic      [NUM_CLUSTERS-1:0]                               sign,
    input fcode_t    [NUM_CLUSTERS-1:0]                               code_up,
    input fcode_t    [NUM_CLUSTERS-1:0]                               code_down,
    input logic      [NUM_CLUSTERS-1:0]                               measured,
    input logic      [NUM_CLUSTERS-1:0]                               flagged,
    input logic                                                       end_commit,

    // Settings and limits
    input logic      [             3:0] cfg_delta,
    input logic      [             3:0] cfg_step_min,
    input logic      [             3:0] cfg_step_max,
    input logic      [             2:0] cfg_filt_k,
    input logic      [             7:0] cfg_kappa,
    input logic      [             5:0] cfg_t_shift,
    input logic      [             5:0] cfg_p_shift,
    input logic      [            15:0] cfg_dead_band,
    input logic      [             3:0] cfg_lambda_shift,
    input mode_e                        mode,
    input fcode_t    [NUM_CLUSTERS-1:0] fmax,
    input vcode_t                       ll_guard,
    input vf_table_t                    vf,
    input fcode_t                       limit_ceiling,
    input logic                         limit_active,
    input fcode_t    [NUM_CLUSTERS-1:0] therm_ceiling,
    input logic                         oc_active,
    input fcode_t                       oc_ceiling,
    input lambda_t                      lambda,
    input lambda_t                      lambda_min,
    input fcode_t    [NUM_CLUSTERS-1:0] base,
    input logic                         park_write,
    input logic      [NUM_CLUSTERS-1:0] parked,
    input logic      [NUM_CLUSTERS-1:0] limited,
    input logic      [             3:0] chosen,

    // Multiplier operands
    output logic             mul_en,
    output logic [MUL_W-1:0] mul_x,
    output logic [MUL_W-1:0] mul_y,

    // State
    output grad_t   [NUM_CLUSTERS-1:0]             grad_t_filt,
    output grad_t   [NUM_CLUSTERS-1:0]             grad_p_filt,
    output step_t   [NUM_CLUSTERS-1:0]             step,
    output logic    [NUM_CLUSTERS-1:0][ REF_W-1:0] ref_sum,
    output fcode_t  [NUM_CLUSTERS-1:0]             ref_base,
    output logic    [NUM_CLUSTERS-1:0]             ref_valid,
    output logic    [NUM_CLUSTERS-1:0][MOVE_W-1:0] move,
    output logic    [NUM_CLUSTERS-1:0][COST_W-1:0] cost,
    output grad_t   [NUM_CLUSTERS-1:0]             gain,
    output logic    [NUM_CLUSTERS-1:0]             elastic,
    output lambda_t                                lambda_held,
    output fcode_t                                 f_lo,
    output fcode_t  [NUM_CLUSTERS-1:0]             f_hi,
    output fcode_t  [NUM_CLUSTERS-1:0]             top
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned      SUM_W      = WORK_SUM_W + 1;
  localparam int unsigned      DP_W       = PSUM_W + 1;
  localparam int unsigned      GAP_W      = 5;
  localparam int unsigned      RECIP_W    = 16;
  localparam int unsigned      NORM_W     = 6;
  localparam int unsigned      MANT_W     = 15;
  localparam int unsigned      ERR_W      = GRAD_W + 1;
  localparam int unsigned      RULE_W     = PROD_W + 2;
  localparam int unsigned      KAPPA_F_W  = 13;
  // verilog_format: on

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [NORM_W-1:0] norm_t;
  typedef logic signed [RULE_W-1:0] rule_t;
  typedef logic [RECIP_W-1:0] recip_t;

  // Register enable of the limits, step size
  logic                      en_limits;
  logic [3:0]                delta;

  // ==========================================================================
  // Limits, taken in the cycle after the pair tick
  // ==========================================================================
  fcode_t                    f_lo_now;
  fcode_t                    top_now;
  logic   [FCODE_W:0]        limit_less;
  fcode_t                    limit_hold;
  fcode_t                    f_lo_q;
  fcode_t                    entry_top_q;
  fcode_t [NUM_CLUSTERS-1:0] f_hi_q;
  fcode_t [NUM_CLUSTERS-1:0] ceiling_q;
  fcode_t [NUM_CLUSTERS-1:0] cap_q;
  logic                      cap_next_q;
  logic                      en_cap_flag;
  logic                      en_cap;

  // Highest compute entry whose guarded code stays within 8 bits. The test
  // vcode + guard <= 255 is written as vcode <= ~guard, which is the same for
  // 8-bit codes and needs no carry chain.
  always_comb begin
    f_lo_now = (vf[0].fcode == '0) ? FCODE_W'(1) : vf[0].fcode;
    top_now  = f_lo_now;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (vf[i].vcode <= ~ll_guard) begin
        top_now = vf[i].fcode;
      end
    end
  end

  // While the limiter ceiling is active and λ sits at LAMBDA_MIN, the bases
  // are held delta below the ceiling, floored at F_LO. Both halves of the
  // pair then fit under the ceiling, so the pair measures and λ can rise.
  // Above the floor λ prices the cap and the plain ceiling applies.
  assign limit_less = {1'b0, limit_ceiling} - (FCODE_W + 1)'(delta);
  assign limit_hold = (!limit_active || (lambda != lambda_min)) ? limit_ceiling :
                      (limit_less[FCODE_W] || (limit_less[FCODE_W-1:0] < f_lo_now)) ? f_lo_now :
                      limit_less[FCODE_W-1:0];

  assign en_limits   = first;
  assign en_cap_flag = first || cap_next_q;
  assign en_cap      = cap_next_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_lo_q      <= '0;
      entry_top_q <= '0;
      ceiling_q   <= '0;
    end else if (en_limits) begin
      f_lo_q      <= f_lo_now;
      entry_top_q <= top_now;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        ceiling_q[c] <= min_fcode(
            min_fcode(limit_hold, therm_ceiling[c]), oc_active ? oc_ceiling : FCODE_MAX
        );
      end
    end
  end

  // The entry search ends in its own register, so the cluster limits and the
  // tops are formed one cycle after the sample. f_hi_q holds the sampled fmax
  // for that cycle, in which nothing reads it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_next_q <= 1'b0;
      f_hi_q     <= '0;
    end else if (en_cap_flag) begin
      cap_next_q <= first;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        f_hi_q[c] <= first ? fmax[c] : min_fcode(f_hi_q[c], entry_top_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_q <= '0;
    end else if (en_cap) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        cap_q[c] <= min_fcode(min_fcode(f_hi_q[c], entry_top_q), ceiling_q[c]);
      end
    end
  end

  assign f_lo = f_lo_q;
  assign f_hi = f_hi_q;
  assign top  = cap_q;

  // ==========================================================================
  // Gradient pass: slot and cluster
  // ==========================================================================
  logic [              4:0] slot;
  logic [CLUSTER_IDX_W-1:0] cl;

  assign slot = grad_slot;
  assign cl   = grad_cluster;

  logic [5:0] grad_state;

  assign grad_state = {grad_on, slot};

  function automatic logic at(input logic [5:0] state, input logic [4:0] k);
    return state == {1'b1, k};
  endfunction

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  logic [3:0] step_min;
  logic [3:0] step_max;
  logic       effic;

  assign delta    = (cfg_delta == '0) ? 4'd1 : cfg_delta;
  assign step_min = (cfg_step_min == '0) ? 4'd1 : cfg_step_min;
  assign step_max = (cfg_step_max < step_min) ? step_min : cfg_step_max;
  assign effic    = (mode == MODE_EFFIC);

  // --------------------------------------------------------------------------
  // Cluster data, up half and down half
  // --------------------------------------------------------------------------
  logic                   up_half;
  work_sum_t              t_up;
  work_sum_t              t_down;
  logic      [PSUM_W-1:0] p_up;
  logic      [PSUM_W-1:0] p_down;
  work_sum_t              t_up_q;
  work_sum_t              t_down_q;
  logic      [PSUM_W-1:0] p_up_q;
  logic      [PSUM_W-1:0] p_down_q;
  fcode_t                 f_up;
  fcode_t                 f_down;
  logic                   kept;

  assign up_half = !sign[cl];
  assign t_up    = work_sum[up_half][cl];
  assign t_down  = work_sum[!up_half][cl];
  assign p_up    = pwr_sum[up_half][cl];
  assign p_down  = pwr_sum[!up_half][cl];
  assign f_up    = code_up[cl];
  assign f_down  = code_down[cl];
  assign kept    = measured[cl] && !flagged[cl];

  function automatic norm_t norm_shift(input logic [SUM_W-1:0] value);
    norm_t shift;
    shift = '0;
    for (int i = MANT_W; i < SUM_W; i++) begin
      if (value[i]) begin
        shift = NORM_W'(i - (MANT_W - 1));
      end
    end
    return shift;
  endfunction

  function automatic grad_t sat_grad(input logic signed [SUM_W-1:0] value);
    if (value > SUM_W'(signed'(16'sh7FFF))) begin
      return 16'sh7FFF;
    end else if (value < SUM_W'(signed'(-16'sh8000))) begin
      return -16'sh8000;
    end
    return value[GRAD_W-1:0];
  endfunction

  function automatic logic [GRAD_W-1:0] magnitude(input grad_t value);
    return value[GRAD_W-1] ? GRAD_W'(-value) : value;
  endfunction

  // ==========================================================================
  // Slots 0 to 7: cluster data, differences, sums, scaling and filter
  // ==========================================================================
  logic        [        WORK_W:0] dt_low_q;
  logic        [        WORK_W:0] st_low_q;
  logic signed [        DP_W-1:0] dp_q;
  logic        [        DP_W-1:0] sp_q;
  logic        [              16:0] sp_low_q;
  logic        [SUM_W-WORK_W-1:0] dt_high_q;
  logic        [SUM_W-WORK_W-1:0] st_high_q;
  norm_t                          half_norm_q;
  logic        [       SUM_W-1:0] tp_q;
  logic        [        DP_W-1:0] pp_q;
  mant_t                          up_q;
  mant_t                          down_q;
  grad_t                          gt_raw_q;
  norm_t                          eff_norm_q;
  logic signed [      GRAD_W-1:0] dm_q;
  logic        [      GRAD_W-1:0] sm_q;
  grad_t                          gp_raw_q;
  mant_t                          te_q;
  mant_t                          pe_q;
  logic signed [       ERR_W-1:0] et_q;
  rule_t                          left_raw_q;
  logic signed [       ERR_W-1:0] ep_q;
  grad_t                          gt_new_q;
  grad_t                          gp_new_q;
  rule_t                          left_filt_q;
  rule_t                          cap_band_q;
  logic signed [       SUM_W-1:0] dt_full;
  logic        [       SUM_W-1:0] st_full;
  grad_t                          gt_old;
  grad_t                          gp_old;
  grad_t       [NUM_CLUSTERS-1:0] gt_q;
  grad_t       [NUM_CLUSTERS-1:0] gp_q;

  assign dt_full = {dt_high_q, dt_low_q[WORK_W-1:0]};
  assign st_full = {st_high_q, st_low_q[WORK_W-1:0]};
  assign gt_old  = gt_q[cl];
  assign gp_old  = gp_q[cl];

  // Slot 0: the cluster's sums, so that no adder follows the wide selects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t_up_q   <= '0;
      t_down_q <= '0;
      p_up_q   <= '0;
      p_down_q <= '0;
    end else if (at(grad_state, 0)) begin
      t_up_q   <= t_up;
      t_down_q <= t_down;
      p_up_q   <= p_up;
      p_down_q <= p_down;
    end
  end

  // Slot 1: low words and powers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dt_low_q <= '0;
      st_low_q <= '0;
      dp_q     <= '0;
      sp_low_q <= '0;
    end else if (at(grad_state, 1)) begin
      dt_low_q <= {1'b0, t_up_q[WORK_W-1:0]} - {1'b0, t_down_q[WORK_W-1:0]};
      st_low_q <= {1'b0, t_up_q[WORK_W-1:0]} + {1'b0, t_down_q[WORK_W-1:0]};
      dp_q     <= $signed({1'b0, p_up_q}) - $signed({1'b0, p_down_q});
      sp_low_q <= {1'b0, p_up_q[15:0]} + {1'b0, p_down_q[15:0]};
    end
  end

  // Slot 2: high half of the power sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sp_q <= '0;
    end else if (at(grad_state, 2)) begin
      sp_q <= {{1'b0, p_up_q[PSUM_W-1:16]} + {1'b0, p_down_q[PSUM_W-1:16]} +
               (DP_W - 16)'(sp_low_q[16]), sp_low_q[15:0]};
    end
  end

  // Slot 2: high parts, shift of the halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dt_high_q   <= '0;
      st_high_q   <= '0;
      half_norm_q <= '0;
    end else if (at(grad_state, 2)) begin
      dt_high_q   <= (SUM_W - WORK_W)'(t_up_q[WORK_SUM_W-1:WORK_W]) -
                     (SUM_W - WORK_W)'(t_down_q[WORK_SUM_W-1:WORK_W]) -
                     (SUM_W - WORK_W)'(dt_low_q[WORK_W]);
      st_high_q   <= (SUM_W - WORK_W)'(t_up_q[WORK_SUM_W-1:WORK_W]) +
                     (SUM_W - WORK_W)'(t_down_q[WORK_SUM_W-1:WORK_W]) +
                     (SUM_W - WORK_W)'(st_low_q[WORK_W]);
      half_norm_q <= norm_shift({1'b0, t_up_q | t_down_q});
    end
  end

  // Slot 3: shifts of the pair values, halves to 15 bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tp_q   <= '0;
      pp_q   <= '0;
      up_q   <= '0;
      down_q <= '0;
    end else if (at(grad_state, 3)) begin
      tp_q   <= st_full >> cfg_t_shift;
      pp_q   <= sp_q >> cfg_p_shift;
      up_q   <= MANT_W'(t_up_q >> half_norm_q);
      down_q <= MANT_W'(t_down_q >> half_norm_q);
    end
  end

  // Slot 4: raw throughput gradient, elasticity terms
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gt_raw_q   <= '0;
      eff_norm_q <= '0;
      dm_q       <= '0;
      sm_q       <= '0;
    end else if (at(grad_state, 4)) begin
      gt_raw_q   <= sat_grad(dt_full >>> cfg_t_shift);
      eff_norm_q <= norm_shift(tp_q | SUM_W'(pp_q));
      dm_q       <= $signed({1'b0, up_q}) - $signed({1'b0, down_q});
      sm_q       <= GRAD_W'(up_q) + GRAD_W'(down_q);
    end
  end

  // Slot 5: raw power gradient, pair values to 15 bits, throughput error
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gp_raw_q   <= '0;
      te_q       <= '0;
      pe_q       <= '0;
      et_q       <= '0;
      left_raw_q <= '0;
    end else if (at(grad_state, 5)) begin
      gp_raw_q   <= sat_grad(SUM_W'(dp_q >>> cfg_p_shift));
      te_q       <= MANT_W'(tp_q >> eff_norm_q);
      pe_q       <= MANT_W'(pp_q >> eff_norm_q);
      et_q       <= ERR_W'(gt_raw_q) - ERR_W'(gt_old);
      left_raw_q <= RULE_W'(gt_raw_q) <<< cfg_lambda_shift;
    end
  end

  // Slot 6: throughput filter, power error, dead band of the cap rule
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gt_new_q   <= '0;
      ep_q       <= '0;
      cap_band_q <= '0;
    end else if (at(grad_state, 6)) begin
      gt_new_q   <= GRAD_W'(ERR_W'(gt_old) + (et_q >>> cfg_filt_k));
      ep_q       <= ERR_W'(gp_raw_q) - ERR_W'(gp_old);
      cap_band_q <= RULE_W'({1'b0, cfg_dead_band}) <<< cfg_lambda_shift;
    end
  end

  // Slot 7: power filter
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gp_new_q    <= '0;
      left_filt_q <= '0;
    end else if (at(grad_state, 7)) begin
      gp_new_q    <= GRAD_W'(ERR_W'(gp_old) + (ep_q >>> cfg_filt_k));
      left_filt_q <= RULE_W'(gt_new_q) <<< cfg_lambda_shift;
    end
  end

  // ==========================================================================
  // Slots 9 to 21: products of the step rule
  // ==========================================================================
  rule_t                       x_raw_q;
  rule_t                       x_filt_q;
  rule_t                       y_raw_q;
  rule_t                       y_filt_q;
  logic                        cap_rule_q;
  rule_t                       eff_band_q;
  rule_t                       cap_band_neg_q;
  rule_t                       eff_band_neg_q;
  logic                        elastic_low_q;
  logic        [KAPPA_F_W-1:0] kappa_f_q;

  lyr_climb_rule #(
      .PROD_W(PROD_W),
      .MANT_W(MANT_W),
      .RULE_W(RULE_W)
  ) u_rule (
      .clk             (clk),
      .rst_n           (rst_n),
      .grad_state      (grad_state),
      .product         (product),
      .cfg_lambda_shift(cfg_lambda_shift),
      .gt_raw_sign     (gt_raw_q[GRAD_W-1]),
      .gp_raw_sign     (gp_raw_q[GRAD_W-1]),
      .gt_new_sign     (gt_new_q[GRAD_W-1]),
      .gp_new_sign     (gp_new_q[GRAD_W-1]),
      .dm_sign         (dm_q[GRAD_W-1]),
      .te              (te_q),
      .left_raw        (left_raw_q),
      .left_filt       (left_filt_q),
      .cap_band        (cap_band_q),
      .x_raw           (x_raw_q),
      .x_filt          (x_filt_q),
      .y_raw           (y_raw_q),
      .y_filt          (y_filt_q),
      .cap_rule        (cap_rule_q),
      .eff_band        (eff_band_q),
      .cap_band_neg    (cap_band_neg_q),
      .eff_band_neg    (eff_band_neg_q),
      .elastic_low     (elastic_low_q),
      .kappa_f         (kappa_f_q)
  );

  // ==========================================================================
  // Slots 22 and 23: cost and gain per code
  // ==========================================================================
  // RECIP(g) = ceil(32768 / g) turns a change over the pair's gap into a
  // change per code without a divider.
  function automatic recip_t recip(input logic [GAP_W-1:0] width);
    recip_t value;
    value = '0;
    for (int g = 1; g < (1 << GAP_W); g++) begin
      if (int'(width) == g) begin
        value = RECIP_W'((32768 + g - 1) / g);
      end
    end
    return value;
  endfunction

  logic  [ GAP_W-1:0] gap;
  logic  [COST_W-1:0] cost_new_q;
  grad_t              gain_new_q;

  assign gap = GAP_W'(f_up - f_down);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_new_q <= '0;
    end else if (at(grad_state, 22)) begin
      cost_new_q <= COST_W'(product >> 15);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_new_q <= '0;
    end else if (at(grad_state, 23)) begin
      gain_new_q <= gt_raw_q[GRAD_W-1] ? -grad_t'(product >> 15) : grad_t'(product >> 15);
    end
  end

  // λ is held for the whole pass from its first slot
  lambda_t lambda_q;
  logic    en_lambda;

  assign en_lambda = at(grad_state, 0) && (cl == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_q <= '0;
    end else if (en_lambda) begin
      lambda_q <= lambda;
    end
  end

  assign lambda_held = lambda_q;

  // ==========================================================================
  // Slots 22 to 31: directions, step size and per-cluster state
  // ==========================================================================
  step_t step_new;

  lyr_climb_step #(
      .RULE_W(RULE_W),
      .REF_W (REF_W),
      .MOVE_W(MOVE_W),
      .COST_W(COST_W)
  ) u_step (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .grad_state  (grad_state),
      .cl          (cl),
      .product     (product[FCODE_W-1:0]),
      .kept        (kept),
      .flagged     (measured[cl] && flagged[cl]),
      .effic       (effic),
      .step_min    (step_min),
      .step_max    (step_max),
      .delta       (delta),
      .end_commit  (end_commit),
      .x_raw       (x_raw_q),
      .x_filt      (x_filt_q),
      .y_raw       (y_raw_q),
      .y_filt      (y_filt_q),
      .cap_band    (cap_band_q),
      .cap_band_neg(cap_band_neg_q),
      .eff_band    (eff_band_q),
      .eff_band_neg(eff_band_neg_q),
      .cap_rule    (cap_rule_q),
      .elastic_low (elastic_low_q),
      .gt_new      (gt_new_q),
      .gp_new      (gp_new_q),
      .cost_new    (cost_new_q),
      .gain_new    (gain_new_q),
      .pair_sum    (st_full),
      .base_now    (base[cl]),
      .f_lo        (f_lo_q),
      .top         (cap_q[cl]),
      .park_write  (park_write),
      .parked      (parked),
      .limited   (limited),
      .chosen      (chosen),
      .step_new    (step_new),
      .grad_t_filt (gt_q),
      .grad_p_filt (gp_q),
      .step        (step),
      .ref_sum     (ref_sum),
      .ref_base    (ref_base),
      .ref_valid   (ref_valid),
      .move        (move),
      .cost        (cost),
      .gain        (gain),
      .elastic     (elastic)
  );

  assign grad_t_filt = gt_q;
  assign grad_p_filt = gp_q;

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================
  assign mul_en = at(
      grad_state, 7
  ) || at(
      grad_state, 8
  ) || at(
      grad_state, 9
  ) || at(
      grad_state, 10
  ) || at(
      grad_state, 11
  ) || at(
      grad_state, 12
  ) || at(
      grad_state, 13
  ) || at(
      grad_state, 14
  ) || at(
      grad_state, 15
  ) || at(
      grad_state, 16
  ) || at(
      grad_state, 19
  ) || at(
      grad_state, 20
  ) || at(
      grad_state, 21
  ) || at(
      grad_state, 24
  );

  always_comb begin
    mul_x = '0;
    mul_y = '0;
    case (slot)
      5'd7: begin
        mul_x = lambda_q;
        mul_y = magnitude(gp_raw_q);
      end
      5'd8: begin
        mul_x = lambda_q;
        mul_y = magnitude(gp_new_q);
      end
      5'd9: begin
        mul_x = lambda_q;
        mul_y = MUL_W'(pe_q);
      end
      5'd10: begin
        mul_x = magnitude(gt_raw_q);
        mul_y = MUL_W'(pe_q);
      end
      5'd11: begin
        mul_x = magnitude(gp_raw_q);
        mul_y = MUL_W'(te_q);
      end
      5'd12: begin
        mul_x = magnitude(gt_new_q);
        mul_y = MUL_W'(pe_q);
      end
      5'd13: begin
        mul_x = magnitude(gp_new_q);
        mul_y = MUL_W'(te_q);
      end
      5'd14: begin
        mul_x = cfg_dead_band;
        mul_y = MUL_W'(pe_q);
      end
      5'd15: begin
        mul_x = magnitude(dm_q);
        mul_y = MUL_W'({1'b0, f_up} + {1'b0, f_down});
      end
      5'd16: begin
        mul_x = MUL_W'(cfg_kappa);
        mul_y = MUL_W'(f_up - f_down);
      end
      5'd19: begin
        mul_x = sm_q;
        mul_y = MUL_W'(kappa_f_q);
      end
      5'd20: begin
        mul_x = gp_raw_q[GRAD_W-1] ? '0 : gp_raw_q;
        mul_y = recip(gap);
      end
      5'd21: begin
        mul_x = magnitude(gt_raw_q);
        mul_y = recip(gap);
      end
      5'd24: begin
        mul_x = MUL_W'(step_new);
        mul_y = MUL_W'(delta);
      end
      default: begin
        mul_x = '0;
        mul_y = '0;
      end
    endcase
  end

endmodule
