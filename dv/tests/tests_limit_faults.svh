// ============================================================================
// tests_limit_faults.svh : limiter floor, step, precision and rise tests
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned LF_FIXED_CODE     = 'hF0;
localparam int unsigned LF_GAIN           = 'h4000;
localparam int unsigned LF_SETTLE_US      = 4000;
localparam int unsigned LF_FLOOR_ABOVE    = 30;
localparam int unsigned LF_FLOOR_CHECK_US = 120;
localparam real         LF_WEIGHT         = 5.0 / 6.0;
localparam real         LF_STEP_CUT       = 0.90;
localparam real         LF_WINDOW_LIMIT   = 2.0;
localparam real         LF_RECOVERY_LIMIT = 2.0;

// Cap steps as fractions of the uncapped fast window
localparam real         LF_CAP_STEP0      = 7386.0 / 9734.0;
localparam real         LF_CAP_STEP1      = 7409.0 / 9734.0;
localparam real         LF_CAP_STEP2      = 5622.0 / 9734.0;
localparam int unsigned LF_CAP_STEP_US    = 400;
localparam int unsigned LF_CAP_TAIL_US    = 1600;

// Channel names in the order of the model's channels
localparam string       LF_CHANNEL [4]    = '{"fast window", "mid window", "slow window", "current"};

real lf_window;
real lf_alpha;

// ============================================================================
// Setup
// ============================================================================
// Legal tables with random non-decreasing steps. Entry 0 stays at or above
// the safe frequency and at or below the safe voltage.
function automatic vf_table_t lf_random_table();
  vf_table_t table_value;
  int        fcode;
  int        vcode;
  fcode = PWR_SAFE_FCODE + $urandom_range(16);
  vcode = PWR_SAFE_VCODE - 20 + $urandom_range(20);
  for (int i = 0; i < VF_ENTRIES; i++) begin
    table_value[i].fcode = FCODE_W'(fcode);
    table_value[i].vcode = VCODE_W'(vcode);
    fcode = fcode + $urandom_range(12);
    vcode = vcode + $urandom_range(5);
    if (fcode > 255) fcode = 255;
  end
  return table_value;
endfunction

// Limiter settings of these tests: no limit and no guard band on any
// channel, every window updated each µs
function automatic power_config lf_config();
  power_config cfg;
  cfg          = new();
  cfg.gain[0]  = LF_GAIN;
  cfg.gain[1]  = LF_GAIN;
  cfg.oc_fcode = PWR_OC_FCODE;
  cfg.oc_hold_us = PWR_OC_HOLD_US;
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    cfg.limit[w] = 'h3FFFF;
    cfg.guard[w] = 0;
    cfg.shift[w] = 0;
  end
  cfg.ilimit     = 'hFFF;
  cfg.iguard     = 0;
  cfg.ceil_floor = PWR_CEIL_FLOOR;
  cfg.fall_us    = PWR_FALL_US;
  return cfg;
endfunction

// Fixed mode at 0xF0 with the compute samples taken from the codes and no
// uncore power. The clusters' own load is kept light, because the samples
// no longer show it and its drop on the load line would otherwise take the
// rail under the table as the die warms.
task automatic lf_setup(input vf_table_t table_value, input real weights[NUM_CLUSTERS],
                        input int run_us);
  set_max_cycles(longint'(run_us) * CYCLES_PER_US);
  pwr_align_samples();
  u_plant.uncore_power_w = 0.0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    u_plant.set_workload(c, "compute", 1.0, 1024.0, 1.0e6, 0.1, 3.0, 0.02);
    u_plant.code_weight[c] = weights[c];
  end
  u_plant.code_sense = 1'b1;

  program_vf_tables(table_value, table_value);
  pwr_arb_config(table_value, LF_FIXED_CODE);
  set_safe(FCODE_W'(PWR_SAFE_FCODE), VCODE_W'(PWR_SAFE_VCODE), VCODE_W'(PWR_SAFE_VCODE));

  apb_write_ok(ADDR_MODE, PWR_MODE_DROOP_BITS | 32'(MODE_FIXED));
  apb_write_ok(ADDR_TIMEBASE, (32'(PWR_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_FIXED0, {4{8'(LF_FIXED_CODE)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(LF_FIXED_CODE)}});
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL),
                               8'(PWR_LL_GUARD_U), 8'(PWR_LL_GUARD_C)});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));
  pwr_cfg = lf_config();
  pwr_commit(pwr_cfg);

  pwr_monitor_on = 1'b1;
  pwr_enable();
  pwr_ceiling_check_on = 1'b1;
  u_plant.u_invariants.arm();
  lf_alpha  = real'(pwr_cfg.alpha[WIN_FAST]) / 65536.0;
  lf_window = 0.0;
