// ============================================================================
// tests_therm.svh : top-level tests of the therm unit
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int THM_TRIP_CODE  = 700;
localparam int THM_FLOOR      = 80;
localparam int THM_COOL_CODE  = 300;
localparam int THM_HOT_CODE   = 600;
localparam int THM_THRESH     = 500;
localparam int THM_SENSOR_US  = 4;

// ============================================================================
// Reference model and monitor
// ============================================================================
therm_model  thm_model;
therm_config thm_cfg;
bit          thm_monitor_on;
int          thm_mismatches;
longint      thm_compares;
int          thm_map [NUM_SENSORS];

initial begin
  thm_model      = new();
  thm_cfg        = new();
  thm_monitor_on = 1'b0;
  thm_mismatches = 0;
  thm_compares   = 0;
  for (int s = 0; s < NUM_SENSORS; s++) thm_map[s] = s / 2;
end

task automatic thm_mismatch(input string msg);
  thm_mismatches++;
  if (thm_mismatches <= DRP_MAX_REPORTS) begin
    error($sformatf("thermal model: cycle %0d: %s", drp_cycle, msg));
  end else begin
    error_count++;
  end
endtask

task automatic thm_compare();
  thm_compares++;
  for (int s = 0; s < NUM_SENSORS; s++) begin
    if (u_dut.therm_bus.sensor_stale[s] !== !thm_model.fresh[s]) begin
      thm_mismatch($sformatf("sensor %0d stale %b, model %0b", s, u_dut.therm_bus.sensor_stale[s],
                             !thm_model.fresh[s]));
    end
  end
  for (int z = 0; z < NUM_ZONES; z++) begin
    if (int'(u_dut.therm_bus.zone_temp[z]) != thm_model.zone_temp[z] ||
        u_dut.therm_bus.zone_stale[z] !== thm_model.zone_stale[z]) begin
      thm_mismatch($sformatf("zone %0d temperature %0d stale %b, model %0d %0b", z,
                             u_dut.therm_bus.zone_temp[z], u_dut.therm_bus.zone_stale[z],
                             thm_model.zone_temp[z], thm_model.zone_stale[z]));
    end
    if (u_dut.therm_bus.throttling[z] !== thm_model.throttling[z]) begin
      thm_mismatch($sformatf("zone %0d throttling %b, model %0b", z, u_dut.therm_bus.throttling[z],
                             thm_model.throttling[z]));
    end
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(u_dut.therm_bus.ceiling[c]) != thm_model.ceiling[c]) begin
      thm_mismatch($sformatf("cluster %0d thermal ceiling %0d, model %0d (zone %0d, uncore %0d)",
                             c, u_dut.therm_bus.ceiling[c], thm_model.ceiling[c],
                             thm_model.zone_ceiling[c], thm_model.zone_ceiling[NUM_CLUSTERS]));
    end
  end
  if (emergency_shutdown !== thm_model.shutdown) begin
    thm_mismatch($sformatf("emergency_shutdown %b, model %0b", emergency_shutdown,
                           thm_model.shutdown));
  end
  if (u_dut.event_bus.ev_therm.valid !== thm_model.event_valid) begin
    thm_mismatch($sformatf("thermal event valid %b code 0x%02h index %0d, model %0b code 0x%02h index %0d",
                           u_dut.event_bus.ev_therm.valid, u_dut.event_bus.ev_therm.code,
                           u_dut.event_bus.ev_therm.index, thm_model.event_valid,
                           thm_model.event_code, thm_model.event_index));
  end else if (thm_model.event_valid &&
               (int'(u_dut.event_bus.ev_therm.code) != thm_model.event_code ||
                int'(u_dut.event_bus.ev_therm.index) != thm_model.event_index ||
                int'(u_dut.event_bus.ev_therm.data) != thm_model.event_data)) begin
    thm_mismatch($sformatf("thermal event 0x%02h index %0d data %0d, model 0x%02h %0d %0d",
                           u_dut.event_bus.ev_therm.code, u_dut.event_bus.ev_therm.index,
                           u_dut.event_bus.ev_therm.data, thm_model.event_code,
                           thm_model.event_index, thm_model.event_data));
  end
endtask

// Takes the unit's zone state after a reported mismatch, so that one
// difference is not repeated every cycle
function automatic void thm_resync();
  for (int z = 0; z < NUM_ZONES; z++) begin
    thm_model.throttling[z] = u_dut.therm_bus.throttling[z];
    if (!thm_model.throttling[z]) thm_model.zone_ceiling[z] = 255;
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (thm_model.zone_ceiling[ZONE_UNCORE] == 255) begin
      thm_model.zone_ceiling[c] = int'(u_dut.therm_bus.ceiling[c]);
    end
    thm_model.ceiling[c] = int'(u_dut.therm_bus.ceiling[c]);
  end
endfunction

// Read at the rising edge that ends the cycle, clear of stimulus driven at the
// falling edge and of tests that poll the model there
always @(posedge clk) begin
  int codes [NUM_SENSORS];
  int acks  [NUM_CLUSTERS];
  if (thm_monitor_on) begin
    if (rst_n !== 1'b1) begin
      thm_model.reset();
      thm_model.reset_map();
      for (int s = 0; s < NUM_SENSORS; s++) thm_map[s] = s / 2;
    end else begin
      if (u_dut.cfg_bus.commit === 1'b1 && thm_model.staged != null) begin
        thm_model.cfg    = thm_model.staged;
        thm_model.staged = null;
      end
      begin
        int prior_count;
        prior_count = thm_mismatches;
        thm_compare();
        if (thm_mismatches != prior_count) thm_resync();
      end
      for (int s = 0; s < NUM_SENSORS; s++) codes[s] = int'(therm_code[s]);
      for (int c = 0; c < NUM_CLUSTERS; c++) acks[c] = int'(u_dut.dvfs_bus.fcode_ack[c]);
      thm_model.event_ready = (u_dut.event_bus.ready_therm === 1'b1);
      thm_model.step(therm_valid, codes, u_dut.tick_bus.us_tick === 1'b1, acks, 1'b0);
    end
  end
end

// ============================================================================
// Setup
// ============================================================================
// Arms both models in one reset; the droop model watches the throttle pins
task automatic thm_start();
  thm_cfg = new();
  fork
    drp_start();
    begin
      wait (rst_n === 1'b0);
      thm_monitor_on = 1'b1;
    end
  join
endtask

task automatic thm_write(input therm_config next);
  for (int z = 0; z < NUM_ZONES; z++) begin
    apb_write_ok(word(ADDR_THERM_THRESH0, z), next.thresh_word(z));
  end
  apb_write_ok(ADDR_THERM_CFG, next.cfg_word());
  apb_write_ok(ADDR_THERM_TIME, next.time_word());
  apb_write_ok(ADDR_THERM_FLOOR, next.floor_word());
endtask

task automatic thm_commit(input therm_config next);
  logic [31:0] status;
  do apb_read_ok(ADDR_STATUS, status); while (status[STATUS_COMMIT_PENDING]);
  thm_write(next);
  thm_model.stage(next);
  commit_and_wait();
  thm_cfg = next.copy();
endtask

// Zone map, written while disabled; 15 places a sensor in no zone
task automatic thm_map_sensor(input int sensor, input int zone);
  apb_write_ok(word(ADDR_ZONE_MAP0, sensor), 32'(zone));
  thm_map[sensor]            = zone;
  thm_model.zone_map[sensor] = zone;
endtask

// The plant's own mapping: two sensors a cluster, sensor 15 on the uncore
task automatic thm_map_plant();
  for (int s = 0; s < NUM_SENSORS; s++) begin
    thm_map_sensor(s, (s == NUM_SENSORS - 1) ? ZONE_UNCORE : s / 2);
  end
endtask

function automatic therm_config thm_settings(input int thresh, input int hyst, input int step_codes,
                                             input int step_us, input int stale_us,
                                             input int floor_code, input int trip,
                                             input int trip_count);
  therm_config next;
  next = new();
  for (int z = 0; z < NUM_ZONES; z++) next.thresh[z] = thresh;
  next.hyst       = hyst;
  next.step_codes = step_codes;
  next.step_us    = step_us;
  next.stale_us   = stale_us;
  next.floor_code = floor_code;
  next.trip       = trip;
  next.trip_count = trip_count;
  return next;
endfunction

// Every sensor reports a fixed code
task automatic thm_force_all(input int code);
  for (int s = 0; s < NUM_SENSORS; s++) u_plant.u_thermal.force_sensor(s, code);
endtask

// Waits for the next sample of a sensor and returns its cycle
task automatic thm_next_sample(input int sensor, output longint seen);
  do @(negedge clk); while (therm_valid[sensor] !== 1'b1);
  seen = drp_cycle;
endtask

task automatic thm_finish(input longint min_compares = 1000);
  if (thm_compares < min_compares) begin
    error($sformatf("only %0d thermal comparisons made", thm_compares));
  end
  note($sformatf("thermal checks: %0d cycles, %0d mismatches, %0d entries, %0d releases, %0d falls, %0d rises",
                 thm_compares, thm_mismatches, thm_model.entries, thm_model.releases,
                 thm_model.falls, thm_model.rises));
  drp_finish(min_compares);
endtask

// Droop and thermal settings, tables, the plant's zone map, then enable
task automatic thm_prepare_enabled(input therm_config settings, input int fixed_code = 200);
  drp_prepare(drp_settings(16, 4, 4, 40, 20, 6, 4), fixed_code);
  thm_map_plant();
  thm_commit(settings);
  drp_enable();
endtask

// ============================================================================
// Tests
// ============================================================================
// Zone temperatures from fresh sensors, staleness timing, all-stale zones
task automatic test_therm_zone_stale();
  therm_config settings;
  logic [31:0] status;
  logic [31:0] temp;

  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, 1023, 4);
  thm_commit(settings);
  thm_map_plant();
  wait_us(80);

  // The hotter sensor of a pair sets the zone
  u_plant.u_thermal.force_sensor(2, 400);
  u_plant.u_thermal.force_sensor(3, 420);
  wait_us(2 * THM_SENSOR_US);
  apb_read_ok(word(ADDR_ZONE_TEMP0, 1), temp);
  if (temp[9:0] != 10'd420 || temp[16]) error($sformatf("ZONE_TEMP1 0x%08h, expected 420", temp));

  // One sensor stale: the other sets the zone
  u_plant.u_thermal.mute_sensor(3);
  wait_us(settings.stale_us + 2 * THM_SENSOR_US);
  apb_read_ok(ADDR_THERM_STATUS, status);
  if (!status[16 + 3] || status[16 + 2]) error($sformatf("THERM_STATUS 0x%08h, sensor 3 alone stale",
                                                        status));
  apb_read_ok(word(ADDR_ZONE_TEMP0, 1), temp);
  if (temp[9:0] != 10'd400) error($sformatf("ZONE_TEMP1 0x%08h with sensor 3 stale", temp));

  // Both stale: the zone holds its temperature and throttles to the floor
  u_plant.u_thermal.mute_sensor(2);
  wait_us(settings.stale_us + 2 * THM_SENSOR_US);
  apb_read_ok(word(ADDR_ZONE_TEMP0, 1), temp);
  if (!temp[16] || temp[9:0] != 10'd400) error($sformatf("ZONE_TEMP1 0x%08h, all stale", temp));
  apb_read_ok(ADDR_THERM_CEIL0, temp);
  if (temp[15:8] != 8'(THM_FLOOR)) error($sformatf("THERM_CEIL0 0x%08h, zone 1 at the floor", temp));

  // Fresh again: rises from the floor and releases
  u_plant.u_thermal.unmute_sensor(2);
  u_plant.u_thermal.unmute_sensor(3);
  wait_us(2 * ((255 - THM_FLOOR) / 8 + 2) + 20);
  apb_read_ok(ADDR_THERM_STATUS, status);
  if (status[8:0] != 9'h0) error($sformatf("THERM_STATUS 0x%08h after every zone cooled", status));

  // A sensor moved to no zone takes part in nothing; a zone without sensors
  // is not monitored
  thm_map_sensor(0, 15);
  thm_map_sensor(1, 15);
  u_plant.u_thermal.mute_sensor(14);
  wait_us(40);
  apb_read_ok(word(ADDR_ZONE_TEMP0, 0), temp);
  if (temp[16]) error("a zone with no sensor reads stale");
  u_plant.u_thermal.unmute_sensor(14);
  wait_us(20);
  thm_finish(10000);
endtask

// Long step intervals, counted over many microseconds; the reset value of
// STEP_US is one of them
task automatic test_therm_step_interval_long();
  int          intervals [2] = '{64, 130};
  therm_config settings;

  set_max_cycles(4_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  foreach (intervals[n]) begin
    settings = thm_settings(THM_THRESH, 16, 15, intervals[n], 6, 200, 1023, 4);
    thm_commit(settings);

    // Hot for a moment, so that every zone throttles at the floor, then cool
    thm_force_all(THM_HOT_CODE);
    wait_us(12);
    thm_force_all(THM_COOL_CODE);
    wait_us(12 + 5 * intervals[n]);
  end
  if (thm_model.rises == 0) error("no rise was expected in the model");
  thm_finish(10000);
endtask

// Ceiling from the acknowledged code, falls every STEP_US to the floor,
// holds in the band, rises and releases; the uncore zone limits everyone
task automatic test_therm_ceiling_steps();
  therm_config settings;
  logic [31:0] grants [2];
  logic [31:0] ceil   [2];

  set_max_cycles(6_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 40, 6, 3, 12, THM_FLOOR, 1023, 4);
  thm_prepare_enabled(settings, 200);
  wait_us(40);

  // Zone 2 above its threshold
  u_plant.u_thermal.force_sensor(4, THM_HOT_CODE);
  wait_us(60);
  apb_read_ok(ADDR_THERM_CEIL0, ceil[0]);
  apb_read_ok(ADDR_GRANT0, grants[0]);
  if (grants[0][23:16] > ceil[0][23:16]) begin
    error($sformatf("cluster 2 grant %0d above its thermal ceiling %0d", grants[0][23:16],
                    ceil[0][23:16]));
  end
  wait_us(200);

  // In the band between: held
  u_plant.u_thermal.force_sensor(4, THM_THRESH - 20);
  wait_us(60);

  // Cool: rises and releases
  u_plant.u_thermal.force_sensor(4, THM_COOL_CODE);
  wait_us(150);

  // The uncore zone limits every cluster
  u_plant.u_thermal.force_sensor(15, THM_HOT_CODE);
  wait_us(80);
  apb_read_ok(ADDR_THERM_CEIL0, ceil[0]);
  apb_read_ok(word(ADDR_THERM_CEIL0, 1), ceil[1]);
  apb_read_ok(ADDR_GRANT0, grants[0]);
  apb_read_ok(ADDR_GRANT1, grants[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (ceil[c/4][8*(c%4)+:8] == 8'hFF) error($sformatf("cluster %0d not limited by the uncore zone", c));
    if (grants[c/4][8*(c%4)+:8] > ceil[c/4][8*(c%4)+:8]) begin
      error($sformatf("cluster %0d grant above its thermal ceiling", c));
    end
  end

  // A higher floor committed while throttling takes effect at the next µs
  settings.floor_code = 150;
  thm_commit(settings);
  wait_us(20);
  u_plant.u_thermal.force_sensor(15, THM_COOL_CODE);
  wait_us(150);
  drp_wait_settled();
  thm_finish(10000);
endtask

// Consecutive samples at or above TRIP, restarts, and the trip itself
task automatic test_therm_trip_count_boundary();
  therm_config settings;
  longint      sample;
  logic [31:0] data;

  set_max_cycles(4_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, THM_TRIP_CODE, 3);
  drp_prepare(drp_settings(16, 4, 4, 40, 20, 6, 4), 200);
  thm_map_plant();
  thm_map_sensor(9, 15);
  thm_commit(settings);
  drp_enable();
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  // A sensor in no zone never trips
  u_plant.u_thermal.force_sensor(9, 1000);
  wait_us(8 * THM_SENSOR_US);

  // Two samples at TRIP, then one below, then two more: no trip
  thm_next_sample(6, sample);
  u_plant.u_thermal.force_sensor(6, THM_TRIP_CODE);
  repeat (2) thm_next_sample(6, sample);
  u_plant.u_thermal.force_sensor(6, THM_TRIP_CODE - 1);
  thm_next_sample(6, sample);
  u_plant.u_thermal.force_sensor(6, THM_TRIP_CODE);
  repeat (2) thm_next_sample(6, sample);

  // A stale gap restarts the run: two samples after it do not trip
  u_plant.u_thermal.mute_sensor(6, settings.stale_us + THM_SENSOR_US);
  do @(negedge clk); while (thm_model.fresh[6]);
  repeat (2) thm_next_sample(6, sample);
  repeat (3) @(negedge clk);
  if (emergency_shutdown !== 1'b0) error("trip before TRIP_COUNT consecutive samples");

  // The third consecutive sample trips, two cycles after it
  thm_next_sample(6, sample);
  @(negedge clk);
  if (emergency_shutdown !== 1'b0) error("emergency_shutdown high in the cycle after the sample");
  @(negedge clk);
  if (emergency_shutdown !== 1'b1) error("emergency_shutdown not high two cycles after the sample");
  @(posedge clk);
  apb_read_ok(ADDR_STATUS, data);
  if (!data[STATUS_TRIP] || !data[STATUS_SAFE]) error($sformatf("STATUS 0x%08h after a trip", data));
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_THERM_TRIP]) error("IRQ_STATUS.THERM_TRIP not set after a trip");

  // Held whatever the sensors do
  thm_force_all(THM_COOL_CODE);
  apb_write_ok(ADDR_FAULT_CLEAR, 32'h1);
  wait_us(100);
  if (emergency_shutdown !== 1'b1) error("emergency_shutdown fell before reset");
  drp_wait_settled();
  apb_read_ok(ADDR_FCODE_ACK0, data);
  if (data != {4{8'(DRP_SAFE_FCODE)}}) error($sformatf("FCODE_ACK0 0x%08h after the trip", data));
  thm_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Thermal trip meeting a compute overcurrent alert
// ----------------------------------------------------------------------------
// offset is the alert's cycle at the pin less the tripping sample's cycle
task automatic test_trip_with_oc(input int offset);
  therm_config settings;
  longint      sample;
  longint      trip_cycle;
  longint      alert_cycle;
  logic [31:0] data;
  int          hops_before [NUM_CLUSTERS];

  set_max_cycles(4_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, THM_TRIP_CODE, 1);
  thm_prepare_enabled(settings, 200);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
  foreach (hops_before[c]) hops_before[c] = seq_hop_count[c];

  // The sample after the next one trips; the alert is placed against it
  thm_next_sample(11, sample);
  u_plant.u_thermal.force_sensor(11, THM_TRIP_CODE + 5);
  trip_cycle  = sample + 400 * THM_SENSOR_US;
  alert_cycle = trip_cycle + offset;
  while (drp_cycle < alert_cycle) @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b1;
  if (therm_valid[11] !== 1'b1 && offset == 0) error("the tripping sample is not in the alert cycle");
  repeat (40) @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b0;
  @(posedge clk);

  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_THERM_TRIP] || !data[IRQ_BIT_OC_COMPUTE]) begin
    error($sformatf("IRQ_STATUS 0x%04h, expected both the trip and the alert", data[15:0]));
  end
  if (emergency_shutdown !== 1'b1) error("no emergency_shutdown");
  drp_wait_settled();
  apb_read_ok(ADDR_STATUS, data);
  if (!data[STATUS_TRIP] || !data[STATUS_SAFE]) error($sformatf("STATUS 0x%08h", data));
  apb_read_ok(ADDR_FCODE_ACK0, data);
  if (data != {4{8'(DRP_SAFE_FCODE)}}) error($sformatf("FCODE_ACK0 0x%08h after the trip", data));
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq_hop_count[c] == hops_before[c]) error($sformatf("cluster %0d reached safety without a hop", c));
  end
  thm_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Thermal-only mode with the plant heating itself
// ----------------------------------------------------------------------------
task automatic test_therm_only_mode();
  therm_config settings;
  logic [31:0] grants [2];
  logic [31:0] ceil   [2];
  logic [31:0] temp;
  int          threshold;
  int          hottest;

  set_max_cycles(8_000_000);
  thm_start();
  for (int s = 0; s < NUM_SENSORS; s++) u_plant.u_thermal.release_sensor(s);
  u_plant.u_thermal.period_us = 2;
  for (int z = 0; z < NUM_ZONES; z++) u_plant.u_thermal.tau_us[z] = 60.0;
  threshold = u_plant.u_thermal.code_of(72.0);
  settings  = thm_settings(threshold, 8, 4, 4, 12, THM_FLOOR, 1023, 4);
  settings.thresh[ZONE_UNCORE] = 1000;
  drp_mode = MODE_THERMAL;
  drp_prepare(drp_settings(16, 4, 4, 40, 20, 6, 4), 200);
  apb_write_ok(ADDR_FMAX0, 32'hF0F0_F0F0);
  apb_write_ok(ADDR_FMAX1, 32'hF0F0_F0F0);
  thm_map_plant();
  thm_commit(settings);
  drp_enable();
  wait_us(1500);

  // Settled: every zone near its threshold and every grant under its ceiling
  apb_read_ok(ADDR_THERM_CEIL0, ceil[0]);
  apb_read_ok(word(ADDR_THERM_CEIL0, 1), ceil[1]);
  apb_read_ok(ADDR_GRANT0, grants[0]);
  apb_read_ok(ADDR_GRANT1, grants[1]);
  hottest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    apb_read_ok(word(ADDR_ZONE_TEMP0, c), temp);
    if (int'(temp[9:0]) > hottest) hottest = int'(temp[9:0]);
    if (grants[c/4][8*(c%4)+:8] > ceil[c/4][8*(c%4)+:8]) begin
      error($sformatf("cluster %0d grant %0d above its ceiling %0d", c, grants[c/4][8*(c%4)+:8],
                      ceil[c/4][8*(c%4)+:8]));
    end
    if (ceil[c/4][8*(c%4)+:8] == 8'hFF) error($sformatf("cluster %0d never throttled", c));
  end
  $display("METRIC therm_only_hottest_over_threshold %0d codes target none", hottest - threshold);
  if (hottest > threshold + 24) error($sformatf("hottest zone %0d, threshold %0d", hottest, threshold));
  thm_finish(100000);
endtask

// ----------------------------------------------------------------------------
// Reset in mid-traffic with a trip latched and zones throttling
// ----------------------------------------------------------------------------
task automatic test_therm_reset_under_traffic();
  therm_config settings;
  logic [31:0] status;

  set_max_cycles(4_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, THM_TRIP_CODE, 1);
  thm_prepare_enabled(settings, 200);
  u_plant.u_thermal.force_sensor(4, THM_HOT_CODE);
  u_plant.u_thermal.force_sensor(7, THM_TRIP_CODE);
  wait_us(30);
  if (emergency_shutdown !== 1'b1) error("no trip before the reset");

  u_plant.u_invariants.disarm();
  @(posedge clk);
  rst_n <= 1'b0;
  apb_busy = 1'b0;
  @(negedge clk);
  @(negedge clk);
  if (emergency_shutdown !== 1'b0) error("emergency_shutdown high in the second cycle of reset");
  wait_cycles(4);
  rst_n <= 1'b1;
  @(posedge clk);

  // First cycle after reset: every sensor stale, no zone throttling yet
  apb_read_ok(ADDR_THERM_STATUS, status);
  if (status != 32'hFFFF_0000) error($sformatf("THERM_STATUS 0x%08h after reset", status));
  u_plant.u_invariants.forget_outstanding();
  u_plant.u_thermal.force_sensor(7, THM_COOL_CODE);
  drp_cfg = new();
  thm_prepare_enabled(settings, 200);
  wait_us(60);
  if (emergency_shutdown !== 1'b0) error("trip came back after reset with cool sensors");
  thm_finish(10000);
endtask

// ----------------------------------------------------------------------------
// One-cycle reset with a trip latched and every sensor sampled in it
// ----------------------------------------------------------------------------
task automatic test_therm_reset_one_cycle();
  therm_config settings;
  logic [31:0] status;

  set_max_cycles(4_000_000);
  thm_start();
  thm_force_all(THM_COOL_CODE);
  settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, THM_TRIP_CODE, 1);
  thm_prepare_enabled(settings, 200);
  u_plant.u_thermal.force_sensor(4, THM_HOT_CODE);
  u_plant.u_thermal.force_sensor(7, THM_TRIP_CODE);
  wait_us(30);
  if (emergency_shutdown !== 1'b1) error("no trip before the reset");

  // The hot samples of the reset cycle must be ignored
  u_plant.u_invariants.disarm();
  @(posedge clk);
  rst_n <= 1'b0;
  @(negedge clk);
  therm_inject      = '1;
  therm_inject_code = {NUM_SENSORS{TEMP_W'(THM_TRIP_CODE)}};
  @(posedge clk);
  rst_n <= 1'b1;

  // THERM_STATUS read with its setup phase in the first cycle after reset
  fork
    apb_read_ok(ADDR_THERM_STATUS, status);
    begin
      @(negedge clk);
      therm_inject = '0;
      if (emergency_shutdown !== 1'b0) error("emergency_shutdown high after a one-cycle reset");
    end
  join
  if (status != 32'hFFFF_0000) begin
    error($sformatf("THERM_STATUS 0x%08h after a one-cycle reset", status));
  end
  u_plant.u_invariants.forget_outstanding();
  u_plant.u_thermal.force_sensor(7, THM_COOL_CODE);
  wait_us(20);
  if (emergency_shutdown !== 1'b0) error("trip after a one-cycle reset with cool sensors");
  thm_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Tripping sample around a zone entry
// ----------------------------------------------------------------------------
// Zone 2 enters throttling at the evaluation of tick T, and sensor 11 trips
// with a sample placed from T - 2 to T + 3, so that the trip meets the zone's
// evaluation and events at one of the offsets. Samples are injected at the
// pins, because the plant samples only at its own µs phase.
localparam int THM_ENTRY_SENSOR = 4;
localparam int THM_TRIP_SENSOR  = 11;

task automatic thm_next_tick(output longint tick);
  do @(negedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  tick = drp_cycle;
endtask

task automatic test_therm_trip_at_evaluation();
  therm_config settings;
  longint      first_tick;
  longint      tick;
  longint      trip_seen;

  set_max_cycles(4_000_000);
  for (int offset = -2; offset <= 3; offset++) begin
    thm_start();
    thm_force_all(THM_COOL_CODE);
    settings = thm_settings(THM_THRESH, 16, 8, 2, 6, THM_FLOOR, THM_TRIP_CODE, 1);
    drp_prepare(drp_settings(16, 4, 4, 40, 20, 6, 4), 200);
    thm_map_plant();
    thm_commit(settings);
    wait_us(10);

    // Tick T two µs ahead
    thm_next_tick(first_tick);
    thm_next_tick(tick);
    tick += 2 * (tick - first_tick);

    trip_seen = -1;
    for (longint k = tick - 3; k <= tick + 8; k++) begin
      while (drp_cycle < k) @(negedge clk);
      therm_inject = '0;
      if (k == tick - 1) begin
        therm_inject[THM_ENTRY_SENSOR]      = 1'b1;
        therm_inject_code[THM_ENTRY_SENSOR] = TEMP_W'(THM_HOT_CODE);
      end
      if (k == tick + offset) begin
        therm_inject[THM_TRIP_SENSOR]      = 1'b1;
        therm_inject_code[THM_TRIP_SENSOR] = TEMP_W'(THM_TRIP_CODE + 5);
      end
      if (emergency_shutdown === 1'b1 && trip_seen < 0) trip_seen = k;
      if (k == tick + 4 && u_dut.therm_bus.throttling[2] !== 1'b1) begin
        error($sformatf("offset %0d: zone 2 not throttling after tick %0d", offset, tick));
      end
    end
    @(negedge clk);
    therm_inject = '0;
    @(posedge clk);

    if (trip_seen != tick + offset + 2) begin
      error($sformatf("offset %0d: emergency_shutdown from cycle %0d, sample in cycle %0d", offset,
                      trip_seen, tick + offset));
    end
  end
  thm_finish(10000);
endtask

// ----------------------------------------------------------------------------
// Random sensor traffic
// ----------------------------------------------------------------------------
function automatic therm_config thm_random_settings();
  therm_config next;
  next = thm_settings(450 + $urandom_range(100), $urandom_range(40), $urandom_range(15),
                      $urandom_range(6), 1 + $urandom_range(10), 40 + $urandom_range(100),
                      800 + $urandom_range(200), $urandom_range(6));
  for (int z = 0; z < NUM_ZONES; z++) next.thresh[z] = 430 + $urandom_range(140);
  return next;
endfunction

task automatic test_therm_random(input int seed);
  therm_config settings;
  int          sensor;
  int          run_us;

  void'($urandom(seed));
  run_us = 500;
  set_max_cycles(longint'(run_us + 800) * CYCLES_PER_US);
  thm_start();
  for (int s = 0; s < NUM_SENSORS; s++) u_plant.u_thermal.force_sensor(s, 380 + $urandom_range(120));
  u_plant.u_thermal.noise_codes = $urandom_range(3);
  settings = thm_random_settings();

  // Enabled under settings that let the controller settle, and the random
  // ones committed after that. Random settings can keep the ceilings moving
  // for as long as they are in force (a step interval of 0 with a staleness
  // below the sensor period did), and the wait for a settled controller then
  // never ends.
  thm_prepare_enabled(thm_settings(1000, 16, 8, 2, 10, THM_FLOOR, 1023, 4),
                      150 + $urandom_range(80));
  thm_commit(settings);

  for (int us = 0; us < run_us; us++) begin
    wait_us(1);
    sensor = $urandom_range(NUM_SENSORS - 1);
    case ($urandom_range(20))
      0:       u_plant.u_thermal.force_sensor(sensor, 350 + $urandom_range(300));
      1:       u_plant.u_thermal.mute_sensor(sensor, 1 + $urandom_range(30));
      2:       if ($urandom_range(10) == 0) thm_commit(thm_random_settings());
      3:       if ($urandom_range(30) == 0) u_plant.u_thermal.force_sensor(sensor, 900 + $urandom_range(123));
      default: ;
    endcase
  end
  thm_finish(100000);
endtask

task automatic run_therm_test(input string name, output bit found);
  int seed;
  found = 1'b1;
  case (name)
    "therm_zone_stale":            test_therm_zone_stale();
    "therm_step_interval_long":    test_therm_step_interval_long();
    "therm_ceiling_steps":         test_therm_ceiling_steps();
    "therm_trip_count_boundary":   test_therm_trip_count_boundary();
    "trip_oc_same_cycle":          test_trip_with_oc(0);
    "trip_before_oc":              test_trip_with_oc(3);
    "oc_before_trip":              test_trip_with_oc(-3);
    "therm_only_mode":             test_therm_only_mode();
    "therm_reset_under_traffic":   test_therm_reset_under_traffic();
    "therm_reset_one_cycle":       test_therm_reset_one_cycle();
    "therm_trip_at_evaluation":    test_therm_trip_at_evaluation();
    default: begin
      if ($sscanf(name, "therm_random_%d", seed) == 1) test_therm_random(seed);
      else found = 1'b0;
    end
  endcase
endtask
