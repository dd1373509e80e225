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
    input logic [NUM_EVENT_SRC-1:0] store,
    input logic [NUM_EVENT_SRC-1:0] drop,
    input logic                     full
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
  assert property (@(posedge clk) disable iff (!rst_n) ready |=> !ready)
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
  // Collector: every stored event is written once
  // --------------------------------------------------------------------------
  int unsigned stored_total;
  int unsigned written_total;

  always_ff @(posedge clk) begin
    if (!rst_n || clear_events) begin
      stored_total  <= 0;
      written_total <= 0;
    end else begin
      stored_total  <= stored_total + $countones(store);
      written_total <= written_total + 32'(fifo_write);
    end
  end

  a_slots_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) (stored_total - written_total) == $countones(
      pending
  ))
  else
    $error(
        "collector holds %0d events, %0d stored and %0d written",
        $countones(
            pending
        ),
        stored_total,
        written_total
    );

  a_drop_cause :
  assert property (@(posedge clk) disable iff (!rst_n) (drop != '0) |-> (full || ((drop & pending) == drop)))
  else $error("event dropped with room in its slot and the FIFO");

  a_collector_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((pending != '0) && !full && !clear_events && !fifo_refill) |-> fifo_write)
  else $error("collector holds events and the FIFO has room, but nothing is written");

  // --------------------------------------------------------------------------
  // Collector: lowest pending source first
  // --------------------------------------------------------------------------
  logic [              3:0] written_source;
  logic [NUM_EVENT_SRC-1:0] written_onehot;
  logic [NUM_EVENT_SRC-1:0] lowest_pending;

  assign written_source = write_entry[31:28];
  assign written_onehot = NUM_EVENT_SRC'(1) << written_source;
  assign lowest_pending = pending & (~pending + NUM_EVENT_SRC'(1));

  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    fifo_write |-> (written_source < 4'(NUM_EVENT_SRC)) && (written_onehot == lowest_pending))
  else $error("source %0d written ahead of a lower pending slot", written_source);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) full && (drop != '0));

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
    .store         (u_collect.store),
    .drop          (u_collect.drop),
    .full          (fifo_full)
);
