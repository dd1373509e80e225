// ============================================================================
// lyr_climb_status.sv : climber pair counters, interrupt and events
// ============================================================================

module lyr_climb_status
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run and pair schedule
    input logic start,
    input logic stop,
    input logic last,
    input logic run_now,
    input logic irq_due,
    input logic pair_phase,

    // Pair outcome
    input logic                    pair_valid,
    input logic                    pair_commit,
    input logic [NUM_CLUSTERS-1:0] flagged,
    input logic [NUM_CLUSTERS-1:0] flag_pairs,
    input logic [NUM_CLUSTERS-1:0] flag_halves,
    input logic [NUM_CLUSTERS-1:0] sign,

    // Settle window
    input logic                    settle_hit,
    input logic                    no_settle,
    input logic [NUM_CLUSTERS-1:0] left_now,
    input logic [NUM_CLUSTERS-1:0] fault_now,

    // Settings
    input mode_e        mode,
    input logic  [15:0] seed,

    // Status
    output logic   [NUM_CLUSTERS-1:0] discard,
    output logic                      pair_active,
    output count_t                    pairs,
    output count_t                    discards,
    output logic                      irq,
    output event_t                    climb_event
);

  // ==========================================================================
  // Status and counters
  // ==========================================================================
  logic   [NUM_CLUSTERS-1:0] discard_q;
  logic                      pair_active_q;
  count_t                    pairs_q;
  count_t                    discards_q;
  logic                      pair_discarded;
  logic                      en_status;
  logic                      en_pairs;
  logic                      en_discards;

  assign pair_discarded = pair_valid && (pair_commit || (flagged != '0));
  assign en_status      = last || start || stop;
  assign en_pairs       = last && pair_valid && (pairs_q != '1);
  assign en_discards    = last && pair_discarded && (discards_q != '1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discard_q     <= '0;
      pair_active_q <= 1'b0;
    end else if (en_status) begin
      if (start) begin
        discard_q <= '0;
      end else if (last && pair_valid) begin
        discard_q <= pair_commit ? '1 : flagged;
      end
      pair_active_q <= last && !stop;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pairs_q <= '0;
    end else if (en_pairs) begin
      pairs_q <= pairs_q + COUNT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      discards_q <= '0;
    end else if (en_discards) begin
      discards_q <= discards_q + COUNT_W'(1);
    end
  end

  // Interrupt pulse in the cycle before the counters move, so that the status
  // bit and the counter are seen together
  logic irq_q;
  logic en_irq;

  assign en_irq = irq_due || irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else if (en_irq) begin
      irq_q <= irq_due && pair_discarded && run_now;
    end
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  event_t ev_q;
  event_t ev_next;
  logic en_event;
  logic [CLUSTER_IDX_W-1:0] first_flag;

  always_comb begin
    first_flag = '0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (flagged[c]) begin
        first_flag = CLUSTER_IDX_W'(c);
      end
    end
  end

  always_comb begin
    ev_next = '0;
    if (last && pair_valid && pair_commit) begin
      ev_next.valid = 1'b1;
      ev_next.code  = EV_PAIR_DISCARD;
      ev_next.index = '0;
      ev_next.data  = {sign, 8'hFF};
    end else if (last && pair_valid && (flagged != '0)) begin
      ev_next.valid = 1'b1;
      ev_next.code  = EV_PHASE_CHANGE;
      ev_next.index = 4'(first_flag);
      ev_next.data  = {flag_pairs, flag_halves};
    end else if (settle_hit && (left_now != '0)) begin
      ev_next.valid = 1'b1;
      ev_next.code  = EV_PAIR_SKIP;
      ev_next.index = 4'(pair_phase);
      ev_next.data  = {fault_now & left_now, left_now};
    end else if (no_settle) begin
      ev_next.valid = 1'b1;
      ev_next.code  = EV_PAIR_SKIP;
      ev_next.index = 4'(!pair_phase);
      ev_next.data  = {8'h00, 8'hFF};
    end else if (start) begin
      ev_next.valid = 1'b1;
      ev_next.code  = EV_CLIMB_START;
      ev_next.index = 4'(mode);
      ev_next.data  = seed;
    end
  end

  assign en_event = ev_next.valid || ev_q.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else if (en_event) begin
      ev_q <= ev_next;
    end
  end

  assign discard     = discard_q;
  assign pair_active = pair_active_q;
  assign pairs       = pairs_q;
  assign discards    = discards_q;
  assign irq         = irq_q;
  assign climb_event = ev_q;

endmodule
