// ============================================================================
// lyr_log_collect.sv : per-source event queues and drop count
// ============================================================================

module lyr_log_collect
  import lyr_pkg::*;
#(
    parameter int unsigned                     DEPTH         = 4,
    parameter logic        [NUM_EVENT_SRC-1:0] READY_SOURCES = 8'b1110_0000
) (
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
    output logic       [NUM_EVENT_SRC-1:0] ready,
    output count_t                         drop_count,
    output logic                           overflow
);

  // verilog_format: off
  localparam int unsigned SRC_W   = $clog2(NUM_EVENT_SRC);
  localparam int unsigned PTR_W   = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LEVEL_W-1:0] level_t;

  typedef struct packed {
    timestamp_t  timestamp;
    logic [7:0]  code;
    logic [3:0]  index;
    logic [15:0] data;
  } slot_t;

  // ==========================================================================
  // Queue state
  // ==========================================================================
  slot_t  [NUM_EVENT_SRC-1:0][DEPTH-1:0] slot_q;
  ptr_t   [NUM_EVENT_SRC-1:0]            head_q;
  ptr_t   [NUM_EVENT_SRC-1:0]            tail_q;
  level_t [NUM_EVENT_SRC-1:0]            level_q;
  logic   [NUM_EVENT_SRC-1:0]            pending_q;
  logic   [NUM_EVENT_SRC-1:0]            queue_full;

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_state
    assign pending_q[s]  = (level_q[s] != '0);
    assign queue_full[s] = (level_q[s] == LEVEL_W'(DEPTH));
  end

  // ==========================================================================
  // Selection
  // ==========================================================================
  // Round robin from the source after the last one written. The requests
  // above the last source are tried first, then all of them, so the lowest
  // bit of the first non-empty set wins.
  logic [        SRC_W-1:0] last_q;
  logic [NUM_EVENT_SRC-1:0] after_last;
  logic [NUM_EVENT_SRC-1:0] upper;
  logic [NUM_EVENT_SRC-1:0] candidates;
  logic [NUM_EVENT_SRC-1:0] pick;
  logic [        SRC_W-1:0] select;
  logic [NUM_EVENT_SRC-1:0] written;
  logic                     write;

  assign after_last = ~((NUM_EVENT_SRC'(2) << last_q) - NUM_EVENT_SRC'(1));
  assign upper      = pending_q & after_last;
  assign candidates = (upper != '0) ? upper : pending_q;
  assign pick       = candidates & (~candidates + NUM_EVENT_SRC'(1));

  always_comb begin
    select = '0;
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      select |= pick[s] ? SRC_W'(s) : '0;
    end
  end

  assign write_valid = (pending_q != '0);
  assign write       = write_valid && write_grant;
  assign written     = write ? pick : '0;

  slot_t head_slot;

  assign head_slot   = slot_q[select][head_q[select]];
  assign write_entry = {head_slot.timestamp, 4'(select), head_slot.code, head_slot.index, head_slot.data};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_q <= SRC_W'(NUM_EVENT_SRC - 1);
    end else if (clear) begin
      last_q <= SRC_W'(NUM_EVENT_SRC - 1);
    end else if (write) begin
      last_q <= select;
    end
  end

  // ==========================================================================
  // Arrival
  // ==========================================================================
  logic [NUM_EVENT_SRC-1:0] ready_q;
  logic [NUM_EVENT_SRC-1:0] taken;
  logic [NUM_EVENT_SRC-1:0] arrive;
  logic [NUM_EVENT_SRC-1:0] drop;
  logic [NUM_EVENT_SRC-1:0] store;

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_src
    level_t level_next;

    assign taken[s]  = events[s].valid && (ready_q[s] || !READY_SOURCES[s]);
    assign arrive[s] = taken[s] && mask[s] && !clear;
    assign drop[s]   = arrive[s] && queue_full[s] && !written[s];
    assign store[s]  = arrive[s] && !drop[s];

    assign level_next = level_q[s] + LEVEL_W'(store[s]) - LEVEL_W'(written[s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        head_q[s]  <= '0;
        tail_q[s]  <= '0;
        level_q[s] <= '0;
        ready_q[s] <= 1'b0;
      end else if (clear) begin
        head_q[s]  <= '0;
        tail_q[s]  <= '0;
        level_q[s] <= '0;
        ready_q[s] <= 1'b1;
      end else begin
        head_q[s]  <= head_q[s] + PTR_W'(written[s]);
        tail_q[s]  <= tail_q[s] + PTR_W'(store[s]);
        level_q[s] <= level_next;
        ready_q[s] <= (level_next != LEVEL_W'(DEPTH)) || full;
      end
    end

    // Entries are read only below the level, so they need no reset
    always_ff @(posedge clk) begin
      if (store[s]) begin
        slot_q[s][tail_q[s]] <= '{
            timestamp: timestamp,
            code: events[s].code,
            index: events[s].index,
            data: events[s].data
        };
      end
    end
  end

  // The queue state clears only at the first reset edge, so the ready is
  // gated by rst_n as well to be low in the first cycle of a reset. pready
  // of the register file is gated the same way.
  assign ready = rst_n ? ready_q : '0;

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
    end else if (drop != '0) begin
      drop_count_q <= drop_sum[COUNT_W] ? '1 : drop_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_q <= 1'b0;
    end else begin
      overflow_q <= (drop != '0);
    end
  end

  assign drop_count = drop_count_q;
  assign overflow   = overflow_q;

endmodule
