// ============================================================================
// tests_droop.svh : top-level tests of the droop unit
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int DRP_EPOCH_US    = 20;
localparam int DRP_QUIET       = 'h100;
localparam int DRP_SAFE_FCODE  = 64;
localparam int DRP_SAFE_VCODE  = 60;
localparam int DRP_GUARD_C     = 20;
localparam int DRP_GUARD_U     = 4;
localparam int DRP_UNCORE_SEL  = 10;
localparam int DRP_SLEW        = 7;
localparam int DRP_HEALTHY     = 40;
localparam int DRP_OC_FCODE    = 100;
localparam int DRP_MAX_REPORTS = 20;

// ============================================================================
// Reference model and monitor
// ============================================================================
droop_model  drp_model;
droop_config drp_cfg;
bit          drp_monitor_on;
bit          drp_defer_check_on;
int          drp_mode;
int          drp_mismatches;
longint      drp_compares;
longint      drp_cycle;
longint      drp_epoch_last;
logic [NUM_CLUSTERS-1:0] drp_req_last;
bit          drp_active_last [NUM_CLUSTERS];
int          drp_deferrals;

// Plant knobs by cluster index, since generate blocks take constant indices
bit  drp_force     [NUM_CLUSTERS];
int  drp_code      [NUM_CLUSTERS];
int  drp_offset    [NUM_CLUSTERS];
int  drp_noise     [NUM_CLUSTERS];
real drp_burst_a   [NUM_CLUSTERS];
int  drp_burst_n   [NUM_CLUSTERS];
int  drp_burst_seq [NUM_CLUSTERS];

for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_drp_knob
  always @* begin
    u_plant.g_cluster[c].u_cluster.margin_force     = drp_force[c];
    u_plant.g_cluster[c].u_cluster.margin_code      = drp_code[c];
    u_plant.g_cluster[c].u_cluster.margin_offset    = drp_offset[c];
    u_plant.g_cluster[c].u_cluster.margin_noise_lsb = drp_noise[c];
  end

  always @(drp_burst_seq[c]) begin
    u_plant.g_cluster[c].u_cluster.local_burst(drp_burst_a[c], drp_burst_n[c]);
  end
end

initial begin
  drp_model          = new();
  drp_cfg            = new();
  drp_monitor_on     = 1'b0;
  drp_defer_check_on = 1'b0;
  drp_mode           = MODE_FIXED;
  drp_mismatches     = 0;
  drp_compares       = 0;
  drp_cycle          = 0;
  drp_epoch_last     = -1;
  drp_req_last       = '0;
  drp_deferrals      = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    drp_force[c]       = 1'b0;
    drp_code[c]        = DRP_HEALTHY;
    drp_offset[c]      = 0;
    drp_noise[c]       = 0;
    drp_burst_a[c]     = 0.0;
    drp_burst_n[c]     = 0;
    drp_burst_seq[c]   = 0;
    drp_active_last[c] = 1'b0;
  end
end

task automatic drp_mismatch(input string msg);
  drp_mismatches++;
  if (drp_mismatches <= DRP_MAX_REPORTS) begin
    error($sformatf("droop model: cycle %0d: %s", drp_cycle, msg));
  end else begin
    error_count++;
  end
endtask

