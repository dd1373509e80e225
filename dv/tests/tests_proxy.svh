// ============================================================================
// tests_proxy.svh : top-level tests of the proxy unit
// ============================================================================

function automatic real prx_abs(input real value);
  return (value < 0.0) ? -value : value;
endfunction

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned PRX_DYN_SHIFT     = 16;
localparam int unsigned PRX_CAL_US        = 2;
localparam int unsigned PRX_CAL_STEP      = 32;
localparam int unsigned PRX_CAL_DEAD      = 4;
localparam int unsigned PRX_LEAK_V_BASE   = 1200;
localparam int unsigned PRX_LEAK_V_SHIFT  = 8;
localparam int unsigned PRX_LEAK_T_BASE   = 320;
localparam int unsigned PRX_LEAK_T_SHIFT  = 5;
localparam int unsigned PRX_MAX_REPORTS   = 30;
localparam real         PRX_WEIGHT_TRIM   = 0.8;
localparam real         PRX_SETTLE_BAND   = 0.02;
localparam int unsigned PRX_START_CODE    = 150;
localparam int unsigned PRX_RAISED_CODE   = 240;
localparam int          PRX_LATE_ACK_CYCLES = 8000;

// Zone temperature code per degree and at 0 °C, as the plant's sensors read
localparam real         PRX_TEMP_CODE_PER_C = 4.0;
localparam real         PRX_TEMP_CODE_AT_0C = 160.0;

// ============================================================================
// Model and monitor
// ============================================================================
proxy_model       prx_model;
proxy_config      prx_cfg;
proxy_power_model prx_pwr;

bit     prx_monitor_on;
bit     prx_trace;
bit     prx_limit_on;
int     prx_mismatches;
int     prx_cycle_checks;
int     prx_round_checks;
int     prx_limit_checks;
int     prx_compare_wait;
int     prx_since_tick;
int     prx_act_position [NUM_CLUSTERS];
int     prx_raised_rounds;
real    prx_true_window_w;
real    prx_true_window_trace [$];
real    prx_plant_power_trace [$];
event   prx_round_done;
event   prx_us_done;

// Plant activity knobs by cluster, applied at prx_act_apply
bit     prx_act_mute     [NUM_CLUSTERS];
int     prx_act_delay    [NUM_CLUSTERS];
int     prx_act_gap      [NUM_CLUSTERS];
int     prx_act_extra    [NUM_CLUSTERS];
real    prx_act_mix      [NUM_CLUSTERS] [NUM_ACT];
event   prx_act_apply;

for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_prx_activity
  always @(prx_act_apply) begin
    u_plant.g_cluster[c].u_cluster.act_mute       = prx_act_mute[c];
    u_plant.g_cluster[c].u_cluster.act_delay      = prx_act_delay[c];
    u_plant.g_cluster[c].u_cluster.act_extra_gap  = prx_act_gap[c];
    u_plant.g_cluster[c].u_cluster.act_extra_left = prx_act_extra[c];
    for (int k = 0; k < NUM_ACT; k++) begin
      u_plant.g_cluster[c].u_cluster.act_profile[k] = prx_act_mix[c][k];
    end
  end
end

initial begin
  prx_model         = new();
  prx_cfg           = new();
  prx_pwr           = new();
  prx_monitor_on    = 1'b0;
  prx_trace         = $test$plusargs("PRX_TRACE");
  prx_limit_on      = 1'b0;
  prx_mismatches    = 0;
  prx_cycle_checks  = 0;
  prx_round_checks  = 0;
  prx_limit_checks  = 0;
  prx_compare_wait  = 0;
  prx_since_tick    = 0;
  prx_raised_rounds = 0;
  prx_true_window_w = 0.0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    prx_act_mute[c]     = 1'b0;
    prx_act_delay[c]    = 0;
    prx_act_gap[c]      = 0;
    prx_act_extra[c]    = 0;
    prx_act_position[c] = -1;
    for (int k = 0; k < NUM_ACT; k++) begin
      prx_act_mix[c][k] = 1.0 + real'((k * (c + 3)) % 5);
    end
  end
end

task automatic prx_mismatch(input string msg);
  prx_mismatches++;
  if (prx_mismatches <= PRX_MAX_REPORTS) begin
    error(msg);
  end else begin
    error_count++;
  end
endtask

