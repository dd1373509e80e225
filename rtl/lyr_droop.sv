// ============================================================================
// lyr_droop.sv : droop detection, stretch and throttle merge
// ============================================================================

module lyr_droop
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0] tmargin,
    output logic [NUM_CLUSTERS-1:0]                 stretch_req,
    output logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level,

    lyr_cfg_if.droop   cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.droop telem,
    lyr_droop_if.droop droop,
    lyr_stat_if.droop  stat,
    lyr_event_if.droop events
);

  // ==========================================================================
  // Cluster channels
  // ==========================================================================
  logic      [NUM_CLUSTERS-1:0] start;
  logic      [NUM_CLUSTERS-1:0] active;
  logic      [NUM_CLUSTERS-1:0] stretch;
  throttle_t [NUM_CLUSTERS-1:0] level_next;
  count_t    [NUM_CLUSTERS-1:0] count;
  count_t    [NUM_CLUSTERS-1:0] count_next;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_channel
    lyr_droop_channel u_channel (
        .clk       (clk),
        .rst_n     (rst_n),
        .tmargin   (tmargin[c]),
        .cfg       (cfg.droop_cfg),
        .start     (start[c]),
        .active    (active[c]),
        .stretch   (stretch[c]),
        .level_next(level_next[c]),
        .count     (count[c]),
        .count_next(count_next[c])
    );
  end

  // ==========================================================================
  // Throttle merge
  // ==========================================================================
  throttle_t                    oc_level;
  throttle_t [NUM_CLUSTERS-1:0] bridge_level;
  throttle_t [NUM_CLUSTERS-1:0] merged;
  throttle_t [NUM_CLUSTERS-1:0] throttle_q;

  function automatic throttle_t max_level(input throttle_t a, input throttle_t b);
    return (a > b) ? a : b;
  endfunction

  assign oc_level = telem.oc_alert[RAIL_COMPUTE] ? cfg.droop_cfg.oc_level : '0;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      bridge_level[c] = droop.bridge_req[c] ? droop.bridge_level : '0;
      merged[c]       = max_level(level_next[c], max_level(oc_level, bridge_level[c]));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      throttle_q <= '0;
    end else begin
      throttle_q <= merged;
    end
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  logic irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |start;
    end
  end

  always_comb begin
    stat.irq_droop            = '0;
    stat.irq_droop[IRQ_DROOP] = irq_q;
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // The lowest pending cluster is sent first. A cluster that starts again
  // while its event waits keeps the one slot.
  logic   [ NUM_CLUSTERS-1:0] ev_pending_q;
  logic   [ NUM_CLUSTERS-1:0] ev_candidates;
  logic   [ NUM_CLUSTERS-1:0] ev_grant;
  logic   [CLUSTER_IDX_W-1:0] ev_index;
  logic                       ev_send;
  logic                       ev_advance;
  event_t                     ev_q;

  assign ev_candidates = ev_pending_q | start;
  assign ev_grant      = ev_candidates & (~ev_candidates + NUM_CLUSTERS'(1));
  assign ev_send       = (ev_candidates != '0);

  // An event the log has not taken stays at the port
  assign ev_advance    = !ev_q.valid || events.ready_droop;

  always_comb begin
    ev_index = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      ev_index |= ev_grant[c] ? CLUSTER_IDX_W'(c) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_pending_q <= '0;
    end else if (ev_send) begin
      ev_pending_q <= ev_candidates & ~(ev_advance ? ev_grant : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else if (ev_advance && ev_send) begin
      ev_q.valid <= 1'b1;
      ev_q.code  <= EV_DROOP;
      ev_q.index <= 4'(ev_index);
      ev_q.data  <= count_next[ev_index];
    end else if (ev_advance && ev_q.valid) begin
      ev_q <= '0;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign stretch_req        = stretch;
  assign throttle_level     = throttle_q;
  assign droop.droop_active = active;
  assign droop.stretch      = stretch;
  assign droop.throttle     = throttle_q;
  assign stat.droop_count   = count;
  assign events.ev_droop    = ev_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg.enable, tick.us_tick, tick.epoch_tick, tick.pair_phase,
                           tick.timestamp, telem.oc_alert[RAIL_UNCORE]};

endmodule