// Active configuration on the link against the model, so that a commit seen
// at a different cycle shows up as such and not as a string of pin mismatches
task automatic drp_compare_config();
  if (u_dut.cfg_bus.droop_cfg.resp.stretch !== drp_model.cfg.stretch ||
      u_dut.cfg_bus.droop_cfg.resp.throttle !== drp_model.cfg.throttle ||
      int'(u_dut.cfg_bus.droop_cfg.thresh) != drp_model.cfg.thresh ||
      int'(u_dut.cfg_bus.droop_cfg.hyst) != drp_model.cfg.hyst ||
      int'(u_dut.cfg_bus.droop_cfg.level) != drp_model.cfg.level ||
      int'(u_dut.cfg_bus.droop_cfg.hold) != drp_model.cfg.hold ||
      int'(u_dut.cfg_bus.droop_cfg.ramp) != drp_model.cfg.ramp ||
      int'(u_dut.cfg_bus.droop_cfg.oc_level) != drp_model.cfg.oc_level ||
      int'(u_dut.cfg_bus.dvfs_cfg.bridge_level) != drp_model.cfg.bridge_level) begin
    drp_mismatch($sformatf("active droop settings 0x%0h differ from the model's", u_dut.cfg_bus.droop_cfg));
  end
endtask

task automatic drp_compare();
  drp_compares++;
  drp_compare_config();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (stretch_req[c] !== drp_model.stretch[c]) begin
      drp_mismatch($sformatf("cluster %0d stretch_req %b, model %0b", c, stretch_req[c],
                             drp_model.stretch[c]));
    end
    if (throttle_level[c] !== THROTTLE_W'(drp_model.throttle[c])) begin
      drp_mismatch($sformatf("cluster %0d throttle_level %0d, model %0d", c, throttle_level[c],
                             drp_model.throttle[c]));
    end
    if (u_dut.droop_bus.droop_active[c] !== drp_model.active[c]) begin
      drp_mismatch($sformatf("cluster %0d droop_active %b, model %0b", c,
                             u_dut.droop_bus.droop_active[c], drp_model.active[c]));
    end
    if (int'(u_dut.stat_bus.droop_count[c]) != drp_model.count[c]) begin
      drp_mismatch($sformatf("cluster %0d DROOP_COUNT %0d, model %0d", c,
                             u_dut.stat_bus.droop_count[c], drp_model.count[c]));
    end
  end
  if (u_dut.event_bus.ev_droop.valid !== drp_model.event_valid) begin
    drp_mismatch($sformatf("droop event valid %b, model %0b (model cluster %0d)",
                           u_dut.event_bus.ev_droop.valid, drp_model.event_valid,
                           drp_model.event_index));
  end else if (drp_model.event_valid &&
               (u_dut.event_bus.ev_droop.code !== EV_DROOP ||
                int'(u_dut.event_bus.ev_droop.index) != drp_model.event_index ||
                int'(u_dut.event_bus.ev_droop.data) != drp_model.event_data)) begin
    drp_mismatch($sformatf("droop event code 0x%02h index %0d data %0d, model index %0d data %0d",
                           u_dut.event_bus.ev_droop.code, u_dut.event_bus.ev_droop.index,
                           u_dut.event_bus.ev_droop.data, drp_model.event_index,
                           drp_model.event_data));
  end
endtask

// An increase may start only when droop was inactive in the cycle before
task automatic drp_check_deferral();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (freq_req[c] === 1'b1 && !drp_req_last[c] &&
        freq_code[c] > u_dut.dvfs_bus.fcode_ack[c]) begin
      if (drp_active_last[c]) begin
        drp_mismatch($sformatf("cluster %0d increase to %0d started while droop was active", c,
                               freq_code[c]));
      end
    end
    if (freq_req[c] !== 1'b1 && drp_active_last[c] && u_dut.grant_bus.grant[c] >
        u_dut.dvfs_bus.fcode_ack[c] && u_dut.dvfs_bus.clk_busy[c] !== 1'b1) begin
      drp_deferrals++;
    end
  end
endtask

// Pins of cycle k are read at the rising edge that ends it, before any flop
// moves. Tests drive overrides at the falling edge, and a read there would race
// them, so that one simulator sees an alert a cycle before another.
always @(posedge clk) drp_cycle <= current_cycle();

always @(posedge clk) begin
  int margin [NUM_CLUSTERS];
  if (drp_monitor_on) begin
    if (rst_n !== 1'b1) begin
      drp_model.reset();
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        drp_active_last[c] = 1'b0;
      end
      drp_req_last = '0;
    end else begin
      if (u_dut.cfg_bus.commit === 1'b1) begin
        if (drp_epoch_last != drp_cycle - 1) begin
          drp_mismatch("commit strobe not in the cycle after an epoch tick");
        end
        drp_model.apply_staged();
      end
      if (u_dut.tick_bus.epoch_tick === 1'b1) begin
        drp_epoch_last = drp_cycle;
      end
      drp_compare();
      if (drp_defer_check_on) begin
        drp_check_deferral();
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        margin[c]          = int'(tmargin[c]);
        drp_active_last[c] = drp_model.active[c];
      end
      drp_req_last = freq_req;
      drp_model.event_ready = (u_dut.event_bus.ready_droop === 1'b1);
      drp_model.step(margin, oc_alert[RAIL_COMPUTE] === 1'b1, u_dut.droop_bus.bridge_req);
    end
  end
end

// ============================================================================
// Setup
// ============================================================================
// Arms the model and resets the block, so that the model sees every cycle.
// A healthy start holds every code above the threshold through the reset.
task automatic drp_start(input bit healthy = 1'b1);
  if (healthy) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      drp_code[c]  = DRP_HEALTHY;
      drp_force[c] = 1'b1;
    end
  end
  drp_cfg  = new();
  drp_mode = MODE_FIXED;
  fork
    reset_dut();
    begin
      wait (rst_n === 1'b0);
      drp_monitor_on = 1'b1;
    end
  join
  u_plant.u_invariants.forget_outstanding();
endtask

// Pin code of a cluster from the next cycle on. These return at the rising
// edge that starts that cycle, because an APB transfer begun in the falling
// edge's time step would race the testbench's bus idling.
task automatic drp_drive(input int cluster, input int code);
  @(negedge clk);
  drp_code[cluster]  = code;
  drp_force[cluster] = 1'b1;
  @(posedge clk);
endtask

task automatic drp_drive_all(input int code);
  @(negedge clk);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    drp_code[c]  = code;
    drp_force[c] = 1'b1;
  end
  @(posedge clk);
endtask

task automatic drp_release_all();
  @(negedge clk);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    drp_force[c] = 1'b0;
  end
  @(posedge clk);
endtask

task automatic drp_local_burst(input int cluster, input real amps, input int cycles);
  drp_burst_a[cluster] = amps;
  drp_burst_n[cluster] = cycles;
  drp_burst_seq[cluster]++;
endtask

task automatic drp_write(input droop_config next);
  apb_write_ok(ADDR_MODE, next.mode_bits() | 32'(drp_mode));
  apb_write_ok(ADDR_DROOP_CFG, next.droop_cfg_word());
  apb_write_ok(ADDR_DROOP_TIME, next.droop_time_word());
  apb_write_ok(ADDR_QUIET, (32'(next.bridge_level) << 16) | 32'(DRP_QUIET));
endtask

// The model takes the staged settings at the commit strobe. A commit still
// pending is let through first, so that it cannot take half the writes.
task automatic drp_commit(input droop_config next);
  logic [31:0] status;
  do apb_read_ok(ADDR_STATUS, status); while (status[STATUS_COMMIT_PENDING]);
  drp_write(next);
  drp_model.stage(next);
  commit_and_wait();
  drp_cfg = next.copy();
endtask

function automatic droop_config drp_settings(input int thresh, input int hyst, input int level,
                                             input int hold, input int ramp,
                                             input int oc_level = 6, input int bridge = 4);
  droop_config next;
  next              = new();
  next.thresh       = thresh;
  next.hyst         = hyst;
  next.level        = level;
  next.hold         = hold;
  next.ramp         = ramp;
  next.oc_level     = oc_level;
  next.bridge_level = bridge;
  return next;
endfunction

task automatic drp_write_fixed(input int code);
  apb_write_ok(ADDR_FIXED0, {4{8'(code)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(code)}});
endtask

// Tables, safe point and rails as the plant expects them, droop settings and
// the fixed point, all in one commit
task automatic drp_prepare(input droop_config settings, input int fixed_code = 200,
                           input int oc_fcode = DRP_OC_FCODE);
  program_vf_tables(default_vf_table(), default_vf_table());
  set_safe(FCODE_W'(DRP_SAFE_FCODE), VCODE_W'(DRP_SAFE_VCODE), VCODE_W'(DRP_SAFE_VCODE));
  apb_write_ok(ADDR_RAIL_CFG, {4'(DRP_SLEW), 4'(DRP_SLEW), 3'b0, 5'(DRP_UNCORE_SEL),
                               8'(DRP_GUARD_U), 8'(DRP_GUARD_C)});
  apb_write_ok(ADDR_TIMEBASE, (32'(DRP_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_TELEM_CFG, {8'h0, 8'h8, 8'(oc_fcode), 8'h4});
  drp_write_fixed(fixed_code);
  drp_commit(settings);
  u_plant.u_invariants.drain_cycles = 16 * 'h1000;

  // Sensors in no zone, so that the thermal ceilings stay open
  for (int s = 0; s < NUM_SENSORS; s++) begin
    apb_write_ok(word(ADDR_ZONE_MAP0, s), 32'hF);
  end
endtask

// No clock request or regulator command for a while
task automatic drp_wait_settled(input longint limit_cycles = 600_000);
  longint start;
  int     calm;
  start = cycle_count;
  calm  = 0;
  while (calm < 2000 && cycle_count - start < limit_cycles) begin
    @(posedge clk);
    if (freq_req == '0 && reg_cmd_valid == '0 && u_dut.dvfs_bus.rail_busy == '0) begin
      calm++;
    end else begin
      calm = 0;
    end
  end
  if (calm < 2000) error($sformatf("no settled state within %0d cycles", limit_cycles));
endtask

task automatic drp_enable();
  enable_and_wait_running();
  u_plant.u_invariants.arm();
  drp_wait_settled();
endtask

// Model comparisons made, and the plant's own checks
task automatic drp_finish(input longint min_compares = 1000);
  if (drp_compares < min_compares) begin
    error($sformatf("only %0d droop comparisons made", drp_compares));
  end
  if (u_plant.u_invariants.total_violations() != 0) begin
    error("plant invariant violated");
  end
  note($sformatf("droop checks: %0d cycles compared, %0d mismatches, %0d crossings, %0d starts",
                 drp_compares, drp_mismatches, u_droop_check.crossings, drp_model.starts));
endtask

// DROOP_STATUS and THROTTLE
task automatic drp_read_status(output logic [31:0] status, output logic [31:0] throttle);
  apb_read_ok(ADDR_DROOP_STATUS, status);
  apb_read_ok(ADDR_THROTTLE, throttle);
endtask

task automatic drp_expect_count(input int cluster, input int expected);
  logic [31:0] data;
  apb_read_ok(word(ADDR_DROOP_COUNT0, cluster / 2), data);
  if (int'(data[16*(cluster%2)+:16]) != expected) begin
    error($sformatf("cluster %0d DROOP_COUNT %0d, expected %0d", cluster, data[16*(cluster%2)+:16],
                    expected));
  end
endtask

// Waits for a pin condition of one cluster, at most limit cycles; returns the
// cycle it was first seen in, or -1
task automatic drp_wait_stretch(input int cluster, input bit value, input int limit,
                                output longint seen);
  seen = -1;
  for (int n = 0; n < limit && seen < 0; n++) begin
    @(negedge clk);
    if (stretch_req[cluster] === value) begin
      seen = drp_cycle;
    end
  end
endtask

// ============================================================================
// Directed tests
// ============================================================================
// Threshold and hysteresis boundaries, latency of every output, interrupt
task automatic test_droop_hysteresis_boundary();
  droop_config settings;
  logic [31:0] status;
  logic [31:0] throttle;
  logic [31:0] irq_status;
  longint      crossing_cycle;
  longint      seen;

  drp_start();
  drp_drive_all(DRP_HEALTHY);
  settings = drp_settings(20, 5, 5, 10, 3, 2, 4);
  drp_commit(settings);
  wait_cycles(50);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  // At the threshold: no droop
  drp_drive(2, 20);
  wait_cycles(30);
  drp_read_status(status, throttle);
  if (status[15:0] != 16'h0) error($sformatf("DROOP_STATUS 0x%04h with the code at the threshold",
                                             status[15:0]));

  // One below: stretch in the second cycle, interrupt in the third
  drp_drive(2, 19);
  crossing_cycle = current_cycle();
  fork
    drp_wait_stretch(2, 1'b1, 8, seen);
    read_at(crossing_cycle + 2, ADDR_IRQ_STATUS, irq_status);
  join
  @(posedge clk);
  if (seen != crossing_cycle + 2) error($sformatf("stretch in cycle %0d, crossing in %0d", seen, crossing_cycle));
  if (irq_status[IRQ_BIT_DROOP]) error("IRQ_STATUS.DROOP set two cycles after the crossing");
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_BIT_DROOP]) error("IRQ_STATUS.DROOP not set after a droop start");

  // Just under the end level: droop holds past the hold time
  drp_drive(2, 24);
  wait_cycles(60);
  drp_read_status(status, throttle);
  if (status[2] !== 1'b1 || status[8+2] !== 1'b1 || throttle[8:6] != 3'd5) begin
    error($sformatf("droop ended below THRESH + HYST (DROOP_STATUS 0x%04h THROTTLE 0x%06h)",
                    status[15:0], throttle[23:0]));
  end

  // At the end level: ends, then ramps 5 to 0 one level per 3 cycles
  drp_drive(2, 25);
  crossing_cycle = current_cycle();
  drp_wait_stretch(2, 1'b0, 8, seen);
  if (seen != crossing_cycle + 2) error($sformatf("stretch fell in cycle %0d, code at the end level in %0d",
                                         seen, crossing_cycle));
  wait_cycles(5 * 3 + 4);
  drp_read_status(status, throttle);
  if (status[15:0] != 16'h0 || throttle[23:0] != 24'h0) begin
    error($sformatf("after the ramp DROOP_STATUS 0x%04h THROTTLE 0x%06h", status[15:0],
                    throttle[23:0]));
  end
  drp_expect_count(2, 1);

  // The same on every cluster at once: one count each, events in order
  drp_drive_all(3);
  wait_cycles(40);
  drp_drive_all(DRP_HEALTHY);
  wait_cycles(60);
  for (int c = 0; c < NUM_CLUSTERS; c++) drp_expect_count(c, (c == 2) ? 2 : 1);
  drp_finish(200);
endtask

// Stretch lasts exactly max(1, DROOP_HOLD) cycles after a one-cycle dip
task automatic test_droop_hold_boundary();
  int          holds [5] = '{0, 1, 2, 7, 40};
  droop_config settings;
  longint      rise;
  longint      fall;
  int          width;

  drp_start();
  drp_drive_all(DRP_HEALTHY);
  foreach (holds[n]) begin
    settings = drp_settings(20, 2, 3, holds[n], 2);
    drp_commit(settings);
    for (int c = 0; c < NUM_CLUSTERS; c += 3) begin
      @(negedge clk);
      drp_code[c]  = 10;
      drp_force[c] = 1'b1;
      @(negedge clk);
      drp_code[c] = DRP_HEALTHY;
      drp_wait_stretch(c, 1'b1, 6, rise);
      drp_wait_stretch(c, 1'b0, holds[n] + 8, fall);
      width = int'(fall - rise);
      if (rise < 0 || fall < 0 || width != ((holds[n] > 1) ? holds[n] : 1)) begin
        error($sformatf("hold %0d, cluster %0d: stretch %0d cycles", holds[n], c, width));
      end
      wait_cycles(20);
    end
  end

  // A hold written during a droop applies to the next one
  settings = drp_settings(20, 2, 3, 30, 2);
  drp_commit(settings);
  drp_drive(5, 10);
  settings.hold = 5;
  drp_write(settings);
  drp_model.stage(settings);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(negedge clk); while (drp_model.staged != null);
  drp_drive(5, DRP_HEALTHY);
  wait_cycles(200);
  drp_finish(200);
endtask

// Ramp timing at the pins for several intervals, and a droop inside a ramp
task automatic test_droop_ramp_timing();
  int          ramps [4] = '{0, 1, 3, 17};
  droop_config settings;
  longint      fall;
  int          interval;
  int          expected;

  drp_start();
  drp_drive_all(DRP_HEALTHY);
  foreach (ramps[n]) begin
    settings = drp_settings(20, 2, 7, 4, ramps[n], 1, 1);
    drp_commit(settings);
    interval = (ramps[n] == 0) ? 1 : ramps[n];
    drp_drive(4, 5);
    wait_cycles(10);
    drp_drive(4, DRP_HEALTHY);
    drp_wait_stretch(4, 1'b0, 20, fall);
    for (int k = 0; k <= 7 * interval + 2; k++) begin
      expected = 7 - k / interval;
      if (expected < 0) expected = 0;
      if (int'(throttle_level[4]) != expected) begin
        error($sformatf("ramp %0d: %0d cycles after the end, level %0d, expected %0d",
                        ramps[n], k, throttle_level[4], expected));
      end
      @(negedge clk);
    end
    @(posedge clk);
  end

  // A new droop halfway down returns to the level at once
  settings = drp_settings(20, 2, 6, 4, 10, 1, 1);
  drp_commit(settings);
  drp_drive(1, 5);
  wait_cycles(10);
  drp_drive(1, DRP_HEALTHY);
  wait_cycles(35);
  drp_drive(1, 5);
  wait_cycles(2);
  @(negedge clk);
  if (throttle_level[1] != 3'd6) error($sformatf("level %0d after a droop in the ramp",
                                                 throttle_level[1]));
  drp_drive(1, DRP_HEALTHY);
  wait_cycles(100);
  drp_finish(200);
endtask

// Commits that change the response while droop is active or ramping
task automatic test_droop_mode_commit_active();
  droop_config settings;
  longint      boundary;

  drp_start();
  drp_drive_all(DRP_HEALTHY);
  settings = drp_settings(24, 4, 5, 20, 40, 1, 1);
  drp_commit(settings);

  // Droop held on clusters 0 to 3, a ramp under way on 4 to 7
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    drp_code[c]  = 8;
    drp_force[c] = 1'b1;
  end
  wait_cycles(30);
  for (int c = 4; c < NUM_CLUSTERS; c++) drp_code[c] = DRP_HEALTHY;

  // Stretch off, level up
  settings.stretch = 1'b0;
  settings.level   = 7;
  drp_write(settings);
  drp_model.stage(settings);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(negedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  boundary = drp_cycle;
  @(negedge clk);
  if (stretch_req[3:0] !== 4'hF) error("stretch fell before the second cycle after the commit");
  @(negedge clk);
  if (stretch_req[3:0] !== 4'b0) error("stretch still high in the second cycle after the commit");
  if (u_dut.droop_bus.droop_active[3:0] !== 4'hF) error("droop ended at a stretch-off commit");
  @(posedge clk);
  wait_cycles(20);

  // Throttle off, then back on with droop still active
  settings.throttle = 1'b0;
  drp_commit(settings);
  wait_cycles(20);
  settings.throttle = 1'b1;
  settings.stretch  = 1'b1;
  settings.level    = 2;
  drp_commit(settings);
  wait_cycles(20);

  // A threshold commit that ends droop on clusters whose code sits between
  for (int c = 0; c < 4; c++) drp_code[c] = 30;
  settings.thresh = 20;
  settings.hyst   = 6;
  drp_commit(settings);
  wait_cycles(300);

  // Stretch switched on while a droop is already active
  settings.stretch = 1'b0;
  drp_commit(settings);
  drp_drive(6, 3);
  wait_cycles(10);
  settings.stretch = 1'b1;
  settings.hold    = 1000;
  drp_commit(settings);
  wait_cycles(20);
  if (stretch_req[6] !== 1'b1) error("stretch not raised by a commit during droop");
  drp_drive_all(DRP_HEALTHY);
  wait_cycles(2000);
  drp_finish(1000);
endtask

// Increases wait for the droop to end; decreases do not
task automatic test_droop_deferral();
  droop_config settings;
  logic [31:0] acks [2];
  int          held_code;

  drp_start();
  settings = drp_settings(24, 4, 3, 40, 10);
  drp_prepare(settings, 120);
  drp_enable();
  drp_defer_check_on = 1'b1;

  // Cluster 3 stays in droop while every cluster is raised
  drp_drive(3, 10);
  wait_cycles(10);
  held_code = int'(u_dut.dvfs_bus.fcode_ack[3]);
  drp_write_fixed(200);
  commit_and_wait();
  drp_wait_settled();
  apb_read_ok(ADDR_FCODE_ACK0, acks[0]);
  apb_read_ok(ADDR_FCODE_ACK1, acks[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (c == 3 && int'(acks[c/4][8*(c%4)+:8]) != held_code) begin
      error($sformatf("cluster 3 moved from %0d to %0d during droop", held_code,
                      acks[c/4][8*(c%4)+:8]));
    end
    if (c != 3 && acks[c/4][8*(c%4)+:8] != 8'd200) begin
      error($sformatf("cluster %0d at %0d, expected 200", c, acks[c/4][8*(c%4)+:8]));
    end
  end

  // A decrease goes ahead during droop
  drp_write_fixed(100);
  commit_and_wait();
  drp_wait_settled();
  apb_read_ok(ADDR_FCODE_ACK0, acks[0]);
  if (acks[0][31:24] != 8'd100) error($sformatf("cluster 3 at %0d after a decrease in droop",
                                                acks[0][31:24]));

  // Released: the increase follows
  drp_write_fixed(200);
  commit_and_wait();
  wait_cycles(2000);
  drp_release_all();
  drp_wait_settled();
  apb_read_ok(ADDR_FCODE_ACK0, acks[0]);
  if (acks[0][31:24] != 8'd200) error($sformatf("cluster 3 at %0d after the droop ended",
                                                acks[0][31:24]));
  if (drp_deferrals == 0) error("no deferred increase was seen");
  drp_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Droop around a divider hop
// ----------------------------------------------------------------------------
// The compute alert lowers every grant to half the VCO code, which the
// sequencer reaches by a hop. Cluster 2 sees a droop placed against the hop
// of its own clock: a few cycles before the request, halfway through the hop,
// or in the cycle of the acknowledge.
localparam int DRP_HOP_CLUSTER = 2;
localparam int DRP_HOP_CYCLES = 24;

task automatic drp_alert_pulse(input int cycles);
  @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b1;
  repeat (cycles) @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b0;
endtask

task automatic test_droop_hop(input string placement);
  droop_config settings;
  longint      alert;
  longint      request;
  longint      ack;
  longint      crossing;
  int          delay;
  int          hops_before;

  set_max_cycles(4_000_000);
  drp_start();
  settings = drp_settings(24, 4, 5, 12, 4, 1, 3);
  drp_prepare(settings, 200);
  for (int c = 0; c < NUM_CLUSTERS; c++) seq_hop_cycles[c] = DRP_HOP_CYCLES;
  drp_enable();

  // First alert: time from the pin to the hop request
  alert = drp_cycle + 1;
  fork
    drp_alert_pulse(20);
  join_none
  do @(negedge clk); while (freq_req[DRP_HOP_CLUSTER] !== 1'b1);
  request = drp_cycle;
  delay   = int'(request - alert);
  do @(negedge clk); while (freq_ack[DRP_HOP_CLUSTER] !== 1'b1);
  if (u_dut.dvfs_bus.fcode_ack[DRP_HOP_CLUSTER] != DRP_OC_FCODE) begin
    wait_cycles(4);
  end
  drp_wait_settled();
  wait_us(20);
  drp_wait_settled();
  note($sformatf("alert to hop request: %0d cycles", delay));

  // Second alert with the droop placed against it
  hops_before = u_plant.g_cluster[DRP_HOP_CLUSTER].u_clkgen.hop_count;
  case (placement)
    "before": begin
      fork
        drp_alert_pulse(20);
      join_none
      wait_cycles(delay - 4);
      drp_drive(DRP_HOP_CLUSTER, 6);
      crossing = current_cycle();
    end
    "during": begin
      fork
        drp_alert_pulse(20);
      join_none
      do @(negedge clk); while (freq_req[DRP_HOP_CLUSTER] !== 1'b1);
      request = drp_cycle;
      wait_cycles(DRP_HOP_CYCLES / 2);
      drp_drive(DRP_HOP_CLUSTER, 6);
      crossing = current_cycle();
    end
    default: begin
      fork
        drp_alert_pulse(20);
      join_none
      do @(negedge clk);
      while (!(int'(u_plant.g_cluster[DRP_HOP_CLUSTER].u_clkgen.state) == 1 &&
               u_plant.g_cluster[DRP_HOP_CLUSTER].u_clkgen.wait_left == 1));
      request = -1;
      drp_code[DRP_HOP_CLUSTER]  = 6;
      drp_force[DRP_HOP_CLUSTER] = 1'b1;
      crossing = drp_cycle + 1;
    end
  endcase
  while (freq_req[DRP_HOP_CLUSTER] !== 1'b1) @(negedge clk);
  request = (freq_ack[DRP_HOP_CLUSTER] === 1'b1) ? request : drp_cycle;
  do @(negedge clk); while (freq_ack[DRP_HOP_CLUSTER] !== 1'b1);
  ack = drp_cycle;
  note($sformatf("%s: crossing in cycle %0d, request in %0d, acknowledge in %0d", placement,
                 crossing, request, ack));
  case (placement)
    "before": if (crossing >= request) error("the crossing did not come before the hop request");
    "during": if (crossing <= request || crossing >= ack) error("the crossing is not inside the hop");
    default:  if (crossing != ack) error("the crossing is not in the acknowledge cycle");
  endcase
  if (u_plant.g_cluster[DRP_HOP_CLUSTER].u_clkgen.hop_count != hops_before + 1) begin
    error("the cut was not made by one hop");
  end

  // Droop held past the overcurrent hold, so the way back up waits for it
  drp_defer_check_on = 1'b1;
  wait_us(30);
  if (u_dut.dvfs_bus.fcode_ack[DRP_HOP_CLUSTER] != DRP_OC_FCODE) begin
    error($sformatf("cluster %0d at %0d during droop, expected the hop code %0d", DRP_HOP_CLUSTER,
                    u_dut.dvfs_bus.fcode_ack[DRP_HOP_CLUSTER], DRP_OC_FCODE));
  end
  drp_drive(DRP_HOP_CLUSTER, DRP_HEALTHY);
  drp_release_all();
  drp_wait_settled();
  if (u_dut.dvfs_bus.fcode_ack[DRP_HOP_CLUSTER] != 200) begin
    error($sformatf("cluster %0d at %0d after the droop, expected 200", DRP_HOP_CLUSTER,
                    u_dut.dvfs_bus.fcode_ack[DRP_HOP_CLUSTER]));
  end
  drp_finish(10000);
endtask

// ----------------------------------------------------------------------------
// R8 at the pins: a small urgent cut raises the bridge level until the clock
// acknowledges
// ----------------------------------------------------------------------------
task automatic test_r8_bridge_pins();
  droop_config settings;
  logic [31:0] total;
  longint      request [NUM_CLUSTERS];
  longint      ack     [NUM_CLUSTERS];
  int          hops_before [NUM_CLUSTERS];
  int          bridged;
  int          bridge_cycles;

  set_max_cycles(8_000_000);
  drp_start();
  settings = drp_settings(16, 4, 4, 40, 20, 6, 3);
  drp_prepare(settings, 200);
  drp_enable();
  wait_us(200);

  apb_read_ok(ADDR_TOTAL_PWR, total);
  foreach (hops_before[c]) hops_before[c] = seq_hop_count[c];
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    request[c] = -1;
    ack[c]     = -1;
  end
  apb_write_ok(ADDR_LIMIT0, (total[17:0] * 97) / 100);
  commit_and_wait();

  // Every urgent request without a hop: BRIDGE_LEVEL at the pins from the
  // cycle after the request rises to the cycle after the acknowledge
  bridged       = 0;
  bridge_cycles = 0;
  for (int n = 0; n < 400 * 400; n++) begin
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (freq_req[c] === 1'b1 && request[c] < 0 && u_dut.droop_bus.bridge_req[c] === 1'b1) begin
        request[c] = drp_cycle;
        bridged++;
      end
      if (request[c] >= 0 && ack[c] < 0 && freq_ack[c] === 1'b1) begin
        ack[c] = drp_cycle;
      end
      if (request[c] >= 0 && drp_cycle > request[c] && (ack[c] < 0 || drp_cycle <= ack[c] + 1)) begin
        bridge_cycles++;
        if (throttle_level[c] < 3'(settings.bridge_level)) begin
          error($sformatf("cluster %0d throttle %0d below the bridge level in cycle %0d", c,
                          throttle_level[c], drp_cycle));
        end
      end
      if (ack[c] >= 0 && drp_cycle == ack[c] + 2) begin
        if (throttle_level[c] != 3'd0) begin
          error($sformatf("cluster %0d throttle %0d two cycles after the acknowledge", c,
                          throttle_level[c]));
        end
        request[c] = -1;
        ack[c]     = -1;
      end
    end
  end
  if (bridged == 0) error("no bridge request for the small urgent cut");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq_hop_count[c] != hops_before[c]) error($sformatf("cluster %0d hopped for a small cut", c));
  end
  $display("METRIC r8_bridge_requests %0d requests target none", bridged);
  note($sformatf("%0d cycles of bridge throttle checked at the pins", bridge_cycles));
  drp_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Bridge request on a cluster in droop
// ----------------------------------------------------------------------------
// A cut of the power limit makes small urgent decreases. Each cluster that
// raises a bridge request is sent into droop at once and held there past the
// acknowledge, so that a later request can also start inside the droop. The
// bridge level is above the droop level, and the model checks the merge.
localparam int DRP_BRIDGE_DROOP_CYCLES = 600;

task automatic test_droop_with_bridge();
  droop_config settings;
  logic [31:0] total;
  bit          bridge_last [NUM_CLUSTERS];
  int          droop_left  [NUM_CLUSTERS];
  int          meeting_cycles;

  set_max_cycles(8_000_000);
  drp_start();
  settings = drp_settings(16, 4, 2, 40, 20, 6, 5);
  drp_prepare(settings, 200);
  drp_enable();
  wait_us(200);

  apb_read_ok(ADDR_TOTAL_PWR, total);
  apb_write_ok(ADDR_LIMIT0, (total[17:0] * 95) / 100);
  commit_and_wait();

  foreach (bridge_last[c]) bridge_last[c] = 1'b0;
  foreach (droop_left[c]) droop_left[c] = 0;
  meeting_cycles = 0;
  for (int n = 0; n < 400 * 400; n++) begin
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (u_dut.droop_bus.bridge_req[c] === 1'b1 && !bridge_last[c] && droop_left[c] == 0) begin
        drp_code[c]   = 8;
        droop_left[c] = DRP_BRIDGE_DROOP_CYCLES;
      end else if (droop_left[c] > 0) begin
        droop_left[c]--;
        if (droop_left[c] == 0) drp_code[c] = DRP_HEALTHY;
      end
      if (u_dut.droop_bus.bridge_req[c] === 1'b1 && u_dut.droop_bus.droop_active[c] === 1'b1) begin
        meeting_cycles++;
      end
      bridge_last[c] = (u_dut.droop_bus.bridge_req[c] === 1'b1);
    end
  end
  drp_drive_all(DRP_HEALTHY);
  wait_cycles(2000);

  if (meeting_cycles == 0) error("no bridge request met an active droop");
  $display("METRIC droop_bridge_meetings %0d cycles target none", meeting_cycles);
  drp_finish(10000);
endtask

// Overcurrent, droop and bridge levels meet at the merge
task automatic test_oc_throttle_merge();
  droop_config settings;

  drp_start();
  drp_drive_all(DRP_HEALTHY);
  settings = drp_settings(20, 2, 3, 8, 4, 5, 2);
  drp_commit(settings);

  // Alert alone, then with a droop on each side of it
  drp_alert_pulse(1);
  wait_cycles(10);
  drp_alert_pulse(30);
  wait_cycles(10);
  fork
    drp_alert_pulse(12);
    begin
      wait_cycles(3);
      drp_drive(0, 4);
      wait_cycles(30);
      drp_drive(0, DRP_HEALTHY);
    end
  join
  settings.level = 7;
  drp_commit(settings);
  fork
    drp_alert_pulse(40);
    begin
      drp_drive(5, 4);
      wait_cycles(5);
      drp_drive(5, DRP_HEALTHY);
    end
  join
  wait_cycles(60);

  // The uncore alert reaches no throttle pin
  @(negedge clk);
  oc_alert_inject[RAIL_UNCORE] = 1'b1;
  wait_cycles(20);
  if (throttle_level != '0) error("uncore alert reached the throttle pins");
  @(negedge clk);
  oc_alert_inject[RAIL_UNCORE] = 1'b0;
  @(posedge clk);

  // OC_LEVEL of 0 leaves the pins alone
  settings.oc_level = 0;
  drp_commit(settings);
  drp_alert_pulse(10);
  wait_cycles(20);
  drp_finish(200);
endtask

// Counts saturate at 0xFFFF
task automatic test_droop_count_saturate();
  droop_config settings;

  set_max_cycles(1_000_000);
  drp_start();
  drp_drive_all(DRP_HEALTHY);
  settings = drp_settings(20, 0, 1, 0, 0);
  drp_commit(settings);

  // A code that alternates every cycle starts a droop every second cycle
  @(negedge clk);
  for (int n = 0; n < 2 * 'hFFFF + 200; n++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      drp_force[c] = 1'b1;
      drp_code[c]  = ((n + c) % 2 == 0) ? 10 : DRP_HEALTHY;
    end
    @(negedge clk);
  end
  drp_drive_all(DRP_HEALTHY);
  wait_cycles(10);
  for (int c = 0; c < NUM_CLUSTERS; c++) drp_expect_count(c, 'hFFFF);
  drp_finish(100000);
endtask

// ----------------------------------------------------------------------------
// Reset of the block in mid-traffic, and an access in the first cycle after
// ----------------------------------------------------------------------------
task automatic test_droop_reset_under_traffic();
  droop_config settings;
  logic [31:0] status;
  logic [31:0] throttle;

  drp_start();
  settings = drp_settings(30, 3, 6, 20, 10, 2, 4);
  drp_prepare(settings, 200);
  drp_enable();
  drp_release_all();
  u_plant.u_pdn.burst_rate  = 0.01;
  u_plant.u_pdn.burst_min_a = 100.0;
  u_plant.u_pdn.burst_max_a = 250.0;
  wait_us(20);

  // Reset while droops and alerts are under way
  for (int round = 0; round < 3; round++) begin
    fork
      drp_alert_pulse(15);
    join_none
    do @(negedge clk); while (stretch_req == '0);
    wait_cycles(round);
    u_plant.u_invariants.disarm();
    @(posedge clk);
    rst_n <= 1'b0;
    apb_busy = 1'b0;
    @(negedge clk);
    @(negedge clk);
    if (stretch_req != '0 || throttle_level != '0) begin
      error($sformatf("pins not idle in the second cycle of reset: stretch 0x%02h", stretch_req));
    end
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);

    // First cycle after reset: reset values read back
    apb_read_ok(ADDR_DROOP_STATUS, status);
    apb_read_ok(ADDR_THROTTLE, throttle);
    if (status[31:16] != 16'h0 || throttle[31:24] != 8'h0) begin
      error($sformatf("reserved bits set after reset: DROOP_STATUS 0x%08h THROTTLE 0x%08h",
                      status, throttle));
    end
    drp_cfg = new();
    drp_prepare(settings, 200);
    drp_enable();
    drp_release_all();
    wait_us(20);
  end
  u_plant.u_pdn.burst_rate = 0.0;
  wait_us(10);
  drp_finish(10000);
endtask

// ============================================================================
// Random droop stimulus
// ============================================================================
function automatic droop_config drp_random_settings();
  droop_config next;
  next              = new();
  next.stretch      = ($urandom_range(9) != 0);
  next.throttle     = ($urandom_range(4) != 0);
  next.thresh       = 28 + $urandom_range(6);
  next.hyst         = $urandom_range(3);
  next.level        = $urandom_range(7);
  next.oc_level     = $urandom_range(7);
  next.hold         = $urandom_range(60);
  next.ramp         = $urandom_range(25);
  next.bridge_level = $urandom_range(7);
  return next;
endfunction

// Random start state, rail and local current bursts, sensor noise, alerts,
// commits of the droop settings and fixed-point moves, with the plant closing
// the loop through stretch and throttle
task automatic test_droop_random(input int seed);
  droop_config settings;
  int          run_us;
  int          code;

  void'($urandom(seed));
  run_us = 400;
  set_max_cycles(longint'(run_us + 600) * CYCLES_PER_US);

  drp_start();
  settings = drp_random_settings();
  settings.stretch = 1'b1;
  drp_prepare(settings, 140 + $urandom_range(90));
  drp_enable();
  drp_release_all();

  u_plant.u_pdn.burst_rate       = 0.002 + real'($urandom_range(8)) / 1000.0;
  u_plant.u_pdn.burst_min_a      = 30.0;
  u_plant.u_pdn.burst_max_a      = 150.0 + real'($urandom_range(150));
  u_plant.u_pdn.burst_min_cycles = 2;
  u_plant.u_pdn.burst_max_cycles = 80;
  for (int c = 0; c < NUM_CLUSTERS; c++) drp_noise[c] = $urandom_range(1);

  for (int us = 0; us < run_us; us++) begin
    for (int n = 0; n < 4; n++) begin
      wait_cycles(100);
      if ($urandom_range(3) == 0) begin
        drp_local_burst($urandom_range(NUM_CLUSTERS - 1), 20.0 + real'($urandom_range(120)),
                        1 + $urandom_range(40));
      end
    end
    case ($urandom_range(60))
      0: drp_commit(drp_random_settings());
      1: begin
        code = 120 + $urandom_range(110);
        drp_write_fixed(code);
        apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
      end
      2: begin
        fork
          drp_alert_pulse(1 + $urandom_range(30));
        join_none
      end
      default: ;
    endcase
  end
  u_plant.u_pdn.burst_rate = 0.0;
  wait_us(20);
  if (u_droop_check.crossings < 20) begin
    error($sformatf("only %0d droop crossings in a random run", u_droop_check.crossings));
  end
  drp_finish(100000);
endtask

task automatic run_droop_test(input string name, output bit found);
  int seed;
  found = 1'b1;
  case (name)
    "droop_hysteresis_boundary":  test_droop_hysteresis_boundary();
    "droop_hold_boundary":        test_droop_hold_boundary();
    "droop_ramp_timing":          test_droop_ramp_timing();
    "droop_mode_commit_active":   test_droop_mode_commit_active();
    "droop_deferral":             test_droop_deferral();
    "droop_hop_before":           test_droop_hop("before");
    "droop_hop_during":           test_droop_hop("during");
    "droop_hop_at_ack":           test_droop_hop("at_ack");
    "r8_bridge_pins":             test_r8_bridge_pins();
    "oc_throttle_merge":          test_oc_throttle_merge();
    "droop_count_saturate":       test_droop_count_saturate();
    "droop_reset_under_traffic":  test_droop_reset_under_traffic();
    "droop_with_bridge":          test_droop_with_bridge();
    default: begin
      if ($sscanf(name, "droop_random_%d", seed) == 1) test_droop_random(seed);
      else found = 1'b0;
    end
  endcase
endtask
