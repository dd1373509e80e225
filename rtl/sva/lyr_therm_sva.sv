// ============================================================================
// lyr_therm_sva.sv : thermal ceiling, staleness and trip checks
// ============================================================================

module lyr_therm_sva
  import lyr_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          us_tick,
    input logic                          snap,
    input logic                          eval,
    input cfg_therm_t                    therm_cfg,
    input fcode_t                        floor,
    input logic       [ NUM_SENSORS-1:0] therm_valid,
    input logic       [ NUM_SENSORS-1:0] sensor_stale,
    input logic       [ NUM_SENSORS-1:0] trip_hit,
    input temp_t      [   NUM_ZONES-1:0] zone_temp,
    input logic       [   NUM_ZONES-1:0] zone_stale,
    input logic       [   NUM_ZONES-1:0] throttling,
    input fcode_t     [   NUM_ZONES-1:0] zone_ceiling,
    input fcode_t     [NUM_CLUSTERS-1:0] ceiling,
    input logic                          emergency_shutdown,
    input logic                          trip,
    input logic                          irq_trip,
    input logic                          irq_throt,
    input logic                          ev_valid,
    input logic       [             7:0] ev_code,
    input logic       [             3:0] ev_index
);

  logic past_valid;

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(past_valid)
  );

  // The disable condition reads rst_n after the edge that releases reset, so
  // the attempts at that edge and the next one run. A check that looks back
  // one cycle needs past_valid, and one that looks ahead one cycle needs rst_n
  // in its own cycle, because a reset edge clears what it would see.

  // ==========================================================================
  // Trip
  // ==========================================================================
  a_trip_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && emergency_shutdown |=> emergency_shutdown)
  else $error("emergency_shutdown fell before reset");

  a_trip_same :
  assert property (@(posedge clk) disable iff (!rst_n) emergency_shutdown == trip)
  else $error("trip link and emergency_shutdown differ");

  a_trip_raised :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (trip_hit != '0) |=> emergency_shutdown)
  else $error("a tripping sample did not raise emergency_shutdown");

  a_trip_cause :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
      emergency_shutdown
  ) |-> ($past(
      trip_hit
  ) != '0))
  else $error("emergency_shutdown rose without a tripping sample");

  a_trip_irq_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_trip |-> past_valid && $rose(emergency_shutdown))
  else $error("trip interrupt outside the first trip cycle");

  // ==========================================================================
  // Sensors and zones
  // ==========================================================================
  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor
    a_valid_fresh :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && therm_valid[s] |=> !sensor_stale[s])
    else $error("sensor %0d stale after a sample", s);

    a_stale_on_tick :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        sensor_stale[s]
    ) |-> $past(
        us_tick
    ) && !$past(
        therm_valid[s]
    ))
    else $error("sensor %0d went stale outside a µs tick", s);
  end

  for (genvar z = 0; z < NUM_ZONES; z++) begin : g_zone
    a_idle_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n)
      !throttling[z] |-> (zone_ceiling[z] == FCODE_NONE))
    else $error("zone %0d idle with ceiling %0d", z, zone_ceiling[z]);

    a_ceiling_floor :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
        eval
    ) && throttling[z] |-> (zone_ceiling[z] >= $past(
        floor
    )))
    else $error("zone %0d ceiling %0d below the floor", z, zone_ceiling[z]);

    a_ceiling_on_eval :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
        eval
    ) |-> $stable(
        zone_ceiling[z]
    ) && $stable(
        throttling[z]
    ))
    else $error("zone %0d ceiling moved outside an evaluation", z);

    a_temp_on_snapshot :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
        snap
    ) |-> $stable(
        zone_temp[z]
    ) && $stable(
        zone_stale[z]
    ))
    else $error("zone %0d temperature moved outside a snapshot", z);

    a_stale_floor :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
        eval
    ) && $past(
        zone_stale[z]
    ) |-> throttling[z] && (zone_ceiling[z] == $past(
        floor
    )))
    else $error("stale zone %0d not held at the floor", z);

    c_zone_release :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $fell(throttling[z]));

    c_zone_stale_return :
    cover property (@(posedge clk) disable iff (!rst_n)
      past_valid && $fell(zone_stale[z]) && throttling[z]);
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    a_cluster_ceiling :
    assert property (@(posedge clk) disable iff (!rst_n)
      (ceiling[c] <= zone_ceiling[c]) && (ceiling[c] <= zone_ceiling[ZONE_UNCORE]) &&
      ((ceiling[c] == zone_ceiling[c]) || (ceiling[c] == zone_ceiling[ZONE_UNCORE])))
    else $error("cluster %0d thermal ceiling is not the lower zone ceiling", c);
  end

  // The zones make their compares in the snapshot cycle, so the settings must
  // not change before the evaluation.
  a_cfg_steady :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && snap |=> $stable(therm_cfg))
  else $error("thermal settings changed between snapshot and evaluation");

  a_throt_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq_throt |-> past_valid && $past(eval) && ((throttling & ~$past(throttling)) != '0))
  else $error("throttle interrupt without a zone entry");

  // ==========================================================================
  // Events
  // ==========================================================================
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid |-> (ev_code inside {EV_THERM_THROTTLE, EV_THERM_TRIP, EV_THERM_RELEASE,
                                  EV_THERM_STALE}))
  else $error("thermal event with code %0h", ev_code);

  a_event_zone :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid && (ev_code != EV_THERM_TRIP) |-> (ev_index < 4'(NUM_ZONES)))
  else $error("thermal zone event with index %0d", ev_index);

  c_trip_with_events :
  cover property (@(posedge clk) disable iff (!rst_n)
    past_valid && $rose(emergency_shutdown) && eval);

endmodule

bind lyr_therm lyr_therm_sva u_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .us_tick           (tick.us_tick),
    .snap              (snap_q),
    .eval              (eval_q),
    .therm_cfg         (cfg.therm_cfg),
    .floor             (cfg.therm_cfg.floor),
    .therm_valid       (therm_valid),
    .sensor_stale      (sensor_stale),
    .trip_hit          (trip_hit),
    .zone_temp         (zone_temp),
    .zone_stale        (zone_stale),
    .throttling        (zone_throttling),
    .zone_ceiling      (zone_ceiling),
    .ceiling           (therm.ceiling),
    .emergency_shutdown(emergency_shutdown),
    .trip              (therm.trip),
    .irq_trip          (stat.irq_therm[IRQ_THERM_TRIP]),
    .irq_throt         (stat.irq_therm[IRQ_THERM_THROT]),
    .ev_valid          (events.ev_therm.valid),
    .ev_code           (events.ev_therm.code),
    .ev_index          (events.ev_therm.index)
);
