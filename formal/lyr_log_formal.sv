// ============================================================================
// lyr_log_formal.sv : event collector and FIFO proof harness
// ============================================================================

module lyr_log_formal
  import lyr_pkg::*;
#(
    parameter int unsigned DEPTH = 128,
    parameter int unsigned SRC_W = $clog2(NUM_EVENT_SRC)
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
    input logic       [        SRC_W-1:0] track_source,
    input logic                           free_valid,
    input logic       [      EVENT_W-1:0] free_entry
);

  localparam int unsigned LEVEL_W  = $clog2(DEPTH) + 1;
  localparam logic [1:0]  SEL_LOW  = 2'd0;
  localparam logic [1:0]  SEL_HIGH = 2'd1;

  typedef logic [LEVEL_W-1:0] level_t;

  // ==========================================================================
  // Reset in the first cycle, and at any later cycle with FREE_RESET
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

`ifdef FREE_RESET
  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end
`else
  always_comb begin
    assume (rst_n == started_q);
  end
`endif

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

  // Sources with a ready, as the log connects them
  localparam logic [NUM_EVENT_SRC-1:0] READY_SOURCES =
      NUM_EVENT_SRC'((1 << EVS_REGS) | (1 << EVS_THERM) | (1 << EVS_DROOP) | (1 << EVS_DVFS));
  localparam int unsigned QUEUE_DEPTH = 4;

  logic [NUM_EVENT_SRC-1:0] ready;

  lyr_log_collect #(
      .DEPTH        (QUEUE_DEPTH),
      .READY_SOURCES(READY_SOURCES)
  ) u_collect (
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
      .ready      (ready),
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
  // Reference queues
  // ==========================================================================
  // Each source's queue is modelled by its level alone, from the events taken
  // and the FIFO writes of that source. An event taken while its queue holds
  // four events and is not written in that cycle is dropped.
  typedef logic [2:0] queue_level_t;

  logic         [NUM_EVENT_SRC-1:0] taken;
  logic         [NUM_EVENT_SRC-1:0] arrive;
  logic         [NUM_EVENT_SRC-1:0] written;
  logic         [NUM_EVENT_SRC-1:0] drop;
  logic         [NUM_EVENT_SRC-1:0] store;
  queue_level_t [NUM_EVENT_SRC-1:0] queue_q;
  logic         [    SRC_W-1:0]     source;
  logic                             full_q;
  logic                             after_reset_q;

  assign source = SRC_W'(write_entry[31:28]);

  always_comb begin
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      taken[s]   = events[s].valid && (ready[s] || !READY_SOURCES[s]);
      arrive[s]  = taken[s] && mask[s] && !clear;
      written[s] = fifo_write && (source == SRC_W'(s));
      drop[s]    = arrive[s] && (queue_q[s] == queue_level_t'(QUEUE_DEPTH)) && !written[s];
      store[s]   = arrive[s] && !drop[s];
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      if (!rst_n || clear) begin
        queue_q[s] <= '0;
      end else begin
        queue_q[s] <= queue_q[s] + queue_level_t'(store[s]) - queue_level_t'(written[s]);
      end
    end
    full_q        <= rst_n && (count_q == level_t'(DEPTH));
    after_reset_q <= !rst_n;
  end

  // Expected drop count, saturating as LOG_DROP does
  logic [  SRC_W:0] drop_number;
  logic [COUNT_W:0] drop_sum;
  count_t           drop_expect_q;

  always_comb begin
    drop_number = '0;
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      drop_number = drop_number + (SRC_W + 1)'(drop[s]);
    end
  end

  assign drop_sum = {1'b0, drop_expect_q} + (COUNT_W + 1)'(drop_number);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_expect_q <= '0;
    end else if (drop != '0) begin
      drop_expect_q <= drop_sum[COUNT_W] ? '1 : drop_sum[COUNT_W-1:0];
    end
  end

  // ==========================================================================
  // Tracked event
  // ==========================================================================
  // One stored event of the tracked source, picked freely, is followed until
  // its FIFO write. The writes of that source before it are counted down
  // from the events that were ahead of it in the queue.
  logic                      event_tracking_q;
  logic [     EVENT_W-1:0]   event_expect_q;
  queue_level_t              event_ahead_q;
  logic [     EVENT_W-1:0]   event_stored;

  always_comb begin
    event_stored = {timestamp, 4'(track_source), events[track_source].code,
                    events[track_source].index, events[track_source].data};
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      event_tracking_q <= 1'b0;
      event_ahead_q    <= '0;
    end else if (!event_tracking_q) begin
      if (store[track_source] && track_pick) begin
        event_tracking_q <= 1'b1;
        event_expect_q   <= event_stored;
        event_ahead_q    <= queue_q[track_source] - queue_level_t'(written[track_source]);
      end
    end else if (written[track_source]) begin
      if (event_ahead_q == '0) begin
        event_tracking_q <= 1'b0;
      end else begin
        event_ahead_q <= event_ahead_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Waiting queues
  // ==========================================================================
  // Writes of other sources while a queue holds an event
  logic [NUM_EVENT_SRC-1:0][3:0] others_q;

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      if (!rst_n || clear || (queue_q[s] == '0) || written[s]) begin
        others_q[s] <= '0;
      end else if (fifo_write) begin
        others_q[s] <= others_q[s] + 1'b1;
      end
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

`ifdef CHECK_QUEUE_ORDER
  logic [SRC_W-1:0] track_source_q;

  always_ff @(posedge clk) begin
    track_source_q <= track_source;
  end

  always_comb begin
    if (started_q) begin
      assume (track_source == track_source_q);
    end
  end

  p_queue_order :
  assert property (@(posedge clk)
      !rst_n || !(event_tracking_q && written[track_source] && (event_ahead_q == '0)) ||
      (write_entry == event_expect_q));

  // Induction helpers: the reference levels are the design's, the tracked
  // event sits in its queue behind the entries ahead of it, and each write
  // reads the head of its queue
  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_queue
    h_level :
    assert property (@(posedge clk) !rst_n || (4'(queue_q[s]) == 4'(u_collect.level_q[s])));

    h_pointers :
    assert property (@(posedge clk)
        !rst_n || (2'(u_collect.tail_q[s] - u_collect.head_q[s]) == queue_q[s][1:0]));

    h_level_bound :
    assert property (@(posedge clk) !rst_n || (queue_q[s] <= queue_level_t'(QUEUE_DEPTH)));
  end

  logic [1:0] tracked_slot;

  assign tracked_slot = u_collect.head_q[track_source] + 2'(event_ahead_q);

  h_tracked_inside :
  assert property (@(posedge clk)
      !rst_n || !event_tracking_q || (event_ahead_q < queue_q[track_source]));

  h_tracked_held :
  assert property (@(posedge clk)
      !rst_n || !event_tracking_q ||
      ({u_collect.slot_q[track_source][tracked_slot].timestamp, 4'(track_source),
        u_collect.slot_q[track_source][tracked_slot].code,
        u_collect.slot_q[track_source][tracked_slot].index,
        u_collect.slot_q[track_source][tracked_slot].data} == event_expect_q));

  h_count :
  assert property (@(posedge clk) !rst_n || (count_q == u_fifo.level_q));
`endif

`ifdef CHECK_DROP_RULE
  p_drop_count :
  assert property (@(posedge clk) !rst_n || (drop_count == drop_expect_q));

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_drop
    if (READY_SOURCES[s]) begin : g_ready
      // Low in every reset cycle, including the first, where the ready
      // register still holds its value from before
      p_ready_rule :
      assert property (@(posedge clk)
          (!rst_n || after_reset_q) ? !ready[s] :
          (ready[s] == ((queue_q[s] != queue_level_t'(QUEUE_DEPTH)) || full_q)));

      p_ready_no_drop :
      assert property (@(posedge clk) !rst_n || !drop[s] || full_q);
    end

    h_level :
    assert property (@(posedge clk) !rst_n || (4'(queue_q[s]) == 4'(u_collect.level_q[s])));
  end

  h_count :
  assert property (@(posedge clk) !rst_n || (count_q == u_fifo.level_q));
`endif

`ifdef CHECK_NO_STARVE
  // A write is made whenever a queue holds an event and the FIFO can take it
  p_work_conserving :
  assert property (@(posedge clk)
      !rst_n || (queue_q == '0) || (count_q == level_t'(DEPTH)) || clear ||
      (pop_due_q && (count_q != level_t'(1))) || fifo_write);

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_wait
    p_no_starve :
    assert property (@(posedge clk) !rst_n || (others_q[s] <= 4'd7));

    // Induction helper: every write of another source moves the round robin
    // pointer closer to this queue
    h_closer :
    assert property (@(posedge clk)
        !rst_n || (queue_q[s] == '0) ||
        ((others_q[s] + 4'(SRC_W'(SRC_W'(s) - u_collect.last_q - 1'b1))) <= 4'd7));

    h_level :
    assert property (@(posedge clk) !rst_n || (4'(queue_q[s]) == 4'(u_collect.level_q[s])));
  end

  h_count :
  assert property (@(posedge clk) !rst_n || (count_q == u_fifo.level_q));
`endif

`ifdef CHECK_SERVICE_BOUND
  // --------------------------------------------------------------------------
  // Service time
  // --------------------------------------------------------------------------
  // A queue waits in a cycle in which it holds an event, the FIFO holds fewer
  // than 128 entries, no clear acts and the queue is not written. Each such
  // cycle carries a write of another queue or a head refill, counted apart.
  localparam int unsigned SERVICE_BOUND = 12;

  logic [NUM_EVENT_SRC-1:0]      waiting;
  logic [NUM_EVENT_SRC-1:0][3:0] wait_q;
  logic [NUM_EVENT_SRC-1:0][3:0] wait_others_q;
  logic [NUM_EVENT_SRC-1:0][2:0] wait_refills_q;
  logic [              1:0]      pop_gap_q;

  always_comb begin
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      waiting[s] = (queue_q[s] != '0) && !written[s] && !clear && (count_q != level_t'(DEPTH));
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      if (!rst_n || !waiting[s]) begin
        wait_q[s]         <= '0;
        wait_others_q[s]  <= '0;
        wait_refills_q[s] <= '0;
      end else begin
        wait_q[s]         <= wait_q[s] + 1'b1;
        wait_others_q[s]  <= wait_others_q[s] + 4'(fifo_write);
        wait_refills_q[s] <= wait_refills_q[s] + 3'(!fifo_write);
      end
    end
  end

  // Cycles since the last pop, saturating at 2
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_gap_q <= 2'd2;
    end else if (pop_due_q) begin
      pop_gap_q <= 2'd0;
    end else if (pop_gap_q != 2'd2) begin
      pop_gap_q <= pop_gap_q + 1'b1;
    end
  end

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_service
    p_service_bound :
    assert property (@(posedge clk) !rst_n || (wait_q[s] <= 4'(SERVICE_BOUND - 1)));

    // Induction helpers: the waiting cycles split into other writes, at most
    // seven, and refills, which are three cycles apart
    h_split :
    assert property (@(posedge clk)
        !rst_n || (wait_q[s] == wait_others_q[s] + 4'(wait_refills_q[s])));

    h_others :
    assert property (@(posedge clk) !rst_n || (wait_others_q[s] <= others_q[s]));

    h_refills :
    assert property (@(posedge clk)
        !rst_n || ((6'(wait_refills_q[s]) * 6'd3 + 6'(pop_gap_q)) <= (6'(wait_q[s]) + 6'd2)));

    h_no_starve :
    assert property (@(posedge clk) !rst_n || (others_q[s] <= 4'd7));

    h_closer :
    assert property (@(posedge clk)
        !rst_n || (queue_q[s] == '0) ||
        ((others_q[s] + 4'(SRC_W'(SRC_W'(s) - u_collect.last_q - 1'b1))) <= 4'd7));

    h_level :
    assert property (@(posedge clk) !rst_n || (4'(queue_q[s]) == 4'(u_collect.level_q[s])));
  end

  h_work_conserving :
  assert property (@(posedge clk)
      !rst_n || (queue_q == '0) || (count_q == level_t'(DEPTH)) || clear ||
      (pop_due_q && (count_q != level_t'(1))) || fifo_write);

  h_pop_read :
  assert property (@(posedge clk) !rst_n || !pop_due_q || read_history_q[0]);

  h_gap_first :
  assert property (@(posedge clk) !rst_n || (pop_gap_q != 2'd0) || read_history_q[1]);

  h_gap_second :
  assert property (@(posedge clk) !rst_n || (pop_gap_q == 2'd2) || !read_history_q[0]);

  h_count :
  assert property (@(posedge clk) !rst_n || (count_q == u_fifo.level_q));
`endif

endmodule