endtask

function automatic void lf_uniform_weights(output real weights[NUM_CLUSTERS]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    weights[c] = LF_WEIGHT;
  end
endfunction

// Commit that returns once the model has taken it at the epoch tick
task automatic lf_commit(input power_config cfg);
  pwr_write_limits(cfg);
  pwr_model.stage(cfg);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(posedge clk); while (pwr_model.commit_waiting);
  pwr_cfg = cfg.copy();
endtask

// ============================================================================
// Measurements
// ============================================================================
// One µs, with the fast window of the requirement kept in real numbers so
// that it holds no rounding of the controller's own window
task automatic lf_us();
  @(pwr_us_done);
  lf_window = lf_window + lf_alpha * (real'(pwr_model.total_pwr) - lf_window);
endtask

task automatic lf_wait_us(input int count);
  repeat (count) lf_us();
endtask

function automatic real lf_pct(input real value, input int limit);
  return 100.0 * (value - real'(limit)) / real'(limit);
endfunction

// Largest input change a window of this α leaves unanswered
function automatic int lf_dead_band(input int alpha);
  return 32767 / alpha;
endfunction

function automatic int lf_channel_value(input int channel);
  return (channel < NUM_WINDOWS) ? pwr_model.window[channel] : pwr_model.i_filt;
endfunction

function automatic int lf_channel_sample(input int channel);
  return (channel < NUM_WINDOWS) ? pwr_model.total_pwr : pwr_model.snap_i[0];
endfunction

function automatic int lf_channel_alpha(input int channel);
  return pwr_cfg.alpha[(channel < NUM_WINDOWS) ? channel : WIN_FAST];
endfunction

// Waits until the samples stay put and every channel is within its dead band
// of them
task automatic lf_settle(input string when);
  int  waited;
  int  last_power;
  int  last_current;
  bit  settled;
  waited  = 0;
  settled = 1'b0;
  while (!settled && waited < LF_SETTLE_US) begin
    last_power   = pwr_model.total_pwr;
    last_current = pwr_model.snap_i[0];
    lf_us();
    waited++;
    settled = (pwr_model.total_pwr == last_power) && (pwr_model.snap_i[0] == last_current) &&
              !pwr_model.ceil_active;
    for (int n = 0; n < 4; n++) begin
      if (lf_channel_sample(n) - lf_channel_value(n) > lf_dead_band(lf_channel_alpha(n)) ||
          lf_channel_value(n) > lf_channel_sample(n)) begin
        settled = 1'b0;
      end
    end
  end
  if (!settled) begin
    error($sformatf("%s: samples and channels not settled after %0d us", when, waited));
  end
  note($sformatf("%s: power %0d, windows %0d %0d %0d, current %0d, filter %0d", when,
                 pwr_model.total_pwr, pwr_model.window[0], pwr_model.window[1],
                 pwr_model.window[2], pwr_model.snap_i[0], pwr_model.i_filt));
endtask

// ============================================================================
// CEIL_FLOOR raised above an active ceiling
// ============================================================================
// From the first µs evaluated with the new floor, an active ceiling must read
// at or above it, whether the ceiling would fall, hold or rise.
task automatic lf_floor_run(input power_config cfg, input string what);
  int floor_value;
  int below;
  int first_seen;
  int ceiling;

  floor_value    = int'(u_dut.limit_bus.ceiling) + LF_FLOOR_ABOVE;
  cfg.ceil_floor = (floor_value > 255) ? 255 : floor_value;
  note($sformatf("%s: ceiling %0d active %0b, CEIL_FLOOR to %0d", what, u_dut.limit_bus.ceiling,
                 u_dut.limit_bus.ceil_active, cfg.ceil_floor));
  lf_commit(cfg);
  lf_us();

  below      = 0;
  first_seen = -1;
  for (int n = 0; n < LF_FLOOR_CHECK_US; n++) begin
    lf_us();
    ceiling = int'(u_dut.limit_bus.ceiling);
    if (u_dut.limit_bus.ceil_active && ceiling < cfg.ceil_floor) begin
      below++;
      if (first_seen < 0) first_seen = ceiling;
    end
  end
  if (below != 0) begin
    error($sformatf("%s: ceiling below CEIL_FLOOR %0d in %0d of %0d us (first %0d)", what,
                    cfg.ceil_floor, below, LF_FLOOR_CHECK_US, first_seen));
  end
endtask

task automatic test_limit_floor_commit();
  real         weights [NUM_CLUSTERS];
  power_config cfg;
  int          uncapped;

  lf_uniform_weights(weights);
  lf_setup(default_vf_table(), weights, 3000);
  lf_wait_us(200);
  uncapped = pwr_model.total_pwr;

  // Cap at half, so the ceiling settles low
  cfg          = pwr_cfg.copy();
  cfg.limit[0] = uncapped / 2;
  cfg.guard[0] = cfg.limit[0] / 128;
  lf_commit(cfg);
  lf_wait_us(400);
  if (!u_dut.limit_bus.ceil_active) begin
    error("ceiling not active under a cap at half the power");
  end

  // Floor above the ceiling while the power stays over the cap
  lf_floor_run(cfg, "floor under the cap");

  // Floor above the ceiling again with the cap lifted, so the ceiling rises
  cfg          = pwr_cfg.copy();
  cfg.limit[0] = 'h3FFFF;
  cfg.guard[0] = 0;
  if (!u_dut.limit_bus.ceil_active) begin
    error("ceiling not active before the second floor commit");
  end
  lf_floor_run(cfg, "floor with the cap lifted");
  pwr_finish_checks(500);
endtask

// ============================================================================
// CEIL_CFG.STEP_MAX of 0
// ============================================================================
// A step of 0 must act as 1, so the ceiling falls from the held code and the
// fast window comes back under the cap within the requirement's two fast
// windows.
task automatic test_limit_step_max_zero();
  real         weights [NUM_CLUSTERS];
  power_config cfg;
  int          recovery_us;
  real         undershoot_pct;
  real         excess_pct;
  bit          total_over;
  int          start_code;
  int          lowest;
  int          tau_us;

  lf_uniform_weights(weights);
  lf_setup(default_vf_table(), weights, 3000);
  lf_wait_us(200);
  tau_us = 65536 / pwr_cfg.alpha[WIN_FAST];

  cfg          = pwr_cfg.copy();
  cfg.step_max = 0;
  cfg.fall_us  = 1;
  cfg.limit[0] = int'(real'(pwr_model.total_pwr) * LF_STEP_CUT);
  cfg.guard[0] = cfg.limit[0] / 64;
  note($sformatf("power %0d, LIMIT0 %0d with STEP_MAX 0", pwr_model.total_pwr, cfg.limit[0]));
  lf_commit(cfg);

  start_code = -1;
  lowest     = 255;
  fork
    pwr_recovery(8 * tau_us, recovery_us, undershoot_pct, excess_pct, total_over);
    repeat (8 * tau_us) begin
      @(pwr_us_done);
      if (u_dut.limit_bus.ceil_active) begin
        if (start_code < 0) start_code = int'(u_dut.limit_bus.ceiling);
        if (int'(u_dut.limit_bus.ceiling) < lowest) lowest = int'(u_dut.limit_bus.ceiling);
      end
    end
  join

  if (!total_over) begin
    error("power never went over the lowered cap, so the step was not exercised");
  end
  if (start_code < 0) begin
    error("ceiling never activated with STEP_MAX 0");
  end else if (lowest >= start_code) begin
    error($sformatf("ceiling never fell below its start %0d with STEP_MAX 0", start_code));
  end
  if (recovery_us < 0) begin
    error($sformatf("fast window not under the cap %0d us after the cut with STEP_MAX 0",
                    8 * tau_us));
    recovery_us = 8 * tau_us;
  end
  $display("METRIC limit_step_max_zero_recovery_windows %0.2f windows target %0.0f",
           real'(recovery_us) / real'(tau_us), LF_RECOVERY_LIMIT);
  if (real'(recovery_us) > LF_RECOVERY_LIMIT * real'(tau_us)) begin
    error($sformatf("back under the cap after %0d us, more than two fast windows",
                    recovery_us));
  end
  pwr_finish_checks(400);
endtask

// ============================================================================
// Overshoot smaller than a window's rounding
// ============================================================================
// Each channel in turn gets a limit half its dead band under a steady sample.
// The limiter must see the overshoot and take the sample under the limit.
task automatic lf_channel_run(input int channel);
  power_config cfg;
  int          limit;
  int          allowed_us;
  int          tau_us;
  bit          activated;
  bit          under;
  int          waited;

  cfg   = pwr_cfg.copy();
  limit = lf_channel_sample(channel) - lf_dead_band(lf_channel_alpha(channel)) / 2;
  if (channel < NUM_WINDOWS) begin
    cfg.limit[channel] = limit;
  end else begin
    cfg.ilimit = limit;
  end
  tau_us     = 65536 / lf_channel_alpha(channel);
  allowed_us = 2 * tau_us;
  note($sformatf("%s: sample %0d, value %0d, limit %0d", LF_CHANNEL[channel],
                 lf_channel_sample(channel), lf_channel_value(channel), limit));
  lf_commit(cfg);

  activated = 1'b0;
  under     = 1'b0;
  for (int n = 0; n < allowed_us && !(activated && under); n++) begin
    lf_us();
    if (pwr_model.ceil_active) activated = 1'b1;
    if (lf_channel_sample(channel) <= limit) under = 1'b1;
  end
  if (!activated) begin
    error($sformatf("%s: sample %0d over the limit %0d by less than the dead band, ceiling idle for %0d us (value %0d)",
                    LF_CHANNEL[channel], lf_channel_sample(channel), limit, allowed_us,
                    lf_channel_value(channel)));
  end
  if (!under) begin
    error($sformatf("%s: sample %0d still over the limit %0d after %0d us", LF_CHANNEL[channel],
                    lf_channel_sample(channel), limit, allowed_us));
  end

  // Limits lifted again and the ceiling released
  lf_commit(lf_config());
  waited = 0;
  while (pwr_model.ceil_active && waited < 400) begin
    lf_us();
    waited++;
  end
  if (pwr_model.ceil_active) begin
    error($sformatf("%s: ceiling not released after the limits were lifted", LF_CHANNEL[channel]));
  end
endtask

task automatic test_limit_window_resolution();
  real         weights [NUM_CLUSTERS];
  power_config cfg;
  int          limit;
  int          recovery_us;
  int          tau_us;
  int          steady_us;
  int          last_power;
  real         worst_pct;

  lf_uniform_weights(weights);
  lf_setup(default_vf_table(), weights, 30000);
  tau_us = 65536 / pwr_cfg.alpha[WIN_FAST];

  // Each channel on its own
  for (int n = 0; n < 4; n++) begin
    lf_settle($sformatf("before the %s", LF_CHANNEL[n]));
    lf_channel_run(n);
  end

  // LIMIT0 at the settled fast window, then the current per code rises by up
  // to half
  lf_settle("before the load step");
  cfg          = pwr_cfg.copy();
  cfg.limit[0] = pwr_model.window[WIN_FAST];
  limit        = cfg.limit[0];
  lf_commit(cfg);
  lf_wait_us(20);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    u_plant.code_weight[c] = weights[c] * (1.0 + real'($urandom_range(50)) / 100.0);
  end
  lf_window   = real'(pwr_model.total_pwr);
  recovery_us = -1;
  for (int n = 1; n <= 8 * tau_us; n++) begin
    lf_us();
    if (recovery_us < 0 && n > 4 && lf_window <= real'(limit)) recovery_us = n;
  end
  if (recovery_us < 0) begin
    error($sformatf("fast window %0.1f not under the cap %0d %0d us after the load step",
                    lf_window, limit, 8 * tau_us));
    recovery_us = 8 * tau_us;
  end
  $display("METRIC limit_load_step_recovery_windows %0.2f windows target %0.0f",
           real'(recovery_us) / real'(tau_us), LF_RECOVERY_LIMIT);
  if (real'(recovery_us) > LF_RECOVERY_LIMIT * real'(tau_us)) begin
    error($sformatf("back under the cap %0d us after the load step", recovery_us));
  end

  // A steady power over the cap is never left standing
  worst_pct  = -100.0;
  steady_us  = 0;
  last_power = pwr_model.total_pwr;
  repeat (400) begin
    lf_us();
    steady_us  = (pwr_model.total_pwr == last_power) ? steady_us + 1 : 0;
    last_power = pwr_model.total_pwr;
    if (lf_pct(lf_window, limit) > worst_pct) worst_pct = lf_pct(lf_window, limit);
  end
  $display("METRIC limit_load_step_window_max_over_cap_pct %0.2f pct target %0.0f", worst_pct,
           LF_WINDOW_LIMIT);
  if (steady_us >= tau_us && last_power > limit) begin
    error($sformatf("power steady at %0d for %0d us, over the cap %0d", last_power, steady_us,
                    limit));
  end
  if (worst_pct > LF_WINDOW_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap after the load step", worst_pct));
  end
  pwr_finish_checks(1000);
endtask

// ============================================================================
// Cap steps with a random table
// ============================================================================
// The fast window must stay within 2 % of the cap once two fast windows have
// passed after each step.
task automatic lf_cap_step(input real fraction, input int uncapped, input int us, input int tau_us,
                           inout real worst_pct, inout int peak, inout int peak_limit);
  power_config cfg;
  cfg          = pwr_cfg.copy();
  cfg.limit[0] = int'(real'(uncapped) * fraction);
  note($sformatf("LIMIT0 to %0d", cfg.limit[0]));
  lf_commit(cfg);
  for (int n = 1; n <= us; n++) begin
    lf_us();
    if (n > LF_RECOVERY_LIMIT * tau_us) begin
      if (lf_pct(lf_window, cfg.limit[0]) > worst_pct) begin
        worst_pct = lf_pct(lf_window, cfg.limit[0]);
      end
      if (pwr_model.window[WIN_FAST] - cfg.limit[0] > peak - peak_limit) begin
        peak       = pwr_model.window[WIN_FAST];
        peak_limit = cfg.limit[0];
      end
    end
  end
endtask

task automatic test_limit_cap_steps();
  real       weights [NUM_CLUSTERS];
  vf_table_t table_value;
  int        uncapped;
  int        tau_us;
  int        peak;
  int        peak_limit;
  real       worst_pct;

  table_value = lf_random_table();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    weights[c] = real'(3 + $urandom_range(4)) / 6.0;
  end
  lf_setup(table_value, weights, 6000);
  tau_us = 65536 / pwr_cfg.alpha[WIN_FAST];
  lf_wait_us(400);
  uncapped  = pwr_model.window[WIN_FAST];
  lf_window = real'(uncapped);
  note($sformatf("uncapped fast window %0d, top entry {%0d, %0d}", uncapped,
                 table_value[VF_ENTRIES-1].vcode, table_value[VF_ENTRIES-1].fcode));

  worst_pct  = -100.0;
  peak       = 0;
  peak_limit = 0;
  lf_cap_step(LF_CAP_STEP0, uncapped, LF_CAP_STEP_US, tau_us, worst_pct, peak, peak_limit);
  lf_cap_step(LF_CAP_STEP1, uncapped, LF_CAP_STEP_US, tau_us, worst_pct, peak, peak_limit);
  lf_cap_step(LF_CAP_STEP2, uncapped, LF_CAP_TAIL_US, tau_us, worst_pct, peak, peak_limit);

  $display("METRIC limit_cap_steps_window_max_over_cap_pct %0.2f pct target %0.0f", worst_pct,
           LF_WINDOW_LIMIT);
  note($sformatf("controller fast window peak %0d under LIMIT0 %0d (%0.2f%%)", peak, peak_limit,
                 lf_pct(real'(peak), peak_limit)));
  if (worst_pct > LF_WINDOW_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap after the cap steps", worst_pct));
  end
  if (lf_pct(real'(peak), peak_limit) > LF_WINDOW_LIMIT) begin
    error($sformatf("controller fast window %0d, %0.2f%% over LIMIT0 %0d", peak,
                    lf_pct(real'(peak), peak_limit), peak_limit));
  end
  pwr_finish_checks(2000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_limit_faults_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "limit_floor_commit":      test_limit_floor_commit();
    "limit_step_max_zero":     test_limit_step_max_zero();
    "limit_window_resolution": test_limit_window_resolution();
    "limit_cap_steps":         test_limit_cap_steps();
    default:                   found = 1'b0;
  endcase
endtask
