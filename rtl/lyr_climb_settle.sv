// ============================================================================
// lyr_climb_settle.sv : climber pair state, settle points and left-out clusters
// ============================================================================

module lyr_climb_settle
  import lyr_pkg::*;
#(
    parameter int unsigned US_W = 11
) (
    input logic clk,
    input logic rst_n,

    // Run state and schedule
    input logic run_now,
    input logic run_q,
    input logic start,
    input logic stop,
    input logic busy,
    input logic last,
    input logic pair_tick,

    // Ticks, commit and settings
    input logic       us_tick,
    input logic       epoch_tick,
    input logic       pair_phase,
    input logic       commit,
    input logic [9:0] cfg_settle_us,

    // Clock channels, rail and requests
    input logic   [NUM_CLUSTERS-1:0] clk_busy,
    input logic   [NUM_CLUSTERS-1:0] clk_fault,
    input fcode_t [NUM_CLUSTERS-1:0] fcode_ack,
    input vcode_t                    vcode_ack,
    input fcode_t [NUM_CLUSTERS-1:0] grant,
    input fcode_t [NUM_CLUSTERS-1:0] request,

    // Pair state
    output logic                    pair_open,
    output logic                    commit_in_pair,
    output logic [NUM_CLUSTERS-1:0] skip,
    output logic                    window,
    output logic                    half,
    output logic                    settle_hit,
    output logic                    no_settle,
    output logic                    rail_off,
    output logic [NUM_CLUSTERS-1:0] left_now,
    output logic [NUM_CLUSTERS-1:0] fault_now
);

  // Register enables
  logic en_pair_open;
  logic en_commit_flag;
  logic en_skip;
  logic en_us_count;
  logic en_settle;
  logic en_rail_off;
  logic en_rail_code;

  // ==========================================================================
  // Settle points and left-out clusters
  // ==========================================================================
  logic                      pair_open_q;
  logic                      commit_in_pair_q;
  logic   [NUM_CLUSTERS-1:0] skip_q;
  logic   [        US_W-1:0] us_count_q;
  logic                      settled_q;
  logic                      window_q;
  logic                      half_q;
  logic   [             9:0] settle_us;
  logic                      rail_off_q;
  logic                      rail_moved;
  vcode_t                    rail_code_q;

  assign settle_us = (cfg_settle_us == '0) ? 10'd1 : cfg_settle_us;
  assign settle_hit = us_tick && !epoch_tick && run_q && pair_open_q && !settled_q &&
                      !busy && ((us_count_q + US_W'(1)) == US_W'(settle_us));
  assign no_settle = epoch_tick && run_q && pair_open_q && !settled_q;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_left
    assign fault_now[c] = clk_fault[c];
    assign left_now[c]  = clk_busy[c] || clk_fault[c] ||
                          (fcode_ack[c] != grant[c]) ||
                          (grant[c] != request[c]);
  end

  // A pair is open from its start to the pair tick that ends it
  assign en_pair_open = last || (pair_tick && run_q) || stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_open_q <= 1'b0;
    end else if (en_pair_open) begin
      pair_open_q <= last && run_now;
    end
  end

  // One rail code from the + settle point to the end of the pair. The code is
  // taken from the rail, not from the entry, because a divider hop can run a
  // clock one code above its request and hold the rail one entry higher.
  assign en_rail_code = settle_hit && !pair_phase;
  assign rail_moved   = ((settle_hit && pair_phase) || window_q) &&
                        (vcode_ack != rail_code_q);
  assign en_rail_off = (rail_moved && !rail_off_q) || last || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_code_q <= '0;
    end else if (en_rail_code) begin
      rail_code_q <= vcode_ack;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_off_q <= 1'b0;
    end else if (en_rail_off) begin
      rail_off_q <= !last && !start;
    end
  end

  // A commit pulse in the pair tick cycle is taken as a commit at that tick,
  // not inside the pair. The register file sends it one cycle later, and both
  // timings must keep the ended pair.
  logic commit_inside;

  assign commit_inside  = commit && pair_open_q && !pair_tick;
  assign en_commit_flag = commit_inside || last || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_in_pair_q <= 1'b0;
    end else if (en_commit_flag) begin
      commit_in_pair_q <= commit_inside && !last && !start;
    end
  end

  assign en_skip = settle_hit || no_settle || last || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skip_q <= '0;
    end else if (en_skip) begin
      if (last || start) begin
        skip_q <= '0;
      end else if (no_settle) begin
        skip_q <= '1;
      end else begin
        skip_q <= skip_q | left_now;
      end
    end
  end

  // Microsecond ticks since the epoch tick
  assign en_us_count = us_tick && run_now;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count_q <= '0;
    end else if (en_us_count) begin
      if (epoch_tick) begin
        us_count_q <= '0;
      end else if (us_count_q != '1) begin
        us_count_q <= us_count_q + US_W'(1);
      end
    end
  end

  assign en_settle = settle_hit || (epoch_tick && run_q) || stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled_q <= 1'b0;
      window_q  <= 1'b0;
      half_q    <= 1'b0;
    end else if (en_settle) begin
      settled_q <= settle_hit;
      window_q  <= settle_hit;
      if (settle_hit) begin
        half_q <= pair_phase;
      end
    end
  end

  assign pair_open      = pair_open_q;
  assign commit_in_pair = commit_in_pair_q;
  assign skip           = skip_q;
  assign window         = window_q;
  assign half           = half_q;
  assign rail_off       = rail_off_q;

endmodule
