// ============================================================================
// lyr_climb_budget.sv : climber crossings, step budget and new bases
// ============================================================================

module lyr_climb_budget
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
    input logic abort,
    input logic first,
    input logic go,
    input logic pair_valid,
    input logic grad_on,
    input logic [4:0] grad_slot,
    input logic [CLUSTER_IDX_W-1:0] grad_cluster,

    // Settings and tables
    input logic                              effic,
    input logic      [            3:0]       cfg_delta,
    input logic      [            5:0]       cfg_p_shift,
    input logic      [            3:0]       cfg_lambda_shift,
    input logic      [           15:0]       cfg_dead_band,
    input vf_table_t                         vf,
    input vcode_t                            ll_guard,
    input pwr_t      [NUM_WINDOWS-1:0]       limit,
    input logic      [NUM_WINDOWS-1:0][15:0] limit_guard_band,

    // Limits and state of the pair tick
    input pwr_t                      total_pwr,
    input logic   [NUM_CLUSTERS-1:0] clk_fault,
    input fcode_t [NUM_CLUSTERS-1:0] fcode_held,
    input fcode_t                    f_lo,
    input fcode_t [NUM_CLUSTERS-1:0] top,

    // Results of the gradient pass
    input move_t   [NUM_CLUSTERS-1:0] move,
    input cost_t   [NUM_CLUSTERS-1:0] cost,
    input grad_t   [NUM_CLUSTERS-1:0] gain,
    input logic    [NUM_CLUSTERS-1:0] elastic,
    input logic    [NUM_CLUSTERS-1:0] kept,
    input lambda_t                    lambda,

    // Pair sums
    input count_t                                samples,
    input logic   [             1:0][PSUM_W-1:0] total_sum,
    input logic   [1:0][NUM_CLUSTERS-1:0][PSUM_W-1:0] cluster_sum,
    input logic   [1:0][CLIMB_ISUM_W-1:0]        current_sum,
    input sample_t                               voltage_now,
    input sample_t                               current_now,
    input logic                                  current_stale,
    input sample_t                               current_limit,
    input sample_t                               current_guard,
    input logic   [         GAIN_W-1:0]          compute_gain,
    input logic   [                 15:0]        vmap_slope,
    input logic   [NUM_CLUSTERS-1:0]             sign_next,

    // Rail estimates
    output logic         est_req,
    output vcode_t [1:0] est_vcode,
    input  logic         est_valid,
    input  pwr_t   [1:0] est_rail,

    // Multiplier
    output logic              mul_en,
    output logic [ MUL_W-1:0] mul_x,
    output logic [ MUL_W-1:0] mul_y,
    input  logic [PROD_W-1:0] product,

    // Pair state
    input fcode_t [NUM_CLUSTERS-1:0] base,
    input logic   [    VF_IDX_W-1:0] entry,

    // Schedule and outcome for the pair start
    output logic                           busy,
    output logic                           done,
    output logic                           post_on,
    output logic        [      SLOT_W-1:0] slot,
    output logic        [             3:0] chosen,
    output logic        [       SUM_W-1:0] chosen_sum,
    output logic signed [      HEAD_W-1:0] headroom,
    output logic        [       PWR_W+1:0] asks,
    output logic signed [       PWR_W+2:0] room,
    output logic                           any_rise,
    output logic        [            19:0] spread_delta,
    output logic        [NUM_CLUSTERS-1:0] parked_now,
    output fcode_t      [NUM_CLUSTERS-1:0] clamp,
    output fcode_t                         held_top,
    output logic        [  VF_ENTRIES-1:0] usable,
    output logic        [    VF_IDX_W-1:0] top_entry,
    output logic        [             3:0] delta_code
);

  // --------------------------------------------------------------------------
  // Local sizes and schedule
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned POST_W     = SLOT_W;
  localparam int unsigned WAIT_W     = 11;
  localparam int unsigned PREP_W     = 3;
  localparam int unsigned LEVELS     = 8;
  localparam int unsigned LEVEL_SPAN = 16;
  localparam int unsigned LEVEL_BASE = 22;
  localparam logic [POST_W-1:0] POST_LAST   = POST_W'(160);
  localparam logic [WAIT_W-1:0] WAIT_LAST   = '1;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] gsum_t;
  typedef logic signed [HEAD_W-1:0] head_t;

  // Register enables
  logic                               en_prep;
  logic                               en_wait;
  logic                               en_post;
  logic                               en_est;
  logic                               en_target0;
  logic                               en_top0;
  logic                               en_cand;
  logic                               en_members;

  // ==========================================================================
  // Values of the pair tick
  // ==========================================================================
  logic   [      15:0] limit_guard_q;
  logic   [      15:0] power_now_q;
  fcode_t              held_top_q;
  logic   [VF_ENTRIES-1:0] usable_q;
  logic   [  VF_IDX_W-1:0] top_entry_q;
  vcode_t              guard_q;

  lyr_climb_tick u_tick (
      .clk             (clk),
      .rst_n           (rst_n),
      .first           (first),
      .vf              (vf),
      .ll_guard        (ll_guard),
      .delta_code      (delta_code),
      .limit           (limit),
      .limit_guard_band(limit_guard_band),
      .total_pwr       (total_pwr),
      .clk_fault       (clk_fault),
      .fcode_held      (fcode_held),
      .limit_room      (limit_guard_q),
      .power_now       (power_now_q),
      .held_top        (held_top_q),
      .usable          (usable_q),
      .top_entry       (top_entry_q),
      .guard           (guard_q)
  );


  // ==========================================================================
  // Schedule: five set-up cycles, the wait for the estimates, then 160 slots
  // ==========================================================================
  logic              prep_q;
  logic [PREP_W-1:0] prep_count_q;
  logic              wait_q;
  logic [WAIT_W-1:0] wait_count_q;
  logic              post_q;
  logic [POST_W-1:0] post_count_q;
  logic              taken;
  logic              last;

  assign taken   = wait_q && (est_valid || (wait_count_q == WAIT_LAST));
  assign last    = post_q && (post_count_q == POST_LAST);
  assign en_prep = go || prep_q || abort;
  assign en_wait = (prep_q && (prep_count_q == 3'd4)) || wait_q || abort;
  assign en_post = taken || post_q || abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_q       <= 1'b0;
      prep_count_q <= '0;
    end else if (en_prep) begin
      prep_q       <= !abort && (go || (prep_q && (prep_count_q != 3'd4)));
      prep_count_q <= go ? '0 : prep_count_q + PREP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q       <= 1'b0;
      wait_count_q <= '0;
    end else if (en_wait) begin
      wait_q       <= !abort && !taken && (wait_q || prep_q);
      wait_count_q <= wait_q ? wait_count_q + WAIT_W'(1) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_q       <= 1'b0;
      post_count_q <= '0;
    end else if (en_post) begin
      post_q       <= !abort && (taken || (post_q && !last));
      post_count_q <= taken ? POST_W'(1) : post_count_q + POST_W'(1);
    end
  end

  assign busy = prep_q || wait_q || post_q;
  assign done = last;

  function automatic logic at_prep(input logic on, input logic [PREP_W-1:0] count,
                                   input logic [PREP_W-1:0] k);
    return on && (count == k);
  endfunction

  function automatic logic at_post(input logic on, input logic [POST_W-1:0] count,
                                   input logic [POST_W-1:0] k);
    return on && (count == k);
  endfunction

  // ==========================================================================
  // Pair entry, kept from the last pair start
  // ==========================================================================
  logic   [    VF_IDX_W-1:0] entry_q;
  fcode_t [NUM_CLUSTERS-1:0] base_q;
  fcode_t                    entry_top;
  fcode_t                    entry_below;
  vcode_t                    entry_vcode;
  logic                      entry_zero;

  assign entry_q     = entry;
  assign base_q      = base;
  assign entry_zero  = (entry_q == '0);
  assign entry_top   = vf[entry_q].fcode;
  assign entry_below = entry_zero ? '0 : vf[entry_q-VF_IDX_W'(1)].fcode;
  assign entry_vcode = vf[entry_q].vcode;

  // ==========================================================================
  // Set-up: full-step targets, the entry they need, the estimate request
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
  fcode_t                    top0;

  assign en_target0 = at_prep(prep_q, prep_count_q, 0);
  assign en_top0    = at_prep(prep_q, prep_count_q, 1);
  assign en_cand    = at_prep(prep_q, prep_count_q, 2);
  assign en_members = at_prep(prep_q, prep_count_q, 3);
  assign en_est     = en_members || est_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target0_q <= '0;
    end else if (en_target0) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        target0_q[c] <= target(base_q[c], move[c], 4'd0, top[c], FCODE_MAX, f_lo);
      end
    end
  end

  fcode_t target0_max;

  assign target0_max = max_of_eight(target0_q);
  assign top0        = (target0_max > held_top_q) ? target0_max : held_top_q;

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

  assign need_now     = entry_of(top0_q, usable_q, top_entry_q, vf);
  assign second_entry = (need_q > entry_q) ? need_q : entry_zero ? '0 : entry_q - VF_IDX_W'(1);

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
        est_vcode_q[0] <= guarded(entry_vcode, guard_q);
        est_vcode_q[1] <= guarded(vf[second_entry].vcode, guard_q);
      end
      est_req_q <= en_members && !abort;
    end
  end

  assign est_req   = est_req_q;
  assign est_vcode = est_vcode_q;

  // Crossing candidates and the codes each member moves past the entry edge
  fcode_t edge_code;
  logic   up_now;

  assign up_now    = need_q > entry_q;
  assign edge_code = up_now ? entry_top : entry_below;

  logic [7:0] need_rise_v;

  // A crossing up opens every code of the entry it needs to its members, so
  // each is credited up to that entry's top or its own, whichever is lower.
  // Crediting only this pair's step priced a crossing below a poorer
  // cluster's own ratio, and the two waited on each other.
  fcode_t [NUM_CLUSTERS-1:0] gained;
  fcode_t                    need_top;

  assign need_top = vf[need_q].fcode;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      gained[c] = target0_q[c];
      if (up_now) begin
        gained[c] = (top[c] < need_top) ? top[c] : need_top;
        if (gained[c] < target0_q[c]) begin
          gained[c] = target0_q[c];
        end
      end
    end
  end

  // Own down verdicts of this pair. A crossing down moves the top entry only
  // when every cluster in it steps down by its own rule, because the rail
  // saving alone is priced below λ's settling point and would cycle the rail.
  logic [NUM_CLUSTERS-1:0] going_down;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      going_down[c] = kept[c] && move[c][CLIMB_MOVE_W-1];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cand_up_q   <= 1'b0;
      cand_down_q <= 1'b0;
      member_q    <= '0;
      over_q      <= '0;
      need_rise_v <= '0;
    end else if (en_members) begin
      need_rise_v <= vf[need_q].vcode - entry_vcode;
      cand_up_q <= pair_valid && up_now;
      cand_down_q <= pair_valid && !effic && (need_q == entry_q) && !entry_zero &&
                     (held_top_q <= entry_below);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        member_q[c] <= target0_q[c] > edge_code;
        over_q[c]   <= (target0_q[c] > edge_code) ? gained[c] - edge_code : '0;
      end
    end
  end

  // ==========================================================================
  // Headroom, rail weight and current term
  // ==========================================================================
  logic                present_q;
  logic  [       15:0] rail_diff_q;
  logic  [       15:0] rail_cost_q;
  logic  [ PSUM_W-1:0] rail_weight_q;
  logic  [   PSUM_W:0] weight_band_q;
  head_t               headroom_q;
  logic  [       15:0] cross_room_q;
  logic                head_mul_en;
  logic  [  MUL_W-1:0] head_mul_x;
  logic  [  MUL_W-1:0] head_mul_y;

  lyr_climb_headroom #(
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .PSUM_W(PSUM_W),
      .SLOT_W(SLOT_W),
      .HEAD_W(HEAD_W)
  ) u_headroom (
      .clk             (clk),
      .rst_n           (rst_n),
      .first           (first),
      .grad_on         (grad_on),
      .grad_slot       (grad_slot),
      .grad_cluster    (grad_cluster),
      .est_req         (est_req_q),
      .taken           (taken),
      .post_on         (post_q),
      .slot            (post_count_q),
      .cfg_p_shift     (cfg_p_shift),
      .cfg_lambda_shift(cfg_lambda_shift),
      .cfg_dead_band   (cfg_dead_band),
      .est_valid       (est_valid),
      .est_rail        (est_rail),
      .total_sum       (total_sum),
      .cluster_sum     (cluster_sum),
      .samples         (samples),
      .current_sum     (current_sum),
      .voltage_now     (voltage_now),
      .current_now     (current_now),
      .current_stale   (current_stale),
      .current_limit   (current_limit),
      .current_guard   (current_guard),
      .compute_gain    (compute_gain),
      .vmap_slope      (vmap_slope),
      .est_vcode       (est_vcode_q),
      .product         (product),
      .present         (present_q),
      .rail_diff       (rail_diff_q),
      .rail_cost       (rail_cost_q),
      .rail_weight     (rail_weight_q),
      .weight_band     (weight_band_q),
      .headroom        (headroom_q),
      .cross_room      (cross_room_q),
      .mul_en          (head_mul_en),
      .mul_x           (head_mul_x),
      .mul_y           (head_mul_y)
  );


  // ==========================================================================
  // Crossing gain: slots 8 to 15 select, 10 to 17 add
  // ==========================================================================
  // The sign of each term travels with its product through the multiplier,
  // and a term is added with a carry in, so one adder serves both signs
  gsum_t                     gain_sum_q;
  logic  [              1:0] gain_sign_q;
  logic  [              1:0] gain_head_q;
  logic                      en_gain_sum;
  logic                      en_gain_sign;
  logic  [CLUSTER_IDX_W-1:0] gain_cluster;
  logic                      gain_sel;
  logic                      gain_add;
  gsum_t                     gain_term;

  assign gain_sel     = post_q && (post_count_q >= 8'd8) && (post_count_q <= 8'd15);
  assign gain_add     = post_q && (post_count_q >= 8'd10) && (post_count_q <= 8'd17);
  assign gain_cluster = CLUSTER_IDX_W'(post_count_q - 8'd8);
  assign en_gain_sign = gain_sel || gain_add;
  assign en_gain_sum  = gain_add;
  assign gain_term    = gsum_t'(product) ^ {SUM_W{gain_sign_q[1]}};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_sign_q <= '0;
      gain_head_q <= '0;
    end else if (en_gain_sign) begin
      gain_sign_q <= {gain_sign_q[0], gain[gain_cluster][GRAD_W-1]};
      gain_head_q <= {gain_head_q[0], (post_count_q == 8'd8)};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_sum_q <= '0;
    end else if (en_gain_sum) begin
      gain_sum_q <= (gain_head_q[1] ? '0 : gain_sum_q) + gain_term + gsum_t'(gain_sign_q[1]);
    end
  end

  // ==========================================================================
  // Crossing decisions: slots 18 to 20
  // ==========================================================================
  logic                           gain_wins_q;
  logic signed [         SUM_W:0] loss_band_q;
  logic                           take_up_q;
  logic                           take_down_q;
  fcode_t      [NUM_CLUSTERS-1:0] clamp_q;
  logic        [NUM_CLUSTERS-1:0] parked_now_q;
  logic                           all_elastic;
  logic                           en_compare;
  logic                           en_decide;
  logic                           en_clamp;

  assign all_elastic = ((member_q & ~elastic) == '0);
  assign en_compare  = at_post(post_q, post_count_q, 18);
  assign en_decide   = at_post(post_q, post_count_q, 19);
  assign en_clamp    = at_post(post_q, post_count_q, 20);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_wins_q <= 1'b0;
      loss_band_q <= '0;
    end else if (en_compare) begin
      gain_wins_q <= $signed(
          {{(PSUM_W + 2 - SUM_W) {gain_sum_q[SUM_W-1]}}, gain_sum_q}
      ) > $signed(
          {1'b0, weight_band_q}
      );
      loss_band_q <= (SUM_W + 1)'(gain_sum_q) + (SUM_W + 1)'({1'b0, cfg_dead_band});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_up_q   <= 1'b0;
      take_down_q <= 1'b0;
    end else if (en_decide) begin
      take_up_q <= cand_up_q && present_q &&
                   (effic ? all_elastic : (gain_wins_q && (rail_cost_q <= cross_room_q)));
      take_down_q <= cand_down_q && present_q && ((member_q & ~going_down) == '0) && ($signed(
          {1'b0, rail_weight_q}
      ) > $signed(
          {{(PSUM_W - SUM_W) {loss_band_q[SUM_W]}}, loss_band_q}
      ));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clamp_q      <= '0;
      parked_now_q <= '0;
    end else if (en_clamp) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (member_q[c] && cand_up_q && !take_up_q) begin
          clamp_q[c] <= entry_top;
        end else if (member_q[c] && take_down_q) begin
          clamp_q[c] <= entry_below;
        end else begin
          clamp_q[c] <= FCODE_MAX;
        end
      end
      parked_now_q <= (cand_up_q && !take_up_q) ? member_q : '0;
    end
  end

  // ==========================================================================
  // Levels of the step budget
  // ==========================================================================
  logic             level_mul_en;
  logic [MUL_W-1:0] level_mul_x;
  logic [MUL_W-1:0] level_mul_y;
  logic [      3:0] chosen_q;
  logic [SUM_W-1:0] chosen_sum_q;
  logic [SUM_W-1:0] full_sum_q;
  logic             any_rise_q;

  lyr_climb_level #(
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .SLOT_W(SLOT_W),
      .SUM_W (SUM_W),
      .HEAD_W(HEAD_W),
      .BASE  (LEVEL_BASE),
      .SPAN  (LEVEL_SPAN),
      .LEVELS(LEVELS)
  ) u_level (
      .clk        (clk),
      .rst_n      (rst_n),
      .post_on    (post_q),
      .slot       (post_count_q),
      .base       (base_q),
      .move       (move),
      .top        (top),
      .clamp      (clamp_q),
      .f_lo       (f_lo),
      .cost       (cost),
      .held_top   (held_top_q),
      .usable     (usable_q),
      .top_entry  (top_entry_q),
      .vf         (vf),
      .entry_top  (entry_top),
      .entry_vcode(entry_vcode),
      .headroom   (headroom_q),
      .take_up    (take_up_q),
      .rail_cost  (rail_cost_q),
      .need_rise_v(need_rise_v),
      .product    (product),
      .mul_en     (level_mul_en),
      .mul_x      (level_mul_x),
      .mul_y      (level_mul_y),
      .chosen     (chosen_q),
      .chosen_sum (chosen_sum_q),
      .full_sum   (full_sum_q),
      .any_rise   (any_rise_q)
  );

  // ==========================================================================
  // Asks and headroom for λ: slot 36
  // ==========================================================================
  // The asks are the full step's cost, with a crossing's rail change when it
  // passed its λ test. An energy-efficiency crossing is taken without one, so
  // it asks nothing.
  localparam int unsigned ASK_W  = PWR_W + 2;
  localparam int unsigned ROOM_W = PWR_W + 3;
  localparam logic [SLOT_W-1:0] SLOT_PRICE = SLOT_W'(LEVEL_BASE + 14);

  logic [       SUM_W:0] asks_sum;
  logic [      ASK_W-1:0] price_asks_q;
  logic signed [ROOM_W-1:0] price_room_q;
  logic                  en_price;

  assign en_price = at_post(post_q, post_count_q, SLOT_PRICE);
  assign asks_sum = {1'b0, full_sum_q} +
                    (SUM_W + 1)'((take_up_q && !effic) ? rail_cost_q : 16'd0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      price_asks_q <= '0;
      price_room_q <= '0;
    end else if (en_price) begin
      price_asks_q <= (asks_sum > (SUM_W + 1)'({ASK_W{1'b1}})) ? '1 : asks_sum[ASK_W-1:0];
      if (headroom_q > head_t'({1'b0, {(ROOM_W - 1) {1'b1}}})) begin
        price_room_q <= {1'b0, {(ROOM_W - 1) {1'b1}}};
      end else if (headroom_q < -head_t'({1'b0, {(ROOM_W - 1) {1'b1}}})) begin
        price_room_q <= -{1'b0, {(ROOM_W - 1) {1'b1}}};
      end else begin
        price_room_q <= headroom_q[ROOM_W-1:0];
      end
    end
  end

  // ==========================================================================
  // δ of the next pair
  // ==========================================================================
  logic [15:0] spread_q;
  logic [19:0] spread_delta_q;

  lyr_climb_delta #(
      .SLOT_W(SLOT_W)
  ) u_delta (
      .clk         (clk),
      .rst_n       (rst_n),
      .post_on     (post_q),
      .slot        (post_count_q),
      .cfg_delta   (cfg_delta),
      .cost        (cost),
      .sign_next   (sign_next),
      .product     (product[19:0]),
      .delta_code  (delta_code),
      .spread      (spread_q),
      .spread_delta(spread_delta_q)
  );


  // ==========================================================================
  // Outcome
  // ==========================================================================
  assign post_on      = post_q;
  assign slot         = post_count_q;
  assign chosen       = chosen_q;
  assign chosen_sum   = chosen_sum_q;
  assign headroom     = headroom_q;
  assign asks         = price_asks_q;
  assign room         = price_room_q;
  assign any_rise     = any_rise_q;
  assign spread_delta = spread_delta_q;
  assign parked_now   = parked_now_q;
  assign clamp        = clamp_q;
  assign held_top     = held_top_q;
  assign usable       = usable_q;
  assign top_entry    = top_entry_q;

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================

  always_comb begin
    mul_en = 1'b0;
    mul_x  = '0;
    mul_y  = '0;
    if (head_mul_en) begin
      mul_en = 1'b1;
      mul_x  = head_mul_x;
      mul_y  = head_mul_y;
    end else if (at_post(post_q, post_count_q, 2)) begin
      mul_en = 1'b1;
      mul_x  = rail_diff_q;
      mul_y  = samples;
    end else if (at_post(post_q, post_count_q, 3)) begin
      mul_en = 1'b1;
      mul_x  = limit_guard_q;
      mul_y  = samples;
    end else if (at_post(post_q, post_count_q, 4)) begin
      mul_en = 1'b1;
      mul_x  = power_now_q;
      mul_y  = samples;
    end else if (at_post(post_q, post_count_q, 5)) begin
      mul_en = 1'b1;
      mul_x  = lambda;
      mul_y  = rail_cost_q;
    end else if (gain_sel) begin
      mul_en = 1'b1;
      mul_x  = gain[gain_cluster][GRAD_W-1] ? -gain[gain_cluster] : gain[gain_cluster];
      mul_y  = MUL_W'(over_q[gain_cluster]);
    end else if (at_post(post_q, post_count_q, 17)) begin
      mul_en = 1'b1;
      mul_x  = spread_q;
      mul_y  = MUL_W'(delta_code);
    end else if (level_mul_en) begin
      mul_en = 1'b1;
      mul_x  = level_mul_x;
      mul_y  = level_mul_y;
    end
  end

endmodule
