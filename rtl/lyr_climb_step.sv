// ============================================================================
// lyr_climb_step.sv : climber step rule, step size and state
// ============================================================================

module lyr_climb_step
  import lyr_pkg::*;
#(
    parameter int unsigned RULE_W = 34,
    parameter int unsigned REF_W  = WORK_SUM_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic                            start,
    input fcode_t [NUM_CLUSTERS-1:0]       grant,
    input logic   [5:0]                    grad_state,
    input logic   [CLUSTER_IDX_W-1:0]      cl,
    input fcode_t                          product,

    // Pair outcome and settings
    input logic       kept,
    input logic       effic,
    input logic       hold_up,
    input logic [3:0] step_min,
    input logic [3:0] step_max,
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
    input logic [REF_W-1:0]         pair_sum,
    input fcode_t                   f_lo,
    input fcode_t                   cap,

    // State
    output step_t                                step_new,
    output fcode_t [NUM_CLUSTERS-1:0]            base,
    output grad_t  [NUM_CLUSTERS-1:0]            grad_t_filt,
    output grad_t  [NUM_CLUSTERS-1:0]            grad_p_filt,
    output step_t  [NUM_CLUSTERS-1:0]            step,
    output logic   [NUM_CLUSTERS-1:0][REF_W-1:0] ref_sum,
    output fcode_t [NUM_CLUSTERS-1:0]            ref_base,
    output logic   [NUM_CLUSTERS-1:0]            ref_valid
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned BASE_W     = FCODE_W + 2;
  localparam logic [4:0]  SLOT_WRITE = 5'd31;
  // verilog_format: on

  typedef logic signed [RULE_W-1:0] rule_t;
  typedef logic signed [BASE_W-1:0] base_calc_t;

  // Direction: 00 none, 01 up, 11 down
  typedef logic [1:0] dir_t;

  localparam dir_t DIR_NONE = 2'b00;
  localparam dir_t DIR_UP   = 2'b01;
  localparam dir_t DIR_DOWN = 2'b11;

  // Register enable of the state
  logic en_state;

  function automatic logic at(input logic [5:0] state, input logic [4:0] k);
    return state == {1'b1, k};
  endfunction

  // ==========================================================================
  // Slot 22: directions of the raw and the filtered pair
  // ==========================================================================
  dir_t                        dir_raw_q;
  dir_t                        dir_filt_q;
  step_t                       step_new_q;
  dir_t                        dir_new_q;
  dir_t                        move_dir_q;
  fcode_t                      move_q;
  fcode_t                      base_new_q;
  step_t [NUM_CLUSTERS-1:0]    step_q;
  dir_t  [NUM_CLUSTERS-1:0]    dir_q;
  fcode_t [NUM_CLUSTERS-1:0]   base_q;
  grad_t [NUM_CLUSTERS-1:0]    gt_q;
  grad_t [NUM_CLUSTERS-1:0]    gp_q;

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

  assign use_cap = !effic || cap_rule;

  always_comb begin
    if (use_cap) begin
      dir_raw  = decide(x_raw, cap_band, cap_band_neg);
      dir_filt = decide(x_filt, cap_band, cap_band_neg);
    end else begin
      dir_raw  = decide(y_raw, eff_band, eff_band_neg);
      dir_filt = decide(y_filt, eff_band, eff_band_neg);
    end
    if (effic && !elastic_low) begin
      dir_raw  = DIR_UP;
      dir_filt = DIR_UP;
    end
    if (hold_up && (dir_filt == DIR_UP)) begin
      dir_filt = DIR_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_raw_q  <= DIR_NONE;
      dir_filt_q <= DIR_NONE;
    end else if (at(grad_state, 22)) begin
      dir_raw_q  <= dir_raw;
      dir_filt_q <= dir_filt;
    end
  end

  // Slot 23: step size doubles on agreement, halves on a flip
  step_t                 step_old;
  dir_t                  dir_old;
  logic [CLIMB_STEP_W:0] step_cand;
  logic                  moves;

  assign step_old = step_q[cl];
  assign dir_old  = dir_q[cl];
  assign moves    = kept && (dir_filt_q != DIR_NONE);

  always_comb begin
    if ((dir_old != DIR_NONE) && (dir_filt_q != dir_old)) begin
      step_cand = {1'b0, step_old >> 1};
    end else if ((dir_old != DIR_NONE) && (dir_raw_q == dir_filt_q)) begin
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
      dir_new_q  <= moves ? dir_filt_q : dir_old;
      move_dir_q <= moves ? dir_filt_q : DIR_NONE;
    end
  end

  // Slot 26: move in codes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_q <= '0;
    end else if (at(grad_state, 26)) begin
      move_q <= product;
    end
  end

  // Slot 27: base move, limits and pull-down
  base_calc_t base_move;
  base_calc_t base_sum;
  base_calc_t base_top;
  base_calc_t base_floor;
  fcode_t     base_old;
  logic       over_top;
  logic       pulled;
  logic       pulled_q;

  assign base_old = base_q[cl];

  always_comb begin
    case (move_dir_q)
      DIR_UP:   base_move = {2'b00, base_old} + {2'b00, move_q};
      DIR_DOWN: base_move = {2'b00, base_old} - {2'b00, move_q};
      default:  base_move = {2'b00, base_old};
    endcase
    base_sum   = base_move;
    base_top   = {2'b00, cap};
    base_floor = {2'b00, f_lo};
    over_top   = base_move > base_top;
    if (over_top) begin
      base_sum = base_top;
    end
    if (base_sum < base_floor) begin
      base_sum = base_floor;
    end
  end

  // The clamped base is below the move exactly when the move passed the top
  // and the floor, so both compares run beside the clamp.
  assign pulled = over_top && (base_move > base_floor);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_new_q <= '0;
      pulled_q   <= 1'b0;
    end else if (at(grad_state, 27)) begin
      base_new_q <= base_sum[FCODE_W-1:0];
      pulled_q   <= pulled;
    end
  end

  // ==========================================================================
  // Slot 31: per-cluster state
  // ==========================================================================
  logic [NUM_CLUSTERS-1:0][REF_W-1:0] ref_sum_q;
  fcode_t [NUM_CLUSTERS-1:0]          ref_base_q;
  logic [NUM_CLUSTERS-1:0]            ref_valid_q;
  logic                               write_now;

  assign write_now = at(grad_state, SLOT_WRITE);
  assign en_state  = write_now || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q      <= '0;
      gt_q        <= '0;
      gp_q        <= '0;
      step_q      <= '0;
      dir_q       <= '0;
      ref_sum_q   <= '0;
      ref_base_q  <= '0;
      ref_valid_q <= '0;
    end else if (en_state) begin
      if (start) begin
        base_q      <= grant;
        gt_q        <= '0;
        gp_q        <= '0;
        step_q      <= {NUM_CLUSTERS{step_min}};
        dir_q       <= '0;
        ref_valid_q <= '0;
      end else begin
        base_q[cl] <= base_new_q;
        if (kept) begin
          gt_q[cl]        <= gt_new;
          gp_q[cl]        <= gp_new;
          step_q[cl]      <= step_new_q;
          dir_q[cl]       <= dir_new_q;
          ref_sum_q[cl]   <= pair_sum;
          ref_base_q[cl]  <= base_old;
          ref_valid_q[cl] <= !end_commit;
        end else begin
          ref_valid_q[cl] <= 1'b0;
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
  assign base        = base_q;
  assign grad_t_filt = gt_q;
  assign grad_p_filt = gp_q;
  assign step        = step_q;
  assign ref_sum     = ref_sum_q;
  assign ref_base    = ref_base_q;
  assign ref_valid   = ref_valid_q;

endmodule
