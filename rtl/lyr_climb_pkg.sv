// ============================================================================
// lyr_climb_pkg.sv : climber entry search and target functions
// ============================================================================

package lyr_climb_pkg;
  import lyr_pkg::*;

  // verilog_format: off
  localparam int unsigned CLIMB_MOVE_W = FCODE_W + 1;
  localparam int unsigned CLIMB_COST_W = 15;
  localparam int unsigned CLIMB_CALC_W = FCODE_W + 3;
  localparam int unsigned CLIMB_ISUM_W = SAMPLE_W + COUNT_W;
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

  // Guarded voltage code, saturating, for an entry that a commit of a larger
  // guard has taken out of use while its pair runs
  function automatic vcode_t guarded(input vcode_t code, input vcode_t guard);
    logic [VCODE_W:0] sum;
    sum = {1'b0, code} + {1'b0, guard};
    return sum[VCODE_W] ? VCODE_MAX : sum[VCODE_W-1:0];
  endfunction

  // Step of a cluster at a level: a step down whole, a step up shifted right
  // by the level, none at level 8
  function automatic calc_t level_step(input move_t m, input logic [3:0] level);
    if (m[CLIMB_MOVE_W-1]) begin
      return calc_t'($signed(m));
    end else if (level[3]) begin
      return '0;
    end
    return calc_t'({2'b00, m >> level[2:0]});
  endfunction

  // Base plus a step, within the cluster's top, the crossing clamp and F_LO
  function automatic fcode_t bound(input fcode_t b, input calc_t step, input fcode_t limit_top,
                                   input fcode_t clamp, input fcode_t low);
    calc_t sum;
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

  function automatic fcode_t target(input fcode_t b, input move_t m, input logic [3:0] level,
                                    input fcode_t limit_top, input fcode_t clamp,
                                    input fcode_t low);
    return bound(b, level_step(m, level), limit_top, clamp, low);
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

  // Highest of eight codes, as a balanced tree of compares
  function automatic fcode_t max_of_eight(input fcode_t [NUM_CLUSTERS-1:0] code);
    fcode_t [3:0] first;
    fcode_t [1:0] second;
    for (int i = 0; i < 4; i++) begin
      first[i] = (code[2*i+1] > code[2*i]) ? code[2*i+1] : code[2*i];
    end
    for (int i = 0; i < 2; i++) begin
      second[i] = (first[2*i+1] > first[2*i]) ? first[2*i+1] : first[2*i];
    end
    return (second[1] > second[0]) ? second[1] : second[0];
  endfunction

  // Sum of eight costs, as a balanced tree of adds
  function automatic logic [CLIMB_COST_W+2:0] sum_of_eight(
      input logic [NUM_CLUSTERS-1:0][CLIMB_COST_W-1:0] value);
    logic [3:0][  CLIMB_COST_W:0] first;
    logic [1:0][CLIMB_COST_W+1:0] second;
    for (int i = 0; i < 4; i++) begin
      first[i] = {1'b0, value[2*i+1]} + {1'b0, value[2*i]};
    end
    for (int i = 0; i < 2; i++) begin
      second[i] = {1'b0, first[2*i+1]} + {1'b0, first[2*i]};
    end
    return {1'b0, second[1]} + {1'b0, second[0]};
  endfunction

endpackage
