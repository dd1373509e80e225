// ============================================================================
// lyr_climb_step.sv : climber step rule, step size and cluster state
// ============================================================================

module lyr_climb_step
  import lyr_pkg::*;
#(
    parameter int unsigned RULE_W = 34,
    parameter int unsigned REF_W  = WORK_SUM_W + 1,
    parameter int unsigned MOVE_W = FCODE_W + 1,
    parameter int unsigned COST_W = 15
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                       start,
    input logic   [              5:0] grad_state,
    input logic   [CLUSTER_IDX_W-1:0] cl,
    input fcode_t                     product,

    // Pair outcome and settings
    input logic       kept,
    input logic       flagged,
    input logic       effic,
    input logic [3:0] step_min,
    input logic [3:0] step_max,
    input logic [3:0] delta,
    input logic       end_commit,

    // Rule terms of the present cluster
    input logic signed [RULE_W-1:0] x_raw,
    input logic signed [RULE_W-1:0] x_filt,
    input logic signed [RULE_W-1:0] y_raw,
    input logic signed [RULE_W-1:0] y_filt,
    input logic signed [RULE_W-1:0] cap_band,
    input logic signed [RULE_W-1:0] cap_band_neg,
    input logic signed [RULE_W-1:0] eff_band,
    input logic signed [RULE_W-1:0] eff_band_neg,
    input logic                     cap_rule,
    input logic                     elastic_low,
    input grad_t                    gt_new,
    input grad_t                    gp_new,
    input logic        [COST_W-1:0] cost_new,
    input grad_t                    gain_new,
    input logic        [ REF_W-1:0] pair_sum,
    input fcode_t                   base_now,
    input fcode_t                   f_lo,
    input fcode_t                   top,

    // Parked and limited clusters update their step at the end of the computation
    input logic                    park_write,
    input logic [NUM_CLUSTERS-1:0] parked,
    input logic [NUM_CLUSTERS-1:0] limited,
    input logic [             3:0] chosen,

    // State
    output step_t                                 step_new,
    output grad_t  [NUM_CLUSTERS-1:0]             grad_t_filt,
    output grad_t  [NUM_CLUSTERS-1:0]             grad_p_filt,
    output step_t  [NUM_CLUSTERS-1:0]             step,
    output logic   [NUM_CLUSTERS-1:0][ REF_W-1:0] ref_sum,
    output fcode_t [NUM_CLUSTERS-1:0]             ref_base,
    output logic   [NUM_CLUSTERS-1:0]             ref_valid,
    output logic   [NUM_CLUSTERS-1:0][MOVE_W-1:0] move,
    output logic   [NUM_CLUSTERS-1:0][COST_W-1:0] cost,
    output grad_t  [NUM_CLUSTERS-1:0]             gain,
    output logic   [NUM_CLUSTERS-1:0]             elastic
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned BASE_W     = FCODE_W + 2;
  localparam int unsigned CHUNK_W    = 13;
  localparam int unsigned TOP_W      = REF_W - 3 * CHUNK_W;
  localparam int unsigned PART_W     = FCODE_W + CHUNK_W;
  localparam int unsigned TOP_PART_W = FCODE_W + TOP_W;
  localparam int unsigned DIFF_W     = PART_W + 1;
  localparam int unsigned TOP_DIFF_W = TOP_PART_W + 1;
  localparam int unsigned CARRY_W    = DIFF_W + 1 - CHUNK_W;
  localparam int unsigned HALF_W     = FCODE_W / 2;
  localparam int unsigned LOW_W      = HALF_W + CHUNK_W;
  localparam int unsigned TOP_LOW_W  = HALF_W + TOP_W;
  localparam logic [4:0]  SLOT_WRITE = 5'd31;
  // verilog_format: on

  typedef logic signed [RULE_W-1:0] rule_t;
  typedef logic signed [BASE_W-1:0] base_calc_t;

  // Direction: 00 none, 01 up, 11 down
  typedef logic [1:0] dir_t;

  localparam dir_t DIR_NONE = 2'b00;
  localparam dir_t DIR_UP = 2'b01;
  localparam dir_t DIR_DOWN = 2'b11;

  // Register enable of the state
  logic en_state;

  function automatic logic at(input logic [5:0] state, input logic [4:0] k);
    return state == {1'b1, k};
  endfunction

  // ==========================================================================
  // Slot 22: direction where the raw and filtered pairs agree
  // ==========================================================================
  dir_t                      dir_q_new;
  dir_t                      dir_elastic;
  step_t                     step_new_q;
  dir_t                      dir_new_q;
  dir_t                      move_dir_q;
  fcode_t                    move_q;
  logic                      pulled_q;
  step_t  [NUM_CLUSTERS-1:0] step_q;
  dir_t   [NUM_CLUSTERS-1:0] dir_q;
  grad_t  [NUM_CLUSTERS-1:0] gt_q;
  grad_t  [NUM_CLUSTERS-1:0] gp_q;

  function automatic dir_t decide(input rule_t value, input rule_t band, input rule_t band_neg);
    if (value > band) begin
      return DIR_UP;
    end else if (value < band_neg) begin
      return DIR_DOWN;
    end
    return DIR_NONE;
  endfunction

  dir_t dir_raw;
  dir_t dir_filt;
  logic use_cap;
  logic forced_up;
  logic forced_up_q;

  assign use_cap = !effic || cap_rule;

  always_comb begin
    if (use_cap) begin
      dir_raw  = decide(x_raw, cap_band, cap_band_neg);
      dir_filt = decide(x_filt, cap_band, cap_band_neg);
    end else begin
      dir_raw  = decide(y_raw, eff_band, eff_band_neg);
      dir_filt = decide(y_filt, eff_band, eff_band_neg);
    end

    // Elasticity overrides the rule in both modes. A forced step up that the
    // rule did not give counts as a flip, so the cluster settles at its knee.
    forced_up = effic && !elastic_low && ((dir_raw != DIR_UP) || (dir_filt != DIR_UP));
    if (effic && !elastic_low) begin
      dir_raw  = DIR_UP;
      dir_filt = DIR_UP;
    end
    if (!effic && elastic_low) begin
      dir_raw  = DIR_DOWN;
      dir_filt = DIR_DOWN;
    end
    dir_elastic = (dir_raw == dir_filt) ? dir_filt : DIR_NONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_q_new   <= DIR_NONE;
      forced_up_q <= 1'b0;
    end else if (at(grad_state, 22)) begin
      dir_q_new   <= dir_elastic;
      forced_up_q <= forced_up;
    end
  end

  // Slot 23: step size doubles on a repeat, halves on a flip and forgets the direction
  step_t                  step_old;
  dir_t                   dir_old;
  logic  [CLIMB_STEP_W:0] step_cand;
  logic                   moves;
  logic                   halves;

  assign step_old = step_q[cl];
  assign dir_old  = dir_q[cl];
  assign moves    = kept && (dir_q_new != DIR_NONE);
  assign halves   = forced_up_q || ((dir_old != DIR_NONE) && (dir_q_new != dir_old));

  always_comb begin
    if (halves) begin
      step_cand = {1'b0, step_old >> 1};
    end else if (dir_old == dir_q_new) begin
      step_cand = {step_old, 1'b0};
    end else begin
      step_cand = {1'b0, step_old};
    end
    if (step_cand < {1'b0, step_min}) begin
      step_cand = {1'b0, step_min};
    end
    if (step_cand > {1'b0, step_max}) begin
      step_cand = {1'b0, step_max};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_new_q <= '0;
      dir_new_q  <= DIR_NONE;
      move_dir_q <= DIR_NONE;
    end else if (at(grad_state, 23)) begin
      step_new_q <= moves ? step_cand[CLIMB_STEP_W-1:0] : step_old;
      dir_new_q  <= !moves ? dir_old : halves ? DIR_NONE : dir_q_new;
      move_dir_q <= moves ? dir_q_new : DIR_NONE;
    end
  end

  // ==========================================================================
  // Slots 18 to 23: knee floor that follows a falling knee
  // ==========================================================================
  // The floor is lowered when (floor - delta) * T_set >= floor * T_now. Each
  // product is formed in four chunks of the throughput, and only the sign of
  // the difference is kept. Slot 19 multiplies each chunk by the two halves of
  // the floor code, and slot 20 sums the four half products of a chunk
  // difference. Whole 8 by 13 bit products in slot 19 left too little margin,
  // because the floor code fans out to all of them. The small multipliers
  // belong to this unit, so that the shared multiplier's schedule, which is
  // set in the gradient unit, is left as it is.
  typedef logic [LOW_W-1:0] low_t;
  typedef logic [TOP_LOW_W-1:0] top_low_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [CARRY_W-1:0] carry_t;

  fcode_t      [NUM_CLUSTERS-1:0]            floor_q;
  logic        [NUM_CLUSTERS-1:0][REF_W-1:0] knee_t_q;
  logic        [NUM_CLUSTERS-1:0]            knee_t_valid_q;
  fcode_t                                    floor_less_q;
  logic                                      floor_above_q;
  fcode_t                                    floor_code_q;
  logic        [       REF_W-1:0]            knee_t_now_q;
  low_t        [             2:0]            left_low_q;
  low_t        [             2:0]            left_high_q;
  low_t        [             2:0]            right_low_q;
  low_t        [             2:0]            right_high_q;
  top_low_t                                  left_top_low_q;
  top_low_t                                  left_top_high_q;
  top_low_t                                  right_top_low_q;
  top_low_t                                  right_top_high_q;
  carry_t                                    carry_q;
  diff_t       [             2:1]            diff_q;
  logic signed [  TOP_DIFF_W-1:0]            diff_top_q;
  logic                                      knee_fell_q;
  logic                                      at_floor;
  logic                                      knee_seed;
  logic                                      knee_lower;

  function automatic carry_t fold(input diff_t value, input carry_t carry);
    logic signed [DIFF_W:0] sum;
    sum = (DIFF_W + 1)'(value) + (DIFF_W + 1)'(carry);
    return carry_t'(sum >>> CHUNK_W);
  endfunction

  // Difference of two chunk products from their half products
  function automatic diff_t chunk_diff(input low_t left_low, input low_t left_high,
                                       input low_t right_low, input low_t right_high);
    return DIFF_W'(left_low) + DIFF_W'({left_high, HALF_W'(0)}) - DIFF_W'(right_low) -
        DIFF_W'({right_high, HALF_W'(0)});
  endfunction

  // Slot 18: operands
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_less_q  <= '0;
      floor_above_q <= 1'b0;
      floor_code_q  <= '0;
      knee_t_now_q  <= '0;
    end else if (at(grad_state, 18)) begin
      floor_less_q  <= floor_q[cl] - fcode_t'(delta);
      floor_above_q <= floor_q[cl] > fcode_t'(delta);
      floor_code_q  <= floor_q[cl];
      knee_t_now_q  <= knee_t_q[cl];
    end
  end

  // Slot 19: half products
  logic [HALF_W-1:0]              less_low;
  logic [HALF_W-1:0]              less_high;
  logic [HALF_W-1:0]              code_low;
  logic [HALF_W-1:0]              code_high;
  logic [       2:0][CHUNK_W-1:0] knee_chunk;
  logic [       2:0][CHUNK_W-1:0] sum_chunk;
  logic [ TOP_W-1:0]              knee_top;
  logic [ TOP_W-1:0]              sum_top;

  assign {less_high, less_low} = floor_less_q;
  assign {code_high, code_low} = floor_code_q;
  assign knee_top              = knee_t_now_q[REF_W-1-:TOP_W];
  assign sum_top               = pair_sum[REF_W-1-:TOP_W];

  always_comb begin
    for (int i = 0; i < 3; i++) begin
      knee_chunk[i] = knee_t_now_q[i*CHUNK_W+:CHUNK_W];
      sum_chunk[i]  = pair_sum[i*CHUNK_W+:CHUNK_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_low_q       <= '0;
      left_high_q      <= '0;
      right_low_q      <= '0;
      right_high_q     <= '0;
      left_top_low_q   <= '0;
      left_top_high_q  <= '0;
      right_top_low_q  <= '0;
      right_top_high_q <= '0;
    end else if (at(grad_state, 19)) begin
      for (int i = 0; i < 3; i++) begin
        left_low_q[i]   <= LOW_W'(less_low) * LOW_W'(knee_chunk[i]);
        left_high_q[i]  <= LOW_W'(less_high) * LOW_W'(knee_chunk[i]);
        right_low_q[i]  <= LOW_W'(code_low) * LOW_W'(sum_chunk[i]);
        right_high_q[i] <= LOW_W'(code_high) * LOW_W'(sum_chunk[i]);
      end
      left_top_low_q   <= TOP_LOW_W'(less_low) * TOP_LOW_W'(knee_top);
      left_top_high_q  <= TOP_LOW_W'(less_high) * TOP_LOW_W'(knee_top);
      right_top_low_q  <= TOP_LOW_W'(code_low) * TOP_LOW_W'(sum_top);
      right_top_high_q <= TOP_LOW_W'(code_high) * TOP_LOW_W'(sum_top);
    end
  end

  // Slot 20: chunk differences
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_q     <= '0;
      diff_top_q <= '0;
    end else if (at(grad_state, 20)) begin
      diff_q[1] <= chunk_diff(left_low_q[1], left_high_q[1], right_low_q[1], right_high_q[1]);
      diff_q[2] <= chunk_diff(left_low_q[2], left_high_q[2], right_low_q[2], right_high_q[2]);
      diff_top_q <= TOP_DIFF_W'(left_top_low_q) + TOP_DIFF_W'({left_top_high_q, HALF_W'(0)}) -
          TOP_DIFF_W'(right_top_low_q) - TOP_DIFF_W'({right_top_high_q, HALF_W'(0)});
    end
  end

  // Slots 20 to 23: fold each chunk into the one above. Shifting a sum down
  // by CHUNK_W drops a remainder in [0, 2^13), which cannot change the sign
  // of the higher sum, so only the carry is kept.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (at(grad_state, 20)) begin
      carry_q <=
          fold(chunk_diff(left_low_q[0], left_high_q[0], right_low_q[0], right_high_q[0]), '0);
    end else if (at(grad_state, 21)) begin
      carry_q <= fold(diff_q[1], carry_q);
    end else if (at(grad_state, 22)) begin
      carry_q <= fold(diff_q[2], carry_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      knee_fell_q <= 1'b0;
    end else if (at(grad_state, 23)) begin
      knee_fell_q <= !(diff_top_q + TOP_DIFF_W'(carry_q) < 0);
    end
  end

  // Slot 26: floor terms of the step-down clamp. The mode is applied only in
  // slot 27, because it can change while the pass runs.
  logic   lower_ready_q;
  fcode_t room_full_q;
  fcode_t room_less_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_ready_q <= 1'b0;
      room_full_q   <= '0;
      room_less_q   <= '0;
    end else if (at(grad_state, 26)) begin
      lower_ready_q <= (floor_q[cl] != '0) && (base_now == floor_q[cl]) && knee_t_valid_q[cl] &&
          floor_above_q && knee_fell_q;
      room_full_q <= (base_now > floor_q[cl]) ? base_now - floor_q[cl] : '0;
      room_less_q <= (base_now > floor_less_q) ? base_now - floor_less_q : '0;
    end
  end

  // Slots 27 to 31: decision
  assign at_floor   = effic && kept && (floor_q[cl] != '0) && (base_now == floor_q[cl]);
  assign knee_seed  = at_floor && !knee_t_valid_q[cl];
  assign knee_lower = effic && kept && lower_ready_q;

  // ==========================================================================
  // Slots 26 and 27: move in codes
  // ==========================================================================
  // In energy-efficiency mode a step down stops at the knee floor, the base
  // that the last forced step up reached, so that the cluster parks above its
  // knee instead of cycling. A floor lowered by this pair applies at once.
  fcode_t floor_room;
  logic   en_move;

  assign floor_room = knee_lower ? room_less_q : room_full_q;
  assign en_move    = at(grad_state, 26) || at(grad_state, 27);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_q <= '0;
    end else if (en_move) begin
      if (at(grad_state, 26)) begin
        move_q <= product;
      end else if (effic && (move_dir_q == DIR_DOWN) && (move_q > floor_room)) begin
        move_q <= floor_room;
      end
    end
  end

  // Slot 27: a base past the cluster's top restarts the step history
  base_calc_t base_move;
  logic       pulled;

  always_comb begin
    case (move_dir_q)
      DIR_UP:   base_move = {2'b00, base_now} + {2'b00, move_q};
      DIR_DOWN: base_move = {2'b00, base_now} - {2'b00, move_q};
      default:  base_move = {2'b00, base_now};
    endcase
    pulled = (base_move > {2'b00, top}) && (base_move > {2'b00, f_lo});
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pulled_q <= 1'b0;
    end else if (at(grad_state, 27)) begin
      pulled_q <= pulled;
    end
  end

  // ==========================================================================
  // Slot 31: per-cluster state
  // ==========================================================================
  logic   [NUM_CLUSTERS-1:0][ REF_W-1:0] ref_sum_q;
  fcode_t [NUM_CLUSTERS-1:0]             ref_base_q;
  logic   [NUM_CLUSTERS-1:0]             ref_valid_q;
  logic   [NUM_CLUSTERS-1:0][MOVE_W-1:0] move_c_q;
  logic   [NUM_CLUSTERS-1:0][COST_W-1:0] cost_q;
  grad_t  [NUM_CLUSTERS-1:0]             gain_q;
  logic   [NUM_CLUSTERS-1:0]             elastic_q;
  logic                                  write_now;
  logic   [      MOVE_W-1:0]             move_signed;

  always_comb begin
    case (move_dir_q)
      DIR_UP:   move_signed = {1'b0, move_q};
      DIR_DOWN: move_signed = -{1'b0, move_q};
      default:  move_signed = '0;
    endcase
  end

  // Knee floor: set by a forced step up, cleared by a phase change, lowered
  // by a falling knee
  logic [FCODE_W:0] floor_new;

  assign floor_new = {1'b0, base_now} + {1'b0, move_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_q        <= '0;
      knee_t_q       <= '0;
      knee_t_valid_q <= '0;
    end else if (en_state) begin
      if (start) begin
        floor_q        <= '0;
        knee_t_valid_q <= '0;
      end else if (write_now && flagged) begin
        floor_q[cl]        <= '0;
        knee_t_valid_q[cl] <= 1'b0;
      end else if (write_now && kept && forced_up_q) begin
        floor_q[cl]        <= floor_new[FCODE_W] ? FCODE_MAX : floor_new[FCODE_W-1:0];
        knee_t_valid_q[cl] <= 1'b0;
      end else if (write_now && knee_lower) begin
        floor_q[cl]  <= floor_less_q;
        knee_t_q[cl] <= pair_sum;
      end else if (write_now && knee_seed) begin
        knee_t_q[cl]       <= pair_sum;
        knee_t_valid_q[cl] <= 1'b1;
      end
    end
  end

  assign write_now = at(grad_state, SLOT_WRITE);
  assign en_state  = write_now || start || park_write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gt_q        <= '0;
      gp_q        <= '0;
      step_q      <= '0;
      dir_q       <= '0;
      ref_sum_q   <= '0;
      ref_base_q  <= '0;
      ref_valid_q <= '0;
      move_c_q    <= '0;
      cost_q      <= '0;
      gain_q      <= '0;
      elastic_q   <= '0;
    end else if (en_state) begin
      if (start) begin
        gt_q        <= '0;
        gp_q        <= '0;
        step_q      <= {NUM_CLUSTERS{step_min}};
        dir_q       <= '0;
        ref_valid_q <= '0;
        move_c_q    <= '0;
        cost_q      <= '0;
        gain_q      <= '0;
        elastic_q   <= '0;
      end else if (park_write) begin
        // A step-up cut by the budget keeps the step it took and forgets its
        // direction, so that the size neither winds up while the cap holds
        // the cluster nor doubles at the next pair
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (parked[c]) begin
            step_q[c] <= step_min;
            dir_q[c]  <= DIR_NONE;
          end else if (limited[c]) begin
            step_q[c] <= ((step_q[c] >> 1) < step_min) ? step_min : step_q[c] >> 1;
          end else if (!move_c_q[c][MOVE_W-1] && (move_c_q[c] != '0) && (chosen != '0)) begin
            step_q[c] <= ((step_q[c] >> chosen) < step_min) ? step_min : step_q[c] >> chosen;
            dir_q[c]  <= DIR_NONE;
          end
        end
      end else begin
        move_c_q[cl] <= move_signed;
        if (kept) begin
          gt_q[cl]        <= gt_new;
          gp_q[cl]        <= gp_new;
          step_q[cl]      <= step_new_q;
          dir_q[cl]       <= dir_new_q;
          ref_sum_q[cl]   <= pair_sum;
          ref_base_q[cl]  <= base_now;
          ref_valid_q[cl] <= !end_commit;
          cost_q[cl]      <= cost_new;
          gain_q[cl]      <= gain_new;
          elastic_q[cl]   <= !elastic_low;
        end else begin
          ref_valid_q[cl] <= 1'b0;
          elastic_q[cl]   <= 1'b0;
        end

        // A base set by a limit restarts the step history
        if (pulled_q) begin
          step_q[cl] <= step_min;
          dir_q[cl]  <= DIR_NONE;
        end
      end
    end
  end

  assign step_new    = step_new_q;
  assign grad_t_filt = gt_q;
  assign grad_p_filt = gp_q;
  assign step        = step_q;
  assign ref_sum     = ref_sum_q;
  assign ref_base    = ref_base_q;
  assign ref_valid   = ref_valid_q;
  assign move        = move_c_q;
  assign cost        = cost_q;
  assign gain        = gain_q;
  assign elastic     = elastic_q;

endmodule
