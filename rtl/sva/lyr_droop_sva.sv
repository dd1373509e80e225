// ============================================================================
// lyr_droop_sva.sv : droop response and throttle merge checks
// ============================================================================

module lyr_droop_sva
  import lyr_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic      [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0] tmargin,
    input logic      [NUM_CLUSTERS-1:0]                 stretch_req,
    input logic      [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level,
    input logic                                         stretch_en,
    input logic                                         throttle_en,
    input tmargin_t                                     thresh,
    input throttle_t                                    level,
    input throttle_t                                    oc_level,
    input logic      [            15:0]                 hold,
    input logic                                         oc_alert,
    input logic      [NUM_CLUSTERS-1:0]                 bridge_req,
    input throttle_t                                    bridge_level,
    input logic      [NUM_CLUSTERS-1:0]                 droop_active,
    input count_t    [NUM_CLUSTERS-1:0]                 droop_count,
    input logic                                         irq,
    input logic                                         ev_valid,
    input logic      [             7:0]                 ev_code,
    input logic      [             3:0]                 ev_index
);

  // ==========================================================================
  // Checker state
  // ==========================================================================
  // Cycles in the present droop, and the hold it must last, per cluster
  logic [NUM_CLUSTERS-1:0][16:0] run_len;
  logic [NUM_CLUSTERS-1:0][16:0] run_min;
  logic                          past_valid;
  logic                          oc_prev;
  logic [NUM_CLUSTERS-1:0]       bridge_prev;

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(past_valid)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oc_prev     <= 1'b0;
      bridge_prev <= '0;
    end else begin
      oc_prev     <= oc_alert;
      bridge_prev <= bridge_req;
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_run
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        run_len[c] <= '0;
        run_min[c] <= '0;
      end else if (!droop_active[c]) begin
        run_len[c] <= 17'(1);
        run_min[c] <= (hold == '0) ? 17'(1) : 17'(hold);
      end else if (run_len[c] != '1) begin
        run_len[c] <= run_len[c] + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Per-cluster properties
  // ==========================================================================
  // The attempt at the edge that releases reset is not disabled. Checks that
  // look back need past_valid, and checks that look ahead need rst_n in their
  // first cycle, because a reset edge clears what they would see.

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster

    // A registered code below the threshold is answered in the next cycle,
    // which is two cycles after the pin and inside the 4-cycle bound.
    a_stretch_bound :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && past_valid && ($past(
        tmargin[c]
    ) < thresh) && stretch_en |=> stretch_req[c])
    else $error("cluster %0d: no stretch two cycles after a code below the threshold", c);

    a_stretch_needs_droop :
    assert property (@(posedge clk) disable iff (!rst_n) stretch_req[c] |-> droop_active[c])
    else $error("cluster %0d: stretch without droop", c);

    a_hold :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $fell(
        droop_active[c]
    ) |-> ($past(
        run_len[c]
    ) >= $past(
        run_min[c]
    )))
    else $error("cluster %0d: droop ended before its hold", c);

    a_droop_level :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && droop_active[c] && $past(
        throttle_en
    ) |-> (throttle_level[c] >= $past(
        level
    )))
    else $error("cluster %0d: throttle below the droop level during droop", c);

    a_oc_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && oc_alert |=> (throttle_level[c] >= $past(
        oc_level
    )))
    else $error("cluster %0d: throttle below the overcurrent level", c);

    a_bridge_merge :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && bridge_req[c] |=> (throttle_level[c] >= $past(
        bridge_level
    )))
    else $error("cluster %0d: throttle below the bridge level", c);

    // With no overcurrent or bridge term, an idle cluster only ramps down
    a_ramp_down :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && past_valid && !droop_active[c] && !oc_alert && !bridge_req[c] && !oc_prev &&
      !bridge_prev[c] && throttle_en
      |=> droop_active[c] || ((throttle_level[c] <= $past(
        throttle_level[c]
    )) && ($past(
        throttle_level[c]
    ) - throttle_level[c] <= 3'd1)))
    else $error("cluster %0d: throttle ramp not one level at a time", c);

    a_count_step :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && (droop_count[c] != $past(
        droop_count[c]
    )) |-> $rose(
        droop_active[c]
    ) && (droop_count[c] == $past(
        droop_count[c]
    ) + 1'b1))
    else $error("cluster %0d: droop count moved without a droop start", c);

    a_irq_on_start :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        droop_active[c]
    ) |-> irq)
    else $error("cluster %0d: droop start without the interrupt pulse", c);

    c_start_in_ramp :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        droop_active[c]
    ) && ($past(
        throttle_level[c]
    ) != '0));

    c_droop_with_oc :
    cover property (@(posedge clk) disable iff (!rst_n) droop_active[c] && oc_alert);

    c_droop_with_bridge :
    cover property (@(posedge clk) disable iff (!rst_n) droop_active[c] && bridge_req[c]);
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid |-> (ev_code == EV_DROOP) && (ev_index < 4'(NUM_CLUSTERS)))
  else $error("droop event with code %0h index %0d", ev_code, ev_index);

  c_two_starts :
  cover property (@(posedge clk) disable iff (!rst_n) past_valid && $countones(
      droop_active & ~$past(droop_active)
  ) > 1);

endmodule

bind lyr_droop lyr_droop_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .tmargin       (tmargin),
    .stretch_req   (stretch_req),
    .throttle_level(throttle_level),
    .stretch_en    (cfg.droop_cfg.resp.stretch),
    .throttle_en   (cfg.droop_cfg.resp.throttle),
    .thresh        (cfg.droop_cfg.thresh),
    .level         (cfg.droop_cfg.level),
    .oc_level      (cfg.droop_cfg.oc_level),
    .hold          (cfg.droop_cfg.hold),
    .oc_alert      (telem.oc_alert[RAIL_COMPUTE]),
    .bridge_req    (droop.bridge_req),
    .bridge_level  (droop.bridge_level),
    .droop_active  (droop.droop_active),
    .droop_count   (stat.droop_count),
    .irq           (stat.irq_droop[IRQ_DROOP]),
    .ev_valid      (events.ev_droop.valid),
    .ev_code       (events.ev_droop.code),
    .ev_index      (events.ev_droop.index)
);
