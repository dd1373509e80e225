// ============================================================================
// lyr_therm.sv : thermal zones, throttling and trip
// ============================================================================

module lyr_therm
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NUM_SENSORS-1:0][TEMP_W-1:0] therm_code,
    input  logic [NUM_SENSORS-1:0]             therm_valid,
    output logic                               emergency_shutdown,

    lyr_cfg_if.therm   cfg,
    lyr_tick_if.unit   tick,
    lyr_dvfs_if.therm  dvfs,
    lyr_therm_if.therm therm,
    lyr_stat_if.therm  stat,
    lyr_event_if.therm events
);

  // ==========================================================================
  // Sensors
  // ==========================================================================
  temp_t [NUM_SENSORS-1:0] sensor_code;
  logic  [NUM_SENSORS-1:0] sensor_stale;
  logic  [NUM_SENSORS-1:0] sensor_in_zone;
  logic  [NUM_SENSORS-1:0] trip_hit;

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_sensor
    assign sensor_in_zone[s] = (cfg.zone_map[s] < ZONE_W'(NUM_ZONES));

    lyr_therm_sensor u_sensor (
        .clk       (clk),
        .rst_n     (rst_n),
        .valid     (therm_valid[s]),
        .code      (therm_code[s]),
        .us_tick   (tick.us_tick),
        .stale_us  (cfg.therm_cfg.stale_us),
        .trip_code (cfg.therm_cfg.trip),
        .trip_count(cfg.therm_cfg.trip_count),
        .in_zone   (sensor_in_zone[s]),
        .value     (sensor_code[s]),
        .stale     (sensor_stale[s]),
        .trip_hit  (trip_hit[s])
    );
  end

  // ==========================================================================
  // Zones
  // ==========================================================================
  logic                                    eval_q;
  fcode_t                                  ack_max;
  fcode_t [NUM_ZONES-1:0]                  zone_base;
  logic   [NUM_ZONES-1:0][NUM_SENSORS-1:0] zone_member;
  temp_t  [NUM_ZONES-1:0]                  zone_temp;
  logic   [NUM_ZONES-1:0]                  zone_stale;
  logic   [NUM_ZONES-1:0]                  zone_throttling;
  fcode_t [NUM_ZONES-1:0]                  zone_ceiling;
  fcode_t [NUM_ZONES-1:0]                  zone_entry_ceiling;
  logic   [NUM_ZONES-1:0]                  ev_zone_stale;
  logic   [NUM_ZONES-1:0]                  ev_zone_throttle;
  logic   [NUM_ZONES-1:0]                  ev_zone_release;

  // The zone maximum takes two cycles, so the evaluation follows the tick
  // by two
  logic                                    snap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      snap_q <= 1'b0;
      eval_q <= 1'b0;
    end else begin
      snap_q <= tick.us_tick;
      eval_q <= snap_q;
    end
  end

  // The uncore zone starts from the fastest cluster. Every pair is compared
  // at once and the winner picked by a one-hot mux, because a tree of three
  // compare levels leaves too little slack to the uncore ceiling.
  logic [NUM_CLUSTERS-1:0][NUM_CLUSTERS-1:0] ack_ge;
  logic [NUM_CLUSTERS-1:0]                   ack_top;

  always_comb begin
    for (int i = 0; i < NUM_CLUSTERS; i++) begin
      for (int j = 0; j < NUM_CLUSTERS; j++) begin
        ack_ge[i][j] = (dvfs.fcode_ack[i] >= dvfs.fcode_ack[j]);
      end
    end
  end

  // Lowest cluster of the highest code
  always_comb begin
    ack_max = '0;
    for (int i = 0; i < NUM_CLUSTERS; i++) begin
      ack_top[i] = 1'b1;
      for (int j = 0; j < NUM_CLUSTERS; j++) begin
        if (j < i) begin
          ack_top[i] &= !ack_ge[j][i];
        end else if (j > i) begin
          ack_top[i] &= ack_ge[i][j];
        end
      end
      ack_max |= ack_top[i] ? dvfs.fcode_ack[i] : '0;
    end
  end

  always_comb begin
    for (int z = 0; z < NUM_ZONES; z++) begin
      zone_base[z] = (z == ZONE_UNCORE) ? ack_max : dvfs.fcode_ack[z%NUM_CLUSTERS];
      for (int s = 0; s < NUM_SENSORS; s++) begin
        zone_member[z][s] = (cfg.zone_map[s] == ZONE_W'(z));
      end
    end
  end

  for (genvar z = 0; z < NUM_ZONES; z++) begin : g_zone
    lyr_therm_zone u_zone (
        .clk          (clk),
        .rst_n        (rst_n),
        .us_tick      (tick.us_tick),
        .snap         (snap_q),
        .eval         (eval_q),
        .member       (zone_member[z]),
        .code         (sensor_code),
        .stale        (sensor_stale),
        .thresh       (cfg.therm_cfg.thresh[z]),
        .hyst         (cfg.therm_cfg.hyst),
        .step_us      (cfg.therm_cfg.step_us),
        .step_codes   (cfg.therm_cfg.step_codes),
        .floor        (cfg.therm_cfg.floor),
        .base         (zone_base[z]),
        .temp         (zone_temp[z]),
        .zone_stale   (zone_stale[z]),
        .throttling   (zone_throttling[z]),
        .ceiling      (zone_ceiling[z]),
        .entry_ceiling(zone_entry_ceiling[z]),
        .ev_stale     (ev_zone_stale[z]),
        .ev_throttle  (ev_zone_throttle[z]),
        .ev_release   (ev_zone_release[z])
    );
  end

  // Lower of the own and the uncore zone
  fcode_t [NUM_CLUSTERS-1:0] cluster_ceiling;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_ceiling[c] = min_fcode(zone_ceiling[c], zone_ceiling[ZONE_UNCORE]);
    end
  end

  // ==========================================================================
  // Trip
  // ==========================================================================
  logic trip_q;
  logic trip_raise;

  assign trip_raise = (trip_hit != '0) && !trip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trip_q <= 1'b0;
    end else if (trip_raise) begin
      trip_q <= 1'b1;
    end
  end

  logic [ NUM_SENSORS-1:0] trip_first;
  logic [SENSOR_IDX_W-1:0] trip_sensor;

  assign trip_first = trip_hit & (~trip_hit + NUM_SENSORS'(1));

  temp_t trip_code;

  always_comb begin
    trip_sensor = '0;
    trip_code   = '0;
    for (int s = 0; s < NUM_SENSORS; s++) begin
      trip_sensor |= trip_first[s] ? SENSOR_IDX_W'(s) : '0;
      trip_code |= trip_first[s] ? sensor_code[s] : '0;
    end
  end

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  logic irq_throt_q;
  logic irq_trip_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_throt_q <= 1'b0;
      irq_trip_q  <= 1'b0;
    end else begin
      irq_throt_q <= |ev_zone_throttle;
      irq_trip_q  <= trip_raise;
    end
  end

  always_comb begin
    stat.irq_therm                  = '0;
    stat.irq_therm[IRQ_THERM_THROT] = irq_throt_q;
    stat.irq_therm[IRQ_THERM_TRIP]  = irq_trip_q;
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // Slot 0 is the trip, and zone z uses slots 3z+1 (stale), 3z+2 (throttle)
  // and 3z+3 (release). The lowest pending slot is sent first.
  localparam int unsigned EV_KINDS = 3;
  localparam int unsigned EV_SLOTS = 1 + EV_KINDS * NUM_ZONES;

  logic   [EV_SLOTS-1:0] ev_request;
  logic   [EV_SLOTS-1:0] ev_pending_q;
  logic   [EV_SLOTS-1:0] ev_candidates;
  logic   [EV_SLOTS-1:0] ev_grant;
  logic                  ev_send;
  logic                  ev_advance;
  event_t                ev_next;
  event_t                ev_q;

  always_comb begin
    ev_request[0] = trip_raise;
    for (int z = 0; z < NUM_ZONES; z++) begin
      ev_request[3*z+1] = ev_zone_stale[z];
      ev_request[3*z+2] = ev_zone_throttle[z];
      ev_request[3*z+3] = ev_zone_release[z];
    end
  end

  assign ev_candidates = ev_pending_q | ev_request;
  assign ev_send       = (ev_candidates != '0);

  // An event the log has not taken stays at the port
  assign ev_advance    = !ev_q.valid || events.ready_therm;

  // The lowest kind is picked within each zone and the lowest zone among the
  // nine zone flags, which is much shallower than one carry chain over every
  // slot. The trip stays out of both because its request comes late from the
  // sensor compare.
  logic [NUM_ZONES-1:0][EV_KINDS-1:0] zone_slots;
  logic [NUM_ZONES-1:0][EV_KINDS-1:0] kind_first;
  logic [NUM_ZONES-1:0]               zone_any;
  logic [NUM_ZONES-1:0]               zone_first;

  always_comb begin
    for (int z = 0; z < NUM_ZONES; z++) begin
      zone_slots[z] = ev_candidates[EV_KINDS*z+1+:EV_KINDS];
      kind_first[z] = zone_slots[z] & (~zone_slots[z] + EV_KINDS'(1));
      zone_any[z]   = (zone_slots[z] != '0);
    end
  end

  assign zone_first = zone_any & (~zone_any + NUM_ZONES'(1));

  always_comb begin
    ev_grant    = '0;
    ev_grant[0] = ev_candidates[0];
    for (int z = 0; z < NUM_ZONES; z++) begin
      for (int k = 0; k < EV_KINDS; k++) begin
        ev_grant[EV_KINDS*z+k+1] = !ev_candidates[0] && zone_first[z] && kind_first[z][k];
      end
    end
  end

  // Zone event data is read when sent. A throttle event sent in the
  // evaluation cycle itself takes the ceiling that the entry is loading.
  logic [NUM_ZONES-1:0][ 7:0] zone_ev_code;
  logic [NUM_ZONES-1:0][15:0] zone_ev_data;

  always_comb begin
    for (int z = 0; z < NUM_ZONES; z++) begin
      if (kind_first[z][1]) begin
        zone_ev_code[z] = EV_THERM_THROTTLE;
        zone_ev_data[z] = 16'(eval_q ? zone_entry_ceiling[z] : zone_ceiling[z]);
      end else begin
        zone_ev_code[z] = kind_first[z][0] ? EV_THERM_STALE : EV_THERM_RELEASE;
        zone_ev_data[z] = 16'(zone_temp[z]);
      end
    end
  end

  // Event entry
  always_comb begin
    ev_next       = '0;
    ev_next.valid = ev_send;
    if (ev_candidates[0]) begin
      ev_next.code  = EV_THERM_TRIP;
      ev_next.index = trip_sensor;
      ev_next.data  = 16'(trip_code);
    end else begin
      for (int z = 0; z < NUM_ZONES; z++) begin
        ev_next.code |= zone_first[z] ? zone_ev_code[z] : '0;
        ev_next.index |= zone_first[z] ? ZONE_W'(z) : '0;
        ev_next.data |= zone_first[z] ? zone_ev_data[z] : '0;
      end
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
    end else if (ev_advance && (ev_send || ev_q.valid)) begin
      ev_q <= ev_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign emergency_shutdown = trip_q;
  assign therm.ceiling      = cluster_ceiling;
  assign therm.zone_temp    = zone_temp;
  assign therm.zone_stale   = zone_stale;
  assign therm.throttling   = zone_throttling;
  assign therm.sensor_stale = sensor_stale;
  assign therm.trip         = trip_q;
  assign events.ev_therm    = ev_q;

  logic unused_inputs;
  assign unused_inputs = ^{cfg.enable, tick.epoch_tick, tick.pair_phase, tick.timestamp};

endmodule
