// ============================================================================
// lyr_climb_cross.sv : climber entry crossings and their fit
// ============================================================================

module lyr_climb_cross
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned PSUM_W = 32,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned SUM_W  = 28,
    parameter int unsigned HEAD_W = 34
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic              abort,
    input logic              pair_valid,
    input logic              prep_on,
    input logic [       2:0] prep_count,
    input logic              post_on,
    input logic [SLOT_W-1:0] slot,

    // Settings and limits of the pair tick
    input logic                             effic,
    input logic      [              15:0]   cfg_dead_band,
    input vf_table_t                        vf,
    input vcode_t                           guard,
    input fcode_t                           f_lo,
    input fcode_t    [  NUM_CLUSTERS-1:0]   top,
    input fcode_t                           held_top,
    input logic      [    VF_ENTRIES-1:0]   usable,
    input logic      [      VF_IDX_W-1:0]   top_entry,

    // Pair entry
    input fcode_t [NUM_CLUSTERS-1:0] base,
    input logic   [    VF_IDX_W-1:0] entry,
    input fcode_t                    entry_top,
    input fcode_t                    entry_below,
    input vcode_t                    entry_vcode,
    input logic                      entry_zero,

    // Results of the gradient pass
    input move_t [NUM_CLUSTERS-1:0] move,
    input cost_t [NUM_CLUSTERS-1:0] cost,
    input grad_t [NUM_CLUSTERS-1:0] gain,
    input grad_t [NUM_CLUSTERS-1:0] grad_t_filt,
    input grad_t [NUM_CLUSTERS-1:0] grad_p_filt,
    input logic  [NUM_CLUSTERS-1:0] elastic,
    input logic  [NUM_CLUSTERS-1:0] kept,

    // Estimates and headroom
    input logic                     present,
    input logic        [      15:0] rail_cost,
    input logic        [PSUM_W-1:0] rail_weight,
    input logic        [  PSUM_W:0] weight_band,
    input logic signed [HEAD_W-1:0] headroom,
    input logic        [      15:0] cross_room,

    // Rail estimate request
    output logic         est_req,
    output vcode_t [1:0] est_vcode,

    // Multiplier
    output logic              mul_en,
    output logic [ MUL_W-1:0] mul_x,
    output logic [ MUL_W-1:0] mul_y,
    input  logic [PROD_W-1:0] product,

    // Decisions
    output logic                    take_up,
    output logic                    pass_up,
    output logic [NUM_CLUSTERS-1:0] parked_now,
    output fcode_t [NUM_CLUSTERS-1:0] clamp,
    output logic [             7:0] need_rise_v
);

  // --------------------------------------------------------------------------
  // Schedule after the estimates
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CX_W      = 27;
  localparam int unsigned NORM_W    = 4;
  localparam int unsigned PART_W    = 23;
  localparam int unsigned MATCHES   = NUM_CLUSTERS - 1;

  localparam logic [SLOT_W-1:0] SLOT_GAIN    = SLOT_W'(8);
  localparam logic [SLOT_W-1:0] SLOT_COMPARE = SLOT_W'(19);
  localparam logic [SLOT_W-1:0] SLOT_DECIDE  = SLOT_W'(20);
  localparam logic [SLOT_W-1:0] SLOT_COST    = SLOT_W'(20);
  localparam logic [SLOT_W-1:0] SLOT_RANK    = SLOT_W'(28);
  localparam logic [SLOT_W-1:0] SLOT_NORM    = SLOT_W'(30);
  localparam logic [SLOT_W-1:0] SLOT_SCALE   = SLOT_W'(31);
  localparam logic [SLOT_W-1:0] SLOT_BAND    = SLOT_W'(38);
  localparam logic [SLOT_W-1:0] SLOT_FREE    = SLOT_W'(59);
  localparam logic [SLOT_W-1:0] SLOT_MIN     = SLOT_W'(67);
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] gsum_t;

  // Register enables
  logic en_decode;
  logic en_operand;
  logic en_tag;
  logic en_gain;
  logic en_compare;
  logic en_decide;
  logic en_cost_load;
  logic en_cost;
  logic en_norm;
  logic en_scale;
  logic en_clamp;

  function automatic logic at_post(input logic on, input logic [SLOT_W-1:0] count,
                                   input logic [SLOT_W-1:0] k);
    return on && (count == k);
  endfunction

  function automatic logic [MUL_W-1:0] magnitude(input grad_t value);
    return value[GRAD_W-1] ? MUL_W'(-value) : MUL_W'(value);
  endfunction

  // ==========================================================================
  // Set-up: full-step targets, the entry they need, the estimate request
  // ==========================================================================
  fcode_t [NUM_CLUSTERS-1:0] target0_q;
  logic                      cand_up_q;
  logic                      cand_down_q;
  logic   [NUM_CLUSTERS-1:0] member_q;
  fcode_t [NUM_CLUSTERS-1:0] over_q;

  lyr_climb_target u_target (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .pair_valid (pair_valid),
      .prep_on    (prep_on),
      .prep_count (prep_count),
      .effic      (effic),
      .vf         (vf),
      .guard      (guard),
      .f_lo       (f_lo),
      .top        (top),
      .held_top   (held_top),
      .usable     (usable),
      .top_entry  (top_entry),
      .base       (base),
      .move       (move),
      .entry      (entry),
      .entry_top  (entry_top),
      .entry_below(entry_below),
      .entry_vcode(entry_vcode),
      .entry_zero (entry_zero),
      .est_req    (est_req),
      .est_vcode  (est_vcode),
      .target0    (target0_q),
      .cand_up    (cand_up_q),
      .cand_down  (cand_down_q),
      .member     (member_q),
      .over       (over_q),
      .need_rise_v(need_rise_v)
  );

  // Own down verdicts of this pair. A crossing down moves the top entry only
  // when every cluster in it steps down by its own rule, because the rail
  // saving alone is priced below λ's settling point and would cycle the rail.
  logic [NUM_CLUSTERS-1:0] going_down;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      going_down[c] = kept[c] && move[c][CLIMB_MOVE_W-1];
    end
  end

  // ==========================================================================
  // Products after the estimates: decode, operands and tags
  // ==========================================================================
  // A product's kind is decoded two slots ahead and its operands one slot
  // ahead, so that every select starts from flops. The tag then travels with
  // the product and tells each sum what it sees, two slots after the select.
  typedef enum logic [3:0] {
    KIND_NONE  = 4'd0,
    KIND_GAIN  = 4'd1,
    KIND_COST  = 4'd2,
    KIND_RANK1 = 4'd3,
    KIND_RANK2 = 4'd4,
    KIND_BAND  = 4'd5,
    KIND_LEFT  = 4'd6,
    KIND_RIGHT = 4'd7,
    KIND_FREE  = 4'd8,
    KIND_MIN   = 4'd9
  } kind_t;

  typedef logic [CLUSTER_IDX_W-1:0] idx_t;

  typedef struct packed {
    kind_t      kind;
    idx_t       index;
    logic       neg;
    idx_t       low;
    idx_t       high;
    logic       class_above;
    logic       class_both;
    logic       neg_low;
    logic       neg_high;
  } tag_t;

  // Kind of the product selected in a slot, with its cluster or match
  function automatic logic [6:0] kind_at(input logic [SLOT_W-1:0] count);
    logic [3:0] rel;
    if ((count >= SLOT_GAIN) && (count < SLOT_GAIN + SLOT_W'(NUM_CLUSTERS))) begin
      rel = 4'(count - SLOT_GAIN);
      return {KIND_GAIN, rel[2:0]};
    end
    if ((count >= SLOT_COST) && (count < SLOT_COST + SLOT_W'(NUM_CLUSTERS))) begin
      rel = 4'(count - SLOT_COST);
      return {KIND_COST, rel[2:0]};
    end
    if ((count >= SLOT_RANK) && (count < SLOT_RANK + SLOT_W'(2 * 4))) begin
      rel = 4'(count - SLOT_RANK);
      return {rel[0] ? KIND_RANK2 : KIND_RANK1, 1'b0, rel[2:1]};
    end
    if ((count >= SLOT_W'(47)) && (count <= SLOT_W'(58))) begin
      rel = 4'(count - SLOT_W'(43));
      return {count[0] ? KIND_LEFT : KIND_RIGHT, rel[3:1]};
    end
    if ((count >= SLOT_FREE) && (count < SLOT_FREE + SLOT_W'(NUM_CLUSTERS))) begin
      rel = 4'(count - SLOT_FREE);
      return {KIND_FREE, rel[2:0]};
    end
    case (count)
      SLOT_W'(36): return {KIND_RANK1, 3'd4};
      SLOT_W'(37): return {KIND_RANK2, 3'd4};
      SLOT_BAND:   return {KIND_BAND, 3'd0};
      SLOT_W'(39): return {KIND_RANK1, 3'd5};
      SLOT_W'(40): return {KIND_RANK2, 3'd5};
      SLOT_W'(41): return {KIND_LEFT, 3'd0};
      SLOT_W'(42): return {KIND_RIGHT, 3'd0};
      SLOT_W'(43): return {KIND_LEFT, 3'd1};
      SLOT_W'(44): return {KIND_RANK1, 3'd6};
      SLOT_W'(45): return {KIND_RANK2, 3'd6};
      SLOT_W'(46): return {KIND_RIGHT, 3'd1};
      SLOT_MIN:    return {KIND_MIN, 3'd0};
      default:     return {KIND_NONE, 3'd0};
    endcase
  endfunction

  // Rank classes: not a member, no cost and no gain, a cost, no cost with a gain
  function automatic logic [1:0] rank_class(input logic member, input cost_t q, input grad_t y);
    if (!member) begin
      return 2'd0;
    end else if (q != '0) begin
      return 2'd2;
    end else if (!y[GRAD_W-1] && (y != '0)) begin
      return 2'd3;
    end
    return 2'd1;
  endfunction

  // Four first-round matches, two second-round matches and the final. The
  // lower index always meets the higher, so a tie keeps the lower.
  idx_t [MATCHES-1:0] winner_q;
  idx_t               best;

  assign best = winner_q[MATCHES-1];

  // --------------------------------------------------------------------------
  // Decode, two slots ahead
  // --------------------------------------------------------------------------
  kind_t kind_q;
  idx_t  index_q;
  logic  en_pipe;

  assign en_pipe   = post_on || abort;
  assign en_decode = en_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q  <= KIND_NONE;
      index_q <= '0;
    end else if (en_decode) begin
      {kind_q, index_q} <= abort ? {KIND_NONE, 3'd0} : kind_at(slot + SLOT_W'(2));
    end
  end

  // --------------------------------------------------------------------------
  // Operands and tag, one slot ahead
  // --------------------------------------------------------------------------
  logic [ MUL_W-1:0] op_x;
  logic [ MUL_W-1:0] op_y;
  logic [ MUL_W-1:0] op_x_q;
  logic [ MUL_W-1:0] op_y_q;
  logic [ MUL_W-1:0] g_scaled_q;
  logic [ MUL_W-1:0] c_scaled_q;
  idx_t              side_low;
  idx_t              side_high;
  fcode_t            op_code;
  tag_t              tag;
  tag_t              tag_sel_q;
  tag_t              tag_mid_q;
  tag_t              tag_prod_q;
  logic [       1:0] class_low;
  logic [       1:0] class_high;

  always_comb begin
    case (index_q)
      3'd4:    {side_high, side_low} = {winner_q[1], winner_q[0]};
      3'd5:    {side_high, side_low} = {winner_q[3], winner_q[2]};
      3'd6:    {side_high, side_low} = {winner_q[5], winner_q[4]};
      default: {side_high, side_low} = {index_q[1:0], 1'b1, index_q[1:0], 1'b0};
    endcase
  end

  assign class_low  = rank_class(member_q[side_low], cost[side_low], gain[side_low]);
  assign class_high = rank_class(member_q[side_high], cost[side_high], gain[side_high]);

  always_comb begin
    op_x             = '0;
    op_y             = '0;
    op_code          = '0;
    tag              = '0;
    tag.kind         = kind_q;
    tag.index        = index_q;
    tag.low          = side_low;
    tag.high         = side_high;
    tag.class_above  = class_high > class_low;
    tag.class_both   = (class_high == 2'd2) && (class_low == 2'd2);
    tag.neg_low      = gain[side_low][GRAD_W-1];
    tag.neg_high     = gain[side_high][GRAD_W-1];
    case (kind_q)
      KIND_GAIN: begin
        op_x     = magnitude(gain[index_q]);
        op_y     = MUL_W'(over_q[index_q]);
        tag.neg  = gain[index_q][GRAD_W-1];
      end
      KIND_COST: begin
        op_x = MUL_W'(cost[index_q]);
        op_y = MUL_W'(over_q[index_q]);
      end
      // |y| of one side times q of the other, the higher index's gain first
      KIND_RANK1: begin
        op_x = magnitude(gain[side_high]);
        op_y = MUL_W'(cost[side_low]);
      end
      KIND_RANK2: begin
        op_x = magnitude(gain[side_low]);
        op_y = MUL_W'(cost[side_high]);
      end
      KIND_BAND: begin
        op_x = c_scaled_q;
        op_y = cfg_dead_band;
      end
      KIND_LEFT: begin
        op_x    = magnitude(grad_t_filt[index_q]);
        op_y    = c_scaled_q;
        tag.neg = grad_t_filt[index_q][GRAD_W-1];
      end
      KIND_RIGHT: begin
        op_x = g_scaled_q;
        op_y = MUL_W'(grad_p_filt[index_q]);
      end
      KIND_FREE: begin
        op_code = (base[index_q] > f_lo) ? base[index_q] - f_lo : '0;
        op_x    = MUL_W'(cost[index_q]);
        op_y    = MUL_W'(op_code);
      end
      KIND_MIN: begin
        op_code = (target0_q[best] > base[best]) ? target0_q[best] - base[best] : '0;
        op_x    = MUL_W'(cost[best]);
        op_y    = MUL_W'(op_code);
      end
      default: tag = '0;
    endcase
  end

  assign en_operand = en_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_x_q    <= '0;
      op_y_q    <= '0;
      tag_sel_q <= '0;
    end else if (en_operand) begin
      op_x_q    <= abort ? '0 : op_x;
      op_y_q    <= abort ? '0 : op_y;
      tag_sel_q <= abort ? '0 : tag;
    end
  end

  // The tag of the product, two slots after the select
  assign en_tag = en_pipe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_mid_q  <= '0;
      tag_prod_q <= '0;
    end else if (en_tag) begin
      tag_mid_q  <= abort ? '0 : tag_sel_q;
      tag_prod_q <= abort ? '0 : tag_mid_q;
    end
  end

  // The multiplier ORs these operands into the others, so they are zero
  // outside the unit's own slots
  assign mul_en = post_on && (tag_sel_q.kind != KIND_NONE);
  assign mul_x  = mul_en ? op_x_q : '0;
  assign mul_y  = mul_en ? op_y_q : '0;

  kind_t seen;
  idx_t  seen_index;

  assign seen       = post_on ? tag_prod_q.kind : KIND_NONE;
  assign seen_index = tag_prod_q.index;

  // ==========================================================================
  // Crossing gain: products of slots 10 to 17
  // ==========================================================================
  // Each sign keeps its own sum, and the tag's sign only enables one of them,
  // so no sign fans out into an adder. The difference is taken at slot 18.
  localparam int unsigned HALF_W = SUM_W - 2;

  logic [HALF_W-1:0] gain_pos_q;
  logic [HALF_W-1:0] gain_neg_q;
  gsum_t             gain_sum_q;
  logic              en_gain_pos;
  logic              en_gain_neg;
  logic              en_gain_clear;

  assign en_gain_clear = at_post(post_on, slot, SLOT_W'(9));
  assign en_gain_pos   = en_gain_clear || ((seen == KIND_GAIN) && !tag_prod_q.neg);
  assign en_gain_neg   = en_gain_clear || ((seen == KIND_GAIN) && tag_prod_q.neg);
  assign en_gain       = at_post(post_on, slot, SLOT_W'(18));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_pos_q <= '0;
    end else if (en_gain_pos) begin
      gain_pos_q <= en_gain_clear ? '0 : gain_pos_q + HALF_W'(product[PART_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_neg_q <= '0;
    end else if (en_gain_neg) begin
      gain_neg_q <= en_gain_clear ? '0 : gain_neg_q + HALF_W'(product[PART_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_sum_q <= '0;
    end else if (en_gain) begin
      gain_sum_q <= gsum_t'({2'b00, gain_pos_q}) - gsum_t'({2'b00, gain_neg_q});
    end
  end

  // ==========================================================================
  // λ tests: slots 19 and 20
  // ==========================================================================
  logic                           gain_wins_q;
  logic signed [         SUM_W:0] loss_band_q;
  logic                           pass_up_q;
  logic                           take_down_q;
  logic                           all_elastic;

  assign all_elastic = ((member_q & ~elastic) == '0);
  assign en_compare  = at_post(post_on, slot, SLOT_COMPARE);
  assign en_decide   = at_post(post_on, slot, SLOT_DECIDE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_wins_q <= 1'b0;
      loss_band_q <= '0;
    end else if (en_compare) begin
      gain_wins_q <= $signed(
          {{(PSUM_W + 2 - SUM_W) {gain_sum_q[SUM_W-1]}}, gain_sum_q}
      ) > $signed(
          {1'b0, weight_band}
      );
      loss_band_q <= (SUM_W + 1)'(gain_sum_q) + (SUM_W + 1)'({1'b0, cfg_dead_band});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pass_up_q   <= 1'b0;
      take_down_q <= 1'b0;
    end else if (en_decide) begin
      pass_up_q <= cand_up_q && present && (effic ? all_elastic : gain_wins_q);
      take_down_q <= cand_down_q && present && ((member_q & ~going_down) == '0) && ($signed(
          {1'b0, rail_weight}
      ) > $signed(
          {{(PSUM_W - SUM_W) {loss_band_q[SUM_W]}}, loss_band_q}
      ));
    end
  end

  // ==========================================================================
  // Predicted cost C_X: D_R at slot 21, then the products of slots 22 to 29
  // ==========================================================================
  logic [CX_W-1:0] cost_sum_q;

  assign en_cost_load = at_post(post_on, slot, SLOT_W'(21));
  assign en_cost      = en_cost_load || (seen == KIND_COST);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cost_sum_q <= '0;
    end else if (en_cost) begin
      cost_sum_q <= en_cost_load ? CX_W'(rail_cost) :
                                   cost_sum_q + CX_W'(product[PART_W-1:0]);
    end
  end

  // ==========================================================================
  // Gain and cost scaled to 16 bits: slots 30 and 31
  // ==========================================================================
  // Only a crossing with a positive gain is tested, so the gain's bits are
  // taken as unsigned here
  logic [NORM_W-1:0] scale_q;
  logic [ CX_W-1:0]  scale_in;

  function automatic logic [NORM_W-1:0] scale_of(input logic [CX_W-1:0] value);
    logic [NORM_W-1:0] shift;
    shift = '0;
    for (int i = MUL_W; i < CX_W; i++) begin
      if (value[i]) begin
        shift = NORM_W'(i - (MUL_W - 1));
      end
    end
    return shift;
  endfunction

  assign scale_in = CX_W'(gain_sum_q) | cost_sum_q;
  assign en_norm  = at_post(post_on, slot, SLOT_NORM);
  assign en_scale = at_post(post_on, slot, SLOT_SCALE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (en_norm) begin
      scale_q <= scale_of(scale_in);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      g_scaled_q <= '0;
      c_scaled_q <= '0;
    end else if (en_scale) begin
      g_scaled_q <= MUL_W'(CX_W'(gain_sum_q) >> scale_q);
      c_scaled_q <= MUL_W'(cost_sum_q >> scale_q);
    end
  end

  // ==========================================================================
  // Best member, poorer clusters and the fit
  // ==========================================================================
  logic                    fits;
  logic [NUM_CLUSTERS-1:0] poorer;
  logic [NUM_CLUSTERS-1:0] held_q;

  lyr_climb_fit #(
      .PROD_W (PROD_W),
      .SLOT_W (SLOT_W),
      .HEAD_W (HEAD_W),
      .PART_W (PART_W),
      .MATCHES(MATCHES)
  ) u_fit (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .post_on         (post_on),
      .slot            (slot),
      .seen_rank_first (seen == KIND_RANK1),
      .seen_rank       (seen == KIND_RANK2),
      .seen_band       (seen == KIND_BAND),
      .seen_left       (seen == KIND_LEFT),
      .seen_right      (seen == KIND_RIGHT),
      .seen_free       (seen == KIND_FREE),
      .seen_index      (seen_index),
      .seen_neg        (tag_prod_q.neg),
      .seen_low        (tag_prod_q.low),
      .seen_high       (tag_prod_q.high),
      .seen_class_above(tag_prod_q.class_above),
      .seen_class_both (tag_prod_q.class_both),
      .seen_neg_low    (tag_prod_q.neg_low),
      .seen_neg_high   (tag_prod_q.neg_high),
      .product         (product),
      .grad_p_filt     (grad_p_filt),
      .elastic         (elastic),
      .kept            (kept),
      .rail_cost       (rail_cost),
      .headroom        (headroom),
      .cross_room      (cross_room),
      .held            (held_q),
      .winner          (winner_q),
      .poorer          (poorer),
      .fits            (fits)
  );

  // ==========================================================================
  // Decisions and clamps: slot 69
  // ==========================================================================
  logic                           take_up_q;
  fcode_t      [NUM_CLUSTERS-1:0] clamp_q;
  logic        [NUM_CLUSTERS-1:0] parked_now_q;
  logic                           taken_up;

  assign en_clamp = (seen == KIND_MIN);
  assign taken_up = pass_up_q && (effic || fits);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_up_q    <= 1'b0;
      clamp_q      <= '0;
      parked_now_q <= '0;
      held_q       <= '0;
    end else if (en_clamp) begin
      take_up_q <= taken_up;
      // A taken crossing keeps its poorer set for the next fit, so the noise
      // in one pair's raw price cannot drop a poorer cluster and stop the asks
      held_q    <= '0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (taken_up && !effic && (CLUSTER_IDX_W'(c) != winner_q[MATCHES-1])) begin
          held_q[c] <= poorer[c];
        end
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (member_q[c] && cand_up_q && !taken_up) begin
          clamp_q[c] <= entry_top;
        end else if (member_q[c] && take_down_q) begin
          clamp_q[c] <= entry_below;
        end else begin
          clamp_q[c] <= FCODE_MAX;
        end
      end
      parked_now_q <= (cand_up_q && !taken_up) ? member_q : '0;
    end
  end

  assign take_up    = take_up_q;
  assign pass_up    = pass_up_q && !effic;
  assign clamp      = clamp_q;
  assign parked_now = parked_now_q;

endmodule
