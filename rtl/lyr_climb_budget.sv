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
    input grad_t   [NUM_CLUSTERS-1:0] grad_t_filt,
    input grad_t   [NUM_CLUSTERS-1:0] grad_p_filt,
    input logic    [NUM_CLUSTERS-1:0] elastic,
    input logic    [NUM_CLUSTERS-1:0] kept,
    input lambda_t                    lambda,

    // Pair sums
    input count_t                                samples,
    input logic   [             1:0][PSUM_W-1:0] total_sum,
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
    output logic                           pass_up,
    output logic        [       PWR_W+1:0] ask_max,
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
  localparam int unsigned LEVEL_BASE = 70;
  localparam logic [POST_W-1:0] POST_LAST   = POST_W'(LEVEL_BASE + LEVELS * LEVEL_SPAN + 10);
  localparam logic [WAIT_W-1:0] WAIT_LAST   = '1;
  // verilog_format: on

  typedef logic signed [SUM_W-1:0] gsum_t;
  typedef logic signed [HEAD_W-1:0] head_t;

  // Register enables
  logic                               en_prep;
  logic                               en_wait;
  logic                               en_post;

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
  // Schedule: five set-up cycles, the wait for the estimates, then 208 slots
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
  // A stop in the last cycle abandons the computation like any other stop,
  // so it writes no pair end
  assign done = last && !abort;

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
      .est_req         (est_req),
      .taken           (taken),
      .post_on         (post_q),
      .slot            (post_count_q),
      .cfg_p_shift     (cfg_p_shift),
      .cfg_lambda_shift(cfg_lambda_shift),
      .cfg_dead_band   (cfg_dead_band),
      .est_valid       (est_valid),
      .est_rail        (est_rail),
      .total_sum       (total_sum),
      .samples         (samples),
      .current_sum     (current_sum),
      .voltage_now     (voltage_now),
      .current_now     (current_now),
      .current_stale   (current_stale),
      .current_limit   (current_limit),
      .current_guard   (current_guard),
      .compute_gain    (compute_gain),
      .vmap_slope      (vmap_slope),
      .est_vcode       (est_vcode),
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
  // Crossings up and down and the fit of a crossing up
  // ==========================================================================
  logic                           cross_mul_en;
  logic        [     MUL_W-1:0]   cross_mul_x;
  logic        [     MUL_W-1:0]   cross_mul_y;
  logic                           take_up_q;
  fcode_t      [NUM_CLUSTERS-1:0] clamp_q;
  logic        [NUM_CLUSTERS-1:0] parked_now_q;
  logic        [             7:0] need_rise_v;

  lyr_climb_cross #(
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .PSUM_W(PSUM_W),
      .SLOT_W(SLOT_W),
      .SUM_W (SUM_W),
      .HEAD_W(HEAD_W)
  ) u_cross (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .pair_valid   (pair_valid),
      .prep_on      (prep_q),
      .prep_count   (prep_count_q),
      .post_on      (post_q),
      .slot         (post_count_q),
      .effic        (effic),
      .cfg_dead_band(cfg_dead_band),
      .vf           (vf),
      .guard        (guard_q),
      .f_lo         (f_lo),
      .top          (top),
      .held_top     (held_top_q),
      .usable       (usable_q),
      .top_entry    (top_entry_q),
      .base         (base_q),
      .entry        (entry_q),
      .entry_top    (entry_top),
      .entry_below  (entry_below),
      .entry_vcode  (entry_vcode),
      .entry_zero   (entry_zero),
      .move         (move),
      .cost         (cost),
      .gain         (gain),
      .grad_t_filt  (grad_t_filt),
      .grad_p_filt  (grad_p_filt),
      .elastic      (elastic),
      .kept         (kept),
      .present      (present_q),
      .rail_cost    (rail_cost_q),
      .rail_weight  (rail_weight_q),
      .weight_band  (weight_band_q),
      .headroom     (headroom_q),
      .cross_room   (cross_room_q),
      .est_req      (est_req),
      .est_vcode    (est_vcode),
      .mul_en       (cross_mul_en),
      .mul_x        (cross_mul_x),
      .mul_y        (cross_mul_y),
      .product      (product),
      .take_up      (take_up_q),
      .pass_up      (pass_up),
      .parked_now   (parked_now_q),
      .clamp        (clamp_q),
      .need_rise_v  (need_rise_v)
  );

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
  // Asks and headroom for λ: slot 84
  // ==========================================================================
  // The asks are the full step's cost, with a crossing's rail change when it
  // passed its λ test and could fit. An energy-efficiency crossing is taken
  // without one, so it asks nothing.
  localparam int unsigned ASK_W  = PWR_W + 2;
  localparam int unsigned ROOM_W = PWR_W + 3;
  localparam int unsigned MAX_W  = 24;
  localparam logic [SLOT_W-1:0] SLOT_PRICE     = SLOT_W'(LEVEL_BASE + 14);
  localparam logic [SLOT_W-1:0] SLOT_TERM_LOW  = SLOT_W'(LEVEL_BASE + 4);
  localparam logic [SLOT_W-1:0] SLOT_TERM_HIGH = SLOT_W'(LEVEL_BASE + 11);

  logic        [    SUM_W:0] asks_sum;
  logic        [  ASK_W-1:0] price_asks_q;
  logic        [  ASK_W-1:0] price_ask_max_q;
  logic signed [ ROOM_W-1:0] price_room_q;
  logic        [  MAX_W-1:0] ask_top_q;
  logic                      ask_load;
  logic        [       15:0] rail_ask;
  logic                      en_price;
  logic                      en_ask_top;

  assign rail_ask   = (take_up_q && !effic) ? rail_cost_q : 16'd0;
  assign en_price   = at_post(post_q, post_count_q, SLOT_PRICE);
  assign asks_sum   = {1'b0, full_sum_q} + (SUM_W + 1)'(rail_ask);

  // Largest single ask: the crossing's rail change, loaded a slot ahead so
  // that the slot decode stays off the compare, then the level-0 cost of
  // each cluster as the level unit's products pass
  assign en_ask_top = post_q && (post_count_q >= SLOT_TERM_LOW - SLOT_W'(1)) &&
                      (post_count_q <= SLOT_TERM_HIGH);
  assign ask_load   = (post_count_q == SLOT_TERM_LOW - SLOT_W'(1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ask_top_q <= '0;
    end else if (en_ask_top) begin
      if (ask_load) begin
        ask_top_q <= MAX_W'(rail_ask);
      end else if (MAX_W'(product) > ask_top_q) begin
        ask_top_q <= MAX_W'(product);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      price_asks_q    <= '0;
      price_ask_max_q <= '0;
      price_room_q    <= '0;
    end else if (en_price) begin
      price_asks_q    <= (asks_sum > (SUM_W + 1)'({ASK_W{1'b1}})) ? '1 : asks_sum[ASK_W-1:0];
      price_ask_max_q <= (ask_top_q > MAX_W'({ASK_W{1'b1}})) ? '1 : ask_top_q[ASK_W-1:0];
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
  assign ask_max      = price_ask_max_q;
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

  // The current term's operands are zero outside its own slots, which meet
  // no other product, so they are ORed in to keep the gradient pass decode
  // off the select of every other operand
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
    end else if (cross_mul_en) begin
      mul_en = 1'b1;
      mul_x  = cross_mul_x;
      mul_y  = cross_mul_y;
    end else if (at_post(post_q, post_count_q, 17)) begin
      mul_en = 1'b1;
      mul_x  = spread_q;
      mul_y  = MUL_W'(delta_code);
    end else if (level_mul_en) begin
      mul_en = 1'b1;
      mul_x  = level_mul_x;
      mul_y  = level_mul_y;
    end
    mul_en = mul_en || head_mul_en;
    mul_x  = mul_x | head_mul_x;
    mul_y  = mul_y | head_mul_y;
  end

endmodule
