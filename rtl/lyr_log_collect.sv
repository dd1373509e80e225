// ============================================================================
// lyr_log_collect.sv : per-source event slots and drop count
// ============================================================================

module lyr_log_collect
  import lyr_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  event_t     [NUM_EVENT_SRC-1:0] events,
    input  logic       [NUM_EVENT_SRC-1:0] mask,
    input  timestamp_t                     timestamp,
    input  logic                           clear,
    input  logic                           full,
    input  logic                           write_grant,
    output logic                           write_valid,
    output logic       [      EVENT_W-1:0] write_entry,
    output count_t                         drop_count,
    output logic                           overflow
);

  localparam int unsigned SRC_W = $clog2(NUM_EVENT_SRC);

  typedef struct packed {
    timestamp_t  timestamp;
    logic [7:0]  code;
    logic [3:0]  index;
    logic [15:0] data;
  } slot_t;

  // ==========================================================================
  // Selection
  // ==========================================================================
  logic  [NUM_EVENT_SRC-1:0] pending_q;
  slot_t [NUM_EVENT_SRC-1:0] slot_q;
  logic  [        SRC_W-1:0] select;
  logic  [NUM_EVENT_SRC-1:0] written;

  // Lowest source number first
  always_comb begin
    select = '0;
    for (int s = NUM_EVENT_SRC - 1; s >= 0; s--) begin
      if (pending_q[s]) begin
        select = SRC_W'(s);
      end
    end
  end

  assign write_valid = |pending_q;

  always_comb begin
    written = '0;
    written[select] = write_valid && write_grant;
  end

  assign write_entry = {
    slot_q[select].timestamp,
    4'(select),
    slot_q[select].code,
    slot_q[select].index,
    slot_q[select].data
  };

  // ==========================================================================
  // Arrival
  // ==========================================================================
  logic [NUM_EVENT_SRC-1:0] arrive;
  logic [NUM_EVENT_SRC-1:0] drop;
  logic [NUM_EVENT_SRC-1:0] store;

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_src
    assign arrive[s] = events[s].valid && mask[s] && !clear;
    assign drop[s]   = arrive[s] && (full || (pending_q[s] && !written[s]));
    assign store[s]  = arrive[s] && !drop[s];

    always_ff @(posedge clk) begin
      if (store[s]) begin
        slot_q[s] <= '{
            timestamp: timestamp,
            code: events[s].code,
            index: events[s].index,
            data: events[s].data
        };
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (clear) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~written) | store;
    end
  end

  // ==========================================================================
  // Drops
  // ==========================================================================
  logic   [  SRC_W:0] drop_number;
  logic   [COUNT_W:0] drop_sum;
  count_t             drop_count_q;
  logic               overflow_q;

  always_comb begin
    drop_number = '0;
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      drop_number = drop_number + (SRC_W + 1)'(drop[s]);
    end
  end

  assign drop_sum = {1'b0, drop_count_q} + (COUNT_W + 1)'(drop_number);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count_q <= '0;
    end else if (|drop) begin
      drop_count_q <= drop_sum[COUNT_W] ? '1 : drop_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= |drop;
    end
  end

  assign drop_count = drop_count_q;
  assign overflow   = overflow_q;

endmodule
