// ============================================================================
// lyr_model_therm.svh : reference model of the thermal unit
// ============================================================================

// ----------------------------------------------------------------------------
// Configuration seen by the thermal unit
// ----------------------------------------------------------------------------
class therm_config;
  int thresh     [9];
  int hyst;
  int step_codes;
  int trip;
  int trip_count;
  int step_us;
  int stale_us;
  int floor_code;

  // Register reset values
  function new();
    for (int z = 0; z < 9; z++) begin
      thresh[z] = 'h3FF;
    end
    hyst       = 'h10;
    step_codes = 4;
    trip       = 'h3FF;
    trip_count = 4;
    step_us    = 'h64;
    stale_us   = 'h10;
    floor_code = 'h10;
  endfunction

  function therm_config copy();
    therm_config other;
    other            = new();
    other.thresh     = thresh;
    other.hyst       = hyst;
    other.step_codes = step_codes;
    other.trip       = trip;
    other.trip_count = trip_count;
    other.step_us    = step_us;
    other.stale_us   = stale_us;
    other.floor_code = floor_code;
    return other;
  endfunction

  // Register images, in the layout of the register map
  function bit [31:0] thresh_word(int zone);
    return {22'h0, thresh[zone][9:0]};
  endfunction

  function bit [31:0] cfg_word();
    return {trip_count[3:0], 2'h0, trip[9:0], step_codes[3:0], 2'h0, hyst[9:0]};
  endfunction

  function bit [31:0] time_word();
    return {8'h0, stale_us[7:0], step_us[15:0]};
  endfunction

  function bit [31:0] floor_word();
    return {24'h0, floor_code[7:0]};
  endfunction
endclass

// ----------------------------------------------------------------------------
// Sensors, zones, ceilings and trip, stepped once per clock cycle
// ----------------------------------------------------------------------------
// The state held between steps is that of the present cycle k. A step takes
// the pins of cycle k and forms the state of cycle k + 1.
class therm_model;
  localparam int SENSORS = 16;
  localparam int ZONES = 9;
  localparam int CLUSTERS = 8;
  localparam int UNCORE = 8;
  localparam int NO_LIMIT = 255;
  localparam int RUN_MAX = 15;

  typedef enum int {
    DIR_NONE,
    DIR_FALL,
    DIR_RISE
  } direction_e;

  // Event slots in sending order: trip, then per zone stale, throttle, release
  localparam int SLOTS = 1 + 3 * ZONES;
  localparam int SLOT_STALE = 0;
  localparam int SLOT_THROTTLE = 1;
  localparam int SLOT_RELEASE = 2;

  therm_config cfg;
  therm_config staged;
  int          zone_map        [SENSORS];

  // Sensors
  int          code            [SENSORS];
  bit          fresh           [SENSORS];
  int          age             [SENSORS];
  int          run             [SENSORS];
  bit          sampled         [SENSORS];
  int          sample_code     [SENSORS];
  bit          sample_stale    [SENSORS];

  // Zones: snapshot in cycle T, shown from T + 2, evaluated in T + 2
  bit          show_due;
  bit          eval_due;
  int          snap_temp       [ZONES];
  bit          snap_stale      [ZONES];
  bit          snap_monitored  [ZONES];
  bit          became_stale    [ZONES];
  bit          stale_hold      [ZONES];
  int          zone_temp       [ZONES];
  bit          zone_stale      [ZONES];
  bit          throttling      [ZONES];
  int          zone_ceiling    [ZONES];
  int          step_count      [ZONES];
  direction_e  direction       [ZONES];
  int          ceiling         [CLUSTERS];

  // Trip
  bit          tripped;
  bit          shutdown;

  // Events: slot pending flags and data, and the event of cycle k
  bit          slot_pending    [SLOTS];
  int          slot_data       [SLOTS];
  int          slot_index      [SLOTS];
  bit          event_valid;
  int          event_code;
  int          event_index;
  int          event_data;
  bit          event_ready;

  // Figures
  int          entries;
  int          releases;
  int          falls;
  int          rises;
  int          stale_events;
  bit          entered_any;

  function new();
    cfg    = new();
    staged = null;
    for (int s = 0; s < SENSORS; s++) begin
      zone_map[s] = s / 2;
    end
    reset();
  endfunction

  // The zone map is a table and survives a reset of the model only through
  // reset_map
  function void reset_map();
    for (int s = 0; s < SENSORS; s++) begin
      zone_map[s] = s / 2;
    end
  endfunction

  function void reset();
    for (int s = 0; s < SENSORS; s++) begin
      code[s]         = 0;
      fresh[s]        = 1'b0;
      age[s]          = 0;
      run[s]          = 0;
      sampled[s]      = 1'b0;
      sample_code[s]  = 0;
      sample_stale[s] = 1'b1;
    end
    for (int z = 0; z < ZONES; z++) begin
      snap_temp[z]      = 0;
      snap_stale[z]     = 1'b0;
      snap_monitored[z] = 1'b0;
      became_stale[z]   = 1'b0;
      stale_hold[z]     = 1'b0;
      zone_temp[z]      = 0;
      zone_stale[z]     = 1'b0;
      throttling[z]     = 1'b0;
      zone_ceiling[z]   = NO_LIMIT;
      step_count[z]     = 0;
      direction[z]      = DIR_NONE;
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      ceiling[c] = NO_LIMIT;
    end
    for (int n = 0; n < SLOTS; n++) begin
      slot_pending[n] = 1'b0;
      slot_data[n]    = 0;
      slot_index[n]   = 0;
    end
    show_due     = 1'b0;
    eval_due     = 1'b0;
    tripped      = 1'b0;
    shutdown     = 1'b0;
    event_valid  = 1'b0;
    event_ready  = 1'b1;
    event_code   = 0;
    event_index  = 0;
    event_data   = 0;
    entries      = 0;
    releases     = 0;
    falls        = 0;
    rises        = 0;
    stale_events = 0;
    entered_any  = 1'b0;
    cfg          = new();
    staged       = null;
  endfunction

  function void stage(therm_config next);
    staged = next.copy();
  endfunction

  function bit in_zone(int sensor);
    return zone_map[sensor] < ZONES;
  endfunction

  function void raise(int slot, int index, int data);
    slot_pending[slot] = 1'b1;
    slot_index[slot]   = index;
    slot_data[slot]    = data;
  endfunction

  function void release_zone(int z);
    throttling[z]   = 1'b0;
    zone_ceiling[z] = NO_LIMIT;
    step_count[z]   = 0;
    direction[z]    = DIR_NONE;
    stale_hold[z]   = 1'b0;
    releases++;
    raise(1 + 3 * z + SLOT_RELEASE, z, snap_temp[z]);
  endfunction

  // --------------------------------------------------------------------------
  // Evaluation of one zone in cycle E
  // --------------------------------------------------------------------------
  function void evaluate(int z, int base);
    int  step;
    int  steps_us;
    int  value;
    bit  hot;
    bit  cool;
    direction_e now;

    step     = (cfg.step_codes == 0) ? 1 : cfg.step_codes;
    steps_us = (cfg.step_us == 0) ? 1 : cfg.step_us;
    hot      = snap_temp[z] > cfg.thresh[z];
    cool     = snap_temp[z] + cfg.hyst < cfg.thresh[z];

    if (became_stale[z]) begin
      stale_events++;
      raise(1 + 3 * z + SLOT_STALE, z, snap_temp[z]);
    end

    if (!throttling[z]) begin
      if (snap_monitored[z] && (snap_stale[z] || hot)) begin
        throttling[z] = 1'b1;
        step_count[z] = 0;
        if (snap_stale[z]) begin
          zone_ceiling[z] = cfg.floor_code;
          direction[z]    = DIR_NONE;
          stale_hold[z]   = 1'b1;
        end else begin
          value           = (step > base) ? 0 : base - step;
          zone_ceiling[z] = (value < cfg.floor_code) ? cfg.floor_code : value;
          direction[z]    = DIR_FALL;
        end
        entries++;
        entered_any = 1'b1;
        raise(1 + 3 * z + SLOT_THROTTLE, z, zone_ceiling[z]);
      end
      return;
    end

    if (!snap_monitored[z]) begin
      release_zone(z);
      return;
    end

    // A stale hold ends at the first fresh evaluation unless the zone is hot
    if (snap_stale[z]) begin
      zone_ceiling[z] = cfg.floor_code;
      step_count[z]   = 0;
      direction[z]    = DIR_NONE;
      stale_hold[z]   = 1'b1;
    end else if (stale_hold[z] && !hot) begin
      release_zone(z);
      return;
    end else if (hot || cool) begin
      if (hot) stale_hold[z] = 1'b0;
      now           = hot ? DIR_FALL : DIR_RISE;
      step_count[z] = (direction[z] == now) ? step_count[z] + 1 : 1;
      direction[z]  = now;
      if (step_count[z] >= steps_us) begin
        step_count[z] = 0;
        if (hot) begin
          falls++;
          value           = (zone_ceiling[z] < step) ? 0 : zone_ceiling[z] - step;
          zone_ceiling[z] = (value < cfg.floor_code) ? cfg.floor_code : value;
        end else if (zone_ceiling[z] + step > NO_LIMIT) begin
          rises++;
          release_zone(z);
          return;
        end else begin
          rises++;
          value           = zone_ceiling[z] + step;
          zone_ceiling[z] = (value < cfg.floor_code) ? cfg.floor_code : value;
        end
      end
    end else begin
      step_count[z] = 0;
      direction[z]  = DIR_NONE;
    end

    if (zone_ceiling[z] < cfg.floor_code) begin
      zone_ceiling[z] = cfg.floor_code;
    end
  endfunction

  // --------------------------------------------------------------------------
  // One cycle
  // --------------------------------------------------------------------------
  // valid and codes are the sensor pins of cycle k, fcode_ack the
  // sequencer's acknowledged codes, commit the epoch boundary.
  function void step(bit [SENSORS-1:0] valid, int codes[SENSORS], bit us_tick,
                     int fcode_ack[CLUSTERS], bit commit);
    int stale_limit;
    int trip_limit;
    int best;
    int highest_ack;
    int chosen;

    entered_any = 1'b0;
    trip_limit  = (cfg.trip_count == 0) ? 1 : cfg.trip_count;

    // Trip count of the samples of cycle k - 1
    for (int s = 0; s < SENSORS; s++) begin
      if (sampled[s]) begin
        if (!in_zone(s) || sample_code[s] < cfg.trip) begin
          run[s] = 0;
        end else if (sample_stale[s]) begin
          run[s] = 1;
        end else if (run[s] < RUN_MAX) begin
          run[s]++;
        end
        if (in_zone(s) && sample_code[s] >= cfg.trip && run[s] >= trip_limit && !tripped) begin
          tripped = 1'b1;
          raise(0, s, sample_code[s]);
        end
      end
    end

    // Evaluation of the snapshot taken in cycle k - 1
    if (eval_due) begin
      highest_ack = 0;
      for (int c = 0; c < CLUSTERS; c++) begin
        if (fcode_ack[c] > highest_ack) highest_ack = fcode_ack[c];
      end
      for (int z = 0; z < ZONES; z++) begin
        evaluate(z, (z == UNCORE) ? highest_ack : fcode_ack[z]);
      end
      for (int c = 0; c < CLUSTERS; c++) begin
        ceiling[c] = (zone_ceiling[c] < zone_ceiling[UNCORE]) ? zone_ceiling[c] :
                                                                zone_ceiling[UNCORE];
      end
      eval_due = 1'b0;
    end
    if (show_due) begin
      for (int z = 0; z < ZONES; z++) begin
        zone_temp[z]  = snap_temp[z];
        zone_stale[z] = snap_stale[z];
      end
      show_due = 1'b0;
      eval_due = 1'b1;
    end

    // Snapshot with the codes and flags of cycle k
    if (us_tick) begin
      for (int z = 0; z < ZONES; z++) begin
        best              = -1;
        snap_monitored[z] = 1'b0;
        for (int s = 0; s < SENSORS; s++) begin
          if (zone_map[s] == z) begin
            snap_monitored[z] = 1'b1;
            if (fresh[s] && code[s] > best) begin
              best = code[s];
            end
          end
        end
        if (best >= 0) begin
          snap_temp[z] = best;
        end
        became_stale[z] = snap_monitored[z] && best < 0 && !snap_stale[z];
        snap_stale[z]   = snap_monitored[z] && best < 0;
      end
      show_due = 1'b1;
    end

    // Samples and ages of cycle k
    stale_limit = (cfg.stale_us == 0) ? 1 : cfg.stale_us;
    for (int s = 0; s < SENSORS; s++) begin
      sampled[s] = valid[s];
      if (valid[s]) begin
        sample_code[s]  = codes[s];
        sample_stale[s] = !fresh[s];
        code[s]         = codes[s];
        fresh[s]        = 1'b1;
        age[s]          = 0;
      end else if (us_tick && fresh[s]) begin
        if (age[s] < 255) age[s]++;
        if (age[s] >= stale_limit) begin
          fresh[s] = 1'b0;
        end
      end
    end

    // Event of cycle k + 1. An event the log did not take in cycle k is
    // presented again and nothing new is chosen.
    chosen = -1;
    if (!event_valid || event_ready) begin
      event_valid = 1'b0;
      for (int n = 0; n < SLOTS && chosen < 0; n++) begin
        if (slot_pending[n]) begin
          chosen = n;
        end
      end
    end
    if (chosen >= 0) begin
      slot_pending[chosen] = 1'b0;
      event_valid          = 1'b1;
      event_index          = slot_index[chosen];
      event_data           = slot_data[chosen];
      if (chosen == 0) begin
        event_code = 'h51;
      end else begin
        case ((chosen - 1) % 3)
          SLOT_STALE:    event_code = 'h53;
          SLOT_THROTTLE: event_code = 'h50;
          default:       event_code = 'h52;
        endcase
      end
    end

    // The trip shows at the pin one cycle after it is counted
    shutdown = tripped;

    if (commit && staged != null) begin
      cfg    = staged;
      staged = null;
    end
  endfunction
endclass