// ----------------------------------------------------------------------------
// Proxy links and counters against the model, every cycle
// ----------------------------------------------------------------------------
// Values are compared in the cycle they are expected to change and at each
// rail estimate. Scale, flags and the counter are compared every cycle, and
// the model takes the design's value after a report.
task automatic prx_check_cycle(input longint n);
  proxy_outputs_t expected;
  event_t         seen;
  irq_vec_t       irq_seen;
  expected = prx_model.out;

  if (u_dut.proxy_bus.cluster_valid !== expected.cluster_valid) begin
    prx_mismatch($sformatf("cycle %0d: cluster_valid %b, model %b", n,
                           u_dut.proxy_bus.cluster_valid, expected.cluster_valid));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if ((expected.cluster_valid[c] || expected.rail_valid) &&
        u_dut.proxy_bus.cluster_pwr[c] !== pwr_t'(expected.cluster_pwr[c])) begin
      prx_mismatch($sformatf("cycle %0d: cluster %0d estimate %0d, model %0d", n, c,
                             u_dut.proxy_bus.cluster_pwr[c], expected.cluster_pwr[c]));
    end
  end
  if (u_dut.proxy_bus.rail_est_valid !== expected.rail_valid) begin
    prx_mismatch($sformatf("cycle %0d: rail_est_valid %b, model %0b", n,
                           u_dut.proxy_bus.rail_est_valid, expected.rail_valid));
  end
  if (expected.rail_valid) begin
    if (u_dut.proxy_bus.rail_est !== pwr_t'(expected.rail_est)) begin
      prx_mismatch($sformatf("cycle %0d: rail estimate %0d, model %0d (scale %0d, v %0d)", n,
                             u_dut.proxy_bus.rail_est, expected.rail_est,
                             prx_model.round_scale, prx_model.v));
    end
    prx_round_checks++;
  end

  if (u_dut.proxy_bus.est_valid !== expected.est_valid) begin
    prx_mismatch($sformatf("cycle %0d: est_valid %b, model %0b", n, u_dut.proxy_bus.est_valid,
                           expected.est_valid));
  end
  if (expected.est_valid) begin
    for (int p = 0; p < 2; p++) begin
      if (u_dut.proxy_bus.est_rail[p] !== pwr_t'(expected.est_rail[p])) begin
        prx_mismatch($sformatf("cycle %0d: rail estimate %0d is %0d, model %0d", n, p,
                               u_dut.proxy_bus.est_rail[p], expected.est_rail[p]));
      end
    end
  end

  if (u_dut.proxy_bus.scale !== scale_t'(expected.scale) ||
      u_dut.proxy_bus.scale_at_min !== expected.at_min ||
      u_dut.proxy_bus.scale_at_max !== expected.at_max) begin
    prx_mismatch($sformatf("cycle %0d: scale %0d min %b max %b, model %0d min %0b max %0b", n,
                           u_dut.proxy_bus.scale, u_dut.proxy_bus.scale_at_min,
                           u_dut.proxy_bus.scale_at_max, expected.scale, expected.at_min,
                           expected.at_max));
    prx_model.follow_scale(int'(u_dut.proxy_bus.scale), u_dut.proxy_bus.scale_at_min === 1'b1,
                           u_dut.proxy_bus.scale_at_max === 1'b1);
    // A step the model did not expect restarts the model's count as well
    if (!prx_model.running && !prx_model.last_due) prx_model.cal_count = 0;
  end
  if (u_dut.proxy_bus.cal_frozen !== expected.cal_frozen) begin
    prx_mismatch($sformatf("cycle %0d: cal_frozen %b, model %0b", n, u_dut.proxy_bus.cal_frozen,
                           expected.cal_frozen));
    prx_model.out.cal_frozen = (u_dut.proxy_bus.cal_frozen === 1'b1);
  end
  if (u_dut.stat_bus.overrun_count !== count_t'(expected.overrun_count)) begin
    prx_mismatch($sformatf("cycle %0d: overrun count %0d, model %0d", n,
                           u_dut.stat_bus.overrun_count, expected.overrun_count));
    prx_model.follow_count(int'(u_dut.stat_bus.overrun_count));
  end

  irq_seen = u_dut.stat_bus.irq_proxy;
  if (irq_seen !== (irq_vec_t'(expected.irq_overrun) << IRQ_ACT_OVERRUN)) begin
    prx_mismatch($sformatf("cycle %0d: proxy interrupt set 0x%04h, model overrun %0b", n,
                           irq_seen, expected.irq_overrun));
  end

  seen = u_dut.event_bus.ev_proxy;
  if (seen.valid !== expected.event_valid ||
      (expected.event_valid && (seen.code !== 8'(expected.event_code) ||
                                seen.index !== 4'(expected.event_index) ||
                                seen.data !== 16'(expected.event_data)))) begin
    prx_mismatch($sformatf("cycle %0d: event %b %02h/%0d/%04h, model %0b %02h/%0d/%04h", n,
                           seen.valid, seen.code, seen.index, seen.data, expected.event_valid,
                           expected.event_code, expected.event_index, expected.event_data));
  end
  prx_cycle_checks++;
endtask

// ----------------------------------------------------------------------------
// Limiter against the model that falls back to the proxy
// ----------------------------------------------------------------------------
// Highest grant without the limiter ceiling. A safe point entered on
// exhausted retries grants SAFE.FCODE, so the sequencer's safe flag is read
// from its link.
function automatic int prx_highest_grant();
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
                             prx_pwr.oc_active ? prx_pwr.cfg.oc_fcode : 255, prx_pwr.oc_active,
                             1'b0, !pwr_running || u_dut.dvfs_bus.safe_active === 1'b1, held);
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (result.grant[c] > highest) highest = result.grant[c];
  end
  return highest;
endfunction

task automatic prx_check_limiter();
  int ceiling;
  bit active;
  if (int'(u_dut.limit_bus.total_pwr) != prx_pwr.total_pwr) begin
    prx_mismatch($sformatf("TOTAL_PWR %0d, model %0d (compute stale %0b, estimate %0d)",
                           u_dut.limit_bus.total_pwr, prx_pwr.total_pwr, prx_pwr.stale[0],
                           prx_pwr.latest_estimate));
  end
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    if (int'(u_dut.limit_bus.window[w]) != prx_pwr.window[w]) begin
      prx_mismatch($sformatf("window %0d is %0d, model %0d", w, u_dut.limit_bus.window[w],
                             prx_pwr.window[w]));
    end
  end
  ceiling = int'(u_dut.limit_bus.ceiling);
  active  = u_dut.limit_bus.ceil_active;
  if (active != prx_pwr.ceil_active || ceiling != prx_pwr.ceiling) begin
    prx_mismatch($sformatf("ceiling %0d active %0b, model %0d active %0b", ceiling, active,
                           prx_pwr.ceiling, prx_pwr.ceil_active));
    prx_pwr.follow_ceiling(ceiling, active);
  end
  prx_limit_checks++;
endtask

always @(posedge clk) begin
  proxy_inputs_t inputs;
  longint        n;
  int            v_code [2];
  int            i_code [2];

  if (rst_n !== 1'b1) begin
    prx_model.reset();
    prx_pwr.reset();
    prx_compare_wait = 0;
    prx_since_tick   = 0;
  end else begin
    n             = current_cycle() - 1;
    inputs.us_tick    = (u_dut.tick_bus.us_tick === 1'b1);
    inputs.epoch_tick = (u_dut.tick_bus.epoch_tick === 1'b1);
    inputs.act_valid  = act_valid;
    inputs.act_count  = act_count;
    inputs.stale      = (u_dut.telem_bus.stale[RAIL_COMPUTE] === 1'b1);
    inputs.v_med      = int'(u_dut.telem_bus.v_med[RAIL_COMPUTE]);
    inputs.vcode_ack  = int'(u_dut.dvfs_bus.vcode_ack[RAIL_COMPUTE]);
    inputs.vcode_out  = int'(u_dut.dvfs_bus.vcode_out[RAIL_COMPUTE]);
    inputs.pwr_valid  = (u_dut.telem_bus.pwr_valid === 1'b1);
    inputs.rail_pwr   = int'(u_dut.telem_bus.rail_pwr[RAIL_COMPUTE]);
    inputs.est_req    = (u_dut.proxy_bus.est_req === 1'b1);
    for (int p = 0; p < 2; p++) inputs.est_vcode[p] = int'(u_dut.proxy_bus.est_vcode[p]);
    prx_since_tick = inputs.us_tick ? 0 : prx_since_tick + 1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      inputs.zone_temp[c] = int'(u_dut.therm_bus.zone_temp[c]);
      if (act_valid[c] === 1'b1) prx_act_position[c] = prx_since_tick;
    end

    if (prx_trace && (u_dut.proxy_bus.scale !== scale_t'(prx_model.out.scale) ||
                      u_dut.cfg_bus.commit === 1'b1 || inputs.us_tick)) begin
      $display("PRX %0d r %0d running %0b tick %0b commit %b scale %0d model %0d count %0d stale %0b",
               n, prx_model.r, prx_model.running, inputs.us_tick, u_dut.cfg_bus.commit,
               u_dut.proxy_bus.scale, prx_model.out.scale, prx_model.cal_count, inputs.stale);
    end
    if (prx_monitor_on) prx_check_cycle(n);
    if (prx_model.out.rail_valid) begin
      prx_pwr.take_estimate(prx_model.out.rail_est);
      ->prx_round_done;
    end
    if (inputs.us_tick && !prx_model.running && inputs.stale && inputs.vcode_out > inputs.vcode_ack) begin
      prx_raised_rounds++;
    end
    prx_model.clock(n, inputs);

    // Limiter, once per microsecond
    for (int r = 0; r < NUM_RAILS; r++) begin
      v_code[r] = int'(rail_v[r]);
      i_code[r] = int'(rail_i[r]);
    end
    prx_pwr.highest_held = pwr_highest_held();
    prx_pwr.climbing     = (u_dut.climb_bus.running === 1'b1);
    prx_pwr.price_valid  = (u_dut.climb_bus.price_valid === 1'b1);
    prx_pwr.price_asks   = int'(u_dut.climb_bus.asks);
    prx_pwr.price_ask_max = int'(u_dut.climb_bus.ask_max);
    prx_pwr.price_room   = int'($signed(u_dut.climb_bus.room));
    prx_pwr.clock(inputs.us_tick, inputs.epoch_tick, rail_valid, v_code, i_code, oc_alert);
    if (inputs.pwr_valid) begin
      prx_pwr.highest_grant = prx_highest_grant();
      prx_pwr.power_valid_proxy();
      prx_compare_wait = PWR_COMPARE_DELAY;
    end else if (prx_compare_wait > 0) begin
      prx_compare_wait--;
      if (prx_compare_wait == 0) begin
        if (prx_limit_on) prx_check_limiter();
        prx_true_window_w += (u_plant.total_power_w - prx_true_window_w) *
                             real'(prx_pwr.cfg.alpha[WIN_FAST]) / 65536.0;
        prx_true_window_trace.push_back(prx_true_window_w);
        prx_plant_power_trace.push_back(u_plant.total_power_w);
        ->prx_us_done;
      end
    end
  end
end

// ============================================================================
// Setup
// ============================================================================
// Weight of count k in the plant's own units: each event of count k switches
// act_cap_nf[k], so the weight that gives watts is that capacitance over the
// voltage and power scales of the proxy arithmetic
function automatic int prx_fit_weight(input int k, input int dyn_shift, input real trim);
  real cap_nf;
  real weight;
  cap_nf = u_plant.g_cluster[0].u_cluster.act_cap_nf[k];
  weight = cap_nf * real'(64'd1 << dyn_shift) * 65536.0 * 256.0 *
           lyr_plant_pkg::SAMPLE_V_LSB * lyr_plant_pkg::SAMPLE_V_LSB /
           (1000.0 * lyr_plant_pkg::POWER_UNIT_W) * trim;
  return (weight > 65535.0) ? 65535 : int'(weight + 0.5);
endfunction

// Leakage of the scenario's cluster 0 at a table point, in power units
function automatic int prx_fit_leak(input int i, input int j, input proxy_config cfg);
  real volts;
  real celsius;
  real watts;
  volts   = real'(cfg.leak_v_base + (i << cfg.leak_v_shift)) * lyr_plant_pkg::SAMPLE_V_LSB;
  celsius = (real'(cfg.leak_t_base + (j << cfg.leak_t_shift)) - PRX_TEMP_CODE_AT_0C) /
            PRX_TEMP_CODE_PER_C;
  watts   = u_plant.leak_w[0] * volts * $exp(u_plant.leak_kv[0] * (volts - 0.7)) *
            $exp(u_plant.leak_kt[0] * (celsius - 60.0));
  watts   = watts / lyr_plant_pkg::POWER_UNIT_W + 0.5;
  return (watts > 65535.0) ? 65535 : int'(watts);
endfunction

// Table writes reach the model in the cycle they take effect
task automatic prx_write_weight(input int k, input int value);
  apb_write_ok(word(ADDR_ACT_WEIGHT0, k), 32'(value));
  prx_model.table_write(0, k, value, current_cycle());
endtask

task automatic prx_write_leak(input int entry, input int value);
  apb_write_ok(word(ADDR_LEAK0, entry), 32'(value));
  prx_model.table_write(1, entry, value, current_cycle());
endtask

task automatic prx_program_tables(input real trim);
  for (int k = 0; k < NUM_ACT; k++) prx_write_weight(k, prx_fit_weight(k, prx_cfg.dyn_shift, trim));
  for (int i = 0; i < LEAK_V_POINTS; i++) begin
    for (int j = 0; j < LEAK_T_POINTS; j++) prx_write_leak(8 * i + j, prx_fit_leak(i, j, prx_cfg));
  end
endtask

function automatic void prx_default_config();
  prx_cfg              = new();
  prx_cfg.vmap_slope   = int'(lyr_plant_pkg::VCODE_STEP_V / lyr_plant_pkg::SAMPLE_V_LSB * 256.0);
  prx_cfg.vmap_offset  = int'(lyr_plant_pkg::VCODE_BASE_V / lyr_plant_pkg::SAMPLE_V_LSB);
  prx_cfg.cal_us       = PRX_CAL_US;
  prx_cfg.cal_step     = PRX_CAL_STEP;
  prx_cfg.cal_dead     = PRX_CAL_DEAD;
  prx_cfg.base_power   = int'(u_plant.compute_base_w / lyr_plant_pkg::POWER_UNIT_W);
  prx_cfg.leak_v_base  = PRX_LEAK_V_BASE;
  prx_cfg.leak_v_shift = PRX_LEAK_V_SHIFT;
  prx_cfg.leak_t_base  = PRX_LEAK_T_BASE;
  prx_cfg.leak_t_shift = PRX_LEAK_T_SHIFT;
  prx_cfg.dyn_shift    = PRX_DYN_SHIFT;
endfunction

task automatic prx_write_config(input proxy_config cfg);
  apb_write_ok(ADDR_PROXY_VMAP, cfg.vmap_word());
  apb_write_ok(ADDR_PROXY_CAL, cfg.cal_word());
  apb_write_ok(ADDR_PROXY_SCALE_RANGE, cfg.range_word());
  apb_write_ok(ADDR_PROXY_BASE, cfg.base_word());
  apb_write_ok(ADDR_PROXY_LEAK, cfg.leak_word());
  apb_write_ok(ADDR_PROXY_DYN, cfg.dyn_word());
endtask

// Proxy and limiter settings land in one commit
task automatic prx_commit(input proxy_config cfg, input power_config limits);
  prx_write_config(cfg);
  pwr_write_limits(limits);
  prx_model.stage(cfg);
  prx_pwr.stage(limits);
  pwr_model.stage(limits);
  commit_and_wait();
  prx_cfg = cfg.copy();
  pwr_cfg = limits.copy();
endtask

task automatic prx_enable();
  logic [31:0] status;
  longint      start;
  apb_write_ok(ADDR_CTRL, 32'h1 << CTRL_EN);
  prx_pwr.set_enabled(1'b1);
  pwr_model.set_enabled(1'b1);
  start = cycle_count;
  do begin
    wait_cycles(256);
    apb_read_ok(ADDR_STATUS, status);
  end while (!status[STATUS_RUNNING] && cycle_count - start < 400 * CYCLES_PER_US);
  if (!status[STATUS_RUNNING]) error($sformatf("not running after enable, STATUS 0x%08h", status));
  pwr_running = status[STATUS_RUNNING];
endtask

task automatic prx_disable();
  apb_write_ok(ADDR_CTRL, 32'h0);
  prx_pwr.set_enabled(1'b0);
  pwr_model.set_enabled(1'b0);
  pwr_running = 1'b0;
endtask

// Scenario, tables and settings written while disabled, then the enable
task automatic prx_setup(input string scenario, input real trim = PRX_WEIGHT_TRIM,
                         input int fixed_code = PWR_FIXED_CODE);
  prx_monitor_on = 1'b1;
  load_scenario(scenario);
  set_max_cycles(longint'(u_plant.scenario_real("run_us", 4000.0)) * CYCLES_PER_US);
  ->prx_act_apply;
  pwr_align_samples();

  program_vf_tables(default_vf_table(), default_vf_table());
  pwr_arb_config(default_vf_table(), fixed_code);
  set_safe(FCODE_W'(PWR_SAFE_FCODE), VCODE_W'(PWR_SAFE_VCODE), VCODE_W'(PWR_SAFE_VCODE));
  apb_write_ok(ADDR_MODE, PWR_MODE_DROOP_BITS | 32'(MODE_FIXED));
  apb_write_ok(ADDR_TIMEBASE, (32'(PWR_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_FIXED0, {4{8'(fixed_code)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(fixed_code)}});
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL),
                               8'(PWR_LL_GUARD_U), 8'(PWR_LL_GUARD_C)});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));

  prx_default_config();
  prx_program_tables(trim);
  pwr_config_from_scenario();
  prx_commit(prx_cfg, pwr_cfg);

  prx_enable();
  prx_limit_on = 1'b1;
  u_plant.u_invariants.arm();
  u_plant.start_phases();
endtask

// ============================================================================
// Measurements
// ============================================================================
task automatic prx_wait_rounds(input int count);
  repeat (count) @(prx_round_done);
endtask

// Mean of |R − M| / M over the fresh rounds recorded since a mark
function automatic real prx_error_pct(input int from_round);
  real sum;
  int  count;
  sum   = 0.0;
  count = 0;
  for (int k = from_round; k < prx_model.rail_history.size(); k++) begin
    if (prx_model.measured_history[k] > 0) begin
      sum += 100.0 * prx_abs(real'(prx_model.rail_history[k] - prx_model.measured_history[k])) /
             real'(prx_model.measured_history[k]);
      count++;
    end
  end
  return (count > 0) ? sum / real'(count) : 100.0;
endfunction

// Rounds until the scale enters a band around its final mean and stays
function automatic int prx_settle_rounds(input int scales[$], input int tail);
  real final_mean;
  int  last_out;
  final_mean = 0.0;
  for (int k = scales.size() - tail; k < scales.size(); k++) final_mean += real'(scales[k]);
  final_mean = final_mean / real'(tail);
  last_out   = -1;
  foreach (scales[k]) begin
    if (prx_abs(real'(scales[k]) - final_mean) > PRX_SETTLE_BAND * final_mean) last_out = k;
  end
  return last_out + 1;
endfunction

task automatic prx_finish_checks(input int min_rounds);
  if (prx_round_checks < min_rounds) begin
    error($sformatf("only %0d proxy rounds compared", prx_round_checks));
  end
  note($sformatf("proxy checks: %0d cycles, %0d rounds, %0d limiter, %0d mismatches",
                 prx_cycle_checks, prx_round_checks, prx_limit_checks, prx_mismatches));
  note($sformatf("proxy model: %0d rounds, %0d batches, steps %0d up %0d down, %0d overruns, %0d bound events, %0d stale rounds",
                 prx_model.rounds, prx_model.batches_taken, prx_model.steps_up,
                 prx_model.steps_down, prx_model.overruns, prx_model.bound_events,
                 prx_model.stale_rounds));
endtask

task automatic prx_read_scale(output int scale, output logic [31:0] status);
  logic [31:0] value;
  apb_read_ok(ADDR_PROXY_SCALE, value);
  scale = int'(value[15:0]);
  apb_read_ok(ADDR_PROXY_STATUS, status);
endtask

// Registers against the links they show
task automatic prx_check_registers(input string where);
  logic [31:0] value;
  apb_read_ok(ADDR_PROXY_RAIL, value);
  if (value[17:0] !== u_dut.proxy_bus.rail_est) begin
    error($sformatf("%s: PROXY_RAIL 0x%05h, link 0x%05h", where, value, u_dut.proxy_bus.rail_est));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    apb_read_ok(word(ADDR_PROXY_CLUSTER0, c), value);
    if (value !== {14'h0, u_dut.proxy_bus.cluster_pwr[c]}) begin
      error($sformatf("%s: PROXY_CLUSTER%0d 0x%08h, link 0x%05h", where, c, value,
                      u_dut.proxy_bus.cluster_pwr[c]));
    end
  end
  apb_read_ok(ADDR_PROXY_STATUS, value);
  if (value !== {29'h0, u_dut.proxy_bus.scale_at_max, u_dut.proxy_bus.scale_at_min,
                 u_dut.proxy_bus.cal_frozen}) begin
    error($sformatf("%s: PROXY_STATUS 0x%08h", where, value));
  end
endtask

// ============================================================================
// Accuracy and calibration
// ============================================================================
// Weights 20 % low, so that the scale must climb to about 1.25. The settling
// time counts from the first fresh round with the tables in place.
task automatic prx_accuracy_run(input string scenario, input int run_rounds, input string prefix);
  int  scales [$];
  int  start;
  int  settle;
  real error_pct;

  prx_setup(scenario);
  start = prx_model.rail_history.size();
  repeat (run_rounds) begin
    @(prx_round_done);
    scales.push_back(int'(u_dut.proxy_bus.scale));
  end
  settle    = prx_settle_rounds(scales, run_rounds / 4);
  error_pct = prx_error_pct(start + settle);
  note($sformatf("%s: scale 0x%04h after %0d rounds", prefix, scales[scales.size()-1], run_rounds));
  $display("METRIC %s_settle_us %0d us target none", prefix, settle);
  $display("METRIC %s_error_pct %0.2f pct target none", prefix, error_pct);
  if (settle > 3 * run_rounds / 4) begin
    error($sformatf("%s: scale still moving after %0d rounds", prefix, settle));
  end
  if (prx_model.steps_up == 0) error("calibration never raised the scale");
  prx_check_registers(prefix);
endtask

task automatic test_proxy_accuracy_steady();
  prx_accuracy_run("dv/tests/cases/prx_steady.scn", 500, "proxy_steady");
  prx_finish_checks(500);
endtask

task automatic test_proxy_accuracy_step();
  prx_accuracy_run("dv/tests/cases/prx_step.scn", 800, "proxy_step");
  prx_finish_checks(800);
endtask

// ============================================================================
// Enables
// ============================================================================
// The proxy's bound checker counts flop-cycles with enables low while its
// measure flag is set and prints the figure itself
task automatic test_proxy_enable_fraction();
  prx_setup("dv/tests/cases/prx_steady.scn");
  prx_wait_rounds(100);
  u_dut.u_proxy.u_sva.measure_en = 1'b1;
  prx_wait_rounds(250);
  u_dut.u_proxy.u_sva.measure_en = 1'b0;
  if (u_dut.u_proxy.u_sva.flop_cycles == 0) begin
    error("proxy checker measured no flop-cycles");
  end else begin
    note($sformatf("proxy enables low for %0.2f%% of flop-cycles",
                   100.0 * real'(u_dut.u_proxy.u_sva.flop_cycles_low) /
                   real'(u_dut.u_proxy.u_sva.flop_cycles)));
  end
  prx_finish_checks(350);
endtask

// ============================================================================
// Stale telemetry with an unanswered raise
// ============================================================================
// The compute sensor goes quiet and a higher fixed point is committed, so
// the compute rail is raised while the limiter runs on the proxy. The
// regulator holds its answer, late or for good. The mark is the trace
// position of the commit.
task automatic prx_stale_raise_start(input int extra_delay, input bit lost, output int mark);
  int waited;

  u_plant.u_sense_compute.muted = 1'b1;
  waited = 0;
  while (!prx_pwr.stale[RAIL_COMPUTE] && waited < 20) begin
    @(prx_us_done);
    waited++;
  end
  if (!prx_pwr.stale[RAIL_COMPUTE]) error("compute rail not stale after its sensor went quiet");

  if (lost) u_plant.u_reg_compute.no_ack = 1'b1;
  else u_plant.u_reg_compute.extra_delay_next = extra_delay;
  apb_write_ok(ADDR_FIXED0, {4{8'(PRX_RAISED_CODE)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(PRX_RAISED_CODE)}});
  prx_pwr.stage(pwr_cfg);
  pwr_model.stage(pwr_cfg);
  prx_model.stage(prx_cfg);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  do @(posedge clk); while (prx_pwr.commit_waiting);
  mark = prx_true_window_trace.size();
  pwr_arb_config(default_vf_table(), PRX_RAISED_CODE);
  prx_wait_rounds(2);
endtask

// ----------------------------------------------------------------------------
// True fast window against the cap
// ----------------------------------------------------------------------------
// Largest excess over the cap in percent, microseconds [from, to) of the trace
function automatic real prx_true_worst(input int from, input int to);
  real cap_w;
  real pct;
  real worst_pct;
  cap_w     = pwr_watts(pwr_cfg.limit[WIN_FAST]);
  worst_pct = -100.0;
  for (int n = from; n < to; n++) begin
    pct = 100.0 * (prx_true_window_trace[n] - cap_w) / cap_w;
    if (pct > worst_pct) worst_pct = pct;
  end
  return worst_pct;
endfunction

// Microseconds from a step at `from` until the window is at or under the cap
// again (0 if it never went over, -1 if it never came back)
function automatic int prx_true_recovery(input int from, input int to, output bit power_over);
  real cap_w;
  int  first_over;
  cap_w      = pwr_watts(pwr_cfg.limit[WIN_FAST]);
  power_over = 1'b0;
  first_over = -1;
  for (int n = from; n < to; n++) begin
    if (prx_plant_power_trace[n] > cap_w) power_over = 1'b1;
    if (first_over < 0 && prx_true_window_trace[n] > cap_w) first_over = n;
    if (first_over >= 0 && prx_true_window_trace[n] <= cap_w) return n + 1 - from;
  end
  return (first_over < 0) ? 0 : -1;
endfunction

// A step in power must be back under the cap within two fast windows. The
// cap band widened by the proxy's error holds before the step and from the
// recovery on.
task automatic prx_judge_step(input string prefix, input int start, input int step,
                              input int stop, input real error_pct);
  int  recovery_us;
  bit  power_over;
  real peak_pct;
  real steady_pct;
  real settled_pct;
  real allowed_pct;
  real recovery_windows;

  allowed_pct = PWR_STEADY_LIMIT + error_pct;
  peak_pct    = prx_true_worst(step, stop);
  recovery_us = prx_true_recovery(step, stop, power_over);
  if (!power_over) error($sformatf("%s: plant power never passed the cap after the step", prefix));
  if (recovery_us < 0) begin
    error($sformatf("%s: true fast window still over the cap %0d us after the step", prefix,
                    stop - step));
    recovery_us = stop - step;
  end
  steady_pct  = prx_true_worst(start, step);
  settled_pct = prx_true_worst(step + recovery_us, stop);
  if (settled_pct > steady_pct) steady_pct = settled_pct;
  recovery_windows = real'(recovery_us) / real'(PWR_FAST_TAU_US);

  $display("METRIC %s_peak_over_cap_pct %0.2f pct target none", prefix,
           (peak_pct < 0.0) ? 0.0 : peak_pct);
  $display("METRIC %s_recovery_windows %0.2f windows target %0.0f", prefix, recovery_windows,
           PWR_RECOVERY_LIMIT);
  $display("METRIC %s_max_over_cap_pct %0.2f pct target %0.2f", prefix,
           (steady_pct < 0.0) ? 0.0 : steady_pct, allowed_pct);
  if (recovery_windows > PWR_RECOVERY_LIMIT) begin
    error($sformatf("%s: true fast window back under the cap after %0d us", prefix,
                    recovery_us));
  end
  if (steady_pct > allowed_pct) begin
    error($sformatf("%s: true fast window %0.2f%% over the cap outside the step, %0.2f%% allowed",
                    prefix, steady_pct, allowed_pct));
  end
endtask

// Any cluster clock above its earlier frequency
function automatic bit prx_clocks_raised(input real start_ghz [NUM_CLUSTERS]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (u_plant.f_ghz[c] > start_ghz[c] + 1.0e-6) return 1'b1;
  end
  return 1'b0;
endfunction

// R12: while stale, a raise that is commanded but not yet answered counts at
// its commanded code. The estimate is compared bit for bit every round, and
// the rounds with the outstanding code above the acknowledged one are counted.
// The late answer lets the clusters rise past the cap. That is the step in
// power, timed from the plant's clocks because the acknowledge lags them.
task automatic test_proxy_r12_outstanding_raise();
  int          raised_before;
  int          frozen_scale;
  int          scale_now;
  int          mark;
  int          start;
  int          commit;
  int          step;
  int          waited;
  real         error_pct;
  real         start_ghz [NUM_CLUSTERS];
  logic [31:0] status;

  prx_setup("dv/tests/cases/prx_stale.scn", PRX_WEIGHT_TRIM, PRX_START_CODE);
  prx_wait_rounds(200);
  mark = prx_model.rail_history.size();
  prx_wait_rounds(60);
  error_pct     = prx_error_pct(mark);
  raised_before = prx_raised_rounds;

  // Raise with a late answer
  start = prx_true_window_trace.size();
  foreach (start_ghz[c]) start_ghz[c] = u_plant.f_ghz[c];
  prx_stale_raise_start(PRX_LATE_ACK_CYCLES, 1'b0, commit);
  prx_read_scale(frozen_scale, status);
  waited = 0;
  while (!prx_clocks_raised(start_ghz) && waited < 2 * PRX_LATE_ACK_CYCLES) begin
    @(posedge clk);
    waited++;
  end
  if (!prx_clocks_raised(start_ghz)) error("cluster clocks not raised after the late acknowledge");
  step = prx_true_window_trace.size();
  note($sformatf("clusters raised %0d us after the commit", step - commit));

  // Step response on the stale proxy
  repeat (8 * PWR_FAST_TAU_US) @(prx_us_done);
  prx_read_scale(scale_now, status);
  note($sformatf("%0d stale rounds with a raise outstanding", prx_raised_rounds - raised_before));
  if (prx_raised_rounds - raised_before < PRX_LATE_ACK_CYCLES / int'(CYCLES_PER_US) / 2) begin
    error("too few stale rounds saw a commanded code above the acknowledged one");
  end
  if (scale_now != frozen_scale || !status[0]) begin
    error($sformatf("scale 0x%04h status 0x%02h while stale, frozen at 0x%04h", scale_now, status,
                    frozen_scale));
  end
  if (!prx_pwr.ceil_active) error("limiter ceiling not active with the raised point over the cap");
  prx_judge_step("proxy_r12", start, step, prx_true_window_trace.size(), error_pct);

  u_plant.u_sense_compute.muted = 1'b0;
  prx_wait_rounds(20);
  prx_finish_checks(400);
endtask

// The acknowledge never comes while the compute rail is stale. Retries and
// the safe point follow the sequencer rules, and calibration stays frozen
// until the telemetry is fresh again. The rail rises at once at the old
// clock, so the commit is the step in power.
task automatic test_proxy_stale_ack_timeout();
  logic [31:0] status;
  logic [31:0] irq_status;
  logic [31:0] retries;
  int          scale_stale;
  int          scale_now;
  int          steps_before;
  int          waited;
  real         error_pct;
  int          mark;
  int          start;
  int          commit;

  prx_setup("dv/tests/cases/prx_stale.scn", PRX_WEIGHT_TRIM, PRX_START_CODE);
  prx_wait_rounds(200);
  mark = prx_model.rail_history.size();
  prx_wait_rounds(60);
  error_pct = prx_error_pct(mark);
  $display("METRIC proxy_capped_error_pct %0.2f pct target none", error_pct);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  // Stale, then a raise that is never answered
  start = prx_true_window_trace.size();
  prx_stale_raise_start(0, 1'b1, commit);
  prx_read_scale(scale_stale, status);
  if (!status[0]) error($sformatf("PROXY_STATUS 0x%08h not frozen while stale", status));
  steps_before = prx_model.steps_up + prx_model.steps_down;
  waited       = 0;
  do begin
    repeat (10) @(prx_us_done);
    waited += 10;
    pwr_read_status(status);
    prx_read_scale(scale_now, irq_status);
    if (scale_now != scale_stale || !irq_status[0]) begin
      error($sformatf("scale 0x%04h status 0x%02h while stale, frozen at 0x%04h", scale_now,
                      irq_status, scale_stale));
    end
  end while (!status[STATUS_SAFE] && waited < 400);

  // Retries, then the safe point
  apb_read_ok(ADDR_REG_RETRY, retries);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  note($sformatf("safe point after %0d us stale, %0d retries, %0d raised rounds", waited,
                 retries[15:0], prx_raised_rounds));
  if (!status[STATUS_SAFE]) error("no safe point after the retries were exhausted");
  if (retries[15:0] != 16'(seq_cfg.retries)) begin
    error($sformatf("REG_RETRY compute %0d, expected %0d", retries[15:0], seq_cfg.retries));
  end
  if (!irq_status[IRQ_BIT_REG_RETRY] || !irq_status[IRQ_BIT_SAFE] || irq_status[IRQ_BIT_REG_FAULT])
  begin
    error($sformatf("IRQ_STATUS 0x%04h after an abandoned raise", irq_status));
  end
  if (prx_raised_rounds == 0) error("no stale round saw the commanded code above the acknowledged");

  prx_judge_step("proxy_stale", start, commit, prx_true_window_trace.size(), error_pct);
  if (prx_model.steps_up + prx_model.steps_down != steps_before) begin
    error("calibration stepped while the compute rail was stale");
  end

  // Fresh again: calibration resumes, the fault clears the safe point
  u_plant.u_reg_compute.no_ack  = 1'b0;
  u_plant.u_sense_compute.muted = 1'b0;
  prx_wait_rounds(20);
  prx_read_scale(scale_now, status);
  if (status[0]) error($sformatf("PROXY_STATUS 0x%08h frozen with fresh telemetry", status));
  apb_write_ok(ADDR_FAULT_CLEAR, 32'h1 << FAULT_CLEAR_BIT);
  prx_wait_rounds(150);
  pwr_read_status(status);
  if (status[STATUS_SAFE]) error("safe point held after FAULT_CLEAR");
  if (prx_model.steps_up + prx_model.steps_down == steps_before) begin
    error("calibration did not resume with fresh telemetry");
  end
  prx_finish_checks(600);
endtask

// ============================================================================
// Capture: overrun, late and missing batches
// ============================================================================
// Delay that puts a cluster's batch in a given cycle of the proxy's round
function automatic int prx_delay_for(input int c, input int round_cycle);
  return (prx_act_delay[c] + round_cycle - prx_act_position[c] + 2 * CYCLES_PER_US) %
         CYCLES_PER_US;
endfunction

task automatic test_proxy_overrun();
  logic [31:0] value;
  logic [31:0] irq_status;
  int          counted;

  prx_setup("dv/tests/cases/prx_steady.scn");
  prx_wait_rounds(100);

  // Batch in the take cycle of cluster 2, an extra one in the take cycle of
  // cluster 5 while the first is pending, extra batches close behind for
  // clusters 0, 1 and 6 (three overruns in one cycle), and an extra batch of
  // cluster 7 in the tick cycle. The extra batch of cluster 5 is no overrun,
  // but it is still pending when the next regular batch comes, which is.
  prx_act_delay[2] = prx_delay_for(2, 4 + 16 * 2);
  prx_act_delay[7] = prx_delay_for(7, CYCLES_PER_US - 3);
  prx_act_gap[7]   = 3;
  prx_act_extra[7] = 4;
  prx_act_delay[5] = prx_delay_for(5, 4 + 16 * 5 - 9);
  prx_act_gap[5]   = 9;
  prx_act_extra[5] = 5;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (c inside {0, 1, 6}) begin
      prx_act_delay[c] = prx_delay_for(c, 250);
      prx_act_gap[c]   = 7;
      prx_act_extra[c] = 4;
    end
  end
  ->prx_act_apply;
  prx_wait_rounds(20);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    note($sformatf("cluster %0d batch at cycle %0d of the round", c, prx_act_position[c]));
  end

  apb_read_ok(ADDR_OVERRUN, value);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  note($sformatf("OVERRUN %0d, model %0d", value[15:0], prx_model.overruns));
  if (int'(value[15:0]) != prx_model.overruns || prx_model.overruns != 21) begin
    error($sformatf("OVERRUN %0d, model %0d, 21 expected", value[15:0], prx_model.overruns));
  end
  if (!irq_status[IRQ_BIT_ACT_OVERRUN]) error("IRQ_STATUS.ACT_OVERRUN not set by overruns");
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_ACT_OVERRUN);
  apb_read_ok(ADDR_IRQ_STATUS, value);
  if (value[IRQ_BIT_ACT_OVERRUN]) error("IRQ_STATUS.ACT_OVERRUN not cleared");

  // A batch in the take cycle of its own cluster is no overrun
  counted = prx_model.overruns;
  prx_act_extra[5] = 0;
  prx_act_delay[5] = prx_delay_for(5, 4 + 16 * 5);
  prx_act_extra[0] = 0;
  prx_act_extra[1] = 0;
  prx_act_extra[6] = 0;
  prx_act_extra[7] = 0;
  ->prx_act_apply;
  prx_wait_rounds(50);
  if (prx_model.overruns != counted) error("overrun counted for a batch in its take cycle");
  prx_finish_checks(160);
endtask

task automatic test_proxy_dropout();
  int batches;

  prx_setup("dv/tests/cases/prx_steady.scn");
  prx_wait_rounds(200);

  // Clusters 3 and 4 go quiet and keep their last dynamic term, cluster 6
  // comes late enough to miss every take and lands in the next round
  prx_act_mute[3]  = 1'b1;
  prx_act_mute[4]  = 1'b1;
  prx_act_delay[6] = prx_delay_for(6, 4 + 16 * 6 + 1);
  ->prx_act_apply;
  batches = prx_model.batches_taken;
  prx_wait_rounds(100);
  note($sformatf("%0d batches taken in 100 rounds with two clusters quiet", prx_model.batches_taken -
                 batches));
  if (prx_model.batches_taken - batches > 6 * 100 + 1) error("muted clusters still took batches");

  // Workload change while quiet: only the active clusters follow
  u_plant.set_workload(3, "compute", 5.0, 1024.0, 1.0e6, 1.0, 3.0, 0.01);
  prx_wait_rounds(100);
  prx_act_mute[3] = 1'b0;
  prx_act_mute[4] = 1'b0;
  ->prx_act_apply;
  prx_wait_rounds(100);
  prx_finish_checks(500);
endtask

// ============================================================================
// Scale bounds
// ============================================================================
task automatic prx_expect_bounds(input bit at_min, input bit at_max, input string where);
  logic [31:0] status;
  int          scale;
  prx_read_scale(scale, status);
  if (status[1] != at_min || status[2] != at_max) begin
    error($sformatf("%s: PROXY_STATUS 0x%02h with scale 0x%04h", where, status, scale));
  end
endtask

task automatic test_proxy_scale_bounds();
  proxy_config bounded;
  int          events;

  prx_setup("dv/tests/cases/prx_steady.scn");

  // The scale climbs toward 1.25 into a maximum of 1.1
  bounded           = prx_cfg.copy();
  bounded.scale_min = 'h3800;
  bounded.scale_max = 'h4666;
  prx_commit(bounded, pwr_cfg);
  prx_wait_rounds(150);
  prx_expect_bounds(1'b0, 1'b1, "at SCALE_MAX");
  if (prx_model.bound_events == 0) error("no bound event at SCALE_MAX");

  // Bounds committed below the scale: the clamp of the next round
  events            = prx_model.bound_events;
  bounded           = bounded.copy();
  bounded.scale_min = 'h3000;
  bounded.scale_max = 'h3400;
  prx_commit(bounded, pwr_cfg);
  prx_wait_rounds(3);
  if (int'(u_dut.proxy_bus.scale) != 'h3400) begin
    error($sformatf("scale 0x%04h after a lower SCALE_MAX", u_dut.proxy_bus.scale));
  end
  prx_expect_bounds(1'b0, 1'b1, "clamped to a lower SCALE_MAX");

  // Weights far too high drive the scale down to SCALE_MIN
  prx_disable();
  for (int k = 0; k < NUM_ACT; k++) prx_write_weight(k, prx_fit_weight(k, prx_cfg.dyn_shift, 1.6));
  prx_enable();
  prx_wait_rounds(120);
  prx_expect_bounds(1'b1, 1'b0, "at SCALE_MIN");

  // Empty range: SCALE_MAX wins, both flags as the scale meets them
  bounded           = bounded.copy();
  bounded.scale_min = 'h5000;
  bounded.scale_max = 'h2000;
  prx_commit(bounded, pwr_cfg);
  prx_wait_rounds(10);
  if (int'(u_dut.proxy_bus.scale) != 'h2000) begin
    error($sformatf("scale 0x%04h with an empty range, SCALE_MAX 0x2000", u_dut.proxy_bus.scale));
  end
  if (prx_model.bound_events <= events) error("no bound event after the lower bounds");
  prx_finish_checks(300);
endtask

// ============================================================================
// Tables refused while enabled
// ============================================================================
task automatic test_proxy_table_refused();
  logic [31:0] old_value;
  logic [31:0] new_value;
  bit          slverr;

  prx_setup("dv/tests/cases/prx_steady.scn");
  prx_wait_rounds(50);
  for (int n = 0; n < 8; n++) begin
    apb_read_ok(word(ADDR_ACT_WEIGHT0, 2 * n), old_value);
    apb_write(word(ADDR_ACT_WEIGHT0, 2 * n), old_value ^ 32'h5A5A, 4'hF, slverr);
    apb_read_ok(word(ADDR_ACT_WEIGHT0, 2 * n), new_value);
    if (!slverr || new_value != old_value) begin
      error($sformatf("ACT_WEIGHT%0d write while enabled: pslverr %0b, 0x%04h to 0x%04h", 2 * n,
                      slverr, old_value, new_value));
    end
    apb_read_ok(word(ADDR_LEAK0, 9 * n), old_value);
    apb_write(word(ADDR_LEAK0, 9 * n), old_value + 32'h100, 4'hF, slverr);
    apb_read_ok(word(ADDR_LEAK0, 9 * n), new_value);
    if (!slverr || new_value != old_value) begin
      error($sformatf("LEAK%0d write while enabled: pslverr %0b, 0x%04h to 0x%04h", 9 * n,
                      slverr, old_value, new_value));
    end
  end
  prx_wait_rounds(50);

  // Accepted once disabled, taken by the next round that reads it
  prx_disable();
  wait_cycles(4);
  prx_write_weight(7, 'h1234);
  prx_write_leak(27, 'h0200);
  prx_wait_rounds(20);
  prx_finish_checks(100);
endtask

// ============================================================================
// Random
// ============================================================================
// Random settings, workloads, activity faults, stale spells and commits,
// with resets under traffic and a register read in the first cycle after
function automatic proxy_config prx_random_config();
  proxy_config cfg;
  cfg              = prx_cfg.copy();
  cfg.cal_us       = $urandom_range(6);
  cfg.cal_step     = 1 + $urandom_range(120);
  cfg.cal_dead     = $urandom_range(20);
  cfg.dyn_shift    = 14 + $urandom_range(4);
  cfg.scale_min    = 'h2000 + $urandom_range('h1000);
  cfg.scale_max    = 'h4800 + $urandom_range('h2000);
  cfg.base_power   = $urandom_range(400);
  cfg.leak_v_base  = 1000 + $urandom_range(400);
  cfg.leak_v_shift = 7 + $urandom_range(2);
  cfg.leak_t_base  = 280 + $urandom_range(80);
  cfg.leak_t_shift = 4 + $urandom_range(2);
  cfg.vmap_slope   = 1900 + $urandom_range(300);
  cfg.vmap_offset  = 700 + $urandom_range(200);
  return cfg;
endfunction

task automatic prx_random_activity();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    prx_act_mute[c]  = ($urandom_range(7) == 0);
    prx_act_delay[c] = $urandom_range(CYCLES_PER_US - 1);
    prx_act_gap[c]   = 1 + $urandom_range(60);
    prx_act_extra[c] = ($urandom_range(3) == 0) ? $urandom_range(5) : 0;
    if ($urandom_range(1) == 0) begin
      u_plant.set_workload(c, "compute", 5.0 + real'($urandom_range(90)) / 10.0, 1024.0, 1.0e6,
                           0.5 + real'($urandom_range(10)) / 10.0, 3.0, 0.01);
    end
  end
  ->prx_act_apply;
endtask

// Reset in the middle of a round, with the first access right after it
task automatic prx_reset_under_traffic();
  logic [31:0] value;
  do @(posedge clk); while (prx_model.r < 20 + $urandom_range(150));
  prx_monitor_on = 1'b0;
  prx_limit_on   = 1'b0;
  reset_dut($urandom_range(2, RESET_CYCLES));
  u_plant.u_invariants.forget_outstanding();
  apb_read_ok(ADDR_PROXY_SCALE, value);
  if (value != 32'(SCALE_ONE)) error($sformatf("PROXY_SCALE 0x%08h in the first access", value));
  prx_monitor_on = 1'b1;
  apb_read_ok(ADDR_PROXY_STATUS, value);
  if (value != 32'h1) error($sformatf("PROXY_STATUS 0x%08h after reset", value));
  apb_read_ok(ADDR_OVERRUN, value);
  if (value != 32'h0) error($sformatf("OVERRUN 0x%08h after reset", value));
endtask

task automatic test_proxy_random(input int seed);
  proxy_config cfg;

  void'($urandom(seed));
  prx_setup("dv/tests/cases/prx_steady.scn", 0.7 + real'($urandom_range(60)) / 100.0);
  for (int round = 0; round < 4; round++) begin
    prx_random_activity();
    cfg = prx_random_config();
    prx_commit(cfg, pwr_cfg);
    prx_wait_rounds(30 + $urandom_range(60));
    if ($urandom_range(1) == 0) begin
      u_plant.u_sense_compute.start_dropout(5 + $urandom_range(30));
    end
    prx_wait_rounds(30 + $urandom_range(60));
    if ($urandom_range(2) == 0) begin
      prx_reset_under_traffic();
      prx_setup("dv/tests/cases/prx_steady.scn", 0.7 + real'($urandom_range(60)) / 100.0);
    end
  end
  prx_finish_checks(250);
endtask

// ============================================================================
// Rail estimates on request
// ============================================================================
// The rules of the request, the passes and the answer are followed here from
// the specification, and each answer is formed from the model's dynamic
// terms, temperatures, scale and tables after the round that serves it.
localparam int PRX_EST_LATENCY = 372;
localparam int PRX_EST_LAST    = 209;
localparam int PRX_EST_PASSES  = 369;

bit     prx_est_req;
vcode_t [1:0] prx_est_code;
bit     prx_est_check_on;
bit     prx_est_pending;
int     prx_est_codes  [2];
int     prx_est_used   [2];
longint prx_est_round;
longint prx_est_round_end;
longint prx_est_answer_at;
longint prx_est_form_at;
int     prx_est_expected [2];
int     prx_est_answers;
int     prx_est_served_stale;
logic [PWR_W-1:0] prx_est_last [2];

initial begin
  prx_est_req      = 1'b0;
  prx_est_code     = '0;
  prx_est_check_on = 1'b0;
  prx_est_answers  = 0;
  prx_est_served_stale = 0;
end

function automatic int prx_est_estimate(input int code);
  proxy_config cfg;
  longint      mapped;
  longint      q;
  longint      sum;
  int          v;
  int          v_point;
  int          v_frac;
  int          t_point;
  int          t_frac;
  int          i1;
  int          j1;
  int          la;
  int          lb;
  int          leakage;
  longint      p;
  longint      product;
  cfg    = prx_model.cfg;
  mapped = longint'(cfg.vmap_offset) + ((longint'(code) * longint'(cfg.vmap_slope)) >> 8);
  v      = (mapped > 4095) ? 4095 : int'(mapped);
  q      = ((longint'(v) << 4) * (longint'(v) << 4)) >> 16;
  proxy_model::place(v, cfg.leak_v_base, cfg.leak_v_shift, v_point, v_frac);
  i1  = (v_point < 7) ? v_point + 1 : 7;
  sum = longint'(cfg.base_power);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    proxy_model::place(prx_model.snap_temp[c], cfg.leak_t_base, cfg.leak_t_shift, t_point, t_frac);
    j1      = (t_point < 7) ? t_point + 1 : 7;
    la      = proxy_model::lerp(prx_model.leak[8 * v_point + t_point],
                                prx_model.leak[8 * v_point + j1], t_frac);
    lb      = proxy_model::lerp(prx_model.leak[8 * i1 + t_point], prx_model.leak[8 * i1 + j1],
                                t_frac);
    leakage = proxy_model::lerp(la, lb, v_frac);
    p       = (longint'(prx_model.dyn[c]) * q) >> 16;
    product = ((p + longint'(leakage)) * longint'(prx_model.scale)) >> 14;
    sum    += (product > longint'(PWR_MAX)) ? longint'(PWR_MAX) : product;
  end
  return (sum > longint'(PWR_MAX)) ? int'(PWR_MAX) : int'(sum);
endfunction

function automatic void prx_est_clear();
  prx_est_pending   = 1'b0;
  prx_est_round     = -1;
  prx_est_round_end = -1;
  prx_est_answer_at = -1;
  prx_est_form_at   = -1;
  prx_est_last      = '{default: '0};
endfunction

always @(posedge clk) begin
  longint n;
  bit     tick;
  bit     request;
  bit     answer;
  if (rst_n !== 1'b1) begin
    prx_est_clear();
  end else if (prx_est_check_on) begin
    n       = current_cycle() - 1;
    tick    = (u_dut.tick_bus.us_tick === 1'b1);
    request = (u_dut.proxy_bus.est_req === 1'b1);
    answer  = (u_dut.proxy_bus.est_valid === 1'b1);

    if (tick && n > prx_est_round_end) begin
      prx_est_round     = n;
      prx_est_round_end = n + PRX_EST_LAST;
    end
    if (prx_est_round >= 0 && n == prx_est_round + PRX_EST_LAST && prx_est_pending) begin
      prx_est_used      = prx_est_codes;
      prx_est_answer_at = prx_est_round + PRX_EST_LATENCY;
      prx_est_form_at   = prx_est_round + PRX_EST_LAST + 6;
      prx_est_round_end = prx_est_round + PRX_EST_PASSES;
      prx_est_pending   = 1'b0;
      if (u_dut.telem_bus.stale[RAIL_COMPUTE] === 1'b1) prx_est_served_stale++;
    end
    if (request) begin
      prx_est_pending  = 1'b1;
      prx_est_codes[0] = int'(u_dut.proxy_bus.est_vcode[0]);
      prx_est_codes[1] = int'(u_dut.proxy_bus.est_vcode[1]);
    end

    if (n == prx_est_form_at) begin
      for (int p = 0; p < 2; p++) prx_est_expected[p] = prx_est_estimate(prx_est_used[p]);
    end

    if (answer != (n == prx_est_answer_at)) begin
      prx_mismatch($sformatf("cycle %0d: est_valid %0b, answer expected in cycle %0d", n, answer,
                             prx_est_answer_at));
    end
    if (n == prx_est_answer_at) begin
      for (int p = 0; p < 2; p++) begin
        if (u_dut.proxy_bus.est_rail[p] !== pwr_t'(prx_est_expected[p])) begin
          prx_mismatch($sformatf("cycle %0d: est_rail[%0d] %0d at code %0d, expected %0d", n, p,
                                 u_dut.proxy_bus.est_rail[p], prx_est_used[p],
                                 prx_est_expected[p]));
        end
        prx_est_last[p] = pwr_t'(prx_est_expected[p]);
      end
      prx_est_answers++;
    end else if (u_dut.proxy_bus.est_rail[0] !== prx_est_last[0] ||
                 u_dut.proxy_bus.est_rail[1] !== prx_est_last[1]) begin
      prx_mismatch($sformatf("cycle %0d: est_rail moved to %0d, %0d without an answer", n,
                             u_dut.proxy_bus.est_rail[0], u_dut.proxy_bus.est_rail[1]));
      prx_est_last[0] = u_dut.proxy_bus.est_rail[0];
      prx_est_last[1] = u_dut.proxy_bus.est_rail[1];
    end
  end
end

// One request, high in the cycle that starts at the present edge
task automatic prx_est_pulse(input int code0, input int code1);
  prx_est_req     <= 1'b1;
  prx_est_code[0] <= vcode_t'(code0);
  prx_est_code[1] <= vcode_t'(code1);
  @(posedge clk);
  prx_est_req <= 1'b0;
endtask

// Returns at the edge that starts cycle T + offset of the next round's tick
task automatic prx_est_at(input int offset);
  do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  repeat (offset - 1) @(posedge clk);
endtask

task automatic prx_est_request_at(input int offset, input int code0, input int code1);
  prx_est_at(offset);
  prx_est_pulse(code0, code1);
endtask

task automatic prx_est_settle();
  wait_us(3);
endtask

task automatic test_proxy_rail_estimates();
  proxy_config normal;
  proxy_config wide;
  real         low_pct;
  int          answers;
  int          reset_cycles;
  int          offsets [] = '{1, 2, 100, 207, 208, 209, 210, 250, 369, 370, 399};

  prx_setup("dv/tests/cases/prx_steady.scn");
  force u_dut.proxy_bus.est_req      = prx_est_req;
  force u_dut.proxy_bus.est_vcode = prx_est_code;
  prx_est_check_on = 1'b1;
  prx_wait_rounds(50);

  // One request at each position in the µs
  foreach (offsets[k]) begin
    prx_est_request_at(offsets[k], 120 + k, 200 - k);
    prx_est_settle();
  end

  // A second request while one is pending replaces its codes
  prx_est_request_at(20, 90, 140);
  prx_est_at(150 - 20);
  prx_est_pulse(100, 160);
  prx_est_settle();

  // Requests in T + 208 and T + 209: served by this round and the next
  prx_est_request_at(208, 130, 170);
  prx_est_pulse(131, 171);
  prx_est_settle();

  // Requests in T + 209 with one pending, and during the passes
  prx_est_request_at(100, 60, 250);
  repeat (108) @(posedge clk);
  prx_est_pulse(61, 251);
  repeat (60) @(posedge clk);
  prx_est_pulse(62, 252);
  prx_est_settle();

  // Back to back, one every cycle for a while
  prx_est_at(180);
  for (int k = 0; k < 40; k++) prx_est_pulse(k, 255 - k);
  prx_est_settle();

  // Stale compute telemetry
  u_plant.u_sense_compute.muted = 1'b1;
  do @(posedge clk); while (u_dut.telem_bus.stale[RAIL_COMPUTE] !== 1'b1);
  for (int k = 0; k < 6; k++) begin
    prx_est_request_at($urandom_range(1, 399), $urandom_range(255), $urandom_range(255));
    prx_est_settle();
  end
  u_plant.u_sense_compute.muted = 1'b0;
  prx_wait_rounds(20);

  // The map saturates at 4095
  normal           = prx_cfg.copy();
  wide             = prx_cfg.copy();
  wide.vmap_offset = 3900;
  prx_commit(wide, pwr_cfg);
  prx_est_request_at(50, 0, 255);
  prx_est_settle();
  prx_commit(normal, pwr_cfg);

  // Random positions and gaps
  for (int k = 0; k < 40; k++) begin
    repeat ($urandom_range(1, 900)) @(posedge clk);
    prx_est_pulse($urandom_range(255), $urandom_range(255));
  end
  prx_est_settle();

  // Enables with one request every 20 µs, the shortest pair
  u_dut.u_proxy.u_sva.measure_en = 1'b1;
  for (int k = 0; k < 10; k++) begin
    prx_est_request_at($urandom_range(1, 399), $urandom_range(255), $urandom_range(255));
    wait_us(19);
  end
  u_dut.u_proxy.u_sva.measure_en = 1'b0;
  low_pct = 100.0 * real'(u_dut.u_proxy.u_sva.flop_cycles_low) /
            real'(u_dut.u_proxy.u_sva.flop_cycles);
  $display("METRIC proxy_est_enable_low_pct %0.2f %% target 90", low_pct);
  if (low_pct < 90.0) error("proxy enables low below 90% with rail estimates");

  // Reset with passes running and a request pending, then a request in the
  // first cycle after reset
  answers = prx_est_answers;
  prx_est_request_at(100, 10, 20);
  repeat (120) @(posedge clk);
  prx_est_pulse(11, 21);
  repeat (20) @(posedge clk);
  prx_monitor_on = 1'b0;
  prx_limit_on   = 1'b0;
  reset_cycles = $urandom_range(2, RESET_CYCLES);
  note($sformatf("reset of %0d cycles", reset_cycles));
  reset_dut(reset_cycles);
  prx_est_pulse(33, 44);
  u_plant.u_invariants.forget_outstanding();
  prx_monitor_on = 1'b1;
  prx_est_settle();
  if (prx_est_answers != answers + 1) begin
    error($sformatf("%0d answers around the reset, expected one", prx_est_answers - answers));
  end

  release u_dut.proxy_bus.est_req;
  release u_dut.proxy_bus.est_vcode;
  note($sformatf("rail estimates: %0d answers, %0d served while stale", prx_est_answers,
                 prx_est_served_stale));
  if (prx_est_served_stale == 0) error("no rail estimate served while stale");
  prx_finish_checks(150);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_proxy_test(input string name, output bit found);
  int seed;
  found = 1'b1;
  case (name)
    "proxy_accuracy_steady":       test_proxy_accuracy_steady();
    "proxy_accuracy_step":         test_proxy_accuracy_step();
    "proxy_enable_fraction":       test_proxy_enable_fraction();
    "proxy_r12_outstanding_raise": test_proxy_r12_outstanding_raise();
    "proxy_stale_ack_timeout":     test_proxy_stale_ack_timeout();
    "proxy_overrun":               test_proxy_overrun();
    "proxy_dropout":               test_proxy_dropout();
    "proxy_scale_bounds":          test_proxy_scale_bounds();
    "proxy_table_refused":         test_proxy_table_refused();
    "proxy_rail_estimates":        test_proxy_rail_estimates();
    default: begin
      if ($sscanf(name, "proxy_random_%d", seed) == 1) test_proxy_random(seed);
      else found = 1'b0;
    end
  endcase
endtask
