// ============================================================================
// lyr_proxy_capture.sv : activity capture banks and batch take
// ============================================================================

module lyr_proxy_capture
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]                         act_valid,
    input logic [NUM_CLUSTERS-1:0][NUM_ACT-1:0][ACT_W-1:0] act_count,

    // Take of one cluster's batch by the round
    input  logic                                  take,
    input  logic [CLUSTER_IDX_W-1:0]              take_cluster,
    output logic                                  taken,
    output logic [      NUM_ACT-1:0][ACT_W-1:0]   batch,

    // Batches replaced before their take, this cycle
    output logic [NUM_CLUSTERS-1:0] overrun
);

  localparam int unsigned BANK_W = NUM_ACT * ACT_W;

  // ==========================================================================
  // Capture banks
  // ==========================================================================
  logic [NUM_CLUSTERS-1:0][BANK_W-1:0] bank_q;
  logic [NUM_CLUSTERS-1:0]             en_bank;

  assign en_bank = act_valid;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bank_q[c] <= '0;
      end else if (en_bank[c]) begin
        bank_q[c] <= act_count[c];
      end
    end
  end : g_bank

  // ==========================================================================
  // Pending flags
  // ==========================================================================
  logic [NUM_CLUSTERS-1:0] pending_q;
  logic [NUM_CLUSTERS-1:0] take_mask;
  logic                    en_pending;

  always_comb begin
    take_mask = '0;
    if (take) begin
      take_mask[take_cluster] = 1'b1;
    end
  end

  // A capture in the take cycle of its own cluster is the next round's batch
  assign overrun    = act_valid & pending_q & ~take_mask;
  assign en_pending = (act_valid != '0) || take;
  assign taken      = take && pending_q[take_cluster];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (en_pending) begin
      pending_q <= act_valid | (pending_q & ~take_mask);
    end
  end

  // ==========================================================================
  // Batch register
  // ==========================================================================
  // The batch is copied out at its take, so that a capture during its sixteen
  // products cannot change them
  logic [BANK_W-1:0] batch_q;
  logic              en_batch;

  assign en_batch = taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      batch_q <= '0;
    end else if (en_batch) begin
      batch_q <= bank_q[take_cluster];
    end
  end

  assign batch = batch_q;

endmodule
