// ============================================================================
// tests_climb_price.svh : climber tests of λ as the price of a watt
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int unsigned PRICE_TARGET_EPOCHS  = 60;
localparam int unsigned PRICE_STEADY_PAIRS   = 15;
localparam int unsigned PRICE_LAMBDA_PAIRS   = 5;
localparam int unsigned PRICE_OTHER_EPOCHS   = 40;
localparam int unsigned PRICE_CUT_EPOCH      = 40;
localparam int unsigned PRICE_SLOW_EPOCHS    = 120;
localparam real         PRICE_CUT_RATIO      = 0.8;
localparam real         PRICE_RECOVERY_US    = 2.0 * CLB_FAST_TAU_US;
localparam real         PRICE_NO_CURRENT_A   = 409.5;
localparam int unsigned PRICE_LAMBDA_CLAMP   = 100;

// Thermal ceiling of the R19 slow-window case
localparam int unsigned PRICE_THERMAL_CLUSTER = 0;
localparam int unsigned PRICE_THERMAL_HOT     = 600;
localparam int unsigned PRICE_THERMAL_THRESH  = 500;

// Falling knee of R22, in frequency codes. The knee falls one code per pair,
// which moves a pair's mean throughput by under 1 %, far inside the phase
// test's band.
localparam int unsigned PRICE_KNEE_HIGH      = 120;
localparam int unsigned PRICE_KNEE_LOW       = 100;
localparam int unsigned PRICE_KNEE_PAIRS     = 12;
localparam int unsigned PRICE_KNEE_HOLD      = 10;

// ============================================================================
// Monitors
// ============================================================================
// Compute-rail commands, counted from reset
longint price_rail_commands;

