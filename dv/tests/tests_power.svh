// ============================================================================
// tests_power.svh : telemetry and power loop tests
// ============================================================================

// ============================================================================
// Power loop settings
// ============================================================================
localparam int unsigned PWR_EPOCH_US       = 20;
localparam int unsigned PWR_FAST_TAU_US    = 50;
localparam int unsigned PWR_COMPARE_DELAY  = 64;
localparam int unsigned PWR_VALID_LATENCY  = 5;
localparam int unsigned PWR_FIXED_CODE     = 230;
localparam int unsigned PWR_SAFE_FCODE     = 64;
localparam int unsigned PWR_SAFE_VCODE     = 60;
localparam int unsigned PWR_LL_GUARD_C     = 20;
localparam int unsigned PWR_LL_GUARD_U     = 4;
localparam int unsigned PWR_UNCORE_SEL     = 10;
localparam int unsigned PWR_SLEW           = 15;
localparam int unsigned PWR_QUIET          = 'h100;
localparam int unsigned PWR_OC_FCODE       = 100;
localparam int unsigned PWR_OC_HOLD_US     = 8;
localparam int unsigned PWR_CEIL_FLOOR     = 64;
localparam int unsigned PWR_SHORT_US_DELAY = 17;
localparam int unsigned PWR_DRIFT_CYCLES   = 21;
localparam real         PWR_OVER_LIMIT     = 0.625;
localparam real         PWR_OVER_LOW       = 0.70;
localparam logic [31:0] PWR_MODE_DROOP_BITS = 32'h30;
localparam real         PWR_UNIT_W         = 0.020;
localparam real         PWR_STEADY_LIMIT   = 2.0;
localparam real         PWR_RECOVERY_LIMIT = 2.0;

// A cut shows in the sampled power up to 5 us after the fall: 2 us of relock,
// two sensor samples 1 us apart before the median of three moves, and up to
// 1 us to the next snapshot. Falls are spaced by that much, so that the next
// fall is judged on a sample that already holds the last cut.
localparam int unsigned PWR_FALL_US        = 5;

// ============================================================================
// Reference model and monitor
// ============================================================================
proxy_power_model pwr_model;
power_config pwr_cfg;
seq_config   pwr_arb_cfg;
arb_model    pwr_arb;

bit     pwr_monitor_on;
bit     pwr_trace;
bit     pwr_ceiling_check_on;
int     pwr_compare_wait;
int     pwr_compare_delay;
int     pwr_since_tick;
bit     pwr_running;
bit     pwr_prev_oc_active;
bit     pwr_active_seen;
int     pwr_rail_checks;
int     pwr_limit_checks;
int     pwr_ceiling_checks;
int     pwr_max_total;
int     pwr_mismatches;
longint pwr_commit_cycle;
bit     pwr_lambda_every_cycle;
int     pwr_lambda_seen;
int     pwr_mode_shadow;
event   pwr_us_done;

initial begin
  pwr_model            = new();
  pwr_cfg              = new();
  pwr_arb_cfg          = new();
  pwr_arb              = new(pwr_arb_cfg);
  pwr_monitor_on       = 1'b0;
  pwr_trace            = $test$plusargs("PWR_TRACE");
  pwr_ceiling_check_on = 1'b0;
  pwr_compare_wait     = 0;
  pwr_compare_delay    = PWR_COMPARE_DELAY;
  pwr_since_tick       = 0;
  pwr_running          = 1'b0;
  pwr_prev_oc_active   = 1'b0;
  pwr_active_seen      = 1'b0;
  pwr_rail_checks      = 0;
  pwr_limit_checks     = 0;
  pwr_ceiling_checks   = 0;
  pwr_max_total        = 0;
  pwr_mismatches       = 0;
  pwr_commit_cycle     = -1;
  pwr_lambda_every_cycle = 1'b0;
  pwr_lambda_seen        = 0;
  pwr_mode_shadow        = 0;
end

// While the compute rail is stale the limiter takes the proxy's rail
// estimate, so the model is handed each estimate of the proxy model
always @(prx_round_done) begin
  pwr_model.take_estimate(prx_model.out.rail_est);
end

// Mismatches are capped in the log so that a broken unit does not drown it
task automatic pwr_mismatch(input string msg);
  pwr_mismatches++;
  if (pwr_mismatches <= 20) begin
    error(msg);
  end else begin
    error_count++;
  end
endtask

// Highest held code of the sequencer, which starts the limiter ceiling
function automatic int pwr_highest_held();
  int highest;
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(u_dut.dvfs_bus.fcode_held[c]) > highest) begin
      highest = int'(u_dut.dvfs_bus.fcode_held[c]);
    end
  end
  return highest;
endfunction

task automatic pwr_compare(input string what, input longint seen, input longint expected);
  if (seen != expected) begin
    pwr_mismatch($sformatf("%s is %0d, model %0d", what, seen, expected));
  end
endtask

