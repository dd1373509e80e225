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
    input logic                       budget_cut,
    input lambda_t                    lambda,

    // Pair sums
    input count_t                                samples,
    input logic   [             1:0][PSUM_W-1:0] total_sum,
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
  localparam int unsigned PREP_W     = 2;
  localparam int unsigned LEVELS     = 8;
  localparam int unsigned LEVEL_SPAN = 16;
  localparam int unsigned LEVEL_BASE = 22;
  localparam logic [POST_W-1:0] POST_LAST   = POST_W'(160);
  localparam logic [POST_W-1:0] POST_LEVELS = POST_W'(LEVEL_BASE);
  localparam logic [POST_W-1:0] POST_LEVEND = POST_W'(LEVEL_BASE + LEVELS * LEVEL_SPAN);
  localparam logic [WAIT_W-1:0] WAIT_LAST   = '1;
  localparam logic [15:0]       SAT16       = 16'hFFFF;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] gsum_t;
  typedef logic signed [HEAD_W-1:0] head_t;

  // Register enables
  logic                              en_limits;
  logic                              en_prep;
  logic                              en_wait;
  logic                              en_post;
  logic                              en_est;
  logic                              en_target0;
  logic                              en_top0;
  logic                              en_cand;
  logic                              en_members;

  // ==========================================================================
  // Usable entries, sampled at the pair tick
  // ==========================================================================
  logic   [ VF_ENTRIES-1:0]          usable_q;
  logic   [   VF_IDX_W-1:0]          top_entry_q;
  vcode_t                            guard_q;

  // ==========================================================================
  // Values of the pair tick
  // ==========================================================================
  logic   [           15:0]          limit_guard_q;
  logic   [           15:0]          power_now_q;
  fcode_t                            held_top_q;

  logic   [NUM_WINDOWS-1:0][PWR_W:0] limit_less_guard;
  logic   [           15:0]          limit_guard;
  fcode_t                            held_now;
  logic   [      FCODE_W:0]          low_room;
  logic   [ VF_ENTRIES-1:0]          usable_now;
  logic   [   VF_IDX_W-1:0]          top_entry_now;

  always_comb begin
    limit_guard = SAT16;
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      limit_less_guard[w] = {1'b0, limit[w]} - (PWR_W + 1)'(limit_guard_band[w]);
      if (limit_less_guard[w][PWR_W]) begin
        limit_guard = '0;
      end else if ((limit_less_guard[w][PWR_W-1:0] < PWR_W'(limit_guard))) begin
        limit_guard = limit_less_guard[w][15:0];
      end
    end

    // The pair's floor leaves room for the perturbation above F_LO, so that a
    // one-code entry 0 cannot hold every cluster without a gap
    low_room = {1'b0, (vf[0].fcode == '0) ? FCODE_W'(1) : vf[0].fcode} + (FCODE_W + 1)'(delta_code);
    held_now = low_room[FCODE_W] ? FCODE_MAX : low_room[FCODE_W-1:0];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clk_fault[c] && (fcode_held[c] > held_now)) begin
        held_now = fcode_held[c];
      end
    end

    top_entry_now = '0;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      usable_now[i] = ({1'b0, vf[i].vcode} + {1'b0, ll_guard}) <= 9'd255;
      if (usable_now[i]) begin
        top_entry_now = VF_IDX_W'(i);
      end
    end
  end

  assign en_limits = first;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_guard_q <= '0;
      power_now_q   <= '0;
      held_top_q    <= '0;
      usable_q      <= '0;
      top_entry_q   <= '0;
      guard_q       <= '0;
    end else if (en_limits) begin
      limit_guard_q <= limit_guard;
      power_now_q   <= (total_pwr > PWR_W'(SAT16)) ? SAT16 : total_pwr[15:0];
      held_top_q    <= held_now;
      usable_q      <= usable_now;
      top_entry_q   <= top_entry_now;
      guard_q       <= ll_guard;
    end
  end

  // ==========================================================================
  // Schedule: four set-up cycles, the wait for the estimates, then 160 slots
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
  assign en_wait = (prep_q && (prep_count_q == 2'd3)) || wait_q || abort;
  assign en_post = taken || post_q || abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_q       <= 1'b0;
      prep_count_q <= '0;
    end else if (en_prep) begin
      prep_q       <= !abort && (go || (prep_q && (prep_count_q != 2'd3)));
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
  assign en_est     = en_cand || est_req_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      target0_q <= '0;
    end else if (en_target0) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        target0_q[c] <= target(base_q[c], move[c], 4'd0, top[c], FCODE_MAX, f_lo);
      end
    end
  end

  always_comb begin
    top0 = held_top_q;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (target0_q[c] > top0) begin
        top0 = target0_q[c];
      end
    end
  end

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
  assign second_entry = (need_now > entry_q) ? need_now : entry_zero ? '0 : entry_q - VF_IDX_W'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      need_q      <= '0;
      est_vcode_q <= '0;
      est_req_q   <= 1'b0;
    end else if (en_est) begin
      if (en_cand) begin
        need_q         <= need_now;
        est_vcode_q[0] <= guarded(entry_vcode, guard_q);
        est_vcode_q[1] <= guarded(vf[second_entry].vcode, guard_q);
      end
      est_req_q <= en_cand && !abort;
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

  // A crossing down only pays when the budget cut a step-up last time and a
  // cluster outside the top entry is stepping up now, to spend the saving
  logic [NUM_CLUSTERS-1:0] spender;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      spender[c] = kept[c] && !move[c][CLIMB_MOVE_W-1] && (move[c] != '0) &&
                   (target0_q[c] <= edge_code);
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
                     (held_top_q <= entry_below) && budget_cut && (spender != '0);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        member_q[c] <= target0_q[c] > edge_code;
        over_q[c]   <= (target0_q[c] > edge_code) ? target0_q[c] - edge_code : '0;
      end
    end
  end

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

  logic  [   PWR_W:0] rail_delta;
  logic  [PROD_W-1:0] shifted;

  assign rail_delta   = {1'b0, rail_q[1]} - {1'b0, rail_q[0]};
  assign shifted      = product >> cfg_p_shift;
  assign en_diff      = at_post(post_q, post_count_q, 1);
  assign en_mean      = at_post(post_q, post_count_q, 2);
  assign en_rail_cost = at_post(post_q, post_count_q, 4);
  assign en_allowed   = at_post(post_q, post_count_q, 5);
  assign en_latest    = at_post(post_q, post_count_q, 6);
  assign en_weight    = at_post(post_q, post_count_q, 7);
  assign en_head      = at_post(post_q, post_count_q, 8);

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
    end else if (en_head) begin
      headroom_q    <= head_t'({1'b0, allowed_q}) - head_t'({1'b0, present_pwr_q});
      weight_band_q <= {1'b0, rail_weight_q} + (PSUM_W + 1)'(cfg_dead_band);
    end
  end

  // ==========================================================================
  // Crossing gain: slots 8 to 15 select, 10 to 17 add
  // ==========================================================================
  gsum_t                     gain_sum_q;
  logic                      en_gain_sum;
  logic  [CLUSTER_IDX_W-1:0] gain_cluster;
  logic                      gain_negative;
  logic  [CLUSTER_IDX_W-1:0] gain_add_cluster;
  logic                      gain_sel;
  logic                      gain_add;

  assign gain_sel         = post_q && (post_count_q >= 8'd8) && (post_count_q <= 8'd15);
  assign gain_add         = post_q && (post_count_q >= 8'd10) && (post_count_q <= 8'd17);
  assign gain_cluster     = CLUSTER_IDX_W'(post_count_q - 8'd8);
  assign gain_add_cluster = CLUSTER_IDX_W'(post_count_q - 8'd10);
  assign gain_negative    = gain[gain_add_cluster][GRAD_W-1];
  assign en_gain_sum      = gain_add;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gain_sum_q <= '0;
    end else if (en_gain_sum) begin
      if (post_count_q == 8'd10) begin
        gain_sum_q <= gain_negative ? -gsum_t'(product) : gsum_t'(product);
      end else begin
        gain_sum_q <= gain_negative ? gain_sum_q - gsum_t'(product) : gain_sum_q + gsum_t'(product);
      end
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
      take_up_q <= cand_up_q && present_q && (effic ? all_elastic : gain_wins_q);
      take_down_q <= cand_down_q && present_q && ((member_q & ~kept) == '0) && ($signed(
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
  // Levels: eight slots of 16, one cluster a slot, then the rail test
  // ==========================================================================
  logic                     level_on;
  logic [              6:0] level_rel;
  logic [              2:0] level;
  logic [              3:0] level_slot;
  logic [CLUSTER_IDX_W-1:0] level_cluster;

  assign level_on      = post_q && (post_count_q >= POST_LEVELS) && (post_count_q < POST_LEVEND);
  assign level_rel     = 7'(post_count_q - POST_LEVELS);
  assign level         = level_rel[6:4];
  assign level_slot    = level_rel[3:0];
  assign level_cluster = level_slot[CLUSTER_IDX_W-1:0];

  function automatic logic at_level(input logic on, input logic [3:0] position,
                                    input logic [3:0] k);
    return on && (position == k);
  endfunction

  // Slots 0 to 7: one cluster's target and the codes it moves up
  fcode_t level_target_q;
  fcode_t level_rise_q;
  cost_t  level_cost_q;
  logic   any_rise_q;
  fcode_t level_target;
  logic   en_level_target;
  logic   en_any_rise;

  assign level_target = target(
      base_q[level_cluster],
      move[level_cluster],
      {
        1'b0, level
      },
      top[level_cluster],
      clamp_q[level_cluster],
      f_lo
  );
  assign en_level_target = level_on && !level_slot[3];
  assign en_any_rise = en_level_target && (level == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_target_q <= '0;
      level_rise_q   <= '0;
      level_cost_q   <= '0;
    end else if (en_level_target) begin
      level_target_q <= level_target;
      level_rise_q   <= (level_target > base_q[level_cluster]) ?
                        level_target - base_q[level_cluster] : '0;
      level_cost_q <= cost[level_cluster];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_rise_q <= 1'b0;
    end else if (en_any_rise) begin
      any_rise_q <= (level_slot != '0) && any_rise_q || (level_target > base_q[level_cluster]);
    end
  end

  // Slots 1 to 8: running top of the level
  fcode_t level_top_q;
  logic   en_level_top;

  assign en_level_top = level_on && (level_slot >= 4'd1) && (level_slot <= 4'd8);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_top_q <= '0;
    end else if (en_level_top) begin
      if (level_slot == 4'd1) begin
        level_top_q <= (level_target_q > held_top_q) ? level_target_q : held_top_q;
      end else if (level_target_q > level_top_q) begin
        level_top_q <= level_target_q;
      end
    end
  end

  // Slots 3 to 10: level cost
  logic [SUM_W-1:0] level_sum_q;
  logic             en_level_sum;

  assign en_level_sum = level_on && (level_slot >= 4'd3) && (level_slot <= 4'd10);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_sum_q <= '0;
    end else if (en_level_sum) begin
      level_sum_q <= ((level_slot == 4'd3) ? '0 : level_sum_q) + SUM_W'(product);
    end
  end

  // Slot 9: the level's entry, as its rise in voltage code over the pair's
  logic   [7:0] level_rise_v_q;
  logic         level_cross_q;
  logic         en_level_entry;
  vcode_t       level_vcode;

  assign level_vcode    = vf[entry_of(level_top_q, usable_q, top_entry_q, vf)].vcode;
  assign en_level_entry = at_level(level_on, level_slot, 9);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_rise_v_q <= '0;
      level_cross_q  <= 1'b0;
    end else if (en_level_entry) begin
      level_cross_q  <= level_top_q > entry_top;
      level_rise_v_q <= (level_vcode > entry_vcode) ? level_vcode - entry_vcode : '0;
    end
  end

  // Slots 11 and 12: headroom left after the level's cost
  head_t        level_left_q;
  logic  [15:0] level_rest_q;
  logic         en_level_left;
  logic         en_level_rest;

  assign en_level_left = at_level(level_on, level_slot, 11);
  assign en_level_rest = at_level(level_on, level_slot, 12);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_left_q <= '0;
    end else if (en_level_left) begin
      level_left_q <= headroom_q - head_t'({1'b0, level_sum_q});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_rest_q <= '0;
    end else if (en_level_rest) begin
      if (level_left_q[HEAD_W-1]) begin
        level_rest_q <= '0;
      end else begin
        level_rest_q <= (level_left_q > head_t'(SAT16)) ? SAT16 : level_left_q[15:0];
      end
    end
  end

  // Slots 15 and 16: the scaled rail test and the level's verdict
  logic [PROD_W-1:0] rest_product_q;
  logic              found_q;
  logic [       3:0] chosen_q;
  logic [ SUM_W-1:0] chosen_sum_q;
  logic              en_rest_product;
  logic              en_found;
  logic              fits;

  assign en_rest_product = at_level(level_on, level_slot, 15);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest_product_q <= '0;
    end else if (en_rest_product) begin
      rest_product_q <= product;
    end
  end

  // The verdict of level j falls in slot 16, the first slot of level j + 1.
  // Level 8, no step up, is the default.
  logic       verdict;
  logic [6:0] verdict_rel;
  logic [2:0] verdict_level;

  assign verdict_rel = 7'(post_count_q - POST_W'(LEVEL_BASE + LEVEL_SPAN));
  assign verdict       = post_q && (post_count_q >= POST_W'(LEVEL_BASE + LEVEL_SPAN)) &&
                         (post_count_q <= POST_LEVEND) && (verdict_rel[3:0] == '0);
  assign verdict_level = verdict_rel[6:4];
  assign fits          = !level_left_q[HEAD_W-1] &&
                         (!(take_up_q && level_cross_q) || (rest_product_q >= product));
  assign en_found = at_post(post_q, post_count_q, POST_LEVELS) || (verdict && !found_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q      <= 1'b0;
      chosen_q     <= '0;
      chosen_sum_q <= '0;
    end else if (en_found) begin
      if (!verdict) begin
        found_q      <= 1'b0;
        chosen_q     <= 4'd8;
        chosen_sum_q <= '0;
      end else if (fits) begin
        found_q      <= 1'b1;
        chosen_q     <= {1'b0, verdict_level};
        chosen_sum_q <= level_sum_q;
      end
    end
  end

  // ==========================================================================
  // δ of the next pair: slots 1, 2, 17 and 19
  // ==========================================================================
  logic [            15:0] spread_q;
  logic [            19:0] spread_delta_q;
  logic [CLIMB_COST_W+3:0] spread_up;
  logic [CLIMB_COST_W+3:0] spread_down;
  logic [CLIMB_COST_W+3:0] spread_max;
  logic                    en_spread;
  logic                    en_spread_delta;

  assign delta_code      = (cfg_delta == '0) ? 4'd1 : cfg_delta;
  assign en_spread       = at_post(post_q, post_count_q, 1);
  assign en_spread_delta = at_post(post_q, post_count_q, 19);

  always_comb begin
    spread_up   = '0;
    spread_down = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (sign_next[c]) begin
        spread_up = spread_up + (CLIMB_COST_W + 4)'(cost[c]);
      end else begin
        spread_down = spread_down + (CLIMB_COST_W + 4)'(cost[c]);
      end
    end
    spread_max = (spread_up > spread_down) ? spread_up : spread_down;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_q <= '0;
    end else if (en_spread) begin
      spread_q <= (spread_max > (CLIMB_COST_W + 4)'(SAT16)) ? SAT16 : spread_max[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_delta_q <= '0;
    end else if (en_spread_delta) begin
      spread_delta_q <= product[19:0];
    end
  end

  // ==========================================================================
  // Outcome
  // ==========================================================================
  assign post_on      = post_q;
  assign slot         = post_count_q;
  assign chosen       = chosen_q;
  assign chosen_sum   = chosen_sum_q;
  assign headroom     = headroom_q;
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
    if (at_post(post_q, post_count_q, 2)) begin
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
      mul_x  = gain[gain_cluster][GRAD_W-1] ? 16'(-gain[gain_cluster]) : gain[gain_cluster];
      mul_y  = MUL_W'(over_q[gain_cluster]);
    end else if (at_post(post_q, post_count_q, 17)) begin
      mul_en = 1'b1;
      mul_x  = spread_q;
      mul_y  = MUL_W'(delta_code);
    end else if (level_on && (level_slot >= 4'd1) && (level_slot <= 4'd8)) begin
      mul_en = 1'b1;
      mul_x  = MUL_W'(level_cost_q);
      mul_y  = MUL_W'(level_rise_q);
    end else if (at_level(level_on, level_slot, 13)) begin
      mul_en = 1'b1;
      mul_x  = level_rest_q;
      mul_y  = MUL_W'(need_rise_v);
    end else if (at_level(level_on, level_slot, 14)) begin
      mul_en = 1'b1;
      mul_x  = rail_cost_q;
      mul_y  = MUL_W'(level_rise_v_q);
    end
  end

endmodule