always @(posedge clk) begin
  if (rst_n !== 1'b1) begin
    price_rail_commands = 0;
  end else if (reg_cmd_valid[RAIL_COMPUTE] === 1'b1) begin
    price_rail_commands++;
  end
end

// Fast window against its limit. After the limit steps down, the window
// must be back at or under it within two fast time constants, and from then
// on stay within 2 % of it.
bit  price_window_on;
real price_worst_pct;
real price_step_pct;
real price_worst_current_pct;
int  price_recovery_misses;
int  price_grace_us;
bit  price_back_under;
int  price_last_limit;

initial begin
  price_window_on         = 1'b0;
  price_worst_pct         = 0.0;
  price_step_pct          = 0.0;
  price_worst_current_pct = 0.0;
  price_recovery_misses   = 0;
  price_grace_us          = 0;
  price_back_under        = 1'b1;
  price_last_limit        = 0;
end

always @(pwr_us_done) begin
  real pct;
  real current_pct;
  if (price_window_on) begin
    if (price_last_limit != 0 && pwr_model.cfg.limit[WIN_FAST] < price_last_limit) begin
      price_grace_us   = int'(PRICE_RECOVERY_US);
      price_back_under = 1'b0;
    end
    price_last_limit = pwr_model.cfg.limit[WIN_FAST];

    pct = 100.0 * real'(pwr_model.window[WIN_FAST] - pwr_model.cfg.limit[WIN_FAST]) /
          real'(pwr_model.cfg.limit[WIN_FAST]);
    if (pct <= 0.0) price_back_under = 1'b1;
    if (price_grace_us > 0) begin
      if (pct > price_step_pct) price_step_pct = pct;
      price_grace_us--;
      if (price_grace_us == 0 && !price_back_under) begin
        price_recovery_misses++;
        error($sformatf("fast window %0.2f%% over the cap %0.0f us after the cap step", pct,
                        PRICE_RECOVERY_US));
      end
    end else if (price_back_under && pct > price_worst_pct) begin
      price_worst_pct = pct;
    end

    current_pct = 100.0 * real'(pwr_model.i_filt - pwr_model.cfg.ilimit) /
                  real'(pwr_model.cfg.ilimit);
    if (current_pct > price_worst_current_pct) price_worst_current_pct = current_pct;
  end
end

task automatic price_watch_start();
  price_window_on         = 1'b1;
  price_worst_pct         = 0.0;
  price_step_pct          = 0.0;
  price_worst_current_pct = -100.0;
  price_recovery_misses   = 0;
  price_grace_us          = 0;
  price_back_under        = 1'b1;
  price_last_limit        = pwr_model.cfg.limit[WIN_FAST];
endtask

// ============================================================================
// Pair log
// ============================================================================
// Read from the design at every pair end, after the scoreboard's own reads
typedef struct {
  int     lambda;
  int     entry;
  int     base [NUM_CLUSTERS];
  int     gp   [NUM_CLUSTERS];
  bit     ceiling_active;
  bit     budget_cut;
  int     epoch;
  longint rail_commands;
  int     discards;
} price_pair_t;

price_pair_t price_log [$];

// λ band of a pair: the change of λ that moves the cap rule of the cluster
// most sensitive to λ by the dead band
function automatic real price_band(input price_pair_t pair);
  int largest;
  largest = 1;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (pair.gp[c] > largest) largest = pair.gp[c];
    if (-pair.gp[c] > largest) largest = -pair.gp[c];
  end
  return real'(CLB_DEAD_BAND * (1 << CLB_LAMBDA_POINT)) / real'(largest);
endfunction

task automatic price_log_pair();
  price_pair_t pair;
  logic [31:0] data;
  clb_check_registers();
  apb_read_ok(ADDR_LAMBDA, data);
  pair.lambda = int'(data[15:0]);
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  pair.entry      = int'(data[CLB_PAIRS_ENTRY_LSB+:5]);
  pair.budget_cut = data[CLB_PAIRS_BUDGET_CUT];
  apb_read_ok(ADDR_CEILING, data);
  pair.ceiling_active = data[8];
  apb_read_ok(ADDR_PAIR_DISCARD, data);
  pair.discards = int'(data[15:0]);
  clb_read_bases();
  for (int n = 0; n < 4; n++) begin
    apb_read_ok(word(ADDR_CLIMB_GP0, n), data);
    pair.gp[2*n]   = int'($signed(data[15:0]));
    pair.gp[2*n+1] = int'($signed(data[31:16]));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) pair.base[c] = clb_base[c];
  pair.epoch         = clb_epoch_index;
  pair.rail_commands = price_rail_commands;
  price_log.push_back(pair);
  if (clb_trace) begin
    note($sformatf("pair log %0d: lambda %0d entry %0d ceiling %0b", price_log.size() - 1,
                   pair.lambda, pair.entry, pair.ceiling_active));
  end
endtask

// Logs every pair end until the last whole pair that ends by last_epoch has
// ended, counted from the last mode entry or cap step
task automatic price_run_to_epoch(input int last_epoch);
  fork
    begin
      while (clb_epoch_index + 2 <= last_epoch) @(clb_pair_tick);
    end
    forever begin
      @(clb_pair_done);
      price_log_pair();
    end
  join_any
  disable fork;
  @(posedge clk);
endtask

task automatic price_run_pairs(input int count);
  repeat (count) begin
    @(clb_pair_done);
    price_log_pair();
  end
endtask

// ============================================================================
// Optimum rows
// ============================================================================
// Row of another scenario with the same clusters, such as the scenario at
// the cap that a test steps to. Its cluster columns must match the plant.
task automatic price_read_row(input string scenario, output clb_optimum_t result,
                              output real lambda, output real current_a);
  int    fd;
  string line;
  string header [$];
  string fields [$];
  string column;
  real   plant_value;
  result.found = 1'b0;
  lambda       = 0.0;
  current_a    = 0.0;
  fd = $fopen(CLB_OPTIMUM_TABLE, "r");
  if (fd == 0) begin
    error($sformatf("optimum table %s cannot be opened", CLB_OPTIMUM_TABLE));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    if (line.len() == 0 || line.getc(0) == "#") continue;
    u_plant.split_line(line, fields);
    if (fields.size() == 0) continue;
    if (header.size() == 0) begin
      header = fields;
      continue;
    end
    if (fields[0] != scenario || fields.size() != header.size()) continue;
    result.found = 1'b1;
    for (int n = 1; n < header.size(); n++) begin
      column = header[n];
      if (column == "opt_tput") result.tput = fields[n].atoreal();
      else if (column == "opt_power_w") result.power_w = fields[n].atoreal();
      else if (column == "opt_lambda") lambda = fields[n].atoreal();
      else if (column == "opt_current_a") current_a = fields[n].atoreal();
      else if (column.len() == 10 && column.substr(0, 8) == "opt_fcode") begin
        result.fcode[column.getc(9) - "0"] = fields[n].atoreal();
      end else if (column.getc(column.len() - 1) >= "0" &&
                   column.getc(column.len() - 1) <= "7") begin
        // Per-cluster columns such as ceff3 or leak0
        if (clb_table_value(column, plant_value) && !clb_close(plant_value,
                                                                fields[n].atoreal())) begin
          error($sformatf("row %s: %s is %s, plant has %0g", scenario, column, fields[n],
                          plant_value));
        end
      end
    end
    break;
  end
  $fclose(fd);
  if (!result.found) begin
    error($sformatf("optimum table has no row for scenario %s", scenario));
  end
endtask

function automatic int price_optimum_entry(input clb_optimum_t optimum);
  int highest;
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(optimum.fcode[c]) > highest) highest = int'(optimum.fcode[c]);
  end
  return clb_entry_of(highest);
endfunction

function automatic real price_percent(input real tput, input clb_optimum_t optimum);
  return 100.0 * tput / optimum.tput;
endfunction

// ============================================================================
// Setup
// ============================================================================
// A scenario with ilimit_a gets its current limit, with the guard band of the
// windows, committed before the first mode starts
task automatic price_setup(input string scenario, input int mode, input int start_code);
  real limit_a;
  load_scenario(scenario);
  limit_a = u_plant.scenario_real("ilimit_a", PRICE_NO_CURRENT_A);
  if (limit_a >= PRICE_NO_CURRENT_A) begin
    clb_setup(scenario, mode, start_code);
  end else begin
    clb_setup(scenario, MODE_FIXED, start_code);
    pwr_cfg.ilimit = int'(limit_a / lyr_plant_pkg::SAMPLE_I_LSB_COMPUTE);
    pwr_cfg.iguard = pwr_cfg.ilimit / CLB_GUARD_DIV;
    pwr_write_limits(pwr_cfg);
    clb_commit();
    clb_enter_mode(mode);
  end
  price_log.delete();
  price_watch_start();
endtask

// Watchdog room for a test that runs past the scenario's run_us
function automatic void price_allow_epochs(input int epochs);
  set_max_cycles(cycle_count + longint'(epochs) * CLB_EPOCH_US * CYCLES_PER_US * 3 / 2);
endfunction

// New fast-window cap, landed at the next epoch tick. The epoch count
// restarts there.
task automatic price_step_cap(input real cap_w);
  power_config stepped;
  stepped = pwr_cfg.copy();
  stepped.limit[WIN_FAST] = pwr_units(cap_w);
  stepped.guard[WIN_FAST] = stepped.limit[WIN_FAST] / CLB_GUARD_DIV;
  pwr_write_limits(stepped);
  pwr_cfg = stepped;
  clb_commit();
  clb_epoch_index = 0;
  note($sformatf("cap stepped to %0.0f W", cap_w));
endtask

// Called once the log has reached the target epoch. The pairs after it are
// watched up to the hold epoch but not logged, so the checks on the log keep
// their window.
task automatic price_judge(input string name, input clb_optimum_t optimum);
  real tput;
  real tput_low;
  int  pairs;
  clb_pair_hold(PRICE_TARGET_EPOCHS, CLB_OPT_HOLD_EPOCHS, tput, tput_low, pairs);
  clb_judge_hold(name, optimum.tput, tput, tput_low, pairs);
endtask

task automatic price_judge_window(input string name);
  $display("METRIC %s_cap_excess_pct %0.2f %% target %0.0f", name, price_worst_pct,
           CLB_CAP_LIMIT);
  if (price_worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("%s: fast window %0.2f%% over the cap", name, price_worst_pct));
  end
endtask

// Highest and lowest λ over the last count pairs of the log, and the
// narrowest band among them
task automatic price_lambda_spread(input int count, output int low, output int high,
                                   output real band);
  low  = 'hFFFF;
  high = 0;
  band = 1.0e9;
  for (int n = price_log.size() - count; n < price_log.size(); n++) begin
    if (n < 0) continue;
    if (price_log[n].lambda < low) low = price_log[n].lambda;
    if (price_log[n].lambda > high) high = price_log[n].lambda;
    if (price_band(price_log[n]) < band) band = price_band(price_log[n]);
  end
endtask

// ============================================================================
// Cap stepped up and back down in mid-climb
// ============================================================================
// The low and high scenarios of a workload class share their clusters, so
// the climb starts at the low cap, steps to the high one and back
task automatic test_climb_cap_step(input string workload);
  clb_optimum_t low_optimum;
  clb_optimum_t high_optimum;
  real          lambda;
  real          current_a;
  real          low_cap;
  real          high_cap;
  string        low_scenario;
  string        name;

  low_scenario = {"dv/tests/cases/climb_", workload, "_lo.scn"};
  name         = {"climb_cap_step_", workload};
  load_scenario({"dv/tests/cases/climb_", workload, "_hi.scn"});
  high_cap = u_plant.scenario_real("cap_w", -1.0);
  load_scenario(low_scenario);
  low_cap = u_plant.scenario_real("cap_w", -1.0);
  clb_read_optimum(low_optimum);
  price_read_row({"climb_", workload, "_hi"}, high_optimum, lambda, current_a);
  if (!low_optimum.found || !high_optimum.found) return;

  price_setup(low_scenario, MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_allow_epochs(3 * CLB_OPT_HOLD_EPOCHS);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  price_judge({name, "_start"}, low_optimum);

  // Up
  price_step_cap(high_cap);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  price_judge({name, "_up"}, high_optimum);

  // Down
  price_step_cap(low_cap);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  price_judge({name, "_down"}, low_optimum);

  price_judge_window(name);
  $display("METRIC %s_step_excess_pct %0.2f %% target none", name, price_step_pct);
  $display("METRIC %s_recovery_misses %0d steps target 0", name, price_recovery_misses);
  clb_finish_checks(3 * (PRICE_TARGET_EPOCHS / 2) - 6);
endtask

// ============================================================================
// R17: optimum inside an entry
// ============================================================================
// No compute-rail command in the last 15 pairs that end by epoch 60, and λ
// steady over them within the band of the dead band
task automatic test_climb_r17_inside_entry();
  clb_optimum_t optimum;
  longint       commands;
  int           low;
  int           high;
  real          band;
  int           first;

  load_scenario("dv/tests/cases/climb_r17.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  price_setup("dv/tests/cases/climb_r17.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  if (price_log.size() < PRICE_STEADY_PAIRS + 1) begin
    error($sformatf("only %0d pairs logged", price_log.size()));
    return;
  end

  first    = price_log.size() - PRICE_STEADY_PAIRS - 1;
  commands = price_log[$].rail_commands - price_log[first].rail_commands;
  price_lambda_spread(PRICE_STEADY_PAIRS, low, high, band);
  $display("METRIC climb_r17_rail_commands %0d commands target 0", commands);
  $display("METRIC climb_r17_lambda_spread %0d lambda target %0.0f", high - low, band);
  note($sformatf("optimum entry %0d, last pair entry %0d, lambda %0d to %0d",
                 price_optimum_entry(optimum), price_log[$].entry, low, high));
  if (commands != 0) begin
    error($sformatf("%0d compute-rail commands in the last %0d pairs", commands,
                    PRICE_STEADY_PAIRS));
  end
  if (real'(high - low) > band) begin
    error($sformatf("lambda moved from %0d to %0d in the last %0d pairs, band %0.1f", low, high,
                    PRICE_STEADY_PAIRS, band));
  end
  price_judge("climb_r17", optimum);
  price_judge_window("climb_r17");
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// R18: exchange under the current limit
// ============================================================================
task automatic test_climb_r18_current_limit();
  clb_optimum_t optimum;
  real          lambda;
  real          current_a;
  int           entry;
  int           highest_entry;

  load_scenario("dv/tests/cases/climb_r18.scn");
  price_read_row("climb_r18", optimum, lambda, current_a);
  if (!optimum.found) return;
  entry = price_optimum_entry(optimum);
  price_setup("dv/tests/cases/climb_r18.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  highest_entry = 0;
  foreach (price_log[n]) begin
    if (price_log[n].entry > highest_entry) highest_entry = price_log[n].entry;
  end
  $display("METRIC climb_r18_highest_entry %0d entry target %0d", highest_entry, entry);
  $display("METRIC climb_r18_current_excess_pct %0.2f %% target %0.0f", price_worst_current_pct,
           CLB_CAP_LIMIT);
  note($sformatf("optimum at %0.1f A, current limit code %0d", current_a, pwr_cfg.ilimit));
  if (highest_entry > entry) begin
    error($sformatf("pair entry reached %0d, above the optimum's entry %0d", highest_entry,
                    entry));
  end
  if (price_worst_current_pct > CLB_CAP_LIMIT) begin
    error($sformatf("filtered compute current %0.2f%% over its limit", price_worst_current_pct));
  end
  price_judge("climb_r18", optimum);
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// Pair ends from first on in which a base lies more than one step (δ) below
// the optimum. A base that the limiter ceiling has already pulled lower is
// judged from where the first pair end with the ceiling released left it, so
// only the climber's own steps count.
function automatic int price_bases_below(input int first, input clb_optimum_t optimum,
                                         input bit [7:0] clusters);
  int bound [NUM_CLUSTERS];
  bit released;
  int below;
  released = 1'b0;
  below    = 0;
  for (int n = first; n < price_log.size(); n++) begin
    if (!released && !price_log[n].ceiling_active) begin
      released = 1'b1;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        bound[c] = $rtoi(optimum.fcode[c]) - CLB_DELTA;
        if (price_log[n].base[c] < bound[c]) bound[c] = price_log[n].base[c];
      end
    end
    if (!released) continue;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clusters[c] && price_log[n].base[c] < bound[c]) begin
        below++;
        if (below <= 4) begin
          $display("ERROR: %0t pair %0d: cluster %0d base %0d, optimum %0.1f", $time,
                   n - first, c, price_log[n].base[c], optimum.fcode[c]);
        end
      end
    end
  end
  if (!released) begin
    $display("ERROR: %0t the limiter ceiling never released", $time);
    below++;
  end
  return below;
endfunction

// Pairs from first on with λ outside the band of its settled value, the
// middle of its range over the last six pairs
function automatic int price_lambda_late(input int first, output int settled, output real band);
  int low;
  int high;
  int late;
  low  = 'hFFFF;
  high = 0;
  for (int n = price_log.size() - 6; n < price_log.size(); n++) begin
    if (price_log[n].lambda < low) low = price_log[n].lambda;
    if (price_log[n].lambda > high) high = price_log[n].lambda;
  end
  settled = (low + high) / 2;
  band    = price_band(price_log[$]);
  late    = 0;
  for (int n = first; n < price_log.size(); n++) begin
    if (real'(price_log[n].lambda - settled) > band ||
        real'(settled - price_log[n].lambda) > band) begin
      late++;
    end
  end
  return late;
endfunction

// ============================================================================
// R19: cap cut by 20 % in mid-climb
// ============================================================================
task automatic test_climb_r19_cap_cut();
  clb_optimum_t optimum;
  real          lambda;
  real          current_a;
  int           cut_pair;
  int           below;
  int           late;
  int           settled;
  real          band;

  load_scenario("dv/tests/cases/climb_r19.scn");
  price_read_row("climb_r19_cut", optimum, lambda, current_a);
  if (!optimum.found) return;
  price_setup("dv/tests/cases/climb_r19.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_run_to_epoch(PRICE_CUT_EPOCH);
  price_step_cap(PRICE_CUT_RATIO * u_plant.scenario_real("cap_w", 140.0));
  cut_pair = price_log.size();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  below = price_bases_below(cut_pair, optimum, 8'hFF);
  error_count += below;
  late = price_lambda_late(cut_pair + PRICE_LAMBDA_PAIRS, settled, band);
  $display("METRIC climb_r19_bases_below %0d pair-clusters target 0", below);
  $display("METRIC climb_r19_lambda_late_pairs %0d pairs target 0", late);
  note($sformatf("lambda settles at %0d, band %0.1f, optimum multiplier %0.2f", settled, band,
                 lambda));
  if (late != 0) begin
    error($sformatf("lambda outside %0.1f of its settled %0d in %0d pairs from pair %0d after the cut",
                    band, settled, late, PRICE_LAMBDA_PAIRS));
  end
  price_judge("climb_r19_cut", optimum);
  price_judge_window("climb_r19_cut");
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 + PRICE_CUT_EPOCH / 2 - 4);
endtask

// The slow window holds the climber and has converged when the thermal
// ceiling comes down on cluster 0. Its sensors are forced hot, and the zone's
// ceiling falls to THERM_FLOOR. The other clusters must take the freed power
// by their own steps and never be sent more than one step below their new
// optimum. λ is not held to a settled value here, because the new optimum
// leaves every cluster at a bound and λ then drifts with the unused headroom.
task automatic test_climb_r19_thermal();
  clb_optimum_t optimum;
  therm_config  thermal;
  logic [31:0]  data;
  real          lambda;
  real          current_a;
  int           ceiling;
  int           ceiling_pair;
  int           below;

  load_scenario("dv/tests/cases/climb_r19_slow.scn");
  price_read_row("climb_r19_therm", optimum, lambda, current_a);
  if (!optimum.found) return;
  price_setup("dv/tests/cases/climb_r19_slow.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_allow_epochs(PRICE_SLOW_EPOCHS + CLB_OPT_HOLD_EPOCHS);
  price_run_to_epoch(PRICE_SLOW_EPOCHS);
  note($sformatf("slow window %0.1f W, limit %0.1f W", pwr_watts(pwr_model.window[2]),
                 pwr_watts(pwr_model.cfg.limit[2])));

  // Thermal ceiling on the marginal cluster
  thermal = thm_settings(1023, 16, 15, 1, 10, 130, 1023, 4);
  thermal.thresh[PRICE_THERMAL_CLUSTER] = PRICE_THERMAL_THRESH;
  thm_write(thermal);
  clb_commit();
  u_plant.u_thermal.force_sensor(2 * PRICE_THERMAL_CLUSTER, PRICE_THERMAL_HOT);
  u_plant.u_thermal.force_sensor(2 * PRICE_THERMAL_CLUSTER + 1, PRICE_THERMAL_HOT);
  clb_epoch_index = 0;
  ceiling_pair    = price_log.size();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  apb_read_ok(ADDR_THERM_CEIL0, data);
  ceiling = int'(data[8*PRICE_THERMAL_CLUSTER+:8]);
  below   = price_bases_below(ceiling_pair + PRICE_LAMBDA_PAIRS, optimum,
                              ~(8'h1 << PRICE_THERMAL_CLUSTER));
  error_count += below;
  $display("METRIC climb_r19_thermal_ceiling %0d code target %0d", ceiling, 130);
  $display("METRIC climb_r19_thermal_bases_below %0d pair-clusters target 0", below);
  if (ceiling != 130) begin
    error($sformatf("thermal ceiling of cluster %0d is %0d, expected 130", PRICE_THERMAL_CLUSTER,
                    ceiling));
  end
  price_judge("climb_r19_thermal", optimum);
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 + PRICE_SLOW_EPOCHS / 2 - 4);
endtask

// ============================================================================
// R20: into cap-and-climb from another mode over the cap
// ============================================================================
// λ must sit at its floor in the last epoch before the change, because no
// climbing mode ran, and every pair of the climb after epoch 60 then reaches 97 %
task automatic test_climb_r20_mode_change(input int first_mode, input string name);
  clb_optimum_t optimum;
  logic [31:0]  data;
  int           start_code;

  load_scenario("dv/tests/cases/climb_exchange.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  start_code = (first_mode == MODE_EFFIC) ? PWR_SAFE_FCODE + 16 : clb_table_top();
  price_setup("dv/tests/cases/climb_exchange.scn", first_mode, start_code);
  clb_wait_epochs(PRICE_OTHER_EPOCHS - 1);
  // Energy-efficiency mode climbs, so its λ may stand above the floor
  apb_read_ok(ADDR_LAMBDA, data);
  $display("METRIC %s_lambda_before %0d lambda target %s", name, data[15:0],
           (first_mode == MODE_EFFIC) ? "none" : $sformatf("%0d", CLB_LAMBDA_MIN));
  if (first_mode != MODE_EFFIC && int'(data[15:0]) != CLB_LAMBDA_MIN) begin
    error($sformatf("lambda %0d before the change into cap-and-climb, floor %0d", data[15:0],
                    CLB_LAMBDA_MIN));
  end

  // A change between the two climbing modes keeps λ
  clb_enter_mode(MODE_CLIMB);
  apb_read_ok(ADDR_LAMBDA, data);
  if (first_mode != MODE_EFFIC && int'(data[15:0]) != CLB_LAMBDA_MIN) begin
    error($sformatf("lambda %0d after the change into cap-and-climb, floor %0d", data[15:0],
                    CLB_LAMBDA_MIN));
  end
  price_watch_start();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  price_judge(name, optimum);
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// R21: a crossing that can never fit
// ============================================================================
// The poorer clusters are those whose optimum lies more than a step below the
// top of the optimum's entry. Each must end within one step of its optimum
// in each of the last four pairs. R25 runs the same check on its own case.
task automatic test_climb_poorer(input string tag);
  clb_optimum_t optimum;
  int           top;
  int           misses;
  bit [7:0]     poorer;
  string        scenario;

  scenario = {"dv/tests/cases/climb_", tag, ".scn"};
  load_scenario(scenario);
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  top    = clb_entry_top(price_optimum_entry(optimum));
  poorer = '0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (optimum.fcode[c] < real'(top - CLB_DELTA)) poorer[c] = 1'b1;
  end
  price_setup(scenario, MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  misses = 0;
  for (int n = price_log.size() - 4; n < price_log.size(); n++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!poorer[c]) continue;
      if (real'(price_log[n].base[c]) < optimum.fcode[c] - real'(CLB_DELTA) - 0.5 ||
          real'(price_log[n].base[c]) > optimum.fcode[c] + real'(CLB_DELTA) + 0.5) begin
        misses++;
        error($sformatf("pair %0d: cluster %0d base %0d, optimum %0.1f", n, c,
                        price_log[n].base[c], optimum.fcode[c]));
      end
    end
  end
  $display("METRIC climb_%s_poorer_misses %0d pair-clusters target 0", tag, misses);
  note($sformatf("poorer clusters %02h, optimum entry top %0d, last pair entry %0d", poorer, top,
                 price_log[$].entry));
  if (poorer == 0) error("the optimum has no poorer cluster");
  price_judge({"climb_", tag}, optimum);
  price_judge_window({"climb_", tag});
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// R22: memory ceiling falling without a phase flag in energy-efficiency mode
// ============================================================================
// After the R6 start, the knee of every cluster falls by fall codes at each
// pair tick from 120 to 100. Within PRICE_KNEE_PAIRS of the last fall each down
// half must lie at or above the new knee and within one step of it, and the
// bases must then hold still at the steady knee. No pair may be flagged by the
// phase test.
task automatic price_set_knee(input int knee);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    u_plant.set_workload(c, "memory", u_plant.ceff_nf[c], u_plant.ops_per_cycle[c],
                         lyr_plant_pkg::fcode_to_ghz(real'(knee)) * u_plant.ops_per_cycle[c],
                         u_plant.leak_w[c], u_plant.leak_kv[c], u_plant.leak_kt[c]);
  end
endtask

task automatic price_falling_knee(input string name, input string scenario, input int fall);
  int discards;
  int misplaced;
  int moved;
  int first;
  int down;
  int worst;

  clb_setup(scenario, MODE_FIXED, clb_table_top());
  clb_wait_epochs(4);
  clb_enter_mode(MODE_EFFIC);
  price_log.delete();
  price_watch_start();
  price_allow_epochs(PRICE_TARGET_EPOCHS + 2 * (PRICE_KNEE_HIGH - PRICE_KNEE_LOW + PRICE_KNEE_PAIRS +
                                               PRICE_KNEE_HOLD));
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  discards = price_log[$].discards;

  // Falling knee, fall codes at each pair tick
  for (int knee = PRICE_KNEE_HIGH - fall; knee >= int'(PRICE_KNEE_LOW); knee -= fall) begin
    @(clb_pair_tick);
    price_set_knee(knee);
  end
  price_run_pairs(PRICE_KNEE_PAIRS);

  misplaced = 0;
  worst     = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    down = price_log[$].base[c] - CLB_DELTA;
    if (down - int'(PRICE_KNEE_LOW) > worst) worst = down - int'(PRICE_KNEE_LOW);
    if (down < int'(PRICE_KNEE_LOW) || down > int'(PRICE_KNEE_LOW) + CLB_DELTA) begin
      misplaced++;
      error($sformatf("%0d pairs after the knee reached %0d: cluster %0d base %0d (down half %0d)",
                      PRICE_KNEE_PAIRS, PRICE_KNEE_LOW, c, price_log[$].base[c], down));
    end
  end

  // Steady knee
  first = price_log.size() - 1;
  price_run_pairs(PRICE_KNEE_HOLD);
  moved = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    for (int n = first + 1; n < price_log.size(); n++) begin
      if (price_log[n].base[c] != price_log[first].base[c]) begin
        moved++;
        error($sformatf("cluster %0d base moved from %0d to %0d at a steady knee", c,
                        price_log[first].base[c], price_log[n].base[c]));
        break;
      end
    end
  end
  $display("METRIC %s_misplaced_clusters %0d clusters target 0", name, misplaced);
  $display("METRIC %s_worst_down_half_above_knee %0d codes target %0d", name, worst, CLB_DELTA);
  $display("METRIC %s_moved_clusters %0d clusters target 0", name, moved);
  $display("METRIC %s_discards %0d pairs target 0", name, price_log[$].discards - discards);
  if (price_log[$].discards != discards) begin
    error($sformatf("%0d pairs discarded while the knee fell", price_log[$].discards - discards));
  end
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 + PRICE_KNEE_PAIRS + PRICE_KNEE_HOLD);
endtask

// ============================================================================
// λ held at its upper clamp
// ============================================================================
// LAMBDA_MAX sits far below the exchange's settling point, so λ rides at the
// clamp. The climb must stay on the budget: no window excess, no entry above
// the optimum's and every pair still measured.
task automatic test_climb_lambda_clamp();
  clb_optimum_t optimum;
  int           at_clamp;
  int           highest;
  int           entry;

  load_scenario("dv/tests/cases/climb_exchange.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  entry = price_optimum_entry(optimum);
  clb_setup("dv/tests/cases/climb_exchange.scn", MODE_FIXED, PWR_SAFE_FCODE + 16);
  pwr_cfg.lambda_max = PRICE_LAMBDA_CLAMP;
  pwr_write_limits(pwr_cfg);
  clb_commit();
  clb_enter_mode(MODE_CLIMB);
  price_log.delete();
  price_watch_start();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  at_clamp = 0;
  highest  = 0;
  foreach (price_log[n]) begin
    if (price_log[n].lambda > int'(PRICE_LAMBDA_CLAMP)) begin
      error($sformatf("pair %0d: lambda %0d above LAMBDA_MAX %0d", n, price_log[n].lambda,
                      PRICE_LAMBDA_CLAMP));
    end
    if (price_log[n].lambda == int'(PRICE_LAMBDA_CLAMP)) at_clamp++;
    if (price_log[n].entry > highest) highest = price_log[n].entry;
  end
  $display("METRIC climb_lambda_clamp_pairs %0d pairs target %0d", at_clamp, price_log.size() / 2);
  $display("METRIC climb_lambda_clamp_highest_entry %0d entry target %0d", highest, entry);
  note($sformatf("%0.2f%% of the optimum with lambda clamped",
                 price_percent(clb_last_pair_tput, optimum)));
  if (at_clamp < price_log.size() / 2) begin
    error($sformatf("lambda at its clamp in only %0d of %0d pairs", at_clamp, price_log.size()));
  end
  if (highest > entry) begin
    error($sformatf("pair entry reached %0d, above the optimum's entry %0d", highest, entry));
  end
  if (price_log[$].discards != 0) begin
    error($sformatf("%0d pairs discarded", price_log[$].discards));
  end
  price_judge_window("climb_lambda_clamp");
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_price_test(input string name, output bit found);
  found = 1'b1;
  if (name.len() > 15 && name.substr(0, 14) == "climb_cap_step_") begin
    test_climb_cap_step(name.substr(15, name.len() - 1));
    return;
  end
  case (name)
    "climb_r17_inside_entry":   test_climb_r17_inside_entry();
    "climb_r18_current_limit":  test_climb_r18_current_limit();
    "climb_r19_cap_cut":        test_climb_r19_cap_cut();
    "climb_r19_thermal":        test_climb_r19_thermal();
    "climb_r20_from_effic":     test_climb_r20_mode_change(MODE_EFFIC, "climb_r20_from_effic");
    "climb_r20_from_thermal":   test_climb_r20_mode_change(MODE_THERMAL, "climb_r20_from_thermal");
    "climb_r20_from_fixed":     test_climb_r20_mode_change(MODE_FIXED, "climb_r20_from_fixed");
    "climb_r21_never_fits":     test_climb_poorer("r21");
    "climb_r22_falling_knee":   price_falling_knee("climb_r22", "dv/tests/cases/climb_r22.scn", 1);
    "climb_r22_falling_knee_fast":
    price_falling_knee("climb_r22_fast", "dv/tests/cases/climb_r22_fast.scn", 2);
    "climb_r22_falling_knee_steep":
    price_falling_knee("climb_r22_steep", "dv/tests/cases/climb_r22_fast.scn", 5);
    "climb_lambda_clamp":       test_climb_lambda_clamp();
    default:                    found = 1'b0;
  endcase
endtask
