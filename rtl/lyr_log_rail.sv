// ============================================================================
// lyr_log_rail.sv : rail residency counters in flops
// ============================================================================

module lyr_log_rail
  import lyr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              us_tick,
    input  logic                              clear,
    input  vcode_t    [        NUM_RAILS-1:0] vcode_ack,
    input  vcode_t    [        NUM_RAILS-1:0] ll_guard,
    input  vf_table_t [        NUM_RAILS-1:0] vf,
    input  logic      [$clog2(NUM_RAILS)-1:0] read_rail,
    input  logic      [         VF_IDX_W-1:0] read_entry,
    output logic      [       APB_DATA_W-1:0] read_data
);

  localparam int unsigned RES_W = 32;

  typedef logic [VF_IDX_W-1:0] entry_t;
  typedef logic [RES_W-1:0] res_count_t;

  // ==========================================================================
  // Entry lookup at the tick
  // ==========================================================================
  // VCODE + LL_GUARD >= ack is tested as VCODE >= ack - LL_GUARD, with the
  // difference held at 0, so that no sum can wrap. The entry is held one-hot,
  // so that no select bit fans out to a 32-way mux of whole counters.
  vcode_t [NUM_RAILS-1:0]                              bound;
  logic   [NUM_RAILS-1:0][VF_ENTRIES-1:0][VCODE_W-1:0] table_vcode;
  entry_t [NUM_RAILS-1:0]                              entry_d;
  logic   [NUM_RAILS-1:0][VF_ENTRIES-1:0]              entry_hot_q;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    assign bound[r] = (vcode_ack[r] > ll_guard[r]) ? (vcode_ack[r] - ll_guard[r]) : '0;

    for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_key
      assign table_vcode[r][i] = vf[r][i].vcode;
    end

    lyr_log_lookup u_lookup (
        .key  (table_vcode[r]),
        .bound(bound[r]),
        .entry(entry_d[r])
    );
  end

  logic step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_hot_q <= '0;
      step_q      <= 1'b0;
    end else begin
      step_q <= us_tick;
      if (us_tick) begin
        for (int r = 0; r < NUM_RAILS; r++) begin
          for (int i = 0; i < VF_ENTRIES; i++) begin
            entry_hot_q[r][i] <= (entry_d[r] == entry_t'(i));
          end
        end
      end
    end
  end

  // A clear in the tick cycle cancels that tick's increment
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

  // ==========================================================================
  // Counters
  // ==========================================================================
  logic                                       bump;
  res_count_t [NUM_RAILS-1:0]                 count_now;
  res_count_t [NUM_RAILS-1:0]                 count_next;
  res_count_t [NUM_RAILS-1:0][VF_ENTRIES-1:0] count_q;

  assign bump = step_q && !clear && !lost_q;

  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      count_now[r] = '0;
      for (int i = 0; i < VF_ENTRIES; i++) begin
        count_now[r] |= count_q[r][i] & {RES_W{entry_hot_q[r][i]}};
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_count
    assign count_next[r] = count_now[r] + res_count_t'(1);

    for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_entry
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          count_q[r][i] <= '0;
        end else if (clear) begin
          count_q[r][i] <= '0;
        end else if (bump && entry_hot_q[r][i]) begin
          count_q[r][i] <= count_next[r];
        end
      end
    end
  end

  // ==========================================================================
  // Read
  // ==========================================================================
  assign read_data = APB_DATA_W'(count_q[read_rail][read_entry]);

endmodule
