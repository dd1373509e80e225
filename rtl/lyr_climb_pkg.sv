// ============================================================================
// lyr_climb_pkg.sv : climber entry search and target functions
// ============================================================================

package lyr_climb_pkg;
  import lyr_pkg::*;

  // verilog_format: off
  localparam int unsigned CLIMB_MOVE_W = FCODE_W + 1;
  localparam int unsigned CLIMB_COST_W = 15;
  localparam int unsigned CLIMB_CALC_W = FCODE_W + 3;
  // verilog_format: on

  typedef logic [CLIMB_MOVE_W-1:0] move_t;
  typedef logic [CLIMB_COST_W-1:0] cost_t;
  typedef logic signed [CLIMB_CALC_W-1:0] calc_t;

  // The lowest usable entry at or above a code, by parallel compares and a
  // priority select, as in the arbiter
  function automatic logic [VF_IDX_W-1:0] entry_of(
      input fcode_t code, input logic [VF_ENTRIES-1:0] usable, input logic [VF_IDX_W-1:0] last,
      input vf_table_t table_in);
    logic [VF_IDX_W-1:0] index;
    index = last;
    for (int i = VF_ENTRIES - 1; i >= 0; i--) begin
      if (usable[i] && (table_in[i].fcode >= code)) begin
        index = VF_IDX_W'(i);
      end
    end
    return index;
  endfunction

  function automatic vcode_t guarded(input vcode_t code, input vcode_t guard);
    return code + guard;
  endfunction

  // Target of a cluster at a level: the step shifted right by the level
  // (none at level 8), within the cluster's top, the crossing clamp and F_LO
  function automatic fcode_t target(input fcode_t b, input move_t m, input logic [3:0] level,
                                    input fcode_t limit_top, input fcode_t clamp,
                                    input fcode_t low);
    calc_t step;
    calc_t sum;
    if (m[CLIMB_MOVE_W-1]) begin
      step = calc_t'($signed(m));
    end else if (level[3]) begin
      step = '0;
    end else begin
      step = calc_t'({2'b00, m >> level[2:0]});
    end
    sum = calc_t'({1'b0, b}) + step;
    if (sum > calc_t'({1'b0, limit_top})) begin
      sum = calc_t'({1'b0, limit_top});
    end
    if (sum > calc_t'({1'b0, clamp})) begin
      sum = calc_t'({1'b0, clamp});
    end
    if (sum < calc_t'({1'b0, low})) begin
      sum = calc_t'({1'b0, low});
    end
    return sum[FCODE_W-1:0];
  endfunction

  function automatic fcode_t pair_code(input fcode_t b, input logic up, input logic [3:0] delta,
                                       input fcode_t limit_top, input fcode_t entry_top,
                                       input fcode_t entry_low, input fcode_t low);
    calc_t  sum;
    fcode_t high;
    fcode_t floor;
    high = (limit_top < entry_top) ? limit_top : entry_top;
    floor = (b >= entry_low) ? ((entry_low > low) ? entry_low : low) : low;
    sum   = up ? calc_t'({1'b0, b}) + calc_t'({1'b0, delta}) :
                 calc_t'({1'b0, b}) - calc_t'({1'b0, delta});
    if (sum > calc_t'({1'b0, high})) begin
      sum = calc_t'({1'b0, high});
    end
    if (sum < calc_t'({1'b0, floor})) begin
      sum = calc_t'({1'b0, floor});
    end
    return sum[FCODE_W-1:0];
  endfunction

endpackage
