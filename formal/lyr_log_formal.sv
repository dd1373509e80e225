// ============================================================================
// lyr_log_formal.sv : event collector and FIFO proof harness
// ============================================================================

module lyr_log_formal
  import lyr_pkg::*;
#(
    parameter int unsigned DEPTH = 128
) (
    input logic clk,
    input logic rst_n,

    input event_t     [NUM_EVENT_SRC-1:0] events,
    input logic       [NUM_EVENT_SRC-1:0] mask,
    input timestamp_t                     timestamp,
    input logic                           clear,
    input logic                           read_start,
    input logic       [              1:0] read_sel,
    input logic                           track_pick,
    input logic                           free_valid,
    input logic       [      EVENT_W-1:0] free_entry
);

  localparam int unsigned LEVEL_W  = $clog2(DEPTH) + 1;
  localparam logic [1:0]  SEL_LOW  = 2'd0;
  localparam logic [1:0]  SEL_HIGH = 2'd1;

  typedef logic [LEVEL_W-1:0] level_t;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Read spacing
  // ==========================================================================
  // A head read is an APB transfer with one wait state, so the request
  // cycles of two reads are at least three cycles apart.
  logic [1:0] read_history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_history_q <= '0;
    end else begin
      read_history_q <= {read_history_q[0], read_start};
    end
  end

  always_comb begin
    assume (!(read_start && (read_history_q != '0)));
  end

  // ==========================================================================
  // Units under proof
  // ==========================================================================
  logic                  full;
  logic                  write_grant;
  logic                  write_valid;
  logic [   EVENT_W-1:0] write_entry;
  count_t                drop_count;
  logic                  overflow;
  logic [APB_DATA_W-1:0] read_data;

  lyr_log_collect u_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (events),
      .mask       (mask),
      .timestamp  (timestamp),
      .clear      (clear),
      .full       (full),
      .write_grant(write_grant),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .drop_count (drop_count),
      .overflow   (overflow)
  );

  // The FIFO proofs that need no collector take their writes from free
  // inputs, which keeps the slot payloads out of the state space.
  logic               fifo_valid;
  logic [EVENT_W-1:0] fifo_entry;

`ifdef FREE_WRITES
  assign fifo_valid = free_valid;
  assign fifo_entry = free_entry;
`else
  assign fifo_valid = write_valid;
  assign fifo_entry = write_entry;
`endif

  lyr_log_fifo #(
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear),
      .write_valid(fifo_valid),
      .write_entry(fifo_entry),
      .write_grant(write_grant),
      .full       (full),
      .read_start (read_start),
      .read_sel   (read_sel),
      .read_data  (read_data)
  );

  // ==========================================================================
  // Reference entry count
  // ==========================================================================
  // Counted from the FIFO writes and the head reads alone. A read of the high
  // word pops in the next cycle when the count was not 0.
  logic   fifo_write;
  logic   pop_due_q;
  level_t count_q;

  assign fifo_write = fifo_valid && write_grant;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      count_q   <= '0;
      pop_due_q <= 1'b0;
    end else begin
      count_q   <= count_q + level_t'(fifo_write) - level_t'(pop_due_q);
      pop_due_q <= read_start && (read_sel == SEL_HIGH) && (count_q != '0);
    end
  end

  // ==========================================================================
  // Tracked entry
  // ==========================================================================
  // One write, picked freely, is followed to the head. Entries ahead of it
  // leave one per pop, and the head must then read back exactly that entry.
  logic               tracking_q;
  logic [EVENT_W-1:0] tracked_q;
  level_t             ahead_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else if (!tracking_q) begin
      if (fifo_write && track_pick) begin
        tracking_q <= 1'b1;
        tracked_q  <= fifo_entry;
        ahead_q    <= count_q - level_t'(pop_due_q);
      end
    end else if (pop_due_q) begin
      if (ahead_q == '0) begin
        tracking_q <= 1'b0;
      end else begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  logic at_head;

  assign at_head = tracking_q && (ahead_q == '0) && read_start;

  // ==========================================================================
  // Reference slots
  // ==========================================================================
  // Source s waits from the cycle after its event is stored until its entry
  // is written. An event is dropped when the FIFO is full or its slot still
  // waits and is not written in that cycle.
  logic [NUM_EVENT_SRC-1:0] waiting_q;
  logic [NUM_EVENT_SRC-1:0] written;
  logic [NUM_EVENT_SRC-1:0] arrive;
  logic [NUM_EVENT_SRC-1:0] store;
  logic [              3:0] lowest;
  logic [              3:0] source;

  assign source = write_entry[31:28];

  always_comb begin
    lowest = '0;
    for (int s = NUM_EVENT_SRC - 1; s >= 0; s--) begin
      if (waiting_q[s]) begin
        lowest = 4'(s);
      end
    end
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      written[s] = fifo_write && (source == 4'(s));
      arrive[s]  = events[s].valid && mask[s] && !clear;
      store[s]   = arrive[s] && (count_q != level_t'(DEPTH)) && (!waiting_q[s] || written[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= (waiting_q & ~written) | store;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef CHECK_COUNT_RANGE
  p_count_range :
  assert property (@(posedge clk) !rst_n || (u_fifo.level_q <= level_t'(DEPTH)));
`endif

`ifdef CHECK_NO_WRITE_FULL
  p_no_write_full :
  assert property (@(posedge clk) !rst_n || !(u_fifo.write && (u_fifo.level_q == level_t'(DEPTH))));
`endif

`ifdef CHECK_NO_POP_EMPTY
  p_no_pop_empty :
  assert property (@(posedge clk) !rst_n || !(u_fifo.pop && (u_fifo.level_q == '0)));
`endif

`ifdef CHECK_NO_LOSS
  p_count_exact :
  assert property (@(posedge clk) !rst_n || (u_fifo.level_q == count_q));

  p_tracked_low :
  assert property (@(posedge clk)
      !rst_n || !(at_head && (read_sel == SEL_LOW)) || (read_data == tracked_q[31:0]));

  p_tracked_high :
  assert property (@(posedge clk)
      !rst_n || !(at_head && (read_sel == SEL_HIGH)) || (read_data == tracked_q[63:32]));

  // Where the tracked entry sits
  h_inside :
  assert property (@(posedge clk) !rst_n || !tracking_q || (ahead_q < count_q));

  h_pointers :
  assert property (@(posedge clk)
      !rst_n || ($clog2(DEPTH))'(count_q) == (u_fifo.write_ptr_q - u_fifo.read_ptr_q));

  h_in_head :
  assert property (@(posedge clk)
      !rst_n || !tracking_q || (ahead_q != '0) || u_fifo.refill_q || (u_fifo.head_q == tracked_q));

  h_in_read :
  assert property (@(posedge clk)
      !rst_n || !tracking_q || (ahead_q != '0) || !u_fifo.refill_q ||
      (u_fifo.u_ram.g_flop.rdata_q == tracked_q));

  h_refill_after_pop :
  assert property (@(posedge clk) !rst_n || !u_fifo.refill_q || !pop_due_q);
`endif

`ifdef CHECK_SLOT_ORDER
  p_slot_order :
  assert property (@(posedge clk)
      !rst_n || !fifo_write || ((waiting_q != '0) && (source == lowest)));

  // Induction helpers: the reference slots and count match the design's
  h_slots :
  assert property (@(posedge clk) !rst_n || (waiting_q == u_collect.pending_q));

  h_count :
  assert property (@(posedge clk) !rst_n || (count_q == u_fifo.level_q));
`endif

endmodule
