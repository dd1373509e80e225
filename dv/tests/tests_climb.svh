// ============================================================================
// tests_climb.svh : top-level tests of the climb unit
// ============================================================================

// ============================================================================
// Climber settings
// ============================================================================
// One set of firmware settings serves every climber test. It is chosen from
// the spread of the chip's clusters and the plant's transition times, never
// from a scenario's optimum. CLB_STEP_BOUND is the largest STEP_MAX the field
// holds, which the R13 rows climb with.
localparam int unsigned CLB_EPOCH_US           = 10;
localparam int unsigned CLB_DELTA              = 4;
localparam int unsigned CLB_STEP_MIN           = 1;
localparam int unsigned CLB_STEP_MAX           = 8;
localparam int unsigned CLB_FILT_K             = 2;
localparam int unsigned CLB_SETTLE_US          = 7;
localparam int unsigned CLB_T_SHIFT            = 5;
localparam int unsigned CLB_P_SHIFT            = 0;
localparam int unsigned CLB_LAMBDA_POINT       = 4;
localparam int unsigned CLB_DEAD_BAND          = 160;
localparam int unsigned CLB_KAPPA              = 8;
localparam int unsigned CLB_LAMBDA_MIN         = 0;
localparam int unsigned CLB_LAMBDA_MAX         = 4000;
localparam int unsigned CLB_LIMIT_LAMBDA_SHIFT = 3;
localparam int unsigned CLB_GUARD_DIV          = 128;
localparam int unsigned CLB_STEP_BOUND         = 15;
localparam int unsigned CLB_OPT_EPOCHS         = 60;
localparam int unsigned CLB_OPT_HOLD_EPOCHS    = 80;
localparam int unsigned CLB_HOLD_EPOCHS        = 100;
localparam int unsigned CLB_RANGE_PAIRS        = 12;
localparam real         CLB_OPT_TARGET         = 97.0;
localparam real         CLB_CAP_LIMIT          = 2.0;
localparam real         CLB_SAVING_TARGET      = 15.0;
localparam real         CLB_LOSS_LIMIT         = 2.0;
localparam real         CLB_MEMORY_KNEE        = 120.0;
localparam real         CLB_FAST_TAU_US        = 50.0;
localparam string       CLB_OPTIMUM_TABLE      = "dv/tests/cases/climb_optimum.tsv";

// Climber status fields of the specification
localparam int unsigned CLB_PAIRS_BUDGET_CUT   = 17;
localparam int unsigned CLB_PAIRS_HALF_DELTA   = 18;
localparam int unsigned CLB_PAIRS_ENTRY_LSB    = 24;
localparam int unsigned CLB_STATUS_PARKED_LSB  = 24;
localparam int          CLB_FAULTED_CLUSTER    = 3;

// LFSR seeds of the seed rows: the shipped reset value and five others. A row
// named <test>_seed<n> runs with the n-th (2 to 6), and +CLB_SEED=<hex> sets
// any other for a run by hand.
localparam int unsigned CLB_SEEDS [6]          = '{'hACE1, 'h5A3C, 'h1D87, 'h3B5D, 'hC4A7,
                                                   'h7E21};

int    clb_seed;
string clb_seed_tag;

initial begin
  clb_seed     = CLB_SEEDS[0];
  clb_seed_tag = "";
  if ($value$plusargs("CLB_SEED=%h", clb_seed)) begin
    clb_seed_tag = $sformatf("_seed%04h", clb_seed);
  end
end

// ============================================================================
// Reference model and monitor
// ============================================================================
climb_model  clb_model;
climb_inputs clb_in;
climb_config clb_cfg;

bit     clb_check_on;
bit     clb_trace;
int     clb_mismatches;
int     clb_cycle_checks;
int     clb_register_checks;
int     clb_pairs_seen;
longint clb_pair_end_cycle;
event   clb_pair_done;
event   clb_pair_tick;
event   clb_mid_tick;

// Expected climber event in the next cycle
bit       clb_event_due;
bit [7:0] clb_event_code;
bit [3:0] clb_event_index;
bit [15:0] clb_event_data;
int       clb_irq_seen;

// Plant figures
int     clb_epoch_index;
real    clb_pair_ops;
real    clb_pair_energy;
longint clb_pair_cycles;
real    clb_last_pair_tput;
real    clb_last_pair_power;
int     clb_last_pair_epoch;
real    clb_sum_ops;
real    clb_sum_energy;
longint clb_sum_cycles;

initial begin
  clb_model           = new();
  clb_in              = new();
  clb_cfg             = new();
  clb_check_on        = 1'b0;
  clb_trace           = $test$plusargs("CLB_TRACE");
  clb_mismatches      = 0;
  clb_cycle_checks    = 0;
  clb_register_checks = 0;
  clb_pairs_seen      = 0;
  clb_pair_end_cycle  = -1;
  clb_event_due       = 1'b0;
  clb_irq_seen        = 0;
  clb_epoch_index     = 0;
  clb_pair_ops        = 0.0;
  clb_pair_energy     = 0.0;
  clb_pair_cycles     = 0;
  clb_last_pair_tput  = 0.0;
  clb_last_pair_power = 0.0;
  clb_last_pair_epoch = -1;
  clb_sum_ops         = 0.0;
  clb_sum_energy      = 0.0;
  clb_sum_cycles      = 0;
end

// Mismatches are capped per kind in the log so that one broken field does
// not hide the others
int clb_kind_count [string];

task automatic clb_mismatch(input string msg, input string kind = "");
  clb_mismatches++;
  if (!clb_kind_count.exists(kind)) begin
    clb_kind_count[kind] = 0;
  end
  clb_kind_count[kind]++;
  if (clb_kind_count[kind] <= 3 && clb_mismatches <= 60) begin
    error(msg);
  end else begin
    error_count++;
  end
endtask

task automatic clb_compare(input string what, input longint seen, input longint expected);
  if (seen != expected) begin
    clb_mismatch($sformatf("%s is %0d, model %0d", what, seen, expected), what);
  end
endtask