// Highest grant without the limiter ceiling, from the arbiter model with no
// climber or thermal unit; the start-up safe point lasts until RUNNING is read
function automatic int pwr_highest_grant();
  arb_result_t result;
  int          open_requests [NUM_CLUSTERS];
  int          open_ceilings [NUM_CLUSTERS];
  int          held          [NUM_CLUSTERS];
  int          highest;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    open_requests[c] = 255;
    open_ceilings[c] = 255;
    held[c]          = 0;
  end
  result  = pwr_arb.evaluate(open_requests, 255, open_ceilings,
                             pwr_model.oc_active ? pwr_model.cfg.oc_fcode : 255,
                             pwr_model.oc_active, 1'b0, !pwr_running, held);
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (result.grant[c] > highest) begin
      highest = result.grant[c];
    end
  end
  return highest;
endfunction

// ----------------------------------------------------------------------------
// Ceiling and highest grant of the microsecond just evaluated
// ----------------------------------------------------------------------------
// The grant is compared only while the overcurrent state has held for a
// whole microsecond, because an alert edge may fall on either side of the
// sample point.
task automatic pwr_check_ceiling();
  int ceiling;
  bit active;
  int grant_max;
  ceiling   = int'(u_dut.limit_bus.ceiling);
  active    = u_dut.limit_bus.ceil_active;
  grant_max = int'(u_dut.grant_bus.grant_max);

  if (active != pwr_model.ceil_active || ceiling != pwr_model.ceiling) begin
    pwr_mismatch($sformatf("ceiling %0d active %0b, model %0d active %0b (hot %b over %b, %s)",
                           ceiling, active, pwr_model.ceiling, pwr_model.ceil_active,
                           pwr_model.hot_flags(), pwr_model.over_flags(),
                           $sformatf("step %0d, highest grant %0d", pwr_model.fall_step(),
                                     pwr_model.highest_grant)));
    pwr_model.follow_ceiling(ceiling, active);
  end

  if (pwr_running && pwr_model.oc_active == pwr_prev_oc_active) begin
    pwr_compare("highest grant without the limiter ceiling", grant_max, pwr_highest_grant());
  end
  pwr_prev_oc_active = pwr_model.oc_active;

  if (active) begin
    pwr_active_seen = 1'b1;
  end
  pwr_ceiling_checks++;
endtask

// ----------------------------------------------------------------------------
// Limiter outputs after the microsecond's update
// ----------------------------------------------------------------------------
task automatic pwr_check_limiter();
  pwr_compare("TOTAL_PWR", u_dut.limit_bus.total_pwr, pwr_model.total_pwr);
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    pwr_compare($sformatf("window %0d", w), u_dut.limit_bus.window[w], pwr_model.window[w]);
  end
  pwr_compare("i_filt", u_dut.limit_bus.i_filt, pwr_model.i_filt);
  pwr_compare("headroom", $signed(u_dut.limit_bus.headroom), pwr_model.headroom);
  pwr_compare("lambda", u_dut.limit_bus.lambda, pwr_lambda_seen);
  for (int r = 0; r < NUM_RAILS; r++) begin
    pwr_compare($sformatf("rail %0d stale", r), u_dut.telem_bus.stale[r], pwr_model.stale[r]);
    pwr_compare($sformatf("rail %0d median voltage", r), u_dut.telem_bus.v_med[r],
                pwr_model.v_med[r]);
    pwr_compare($sformatf("rail %0d median current", r), u_dut.telem_bus.i_med[r],
                pwr_model.i_med[r]);
  end
  if (pwr_model.total_pwr > pwr_max_total) begin
    pwr_max_total = pwr_model.total_pwr;
  end
  pwr_limit_checks++;
endtask

// ----------------------------------------------------------------------------
// Cycle monitor on the sample pins
// ----------------------------------------------------------------------------
// Power valid has a fixed place after the tick. Every other output is
// compared once per microsecond, pwr_compare_delay cycles after the valid,
// when the limiter pipeline has settled. Tests with a short microsecond
// shorten the delay so that the compare lands before the next valid.
always @(posedge clk) begin
  int  v_code [2];
  int  i_code [2];
  bit  us_tick;
  bit  epoch_tick;
  bit  commit_before;

  if (rst_n !== 1'b1) begin
    pwr_model.reset();
    pwr_compare_wait = 0;
    pwr_since_tick   = 0;
    pwr_mode_shadow  = 0;
  end else begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      v_code[r] = int'(rail_v[r]);
      i_code[r] = int'(rail_i[r]);
    end
    us_tick    = (u_dut.tick_bus.us_tick === 1'b1);
    epoch_tick = (u_dut.tick_bus.epoch_tick === 1'b1);
    if (pwr_monitor_on && us_tick && pwr_model.power_due) begin
      pwr_mismatch("no power valid between two microsecond ticks");
    end
    // Registered alert and overcurrent ceiling, one cycle behind the pins
    if (pwr_monitor_on) begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (u_dut.telem_bus.oc_alert[r] !== pwr_model.oc_reg[r]) begin
          pwr_mismatch($sformatf("rail %0d registered alert %b, model %0b", r,
                                 u_dut.telem_bus.oc_alert[r], pwr_model.oc_reg[r]));
        end
      end
      if (u_dut.telem_bus.oc_active !== pwr_model.oc_active) begin
        pwr_mismatch($sformatf("overcurrent ceiling active %b, model %0b",
                               u_dut.telem_bus.oc_active, pwr_model.oc_active));
      end
    end
    // λ of this cycle, for the compare after the model has moved on
    pwr_lambda_seen = pwr_model.lambda;
    if (pwr_lambda_every_cycle && int'(u_dut.limit_bus.lambda) != pwr_model.lambda) begin
      pwr_mismatch($sformatf("lambda %0d in cycle %0d, model %0d", u_dut.limit_bus.lambda,
                             cycle_count, pwr_model.lambda));
    end
    // The mode comes from the MODE writes on the bus, so that every staged
    // commit carries the mode that the controller will load
    if (pwr_model.commit_waiting) begin
      pwr_model.staged.mode = pwr_mode_shadow;
    end
    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b1 &&
        apb.pready === 1'b1 && apb.paddr == ADDR_MODE && apb.pstrb[0] === 1'b1) begin
      pwr_mode_shadow = int'(apb.pwdata[1:0]);
    end

    commit_before = pwr_model.commit_waiting;
    pwr_model.highest_held = pwr_highest_held();
    pwr_model.climbing     = (u_dut.climb_bus.running === 1'b1);
    pwr_model.price_valid  = (u_dut.climb_bus.price_valid === 1'b1);
    pwr_model.price_asks   = int'(u_dut.climb_bus.asks);
    pwr_model.price_ask_max = int'(u_dut.climb_bus.ask_max);
    pwr_model.price_room   = int'($signed(u_dut.climb_bus.room));
    pwr_model.clock(us_tick, epoch_tick, rail_valid, v_code, i_code, oc_alert);
    if (commit_before && !pwr_model.commit_waiting) begin
      pwr_commit_cycle = cycle_count;
    end

    pwr_since_tick = us_tick ? 0 : pwr_since_tick + 1;

    if (u_dut.telem_bus.pwr_valid === 1'b1) begin
      if (pwr_monitor_on) begin
        if (!pwr_model.power_due) begin
          pwr_mismatch("power valid with no microsecond tick before it");
        end else if (pwr_since_tick != PWR_VALID_LATENCY) begin
          pwr_mismatch($sformatf("power valid %0d cycles after the tick, expected %0d",
                                 pwr_since_tick, PWR_VALID_LATENCY));
        end
      end
      pwr_model.highest_grant = pwr_highest_grant();
      pwr_model.power_valid_proxy();
      if (pwr_monitor_on) begin
        for (int r = 0; r < NUM_RAILS; r++) begin
          pwr_compare($sformatf("rail %0d power", r), u_dut.telem_bus.rail_pwr[r],
                      pwr_model.rail_pwr[r]);
        end
        pwr_rail_checks++;
      end
      pwr_compare_wait = pwr_compare_delay;
    end else if (pwr_compare_wait > 0) begin
      pwr_compare_wait--;
      if (pwr_compare_wait == 0) begin
        if (pwr_monitor_on) begin
          pwr_check_limiter();
          // Rows that leave the ceiling unchecked give the model the
          // controller's ceiling, which λ's cut flag reads
          if (pwr_ceiling_check_on) begin
            pwr_check_ceiling();
          end else begin
            pwr_model.follow_ceiling(int'(u_dut.limit_bus.ceiling), u_dut.limit_bus.ceil_active);
          end
        end
        if (pwr_trace) begin
          $display("PWR %0d x %0d y %0d %0d %0d limit %0d ceiling %0d/%0b model %0d/%0b %s %0d",
                   cycle_count / CYCLES_PER_US, pwr_model.total_pwr, pwr_model.window[0],
                   pwr_model.window[1], pwr_model.window[2], pwr_model.cfg.limit[0],
                   u_dut.limit_bus.ceiling, u_dut.limit_bus.ceil_active, pwr_model.ceiling,
                   pwr_model.ceil_active, $sformatf("hot %b over %b i", pwr_model.hot_flags(),
                                                    pwr_model.over_flags()), pwr_model.snap_i[0]);
        end
        ->pwr_us_done;
      end
    end
  end
end

// ============================================================================
// Setup
// ============================================================================
function automatic int pwr_units(input real watts);
  return int'(watts / PWR_UNIT_W);
endfunction

function automatic real pwr_watts(input int units);
  return real'(units) * PWR_UNIT_W;
endfunction

// Limits from the scenario: cap_w for the fast window, mid_w and slow_w for
// the others (no limit when absent)
function automatic void pwr_config_from_scenario();
  pwr_cfg          = new();
  pwr_cfg.gain[0]  = lyr_plant_pkg::rail_gain(lyr_plant_pkg::SAMPLE_I_LSB_COMPUTE);
  pwr_cfg.gain[1]  = lyr_plant_pkg::rail_gain(lyr_plant_pkg::SAMPLE_I_LSB_UNCORE);
  pwr_cfg.oc_fcode = PWR_OC_FCODE;
  pwr_cfg.oc_hold_us = PWR_OC_HOLD_US;
  pwr_cfg.limit[0] = pwr_units(u_plant.scenario_real("cap_w", 5000.0));
  pwr_cfg.limit[1] = pwr_units(u_plant.scenario_real("mid_w", 5000.0));
  pwr_cfg.limit[2] = pwr_units(u_plant.scenario_real("slow_w", 5000.0));
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    if (pwr_cfg.limit[w] > 'h3FFFF) begin
      pwr_cfg.limit[w] = 'h3FFFF;
    end
    pwr_cfg.guard[w] = pwr_cfg.limit[w] / 64;
  end
  pwr_cfg.shift[1]   = 2;
  pwr_cfg.alpha[1]   = 1748;
  pwr_cfg.shift[2]   = 4;
  pwr_cfg.alpha[2]   = 2621;
  pwr_cfg.ceil_floor = PWR_CEIL_FLOOR;
  pwr_cfg.fall_us    = PWR_FALL_US;
endfunction

task automatic pwr_write_limits(input power_config cfg);
  apb_write_ok(ADDR_TELEM_GAIN, cfg.telem_gain_word());
  apb_write_ok(ADDR_TELEM_CFG, cfg.telem_cfg_word());
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    apb_write_ok(word(ADDR_LIMIT0, w), 32'(cfg.limit[w]));
  end
  apb_write_ok(ADDR_GUARD01, cfg.guard01_word());
  apb_write_ok(ADDR_GUARD2, 32'(cfg.guard[2]));
  apb_write_ok(ADDR_ALPHA01, cfg.alpha01_word());
  apb_write_ok(ADDR_ALPHA2, 32'(cfg.alpha[2]));
  apb_write_ok(ADDR_WSHIFT, cfg.wshift_word());
  apb_write_ok(ADDR_ILIMIT, cfg.ilimit_word());
  apb_write_ok(ADDR_LAMBDA_CFG, 32'(cfg.lambda_shift));
  apb_write_ok(ADDR_LAMBDA_RANGE, cfg.lambda_range_word());
  apb_write_ok(ADDR_LAMBDA_ADAPT, cfg.lambda_adapt_word());
  apb_write_ok(ADDR_CEIL_CFG, cfg.ceil_cfg_word());
endtask

// The model takes the new limits at the same epoch tick as the controller
task automatic pwr_commit(input power_config cfg);
  pwr_write_limits(cfg);
  pwr_model.stage(cfg);
  commit_and_wait();
endtask

// Samples are placed well away from the controller's tick, so that no
// sample meets a snapshot
task automatic pwr_align_samples(input int compute_offset = 200, input int uncore_offset = 210);
  int plant_phase;
  do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  plant_phase = u_plant.cycle_in_us;
  u_plant.u_sense_compute.phase_cycles = (plant_phase + compute_offset) % CYCLES_PER_US;
  u_plant.u_sense_uncore.phase_cycles  = (plant_phase + uncore_offset) % CYCLES_PER_US;
endtask

task automatic pwr_enable();
  logic [31:0] status;
  longint      start;
  apb_write_ok(ADDR_CTRL, 32'h1 << CTRL_EN);
  pwr_model.set_enabled(1'b1);
  apb_read_ok(ADDR_STATUS, status);
  if (!status[STATUS_ENABLED]) begin
    error($sformatf("enable refused, STATUS 0x%08h", status));
    return;
  end
  start = cycle_count;
  do begin
    wait_cycles(256);
    apb_read_ok(ADDR_STATUS, status);
  end while (!status[STATUS_RUNNING] && cycle_count - start < 400 * CYCLES_PER_US);
  if (!status[STATUS_RUNNING]) begin
    error($sformatf("not running 400 us after enable, STATUS 0x%08h", status));
  end
  pwr_running = status[STATUS_RUNNING];
endtask

// Arbiter configuration as programmed by pwr_setup
function automatic void pwr_arb_config(input vf_table_t table_value, input int fixed_code);
  pwr_arb_cfg = new();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    pwr_arb_cfg.set_entry(RAIL_COMPUTE, i, int'(table_value[i].vcode), int'(table_value[i].fcode));
    pwr_arb_cfg.set_entry(RAIL_UNCORE, i, int'(table_value[i].vcode), int'(table_value[i].fcode));
  end
  pwr_arb_cfg.ll_guard[RAIL_COMPUTE] = PWR_LL_GUARD_C;
  pwr_arb_cfg.ll_guard[RAIL_UNCORE]  = PWR_LL_GUARD_U;
  pwr_arb_cfg.uncore_sel             = PWR_UNCORE_SEL;
  pwr_arb_cfg.safe_fcode             = PWR_SAFE_FCODE;
  pwr_arb_cfg.safe_vcode[0]          = PWR_SAFE_VCODE;
  pwr_arb_cfg.safe_vcode[1]          = PWR_SAFE_VCODE;
  pwr_arb_cfg.mode                   = MODE_FIXED;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    pwr_arb_cfg.fixed[c] = fixed_code;
  end
  pwr_arb = new(pwr_arb_cfg);
endfunction

// Fixed mode at a point above what the cap allows, so the ceiling does the work
task automatic pwr_setup(input string scenario, input int fixed_code = PWR_FIXED_CODE,
                         input int mode = MODE_FIXED);
  load_scenario(scenario);
  set_max_cycles(longint'(u_plant.scenario_real("run_us", 4000.0)) * CYCLES_PER_US);
  pwr_align_samples();

  program_vf_tables(default_vf_table(), default_vf_table());
  pwr_arb_config(default_vf_table(), fixed_code);
  pwr_arb_cfg.mode = mode;
  set_safe(FCODE_W'(PWR_SAFE_FCODE), VCODE_W'(PWR_SAFE_VCODE), VCODE_W'(PWR_SAFE_VCODE));

  apb_write_ok(ADDR_MODE, PWR_MODE_DROOP_BITS | 32'(mode));
  apb_write_ok(ADDR_TIMEBASE, (32'(PWR_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_FIXED0, {4{8'(fixed_code)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(fixed_code)}});
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL),
                               8'(PWR_LL_GUARD_U), 8'(PWR_LL_GUARD_C)});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));
  pwr_config_from_scenario();
  pwr_commit(pwr_cfg);

  pwr_monitor_on = 1'b1;
  pwr_enable();
  pwr_ceiling_check_on = 1'b1;
  u_plant.u_invariants.arm();
  u_plant.start_phases();
endtask

// ============================================================================
// Measurements
// ============================================================================
task automatic pwr_wait_us(input int count);
  repeat (count) @(pwr_us_done);
endtask

// Largest excess of the fast window over its limit, in percent of the limit
task automatic pwr_steady_excess(input int us, output real worst_pct);
  real pct;
  worst_pct = -100.0;
  repeat (us) begin
    @(pwr_us_done);
    pct = 100.0 * real'(pwr_model.window[WIN_FAST] - pwr_model.cfg.limit[WIN_FAST]) /
          real'(pwr_model.cfg.limit[WIN_FAST]);
    if (pct > worst_pct) begin
      worst_pct = pct;
    end
  end
endtask

// Microseconds from the step until the fast window is first back at or under
// its limit (0 if it never went over, -1 if it never came back), the deepest
// undershoot and the largest excess after that in percent of the limit, and
// whether the total power itself went over
task automatic pwr_recovery(input int us, output int recovery_us, output real undershoot_pct,
                            output real excess_pct, output bit total_over);
  int window_trace [$];
  int limit;
  int first_over;
  int lowest;
  int highest;
  limit       = pwr_model.cfg.limit[WIN_FAST];
  total_over  = 1'b0;
  first_over  = -1;
  recovery_us = -1;
  for (int n = 1; n <= us; n++) begin
    @(pwr_us_done);
    window_trace.push_back(pwr_model.window[WIN_FAST]);
    if (first_over < 0 && pwr_model.window[WIN_FAST] > limit) begin
      first_over = n;
    end
    if (first_over >= 0 && recovery_us < 0 && pwr_model.window[WIN_FAST] <= limit) begin
      recovery_us = n;
    end
    if (pwr_model.total_pwr > limit) begin
      total_over = 1'b1;
    end
  end
  if (first_over < 0) begin
    recovery_us = 0;
  end
  lowest  = limit;
  highest = 0;
  if (recovery_us >= 0) begin
    for (int n = recovery_us; n < us; n++) begin
      if (window_trace[n] < lowest) lowest = window_trace[n];
      if (window_trace[n] > highest) highest = window_trace[n];
    end
  end
  undershoot_pct = 100.0 * real'(limit - lowest) / real'(limit);
  excess_pct     = 100.0 * real'(highest - limit) / real'(limit);
endtask

// Error when the fast window came back over the cap after recovering
task automatic pwr_check_excess(input real excess_pct, input string what);
  if (excess_pct > PWR_STEADY_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap after recovering from the %s",
                    excess_pct, what));
  end
endtask

// A test claims nothing unless the monitor compared enough microseconds
task automatic pwr_finish_checks(input int min_us);
  if (pwr_rail_checks < min_us || pwr_limit_checks < min_us) begin
    error($sformatf("only %0d rail and %0d limiter comparisons made", pwr_rail_checks,
                    pwr_limit_checks));
  end
  note($sformatf("power checks: %0d rail, %0d limiter, %0d ceiling, %0d mismatches",
                 pwr_rail_checks, pwr_limit_checks, pwr_ceiling_checks, pwr_mismatches));
  note($sformatf("model ceiling: %0d activations, %0d releases", pwr_model.activations,
                 pwr_model.releases));
endtask

task automatic pwr_read_status(output logic [31:0] status);
  apb_read_ok(ADDR_STATUS, status);
endtask

// ============================================================================
// Tests
// ============================================================================
task automatic test_glitch_rejection();
  int  base_power;
  int  compute_power;
  int  low;
  int  high;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(300);
  base_power = pwr_model.rail_pwr[RAIL_COMPUTE];
  low        = base_power;
  high       = base_power;

  for (int n = 0; n < 12; n++) begin
    case (n % 4)
      0: u_plant.u_sense_compute.inject_glitch(-1, 4095);
      1: u_plant.u_sense_compute.inject_glitch(4095, -1);
      2: u_plant.u_sense_compute.inject_glitch(0, 0);
      default: u_plant.u_sense_uncore.inject_glitch(4095, 4095);
    endcase
    repeat (6) begin
      @(pwr_us_done);
      compute_power = int'(u_dut.telem_bus.rail_pwr[RAIL_COMPUTE]);
      if (compute_power < low) low = compute_power;
      if (compute_power > high) high = compute_power;
    end
  end

  if (real'(high - low) > 0.05 * real'(base_power)) begin
    error($sformatf("compute power moved %0d..%0d around %0d through single glitches", low,
                    high, base_power));
  end
  if (pwr_active_seen) begin
    error("limiter ceiling activated during glitches below the cap");
  end
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (pwr_model.stale_events[r] != 1) begin
      error($sformatf("rail %0d changed staleness %0d times through glitches", r,
                      pwr_model.stale_events[r]));
    end
  end
  pwr_finish_checks(300);
endtask

task automatic test_stale_recovery(input int rail);
  logic [31:0] status;
  logic [31:0] irq_status;
  int          held_power;
  int          stale_us;

  pwr_setup("dv/tests/cases/pwr_cap.scn");
  pwr_wait_us(400);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  stale_us = 30;
  if (rail == RAIL_COMPUTE) begin
    u_plant.u_sense_compute.start_dropout(stale_us);
  end else begin
    u_plant.u_sense_uncore.start_dropout(stale_us);
  end
  pwr_wait_us(10);
  held_power = pwr_model.rail_pwr[rail];
  pwr_read_status(status);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!status[STATUS_STALE + rail]) begin
    error($sformatf("rail %0d not stale 10 us into a dropout (STATUS 0x%08h)", rail, status));
  end
  if (status[STATUS_STALE + (1 - rail)]) begin
    error($sformatf("rail %0d stale during a dropout of rail %0d", 1 - rail, rail));
  end
  if (!irq_status[IRQ_STALE]) begin
    error("IRQ_STATUS.STALE not set when the rail went stale");
  end
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_STALE);

  repeat (10) begin
    @(pwr_us_done);
    if (u_dut.telem_bus.rail_pwr[rail] != held_power) begin
      error($sformatf("stale rail %0d power moved from %0d to %0d", rail, held_power,
                      u_dut.telem_bus.rail_pwr[rail]));
    end
  end

  pwr_wait_us(stale_us);
  pwr_read_status(status);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (status[STATUS_STALE + rail]) begin
    error($sformatf("rail %0d still stale after samples resumed", rail));
  end
  if (!irq_status[IRQ_STALE]) begin
    error("IRQ_STATUS.STALE not set when the rail became fresh");
  end
  if (pwr_model.stale_events[rail] < 3) begin
    error("model saw no stale and fresh transition");
  end
  pwr_wait_us(200);
  pwr_finish_checks(600);
endtask

task automatic test_oc_alert_ceiling();
  logic [31:0] status;
  logic [31:0] ceiling;
  logic [31:0] irq_status;
  logic [31:0] grants [2];
  real         top_ghz;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(200);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  // Compute alert
  u_plant.u_sense_compute.oc_force = 1'b1;
  wait_cycles(8);
  pwr_read_status(status);
  apb_read_ok(ADDR_CEILING, ceiling);
  if (!status[STATUS_OC + RAIL_COMPUTE] || !status[STATUS_OC_ACTIVE]) begin
    error($sformatf("compute alert not seen in STATUS 0x%08h", status));
  end
  if (ceiling[23:16] != PWR_OC_FCODE || !ceiling[24]) begin
    error($sformatf("CEILING 0x%08h, expected overcurrent code %0d active", ceiling,
                    PWR_OC_FCODE));
  end
  pwr_wait_us(60);
  apb_read_ok(ADDR_GRANT0, grants[0]);
  apb_read_ok(ADDR_GRANT1, grants[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (grants[c/4][8*(c%4)+:8] > PWR_OC_FCODE) begin
      error($sformatf("cluster %0d grant %0d above the overcurrent ceiling", c,
                      grants[c/4][8*(c%4)+:8]));
    end
    if (u_plant.f_ghz[c] > lyr_plant_pkg::fcode_to_ghz(PWR_OC_FCODE) + 1.0e-6) begin
      error($sformatf("cluster %0d still at %0.3f GHz 60 us into the alert", c,
                      u_plant.f_ghz[c]));
    end
  end
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_OC_COMPUTE] || irq_status[IRQ_OC_UNCORE]) begin
    error($sformatf("IRQ_STATUS 0x%04h after a compute alert", irq_status));
  end

  // Hold after the alert falls
  u_plant.u_sense_compute.oc_force = 1'b0;
  do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  wait_us(PWR_OC_HOLD_US - 2);
  pwr_read_status(status);
  if (!status[STATUS_OC_ACTIVE]) begin
    error("overcurrent ceiling released before OC_HOLD_US");
  end
  wait_us(4);
  pwr_read_status(status);
  if (status[STATUS_OC_ACTIVE] || status[STATUS_OC + RAIL_COMPUTE]) begin
    error($sformatf("overcurrent ceiling still active after OC_HOLD_US (STATUS 0x%08h)",
                    status));
  end

  // Uncore alert: interrupt only
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
  pwr_wait_us(100);
  top_ghz = u_plant.f_ghz[0];
  u_plant.u_sense_uncore.oc_force = 1'b1;
  pwr_wait_us(40);
  pwr_read_status(status);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!status[STATUS_OC + RAIL_UNCORE] || status[STATUS_OC_ACTIVE]) begin
    error($sformatf("uncore alert: STATUS 0x%08h", status));
  end
  if (!irq_status[IRQ_OC_UNCORE] || irq_status[IRQ_OC_COMPUTE]) begin
    error($sformatf("IRQ_STATUS 0x%04h after an uncore alert", irq_status));
  end
  if (u_plant.f_ghz[0] < top_ghz - 1.0e-6) begin
    error("an uncore alert lowered a cluster frequency");
  end
  u_plant.u_sense_uncore.oc_force = 1'b0;
  pwr_wait_us(20);
  pwr_finish_checks(400);
endtask

// Lower the fast limit by the scenario's step and time the way back
task automatic pwr_cap_step_run(input real step_pct, input string prefix);
  int  recovery_us;
  real undershoot_pct;
  real worst_pct;
  real excess_pct;
  bit  total_over;
  power_config lowered;

  pwr_steady_excess(400, worst_pct);
  lowered          = pwr_cfg.copy();
  lowered.limit[0] = int'(real'(pwr_cfg.limit[0]) * (1.0 - step_pct / 100.0));
  lowered.guard[0] = lowered.limit[0] / 64;
  pwr_write_limits(lowered);
  pwr_model.stage(lowered);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(posedge clk); while (pwr_model.commit_waiting);

  pwr_recovery(8 * PWR_FAST_TAU_US, recovery_us, undershoot_pct, excess_pct, total_over);
  if (!total_over) begin
    error("power never went over the lowered cap, so the step was not exercised");
  end
  pwr_check_excess(excess_pct, "cap step");
  if (recovery_us < 0) begin
    error($sformatf("fast window not under the cap %0d us after a %0.0f%% step",
                    8 * PWR_FAST_TAU_US, step_pct));
    recovery_us = 8 * PWR_FAST_TAU_US;
  end
  $display("METRIC %s_recovery_windows %0.2f windows target %0.0f", prefix,
           real'(recovery_us) / real'(PWR_FAST_TAU_US), PWR_RECOVERY_LIMIT);
  $display("METRIC %s_undershoot_pct %0.2f pct target none", prefix, undershoot_pct);
  if (real'(recovery_us) > PWR_RECOVERY_LIMIT * real'(PWR_FAST_TAU_US)) begin
    error($sformatf("back under the cap after %0d us, more than two fast windows",
                    recovery_us));
  end
  pwr_cfg = lowered;
endtask

task automatic test_cap_step();
  pwr_setup("dv/tests/cases/pwr_cap.scn");
  pwr_cap_step_run(u_plant.scenario_real("step_pct", 20.0), "cap_step");
  if (!pwr_active_seen) begin
    error("limiter ceiling never activated");
  end
  pwr_finish_checks(800);
endtask

task automatic test_workload_step();
  int  recovery_us;
  real undershoot_pct;
  real worst_pct;
  real excess_pct;
  bit  total_over;
  int  applied;

  pwr_setup("dv/tests/cases/pwr_workload_step.scn");
  pwr_steady_excess(int'(u_plant.scenario_real("step_at_us", 500.0)) - 20, worst_pct);
  applied = u_plant.phases_applied;
  do @(posedge clk); while (u_plant.phases_applied == applied);
  pwr_recovery(8 * PWR_FAST_TAU_US, recovery_us, undershoot_pct, excess_pct, total_over);
  if (!total_over) begin
    error("power never went over the cap after the workload step");
  end
  pwr_check_excess(excess_pct, "workload step");
  if (recovery_us < 0) begin
    error("fast window not under the cap after the workload step");
    recovery_us = 8 * PWR_FAST_TAU_US;
  end
  $display("METRIC workload_step_recovery_windows %0.2f windows target %0.0f",
           real'(recovery_us) / real'(PWR_FAST_TAU_US), PWR_RECOVERY_LIMIT);
  $display("METRIC workload_step_undershoot_pct %0.2f pct target none", undershoot_pct);
  if (real'(recovery_us) > PWR_RECOVERY_LIMIT * real'(PWR_FAST_TAU_US)) begin
    error($sformatf("back under the cap %0d us after the workload step", recovery_us));
  end
  pwr_finish_checks(600);
endtask

task automatic test_cap_steady();
  real worst_pct;
  real window_sum;
  real mean_under_pct;
  pwr_setup("dv/tests/cases/pwr_cap.scn");
  pwr_wait_us(300);
  window_sum = 0.0;
  fork
    pwr_steady_excess(1500, worst_pct);
    repeat (1500) begin
      @(pwr_us_done);
      window_sum += real'(pwr_model.window[WIN_FAST]);
    end
  join
  mean_under_pct = 100.0 - 100.0 * window_sum / 1500.0 / real'(pwr_model.cfg.limit[WIN_FAST]);
  $display("METRIC steady_mean_under_cap_pct %0.2f pct target none", mean_under_pct);
  if (worst_pct < 0.0) begin
    worst_pct = 0.0;
  end
  $display("METRIC steady_max_over_cap_pct %0.2f pct target %0.0f", worst_pct,
           PWR_STEADY_LIMIT);
  if (worst_pct > PWR_STEADY_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap in steady state", worst_pct));
  end
  if (!pwr_active_seen) begin
    error("limiter ceiling never activated, so the cap was not exercised");
  end
  pwr_finish_checks(1500);
endtask

task automatic test_mid_slow_limits_fixed();
  int  slow_limit;
  int  worst;
  int  unlimited_power;

  pwr_setup("dv/tests/cases/pwr_mid_slow.scn");
  slow_limit      = pwr_model.cfg.limit[WIN_SLOW];
  unlimited_power = pwr_units(u_plant.scenario_real("expect_w", 0.0));
  pwr_wait_us(int'(u_plant.scenario_real("settle_us", 2000.0)));
  worst = 0;
  repeat (500) begin
    @(pwr_us_done);
    if (pwr_model.window[WIN_SLOW] > worst) begin
      worst = pwr_model.window[WIN_SLOW];
    end
  end
  $display("METRIC mid_slow_max_over_slow_pct %0.2f pct target %0.0f",
           100.0 * real'(worst - slow_limit) / real'(slow_limit), PWR_STEADY_LIMIT);
  if (real'(worst) > real'(slow_limit) * (1.0 + PWR_STEADY_LIMIT / 100.0)) begin
    error($sformatf("slow window at %0d, over its limit %0d", worst, slow_limit));
  end
  if (pwr_model.window[WIN_FAST] >= pwr_model.cfg.limit[WIN_FAST]) begin
    error("fast window reached its limit, so the slow limit was not the one enforced");
  end
  if (unlimited_power <= slow_limit) begin
    error("scenario fixed point is not above the slow limit");
  end
  if (!pwr_active_seen) begin
    error("limiter ceiling never activated for the slow limit");
  end
  pwr_finish_checks(1000);
endtask

// R4: both rails near full scale with unequal gains; the 18-bit sum must pass
// 16 bits without wrapping and the cap must still hold
task automatic test_unequal_rail_gains_full_scale();
  real worst_pct;

  u_plant.u_sense_compute.v_scale = 1.5;
  u_plant.u_sense_compute.i_scale = 1.3;
  u_plant.u_sense_uncore.v_scale  = 1.9;
  u_plant.u_sense_uncore.i_scale  = 12.0;
  pwr_setup("dv/tests/cases/pwr_full_scale.scn");

  // Gains well apart and large enough to push the sum past 16 bits
  pwr_cfg.gain[0] = 'hFFFF;
  pwr_cfg.gain[1] = 'hE000;
  pwr_commit(pwr_cfg);
  pwr_wait_us(600);
  pwr_steady_excess(600, worst_pct);
  if (worst_pct < 0.0) begin
    worst_pct = 0.0;
  end
  $display("METRIC full_scale_max_over_cap_pct %0.2f pct target %0.0f", worst_pct,
           PWR_STEADY_LIMIT);
  if (pwr_max_total <= 'hFFFF) begin
    error($sformatf("total power peaked at %0d, never past 16 bits", pwr_max_total));
  end
  if (worst_pct > PWR_STEADY_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap at full scale", worst_pct));
  end
  if (!pwr_active_seen) begin
    error("limiter ceiling never activated at full scale");
  end
  pwr_finish_checks(1000);
endtask

// The limiter's bound checker counts flop-cycles with enables low while its
// measure flag is set, and prints the figure itself at the end
task automatic test_limiter_enable_fraction();
  real worst_pct;
  real low_pct;
  pwr_setup("dv/tests/cases/pwr_cap.scn");
  pwr_wait_us(300);
  u_dut.u_limit.u_sva.measure_en = 1'b1;
  pwr_steady_excess(800, worst_pct);
  u_dut.u_limit.u_sva.measure_en = 1'b0;
  if (u_dut.u_limit.u_sva.flop_cycles == 0) begin
    error("limiter checker measured no flop-cycles");
  end else begin
    low_pct = 100.0 * real'(u_dut.u_limit.u_sva.flop_cycles_low) /
              real'(u_dut.u_limit.u_sva.flop_cycles);
    note($sformatf("limiter enables low for %0.2f%% of flop-cycles", low_pct));
    if (low_pct < 90.0) begin
      error($sformatf("limiter enables low for %0.2f%% of flop-cycles, under 90%%", low_pct));
    end
  end
  if (!pwr_active_seen) begin
    error("limiter ceiling never activated during the measurement");
  end
  pwr_finish_checks(800);
endtask

// Random workloads, noise, glitches and cap steps on a fixed seed
task automatic test_power_random(input int seed);
  int  clusters;
  real cap_w;
  real worst_pct;
  real steady_worst;
  real step_pct;
  real cluster_w;
  int  steps;

  void'($urandom(seed));
  pwr_setup("dv/tests/cases/pwr_random.scn");

  steady_worst = 0.0;
  steps        = 2 + $urandom_range(2);
  for (int n = 0; n < steps; n++) begin
    clusters = $urandom_range(NUM_CLUSTERS - 1);
    for (int c = 0; c <= clusters; c++) begin
      if ($urandom_range(1) == 0) begin
        u_plant.set_workload(c, "compute", 6.0 + real'($urandom_range(80)) / 10.0, 1024.0,
                             1.0e6, 1.0, 3.0, 0.01);
      end else begin
        u_plant.set_workload(c, "memory", 6.0 + real'($urandom_range(80)) / 10.0, 1024.0,
                             600.0 + real'($urandom_range(1200)), 1.0, 3.0, 0.01);
      end
    end
    u_plant.u_sense_compute.noise_lsb = real'($urandom_range(4));
    u_plant.u_sense_uncore.noise_lsb  = real'($urandom_range(4));
    if ($urandom_range(1) == 1) begin
      u_plant.u_sense_compute.inject_glitch(-1, 4095);
    end

    pwr_wait_us(300);
    pwr_steady_excess(300, worst_pct);
    if (worst_pct > steady_worst) begin
      steady_worst = worst_pct;
    end

    step_pct = 10.0 + real'($urandom_range(15));
    cluster_w = pwr_watts(pwr_model.total_pwr);
    note($sformatf("random step %0d: total %0.1f W, cap step %0.0f%%", n, cluster_w, step_pct));
    pwr_cap_step_run(step_pct, $sformatf("random_%0d_step_%0d", seed, n));
  end

  cap_w = pwr_watts(pwr_model.cfg.limit[WIN_FAST]);
  $display("METRIC random_%0d_steady_max_over_cap_pct %0.2f pct target %0.0f", seed,
           steady_worst < 0.0 ? 0.0 : steady_worst, PWR_STEADY_LIMIT);
  if (steady_worst > PWR_STEADY_LIMIT) begin
    error($sformatf("fast window %0.2f%% over a %0.1f W cap", steady_worst, cap_w));
  end
  pwr_finish_checks(1000);
endtask

// Fixed point above the table top, so that the highest grant is the clipped
// one. The ceiling starts from it, rises back to it after the cap is lifted,
// releases, starts again and is released by a disable.
task automatic pwr_expect_ceiling(input bit active, input string when);
  logic [31:0] status;
  logic [31:0] ceiling;
  pwr_read_status(status);
  apb_read_ok(ADDR_CEILING, ceiling);
  if (status[STATUS_CEIL_ACTIVE] != active || ceiling[8] != active) begin
    error($sformatf("%s: STATUS 0x%08h CEILING 0x%08h, expected the ceiling %s", when, status,
                    ceiling, active ? "active" : "released"));
  end
  if (!active && ceiling[7:0] != 8'hFF) begin
    error($sformatf("%s: released ceiling reads %0d", when, ceiling[7:0]));
  end
endtask

task automatic test_ceiling_start_release();
  power_config lifted;
  int          top;
  int          activations;
  int          releases;
  int          waited;

  pwr_setup("dv/tests/cases/pwr_ceiling.scn", 255);
  top = pwr_arb_cfg.table_top();
  pwr_wait_us(1);
  if (pwr_model.highest_grant != top) begin
    error($sformatf("highest grant %0d, expected the table top %0d", pwr_model.highest_grant, top));
  end

  // Start from the highest grant
  pwr_wait_us(300);
  if (pwr_model.activations == 0) begin
    error("ceiling never started under the cap");
  end
  pwr_expect_ceiling(1'b1, "under the cap");

  // Lift the cap and wait for the release
  releases       = pwr_model.releases;
  lifted         = pwr_cfg.copy();
  lifted.limit[0] = 'h3FFFF;
  lifted.guard[0] = 0;
  pwr_commit(lifted);
  waited = 0;
  while (pwr_model.releases == releases && waited < 1500) begin
    @(pwr_us_done);
    waited++;
  end
  if (pwr_model.releases == releases) begin
    error("ceiling not released 1500 us after the cap was lifted");
  end
  pwr_wait_us(4);
  pwr_expect_ceiling(1'b0, "after the lifted cap");

  // Start again, then disable
  activations = pwr_model.activations;
  pwr_commit(pwr_cfg);
  pwr_wait_us(300);
  if (pwr_model.activations == activations) begin
    error("ceiling did not start again under the restored cap");
  end
  pwr_expect_ceiling(1'b1, "under the restored cap");

  apb_write_ok(ADDR_CTRL, 32'h0);
  pwr_model.set_enabled(1'b0);
  pwr_running = 1'b0;
  pwr_wait_us(3);
  pwr_expect_ceiling(1'b0, "after the disable");
  pwr_wait_us(20);
  pwr_finish_checks(700);
endtask

// ============================================================================
// Limiter and timebase corner cases
// ============================================================================
// Uncore power that gives a total of the given units, on the straight line
// through two measured points
function automatic real pwr_uncore_for(input int total, input int total_a, input real watts_a,
                                       input int total_b, input real watts_b);
  return watts_a + real'(total - total_a) * (watts_b - watts_a) / real'(total_b - total_a);
endfunction

// The fast window lags far over a new limit while the sample is already well
// under it, so the overshoot margin keeps the ceiling idle. After a disable
// and enable the sample is placed in the band that only the old overshoot
// would call hot.
task automatic test_limit_overshoot_cleared_on_disable();
  power_config limited;
  real         base_w;
  real         high_w;
  int          base_total;
  int          high_total;
  int          limit;
  int          guard;
  int          stale_overshoot;
  int          stale_edge;
  int          band_us;
  int          waited;
  bit          activated;

  pwr_setup("dv/tests/cases/pwr_overshoot.scn");
  base_w = u_plant.scenario_real("uncore_w", 20.0);
  high_w = u_plant.scenario_real("uncore_high_w", 48.0);
  pwr_wait_us(100);
  base_total             = pwr_model.total_pwr;
  u_plant.uncore_power_w = high_w;
  pwr_wait_us(400);
  high_total = pwr_model.total_pwr;

  // Limit well under the settled window
  limit            = int'(real'(high_total) * PWR_OVER_LIMIT);
  guard            = limit / 64;
  limited          = pwr_cfg.copy();
  limited.limit[0] = limit;
  limited.guard[0] = guard;
  pwr_write_limits(limited);

  // Power drops a few microseconds before the commit's epoch tick
  do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  pwr_wait_us(PWR_EPOCH_US - 6);
  u_plant.uncore_power_w = pwr_uncore_for(int'(real'(limit) * PWR_OVER_LOW), base_total, base_w,
                                          high_total, high_w);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  pwr_model.stage(limited);
  do @(posedge clk); while (pwr_model.commit_waiting);
  pwr_wait_us(6);

  stale_overshoot = pwr_model.overshoot[WIN_FAST];
  stale_edge      = limit - (stale_overshoot >> 2);
  note($sformatf("limit %0d guard %0d, overshoot %0d before the disable, window %0d, total %0d",
                 limit, guard, stale_overshoot, pwr_model.window[WIN_FAST],
                 pwr_model.total_pwr));
  if (pwr_model.activations != 0 || !pwr_model.over[WIN_FAST] || (stale_overshoot >> 2) <= guard)
  begin
    error("fast window not over its limit with a large overshoot and an idle ceiling");
  end

  // Disable with the overshoot held
  apb_write_ok(ADDR_CTRL, 32'h0);
  pwr_model.set_enabled(1'b0);
  pwr_running = 1'b0;
  waited      = 0;
  while (pwr_model.window[WIN_FAST] > limit + 3 * guard && waited < 400) begin
    @(pwr_us_done);
    waited++;
  end
  if (pwr_model.window[WIN_FAST] > limit + 3 * guard) begin
    error("fast window did not come down near its limit while disabled");
  end

  // Sample under the limit less the guard, above the old overshoot's edge
  u_plant.uncore_power_w = pwr_uncore_for(limit - 2 * guard, base_total, base_w, high_total,
                                          high_w);
  band_us   = 0;
  activated = 1'b0;
  fork
    pwr_enable();
    repeat (120) begin
      @(pwr_us_done);
      if (pwr_model.enabled && pwr_model.over[WIN_FAST] && pwr_model.total_pwr > stale_edge &&
          pwr_model.total_pwr <= limit - guard) begin
        band_us++;
      end
      if (u_dut.limit_bus.ceil_active === 1'b1) begin
        activated = 1'b1;
      end
    end
  join
  note($sformatf("%0d us enabled with the window over and the sample in the band", band_us));
  if (band_us == 0) begin
    error("sample never placed between the old overshoot's edge and the limit less the guard");
  end
  if (activated) begin
    error("limiter ceiling activated after the enable, so the overshoot survived the disable");
  end
  pwr_finish_checks(600);
endtask

// λ is the climber's price of a watt. In fixed mode it stays at LAMBDA_MIN
// under a limit at half the power, follows a committed LAMBDA_MIN, and takes
// LAMBDA_MIN even when the range is empty.
task automatic pwr_expect_lambda(input int expected, input string when);
  logic [31:0] value;
  apb_read_ok(ADDR_LAMBDA, value);
  if (value != 32'(expected)) begin
    error($sformatf("%s: LAMBDA 0x%04h, expected 0x%04h", when, value, expected));
  end
endtask

task automatic pwr_wait_epoch();
  do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  wait_cycles(8);
endtask

task automatic test_lambda_idle_floor();
  power_config settings;
  power_config empty;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(200);

  settings              = pwr_cfg.copy();
  settings.limit[0]     = pwr_model.total_pwr / 2;
  settings.guard[0]     = 0;
  settings.ceil_floor   = PWR_FIXED_CODE;
  settings.lambda_shift = 2;
  settings.lambda_min   = 'h0040;
  settings.lambda_max   = 'h2000;
  pwr_commit(settings);
  pwr_wait_us(4 * PWR_EPOCH_US);
  pwr_expect_lambda('h0040, "fixed mode over the limit");

  empty            = settings.copy();
  empty.lambda_min = 'h4000;
  empty.lambda_max = 'h2000;
  pwr_commit(empty);
  pwr_wait_epoch();
  pwr_expect_lambda('h4000, "empty range while idle");

  apb_write_ok(ADDR_CTRL, 32'h0);
  pwr_model.set_enabled(1'b0);
  pwr_running = 1'b0;
  pwr_wait_us(3);
  settings.lambda_min = 'h0123;
  pwr_commit(settings);
  wait_cycles(8);
  pwr_expect_lambda('h0123, "minimum committed while disabled");
  pwr_wait_us(20);
  pwr_finish_checks(300);
endtask

// λ at the climber's price strobe. The climber's links to the limiter are
// forced and the model reads them like the real ones. λ is compared with the
// model in every cycle, so each move must be seen from S + 3 exactly. The
// test also predicts the extra shift and the move of chosen strobes by its
// own arithmetic.
bit                  pwr_price_running;
bit                  pwr_price_valid;
logic [PWR_W+1:0]    pwr_price_asks;
logic [PWR_W+1:0]    pwr_price_ask_max;
logic signed [PWR_W+2:0] pwr_price_room;

initial begin
  pwr_price_running = 1'b0;
  pwr_price_valid   = 1'b0;
  pwr_price_asks    = '0;
  pwr_price_ask_max = '0;
  pwr_price_room    = '0;
end

// The links move on falling edges, half a cycle clear of the edge at which
// the limiter samples them, and the caller stays on rising edges. The strobe
// cycle S is the cycle in which the task is called.
task automatic pwr_price_strobe(input int asks_value, input int room_value,
                                input int ask_max_value = (1 << (PWR_W + 2)) - 1);
  fork
    begin
      @(negedge clk);
      pwr_price_asks    = (PWR_W + 2)'(asks_value);
      pwr_price_ask_max = (PWR_W + 2)'(ask_max_value);
      pwr_price_room    = (PWR_W + 3)'(room_value);
      pwr_price_valid   = 1'b1;
      @(negedge clk);
      pwr_price_valid = 1'b0;
    end
  join_none
  repeat (2) @(posedge clk);
endtask

task automatic pwr_price_run(input bit value);
  fork
    begin
      @(negedge clk);
      pwr_price_running = value;
    end
  join_none
  @(posedge clk);
endtask

// One strobe whose move the test predicts: the extra shift the move must use
// and the value λ must take at S + 3, one cycle after λ still holds its old
// value at S + 2. Values are read at falling edges, clear of the monitor.
task automatic pwr_strobe_expect(input string what, input int asks_value, input int room_value,
                                 input int ask_max_value, input int shift, input int extra,
                                 input power_config settings);
  int     old_lambda;
  int     expected;
  longint error_value;
  old_lambda  = int'(u_dut.limit_bus.lambda);
  error_value = longint'(asks_value) - longint'(room_value);
  expected    = power_model::lambda_clamp(longint'(old_lambda) +
                                          power_model::lambda_move(error_value, shift + extra,
                                                                   settings.lambda_move),
                                          settings.lambda_min, settings.lambda_max);
  pwr_price_strobe(asks_value, room_value, ask_max_value);
  @(negedge clk);
  if (pwr_model.move_extra != extra) begin
    error($sformatf("%s: extra shift %0d in the model, expected %0d", what, pwr_model.move_extra,
                    extra));
  end
  if (int'(u_dut.limit_bus.lambda) != old_lambda) begin
    error($sformatf("%s: lambda moved to %0d before S + 3", what, u_dut.limit_bus.lambda));
  end
  @(negedge clk);
  if (int'(u_dut.limit_bus.lambda) != expected) begin
    error($sformatf("%s: error %0d from lambda %0d gives %0d, expected %0d", what, error_value,
                    old_lambda, u_dut.limit_bus.lambda, expected));
  end
  wait_cycles(4);
endtask

// Cycle of the next epoch tick, from two ticks seen in a row; returns in the
// cycle after the second
task automatic pwr_epoch_period(output longint period, output longint next_tick);
  longint first;
  pwr_wait_epoch_edge();
  first = cycle_count;
  pwr_wait_epoch_edge();
  period    = cycle_count - first;
  next_tick = cycle_count + period;
endtask

task automatic pwr_wait_epoch_edge();
  do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
endtask

task automatic pwr_wait_until(input longint count);
  while (cycle_count < count) @(posedge clk);
endtask

task automatic test_lambda_price_strobe();
  power_config settings;
  power_config slow;
  int          at_max;
  int          at_min;
  int          bounded;
  int          resets;
  longint      period;
  longint      tick;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(200);

  settings              = pwr_cfg.copy();
  settings.lambda_shift = 3;
  settings.lambda_span  = 3;
  settings.lambda_move  = 96;
  settings.lambda_min   = 'h0010;
  settings.lambda_max   = 'h0800;
  pwr_commit(settings);
  pwr_wait_epoch();

  force u_dut.climb_bus.running     = pwr_price_running;
  force u_dut.climb_bus.price_valid = pwr_price_valid;
  force u_dut.climb_bus.asks        = pwr_price_asks;
  force u_dut.climb_bus.ask_max     = pwr_price_ask_max;
  force u_dut.climb_bus.room        = pwr_price_room;
  pwr_lambda_every_cycle = 1'b1;
  pwr_price_run(1'b1);
  wait_cycles(4);
  pwr_expect_lambda('h0010, "floor on entering a climbing mode");

  // Random strobes: errors past and within the largest single ask and moves
  // past the bound, then runs of the largest errors into both clamps
  bounded = 0;
  resets  = 0;
  for (int k = 0; k < 60; k++) begin
    int     asks_value;
    int     room_value;
    int     ask_max_value;
    longint error_value;
    asks_value    = (k % 7 == 0) ? 0 : $urandom_range(4000);
    room_value    = $signed($urandom_range(6000)) - 2000;
    ask_max_value = $urandom_range(3) == 0 ? $urandom_range(200) : $urandom_range(6000);
    if (k == 20) asks_value = (1 << (PWR_W + 2)) - 1;
    if (k == 21) room_value = (1 << (PWR_W + 2)) - 1;
    if (k == 22) room_value = -((1 << (PWR_W + 2)) - 1);
    error_value = longint'(asks_value) - longint'(room_value);
    pwr_price_strobe(asks_value, room_value, ask_max_value);
    wait_cycles(2);
    if (power_model::magnitude(error_value) > ask_max_value) resets++;
    if (power_model::magnitude(error_value >>> (settings.lambda_shift + pwr_model.move_extra)) >
        settings.lambda_move) begin
      bounded++;
    end
    wait_cycles($urandom_range(30, 5));
  end
  at_max = 0;
  at_min = 0;
  for (int k = 0; k < 48; k++) begin
    if (k < 24) pwr_price_strobe((1 << (PWR_W + 2)) - 1, -((1 << (PWR_W + 2)) - 1));
    else pwr_price_strobe(0, (1 << (PWR_W + 2)) - 1);
    wait_cycles(2);
    if (pwr_model.lambda == settings.lambda_max) at_max++;
    if (pwr_model.lambda == settings.lambda_min) at_min++;
    wait_cycles($urandom_range(12, 3));
  end
  note($sformatf("%0d moves bounded, %0d full-rate resets, lambda at the upper clamp after %0d strobes, at the floor after %0d",
                 bounded, resets, at_max, at_min));
  if (at_max == 0 || at_min == 0) error("lambda reached neither clamp");
  if (bounded == 0 || resets == 0) error("a rule of the move was not exercised");

  // A relay about a settled λ: each sign change adds one to the shift up to
  // the span, each repeat takes one off, and an error past the largest ask
  // returns to full rate
  pwr_price_run(1'b0);
  wait_cycles(2);
  pwr_price_run(1'b1);
  wait_cycles(4);
  pwr_strobe_expect("first after re-entry", 600, 0, 4000, 3, 0, settings);
  pwr_strobe_expect("relay 1", 0, 500, 4000, 3, 1, settings);
  pwr_strobe_expect("relay 2", 500, 0, 4000, 3, 2, settings);
  pwr_strobe_expect("relay 3", 0, 500, 4000, 3, 3, settings);
  pwr_strobe_expect("relay at the span", 500, 0, 4000, 3, 3, settings);
  pwr_strobe_expect("repeat 1", 500, 0, 4000, 3, 2, settings);
  pwr_strobe_expect("repeat 2", 400, 0, 4000, 3, 1, settings);
  pwr_strobe_expect("sign change", 0, 400, 4000, 3, 2, settings);
  pwr_strobe_expect("past the largest ask", 0, 400, 399, 3, 0, settings);
  pwr_strobe_expect("error equal to the largest ask", 399, 0, 399, 3, 1, settings);
  pwr_strobe_expect("bounded up", 3000, 0, 4000, 3, 0, settings);
  pwr_strobe_expect("bounded down", 0, 3000, 4000, 3, 1, settings);
  pwr_strobe_expect("zero error", 0, 0, 0, 3, 2, settings);

  // Commits around a strobe. Two sign changes leave an extra shift of 2, and a
  // commit that raises LAMBDA_SHIFT to 5 lands at epoch tick E with a strobe
  // of the other sign at S = E + offset. A strobe up to E moves with the old
  // shift and the history it finds, the one at E + 1 with the new shift and a
  // clear history. Every history is clear after E + 1, so the next strobe of
  // the same sign moves at the new full rate.
  slow              = settings.copy();
  slow.lambda_shift = 5;
  slow.lambda_move  = 0;
  for (int offset = -2; offset <= 1; offset++) begin
    power_config before_commit;
    power_config after_commit;
    before_commit = (offset % 2 == 0) ? settings : slow;
    after_commit  = (offset % 2 == 0) ? slow : settings;
    pwr_price_run(1'b0);
    wait_cycles(2);
    pwr_price_run(1'b1);
    wait_cycles(4);
    pwr_strobe_expect($sformatf("offset %0d, first", offset), 200, 0, 4000,
                      before_commit.lambda_shift, 0, before_commit);
    pwr_strobe_expect($sformatf("offset %0d, second", offset), 0, 200, 4000,
                      before_commit.lambda_shift, 1, before_commit);
    pwr_strobe_expect($sformatf("offset %0d, third", offset), 200, 0, 4000,
                      before_commit.lambda_shift, 2, before_commit);
    pwr_epoch_period(period, tick);
    pwr_write_limits(after_commit);
    pwr_model.stage(after_commit);
    apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
    pwr_wait_until(tick + offset - 1);
    if (offset <= 0) begin
      pwr_strobe_expect($sformatf("offset %0d, at the commit", offset), 0, 200, 4000,
                        before_commit.lambda_shift, 3, before_commit);
    end else begin
      pwr_strobe_expect($sformatf("offset %0d, at the commit", offset), 0, 200, 4000,
                        after_commit.lambda_shift, 0, after_commit);
    end
    if (pwr_commit_cycle != tick) begin
      error($sformatf("offset %0d: commit made in cycle %0d, expected %0d", offset,
                      pwr_commit_cycle, tick));
    end
    if (pwr_model.sign_valid != (offset == 1)) begin
      error($sformatf("offset %0d: sign history %0s after the commit", offset,
                      pwr_model.sign_valid ? "valid" : "clear"));
    end
    pwr_strobe_expect($sformatf("offset %0d, after the commit", offset), 0, 200, 4000,
                      after_commit.lambda_shift, 0, after_commit);
  end

  // The running flag drops while a strobe is in the pipeline, from S + 1 or
  // from S + 2. The strobe is dropped and the next one moves at full rate.
  settings.lambda_move = 0;
  pwr_commit(settings);
  for (int late = 0; late < 2; late++) begin
    pwr_price_run(1'b1);
    wait_cycles(4);
    pwr_strobe_expect($sformatf("ahead of a stop %0d", late), 200, 0, 4000, 3, 0, settings);
    pwr_strobe_expect($sformatf("sign change ahead of a stop %0d", late), 0, 200, 4000, 3, 1,
                      settings);
    fork
      pwr_price_strobe(3000, -3000);
      begin
        repeat (late + 1) @(posedge clk);
        pwr_price_run(1'b0);
      end
    join
    wait_cycles(6);
    pwr_expect_lambda('h0010, "climber stopped behind a strobe");
    if (pwr_model.sign_valid) error("sign history kept through a stop");
  end
  pwr_price_run(1'b1);
  wait_cycles(4);
  pwr_strobe_expect("first after the stop", 0, -3000, 4000, 3, 0, settings);

  // Empty range while running collapses onto LAMBDA_MAX
  settings.lambda_min = 'h0900;
  pwr_commit(settings);
  wait_cycles(4);
  pwr_price_strobe(0, 0);
  wait_cycles(6);
  pwr_expect_lambda('h0800, "empty range at a strobe");

  pwr_price_run(1'b0);
  wait_cycles(4);
  pwr_wait_us(40);
  pwr_lambda_every_cycle = 1'b0;
  release u_dut.climb_bus.running;
  release u_dut.climb_bus.price_valid;
  release u_dut.climb_bus.asks;
  release u_dut.climb_bus.ask_max;
  release u_dut.climb_bus.room;
  note($sformatf("lambda strobes %0d, dropped %0d", pwr_model.lambda_strobes,
                 pwr_model.lambda_drops));
  pwr_finish_checks(300);
endtask

// λ at strobes after a ceiling cut. A limit at half the present power makes
// the limiter ceiling active, and a fall in its first active cycle is held
// though the cut flag is not yet set. A rise is taken at once, and a fall leaves λ
// and the sign history as they were, so the rise after the held falls is a
// repeat at the full rate. After the release the first strobe still finds
// the cut flag, and the one after it falls with the history that the commit
// cleared.
task automatic pwr_strobe_expect_held(input string what, input int asks_value,
                                      input int room_value, input int ask_max_value);
  int old_lambda;
  old_lambda = int'(u_dut.limit_bus.lambda);
  pwr_price_strobe(asks_value, room_value, ask_max_value);
  repeat (2) @(negedge clk);
  if (int'(u_dut.limit_bus.lambda) != old_lambda) begin
    error($sformatf("%s: lambda %0d after a strobe behind a ceiling cut, expected %0d", what,
                    u_dut.limit_bus.lambda, old_lambda));
  end
  @(posedge clk);
endtask

task automatic pwr_wait_ceiling(input bit active, input int limit_us);
  for (int k = 0; k < limit_us && pwr_model.ceil_active != active; k++) pwr_wait_us(1);
  if (pwr_model.ceil_active != active) begin
    error($sformatf("limiter ceiling not %0s within %0d us", active ? "active" : "released",
                    limit_us));
  end
endtask

task automatic test_lambda_cut_hold();
  power_config settings;
  power_config released;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(200);

  settings              = pwr_cfg.copy();
  settings.lambda_shift = 3;
  settings.lambda_span  = 3;
  settings.lambda_move  = 0;
  settings.lambda_min   = 'h0010;
  settings.lambda_max   = 'h0800;
  released              = settings.copy();
  settings.limit[0]     = pwr_model.total_pwr / 2;
  settings.guard[0]     = 0;
  settings.ceil_floor   = PWR_FIXED_CODE;

  force u_dut.climb_bus.running     = pwr_price_running;
  force u_dut.climb_bus.price_valid = pwr_price_valid;
  force u_dut.climb_bus.asks        = pwr_price_asks;
  force u_dut.climb_bus.ask_max     = pwr_price_ask_max;
  force u_dut.climb_bus.room        = pwr_price_room;
  pwr_lambda_every_cycle = 1'b1;
  pwr_price_run(1'b1);
  wait_cycles(4);
  pwr_commit(released);
  wait_cycles(4);
  pwr_strobe_expect("rise ahead of the cut", 2400, 0, 4000, 3, 0, released);

  // First active cycle of the ceiling, seen in the model one cycle ahead
  pwr_commit(settings);
  for (int k = 0; k < 400 * CYCLES_PER_US && !pwr_model.ceil_active; k++) @(negedge clk);
  if (!pwr_model.ceil_active) error("limiter ceiling not active within 400 us");
  @(posedge clk);
  pwr_strobe_expect_held("fall in the first cycle of the cut", 0, 800, 4000);

  // Under the cut
  pwr_strobe_expect("rise under the cut", 2400, 0, 4000, 3, 0, settings);
  pwr_strobe_expect_held("fall under the cut", 0, 800, 4000);
  wait_cycles(7);
  pwr_strobe_expect_held("second fall under the cut", 0, 1600, 4000);
  pwr_strobe_expect_held("fall past the largest ask", 0, 3000, 100);
  pwr_strobe_expect("repeat rise under the cut", 800, 0, 4000, 3, 0, settings);

  // Release, then one strobe that still finds the flag
  pwr_commit(released);
  pwr_wait_ceiling(1'b0, 3000);
  wait_cycles(20);
  pwr_strobe_expect_held("first fall after the release", 0, 800, 4000);
  pwr_strobe_expect("second fall after the release", 0, 800, 4000, 3, 0, settings);
  pwr_strobe_expect("rise after the release", 800, 0, 4000, 3, 1, settings);

  pwr_price_run(1'b0);
  wait_cycles(4);
  pwr_wait_us(40);
  pwr_lambda_every_cycle = 1'b0;
  release u_dut.climb_bus.running;
  release u_dut.climb_bus.price_valid;
  release u_dut.climb_bus.asks;
  release u_dut.climb_bus.ask_max;
  release u_dut.climb_bus.room;
  note($sformatf("lambda strobes %0d, held behind a cut %0d", pwr_model.lambda_strobes,
                 pwr_model.lambda_cut_holds));
  if (pwr_model.lambda_cut_holds < 4) error("fewer than four strobes held behind a cut");
  pwr_finish_checks(300);
endtask

// Drives an overcurrent pin high from the middle of cycle 0 and reads one
// register whose setup phase is in cycle setup_cycle. The registered alert,
// the overcurrent ceiling flag and irq are sampled in cycles 0 to 4.
task automatic pwr_oc_pulse(input int rail, input addr_t addr, input int setup_cycle,
                            output logic [31:0] data, output logic [4:0] registered,
                            output logic [4:0] ceiling_on, output logic [4:0] irq_seen);
  // Started on a rising edge, so that the bus has gone idle before the read
  @(posedge clk);
  fork
    begin
      repeat (setup_cycle) @(negedge clk);
      apb_read_ok(addr, data);
    end
    begin
      @(negedge clk);
      oc_alert_inject[rail] = 1'b1;
      for (int k = 0; k < 5; k++) begin
        registered[k] = u_dut.telem_bus.oc_alert[rail];
        ceiling_on[k] = u_dut.telem_bus.oc_active;
        irq_seen[k]   = irq;
        @(negedge clk);
      end
    end
  join
  // Released on a falling edge, clear of the sampling edge
  wait_cycles(4);
  @(negedge clk);
  oc_alert_inject[rail] = 1'b0;
endtask

// Pin low until the hold has run out, then every status bit cleared
task automatic pwr_oc_settle();
  logic [31:0] status;
  wait_us(longint'(PWR_OC_HOLD_US) + 3);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
  pwr_read_status(status);
  if (status[STATUS_OC_ACTIVE] || status[STATUS_OC+:2] != 2'b00 || irq !== 1'b0) begin
    error($sformatf("overcurrent state left before a pulse: STATUS 0x%08h irq %b", status, irq));
  end
endtask

task automatic pwr_oc_expect(input int rail, input logic [4:0] registered,
                             input logic [4:0] ceiling_on, input logic [4:0] irq_seen,
                             input bit enabled_irq, input string label);
  logic [4:0] ceiling_expected;
  logic [4:0] irq_expected;
  ceiling_expected = (rail == RAIL_COMPUTE) ? 5'b11110 : 5'b00000;
  irq_expected     = enabled_irq ? 5'b11000 : 5'b00000;
  if (registered !== 5'b11110 || ceiling_on !== ceiling_expected || irq_seen !== irq_expected) begin
    error($sformatf("%s: cycles 4..0 registered alert %b ceiling %b irq %b, expected %b %b %b",
                    label, registered, ceiling_on, irq_seen, 5'b11110, ceiling_expected,
                    irq_expected));
  end
endtask

task automatic test_oc_irq_timing();
  logic [31:0] data;
  logic [ 4:0] registered;
  logic [ 4:0] ceiling_on;
  logic [ 4:0] irq_seen;
  int          irq_bit;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(100);
  apb_write_ok(ADDR_IRQ_ENABLE, (32'h1 << IRQ_OC_COMPUTE) | (32'h1 << IRQ_OC_UNCORE));

  for (int rail = 0; rail < NUM_RAILS; rail++) begin
    irq_bit = (rail == RAIL_COMPUTE) ? IRQ_OC_COMPUTE : IRQ_OC_UNCORE;

    // Interrupt status from the second cycle
    pwr_oc_settle();
    pwr_oc_pulse(rail, ADDR_IRQ_STATUS, 1, data, registered, ceiling_on, irq_seen);
    pwr_oc_expect(rail, registered, ceiling_on, irq_seen, 1'b1, $sformatf("rail %0d", rail));
    if (data[irq_bit]) begin
      error($sformatf("rail %0d: IRQ_STATUS 0x%04h already set in the first cycle", rail, data));
    end
    pwr_oc_settle();
    pwr_oc_pulse(rail, ADDR_IRQ_STATUS, 2, data, registered, ceiling_on, irq_seen);
    if (!data[irq_bit] || data[IRQ_OC_COMPUTE+IRQ_OC_UNCORE-irq_bit]) begin
      error($sformatf("rail %0d: IRQ_STATUS 0x%04h in the second cycle", rail, data));
    end

    // STATUS from the first cycle, not in the pin's own cycle
    pwr_oc_settle();
    pwr_oc_pulse(rail, ADDR_STATUS, 0, data, registered, ceiling_on, irq_seen);
    if (data[STATUS_OC+rail] || data[STATUS_OC_ACTIVE]) begin
      error($sformatf("rail %0d: STATUS 0x%08h shows the alert in the pin's cycle", rail, data));
    end
    pwr_oc_settle();
    pwr_oc_pulse(rail, ADDR_STATUS, 1, data, registered, ceiling_on, irq_seen);
    if (!data[STATUS_OC+rail] || data[STATUS_OC_ACTIVE] != (rail == RAIL_COMPUTE)) begin
      error($sformatf("rail %0d: STATUS 0x%08h in the first cycle", rail, data));
    end
  end

  // Overcurrent ceiling word from the first cycle
  pwr_oc_settle();
  pwr_oc_pulse(RAIL_COMPUTE, ADDR_CEILING, 1, data, registered, ceiling_on, irq_seen);
  if (!data[24] || data[23:16] != 8'(PWR_OC_FCODE)) begin
    error($sformatf("CEILING 0x%08h in the first cycle", data));
  end

  // Same timing while disabled
  apb_write_ok(ADDR_CTRL, 32'h0);
  pwr_model.set_enabled(1'b0);
  pwr_running = 1'b0;
  pwr_oc_settle();
  apb_write_ok(ADDR_IRQ_ENABLE, 32'h0);
  pwr_oc_pulse(RAIL_COMPUTE, ADDR_STATUS, 1, data, registered, ceiling_on, irq_seen);
  pwr_oc_expect(RAIL_COMPUTE, registered, ceiling_on, irq_seen, 1'b0, "disabled");
  if (!data[STATUS_OC+RAIL_COMPUTE] || !data[STATUS_OC_ACTIVE]) begin
    error($sformatf("disabled: STATUS 0x%08h in the first cycle", data));
  end
  pwr_oc_settle();
  pwr_oc_pulse(RAIL_COMPUTE, ADDR_IRQ_STATUS, 2, data, registered, ceiling_on, irq_seen);
  if (!data[IRQ_OC_COMPUTE]) begin
    error($sformatf("disabled: IRQ_STATUS 0x%04h in the second cycle", data));
  end
  pwr_oc_settle();
  pwr_finish_checks(100);
endtask

// The timebase runs at the programmed value, or at 20 cycles for anything
// below 20. Rail power, windows and the exact per-microsecond compare then run
// every 20 cycles while the sensors still sample every 400. Every period used
// divides 400, so the samples can be kept in the middle of a microsecond.
task automatic pwr_check_us_rate(input int programmed, input power_config settings);
  logic [31:0] stamp_start;
  logic [31:0] stamp_end;
  logic [31:0] epochs_start;
  logic [31:0] epochs_end;
  int          period;
  int          ticks;
  int          rail_checks;
  int          last_window;
  int          before_step;
  int          waited;
  longint      last_tick;

  period = (programmed < 20) ? 20 : programmed;
  apb_write_ok(ADDR_TIMEBASE, (32'(PWR_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(programmed) << TIMEBASE_CPU_LSB));
  pwr_commit(settings);
  wait_cycles(2 * period);
  pwr_align_samples(period / 2, period / 2 + 1);

  // Tick spacing, TIMESTAMP and EPOCH_COUNT over 200 microseconds
  rail_checks = pwr_rail_checks;
  ticks       = 0;
  last_tick   = -1;
  apb_read_ok(ADDR_TIMESTAMP, stamp_start);
  apb_read_ok(ADDR_EPOCH_COUNT, epochs_start);
  fork
    wait_cycles(200 * period);
    repeat (200 * period) begin
      @(posedge clk);
      if (u_dut.tick_bus.us_tick === 1'b1) begin
        if (last_tick >= 0 && cycle_count - last_tick != longint'(period)) begin
          error($sformatf("CYCLES_PER_US %0d: ticks %0d cycles apart, expected %0d", programmed,
                          cycle_count - last_tick, period));
        end
        last_tick = cycle_count;
        ticks++;
      end
    end
  join
  apb_read_ok(ADDR_TIMESTAMP, stamp_end);
  apb_read_ok(ADDR_EPOCH_COUNT, epochs_end);
  if (stamp_end - stamp_start != 32'(ticks)) begin
    error($sformatf("CYCLES_PER_US %0d: TIMESTAMP moved %0d over %0d ticks", programmed,
                    stamp_end - stamp_start, ticks));
  end
  if (ticks < 199 || ticks > 201) begin
    error($sformatf("CYCLES_PER_US %0d: %0d ticks in %0d cycles", programmed, ticks,
                    200 * period));
  end
  if (epochs_end - epochs_start < 32'(ticks / PWR_EPOCH_US - 1) ||
      epochs_end - epochs_start > 32'(ticks / PWR_EPOCH_US + 1)) begin
    error($sformatf("CYCLES_PER_US %0d: EPOCH_COUNT moved %0d over %0d ticks", programmed,
                    epochs_end - epochs_start, ticks));
  end
  if (pwr_rail_checks - rail_checks < ticks - 1) begin
    error($sformatf("CYCLES_PER_US %0d: %0d rail powers in %0d ticks", programmed,
                    pwr_rail_checks - rail_checks, ticks));
  end

  // Fast window moves every microsecond once an uncore step reaches the sample
  before_step            = pwr_model.total_pwr;
  u_plant.uncore_power_w = u_plant.uncore_power_w + 10.0;
  waited                 = 0;
  while (pwr_model.total_pwr - before_step < 400 && waited < 200) begin
    @(pwr_us_done);
    waited++;
  end
  if (pwr_model.total_pwr - before_step < 400) begin
    error($sformatf("CYCLES_PER_US %0d: uncore step never reached the total power",
                    programmed));
  end
  last_window = int'(u_dut.limit_bus.window[WIN_FAST]);
  repeat (60) begin
    @(pwr_us_done);
    if (int'(u_dut.limit_bus.window[WIN_FAST]) == last_window) begin
      error($sformatf("CYCLES_PER_US %0d: fast window held at %0d for a microsecond",
                      programmed, last_window));
    end
    last_window = int'(u_dut.limit_bus.window[WIN_FAST]);
  end
endtask

task automatic test_cycles_per_us_floor();
  power_config settings;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  pwr_wait_us(50);

  // Sensors keep their own 400-cycle period, so staleness is stretched,
  // for the rails and for the thermal sensors (SENSOR_STALE_US 255)
  settings          = pwr_cfg.copy();
  settings.stale_us = 255;
  apb_write_ok(ADDR_THERM_TIME, 32'h00FF_0040);
  pwr_compare_delay = PWR_SHORT_US_DELAY;
  pwr_check_us_rate(4, settings);
  pwr_check_us_rate(10, settings);
  pwr_check_us_rate(25, settings);
  pwr_finish_checks(900);
endtask

// A lowered SHIFT committed in the middle of an interval starts a new
// interval at the commit, so no mean is taken over the old samples
task automatic test_window_restart_on_commit();
  power_config settings;
  power_config lowered;
  int          highest;

  pwr_setup("dv/tests/cases/pwr_steady.scn");
  settings          = pwr_cfg.copy();
  settings.shift[1] = 3;
  settings.shift[2] = 6;
  pwr_commit(settings);
  pwr_wait_us(250);

  lowered          = settings.copy();
  lowered.shift[1] = 0;
  lowered.shift[2] = 1;
  pwr_commit(lowered);
  for (int w = WIN_MID; w <= WIN_SLOW; w++) begin
    if (pwr_model.count_at_commit[w] < 2) begin
      error($sformatf("window %0d at sample %0d of its interval at the commit", w,
                      pwr_model.count_at_commit[w]));
    end
  end

  highest = pwr_max_total;
  repeat (100) begin
    @(pwr_us_done);
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      if (int'(u_dut.limit_bus.window[w]) > highest) begin
        error($sformatf("window %0d at %0d, above every sample (highest %0d)", w,
                        u_dut.limit_bus.window[w], highest));
      end
    end
    highest = pwr_max_total;
  end

  // Back to a longer interval, again in the middle of one
  pwr_wait_us(33);
  pwr_commit(settings);
  pwr_wait_us(200);
  pwr_finish_checks(500);
endtask

// ============================================================================
// Snapshot edge and margin in the guard band
// ============================================================================
// Cycles from the last controller tick to the next sample of a rail, 0 for a
// sample in the tick cycle itself
task automatic pwr_sample_position(input int rail, output int position);
  int since;
  since    = -1;
  position = -1;
  repeat (4 * CYCLES_PER_US) begin
    @(posedge clk);
    if (u_dut.tick_bus.us_tick === 1'b1) begin
      since = 0;
    end else if (since >= 0) begin
      since++;
    end
    if (since >= 0 && rail_valid[rail] === 1'b1) begin
      position = since;
      return;
    end
  end
  error($sformatf("rail %0d: no sample seen in %0d cycles", rail, 4 * CYCLES_PER_US));
endtask

// Moves each rail's samples to the given position in a 400-cycle microsecond
task automatic pwr_place_samples(input int compute_position, input int uncore_position);
  int wanted [NUM_RAILS];
  int offset [NUM_RAILS];
  int seen   [NUM_RAILS];

  wanted[RAIL_COMPUTE] = compute_position;
  wanted[RAIL_UNCORE]  = uncore_position;
  offset[RAIL_COMPUTE] = 200;
  offset[RAIL_UNCORE]  = 210;
  pwr_align_samples(offset[RAIL_COMPUTE], offset[RAIL_UNCORE]);
  for (int r = 0; r < NUM_RAILS; r++) begin
    pwr_sample_position(r, seen[r]);
    offset[r] = (offset[r] + wanted[r] - seen[r] + CYCLES_PER_US) % CYCLES_PER_US;
  end

  pwr_align_samples(offset[RAIL_COMPUTE], offset[RAIL_UNCORE]);
  for (int r = 0; r < NUM_RAILS; r++) begin
    pwr_sample_position(r, seen[r]);
    if (seen[r] != wanted[r]) begin
      error($sformatf("rail %0d sample at cycle %0d of the microsecond, wanted %0d", r, seen[r],
                      wanted[r]));
    end
  end
endtask

// Snapshots that a sample next to the tick decided over a run. Each rail
// marked in before_tick or in_tick must see at least that many of the kind.
task automatic pwr_edge_run(input int us, input int least, input bit [1:0] before_tick,
                            input bit [1:0] in_tick, input string label);
  int edge_start [NUM_RAILS];
  int tick_start [NUM_RAILS];
  int edge_count;
  int tick_count;

  for (int r = 0; r < NUM_RAILS; r++) begin
    edge_start[r] = pwr_model.edge_moves[r];
    tick_start[r] = pwr_model.tick_moves[r];
  end
  pwr_wait_us(us);

  for (int r = 0; r < NUM_RAILS; r++) begin
    edge_count = pwr_model.edge_moves[r] - edge_start[r];
    tick_count = pwr_model.tick_moves[r] - tick_start[r];
    note($sformatf("%s: rail %0d, snapshots moved by a sample before the tick %0d, in it %0d",
                   label, r, edge_count, tick_count));
    if ((before_tick[r] && edge_count < least) || (in_tick[r] && tick_count < least)) begin
      error($sformatf("%s: rail %0d, %0d and %0d snapshots decided at the tick, %0d needed",
                      label, r, edge_count, tick_count, least));
    end
  end
endtask

// The snapshot at a tick holds a sample of the cycle before and leaves out
// one of the tick cycle. The monitor compares every rail power. First the
// samples are pinned to those two cycles, then a 21-cycle microsecond lets
// them drift one cycle per sample across every position.
task automatic test_telem_snapshot_edge();
  power_config settings;

  pwr_setup("dv/tests/cases/pwr_edge.scn");
  pwr_wait_us(50);

  // Pinned samples
  pwr_place_samples(CYCLES_PER_US - 1, 0);
  pwr_edge_run(150, 20, 2'b01, 2'b10, "compute before the tick, uncore in it");
  pwr_place_samples(0, CYCLES_PER_US - 1);
  pwr_edge_run(150, 20, 2'b10, 2'b01, "uncore before the tick, compute in it");

  // Drifting samples, with staleness stretched past the 400-cycle sample
  // period, for the rails and for the thermal sensors (SENSOR_STALE_US 255)
  settings          = pwr_cfg.copy();
  settings.stale_us = 255;
  apb_write_ok(ADDR_THERM_TIME, 32'h00FF_0040);
  pwr_compare_delay = PWR_SHORT_US_DELAY;
  apb_write_ok(ADDR_TIMEBASE, (32'(PWR_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(PWR_DRIFT_CYCLES) << TIMEBASE_CPU_LSB));
  pwr_commit(settings);
  pwr_edge_run(4200, 3, 2'b11, 2'b11, "drifting samples");
  pwr_finish_checks(4500);
endtask

// A large cap cut leaves an overshoot whose quarter is far above the guard.
// The sample is then raised between the limit less that quarter and the
// limit less the guard while the fast window comes down through the guard
// band, where the overshoot still counts and the ceiling must keep falling.
task automatic test_limit_margin_in_guard_band();
  power_config limited;
  real         base_w;
  real         high_w;
  int          base_total;
  int          high_total;
  int          limit;
  int          guard;
  int          target;
  int          waited;
  int          visits;
  int          falls;
  bit          holding;
  bit          in_state;

  pwr_setup("dv/tests/cases/pwr_overshoot.scn");
  base_w = u_plant.scenario_real("uncore_w", 20.0);
  high_w = u_plant.scenario_real("uncore_high_w", 48.0);
  pwr_wait_us(100);
  base_total             = pwr_model.total_pwr;
  u_plant.uncore_power_w = high_w;
  pwr_wait_us(400);
  high_total = pwr_model.total_pwr;

  // Cap cut, then the power drops under the overshoot's margin
  limit            = int'(real'(high_total) * PWR_OVER_LIMIT);
  guard            = limit / 64;
  limited          = pwr_cfg.copy();
  limited.limit[0] = limit;
  limited.guard[0] = guard;
  pwr_write_limits(limited);
  pwr_model.stage(limited);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(posedge clk); while (pwr_model.commit_waiting);
  u_plant.uncore_power_w = pwr_uncore_for(int'(real'(limit) * PWR_OVER_LOW), base_total, base_w,
                                          high_total, high_w);

  // Ceiling holding with the sample under the limit less a quarter overshoot
  holding = 1'b0;
  waited  = 0;
  while (!holding && waited < 100) begin
    @(pwr_us_done);
    waited++;
    holding = pwr_model.ceil_active && pwr_model.over[WIN_FAST] && !pwr_model.any_hot &&
              pwr_model.total_pwr <= limit - (pwr_model.overshoot[WIN_FAST] >> 2);
  end
  note($sformatf("limit %0d guard %0d, overshoot %0d, ceiling %0d, %0d activations", limit,
                 guard, pwr_model.overshoot[WIN_FAST], pwr_model.ceiling,
                 pwr_model.activations));
  if (!holding || (pwr_model.overshoot[WIN_FAST] >> 2) <= 2 * guard) begin
    error("ceiling not holding under a large overshoot after the cap cut");
  end

  // Sample raised once the window nears the guard band
  waited = 0;
  while (pwr_model.window[WIN_FAST] > limit + 4 * guard && waited < 400) begin
    @(pwr_us_done);
    waited++;
  end
  if (pwr_model.window[WIN_FAST] > limit + 4 * guard) begin
    error("fast window did not come down near its limit");
  end
  target = limit - ((pwr_model.overshoot[WIN_FAST] >> 2) + guard) / 2;
  u_plant.uncore_power_w = pwr_uncore_for(target, base_total, base_w, high_total, high_w);

  // Window in the guard band, sample between the two margins
  visits = 0;
  falls  = 0;
  repeat (150) begin
    @(pwr_us_done);
    in_state = pwr_model.enabled && pwr_model.over[WIN_FAST] &&
               pwr_model.window[WIN_FAST] <= limit + guard &&
               pwr_model.total_pwr > limit - (pwr_model.overshoot[WIN_FAST] >> 2) &&
               pwr_model.total_pwr <= limit - guard;
    if (in_state) begin
      visits++;
      if (pwr_model.fell) begin
        falls++;
      end
      note($sformatf("us %0d: window %0d sample %0d overshoot %0d, ceiling %0d%s",
                     cycle_count / CYCLES_PER_US, pwr_model.window[WIN_FAST],
                     pwr_model.total_pwr, pwr_model.overshoot[WIN_FAST], pwr_model.ceiling,
                     pwr_model.fell ? ", fell" : ""));
    end
  end
  if (visits == 0) begin
    error("window never in the guard band with the sample between the two margins");
  end else if (falls == 0) begin
    error($sformatf("ceiling never fell in the %0d us spent in the guard band state", visits));
  end
  pwr_finish_checks(600);
endtask

// ============================================================================
// Resets of one to three cycles under rail samples
// ============================================================================
localparam int unsigned PWR_RESET_SAMPLES = 3;
localparam int unsigned PWR_FULL_SCALE    = 4095;

// Forced pin values are static, because a force takes no automatic variable
logic [NUM_RAILS-1:0][SAMPLE_W-1:0] pwr_forced_v;
logic [NUM_RAILS-1:0][SAMPLE_W-1:0] pwr_forced_i;

// Every reset cycle carries a full-scale sample on both rails and a high
// uncore alert, all of which must be ignored. The first three cycles after
// reset carry samples that alone make the medians, so both rails must be
// fresh in the fourth cycle and not before.
task automatic pwr_reset_under_samples(input int unsigned reset_cycles);
  int          v_code    [NUM_RAILS][PWR_RESET_SAMPLES];
  int          i_code    [NUM_RAILS][PWR_RESET_SAMPLES];
  int          v_expected[NUM_RAILS];
  int          i_expected[NUM_RAILS];
  logic [31:0] status;
  logic [31:0] irq_status;
  bit          slverr;

  // Three samples per rail around a known middle value, in random order
  for (int r = 0; r < NUM_RAILS; r++) begin
    int low;
    int middle;
    int high;
    int pick;
    int swap;
    low    = 200 + $urandom_range(800);
    middle = low + 1 + $urandom_range(800);
    high   = middle + 1 + $urandom_range(800);
    v_code[r] = '{low, middle, high};
    for (int k = PWR_RESET_SAMPLES - 1; k > 0; k--) begin
      pick            = $urandom_range(k);
      swap            = v_code[r][k];
      v_code[r][k]    = v_code[r][pick];
      v_code[r][pick] = swap;
    end
    for (int k = 0; k < PWR_RESET_SAMPLES; k++) i_code[r][k] = v_code[r][k] - 150;
    v_expected[r] = middle;
    i_expected[r] = middle - 150;
  end

  // Reset placed inside the power sequence of a tick
  do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  repeat (reset_cycles) @(posedge clk);
  pwr_ceiling_check_on = 1'b0;
  u_plant.u_invariants.disarm();
  rst_n <= 1'b0;
  @(negedge clk);
  pwr_forced_v = {NUM_RAILS{SAMPLE_W'(PWR_FULL_SCALE)}};
  pwr_forced_i = {NUM_RAILS{SAMPLE_W'(PWR_FULL_SCALE)}};
  force rail_valid = '1;
  force rail_v = pwr_forced_v;
  force rail_i = pwr_forced_i;
  oc_alert_inject[RAIL_UNCORE] = 1'b1;
  repeat (reset_cycles) @(posedge clk);
  rst_n <= 1'b1;

  // STATUS read with its setup phase in the first cycle after reset, beside
  // the samples of cycles 1 to 3
  fork
    apb_read(ADDR_STATUS, status, slverr);
    for (int k = 0; k < PWR_RESET_SAMPLES; k++) begin
      @(negedge clk);
      for (int r = 0; r < NUM_RAILS; r++) begin
        pwr_forced_v[r] = SAMPLE_W'(v_code[r][k]);
        pwr_forced_i[r] = SAMPLE_W'(i_code[r][k]);
      end
      force rail_v = pwr_forced_v;
      force rail_i = pwr_forced_i;
      oc_alert_inject[RAIL_UNCORE] = 1'b0;
      if (u_dut.telem_bus.stale !== '1) begin
        error($sformatf("%0d-cycle reset: stale %b in cycle %0d after reset", reset_cycles,
                        u_dut.telem_bus.stale, k + 1));
      end
      if (u_dut.telem_bus.oc_alert !== '0) begin
        error($sformatf("%0d-cycle reset: registered alert %b in cycle %0d after reset",
                        reset_cycles, u_dut.telem_bus.oc_alert, k + 1));
      end
    end
  join
  if (slverr || status[STATUS_STALE+:NUM_RAILS] != '1 || status[STATUS_ENABLED]) begin
    error($sformatf("%0d-cycle reset: STATUS 0x%08h, pslverr %0d in the first cycle", reset_cycles,
                    status, slverr));
  end

  // Cycle 4: fresh, with the medians of the three samples
  @(negedge clk);
  release rail_valid;
  release rail_v;
  release rail_i;
  for (int r = 0; r < NUM_RAILS; r++) begin
    if (u_dut.telem_bus.stale[r] !== 1'b0 || int'(u_dut.telem_bus.v_med[r]) != v_expected[r] ||
        int'(u_dut.telem_bus.i_med[r]) != i_expected[r]) begin
      error($sformatf(
            "%0d-cycle reset: rail %0d in cycle 4 stale %b medians %0d %0d, expected fresh %0d %0d",
            reset_cycles, r, u_dut.telem_bus.stale[r], u_dut.telem_bus.v_med[r],
            u_dut.telem_bus.i_med[r], v_expected[r], i_expected[r]));
    end
  end
  @(posedge clk);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_BIT_OC_UNCORE] || !irq_status[IRQ_BIT_STALE]) begin
    error($sformatf("%0d-cycle reset: IRQ_STATUS 0x%08h, expected STALE and no OC_UNCORE",
                    reset_cycles, irq_status));
  end
  u_plant.u_invariants.forget_outstanding();
endtask

task automatic test_telem_reset_lengths();
  for (int unsigned cycles = 1; cycles <= 3; cycles++) begin
    pwr_setup("dv/tests/cases/pwr_steady.scn");
    set_max_cycles(cycle_count + 600 * CYCLES_PER_US);
    pwr_wait_us(40 + $urandom_range(40));
    pwr_reset_under_samples(cycles);
    pwr_wait_us(20);
  end
  pwr_finish_checks(150);
endtask

// ============================================================================
// Limiter ceiling in thermal-only mode
// ============================================================================
localparam int unsigned PWR_LIMIT_SOURCE = 3;
localparam int unsigned PWR_CEIL_LATENCY = 15;
localparam int unsigned PWR_IDLE_US      = 400;
localparam int unsigned PWR_LOG_MAX      = 256;
localparam real         PWR_WELL_OVER    = 1.10;

// A new mode reaches the controller and the model at the same commit
task automatic pwr_commit_mode(input int mode);
  apb_write_ok(ADDR_MODE, PWR_MODE_DROOP_BITS | 32'(mode));
  pwr_model.stage(pwr_cfg);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(posedge clk); while (pwr_model.commit_waiting);
  pwr_arb_cfg.mode = mode;
endtask

// Pops every log entry, high word above low word
task automatic pwr_read_log(output logic [63:0] entries[$]);
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  entries.delete();
  apb_read_ok(ADDR_LOG_FIFO_COUNT, count);
  while (count[7:0] != 0 && entries.size() < PWR_LOG_MAX) begin
    apb_read_ok(ADDR_LOG_FIFO_LOW, low);
    apb_read_ok(ADDR_LOG_FIFO_HIGH, high);
    entries.push_back({high, low});
    apb_read_ok(ADDR_LOG_FIFO_COUNT, count);
  end
endtask

function automatic int pwr_count_events(input logic [63:0] entries[$], input logic [7:0] code);
  int found;
  found = 0;
  foreach (entries[k]) begin
    if (entries[k][31:28] == 4'(PWR_LIMIT_SOURCE) && entries[k][27:20] == code) found++;
  end
  return found;
endfunction

// First limiter entry of a code; 0 when there is none
function automatic logic [63:0] pwr_first_event(input logic [63:0] entries[$],
                                                input logic [7:0] code);
  foreach (entries[k]) begin
    if (entries[k][31:28] == 4'(PWR_LIMIT_SOURCE) && entries[k][27:20] == code) begin
      return entries[k];
    end
  end
  return '0;
endfunction

task automatic pwr_expect_event(input logic [63:0] entries[$], input logic [7:0] code,
                                input string name, input int data, input logic [31:0] stamp);
  logic [63:0] entry;
  entry = pwr_first_event(entries, code);
  if (entry == '0) begin
    error($sformatf("no %s in the log", name));
  end else if (entry[19:0] != {4'h0, 16'(data)} || entry[63:32] != stamp) begin
    error($sformatf("%s logged with INDEX %0d DATA %0d at %0d us, expected DATA %0d at %0d us",
                    name, entry[19:16], entry[15:0], entry[63:32], data, stamp));
  end
endtask

// Thermal-only mode at the table top with the fast window well over LIMIT0.
// The ceiling stays idle. Fixed mode at the same top then starts it from the
// highest held code in the first microsecond, and the ceiling alone brings
// the window under the cap.
task automatic test_thermal_only_ceiling_idle();
  logic [63:0] entries [$];
  logic [31:0] ceiling;
  logic [31:0] stamp;
  int          limit;
  int          over_us;
  int          recovery_us;
  int          started;

  apb_write_ok(ADDR_LOG_CFG, 32'h1 << PWR_LIMIT_SOURCE);
  pwr_setup("dv/tests/cases/pwr_thermal.scn", 255, MODE_THERMAL);
  limit = pwr_model.cfg.limit[WIN_FAST];

  // Thermal-only
  over_us = 0;
  for (int n = 1; n <= PWR_IDLE_US; n++) begin
    @(pwr_us_done);
    if (pwr_model.window[WIN_FAST] > limit) over_us++;
    if (n % 50 == 0) pwr_expect_ceiling(1'b0, $sformatf("thermal-only, %0d us", n));
  end
  note($sformatf("thermal-only: fast window over LIMIT0 %0d for %0d us, window %0d, total %0d",
                 limit, over_us, pwr_model.window[WIN_FAST], pwr_model.total_pwr));
  if (over_us < PWR_IDLE_US / 2 ||
      real'(pwr_model.window[WIN_FAST]) < PWR_WELL_OVER * real'(limit)) begin
    error("fast window not well over LIMIT0 in thermal-only mode");
  end
  pwr_read_log(entries);
  if (pwr_count_events(entries, EV_CEIL_ON) != 0 || pwr_count_events(entries, EV_CEIL_OFF) != 0)
  begin
    error($sformatf("%0d EV_CEIL_ON and %0d EV_CEIL_OFF logged in thermal-only mode",
                    pwr_count_events(entries, EV_CEIL_ON), pwr_count_events(entries, EV_CEIL_OFF)));
  end

  // Fixed mode, first microsecond. Every cluster holds the top, and the
  // excess is far past a full step.
  started = pwr_model.activations;
  pwr_commit_mode(MODE_FIXED);
  apb_read_ok(ADDR_TIMESTAMP, stamp);
  @(pwr_us_done);
  if (pwr_model.activations != started + 1) begin
    error("model ceiling not started in the first microsecond of fixed mode");
  end else if (pwr_model.on_ceiling != pwr_arb_cfg.table_top() - pwr_cfg.step_max) begin
    error($sformatf("model ceiling started at %0d, expected the table top %0d less %0d",
                    pwr_model.on_ceiling, pwr_arb_cfg.table_top(), pwr_cfg.step_max));
  end
  apb_read_ok(ADDR_CEILING, ceiling);
  if (!ceiling[8] || ceiling[7:0] != 8'(pwr_model.on_ceiling)) begin
    error($sformatf("first microsecond of fixed mode: CEILING 0x%08h, expected %0d active",
                    ceiling, pwr_model.on_ceiling));
  end

  // Back under the cap
  recovery_us = (pwr_model.window[WIN_FAST] <= limit) ? 1 : -1;
  for (int n = 2; n <= 8 * PWR_FAST_TAU_US && recovery_us < 0; n++) begin
    @(pwr_us_done);
    if (pwr_model.window[WIN_FAST] <= limit) recovery_us = n;
  end
  if (recovery_us < 0) begin
    error($sformatf("fast window not under the cap %0d us into fixed mode",
                    8 * PWR_FAST_TAU_US));
    recovery_us = 8 * PWR_FAST_TAU_US;
  end
  $display("METRIC thermal_exit_recovery_windows %0.2f windows target %0.0f",
           real'(recovery_us) / real'(PWR_FAST_TAU_US), PWR_RECOVERY_LIMIT);
  if (real'(recovery_us) > PWR_RECOVERY_LIMIT * real'(PWR_FAST_TAU_US)) begin
    error($sformatf("back under the cap %0d us into fixed mode, more than two fast windows",
                    recovery_us));
  end

  pwr_wait_us(100);
  pwr_read_log(entries);
  pwr_expect_event(entries, EV_CEIL_ON, "EV_CEIL_ON", pwr_model.on_ceiling, stamp);
  if (pwr_count_events(entries, EV_CEIL_ON) != pwr_model.activations - started ||
      pwr_count_events(entries, EV_CEIL_OFF) != pwr_model.releases) begin
    error($sformatf("%0d EV_CEIL_ON and %0d EV_CEIL_OFF in fixed mode, model %0d and %0d",
                    pwr_count_events(entries, EV_CEIL_ON), pwr_count_events(entries, EV_CEIL_OFF),
                    pwr_model.activations - started, pwr_model.releases));
  end
  pwr_finish_checks(PWR_IDLE_US + 100);
endtask

// Fixed mode with the ceiling holding the cap, then a commit of thermal-only
// mode. The release is read before the next ceiling update could make it.
task automatic test_thermal_only_commit_releases();
  logic [63:0] entries [$];
  logic [31:0] stamp;
  longint      deadline;
  int          limit;
  int          releases;

  apb_write_ok(ADDR_LOG_CFG, 32'h1 << PWR_LIMIT_SOURCE);
  pwr_setup("dv/tests/cases/pwr_cap.scn");
  limit = pwr_model.cfg.limit[WIN_FAST];
  pwr_wait_ceiling(1'b1, 400);
  pwr_wait_us(100);
  pwr_expect_ceiling(1'b1, "fixed mode under LIMIT0");
  pwr_read_log(entries);
  if (pwr_count_events(entries, EV_CEIL_ON) == 0) error("no EV_CEIL_ON in fixed mode");

  // Commit of thermal-only
  releases = pwr_model.releases;
  pwr_commit_mode(MODE_THERMAL);
  deadline = pwr_commit_cycle + PWR_VALID_LATENCY + PWR_CEIL_LATENCY;
  apb_read_ok(ADDR_TIMESTAMP, stamp);
  wait_cycles(2);
  pwr_expect_ceiling(1'b0, "just after the commit of thermal-only mode");
  if (cycle_count >= deadline) begin
    error($sformatf("release read %0d cycles after the commit, too late to tell",
                    cycle_count - pwr_commit_cycle));
  end
  if (pwr_model.releases != releases + 1) begin
    error("model ceiling not released at the commit of thermal-only mode");
  end

  // Stays idle
  for (int n = 1; n <= PWR_IDLE_US; n++) begin
    @(pwr_us_done);
    if (n % 50 == 0) pwr_expect_ceiling(1'b0, $sformatf("thermal-only, %0d us", n));
  end
  note($sformatf("thermal-only: fast window %0d, LIMIT0 %0d", pwr_model.window[WIN_FAST],
                 limit));
  if (real'(pwr_model.window[WIN_FAST]) < PWR_WELL_OVER * real'(limit)) begin
    error("fast window not well over LIMIT0 in thermal-only mode");
  end
  pwr_read_log(entries);
  pwr_expect_event(entries, EV_CEIL_OFF, "EV_CEIL_OFF", pwr_model.off_ceiling, stamp);
  if (pwr_count_events(entries, EV_CEIL_OFF) != 1 || pwr_count_events(entries, EV_CEIL_ON) != 0)
  begin
    error($sformatf("%0d EV_CEIL_OFF and %0d EV_CEIL_ON from the commit on, expected 1 and 0",
                    pwr_count_events(entries, EV_CEIL_OFF), pwr_count_events(entries, EV_CEIL_ON)));
  end
  pwr_finish_checks(PWR_IDLE_US + 100);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_power_test(input string name, output bit found);
  int seed;
  found = 1'b1;
  case (name)
    "glitch_rejection":              test_glitch_rejection();
    "stale_recovery_compute":        test_stale_recovery(RAIL_COMPUTE);
    "stale_recovery_uncore":         test_stale_recovery(RAIL_UNCORE);
    "oc_alert_ceiling":              test_oc_alert_ceiling();
    "cap_step":                      test_cap_step();
    "workload_step":                 test_workload_step();
    "cap_steady":                    test_cap_steady();
    "mid_slow_limits_fixed":         test_mid_slow_limits_fixed();
    "unequal_rail_gains_full_scale": test_unequal_rail_gains_full_scale();
    "limiter_enable_fraction":       test_limiter_enable_fraction();
    "ceiling_start_release":         test_ceiling_start_release();
    "limit_overshoot_cleared_on_disable": test_limit_overshoot_cleared_on_disable();
    "lambda_idle_floor":               test_lambda_idle_floor();
    "lambda_price_strobe":             test_lambda_price_strobe();
    "lambda_cut_hold":                 test_lambda_cut_hold();
    "oc_irq_timing":                 test_oc_irq_timing();
    "cycles_per_us_floor":           test_cycles_per_us_floor();
    "window_restart_on_commit":      test_window_restart_on_commit();
    "telem_snapshot_edge":           test_telem_snapshot_edge();
    "limit_margin_in_guard_band":    test_limit_margin_in_guard_band();
    "telem_reset_lengths":           test_telem_reset_lengths();
    "thermal_only_ceiling_idle":     test_thermal_only_ceiling_idle();
    "thermal_only_commit_releases":  test_thermal_only_commit_releases();
    default: begin
      if (name.len() > 13 && name.substr(0, 12) == "power_random_") begin
        seed = name.substr(13, name.len() - 1).atoi();
        test_power_random(seed);
      end else begin
        found = 1'b0;
      end
    end
  endcase
endtask
