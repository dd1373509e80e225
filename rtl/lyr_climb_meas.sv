// ============================================================================
// lyr_climb_meas.sv : climber work and power sums per half
// ============================================================================

module lyr_climb_meas
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned PSUM_W = 32
) (
    input logic clk,
    input logic rst_n,

    // Control from the climber
    input logic run,
    input logic us_tick,
    input logic window,
    input logic half,
    input logic open,
    input logic open_half,

    // Samples
    input logic [NUM_CLUSTERS-1:0][WORK_W-1:0] work_count,
    input logic                                rail_est_valid,
    input pwr_t                                total_pwr,
    input sample_t                             current,
    input pwr_t [NUM_CLUSTERS-1:0]             cluster_pwr,

    // Sums of the + half (0) and the - half (1)
    output work_sum_t [1:0][NUM_CLUSTERS-1:0]             work_sum,
    output logic      [1:0][NUM_CLUSTERS-1:0][PSUM_W-1:0] pwr_sum,
    output logic      [1:0][      PSUM_W-1:0]             total_sum,
    output logic      [1:0][ CLIMB_ISUM_W-1:0]             current_sum,
    output count_t    [1:0]                               samples
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned LOW_W  = WORK_W;
  localparam int unsigned HIGH_W = WORK_SUM_W - WORK_W;
  // verilog_format: on

  // Register enables
  logic                     en_take;
  logic                     en_seen;
  logic                     en_sample;
  logic                     en_add_flag;
  logic  [             1:0] en_low;
  logic                     en_carry;
  logic                     en_carry_flag;
  logic  [             1:0] en_high;
  logic                     en_pwr_flag;
  logic                     en_pwr;
  logic  [             1:0] en_pwr_sum;

  // ==========================================================================
  // Work deltas
  // ==========================================================================
  // The counter wraps in about a millisecond at full rate, so the delta is
  // taken every microsecond and modulo 2^32. The pins are registered first.
  work_t [NUM_CLUSTERS-1:0] sample_q;
  work_t [NUM_CLUSTERS-1:0] last_q;
  work_t [NUM_CLUSTERS-1:0] delta_q;
  logic                     sampled_q;
  logic                     window_seen_q;
  logic                     half_seen_q;

  assign en_take   = us_tick && run;
  assign en_seen   = en_take || sampled_q;
  assign en_sample = sampled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q <= '0;
    end else if (en_take) begin
      sample_q <= work_count;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_q     <= 1'b0;
      window_seen_q <= 1'b0;
      half_seen_q   <= 1'b0;
    end else if (en_seen) begin
      sampled_q     <= en_take;
      window_seen_q <= window;
      half_seen_q   <= half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q  <= '0;
      delta_q <= '0;
    end else if (en_sample) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        last_q[c]  <= sample_q[c];
        delta_q[c] <= sample_q[c] - last_q[c];
      end
    end
  end

  // Add flag, one cycle after the delta of a tick inside the window. A stop
  // drops the sums in flight, so that nothing is added while idle.
  logic add_q;
  logic add_half_q;

  assign en_add_flag = en_sample || add_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_q      <= 1'b0;
      add_half_q <= 1'b0;
    end else if (en_add_flag) begin
      add_q      <= en_sample && window_seen_q && run;
      add_half_q <= half_seen_q;
    end
  end

  // ==========================================================================
  // 48-bit work sums, low word then carry into the high part
  // ==========================================================================
  logic [             1:0][NUM_CLUSTERS-1:0][ LOW_W-1:0] low_q;
  logic [             1:0][NUM_CLUSTERS-1:0][HIGH_W-1:0] high_q;
  logic [NUM_CLUSTERS-1:0]                               carry_q;
  logic                                                  carry_flag_q;
  logic                                                  carry_half_q;
  logic [             1:0][NUM_CLUSTERS-1:0][   LOW_W:0] low_sum;

  // One adder per half keeps the wide half select off the add path
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        low_sum[h][c] = {1'b0, low_q[h][c]} + {1'b0, delta_q[c]};
      end
    end
  end

  for (genvar h = 0; h < 2; h++) begin : g_half
    assign en_low[h] = (add_q && (add_half_q == 1'(h))) || (open && (open_half == 1'(h)));
    assign en_high[h] = (carry_flag_q && (carry_half_q == 1'(h))) || (open && (open_half == 1'(h)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        low_q[h] <= '0;
      end else if (en_low[h]) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          low_q[h][c] <= open ? '0 : low_sum[h][c][LOW_W-1:0];
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        high_q[h] <= '0;
      end else if (en_high[h]) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          high_q[h][c] <= open ? '0 : high_q[h][c] + HIGH_W'(carry_q[c]);
        end
      end
    end

    for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
      assign work_sum[h][c] = {high_q[h][c], low_q[h][c]};
    end
  end

  assign en_carry      = add_q;
  assign en_carry_flag = add_q || carry_flag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (en_carry) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        carry_q[c] <= low_sum[add_half_q][c][LOW_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_flag_q <= 1'b0;
      carry_half_q <= 1'b0;
    end else if (en_carry_flag) begin
      carry_flag_q <= add_q && run;
      carry_half_q <= add_half_q;
    end
  end

  // ==========================================================================
  // Power sums
  // ==========================================================================
  // Every estimate of one proxy round is in place at its rail valid, so all
  // nine values are taken in that cycle.
  logic                    pwr_add_q;
  logic                    pwr_half_q;
  pwr_t [NUM_CLUSTERS-1:0] pwr_q;
  pwr_t                    total_q;
  sample_t                 current_q;
  logic                    pwr_take;

  assign pwr_take    = rail_est_valid && window && run;
  assign en_pwr_flag = pwr_take || pwr_add_q;
  assign en_pwr      = pwr_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_add_q  <= 1'b0;
      pwr_half_q <= 1'b0;
    end else if (en_pwr_flag) begin
      pwr_add_q  <= pwr_take;
      pwr_half_q <= half;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_q     <= '0;
      total_q   <= '0;
      current_q <= '0;
    end else if (en_pwr) begin
      pwr_q     <= cluster_pwr;
      total_q   <= total_pwr;
      current_q <= current;
    end
  end

  logic   [1:0][NUM_CLUSTERS-1:0][PSUM_W-1:0] pwr_sum_q;
  logic   [1:0][      PSUM_W-1:0]             total_sum_q;
  logic   [1:0][CLIMB_ISUM_W-1:0]             current_sum_q;
  count_t [1:0]                               samples_q;

  for (genvar h = 0; h < 2; h++) begin : g_pwr_half
    assign en_pwr_sum[h] = (pwr_add_q && (pwr_half_q == 1'(h))) || (open && (open_half == 1'(h)));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pwr_sum_q[h]     <= '0;
        total_sum_q[h]   <= '0;
        current_sum_q[h] <= '0;
        samples_q[h]     <= '0;
      end else if (en_pwr_sum[h]) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          pwr_sum_q[h][c] <= open ? '0 : pwr_sum_q[h][c] + PSUM_W'(pwr_q[c]);
        end
        total_sum_q[h]   <= open ? '0 : total_sum_q[h] + PSUM_W'(total_q);
        current_sum_q[h] <= open ? '0 : current_sum_q[h] + CLIMB_ISUM_W'(current_q);
        if (open) begin
          samples_q[h] <= '0;
        end else if (samples_q[h] != '1) begin
          samples_q[h] <= samples_q[h] + COUNT_W'(1);
        end
      end
    end
  end

  assign pwr_sum   = pwr_sum_q;
  assign total_sum   = total_sum_q;
  assign current_sum = current_sum_q;
  assign samples   = samples_q;

endmodule
