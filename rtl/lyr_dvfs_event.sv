// ============================================================================
// lyr_dvfs_event.sv : pending event slots, one event a cycle
// ============================================================================

module lyr_dvfs_event
  import lyr_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = 32
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic   [NUM_SLOTS-1:0]       push,
    input  logic   [NUM_SLOTS-1:0][ 7:0] slot_code,
    input  logic   [NUM_SLOTS-1:0][ 3:0] slot_index,
    input  logic   [NUM_SLOTS-1:0][15:0] push_data,
    input  logic                         ready,
    output event_t                       ev
);

  // --------------------------------------------------------------------------
  // Slots
  // --------------------------------------------------------------------------
  // A slot holds one event. A push to a slot that is still pending and not
  // being sent is dropped, so the oldest report of each kind survives.
  logic [NUM_SLOTS-1:0]       pending_q;
  logic [NUM_SLOTS-1:0][15:0] data_q;
  logic [NUM_SLOTS-1:0]       send;
  logic [NUM_SLOTS-1:0]       accept;
  logic                       advance;
  event_t                     ev_q;

  // An event the log has not taken stays at the port
  assign advance = !ev_q.valid || ready;

  always_comb begin
    send = '0;
    for (int s = NUM_SLOTS - 1; s >= 0; s--) begin
      if (pending_q[s] && advance) begin
        send    = '0;
        send[s] = 1'b1;
      end
    end
  end

  assign accept = push & (~pending_q | send);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~send) | push;
    end
  end

  // Data is written only with the pending flag, so it needs no reset
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (accept[s]) begin
        data_q[s] <= push_data[s];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output
  // --------------------------------------------------------------------------
  event_t ev_next;

  always_comb begin
    ev_next = '0;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (send[s]) begin
        ev_next.valid = 1'b1;
        ev_next.code  = slot_code[s];
        ev_next.index = slot_index[s];
        ev_next.data  = data_q[s];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else if (advance) begin
      ev_q <= ev_next;
    end
  end

  assign ev = ev_q;

endmodule