// ----------------------------------------------------------------------------
// What the climber sees, from the links of the top
// ----------------------------------------------------------------------------
function automatic void clb_sample_inputs();
  int vcode[32];
  int fcode[32];
  int limit[3];
  int guard[3];
  clb_in.us_tick     = (u_dut.tick_bus.us_tick === 1'b1);
  clb_in.epoch_tick  = (u_dut.tick_bus.epoch_tick === 1'b1);
  clb_in.pair_phase  = (u_dut.tick_bus.pair_phase === 1'b1);
  clb_in.enable      = (u_dut.cfg_bus.enable === 1'b1);
  clb_in.running     = (u_dut.dvfs_bus.running === 1'b1);
  clb_in.safe_active = (u_dut.dvfs_bus.safe_active === 1'b1);
  clb_in.commit      = (u_dut.cfg_bus.commit === 1'b1);

  clb_in.cfg.mode         = int'(u_dut.cfg_bus.arb_cfg.mode);
  clb_in.cfg.delta        = int'(u_dut.cfg_bus.climb_cfg.delta);
  clb_in.cfg.step_min     = int'(u_dut.cfg_bus.climb_cfg.step_min);
  clb_in.cfg.step_max     = int'(u_dut.cfg_bus.climb_cfg.step_max);
  clb_in.cfg.filt_k       = int'(u_dut.cfg_bus.climb_cfg.filt_k);
  clb_in.cfg.rail_shift   = int'(u_dut.cfg_bus.climb_cfg.rail_shift);
  clb_in.cfg.kappa        = int'(u_dut.cfg_bus.climb_cfg.kappa);
  clb_in.cfg.seed         = int'(u_dut.cfg_bus.climb_cfg.seed);
  clb_in.cfg.settle_us    = int'(u_dut.cfg_bus.climb_cfg.settle_us);
  clb_in.cfg.t_shift      = int'(u_dut.cfg_bus.climb_cfg.t_shift);
  clb_in.cfg.p_shift      = int'(u_dut.cfg_bus.climb_cfg.p_shift);
  clb_in.cfg.phase_thr    = int'(u_dut.cfg_bus.climb_cfg.phase_thr);
  clb_in.cfg.dead_band    = int'(u_dut.cfg_bus.climb_cfg.dead_band);
  clb_in.cfg.lambda_shift = int'(u_dut.cfg_bus.climb_cfg.lambda_shift);
  for (int i = 0; i < VF_ENTRIES; i++) begin
    vcode[i] = int'(u_dut.cfg_bus.vf[RAIL_COMPUTE][i].vcode);
    fcode[i] = int'(u_dut.cfg_bus.vf[RAIL_COMPUTE][i].fcode);
  end
  clb_in.cfg.set_limits(vcode, fcode, int'(u_dut.cfg_bus.arb_cfg.ll_guard[RAIL_COMPUTE]));
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    limit[w] = int'(u_dut.cfg_bus.limit_cfg.limit[w]);
    guard[w] = int'(u_dut.cfg_bus.limit_cfg.guard[w]);
  end
  clb_in.cfg.set_window_limits(limit, guard);

  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    clb_in.cfg.fmax[c]       = int'(u_dut.cfg_bus.arb_cfg.fmax[c]);
    clb_in.work[c]           = work_count[c];
    clb_in.cluster_pwr[c]    = int'(u_dut.proxy_bus.cluster_pwr[c]);
    clb_in.grant[c]          = int'(u_dut.grant_bus.grant[c]);
    clb_in.fcode_ack[c]      = int'(u_dut.dvfs_bus.fcode_ack[c]);
    clb_in.therm_ceiling[c]  = int'(u_dut.therm_bus.ceiling[c]);
    clb_in.fcode_held[c]     = int'(u_dut.dvfs_bus.fcode_held[c]);
  end
  clb_in.vcode_ack     = int'(u_dut.dvfs_bus.vcode_ack[RAIL_COMPUTE]);
  clb_in.total_pwr     = int'(u_dut.limit_bus.total_pwr);
  clb_in.est_valid     = (u_dut.proxy_bus.est_valid === 1'b1);
  clb_in.est_rail[0]   = int'(u_dut.proxy_bus.est_rail[0]);
  clb_in.est_rail[1]   = int'(u_dut.proxy_bus.est_rail[1]);
  clb_in.rail_valid    = (u_dut.proxy_bus.rail_est_valid === 1'b1);
  clb_in.rail_est      = int'(u_dut.proxy_bus.rail_est);
  clb_in.clk_busy      = u_dut.dvfs_bus.clk_busy;
  clb_in.clk_fault     = u_dut.dvfs_bus.clk_fault;
  clb_in.limit_ceiling = int'(u_dut.limit_bus.ceiling);
  clb_in.ceil_active   = (u_dut.limit_bus.ceil_active === 1'b1);
  clb_in.headroom      = int'($signed(u_dut.limit_bus.headroom));
  clb_in.oc_active     = (u_dut.telem_bus.oc_active === 1'b1);
  clb_in.oc_ceiling    = int'(u_dut.telem_bus.oc_ceiling);
  clb_in.lambda        = int'(u_dut.limit_bus.lambda);
  clb_in.lambda_min    = int'(u_dut.cfg_bus.limit_cfg.lambda_min);
  clb_in.v_med         = int'(u_dut.telem_bus.v_med[RAIL_COMPUTE]);
  clb_in.i_med         = int'(u_dut.telem_bus.i_med[RAIL_COMPUTE]);
  clb_in.stale         = (u_dut.telem_bus.stale[RAIL_COMPUTE] === 1'b1);
  clb_in.ilimit        = int'(u_dut.cfg_bus.limit_cfg.ilimit);
  clb_in.iguard        = int'(u_dut.cfg_bus.limit_cfg.iguard);
  clb_in.gain          = int'(u_dut.cfg_bus.telem_cfg.gain[RAIL_COMPUTE]);
  clb_in.vmap_slope    = int'(u_dut.cfg_bus.proxy_cfg.vmap_slope);
endfunction

// ----------------------------------------------------------------------------
// Outputs of this cycle against the model's state after the last one
// ----------------------------------------------------------------------------
task automatic clb_check_links();
  event_t ev;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    clb_compare($sformatf("cluster %0d request", c), u_dut.climb_bus.request[c],
                clb_model.request[c]);
    clb_compare($sformatf("cluster %0d base", c), u_dut.climb_bus.base[c], clb_model.base[c]);
    clb_compare($sformatf("cluster %0d step", c), u_dut.climb_bus.step[c], clb_model.step[c]);
    clb_compare($sformatf("cluster %0d G_T", c), $signed(u_dut.climb_bus.grad_t_filt[c]),
                clb_model.gt[c]);
    clb_compare($sformatf("cluster %0d G_P", c), $signed(u_dut.climb_bus.grad_p_filt[c]),
                clb_model.gp[c]);
  end
  clb_compare("sign pattern", u_dut.climb_bus.sign_pattern, clb_model.sign);
  clb_compare("discard mask", u_dut.climb_bus.discard_mask, clb_model.discarded);
  clb_compare("skip mask", u_dut.climb_bus.skip_mask, clb_model.skipped);
  clb_compare("pair active", u_dut.climb_bus.pair_active, clb_model.pair_active);
  clb_compare("pair count", u_dut.climb_bus.pair_count, clb_model.pairs);
  clb_compare("discard count", u_dut.stat_bus.pair_discard_count, clb_model.discard_count);

  // Price strobe to the limiter
  clb_compare("running", u_dut.climb_bus.running, clb_model.running);
  clb_compare("price valid", u_dut.climb_bus.price_valid, clb_model.price_valid);
  if (clb_model.price_formed) begin
    clb_compare("asks", u_dut.climb_bus.asks, clb_model.asks);
    clb_compare("largest ask", u_dut.climb_bus.ask_max, clb_model.ask_max);
    clb_compare("headroom to λ", $signed(u_dut.climb_bus.room), clb_model.room);
  end

  ev = u_dut.event_bus.ev_climb;
  if (clb_event_due) begin
    if (ev.valid !== 1'b1 || ev.code !== clb_event_code || ev.index !== clb_event_index ||
        ev.data !== clb_event_data) begin
      clb_mismatch($sformatf("climber event %0b code %02h index %0d data %04h, model code %02h %s",
                             ev.valid, ev.code, ev.index, ev.data, clb_event_code,
                             $sformatf("index %0d data %04h", clb_event_index, clb_event_data)));
    end
  end else if (ev.valid === 1'b1 && (ev.code == EV_PHASE_CHANGE || ev.code == EV_PAIR_DISCARD)) begin
    clb_mismatch($sformatf("climber event %02h with no discard in the model", ev.code));
  end
  if (u_dut.stat_bus.irq_climb[IRQ_PAIR_DISCARD] === 1'b1) begin
    clb_irq_seen++;
  end
  clb_cycle_checks++;
endtask

// Event the model expects in the cycle after a pair end
function automatic void clb_expect_event(input int discards_before);
  climb_pair_record record;
  bit [7:0] flagged;
  clb_event_due = 1'b0;
  if (clb_model.discard_count == discards_before) begin
    return;
  end
  record        = clb_model.records[$];
  clb_event_due = 1'b1;
  if (record.commit_inside) begin
    clb_event_code  = EV_PAIR_DISCARD;
    clb_event_index = 4'h0;
    clb_event_data  = {record.sign, 8'hFF};
  end else begin
    flagged         = record.flagged_halves | record.flagged_pair;
    clb_event_code  = EV_PHASE_CHANGE;
    clb_event_index = 4'h0;
    for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
      if (flagged[c]) clb_event_index = 4'(c);
    end
    clb_event_data = {record.flagged_pair, record.flagged_halves};
  end
endfunction

always @(posedge clk) begin
  int pairs_before;
  int discards_before;
  bit pair_tick;
  bit mid_tick;

  if (rst_n !== 1'b1) begin
    clb_model.reset();
    clb_event_due = 1'b0;
    clb_irq_seen  = 0;
  end else begin
    clb_sample_inputs();
    if (clb_check_on) begin
      clb_check_links();
    end
    pairs_before    = clb_model.pairs;
    discards_before = clb_model.discard_count;
    clb_model.clock(clb_in);
    clb_expect_event(discards_before);
    if (clb_model.pairs != pairs_before) begin
      clb_pairs_seen++;
      clb_pair_end_cycle = cycle_count;
      if (clb_trace) begin
        clb_trace_pair(clb_model.records[$]);
      end
      ->clb_pair_done;
    end

    // Plant figures per pair and since the last clear
    pair_tick = clb_in.epoch_tick && !clb_in.pair_phase;
    mid_tick  = clb_in.epoch_tick && clb_in.pair_phase;
    if (clb_in.epoch_tick) begin
      clb_epoch_index++;
    end
    if (pair_tick) begin
      if (clb_pair_cycles > 0) begin
        clb_last_pair_tput  = clb_pair_ops / real'(clb_pair_cycles);
        clb_last_pair_power = clb_pair_energy / real'(clb_pair_cycles);
        clb_last_pair_epoch = clb_epoch_index;
      end
      clb_pair_ops    = 0.0;
      clb_pair_energy = 0.0;
      clb_pair_cycles = 0;
      ->clb_pair_tick;
    end
    if (mid_tick) begin
      ->clb_mid_tick;
    end
    clb_pair_ops    += u_plant.total_throughput;
    clb_pair_energy += u_plant.total_power_w;
    clb_pair_cycles++;
    clb_sum_ops    += u_plant.total_throughput;
    clb_sum_energy += u_plant.total_power_w;
    clb_sum_cycles++;
  end
end

function automatic void clb_trace_pair(input climb_pair_record record);
  string line;
  line = $sformatf("CLB pair %0d sign %02h mode %0d lambda %0d skip %02h flag %02h/%02h", record.number,
                   record.sign, record.mode, record.lambda, record.skipped,
                   record.flagged_halves, record.flagged_pair);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    line = {line, $sformatf(" | %0d>%0d d%0d/%0d k%0d gt %0d gp %0d", record.base_before[c],
                            record.base_after[c], record.dir_filt[c], record.dir_raw[c],
                            record.step[c], record.gt[c], record.gp[c])};
  end
  $display("%s", line);
  $display("CLB pair %0d entry %0d>%0d est %0d x%0b fit %0b/%0b best %0d poorer %02h held %02h parked %02h limited %02h level %0d cut %0b half %0b room %0d cost %0d freed %0d cmin %0d",
           record.number, record.entry, record.target_entry, record.estimates, record.crossed,
           record.fit_tested, record.fits, record.best_member, record.poorer, record.held,
           record.parked, record.limited, record.level, record.budget_cut, record.half_delta, record.headroom,
           record.cost, record.freed, record.smallest_cost);
  $display("CLB plant tput %0.1f power %0.1f W window %0d limit %0d grant %h ack %h req %h",
           clb_last_pair_tput, clb_last_pair_power, pwr_model.window[WIN_FAST],
           pwr_model.cfg.limit[WIN_FAST], u_dut.grant_bus.grant, u_dut.dvfs_bus.fcode_ack,
           u_dut.climb_bus.request);
  $display("CLB limiter ceiling %0d, overcurrent %0b, thermal ceilings %h",
           u_dut.limit_bus.ceiling, u_dut.telem_bus.oc_active, u_dut.therm_bus.ceiling);
endfunction

// ----------------------------------------------------------------------------
// Registers at a pair end
// ----------------------------------------------------------------------------
// Read before the next settle point, so that no field moves in between
task automatic clb_check_registers();
  logic [31:0] data;
  bit [31:0] status;
  for (int n = 0; n < 2; n++) begin
    apb_read_ok(word(ADDR_CLIMB_BASE0, n), data);
    clb_compare($sformatf("CLIMB_BASE%0d", n), data, clb_model.base_word(n));
  end
  apb_read_ok(ADDR_CLIMB_STEP, data);
  clb_compare("CLIMB_STEP", data, clb_model.step_word());
  apb_read_ok(ADDR_CLIMB_STATUS, data);
  status = clb_model.status_word();
  clb_compare("CLIMB_STATUS", data, status);
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  clb_compare("CLIMB_PAIRS", data, clb_model.pairs_word());
  apb_read_ok(ADDR_PAIR_DISCARD, data);
  clb_compare("PAIR_DISCARD", data, clb_model.discard_count);
  for (int n = 0; n < 4; n++) begin
    apb_read_ok(word(ADDR_CLIMB_GT0, n), data);
    clb_compare($sformatf("CLIMB_GT%0d", n), data, clb_model.gradient_word(1'b0, n));
    apb_read_ok(word(ADDR_CLIMB_GP0, n), data);
    clb_compare($sformatf("CLIMB_GP%0d", n), data, clb_model.gradient_word(1'b1, n));
  end
  clb_register_checks++;
endtask

// Waits for pair ends, checking the registers at each
task automatic clb_run_pairs(input int count, input bit registers = 1'b1);
  repeat (count) begin
    @(clb_pair_done);
    if (registers) begin
      clb_check_registers();
    end
  end
endtask

// Returns at the end of the n-th microsecond tick from now
task automatic clb_wait_ticks(input int count);
  repeat (count) begin
    do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
  end
endtask

task automatic clb_wait_epochs(input int count);
  repeat (count) begin
    do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  end
endtask

// ============================================================================
// Setup
// ============================================================================
function automatic climb_config clb_default_config();
  climb_config cfg;
  cfg              = new();
  cfg.delta        = CLB_DELTA;
  cfg.step_min     = CLB_STEP_MIN;
  cfg.step_max     = CLB_STEP_MAX;
  cfg.filt_k       = CLB_FILT_K;
  cfg.settle_us    = CLB_SETTLE_US;
  cfg.t_shift      = CLB_T_SHIFT;
  cfg.p_shift      = CLB_P_SHIFT;
  cfg.lambda_shift = CLB_LAMBDA_POINT;
  cfg.dead_band    = CLB_DEAD_BAND;
  cfg.kappa        = CLB_KAPPA;
  cfg.seed         = clb_seed;
  return cfg;
endfunction

task automatic clb_write_config(input climb_config cfg);
  apb_write_ok(ADDR_CLIMB_CFG0, cfg.cfg0_word());
  apb_write_ok(ADDR_CLIMB_CFG1, cfg.cfg1_word());
  apb_write_ok(ADDR_CLIMB_CFG2, cfg.cfg2_word());
  apb_write_ok(ADDR_CLIMB_DEAD, cfg.dead_word());
  apb_write_ok(ADDR_CLIMB_CFG3, cfg.cfg3_word());
  apb_write_ok(ADDR_FMAX0, cfg.fmax_word(0));
  apb_write_ok(ADDR_FMAX1, cfg.fmax_word(1));
endtask

task automatic clb_write_mode(input int mode);
  apb_write_ok(ADDR_MODE, PWR_MODE_DROOP_BITS | 32'(mode));
endtask

// Limits of the climber tests: the scenario's caps with the climber's guard
// band and lambda range
function automatic void clb_limit_config();
  pwr_config_from_scenario();
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    pwr_cfg.guard[w] = pwr_cfg.limit[w] / CLB_GUARD_DIV;
  end
  pwr_cfg.lambda_shift = CLB_LIMIT_LAMBDA_SHIFT;
  pwr_cfg.lambda_min   = CLB_LAMBDA_MIN;
  pwr_cfg.lambda_max   = CLB_LAMBDA_MAX;
endfunction

// Fixed mode at start_code under the scenario's limits, then a commit into
// the climbing mode. The epoch count restarts at that commit.
task automatic clb_setup(input string scenario, input int mode, input int start_code,
                         input bit checks = 1'b1, input int step_max = CLB_STEP_MAX);
  load_scenario(scenario);
  set_max_cycles(longint'(u_plant.scenario_real("run_us", 3000.0)) * CYCLES_PER_US);
  pwr_align_samples();

  program_vf_tables(default_vf_table(), default_vf_table());
  pwr_arb_config(default_vf_table(), start_code);
  set_safe(FCODE_W'(PWR_SAFE_FCODE), VCODE_W'(PWR_SAFE_VCODE), VCODE_W'(PWR_SAFE_VCODE));

  clb_write_mode(MODE_FIXED);
  apb_write_ok(ADDR_TIMEBASE, (32'(CLB_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_FIXED0, {4{8'(start_code)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(start_code)}});
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL),
                               8'(PWR_LL_GUARD_U), 8'(PWR_LL_GUARD_C)});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));
  clb_cfg = clb_default_config();
  clb_cfg.mode     = mode;
  clb_cfg.step_max = step_max;
  clb_write_config(clb_cfg);

  // Proxy tables fitted to the plant, so that the power terms are the plant's
  prx_default_config();
  for (int k = 0; k < NUM_ACT; k++) begin
    apb_write_ok(word(ADDR_ACT_WEIGHT0, k), 32'(prx_fit_weight(k, prx_cfg.dyn_shift, 1.0)));
  end
  for (int i = 0; i < LEAK_V_POINTS; i++) begin
    for (int j = 0; j < LEAK_T_POINTS; j++) begin
      apb_write_ok(word(ADDR_LEAK0, 8 * i + j), 32'(prx_fit_leak(i, j, prx_cfg)));
    end
  end
  prx_write_config(prx_cfg);

  clb_limit_config();
  pwr_commit(pwr_cfg);

  pwr_monitor_on = 1'b1;
  pwr_enable();
  u_plant.u_invariants.arm();
  u_plant.start_phases();
  clb_check_on = checks;
  clb_enter_mode(mode);
endtask

// Every commit also restarts the limiter's windows, so the power model is
// staged with it
task automatic clb_commit();
  pwr_model.stage(pwr_cfg);
  commit_and_wait();
endtask

task automatic clb_enter_mode(input int mode);
  clb_write_mode(mode);
  clb_cfg.mode = mode;
  clb_commit();
  clb_epoch_index = 0;
  clb_sum_ops     = 0.0;
  clb_sum_energy  = 0.0;
  clb_sum_cycles  = 0;
endtask

// A test claims nothing unless the model was compared at enough pair ends
task automatic clb_finish_checks(input int min_pairs);
  if (clb_pairs_seen < min_pairs) begin
    error($sformatf("only %0d pairs ended, %0d needed", clb_pairs_seen, min_pairs));
  end
  if (clb_irq_seen != clb_model.irq_count) begin
    error($sformatf("%0d pair discard interrupts, model %0d", clb_irq_seen,
                    clb_model.irq_count));
  end
  note($sformatf("climber checks: %0d pairs, %0d register sets, %0d cycles, %0d mismatches",
                 clb_pairs_seen, clb_register_checks, clb_cycle_checks, clb_mismatches));
endtask

// ============================================================================
// Optimum table
// ============================================================================
typedef struct {
  bit  found;
  real tput;
  real power_w;
  real fcode [NUM_CLUSTERS];
} clb_optimum_t;

function automatic bit clb_close(input real a, input real b);
  real scale;
  scale = (a < 0.0 ? -a : a) + (b < 0.0 ? -b : b) + 1.0e-9;
  return ((a - b) < 0.0 ? (b - a) : (a - b)) <= 1.0e-6 * scale;
endfunction

// Value of a table column for this testbench and plant
function automatic bit clb_table_value(input string column, output real value);
  string     key;
  int        c;
  vf_table_t vf;
  vf  = default_vf_table();
  key = column.substr(0, column.len() - 2);
  c   = column.getc(column.len() - 1) - "0";
  case (column)
    "cap_w":          value = u_plant.scenario_real("cap_w", -1.0);
    "mid_w":          value = u_plant.scenario_real("mid_w", 5000.0);
    "slow_w":         value = u_plant.scenario_real("slow_w", 5000.0);
    "ilimit_a":       value = u_plant.scenario_real("ilimit_a", 409.5);
    "ceiling_cluster": value = u_plant.scenario_real("ceiling_cluster", -1.0);
    "ceiling_fcode":  value = u_plant.scenario_real("ceiling_fcode", 255.0);
    "uncore_w":       value = u_plant.uncore_power_w;
    "compute_base_w": value = u_plant.compute_base_w;
    "ambient_c":      value = u_plant.u_thermal.ambient_c;
    "rth_c_per_w":    value = u_plant.u_thermal.rth_c_per_w[0];
    "load_line_ohm":  value = lyr_plant_pkg::LOAD_LINE_OHM_COMPUTE;
    "vf_vcode_base":  value = real'(vf[0].vcode);
    "vf_vcode_step":  value = real'(vf[1].vcode) - real'(vf[0].vcode);
    "vf_fcode_base":  value = real'(vf[0].fcode);
    "vf_fcode_step":  value = real'(vf[1].fcode) - real'(vf[0].fcode);
    "ll_guard_c":     value = real'(PWR_LL_GUARD_C);
    "safe_fcode":     value = real'(PWR_SAFE_FCODE);
    default: begin
      if (c < 0 || c >= NUM_CLUSTERS) return 1'b0;
      case (key)
        "ceff":  value = u_plant.ceff_nf[c];
        "opc":   value = u_plant.ops_per_cycle[c];
        "mem":   value = u_plant.mem_ceiling[c];
        "leak":  value = u_plant.leak_w[c];
        "kv":    value = u_plant.leak_kv[c];
        "kt":    value = u_plant.leak_kt[c];
        default: return 1'b0;
      endcase
    end
  endcase
  return 1'b1;
endfunction

// The row of the scenario; every parameter must match the plant as loaded
task automatic clb_read_optimum(output clb_optimum_t result);
  int    fd;
  string line;
  string header [$];
  string fields [$];
  real   plant_value;
  real   table_value;
  result.found = 1'b0;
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
    if (fields[0] != u_plant.scenario_name) continue;
    if (fields.size() != header.size()) begin
      error($sformatf("optimum row %s has %0d fields, header %0d", fields[0], fields.size(),
                      header.size()));
      break;
    end
    result.found = 1'b1;
    for (int n = 1; n < header.size(); n++) begin
      table_value = fields[n].atoreal();
      case (header[n])
        "opt_tput":    result.tput = table_value;
        "opt_power_w": result.power_w = table_value;
        default: begin
          if (header[n].len() == 10 && header[n].substr(0, 8) == "opt_fcode") begin
            result.fcode[header[n].getc(9) - "0"] = table_value;
            continue;
          end
          if (header[n].len() >= 4 && header[n].substr(0, 3) == "opt_") begin
            continue;
          end
          if (!clb_table_value(header[n], plant_value)) begin
            error($sformatf("optimum table column %s is unknown", header[n]));
          end else if (!clb_close(plant_value, table_value)) begin
            error($sformatf("scenario %s: %s is %0g, optimum table row has %0g",
                            u_plant.scenario_name, header[n], plant_value, table_value));
          end
        end
      endcase
    end
    break;
  end
  $fclose(fd);
  if (!result.found) begin
    error($sformatf("optimum table has no row for scenario %s", u_plant.scenario_name));
  end
endtask

// ============================================================================
// Enables
// ============================================================================
// The bound checkers of the limiter, the proxy and the climber count
// flop-cycles with enables low while their measure flags are set, and each
// prints its own figure at the end of the run
localparam real CLB_ENABLE_TARGET = 90.0;

task automatic clb_measure_enables(input bit on);
  u_dut.u_limit.u_sva.measure_en = on;
  u_dut.u_proxy.u_sva.measure_en = on;
  u_dut.u_climb.u_sva.measure_en = on;
endtask

task automatic clb_check_enable(input string unit, input longint cycles, input longint low);
  real low_pct;
  if (cycles == 0) begin
    error($sformatf("%s checker measured no flop-cycles", unit));
    return;
  end
  low_pct = 100.0 * real'(low) / real'(cycles);
  note($sformatf("%s enables low for %0.2f%% of flop-cycles", unit, low_pct));
  if (low_pct < CLB_ENABLE_TARGET) begin
    error($sformatf("%s enables low for only %0.2f%% of flop-cycles", unit, low_pct));
  end
endtask

task automatic clb_check_enables();
  clb_check_enable("limiter", u_dut.u_limit.u_sva.flop_cycles, u_dut.u_limit.u_sva.flop_cycles_low);
  clb_check_enable("proxy", u_dut.u_proxy.u_sva.flop_cycles, u_dut.u_proxy.u_sva.flop_cycles_low);
  clb_check_enable("climber", u_dut.u_climb.u_sva.flop_cycles, u_dut.u_climb.u_sva.flop_cycles_low);
endtask

// ============================================================================
// Measurements
// ============================================================================
// Worst excess of the fast window over the cap, in percent, since the last
// clear. Kept at module level because a task may not write an automatic inout
// after a timing control.
real clb_worst_pct;

function automatic void clb_note_window();
  real pct;
  pct = 100.0 * real'(pwr_model.window[WIN_FAST] - pwr_model.cfg.limit[WIN_FAST]) /
        real'(pwr_model.cfg.limit[WIN_FAST]);
  if (pct > clb_worst_pct) clb_worst_pct = pct;
endfunction

// Mean plant throughput and power of the last whole pair that ends by the
// given epoch, with the registers checked at every pair end on the way
task automatic clb_pair_by_epoch(input int last_epoch, output real tput, output real power_w,
                                 input int enables_from = 0);
  fork
    begin
      while (clb_epoch_index + 2 <= last_epoch) begin
        if (enables_from > 0 && clb_epoch_index >= enables_from) clb_measure_enables(1'b1);
        @(clb_pair_tick);
      end
    end
    forever begin
      @(pwr_us_done);
      clb_note_window();
    end
    forever begin
      @(clb_pair_done);
      clb_check_registers();
    end
  join_any
  disable fork;
  @(posedge clk);
  if (enables_from > 0) begin
    clb_measure_enables(1'b0);
    clb_check_enables();
  end
  tput    = clb_last_pair_tput;
  power_w = clb_last_pair_power;
  note($sformatf("pair ending at epoch %0d: %0.1f ops/ns, %0.1f W", clb_last_pair_epoch, tput,
                 power_w));
endtask

// The pair that ends by target_epoch as in clb_pair_by_epoch, then the
// lowest of the pairs that end after target_epoch up to hold_epoch, with the
// registers checked at every pair end. A caller already past target_epoch
// gets its last pair as the first figure, and that pair counts among the
// later ones too.
real clb_hold_low;
int  clb_hold_pairs;

task automatic clb_pair_hold(input int target_epoch, input int hold_epoch, output real tput_at,
                             output real tput_low, output int pairs,
                             input int enables_from = 0);
  real power_w;
  clb_pair_by_epoch(target_epoch, tput_at, power_w, enables_from);
  clb_hold_low   = 1.0e12;
  clb_hold_pairs = 0;
  if (clb_last_pair_epoch > target_epoch) begin
    clb_hold_low   = tput_at;
    clb_hold_pairs = 1;
  end
  fork
    begin
      while (clb_epoch_index + 2 <= hold_epoch) begin
        @(clb_pair_tick);
        clb_hold_pairs++;
        if (clb_last_pair_tput < clb_hold_low) clb_hold_low = clb_last_pair_tput;
      end
    end
    forever begin
      @(pwr_us_done);
      clb_note_window();
    end
    forever begin
      @(clb_pair_done);
      clb_check_registers();
    end
  join_any
  disable fork;
  @(posedge clk);
  pairs    = clb_hold_pairs;
  tput_low = (pairs > 0) ? clb_hold_low : 0.0;
  note($sformatf("lowest of %0d pairs up to epoch %0d: %0.1f ops/ns", pairs, hold_epoch,
                 tput_low));
endtask

// The pair that ends by the target epoch and every later pair are held to
// the target
task automatic clb_judge_hold(input string name, input real optimum_tput, input real tput_at,
                              input real tput_low, input int pairs);
  real at_pct;
  real low_pct;
  at_pct  = 100.0 * tput_at / optimum_tput;
  low_pct = 100.0 * tput_low / optimum_tput;
  $display("METRIC %s_pct %0.2f %% target %0.0f", name, at_pct, CLB_OPT_TARGET);
  $display("METRIC %s_low_pct %0.2f %% target %0.0f", name, low_pct, CLB_OPT_TARGET);
  if (at_pct < CLB_OPT_TARGET) begin
    error($sformatf("%s: %0.2f%% of the optimum by epoch %0d", name, at_pct, CLB_OPT_EPOCHS));
  end
  if (pairs == 0) begin
    error($sformatf("%s: no pair ended after epoch %0d", name, CLB_OPT_EPOCHS));
  end else if (low_pct < CLB_OPT_TARGET) begin
    error($sformatf("%s: a pair after epoch %0d at %0.2f%% of the optimum", name,
                    CLB_OPT_EPOCHS, low_pct));
  end
endtask

function automatic int clb_table_top();
  vf_table_t vf;
  vf = default_vf_table();
  return int'(vf[VF_ENTRIES-1].fcode);
endfunction

// ============================================================================
// Target: 97 % of the optimum in every pair after epoch 60
// ============================================================================
// With enables set, the run measures the enable figures over its second
// half instead of the target, so that a missed target cannot hide them
task automatic test_climb_optimum(input string suffix, input bit enables = 1'b0);
  clb_optimum_t optimum;
  real          tput;
  real          tput_low;
  real          power_w;
  real          worst_pct;
  int           pairs;
  string        scenario;

  scenario = {"dv/tests/cases/climb_", suffix, ".scn"};
  load_scenario(scenario);
  clb_read_optimum(optimum);
  if (!optimum.found) return;

  clb_setup(scenario, MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_worst_pct = -100.0;
  if (enables) begin
    clb_pair_by_epoch(CLB_OPT_EPOCHS, tput, power_w, CLB_OPT_EPOCHS / 2);
    clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
    return;
  end
  clb_pair_hold(CLB_OPT_EPOCHS, CLB_OPT_HOLD_EPOCHS, tput, tput_low, pairs);
  worst_pct = (clb_worst_pct < 0.0) ? 0.0 : clb_worst_pct;
  note($sformatf("optimum %0.1f ops/ns at %0.1f W", optimum.tput, optimum.power_w));
  clb_judge_hold({"climb_opt_", suffix, clb_seed_tag}, optimum.tput, tput, tput_low, pairs);
  $display("METRIC climb_cap_excess_pct_%s%s %0.2f %% target %0.0f", suffix, clb_seed_tag,
           worst_pct, CLB_CAP_LIMIT);
  if (worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("%s: fast window %0.2f%% over the cap", suffix, worst_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// R13: from the lowest code with the largest step bound the field holds, the
// budget alone must keep the fast window within 2 % of the cap
task automatic test_climb_r13_step_bound(input string suffix);
  clb_optimum_t optimum;
  real          tput;
  real          power_w;
  real          worst_pct;
  string        scenario;

  scenario = {"dv/tests/cases/climb_", suffix, ".scn"};
  load_scenario(scenario);
  clb_read_optimum(optimum);
  if (!optimum.found) return;

  clb_setup(scenario, MODE_CLIMB, PWR_SAFE_FCODE, 1'b1, CLB_STEP_BOUND);
  clb_worst_pct = -100.0;
  clb_pair_by_epoch(CLB_OPT_EPOCHS, tput, power_w);
  worst_pct = (clb_worst_pct < 0.0) ? 0.0 : clb_worst_pct;
  $display("METRIC climb_r13_cap_excess_pct_%s %0.2f %% target %0.0f", suffix, worst_pct,
           CLB_CAP_LIMIT);
  note($sformatf("%0.2f%% of the optimum by epoch %0d", 100.0 * tput / optimum.tput,
                 CLB_OPT_EPOCHS));
  if (worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("%s: fast window %0.2f%% over the cap with STEP_MAX %0d", suffix, worst_pct,
                    CLB_STEP_BOUND));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Target: energy per operation on memory-bound clusters
// ============================================================================
// The fixed top point is measured first on the same plant, then the climber
// runs for 60 epochs and the last pair is measured
task automatic clb_measure(input int epochs, output real tput, output real joule_per_op);
  clb_sum_ops    = 0.0;
  clb_sum_energy = 0.0;
  clb_sum_cycles = 0;
  clb_wait_epochs(epochs);
  tput         = clb_sum_ops / real'(clb_sum_cycles);
  joule_per_op = clb_sum_energy / clb_sum_ops;
endtask

// A low start moves the fixed point down after the reference measurement, so
// that the climber starts from start_code instead of the top
task automatic clb_effic_run(input string scenario, input int start_code, output real saving_pct,
                             output real loss_pct);
  real fixed_tput;
  real fixed_energy;
  real tput;
  real power_w;
  int  top;

  top = clb_table_top();
  clb_setup(scenario, MODE_FIXED, top);
  clb_wait_epochs(6);
  clb_measure(10, fixed_tput, fixed_energy);
  if (start_code != top) begin
    apb_write_ok(ADDR_FIXED0, {4{8'(start_code)}});
    apb_write_ok(ADDR_FIXED1, {4{8'(start_code)}});
    clb_commit();
    clb_wait_epochs(4);
  end

  clb_enter_mode(MODE_EFFIC);
  clb_worst_pct = -100.0;
  clb_pair_by_epoch(CLB_OPT_EPOCHS, tput, power_w);
  saving_pct = 100.0 * (1.0 - (power_w / tput) / fixed_energy);
  loss_pct   = 100.0 * (1.0 - tput / fixed_tput);
  note($sformatf("fixed top point %0.1f ops/ns at %0.4f W per op/ns; climber %0.1f ops/ns at %0.1f W",
                 fixed_tput, fixed_energy, tput, power_w));
endtask

// R14: the same target from the top point and from a low start
task automatic test_climb_effic_target(input bit low_start = 1'b0);
  real   saving_pct;
  real   loss_pct;
  string tag;
  tag = low_start ? "_low" : "";
  clb_effic_run("dv/tests/cases/climb_effic.scn", low_start ? PWR_SAFE_FCODE + 16 : clb_table_top(),
                saving_pct, loss_pct);
  tag = {tag, clb_seed_tag};
  $display("METRIC climb_effic_energy_saving_pct%s %0.2f %% target %0.0f", tag, saving_pct,
           CLB_SAVING_TARGET);
  $display("METRIC climb_effic_tput_loss_pct%s %0.2f %% target %0.0f", tag, loss_pct,
           CLB_LOSS_LIMIT);
  if (saving_pct < CLB_SAVING_TARGET) begin
    error($sformatf("energy per operation only %0.2f%% below the fixed top point", saving_pct));
  end
  if (loss_pct > CLB_LOSS_LIMIT) begin
    error($sformatf("throughput %0.2f%% below the fixed top point", loss_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// R6: every memory-bound cluster parks with its down half at or above its
// knee and no more than one smallest step above it
task automatic test_climb_r6_effic_knee();
  real saving_pct;
  real loss_pct;
  int  knee;
  int  delta;
  int  parked;
  int  down;
  clb_effic_run("dv/tests/cases/climb_r6.scn", clb_table_top(), saving_pct, loss_pct);
  note($sformatf("energy saving %0.2f%%, throughput loss %0.2f%%", saving_pct, loss_pct));
  knee   = int'(CLB_MEMORY_KNEE);
  delta  = clb_cfg.delta;
  parked = 0;
  clb_read_bases();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    down = clb_base[c] - delta;
    if (down >= knee && down <= knee + CLB_STEP_MIN * delta) begin
      parked++;
    end else begin
      error($sformatf("cluster %0d parked at base %0d (down half %0d), knee at code %0d", c,
                      clb_base[c], down, knee));
    end
  end
  $display("METRIC climb_r6_parked_clusters%s %0d clusters target %0d", clb_seed_tag, parked,
           NUM_CLUSTERS);
  if (loss_pct > CLB_LOSS_LIMIT) begin
    error($sformatf("throughput %0.2f%% below the fixed top point", loss_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Design review cases
// ============================================================================
// R1: with no ceiling the base holds at the top over 30 pairs, then a lower
// FMAX and a cap each pull it down at the next pair end
task automatic test_climb_r1_no_drift();
  int          top;
  int          lowest [NUM_CLUSTERS];
  int          drifted;
  power_config capped;

  top = clb_table_top();
  clb_setup("dv/tests/cases/climb_nocap.scn", MODE_CLIMB, top - 20);
  clb_run_pairs(8);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    lowest[c] = 255;
  end
  repeat (30) begin
    clb_run_pairs(1);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_model.base[c] < lowest[c]) lowest[c] = clb_model.base[c];
    end
  end
  drifted = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (lowest[c] != top) begin
      error($sformatf("cluster %0d base fell to %0d with no ceiling, top %0d", c, lowest[c],
                      top));
      drifted++;
    end
  end
  $display("METRIC climb_r1_drifted_clusters %0d clusters target 0", drifted);

  // Firmware maximum
  clb_cfg.fmax[0] = top - 40;
  clb_cfg.fmax[5] = top - 13;
  clb_write_config(clb_cfg);
  clb_commit();
  clb_run_pairs(2);
  if (clb_model.base[0] != top - 40 || clb_model.base[5] != top - 13) begin
    error($sformatf("bases %0d and %0d not pulled down to FMAX", clb_model.base[0],
                    clb_model.base[5]));
  end

  // Limiter ceiling
  capped = pwr_cfg.copy();
  capped.limit[WIN_FAST] = pwr_model.total_pwr * 3 / 4;
  capped.guard[WIN_FAST] = capped.limit[WIN_FAST] / CLB_GUARD_DIV;
  pwr_write_limits(capped);
  pwr_cfg = capped;
  clb_commit();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    lowest[c] = 255;
  end
  repeat (6) begin
    clb_run_pairs(1);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_model.base[c] < lowest[c]) lowest[c] = clb_model.base[c];
    end
  end
  for (int c = 1; c < NUM_CLUSTERS; c++) begin
    if (lowest[c] >= top - 13) begin
      error($sformatf("cluster %0d base never pulled down by the limiter ceiling (lowest %0d)",
                      c, lowest[c]));
    end
  end
  clb_finish_checks(45);
endtask

// R2: steady compute- and memory-bound clusters keep every pair
task automatic test_climb_r2_steady_keeps_pairs();
  int flagged;
  clb_setup("dv/tests/cases/climb_r2.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(24);
  flagged = 0;
  foreach (clb_model.records[n]) begin
    flagged += $countones(clb_model.records[n].flagged_halves | clb_model.records[n].flagged_pair);
  end
  $display("METRIC climb_r2_steady_flags %0d clusters target 0", flagged);
  if (flagged != 0 || clb_model.discard_count != 0) begin
    error($sformatf("%0d cluster flags and %0d discards on a steady workload", flagged,
                    clb_model.discard_count));
  end
  clb_finish_checks(24);
endtask

// R7: from the lowest code to the top within 12 pairs
task automatic test_climb_r7_range();
  int top;
  int pairs_needed;
  top = clb_table_top();
  clb_setup("dv/tests/cases/climb_nocap.scn", MODE_CLIMB, PWR_SAFE_FCODE);
  pairs_needed = -1;
  for (int n = 1; n <= CLB_RANGE_PAIRS + 4 && pairs_needed < 0; n++) begin
    bit all_top;
    clb_run_pairs(1);
    all_top = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_model.base[c] != top) all_top = 1'b0;
    end
    // The first pair end after the start only pulls down
    if (all_top) pairs_needed = clb_model.pairs;
  end
  $display("METRIC climb_r7_range_pairs%s %0d pairs target %0d", clb_seed_tag,
           pairs_needed < 0 ? 99 : pairs_needed, CLB_RANGE_PAIRS);
  if (pairs_needed < 0 || pairs_needed > CLB_RANGE_PAIRS) begin
    error($sformatf("climb across the range took %0d pairs", pairs_needed));
  end
  clb_finish_checks(CLB_RANGE_PAIRS / 2);
endtask

// ============================================================================
// Entries, crossings and faults
// ============================================================================
// Entry of a code in the test table, as the arbiter finds it
function automatic int clb_entry_of(input int code);
  vf_table_t vf;
  vf = default_vf_table();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    if (int'(vf[i].vcode) + PWR_LL_GUARD_C <= 255 && int'(vf[i].fcode) >= code) return i;
  end
  return VF_ENTRIES - 1;
endfunction

function automatic int clb_entry_top(input int entry);
  vf_table_t vf;
  vf = default_vf_table();
  return int'(vf[entry].fcode);
endfunction

// The checks below judge the design's own base codes, read over APB; the
// scoreboard compares them with the model separately
int clb_base [NUM_CLUSTERS];

task automatic clb_read_bases();
  logic [31:0] data;
  for (int n = 0; n < 2; n++) begin
    apb_read_ok(word(ADDR_CLIMB_BASE0, n), data);
    for (int k = 0; k < 4; k++) clb_base[4*n+k] = int'(data[8*k+:8]);
  end
endtask

function automatic int clb_highest_base();
  int highest;
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (clb_base[c] > highest) highest = clb_base[c];
  end
  return highest;
endfunction

// Pair entry and budget flag of the present pair
task automatic clb_read_pair_state(output int entry, output bit budget_cut, output bit [7:0] parked);
  logic [31:0] data;
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  entry      = int'(data[CLB_PAIRS_ENTRY_LSB+:5]);
  budget_cut = data[CLB_PAIRS_BUDGET_CUT];
  apb_read_ok(ADDR_CLIMB_STATUS, data);
  parked = data[CLB_STATUS_PARKED_LSB+:8];
  clb_read_bases();
endtask

// Pair ends with the fast window watched
task automatic clb_watch_pairs(input int count);
  fork
    clb_run_pairs(count);
    forever begin
      @(pwr_us_done);
      clb_note_window();
    end
  join_any
  disable fork;
endtask

// A new fast-window cap, committed at the next epoch tick
task automatic clb_cut_cap(input real cap_w);
  power_config cut;
  cut = pwr_cfg.copy();
  cut.limit[WIN_FAST] = pwr_units(cap_w);
  cut.guard[WIN_FAST] = cut.limit[WIN_FAST] / CLB_GUARD_DIV;
  pwr_write_limits(cut);
  pwr_model.stage(cut);
  pwr_cfg = cut;
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
endtask

// Several clusters tied at an entry top: the park scenario's optimum holds
// all eight at the top of one entry with power to spare, and no crossing may
// take them past it
task automatic test_climb_tied_top();
  clb_optimum_t optimum;
  int           entry;
  int           expected_entry;
  bit           budget_cut;
  bit [7:0]     parked;
  bit [7:0]     at_top;
  real          worst_pct;

  load_scenario("dv/tests/cases/climb_park.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  expected_entry = clb_entry_of(int'(optimum.fcode[0]));
  clb_setup("dv/tests/cases/climb_park.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_worst_pct = -100.0;
  clb_watch_pairs(CLB_OPT_EPOCHS / 2 - 4);
  at_top = 8'hFF;
  repeat (4) begin
    clb_watch_pairs(1);
    clb_read_pair_state(entry, budget_cut, parked);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_base[c] != clb_entry_top(expected_entry)) at_top[c] = 1'b0;
    end
    if (entry != expected_entry) begin
      error($sformatf("pair entry %0d, the optimum's entry is %0d", entry, expected_entry));
    end
  end
  worst_pct = (clb_worst_pct < 0.0) ? 0.0 : clb_worst_pct;
  $display("METRIC climb_tied_top_clusters %0d clusters target %0d", $countones(at_top),
           NUM_CLUSTERS);
  $display("METRIC climb_tied_top_cap_excess_pct %0.2f %% target %0.0f", worst_pct,
           CLB_CAP_LIMIT);
  if (at_top != 8'hFF) begin
    error($sformatf("clusters %02h left the top of entry %0d (code %0d)", ~at_top, expected_entry,
                    clb_entry_top(expected_entry)));
  end
  if (worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap", worst_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// A crossing refused for the budget: in the high heterogeneous scenario the
// compute-bound clusters reach the top of an entry, and every step into the
// next entry costs more than the headroom. The first climb may cross into
// entry 24 above the optimum's entry 23 while the budget still fits, and
// nothing in the rules takes the rail back down while the top clusters ask
// up, so the entry is not held to the optimum's. Entry 24 holds up to 98.4 %
// of the optimum and every entry above it less, so once refused, the crossing
// must stay refused, and every pair after epoch 60 must still reach 97 %.
task automatic test_climb_crossing_refused();
  clb_optimum_t optimum;
  int           optimum_entry;
  int           refused_entry;
  int           entry;
  int           refusals;
  int           risen;
  int           highest;
  bit           budget_cut;
  bit [7:0]     parked;
  real          worst_pct;
  real          tput;
  real          tput_low;
  int           pairs;

  load_scenario("dv/tests/cases/climb_hetero_hi.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  highest = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(optimum.fcode[c]) > highest) highest = int'(optimum.fcode[c]);
  end
  optimum_entry = clb_entry_of(highest);
  clb_setup("dv/tests/cases/climb_hetero_hi.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_worst_pct = -100.0;
  clb_watch_pairs(CLB_OPT_EPOCHS / 2 - 8);
  refusals      = 0;
  risen         = 0;
  refused_entry = -1;
  repeat (8) begin
    clb_watch_pairs(1);
    clb_read_pair_state(entry, budget_cut, parked);
    if (refused_entry >= 0 && entry > refused_entry) begin
      risen++;
      error($sformatf("pair entry %0d after the crossing out of entry %0d was refused", entry,
                      refused_entry));
    end
    if (clb_highest_base() == clb_entry_top(entry) && (budget_cut || parked != 0)) begin
      refusals++;
      if (refused_entry < 0) refused_entry = entry;
    end
  end
  $display("METRIC climb_crossing_refusals %0d pairs target 1", refusals);
  $display("METRIC climb_crossing_refused_entry %0d entry target %0d", refused_entry,
           optimum_entry);
  if (refusals == 0) begin
    error("no step across the entry top was refused in 8 pairs at the top of the entry");
  end
  clb_pair_hold(CLB_OPT_EPOCHS, CLB_OPT_HOLD_EPOCHS, tput, tput_low, pairs);
  clb_judge_hold("climb_crossing_refused", optimum.tput, tput, tput_low, pairs);
  worst_pct = (clb_worst_pct < 0.0) ? 0.0 : clb_worst_pct;
  if (worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the cap", worst_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// A crossing down after a cap cut: the bases leave the entry they climbed to,
// and once the limiter has had two fast windows the window stays within 2 %
// of the new cap
task automatic test_climb_cap_cut_down(input real cut_w = 180.0);
  int       entry_before;
  int       entry;
  bit       budget_cut;
  bit [7:0] parked;
  real      worst_pct;

  clb_setup("dv/tests/cases/climb_compute_hi.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_run_pairs(CLB_OPT_EPOCHS / 2 - 6);
  clb_read_pair_state(entry_before, budget_cut, parked);
  clb_cut_cap(cut_w);
  note($sformatf("cap cut to %0.0f W in pair entry %0d", cut_w, entry_before));
  wait_us(int'(2.0 * CLB_FAST_TAU_US) + CLB_EPOCH_US);
  clb_worst_pct = -100.0;
  clb_watch_pairs(10);
  clb_read_pair_state(entry, budget_cut, parked);
  worst_pct = (clb_worst_pct < 0.0) ? 0.0 : clb_worst_pct;
  $display("METRIC climb_cap_cut_entry_drop %0d entries target 1", entry_before - entry);
  $display("METRIC climb_cap_cut_excess_pct %0.2f %% target %0.0f", worst_pct, CLB_CAP_LIMIT);
  if (entry >= entry_before) begin
    error($sformatf("pair entry %0d after the cap cut, %0d before", entry, entry_before));
  end
  if (clb_highest_base() > clb_entry_top(entry)) begin
    error($sformatf("base %0d above the top of the pair entry %0d", clb_highest_base(), entry));
  end
  if (worst_pct > CLB_CAP_LIMIT) begin
    error($sformatf("fast window %0.2f%% over the new cap", worst_pct));
  end
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 2);
endtask

// A ceiling active at the pair's entry: a cap cut lands inside a pair, so the
// limiter ceiling is active at the next pair tick. The bases are pulled down
// to it there and the new pair's entry is the one their highest needs.
task automatic test_climb_ceiling_at_entry();
  logic [31:0] data;
  int          ceiling;
  int          entry;
  bit          budget_cut;
  bit [7:0]    parked;
  bit          seen;

  clb_setup("dv/tests/cases/climb_compute_hi.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_run_pairs(CLB_OPT_EPOCHS / 2 - 8);
  @(clb_mid_tick);
  clb_cut_cap(0.85 * u_plant.scenario_real("cap_w", 240.0));
  seen = 1'b0;
  repeat (3) begin
    @(clb_pair_tick);
    apb_read_ok(ADDR_CEILING, data);
    if (data[8] && !seen) begin
      seen    = 1'b1;
      ceiling = int'(data[7:0]);
      clb_run_pairs(1);
      clb_read_pair_state(entry, budget_cut, parked);
      note($sformatf("ceiling %0d at the pair tick, highest base %0d, pair entry %0d", ceiling,
                     clb_highest_base(), entry));
      if (clb_highest_base() > ceiling) begin
        error($sformatf("base %0d above the ceiling %0d at the pair end", clb_highest_base(),
                        ceiling));
      end
      if (entry != clb_entry_of(clb_highest_base())) begin
        error($sformatf("pair entry %0d, the highest base %0d needs entry %0d", entry,
                        clb_highest_base(), clb_entry_of(clb_highest_base())));
      end
    end
  end
  $display("METRIC climb_ceiling_at_entry_seen %0d pairs target 1", seen);
  if (!seen) begin
    error("the limiter ceiling was not active at a pair tick after the cap cut");
  end
  clb_run_pairs(4);
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 8);
endtask

// R16: a clock timeout during a crossing down. A cap cut takes the bases down
// an entry while one cluster's clock never acknowledges, so the sequencer
// holds that cluster at its higher code. The pair entry then follows the held
// code, and once the limiter ceiling has let go the other seven clusters must
// keep being measured and stepping as the step rule directs. A cluster that
// sits in the dead band takes no step, so the steps are judged pair by pair
// against the model, not by a fixed count.
task automatic test_climb_r16_fault_down();
  logic [31:0] irq_status;
  int          entry;
  int          measured_pairs;
  int          first;
  int          others_before [NUM_CLUSTERS];
  bit          budget_cut;
  bit [7:0]    parked;
  bit [7:0]    others;
  bit [7:0]    stepped;
  bit [7:0]    model_stepped;

  clb_setup("dv/tests/cases/climb_compute_hi.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  clb_run_pairs(CLB_OPT_EPOCHS / 2 - 10);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
  clb_block_ack(CLB_FAULTED_CLUSTER);
  clb_cut_cap(0.85 * u_plant.scenario_real("cap_w", 240.0));
  clb_run_pairs(4);
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_BIT_CLK_FAULT]) begin
    error($sformatf("cluster %0d raised no clock fault", CLB_FAULTED_CLUSTER));
  end
  clb_read_pair_state(entry, budget_cut, parked);
  note($sformatf("pair entry %0d, highest base %0d, faulted cluster's base %0d", entry,
                 clb_highest_base(), clb_base[CLB_FAULTED_CLUSTER]));

  others  = ~(8'h1 << CLB_FAULTED_CLUSTER);
  stepped = '0;
  first   = clb_model.records.size();
  repeat (8) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) others_before[c] = clb_base[c];
    clb_run_pairs(1);
    clb_read_bases();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_base[c] != others_before[c]) stepped[c] = 1'b1;
    end
  end

  // Steps the model predicts for the same pairs
  measured_pairs = 0;
  model_stepped  = '0;
  for (int n = first; n < clb_model.records.size(); n++) begin
    if ((clb_model.records[n].measured & others) == others) measured_pairs++;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (clb_model.records[n].base_after[c] != clb_model.records[n].base_before[c]) begin
        model_stepped[c] = 1'b1;
      end
    end
  end
  $display("METRIC climb_r16_measured_pairs %0d pairs target 6", measured_pairs);
  $display("METRIC climb_r16_stepped_clusters %0d clusters target %0d",
           $countones(stepped & others), $countones(model_stepped & others));
  if (measured_pairs < 6) begin
    error($sformatf("the other seven clusters were all measured in only %0d of 8 pairs",
                    measured_pairs));
  end
  if ((stepped & others) != (model_stepped & others)) begin
    error($sformatf("clusters %02h of the other seven stepped in 8 pairs, model %02h",
                    stepped & others, model_stepped & others));
  end
  if ((model_stepped & others) == 0) begin
    error("none of the other seven clusters stepped in 8 pairs");
  end

  clb_release_ack(CLB_FAULTED_CLUSTER);
  apb_write_ok(ADDR_FAULT_CLEAR, 32'h1);
  clb_run_pairs(2);
  clb_finish_checks(CLB_OPT_EPOCHS / 2 - 4);
endtask

// ============================================================================
// Corner case: a phase change between the two halves of a pair
// ============================================================================
// The scenario's phases are held and applied at offset_us from the mid tick
// of a pair (-1 is the last microsecond of the + half)
task automatic test_climb_phase_change(input int offset_us);
  int          number;
  int          gt_before [NUM_CLUSTERS];
  bit [7:0]    changed;
  climb_pair_record record;
  logic [31:0] irq_status;

  clb_setup("dv/tests/cases/climb_phase.scn", MODE_CLIMB, PWR_SAFE_FCODE + 60);
  u_plant.phases_held = 1'b1;
  changed = 0;
  foreach (u_plant.phases[n]) begin
    changed[u_plant.phases[n].cluster] = 1'b1;
  end
  clb_run_pairs(10);
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);

  // Place the change
  // The pair that starts at this tick is the one after the pair it ends
  @(clb_pair_tick);
  number = clb_model.pairs + 2;
  if (offset_us < 0) begin
    clb_wait_ticks(CLB_EPOCH_US + offset_us);
  end else begin
    @(clb_mid_tick);
    clb_wait_ticks(offset_us);
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    gt_before[c] = clb_model.gt[c];
  end
  u_plant.apply_phases_at(u_plant.phases[0].at_us);
  note($sformatf("phase change at %0d us from the mid tick of pair %0d", offset_us, number));

  clb_run_pairs(1);
  record = clb_model.records[$];
  if (record.number != number) begin
    error($sformatf("pair %0d ended, expected %0d", record.number, number));
  end
  note($sformatf("pair %0d: measured %02h, flagged %02h/%02h, changed %02h", record.number,
                 record.measured, record.flagged_halves, record.flagged_pair, changed));
  if (((record.flagged_halves | record.flagged_pair) & changed & record.measured) !=
      (changed & record.measured) || (changed & record.measured) == 0) begin
    error($sformatf("flagged %02h, changed and measured clusters %02h", record.flagged_halves |
                    record.flagged_pair, changed & record.measured));
  end
  if (((record.flagged_halves | record.flagged_pair) & ~changed & record.measured) != 0) begin
    error($sformatf("steady clusters flagged: %02h", (record.flagged_halves |
                    record.flagged_pair) & ~changed));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (changed[c] && record.gt[c] != gt_before[c]) begin
      error($sformatf("cluster %0d filter moved on a discarded pair", c));
    end
  end
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (!irq_status[IRQ_PAIR_DISCARD]) begin
    error("IRQ_STATUS.PAIR_DISCARD not set by the phase change");
  end
  clb_run_pairs(4);
  clb_finish_checks(15);
endtask

// ============================================================================
// Commits, modes, faults and reset
// ============================================================================
// The acknowledge is masked only while it is low and unmasked only while the
// request is high, so that the controller never sees an acknowledge it has
// already taken fall early. A faulted channel keeps its request high, so the
// late acknowledge then completes the handshake.
task automatic clb_block_ack(input int cluster);
  do @(negedge clk); while (freq_ack[cluster] !== 1'b0 || plant_freq_ack[cluster] !== 1'b0);
  freq_ack_block[cluster] = 1'b1;
  @(posedge clk);
endtask

task automatic clb_release_ack(input int cluster);
  longint deadline;
  bit     raised;
  deadline = cycle_count + 4 * CLB_EPOCH_US * CYCLES_PER_US;
  do @(negedge clk); while (freq_req[cluster] !== 1'b1 && cycle_count < deadline);
  raised = (freq_req[cluster] === 1'b1);
  freq_ack_block[cluster] = 1'b0;
  @(posedge clk);
  if (!raised) begin
    error($sformatf("cluster %0d raised no request while its acknowledge was blocked",
                    cluster));
  end
endtask

// Lands the commit on the next tick of the given kind, written half an epoch
// before it
task automatic clb_commit_at(input bit mid);
  if (mid) @(clb_pair_tick);
  else @(clb_mid_tick);
  wait_us(CLB_EPOCH_US / 2);
  pwr_model.stage(pwr_cfg);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  if (mid) @(clb_mid_tick);
  else @(clb_pair_tick);
endtask

task automatic test_climb_commit_in_pair();
  logic [31:0] data;
  int          discards;
  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(6);

  // Inside the pair: discarded for all
  discards = clb_model.discard_count;
  clb_cfg.dead_band = 2;
  clb_write_config(clb_cfg);
  clb_commit_at(1'b1);
  clb_run_pairs(1);
  if (clb_model.discarded != 8'hFF || clb_model.discard_count != discards + 1) begin
    error($sformatf("commit inside a pair: discarded %02h, count %0d", clb_model.discarded,
                    clb_model.discard_count));
  end

  // At the pair tick: kept
  discards = clb_model.discard_count;
  clb_cfg.filt_k = 1;
  clb_write_config(clb_cfg);
  clb_commit_at(1'b0);
  clb_run_pairs(1);
  if (clb_model.records[$].commit_inside) begin
    error("commit at the pair tick taken as inside the pair");
  end

  // Change between the climbing modes inside a pair
  clb_write_mode(MODE_EFFIC);
  clb_commit_at(1'b1);
  clb_run_pairs(3);
  clb_write_mode(MODE_CLIMB);
  clb_commit_at(1'b0);
  clb_run_pairs(3);

  // Leave and enter again
  clb_write_mode(MODE_FIXED);
  clb_commit_at(1'b1);
  clb_wait_epochs(3);
  apb_read_ok(ADDR_CLIMB_STATUS, data);
  clb_compare("CLIMB_STATUS while idle", data, clb_model.status_word());
  clb_write_mode(MODE_CLIMB);
  clb_commit_at(1'b1);
  clb_run_pairs(4);
  if (clb_model.starts < 2) begin
    error($sformatf("climber started %0d times", clb_model.starts));
  end
  clb_finish_checks(16);
endtask

// A faulted clock leaves its cluster out of every pair; a safe point and a
// disable in mid computation stop the climber
task automatic test_climb_clock_fault();
  logic [31:0] data;
  int          skipped;
  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(4);
  clb_block_ack(3);
  clb_run_pairs(6);
  skipped = 0;
  for (int n = clb_model.records.size() - 4; n < clb_model.records.size(); n++) begin
    if (clb_model.records[n].skipped[3]) skipped++;
  end
  if (skipped != 4) begin
    error($sformatf("faulted cluster left out of %0d of the last 4 pairs", skipped));
  end
  clb_release_ack(3);
  apb_write_ok(ADDR_FAULT_CLEAR, 32'h1);
  clb_run_pairs(3);

  // Safe point in mid computation
  @(clb_pair_tick);
  wait_cycles(200);
  apb_read_ok(ADDR_CTRL, data);
  apb_write_ok(ADDR_CTRL, data | (32'h1 << CTRL_SAFE_REQ));
  clb_wait_epochs(3);
  apb_write_ok(ADDR_CTRL, data & ~(32'h1 << CTRL_SAFE_REQ));
  clb_run_pairs(4);
  clb_finish_checks(15);
endtask

// Reset of the block in mid computation, an access in the first cycle after
// it, and a climb from scratch
task automatic test_climb_reset_mid_pair();
  logic [31:0] data;
  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(4);
  @(clb_pair_tick);
  wait_cycles(180);
  clb_check_on   = 1'b0;
  pwr_monitor_on = 1'b0;
  reset_dut(RESET_CYCLES);
  apb_read_ok(ADDR_CLIMB_BASE0, data);
  clb_compare("CLIMB_BASE0 after reset", data, 0);
  apb_read_ok(ADDR_CLIMB_STATUS, data);
  clb_compare("CLIMB_STATUS after reset", data, 0);
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  clb_compare("CLIMB_PAIRS after reset", data, 0);
  clb_pairs_seen = 0;
  clb_irq_seen   = 0;
  pwr_running    = 1'b0;
  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(6);
  clb_finish_checks(6);
endtask

// ============================================================================
// Random
// ============================================================================
// Random workloads, cap and workload steps, commits inside pairs, clock
// faults and a reset under traffic, from a random start state
task automatic test_climb_random(input int seed);
  int          steps;
  int          choice;
  int          cluster;
  power_config stepped;
  logic [31:0] data;

  void'($urandom(seed));
  clb_setup("dv/tests/cases/climb_random.scn", MODE_CLIMB,
            PWR_SAFE_FCODE + $urandom_range(120));
  steps = 8 + $urandom_range(4);
  for (int n = 0; n < steps; n++) begin
    clb_run_pairs(1 + $urandom_range(2));
    choice = $urandom_range(5);
    case (choice)
      0: begin
        stepped = pwr_cfg.copy();
        stepped.limit[WIN_FAST] = int'(real'(pwr_cfg.limit[WIN_FAST]) *
                                       (0.8 + real'($urandom_range(40)) / 100.0));
        stepped.guard[WIN_FAST] = stepped.limit[WIN_FAST] / CLB_GUARD_DIV;
        pwr_write_limits(stepped);
        pwr_model.stage(stepped);
        pwr_cfg = stepped;
        apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
        note("cap step");
      end
      1: begin
        cluster = $urandom_range(NUM_CLUSTERS - 1);
        if ($urandom_range(1) == 0) begin
          u_plant.set_workload(cluster, "compute", 6.0 + real'($urandom_range(40)) / 10.0,
                               1024.0, 1.0e6, 1.0, 3.0, 0.01);
        end else begin
          u_plant.set_workload(cluster, "memory", 6.0 + real'($urandom_range(40)) / 10.0,
                               1024.0, 1000.0 + real'($urandom_range(1000)), 1.0, 3.0, 0.01);
        end
        note($sformatf("workload step on cluster %0d", cluster));
      end
      2: begin
        clb_cfg.seed = $urandom_range(16'hFFFF);
        clb_cfg.dead_band = $urandom_range(3);
        clb_write_config(clb_cfg);
        clb_commit_at($urandom_range(1));
        note("commit");
      end
      3: begin
        cluster = $urandom_range(NUM_CLUSTERS - 1);
        clb_block_ack(cluster);
        clb_run_pairs(2);
        clb_release_ack(cluster);
        apb_write_ok(ADDR_FAULT_CLEAR, 32'h1);
        note($sformatf("clock fault on cluster %0d", cluster));
      end
      4: begin
        clb_write_mode($urandom_range(1) ? MODE_EFFIC : MODE_CLIMB);
        clb_commit_at($urandom_range(1));
        note("mode commit");
      end
      default: begin
        if (n == steps / 2) begin
          @(clb_pair_tick);
          wait_cycles($urandom_range(600));
          clb_check_on   = 1'b0;
          pwr_monitor_on = 1'b0;
          reset_dut(RESET_CYCLES);
          apb_read_ok(ADDR_CLIMB_STATUS, data);
          clb_compare("CLIMB_STATUS after reset", data, 0);
          pwr_running = 1'b0;
          clb_setup("dv/tests/cases/climb_random.scn", MODE_CLIMB,
                    PWR_SAFE_FCODE + $urandom_range(120));
          note("reset under traffic");
        end
      end
    endcase
  end
  clb_run_pairs(2);
  clb_finish_checks(8);
endtask

// ============================================================================
// Dispatch
// ============================================================================
// A trailing _seed2 or _seed3 picks the LFSR seed and is then dropped
function automatic string clb_take_seed(input string name);
  int length;
  int index;
  length = name.len();
  if (length > 6 && name.substr(length - 6, length - 2) == "_seed") begin
    index = name.getc(length - 1) - "1";
    if (index >= 1 && index < $size(CLB_SEEDS)) begin
      clb_seed     = CLB_SEEDS[index];
      clb_seed_tag = name.substr(length - 6, length - 1);
      return name.substr(0, length - 7);
    end
  end
  return name;
endfunction

task automatic run_climb_test(input string full_name, output bit found);
  string name;
  name  = clb_take_seed(full_name);
  found = 1'b1;
  if (name.len() > 10 && name.substr(0, 9) == "climb_opt_") begin
    test_climb_optimum(name.substr(10, name.len() - 1));
    return;
  end
  if (name.len() > 10 && name.substr(0, 9) == "climb_r13_") begin
    test_climb_r13_step_bound(name.substr(10, name.len() - 1));
    return;
  end
  case (name)
    "climb_effic_target":          test_climb_effic_target();
    "climb_effic_target_low":      test_climb_effic_target(1'b1);
    "climb_r6_effic_knee":         test_climb_r6_effic_knee();
    "climb_enable_fraction":       test_climb_optimum("compute_lo", 1'b1);
    "climb_r1_no_drift":           test_climb_r1_no_drift();
    "climb_r2_steady_keeps_pairs": test_climb_r2_steady_keeps_pairs();
    "climb_r7_range":              test_climb_r7_range();
    "climb_r16_fault_down":        test_climb_r16_fault_down();
    "climb_tied_top":              test_climb_tied_top();
    "climb_crossing_refused":      test_climb_crossing_refused();
    "climb_cap_cut_down":          test_climb_cap_cut_down();
    "climb_ceiling_at_entry":      test_climb_ceiling_at_entry();
    "climb_phase_at_mid":          test_climb_phase_change(0);
    "climb_phase_before_mid":      test_climb_phase_change(-1);
    "climb_phase_after_mid":       test_climb_phase_change(1);
    "climb_commit_in_pair":        test_climb_commit_in_pair();
    "climb_clock_fault":           test_climb_clock_fault();
    "climb_reset_mid_pair":        test_climb_reset_mid_pair();
    "climb_random_1":              test_climb_random(1);
    "climb_random_2":              test_climb_random(2);
    "climb_random_3":              test_climb_random(3);
    default:                       found = 1'b0;
  endcase
endtask
