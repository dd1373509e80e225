// ============================================================================
// lyr_model_droop.svh : reference model of the droop unit
// ============================================================================

// ----------------------------------------------------------------------------
// Configuration seen by the droop unit
// ----------------------------------------------------------------------------
class droop_config;
  bit stretch;
  bit throttle;
  int thresh;
  int hyst;
  int level;
  int oc_level;
  int hold;
  int ramp;
  int bridge_level;

  // Register reset values
  function new();
    stretch      = 1'b1;
    throttle     = 1'b1;
    thresh       = 'h10;
    hyst         = 'h4;
    level        = 'h4;
    oc_level     = 'h6;
    hold         = 'h40;
    ramp         = 'h20;
    bridge_level = 'h4;
  endfunction

  function droop_config copy();
    droop_config other;
    other              = new();
    other.stretch      = stretch;
    other.throttle     = throttle;
    other.thresh       = thresh;
    other.hyst         = hyst;
    other.level        = level;
    other.oc_level     = oc_level;
    other.hold         = hold;
    other.ramp         = ramp;
    other.bridge_level = bridge_level;
    return other;
  endfunction

  // Register images, in the layout of the register map
  function bit [31:0] mode_bits();
    return {26'h0, throttle, stretch, 4'h0};
  endfunction

  function bit [31:0] droop_cfg_word();
    return {9'h0, oc_level[2:0], 1'b0, level[2:0], 2'h0, hyst[5:0], 2'h0, thresh[5:0]};
  endfunction

  function bit [31:0] droop_time_word();
    return {ramp[15:0], hold[15:0]};
  endfunction
endclass

// ----------------------------------------------------------------------------
// Droop detection, throttle ramp and merge, stepped once per clock cycle
// ----------------------------------------------------------------------------
// The state held between steps is that of the present cycle k. A step takes
// the pins of cycle k and forms the state of cycle k + 1.
class droop_model;
  localparam int CLUSTERS = 8;
  localparam int COUNT_MAX = 'hFFFF;
  localparam int MARGIN_RESET = 63;

  droop_config cfg;
  droop_config staged;

  // Per cluster, cycle k
  int  margin_reg [CLUSTERS];
  bit  active     [CLUSTERS];
  int  run_length [CLUSTERS];
  int  hold_cycles[CLUSTERS];
  int  level      [CLUSTERS];
  int  ramp_left  [CLUSTERS];
  bit  stretch    [CLUSTERS];
  int  throttle   [CLUSTERS];
  int  count      [CLUSTERS];
  bit  pending    [CLUSTERS];
  bit  oc_reg;

  // Event presented in cycle k, and the log's ready of cycle k
  bit  event_valid;
  int  event_index;
  int  event_data;
  bit  event_ready;

  // Starts of the last step, for the interrupt
  bit  started_any;
  int  starts;
  int  ends;

  function new();
    cfg    = new();
    staged = null;
    reset();
  endfunction

  function void reset();
    // The registered code leaves reset at the top of its range, so that a
    // reset never starts a droop by itself
    for (int c = 0; c < CLUSTERS; c++) begin
      margin_reg[c]  = MARGIN_RESET;
      active[c]      = 1'b0;
      run_length[c]  = 0;
      hold_cycles[c] = 0;
      level[c]       = 0;
      ramp_left[c]   = 0;
      stretch[c]     = 1'b0;
      throttle[c]    = 0;
      count[c]       = 0;
      pending[c]     = 1'b0;
    end
    oc_reg      = 1'b0;
    event_valid = 1'b0;
    event_index = 0;
    event_data  = 0;
    event_ready = 1'b1;
    started_any = 1'b0;
    starts      = 0;
    ends        = 0;
    cfg         = new();
    staged      = null;
  endfunction

  // New settings wait for the commit, and are seen from the cycle after the
  // epoch boundary
  function void stage(droop_config next);
    staged = next.copy();
  endfunction

  function void apply_staged();
    if (staged != null) begin
      cfg    = staged;
      staged = null;
    end
  endfunction

  // One cycle. margin holds the pin codes of cycle k, oc_alert the compute
  // alert pin, bridge the sequencer's requests.
  function void step(int margin[CLUSTERS], bit oc_alert, bit [CLUSTERS-1:0] bridge);
    bit start;
    bit finish;
    bit next_active;
    int hold_sum;
    int ramp;
    int chosen;
    int oc_part;
    int bridge_part;

    ramp        = (cfg.ramp == 0) ? 1 : cfg.ramp;
    hold_sum    = cfg.thresh + cfg.hyst;
    started_any = 1'b0;
    oc_part     = oc_reg ? cfg.oc_level : 0;

    for (int c = 0; c < CLUSTERS; c++) begin
      start  = !active[c] && margin_reg[c] < cfg.thresh;
      finish = active[c] && margin_reg[c] >= hold_sum && run_length[c] >= hold_cycles[c];
      next_active = start || (active[c] && !finish);

      if (start) begin
        hold_cycles[c] = cfg.hold;
        starts++;
        started_any = 1'b1;
        if (count[c] < COUNT_MAX) begin
          count[c]++;
        end
      end
      if (finish) begin
        ends++;
      end

      // Level and ramp
      if (!cfg.throttle) begin
        level[c]     = 0;
        ramp_left[c] = 0;
      end else if (next_active) begin
        level[c]     = cfg.level;
        ramp_left[c] = 0;
      end else if (finish) begin
        ramp_left[c] = ramp;
      end else if (level[c] > 0 && ramp_left[c] <= 1) begin
        level[c]--;
        ramp_left[c] = ramp;
      end else if (level[c] > 0) begin
        ramp_left[c]--;
      end else begin
        level[c]     = 0;
        ramp_left[c] = 0;
      end

      // Pins of cycle k + 1
      stretch[c]  = next_active && cfg.stretch;
      bridge_part = bridge[c] ? cfg.bridge_level : 0;
      throttle[c] = level[c];
      if (oc_part > throttle[c]) throttle[c] = oc_part;
      if (bridge_part > throttle[c]) throttle[c] = bridge_part;

      active[c]     = next_active;
      run_length[c] = next_active ? run_length[c] + 1 : 0;
      if (start) begin
        pending[c] = 1'b1;
      end
    end

    // One event a cycle, lowest cluster first. An event the log did not
    // take is presented again and nothing new is chosen.
    chosen = -1;
    if (!event_valid || event_ready) begin
      event_valid = 1'b0;
      for (int c = 0; c < CLUSTERS && chosen < 0; c++) begin
        if (pending[c]) begin
          chosen = c;
        end
      end
    end
    if (chosen >= 0) begin
      pending[chosen] = 1'b0;
      event_valid     = 1'b1;
      event_index     = chosen;
      event_data      = count[chosen];
    end

    // Registers of cycle k + 1
    for (int c = 0; c < CLUSTERS; c++) begin
      margin_reg[c] = margin[c];
    end
    oc_reg = oc_alert;
  endfunction
endclass
