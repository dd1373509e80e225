// ============================================================================
// lyr_climb_level.sv : climber step budget levels
// ============================================================================

module lyr_climb_level
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned SUM_W  = 28,
    parameter int unsigned HEAD_W = 34,
    parameter int unsigned BASE   = 22,
    parameter int unsigned SPAN   = 16,
    parameter int unsigned LEVELS = 8
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic              post_on,
    input logic [SLOT_W-1:0] slot,

    // Targets and costs
    input fcode_t [NUM_CLUSTERS-1:0] base,
    input move_t  [NUM_CLUSTERS-1:0] move,
    input fcode_t [NUM_CLUSTERS-1:0] top,
    input fcode_t [NUM_CLUSTERS-1:0] clamp,
    input fcode_t                    f_lo,
    input cost_t  [NUM_CLUSTERS-1:0] cost,
    input fcode_t                    held_top,

    // Entries and the rail
    input logic        [VF_ENTRIES-1:0] usable,
    input logic        [  VF_IDX_W-1:0] top_entry,
    input vf_table_t                    vf,
    input fcode_t                       entry_top,
    input vcode_t                       entry_vcode,
    input logic signed [    HEAD_W-1:0] headroom,
    input logic                         take_up,
    input logic        [          15:0] rail_cost,
    input logic        [           7:0] need_rise_v,

    // Multiplier
    input  logic [PROD_W-1:0] product,
    output logic              mul_en,
    output logic [ MUL_W-1:0] mul_x,
    output logic [ MUL_W-1:0] mul_y,

    // Chosen level
    output logic [      3:0] chosen,
    output logic [SUM_W-1:0] chosen_sum,
    output logic [SUM_W-1:0] full_sum,
    output logic             any_rise
);

  typedef logic signed [HEAD_W-1:0] head_t;

  // verilog_format: off
  localparam logic [SLOT_W-1:0] SLOT_FIRST = SLOT_W'(BASE);
  localparam logic [SLOT_W-1:0] SLOT_END   = SLOT_W'(BASE + LEVELS * SPAN);
  localparam logic [      15:0] SAT16      = 16'hFFFF;
  // verilog_format: on

  function automatic logic at_slot(input logic on, input logic [SLOT_W-1:0] count,
                                   input logic [SLOT_W-1:0] k);
    return on && (count == k);
  endfunction

  // ==========================================================================
  // Levels: eight slots of 16, one cluster a slot, then the rail test
  // ==========================================================================
  // The level and slot are decoded from the next slot count and registered,
  // so that the cluster selects start from flops
  logic                     level_on;
  logic [              2:0] level;
  logic [              3:0] level_slot;
  logic [CLUSTER_IDX_W-1:0] level_cluster;
  logic                     level_on_q;
  logic [              6:0] level_rel_q;
  logic [       SLOT_W-1:0] slot_next;
  logic                     en_decode;

  assign slot_next = slot + SLOT_W'(1);
  assign en_decode = post_on;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_on_q  <= 1'b0;
      level_rel_q <= '0;
    end else if (en_decode) begin
      level_on_q  <= (slot_next >= SLOT_FIRST) && (slot_next < SLOT_END);
      level_rel_q <= 7'(slot_next - SLOT_FIRST);
    end
  end

  assign level_on      = post_on && level_on_q;
  assign level         = level_rel_q[6:4];
  assign level_slot    = level_rel_q[3:0];
  assign level_cluster = level_slot[CLUSTER_IDX_W-1:0];

  function automatic logic at_level(input logic on, input logic [3:0] position,
                                    input logic [3:0] k);
    return on && (position == k);
  endfunction

  // Slots 0 to 7: one cluster's data and its step at the level
  fcode_t sel_base_q;
  fcode_t sel_limit_q;
  calc_t  sel_step_q;
  cost_t  sel_cost_q;
  logic   sel_first_q;
  logic   en_level_select;

  assign en_level_select = level_on && !level_slot[3];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_base_q  <= '0;
      sel_limit_q <= '0;
      sel_step_q  <= '0;
      sel_cost_q  <= '0;
      sel_first_q <= 1'b0;
    end else if (en_level_select) begin
      sel_base_q <= base[level_cluster];
      // The lower of the top and the clamp, taken here to shorten the next stage
      sel_limit_q <= (clamp[level_cluster] < top[level_cluster]) ? clamp[level_cluster] :
                                                                   top[level_cluster];
      sel_step_q <= level_step(move[level_cluster], {1'b0, level});
      sel_cost_q <= cost[level_cluster];
      sel_first_q <= (level == '0) && (level_slot == '0);
    end
  end

  // Slots 1 to 8: the cluster's target and the codes it moves up
  fcode_t level_target_q;
  fcode_t level_rise_q;
  cost_t  level_cost_q;
  logic   any_rise_q;
  fcode_t level_target;
  logic   en_level_target;
  logic   en_any_rise;

  assign level_target    = bound(sel_base_q, sel_step_q, sel_limit_q, FCODE_MAX, f_lo);
  assign en_level_target = level_on && (level_slot >= 4'd1) && (level_slot <= 4'd8);
  assign en_any_rise     = en_level_target && (level == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_target_q <= '0;
      level_rise_q   <= '0;
      level_cost_q   <= '0;
    end else if (en_level_target) begin
      level_target_q <= level_target;
      level_rise_q   <= (level_target > sel_base_q) ? level_target - sel_base_q : '0;
      level_cost_q   <= sel_cost_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_rise_q <= 1'b0;
    end else if (en_any_rise) begin
      any_rise_q <= (!sel_first_q && any_rise_q) || (level_target > sel_base_q);
    end
  end

  // Slots 2 to 9: running top of the level
  fcode_t level_top_q;
  logic   en_level_top;

  assign en_level_top = level_on && (level_slot >= 4'd2) && (level_slot <= 4'd9);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_top_q <= '0;
    end else if (en_level_top) begin
      if (level_slot == 4'd2) begin
        level_top_q <= (level_target_q > held_top) ? level_target_q : held_top;
      end else if (level_target_q > level_top_q) begin
        level_top_q <= level_target_q;
      end
    end
  end

  // Slots 4 to 11: level cost. The sum is cleared in slot 3, so that the
  // slot decode does not sit in front of the adder's carry chain.
  logic [SUM_W-1:0] level_sum_q;
  logic             en_level_sum;
  logic             level_sum_clear;

  assign en_level_sum    = level_on && (level_slot >= 4'd3) && (level_slot <= 4'd11);
  assign level_sum_clear = level_slot == 4'd3;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_sum_q <= '0;
    end else if (en_level_sum) begin
      if (level_sum_clear) begin
        level_sum_q <= '0;
      end else begin
        level_sum_q <= level_sum_q + SUM_W'(product);
      end
    end
  end

  // Slots 10 and 11: the level's entry, as its rise in voltage code over the
  // pair's. The table search and the subtraction take a slot each.
  logic   [7:0] level_rise_v_q;
  logic         level_cross_q;
  logic         en_level_entry;
  vcode_t       level_vcode;
  vcode_t       level_vcode_q;

  assign level_vcode    = vf[entry_of(level_top_q, usable, top_entry, vf)].vcode;
  assign en_level_entry = at_level(level_on, level_slot, 10) || at_level(level_on, level_slot, 11);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_vcode_q  <= '0;
      level_rise_v_q <= '0;
      level_cross_q  <= 1'b0;
    end else if (en_level_entry) begin
      if (level_slot == 4'd10) begin
        level_vcode_q <= level_vcode;
        level_cross_q <= level_top_q > entry_top;
      end else begin
        level_rise_v_q <= (level_vcode_q > entry_vcode) ? level_vcode_q - entry_vcode : '0;
      end
    end
  end

  // Slots 12 and 13: headroom left after the level's cost
  head_t        level_left_q;
  logic  [15:0] level_rest_q;
  logic         en_level_left;
  logic         en_level_rest;

  assign en_level_left = at_level(level_on, level_slot, 12);
  assign en_level_rest = at_level(level_on, level_slot, 13);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_left_q <= '0;
    end else if (en_level_left) begin
      level_left_q <= headroom - head_t'({1'b0, level_sum_q});
    end
  end

  // Cost of the full step, the climber's asks before any halving
  logic [SUM_W-1:0] full_sum_q;
  logic             en_full_sum;

  assign en_full_sum = en_level_left && (level == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_sum_q <= '0;
    end else if (en_full_sum) begin
      full_sum_q <= level_sum_q;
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

  // Slot 16 takes the scaled headroom, and slot 17, the first two slots of
  // the next level, gives the verdict. Level 8, no step up, is the default.
  logic [PROD_W-1:0] rest_product_q;
  logic              found_q;
  logic [       3:0] chosen_q;
  logic [ SUM_W-1:0] chosen_sum_q;
  logic              en_rest_product;
  logic              en_found;
  logic              fits;
  logic [       3:0] tail_rel;
  logic [       6:0] verdict_rel;
  logic              verdict;

  assign tail_rel = 4'(slot - SLOT_FIRST);
  assign verdict_rel = 7'(slot - SLOT_FIRST - SLOT_W'(SPAN + 1));
  assign en_rest_product = post_on && (slot >= SLOT_W'(BASE + SPAN)) &&
                           (slot <= SLOT_END) && (tail_rel == '0);
  assign verdict         = post_on && (slot >= SLOT_W'(BASE + SPAN + 1)) &&
                           (slot <= SLOT_W'(BASE + LEVELS * SPAN + 1)) &&
                           (verdict_rel[3:0] == '0);
  assign fits            = !level_left_q[HEAD_W-1] &&
                           (!(take_up && level_cross_q) || (rest_product_q >= product));
  assign en_found = at_slot(post_on, slot, SLOT_FIRST) || (verdict && !found_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rest_product_q <= '0;
    end else if (en_rest_product) begin
      rest_product_q <= product;
    end
  end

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
        chosen_q     <= {1'b0, verdict_rel[6:4]};
        chosen_sum_q <= level_sum_q;
      end
    end
  end

  // ==========================================================================
  // Multiplier operands
  // ==========================================================================
  always_comb begin
    mul_en = 1'b0;
    mul_x  = '0;
    mul_y  = '0;
    if (level_on && (level_slot >= 4'd2) && (level_slot <= 4'd9)) begin
      mul_en = 1'b1;
      mul_x  = MUL_W'(level_cost_q);
      mul_y  = MUL_W'(level_rise_q);
    end else if (at_level(level_on, level_slot, 14)) begin
      mul_en = 1'b1;
      mul_x  = level_rest_q;
      mul_y  = MUL_W'(need_rise_v);
    end else if (at_level(level_on, level_slot, 15)) begin
      mul_en = 1'b1;
      mul_x  = rail_cost;
      mul_y  = MUL_W'(level_rise_v_q);
    end
  end

  assign chosen     = chosen_q;
  assign chosen_sum = chosen_sum_q;
  assign full_sum   = full_sum_q;
  assign any_rise   = any_rise_q;

endmodule
