// ============================================================================
// lyr_log_sva.sv : log bus, update slots and event FIFO checks
// ============================================================================

module lyr_log_sva
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  req,
    input logic [           1:0] page,
    input logic                  ready,
    input logic                  err,
    input logic [APB_DATA_W-1:0] rdata,
    input logic                  clear_events,
    input logic                  us_tick,

    input logic       window,
    input logic [1:0] pair,
    input logic [2:0] phase,
    input logic       rmw_slot,
    input logic       read_issue,
    input logic       ram_we,

    input logic                     fifo_write,
    input logic                     fifo_refill,
    input logic                     fifo_pop,
    input logic [              7:0] level,
    input logic [              6:0] read_ptr,
    input logic [              6:0] write_ptr,
    input logic                     refill_pending,
    input logic                     head_read,
    input logic [      EVENT_W-1:0] write_entry,
    input logic [      EVENT_W-1:0] head,
    input logic [NUM_EVENT_SRC-1:0] pending,
    input logic [NUM_EVENT_SRC-1:0] queue_full,
    input logic [NUM_EVENT_SRC-1:0][2:0] queue_level,
    input logic [NUM_EVENT_SRC-1:0] store,
    input logic [NUM_EVENT_SRC-1:0] drop,
    input logic [NUM_EVENT_SRC-1:0] written,
    input logic [NUM_EVENT_SRC-1:0] source_ready,
    input logic [NUM_EVENT_SRC-1:0] ready_sources,
    input logic [              2:0] last,
    input logic                     full,
    input event_t     [NUM_EVENT_SRC-1:0] source_event,
    input logic       [NUM_EVENT_SRC-1:0] mask,
    input timestamp_t                     timestamp,
    input count_t                         drop_count
);

  // verilog_format: off
  localparam int unsigned DEPTH          = 128;
  localparam int unsigned RESIDENCY_WAIT = 6;
  localparam int unsigned FLOP_WAIT      = 1;
  localparam int unsigned SLOT_WAIT      = 4;
  localparam logic [2:0]  PH_FREE        = 3'd4;
  localparam logic [1:0]  LAST_PAIR      = 2'd3;
  // verilog_format: on

  // ==========================================================================
  // Log bus
  // ==========================================================================
  int unsigned wait_cycles;
  logic        residency_read;

  always_ff @(posedge clk) begin
    if (!rst_n || !req || ready) begin
      wait_cycles <= 0;
    end else begin
      wait_cycles <= wait_cycles + 1;
    end
  end

  assign residency_read = (page == 2'b10);

  a_ready_needs_req :
  assert property (@(posedge clk) disable iff (!rst_n) ready |-> req)
  else $error("log answers with no request");

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ready |=> !ready)
  else $error("log ready held for more than one cycle");

  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) err |-> ready)
  else $error("log error without ready");

  a_err_at_once :
  assert property (@(posedge clk) disable iff (!rst_n) err |-> (wait_cycles == 0))
  else $error("log error after %0d wait states", wait_cycles);

  a_rdata_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ready |-> (rdata == '0))
  else $error("log read data not 0 outside an answer");

  a_residency_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req && residency_read) |-> (wait_cycles <= RESIDENCY_WAIT))
  else $error("residency read waits more than %0d cycles", RESIDENCY_WAIT);

  a_flop_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    (req && !residency_read) |-> (wait_cycles <= FLOP_WAIT))
  else $error("log read waits more than %0d cycle", FLOP_WAIT);

  // ==========================================================================
  // Update slots
  // ==========================================================================
  int unsigned issue_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !req || read_issue) begin
      issue_wait <= 0;
    end else if (residency_read) begin
      issue_wait <= issue_wait + 1;
    end
  end

  a_window_done_by_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    us_tick |-> (!window || ((phase == PH_FREE) && (pair == LAST_PAIR))))
  else $error("us_tick while the residency window is at pair %0d phase %0d", pair, phase);

  a_read_in_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_issue |-> !rmw_slot)
  else $error("residency read issued in an update slot");

  a_write_in_slot :
  assert property (@(posedge clk) disable iff (!rst_n) ram_we |-> (rmw_slot && phase[1]))
  else $error("residency RAM written outside a write slot");

  a_issue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) issue_wait <= SLOT_WAIT)
  else $error("residency read waited %0d cycles for a free slot", issue_wait);

  // ==========================================================================
  // Event FIFO
  // ==========================================================================
  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= 8'(DEPTH))
  else $error("FIFO level %0d above %0d", level, DEPTH);

  a_level_pointers :
  assert property (@(posedge clk) disable iff (!rst_n) level[6:0] == (write_ptr - read_ptr))
  else $error("FIFO level %0d disagrees with pointers %0d and %0d", level, write_ptr, read_ptr);

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_write |-> (level != 8'(DEPTH)))
  else $error("FIFO written while full");

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> (level != '0))
  else $error("FIFO popped while empty");

  a_one_port_use :
  assert property (@(posedge clk) disable iff (!rst_n) !(fifo_write && fifo_refill))
  else $error("FIFO write and head refill in one cycle");

  a_head_ready_for_pop :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !refill_pending)
  else $error("FIFO popped while the head is being refilled");

  a_head_ready_for_read :
  assert property (@(posedge clk) disable iff (!rst_n) head_read |-> !refill_pending)
  else $error("FIFO head read while the head is being refilled");

  // --------------------------------------------------------------------------
  // Order: a shadow of the RAM predicts every popped entry
  // --------------------------------------------------------------------------
  logic [EVENT_W-1:0] shadow[DEPTH];

  always_ff @(posedge clk) begin
    if (fifo_write) begin
      shadow[write_ptr] <= write_entry;
    end
  end

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> (head == shadow[read_ptr]))
  else $error("FIFO popped entry %0d differs from the one written there", read_ptr);

  // --------------------------------------------------------------------------
  // Collector: every stored event is written once, in order per source
  // --------------------------------------------------------------------------
  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned SERVICE_BOUND = 12;

  logic full_before;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_before <= 1'b0;
    end else begin
      full_before <= full;
    end
  end

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_source
    int unsigned stored_total;
    int unsigned written_total;
    int unsigned others_written;

    always_ff @(posedge clk) begin
      if (!rst_n || clear_events) begin
        stored_total  <= 0;
        written_total <= 0;
      end else begin
        stored_total  <= stored_total + 32'(store[s]);
        written_total <= written_total + 32'(written[s]);
      end
    end

    // Writes of other sources since this queue last became the one waiting
    always_ff @(posedge clk) begin
      if (!rst_n || clear_events || !pending[s] || written[s]) begin
        others_written <= 0;
      end else if (fifo_write) begin
        others_written <= others_written + 1;
      end
    end

    a_queue_conserved :
    assert property (@(posedge clk) disable iff (!rst_n)
      (stored_total - written_total) == 32'(queue_level[s]))
    else $error("queue %0d holds %0d events, %0d stored and %0d written", s, queue_level[s],
                stored_total, written_total);

    a_queue_bound :
    assert property (@(posedge clk) disable iff (!rst_n) queue_level[s] <= 3'(QUEUE_DEPTH))
    else $error("queue %0d holds %0d events", s, queue_level[s]);

    a_drop_only_full_queue :
    assert property (@(posedge clk) disable iff (!rst_n) drop[s] |-> (queue_full[s] && !written[s]))
    else $error("source %0d dropped an event with room in its queue", s);

    // A source with a ready loses nothing while the FIFO has room
    a_no_loss_with_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ready_sources[s] && drop[s]) |-> full_before)
    else $error("source %0d dropped an event while the FIFO had room", s);

    a_ready_means_room :
    assert property (@(posedge clk) disable iff (!rst_n)
      (source_ready[s] && queue_full[s]) |-> full_before)
    else $error("ready of source %0d high with a full queue and room in the FIFO", s);

    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pending[s] && fifo_write && !written[s]) |-> (others_written < NUM_EVENT_SRC - 1))
    else $error("queue %0d passed over by %0d writes", s, others_written + 1);

    // Cycles in a row in which this queue holds an event and the FIFO has
    // room, without a write of it
    int unsigned service_wait;

    always_ff @(posedge clk) begin
      if (!rst_n || !pending[s] || written[s] || full || clear_events) begin
        service_wait <= 0;
      end else begin
        service_wait <= service_wait + 1;
      end
    end

    a_service_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
      (pending[s] && !written[s] && !full && !clear_events) |-> (service_wait < SERVICE_BOUND - 1))
    else $error("queue %0d not written for %0d cycles with room in the FIFO", s,
                $sampled(service_wait) + 1);
  end

  a_collector_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pending != '0) && !full && !clear_events && !fifo_refill) |-> fifo_write)
  else $error("collector holds events and the FIFO has room, but nothing is written");

  // --------------------------------------------------------------------------
  // Collector: entries and drops against a reference queue per source
  // --------------------------------------------------------------------------
  // The reference takes an event when its source presents it and, for a
  // source with a ready, the ready is high. It drops the event when the
  // queue holds four events that are not written in that cycle.
  logic   [EVENT_W-1:0] expected_entry[NUM_EVENT_SRC][$];
  logic   [EVENT_W-1:0] expected_head;
  logic                 expected_known;
  logic                 after_reset;
  count_t               drop_expected;
  int unsigned          drop_number;
  logic   [        3:0] entry_source;

  assign entry_source = write_entry[31:28];

  always_comb begin
    expected_known = 1'b0;
    expected_head  = '0;
    if ((entry_source < 4'(NUM_EVENT_SRC)) && (expected_entry[entry_source[2:0]].size() != 0)) begin
      expected_known = 1'b1;
      expected_head  = expected_entry[entry_source[2:0]][0];
    end
  end

  logic [NUM_EVENT_SRC-1:0] taken;
  logic [NUM_EVENT_SRC-1:0] leave;
  logic [NUM_EVENT_SRC-1:0] drop_expected_now;

  always_comb begin
    drop_number = 0;
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      taken[s] = source_event[s].valid && mask[s] && !clear_events &&
                 (source_ready[s] || !ready_sources[s]);
      leave[s] = fifo_write && (entry_source == 4'(s));
      drop_expected_now[s] = taken[s] && (expected_entry[s].size() == QUEUE_DEPTH) && !leave[s];
      drop_number += int'(drop_expected_now[s]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      after_reset   <= 1'b1;
      drop_expected <= '0;
      for (int s = 0; s < NUM_EVENT_SRC; s++) begin
        expected_entry[s].delete();
      end
    end else begin
      after_reset <= 1'b0;
      for (int s = 0; s < NUM_EVENT_SRC; s++) begin
        if (clear_events) begin
          expected_entry[s].delete();
        end else begin
          if (taken[s] && !drop_expected_now[s]) begin
            expected_entry[s].push_back({timestamp, 4'(s), source_event[s].code,
                                         source_event[s].index, source_event[s].data});
          end
          if (leave[s] && (expected_entry[s].size() != 0)) begin
            void'(expected_entry[s].pop_front());
          end
        end
      end
      if ((32'(drop_expected) + drop_number) > 32'hFFFF) begin
        drop_expected <= '1;
      end else begin
        drop_expected <= drop_expected + count_t'(drop_number);
      end
    end
  end

  a_queue_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |-> (expected_known && (write_entry == expected_head)))
  else $error("source %0d wrote %h where its next event is %h", entry_source, write_entry,
              expected_head);

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count == drop_expected)
  else $error("LOG_DROP %0d where the queue rule gives %0d", drop_count, drop_expected);

  // The ready is gated by rst_n itself, so the rule holds only in cycles out
  // of reset. The disable condition reads rst_n after the edge that releases
  // reset, so it would let the rule run in the last reset cycle. This check
  // has no disable, because the ready must be low in every reset cycle.
  a_ready_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> ((source_ready & ready_sources) == '0))
  else $error("ready %b to the units in a reset cycle", $sampled(source_ready & ready_sources));

  for (genvar s = 0; s < NUM_EVENT_SRC; s++) begin : g_ready
    a_ready_rule :
    assert property (@(posedge clk) disable iff (!rst_n)
      (rst_n && ready_sources[s]) |-> (source_ready[s] == (!after_reset &&
                            ((expected_entry[s].size() < QUEUE_DEPTH) || full_before))))
    else $error("ready of source %0d is %0d against the queue rule", s, source_ready[s]);
  end

  // --------------------------------------------------------------------------
  // Collector: round robin from the source after the last one written
  // --------------------------------------------------------------------------
  logic [              3:0] written_source;
  logic [NUM_EVENT_SRC-1:0] written_onehot;
  logic [              3:0] expected_source;

  assign written_source = write_entry[31:28];
  assign written_onehot = NUM_EVENT_SRC'(1) << written_source;

  always_comb begin
    expected_source = '0;
    for (int step = NUM_EVENT_SRC; step >= 1; step--) begin
      if (pending[(int'(last) + step) % NUM_EVENT_SRC]) begin
        expected_source = 4'((int'(last) + step) % NUM_EVENT_SRC);
      end
    end
  end

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |-> (written_onehot == written) && (written_source == expected_source))
  else $error("source %0d written where the turn gives source %0d", written_source, expected_source);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && (drop != '0));

  c_ready_held :
  cover property (@(posedge clk) disable iff (!rst_n) (ready_sources & ~source_ready & pending) != '0);

  c_all_queues_busy :
  cover property (@(posedge clk) disable iff (!rst_n) pending == '1);

  c_pop_meets_write :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_pop && fifo_write);

  c_residency_wait :
  cover property (@(posedge clk) disable iff (!rst_n) req && residency_read && (issue_wait == SLOT_WAIT));

endmodule

bind lyr_log lyr_log_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .req           (log_bus.req),
    .page          (log_bus.addr[11:10]),
    .ready         (log_bus.ready),
    .err           (log_bus.err),
    .rdata         (log_bus.rdata),
    .clear_events  (clear_events),
    .us_tick       (tick.us_tick),
    .window        (u_residency.window_q),
    .pair          (u_residency.pair_q),
    .phase         (u_residency.phase_q),
    .rmw_slot      (u_residency.rmw_slot),
    .read_issue    (u_residency.read_issue),
    .ram_we        (u_residency.ram_we),
    .fifo_write    (u_fifo.write),
    .fifo_refill   (u_fifo.refill),
    .fifo_pop      (u_fifo.pop),
    .level         (u_fifo.level_q),
    .read_ptr      (u_fifo.read_ptr_q),
    .write_ptr     (u_fifo.write_ptr_q),
    .refill_pending(u_fifo.refill_q),
    .head_read     (u_fifo.read_start),
    .write_entry   (write_entry),
    .head          (u_fifo.head_q),
    .pending       (u_collect.pending_q),
    .queue_full    (u_collect.queue_full),
    .queue_level   (u_collect.level_q),
    .store         (u_collect.store),
    .drop          (u_collect.drop),
    .written       (u_collect.written),
    .source_ready  (u_collect.ready),
    .ready_sources (u_collect.READY_SOURCES),
    .last          (u_collect.last_q),
    .full          (fifo_full),
    .source_event  (source_event),
    .mask          (cfg.log_cfg.event_mask[NUM_EVENT_SRC-1:0]),
    .timestamp     (tick.timestamp),
    .drop_count    (stat.log_drop_count)
);
