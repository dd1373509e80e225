// ============================================================================
// lyr_log_residency.sv : cluster residency counters in RAM
// ============================================================================

module lyr_log_residency
  import lyr_pkg::*;
(
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  logic                                   us_tick,
    input  logic                                   clear,
    input  fcode_t    [          NUM_CLUSTERS-1:0] fcode_ack,
    input  vf_table_t                              vf,
    input  logic                                   read_start,
    input  logic      [CLUSTER_IDX_W+VF_IDX_W-1:0] read_word,
    output logic                                   read_valid,
    output logic      [            APB_DATA_W-1:0] read_data
);

  // verilog_format: off
  localparam int unsigned WORDS     = NUM_CLUSTERS * VF_ENTRIES;
  localparam int unsigned WORD_W    = CLUSTER_IDX_W + VF_IDX_W;
  localparam int unsigned RES_W     = 32;
  localparam int unsigned NUM_PAIRS = NUM_CLUSTERS / 2;
  localparam int unsigned PAIR_W    = $clog2(NUM_PAIRS);
  // verilog_format: on

  typedef logic [VF_IDX_W-1:0] entry_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [RES_W-1:0] res_count_t;

  // Five slots per cluster pair; the last one is left to APB reads
  typedef enum logic [2:0] {
    PH_READ_EVEN  = 3'd0,
    PH_READ_ODD   = 3'd1,
    PH_WRITE_EVEN = 3'd2,
    PH_WRITE_ODD  = 3'd3,
    PH_FREE       = 3'd4
  } phase_e;

  // ==========================================================================
  // Entry lookup at the tick
  // ==========================================================================
  logic   [  VF_ENTRIES-1:0][FCODE_W-1:0] table_fcode;
  entry_t [NUM_CLUSTERS-1:0]              entry_d;
  entry_t [NUM_CLUSTERS-1:0]              entry_q;

  for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_key
    assign table_fcode[i] = vf[i].fcode;
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_lookup
    lyr_log_lookup u_lookup (
        .key  (table_fcode),
        .bound(fcode_ack[c]),
        .entry(entry_d[c])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else if (us_tick) begin
      entry_q <= entry_d;
    end
  end

  // ==========================================================================
  // Update window
  // ==========================================================================
  logic                window_q;
  logic   [PAIR_W-1:0] pair_q;
  phase_e              phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q <= 1'b0;
      pair_q   <= '0;
      phase_q  <= PH_READ_EVEN;
    end else if (us_tick) begin
      window_q <= 1'b1;
      pair_q   <= '0;
      phase_q  <= PH_READ_EVEN;
    end else if (window_q) begin
      if (phase_q == PH_FREE) begin
        phase_q <= PH_READ_EVEN;
        pair_q  <= pair_q + PAIR_W'(1);
        if (pair_q == PAIR_W'(NUM_PAIRS - 1)) begin
          window_q <= 1'b0;
        end
      end else begin
        phase_q <= phase_e'(phase_q + 3'd1);
      end
    end
  end

  // A clear from the tick cycle on cancels the rest of that tick's writes
  logic lost_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lost_q <= 1'b0;
    end else if (clear) begin
      lost_q <= 1'b1;
    end else if (us_tick) begin
      lost_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Slot decode
  // --------------------------------------------------------------------------
  logic                      rmw_slot;
  logic                      rmw_read;
  logic                      rmw_write;
  logic  [CLUSTER_IDX_W-1:0] rmw_cluster;
  word_t                     rmw_word;

  assign rmw_slot = window_q && (phase_q != PH_FREE);
  assign rmw_read = window_q && (phase_q inside {PH_READ_EVEN, PH_READ_ODD});
  assign rmw_write   = window_q && (phase_q inside {PH_WRITE_EVEN, PH_WRITE_ODD}) && !clear &&
                       !lost_q;
  assign rmw_cluster = {pair_q, phase_q[0]};
  assign rmw_word = {rmw_cluster, entry_q[rmw_cluster]};

  // ==========================================================================
  // Counter RAM
  // ==========================================================================
  logic       ram_en;
  logic       ram_we;
  word_t      ram_addr;
  res_count_t ram_wdata;
  res_count_t ram_rdata;
  logic       read_issue;

  assign ram_en   = rmw_read || rmw_write || read_issue;
  assign ram_we   = rmw_write;
  assign ram_addr = rmw_slot ? rmw_word : read_word;

  lyr_ram_1rw #(
      .DEPTH(WORDS),
      .WIDTH(RES_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Words not written since reset or a clear read as 0, because the RAM
  // itself is never cleared
  logic [WORDS-1:0] written_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= '0;
    end else if (clear) begin
      written_q <= '0;
    end else if (rmw_write) begin
      written_q[rmw_word] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Increment
  // --------------------------------------------------------------------------
  // The written flag is taken in the read slot. Only a clear can change it
  // before the write slot, and a clear cancels that write.
  logic       capture_q;
  logic       capture_written_q;
  res_count_t old_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      capture_q         <= 1'b0;
      capture_written_q <= 1'b0;
    end else begin
      capture_q <= rmw_read;
      if (rmw_read) begin
        capture_written_q <= written_q[rmw_word];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      old_q <= '0;
    end else if (capture_q) begin
      old_q <= capture_written_q ? ram_rdata : '0;
    end
  end

  assign ram_wdata = old_q + res_count_t'(1);

  // ==========================================================================
  // APB reads in free slots
  // ==========================================================================
  logic read_pending;
  logic read_wait_q;
  logic read_valid_q;
  logic read_written_q;

  assign read_pending = read_start || read_wait_q;
  assign read_issue   = read_pending && !rmw_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_wait_q    <= 1'b0;
      read_valid_q   <= 1'b0;
      read_written_q <= 1'b0;
    end else begin
      read_wait_q  <= read_pending && !read_issue;
      read_valid_q <= read_issue;
      if (read_issue) begin
        read_written_q <= written_q[read_word];
      end
    end
  end

  assign read_valid = read_valid_q;
  assign read_data  = read_written_q ? APB_DATA_W'(ram_rdata) : '0;

endmodule
