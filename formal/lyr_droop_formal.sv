// ============================================================================
// lyr_droop_formal.sv : droop stretch and throttle proof harness
// ============================================================================

module lyr_droop_formal
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       [NUM_CLUSTERS-1:0][TMARGIN_W-1:0] tmargin,
    input cfg_droop_t                                   droop_cfg,
    input logic                                         enable,
    input logic       [   NUM_RAILS-1:0]                oc_alert,
    input logic       [NUM_CLUSTERS-1:0]                bridge_req,
    input throttle_t                                    bridge_level,
    input logic                                         us_tick,
    input logic                                         epoch_tick,
    input logic                                         pair_phase,
    input timestamp_t                                   timestamp
);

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
  // Unit under proof
  // ==========================================================================
  lyr_cfg_if   cfg_bus ();
  lyr_tick_if  tick_bus ();
  lyr_telem_if telem_bus ();
  lyr_droop_if droop_bus ();
  lyr_stat_if  stat_bus ();
  lyr_event_if event_bus ();

  // The log always takes the unit's events
  assign event_bus.ready_droop = 1'b1;

  logic      [NUM_CLUSTERS-1:0]                 stretch_req;
  logic      [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level;

  assign cfg_bus.enable         = enable;
  assign cfg_bus.droop_cfg      = droop_cfg;
  assign tick_bus.us_tick       = us_tick;
  assign tick_bus.epoch_tick    = epoch_tick;
  assign tick_bus.pair_phase    = pair_phase;
  assign tick_bus.timestamp     = timestamp;
  assign telem_bus.oc_alert     = oc_alert;
  assign droop_bus.bridge_req   = bridge_req;
  assign droop_bus.bridge_level = bridge_level;

  lyr_droop u_droop (
      .clk           (clk),
      .rst_n         (rst_n),
      .tmargin       (tmargin),
      .stretch_req   (stretch_req),
      .throttle_level(throttle_level),
      .cfg           (cfg_bus.droop),
      .tick          (tick_bus.unit),
      .telem         (telem_bus.droop),
      .droop         (droop_bus.droop),
      .stat          (stat_bus.droop),
      .events        (event_bus.droop)
  );

  // ==========================================================================
  // Observed history
  // ==========================================================================
  // The unit registers the pin, so the compare of cycle k uses the pin of
  // cycle k - 1 against the threshold of cycle k.
  logic      [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0] pin_q;
  logic                                         pin_valid_q;
  logic      [NUM_CLUSTERS-1:0]                 stretch_due_q;
  logic                                         oc_due_q;
  throttle_t                                    oc_level_q;

  always_ff @(posedge clk) begin
    pin_q       <= tmargin;
    pin_valid_q <= rst_n;
    oc_due_q    <= rst_n && oc_alert[RAIL_COMPUTE];
    oc_level_q  <= droop_cfg.oc_level;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      stretch_due_q[c] <= rst_n && pin_valid_q && (pin_q[c] < droop_cfg.thresh) &&
                          droop_cfg.resp.stretch;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
`ifdef CHECK_STRETCH_BOUND
    p_stretch_bound :
    assert property (@(posedge clk) !rst_n || !stretch_due_q[c] || stretch_req[c]);
`endif

`ifdef CHECK_OC_THROTTLE
    p_oc_throttle :
    assert property (@(posedge clk) !rst_n || !oc_due_q || (throttle_level[c] >= oc_level_q));
`endif
  end

endmodule
