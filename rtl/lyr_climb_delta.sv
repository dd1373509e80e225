// ============================================================================
// lyr_climb_delta.sv : climber perturbation size of the next pair
// ============================================================================

module lyr_climb_delta
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned SLOT_W = 8
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic              post_on,
    input logic [SLOT_W-1:0] slot,

    // Settings and costs
    input logic  [             3:0] cfg_delta,
    input cost_t [NUM_CLUSTERS-1:0] cost,
    input logic  [NUM_CLUSTERS-1:0] sign_next,
    input logic  [            19:0] product,

    // Results
    output logic [ 3:0] delta_code,
    output logic [15:0] spread,
    output logic [19:0] spread_delta
);

  localparam logic [15:0] SAT16 = 16'hFFFF;

  function automatic logic at_post(input logic on, input logic [SLOT_W-1:0] count,
                                   input logic [SLOT_W-1:0] k);
    return on && (count == k);
  endfunction

  // ==========================================================================
  // δ of the next pair: slots 1, 2, 17 and 19
  // ==========================================================================
  logic [15:0]                   spread_q;
  logic [19:0]                   spread_delta_q;
  logic [ 1:0][CLIMB_COST_W+2:0] spread_sum_q;
  logic [ 1:0][CLIMB_COST_W+2:0] spread_sum;
  logic                          en_spread_sum;
  logic                          en_spread;
  logic                          en_spread_delta;

  assign delta_code      = (cfg_delta == '0) ? 4'd1 : cfg_delta;
  assign en_spread_sum   = at_post(post_on, slot, 1);
  assign en_spread       = at_post(post_on, slot, 2);
  assign en_spread_delta = at_post(post_on, slot, 19);

  // Sums of the costs of the clusters that go up in each half, as trees
  logic [NUM_CLUSTERS-1:0][CLIMB_COST_W-1:0] cost_up;
  logic [NUM_CLUSTERS-1:0][CLIMB_COST_W-1:0] cost_down;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cost_up[c]   = sign_next[c] ? cost[c] : '0;
      cost_down[c] = sign_next[c] ? '0 : cost[c];
    end
    spread_sum[0] = sum_of_eight(cost_up);
    spread_sum[1] = sum_of_eight(cost_down);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_sum_q <= '0;
    end else if (en_spread_sum) begin
      spread_sum_q <= spread_sum;
    end
  end

  logic [CLIMB_COST_W+2:0] spread_max;

  assign spread_max = (spread_sum_q[0] > spread_sum_q[1]) ? spread_sum_q[0] : spread_sum_q[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_q <= '0;
    end else if (en_spread) begin
      spread_q <= (spread_max > (CLIMB_COST_W + 3)'(SAT16)) ? SAT16 : spread_max[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_delta_q <= '0;
    end else if (en_spread_delta) begin
      spread_delta_q <= product;
    end
  end

  assign spread       = spread_q;
  assign spread_delta = spread_delta_q;

endmodule
