// ============================================================================
// lyr_climb_headroom.sv : climber headroom, rail weight and current term
// ============================================================================

module lyr_climb_headroom
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned PSUM_W = 32,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned HEAD_W = 34
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                     first,
    input logic                     grad_on,
    input logic [              4:0] grad_slot,
    input logic [CLUSTER_IDX_W-1:0] grad_cluster,
    input logic                     est_req,
    input logic                     taken,
    input logic                     post_on,
    input logic [       SLOT_W-1:0] slot,

    // Settings
    input logic [ 5:0] cfg_p_shift,
    input logic [ 3:0] cfg_lambda_shift,
    input logic [15:0] cfg_dead_band,

    // Estimates and pair sums
    input logic                           est_valid,
    input pwr_t    [                 1:0] est_rail,
    input logic    [1:0][     PSUM_W-1:0] total_sum,
    input count_t                         samples,
    input logic    [1:0][CLIMB_ISUM_W-1:0] current_sum,
    input sample_t                        voltage_now,
    input sample_t                        current_now,
    input logic                           current_stale,
    input sample_t                        current_limit,
    input sample_t                        current_guard,
    input logic    [          GAIN_W-1:0] compute_gain,
    input logic    [                15:0] vmap_slope,
    input vcode_t  [                 1:0] est_vcode,
    input logic    [          PROD_W-1:0] product,

    // Terms for the crossings, the levels and the multiplier
    output logic                     present,
    output logic        [      15:0] rail_diff,
    output logic        [      15:0] rail_cost,
    output logic        [PSUM_W-1:0] rail_weight,
    output logic        [  PSUM_W:0] weight_band,
    output logic signed [HEAD_W-1:0] headroom,
    output logic        [      15:0] cross_room,
    output logic                     mul_en,
    output logic        [ MUL_W-1:0] mul_x,
    output logic        [ MUL_W-1:0] mul_y
);

  localparam logic [15:0] SAT16 = 16'hFFFF;

  typedef logic signed [HEAD_W-1:0] head_t;

  function automatic logic at_post(input logic on, input logic [SLOT_W-1:0] count,
                                   input logic [SLOT_W-1:0] k);
    return on && (count == k);
  endfunction

  // ==========================================================================
  // Estimates
  // ==========================================================================
  pwr_t [1:0] rail_q;
  logic       present_q;
  logic       en_rail;

  assign en_rail = taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_q    <= '0;
      present_q <= 1'b0;
    end else if (en_rail) begin
      rail_q    <= est_valid ? est_rail : '0;
      present_q <= est_valid;
    end
  end

  // ==========================================================================
  // Headroom and the rail's weight
  // ==========================================================================
  logic  [      15:0] rail_diff_q;
  logic  [  PSUM_W:0] total_pair_q;
  logic  [PSUM_W-1:0] mean_q;
  logic  [      15:0] rail_cost_q;
  logic  [PSUM_W-1:0] allowed_q;
  logic  [PSUM_W-1:0] latest_q;
  logic  [PSUM_W-1:0] rail_weight_q;
  logic  [PSUM_W-1:0] present_pwr_q;
  head_t              headroom_q;
  logic  [  PSUM_W:0] weight_band_q;
  logic               en_diff;
  logic               en_mean;
  logic               en_rail_cost;
  logic               en_allowed;
  logic               en_latest;
  logic               en_weight;
  logic               en_head;
  logic  [      15:0] current_term_q;
  logic               current_binds;
  logic               en_current_min;

  logic  [   PWR_W:0] rail_delta;
  logic  [PROD_W-1:0] shifted;

  assign rail_delta   = {1'b0, rail_q[1]} - {1'b0, rail_q[0]};
  assign shifted      = product >> cfg_p_shift;
  assign en_diff      = at_post(post_on, slot, 1);
  assign en_mean      = at_post(post_on, slot, 2);
  assign en_rail_cost = at_post(post_on, slot, 4);
  assign en_allowed   = at_post(post_on, slot, 5);
  assign en_latest    = at_post(post_on, slot, 6);
  assign en_weight    = at_post(post_on, slot, 7);
  assign en_head      = at_post(post_on, slot, 8) || en_current_min;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_diff_q  <= '0;
      total_pair_q <= '0;
    end else if (en_diff) begin
      if (rail_delta[PWR_W]) begin
        rail_diff_q <= ((-rail_delta) > (PWR_W + 1)'(SAT16)) ? SAT16 : 16'((-rail_delta));
      end else begin
        rail_diff_q <= (rail_delta > (PWR_W + 1)'(SAT16)) ? SAT16 : rail_delta[15:0];
      end
      total_pair_q <= {1'b0, total_sum[0]} + {1'b0, total_sum[1]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_q <= '0;
    end else if (en_mean) begin
      mean_q <= PSUM_W'(total_pair_q >> (7'd1 + 7'(cfg_p_shift)));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_cost_q <= '0;
    end else if (en_rail_cost) begin
      rail_cost_q <= (shifted > PROD_W'(SAT16)) ? SAT16 : shifted[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowed_q <= '0;
    end else if (en_allowed) begin
      allowed_q <= shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latest_q <= '0;
    end else if (en_latest) begin
      latest_q <= shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_weight_q <= '0;
      present_pwr_q <= '0;
    end else if (en_weight) begin
      rail_weight_q <= product >> cfg_lambda_shift;
      present_pwr_q <= (latest_q > mean_q) ? latest_q : mean_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      headroom_q    <= '0;
      weight_band_q <= '0;
    end else if (en_current_min) begin
      if (current_binds) begin
        headroom_q <= head_t'({1'b0, current_term_q});
      end
    end else if (en_head) begin
      headroom_q    <= head_t'({1'b0, allowed_q}) - head_t'({1'b0, present_pwr_q});
      weight_band_q <= {1'b0, rail_weight_q} + (PSUM_W + 1)'(cfg_dead_band);
    end
  end

  // ==========================================================================
  // Current term and the room at a crossing's voltage
  // ==========================================================================
  // The products run in slots that the gradient pass leaves free in its first
  // cluster, and the last one in the cycle of the estimate request, so that
  // the room is ready for the crossing decision. Stale telemetry holds old
  // samples, so the term is left out then.
  localparam int unsigned IN_W      = SAMPLE_W + COUNT_W;
  localparam int unsigned EXP_W     = $clog2(IN_W);
  localparam int unsigned MANT_W    = 16;
  localparam int unsigned RISE_W    = MANT_W + 8;
  localparam int unsigned WIDE_W    = RISE_W + 12;

  function automatic logic at_head(input logic on, input logic [CLUSTER_IDX_W-1:0] cluster,
                                   input logic [4:0] count, input logic [4:0] k);
    return on && (cluster == '0) && (count == k);
  endfunction

  sample_t                voltage_q;
  sample_t                current_q;
  sample_t                limit_current_q;
  logic   [   GAIN_W-1:0] gain_q;
  logic                   stale_q;
  logic   [     IN_W-1:0] limit_n_q;
  logic   [     IN_W-1:0] latest_n_q;
  logic   [         15:0] current_room_q;
  logic   [         15:0] volt_room_q;
  logic   [       IN_W:0] pair_total;
  logic   [     IN_W-1:0] current_pair_q;
  logic   [     IN_W-1:0] current_present_q;
  logic   [   PROD_W-1:0] volt_room;
  logic   [         15:0] term_shifted;
  logic   [   MANT_W-1:0] scale_q;
  logic   [          6:0] shift_q;
  logic   [   MANT_W-1:0] mantissa;
  logic   [    EXP_W-1:0] exponent;
  logic   [         15:0] cross_room_q;
  logic   [   WIDE_W-1:0] allowance;
  logic   [         15:0] allowance_q;
  logic   [         16:0] room_sum;
  logic   [          7:0] code_rise;
  logic                 en_current_in;
  logic                 en_limit_n;
  logic                 en_latest_n;
  logic                 en_current_pair;
  logic                 en_current_present;
  logic                 en_current_room;
  logic                 en_volt_room;
  logic                 en_current_term;
  logic                 en_exponent;
  logic                 en_scale;
  logic                 en_allowance;
  logic                 en_cross_room;

  // Slots of the gradient pass: selects 0, 1, 4, 6, 17 and 18
  assign en_current_in      = first;
  assign en_current_pair    = at_head(grad_on, grad_cluster, grad_slot, 5'd0);
  assign en_limit_n         = at_head(grad_on, grad_cluster, grad_slot, 5'd2);
  assign en_latest_n        = at_head(grad_on, grad_cluster, grad_slot, 5'd3);
  assign en_exponent        = at_head(grad_on, grad_cluster, grad_slot, 5'd3);
  assign en_current_present = at_head(grad_on, grad_cluster, grad_slot, 5'd4);
  assign en_current_room    = at_head(grad_on, grad_cluster, grad_slot, 5'd5);
  assign en_volt_room       = at_head(grad_on, grad_cluster, grad_slot, 5'd8);
  assign en_current_term    = at_head(grad_on, grad_cluster, grad_slot, 5'd20);
  assign en_scale           = at_head(grad_on, grad_cluster, grad_slot, 5'd3) ||
                              at_head(grad_on, grad_cluster, grad_slot, 5'd6) ||
                              at_head(grad_on, grad_cluster, grad_slot, 5'd19);
  assign en_allowance       = at_post(post_on, slot, 1);
  assign en_cross_room      = at_post(post_on, slot, 2);
  assign en_current_min     = at_post(post_on, slot, 22);

  assign pair_total      = {1'b0, current_sum[0]} + {1'b0, current_sum[1]};
  assign volt_room       = product >> 8;
  assign term_shifted    = product[PROD_W-1:16] >> cfg_p_shift;
  assign current_binds   = !stale_q && (head_t'({1'b0, current_term_q}) < headroom_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      voltage_q       <= '0;
      current_q       <= '0;
      limit_current_q <= '0;
      gain_q          <= '0;
      stale_q         <= 1'b0;
    end else if (en_current_in) begin
      voltage_q       <= voltage_now;
      current_q       <= current_now;
      limit_current_q <= (current_limit > current_guard) ? current_limit - current_guard : '0;
      gain_q          <= compute_gain;
      stale_q         <= current_stale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_n_q <= '0;
    end else if (en_limit_n) begin
      limit_n_q <= IN_W'(product);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      latest_n_q <= '0;
    end else if (en_latest_n) begin
      latest_n_q <= IN_W'(product);
    end
  end

  // The pair's mean, the present current and the room take a slot each to
  // keep the 28-bit adds and compares apart
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_pair_q <= '0;
    end else if (en_current_pair) begin
      current_pair_q <= IN_W'(pair_total >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_present_q <= '0;
    end else if (en_current_present) begin
      current_present_q <= (current_pair_q > latest_n_q) ? current_pair_q : latest_n_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_room_q <= '0;
    end else if (en_current_room) begin
      if (limit_n_q <= current_present_q) begin
        current_room_q <= '0;
      end else if ((limit_n_q - current_present_q) > IN_W'(SAT16)) begin
        current_room_q <= SAT16;
      end else begin
        current_room_q <= 16'(limit_n_q - current_present_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      volt_room_q <= '0;
    end else if (en_volt_room) begin
      volt_room_q <= (volt_room > PROD_W'(SAT16)) ? SAT16 : volt_room[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_term_q <= '0;
    end else if (en_current_term) begin
      current_term_q <= term_shifted;
    end
  end

  // Limit times n to a 16-bit mantissa with its top bit set
  always_comb begin
    exponent = '0;
    for (int i = 0; i < IN_W; i++) begin
      if (limit_n_q[i]) begin
        exponent = EXP_W'(i);
      end
    end
    if (exponent >= EXP_W'(MANT_W - 1)) begin
      mantissa = MANT_W'(limit_n_q >> (exponent - EXP_W'(MANT_W - 1)));
    end else begin
      mantissa = MANT_W'(limit_n_q << (EXP_W'(MANT_W - 1) - exponent));
    end
  end

  // Right shift that turns U_2 times the code rise, taken times 2^12, into
  // budget units: 12 less the exponent's 15 offset and P_SHIFT
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_q <= '0;
    end else if (en_exponent) begin
      shift_q <= 7'd27 - 7'(exponent) + 7'(cfg_p_shift);
    end
  end

  // One register carries the mantissa, then U_1, then U_2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (en_scale) begin
      scale_q <= at_head(grad_on, grad_cluster, grad_slot, 5'd3) ? mantissa
                                                                  : product[PROD_W-1:16];
    end
  end

  // Room under the limit at the target voltage. The shift and the sum take a
  // slot each, and both terms saturate at 16 bits, which leaves the room's
  // clamp unchanged.
  assign allowance = {product[RISE_W-1:0], 12'd0} >> shift_q;
  assign room_sum  = 17'(current_term_q) + 17'(allowance_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      allowance_q <= '0;
    end else if (en_allowance) begin
      allowance_q <= (allowance > WIDE_W'(SAT16)) ? SAT16 : allowance[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_room_q <= '0;
    end else if (en_cross_room) begin
      if (stale_q || (volt_room_q == SAT16) || (room_sum > 17'(SAT16))) begin
        cross_room_q <= SAT16;
      end else begin
        cross_room_q <= room_sum[15:0];
      end
    end
  end

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================
  assign code_rise = (est_vcode[1] > est_vcode[0]) ? est_vcode[1] - est_vcode[0] : '0;

  always_comb begin
    mul_en = 1'b1;
    mul_x  = '0;
    mul_y  = '0;
    if (est_req) begin
      mul_x = scale_q;
      mul_y = MUL_W'(code_rise);
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd0)) begin
      mul_x = MUL_W'(limit_current_q);
      mul_y = samples;
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd1)) begin
      mul_x = MUL_W'(current_q);
      mul_y = samples;
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd4)) begin
      mul_x = scale_q;
      mul_y = vmap_slope;
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd6)) begin
      mul_x = current_room_q;
      mul_y = MUL_W'(voltage_q);
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd17)) begin
      mul_x = scale_q;
      mul_y = gain_q;
    end else if (at_head(grad_on, grad_cluster, grad_slot, 5'd18)) begin
      mul_x = volt_room_q;
      mul_y = gain_q;
    end else begin
      mul_en = 1'b0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign present       = present_q;
  assign rail_diff     = rail_diff_q;
  assign rail_cost     = rail_cost_q;
  assign rail_weight   = rail_weight_q;
  assign weight_band   = weight_band_q;
  assign headroom      = headroom_q;
  assign cross_room    = cross_room_q;

endmodule
