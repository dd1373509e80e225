// ============================================================================
// lyr_log_energy.sv : rail and cluster energy accumulators
// ============================================================================

module lyr_log_energy
  import lyr_pkg::*;
#(
    parameter int unsigned NUM_ACC = NUM_RAILS + NUM_CLUSTERS
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            clear,
    input  logic                            rail_valid,
    input  rail_pwr_t [      NUM_RAILS-1:0] rail_pwr,
    input  logic      [   NUM_CLUSTERS-1:0] cluster_valid,
    input  pwr_t      [   NUM_CLUSTERS-1:0] cluster_pwr,
    input  logic                            read_start,
    input  logic      [$clog2(NUM_ACC)-1:0] read_acc,
    input  logic                            read_high,
    output logic      [     APB_DATA_W-1:0] read_data
);

  // verilog_format: off
  localparam int unsigned LOW_W     = 32;
  localparam int unsigned HIGH_W    = ENERGY_W - LOW_W;
  localparam int unsigned ACC_IDX_W = $clog2(NUM_ACC);
  // verilog_format: on

  typedef logic [LOW_W-1:0] low_t;
  typedef logic [HIGH_W-1:0] high_t;

  // --------------------------------------------------------------------------
  // Samples
  // --------------------------------------------------------------------------
  logic [NUM_ACC-1:0] add_valid;
  pwr_t [NUM_ACC-1:0] add_value;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    assign add_valid[r] = rail_valid;
    assign add_value[r] = PWR_W'(rail_pwr[r]);
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    assign add_valid[NUM_RAILS+c] = cluster_valid[c];
    assign add_value[NUM_RAILS+c] = cluster_pwr[c];
  end

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // The 48-bit sum is split at bit 32 with the carry registered between the
  // halves, so each stage holds one 32-bit add. Reads add the pending carry.
  low_t  [NUM_ACC-1:0] low_q;
  high_t [NUM_ACC-1:0] high_q;
  logic  [NUM_ACC-1:0] carry_q;
  high_t [NUM_ACC-1:0] high_now;
  high_t [NUM_ACC-1:0] snapshot_q;

  for (genvar k = 0; k < NUM_ACC; k++) begin : g_acc
    logic [LOW_W:0] low_sum;
    logic           take_snapshot;

    assign low_sum       = {1'b0, low_q[k]} + (LOW_W + 1)'(add_value[k]);
    assign high_now[k]   = high_q[k] + HIGH_W'(carry_q[k]);
    assign take_snapshot = read_start && !read_high && (read_acc == ACC_IDX_W'(k));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        low_q[k] <= '0;
      end else if (clear) begin
        low_q[k] <= '0;
      end else if (add_valid[k]) begin
        low_q[k] <= low_sum[LOW_W-1:0];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        carry_q[k] <= 1'b0;
      end else if (clear) begin
        carry_q[k] <= 1'b0;
      end else if (add_valid[k] || carry_q[k]) begin
        carry_q[k] <= add_valid[k] && low_sum[LOW_W];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        high_q[k] <= '0;
      end else if (clear) begin
        high_q[k] <= '0;
      end else if (carry_q[k]) begin
        high_q[k] <= high_now[k];
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        snapshot_q[k] <= '0;
      end else if (clear) begin
        snapshot_q[k] <= '0;
      end else if (take_snapshot) begin
        snapshot_q[k] <= high_now[k];
      end
    end
  end

  // ==========================================================================
  // Read
  // ==========================================================================
  always_comb begin
    read_data = '0;
    for (int k = 0; k < NUM_ACC; k++) begin
      if (read_acc == ACC_IDX_W'(k)) begin
        read_data = read_high ? APB_DATA_W'(snapshot_q[k]) : APB_DATA_W'(low_q[k]);
      end
    end
  end

endmodule
