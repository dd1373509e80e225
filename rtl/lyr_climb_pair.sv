// ============================================================================
// lyr_climb_pair.sv : climber new bases, pair entry and pair codes
// ============================================================================

module lyr_climb_pair
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned SUM_W = 28,
    parameter int unsigned HEAD_W = 34,
    parameter int unsigned SLOT_NEW = 152
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic              start,
    input logic              abort,
    input logic              last,
    input logic              post_on,
    input logic [SLOT_W-1:0] slot,

    // Budget outcome
    input logic        [             3:0] chosen,
    input logic        [       SUM_W-1:0] chosen_sum,
    input logic signed [      HEAD_W-1:0] headroom,
    input logic                           any_rise,
    input logic        [            19:0] spread_delta,
    input logic        [NUM_CLUSTERS-1:0] parked_now,
    input fcode_t      [NUM_CLUSTERS-1:0] clamp,
    input logic                           effic,
    input logic        [NUM_CLUSTERS-1:0] elastic,
    input cost_t       [NUM_CLUSTERS-1:0] cost,
    input logic        [       PWR_W+1:0] asks,
    input logic                           pass_up,
    input logic signed [       PWR_W+2:0] room,
    output logic       [NUM_CLUSTERS-1:0] limited,

    // Limits, tables and settings
    input move_t     [NUM_CLUSTERS-1:0] move,
    input fcode_t    [NUM_CLUSTERS-1:0] top,
    input fcode_t    [NUM_CLUSTERS-1:0] f_hi,
    input fcode_t                       f_lo,
    input fcode_t                       held_top,
    input logic      [  VF_ENTRIES-1:0] usable,
    input logic      [    VF_IDX_W-1:0] top_entry,
    input vf_table_t                    vf,
    input logic      [             3:0] delta_code,
    input fcode_t    [NUM_CLUSTERS-1:0] grant,

    // Pair state
    output fcode_t [NUM_CLUSTERS-1:0] base,
    output fcode_t [NUM_CLUSTERS-1:0] up_next,
    output fcode_t [NUM_CLUSTERS-1:0] down_next,
    output logic   [    VF_IDX_W-1:0] entry,
    output logic   [NUM_CLUSTERS-1:0] parked,
    output logic                      budget_cut,
    output logic                      half_delta
);

  localparam int unsigned SLACK_W = PWR_W + 4;
  localparam int unsigned FREE_W = CLIMB_COST_W + 4;

  typedef logic signed [HEAD_W-1:0] head_t;
  typedef logic signed [SLACK_W-1:0] slack_t;

  // verilog_format: off
  localparam logic [SLOT_W-1:0] SLOT_STEP  = SLOT_W'(SLOT_NEW);
  localparam logic [SLOT_W-1:0] SLOT_BASE  = SLOT_W'(SLOT_NEW + 1);
  localparam logic [SLOT_W-1:0] SLOT_TOP   = SLOT_W'(SLOT_NEW + 2);
  localparam logic [SLOT_W-1:0] SLOT_ENTRY = SLOT_W'(SLOT_NEW + 3);
  localparam logic [SLOT_W-1:0] SLOT_EDGES = SLOT_W'(SLOT_NEW + 4);
  localparam logic [SLOT_W-1:0] SLOT_CODES = SLOT_W'(SLOT_NEW + 5);
  // verilog_format: on

  function automatic logic at_slot(input logic on, input logic [SLOT_W-1:0] count,
                                   input logic [SLOT_W-1:0] k);
    return on && (count == k);
  endfunction

  // ==========================================================================
  // New bases and the next pair: slots 152 to 157
  // ==========================================================================
  fcode_t [NUM_CLUSTERS-1:0] base_q;
  calc_t  [NUM_CLUSTERS-1:0] step_next_q;
  fcode_t [NUM_CLUSTERS-1:0] base_next_q;
  head_t                     left_after_q;
  logic                      cut_q;
  fcode_t                    top_next_q;
  logic                      half_q;
  logic   [    VF_IDX_W-1:0] entry_next_q;
  fcode_t                    next_top_q;
  fcode_t                    next_low_q;
  logic   [             3:0] delta_next_q;
  fcode_t [NUM_CLUSTERS-1:0] up_next_q;
  fcode_t [NUM_CLUSTERS-1:0] down_next_q;
  logic                      en_step_next;
  logic                      en_base_next;
  logic                      en_top_next;
  logic                      en_entry_next;
  logic                      en_edges_next;
  logic                      en_codes_next;
  fcode_t                    top_next;

  assign en_step_next  = at_slot(post_on, slot, SLOT_STEP);
  assign en_base_next  = at_slot(post_on, slot, SLOT_BASE);
  assign en_top_next   = at_slot(post_on, slot, SLOT_TOP);
  assign en_entry_next = at_slot(post_on, slot, SLOT_ENTRY);
  assign en_edges_next = at_slot(post_on, slot, SLOT_EDGES);
  assign en_codes_next = at_slot(post_on, slot, SLOT_CODES);

  // Price steps down that no ask needs
  slack_t                                slack;
  logic   [NUM_CLUSTERS-1:0][FREE_W-1:0] one_step;
  logic   [NUM_CLUSTERS-1:0]             limit_now;
  logic   [NUM_CLUSTERS-1:0]             limited_q;

  assign slack = slack_t'(room) - slack_t'({1'b0, asks});

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      one_step[c]  = FREE_W'(cost[c]) * FREE_W'(delta_code);
      limit_now[c] = !effic && !pass_up && elastic[c] && move[c][CLIMB_MOVE_W-1] &&
                     (slack >= slack_t'({1'b0, one_step[c]}));
    end
  end

  assign limited = limited_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limited_q    <= '0;
      step_next_q  <= '0;
      left_after_q <= '0;
      cut_q        <= 1'b0;
    end else if (en_step_next) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        step_next_q[c] <= limit_now[c] ? '0 : level_step(move[c], chosen);
      end
      limited_q    <= limit_now;
      left_after_q <= headroom - head_t'({1'b0, chosen_sum});
      cut_q        <= (chosen != '0) && any_rise;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_next_q <= '0;
    end else if (en_base_next) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        base_next_q[c] <= bound(base_q[c], step_next_q[c], top[c], clamp[c], f_lo);
      end
    end
  end

  fcode_t base_next_max;

  assign base_next_max = max_of_eight(base_next_q);
  assign top_next      = (base_next_max > held_top) ? base_next_max : held_top;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      top_next_q <= '0;
      half_q     <= 1'b0;
    end else if (en_top_next) begin
      top_next_q <= top_next;
      half_q     <= left_after_q < head_t'({1'b0, spread_delta});
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_next_q <= '0;
    end else if (en_entry_next) begin
      entry_next_q <= entry_of(top_next_q, usable, top_entry, vf);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_top_q   <= '0;
      next_low_q   <= '0;
      delta_next_q <= '0;
    end else if (en_edges_next) begin
      next_top_q   <= vf[entry_next_q].fcode;
      next_low_q   <= (entry_next_q == '0) ? f_lo : vf[entry_next_q-VF_IDX_W'(1)].fcode + 8'd1;
      delta_next_q <= (half_q && (delta_code != 4'd1)) ? delta_code >> 1 : delta_code;
    end
  end

  // Pair codes: within the cluster's limit and the entry, and not below the
  // entry's lowest code for a cluster whose base lies in the entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_next_q   <= '0;
      down_next_q <= '0;
    end else if (en_codes_next) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        up_next_q[c] <= pair_code(
            base_next_q[c], 1'b1, delta_next_q, f_hi[c], next_top_q, next_low_q, f_lo
        );
        down_next_q[c] <= pair_code(
            base_next_q[c], 1'b0, delta_next_q, f_hi[c], next_top_q, next_low_q, f_lo
        );
      end
    end
  end

  assign up_next   = up_next_q;
  assign down_next = down_next_q;

  // ==========================================================================
  // Pair start
  // ==========================================================================
  logic [    VF_IDX_W-1:0] entry_q;
  logic [NUM_CLUSTERS-1:0] parked_q;
  logic                    budget_cut_q;
  logic                    half_delta_q;
  logic                    en_pair;

  assign en_pair = last || start || abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      base_q       <= '0;
      entry_q      <= '0;
      parked_q     <= '0;
      budget_cut_q <= 1'b0;
      half_delta_q <= 1'b0;
    end else if (en_pair) begin
      if (start) begin
        base_q       <= grant;
        entry_q      <= '0;
        parked_q     <= '0;
        budget_cut_q <= 1'b0;
        half_delta_q <= 1'b0;
      end else if (abort) begin
        budget_cut_q <= 1'b0;
      end else begin
        base_q       <= base_next_q;
        entry_q      <= entry_next_q;
        parked_q     <= parked_now;
        budget_cut_q <= cut_q;
        half_delta_q <= half_q;
      end
    end
  end

  assign base       = base_q;
  assign entry      = entry_q;
  assign parked     = parked_q;
  assign budget_cut = budget_cut_q;
  assign half_delta = half_delta_q;

endmodule
