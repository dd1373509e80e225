// ============================================================================
// tb_dvfs_tests.svh : sequencer unit tests
// ============================================================================

localparam int SETTLE_LIMIT = 400_000;

task automatic start_running();
  table_to_invariants();
  push_config();
  reset_dut(8);
  enable_and_wait_running(400_000);
endtask

task automatic set_fixed_all(input int code);
  for (int c = 0; c < NUM_CLUSTERS; c++) cfg.fixed[c] = code;
  push_config();
endtask

// ----------------------------------------------------------------------------
// Directed
// ----------------------------------------------------------------------------
task automatic test_basic();
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("start-up");

  set_fixed_all(160);
  wait_settled(SETTLE_LIMIT);
  check_settled("raise to 160");

  set_fixed_all(70);
  wait_settled(SETTLE_LIMIT);
  check_settled("lower to 70");

  for (int c = 0; c < NUM_CLUSTERS; c++) cfg.fixed[c] = 50 + 20 * c;
  push_config();
  wait_settled(SETTLE_LIMIT);
  check_settled("spread");

  if (seq.count(SEQ_REG_ISSUE, RAIL_COMPUTE) < 3) error("compute rail moved fewer than 3 times");
endtask

// One lost ack: the same code is issued again after the timeout
task automatic test_reg_retry();
  int retries_before;
  start_running();
  wait_settled(SETTLE_LIMIT);
  retries_before = int'(stat_bus.reg_retry_count[RAIL_COMPUTE]);
  u_reg_compute.drop_ack_count = 1;
  set_fixed_all(150);
  wait_settled(SETTLE_LIMIT);
  check_settled("after retry");
  if (seq.count(SEQ_REG_RETRY, RAIL_COMPUTE) != 1) begin
    error($sformatf("%0d compute retries seen, 1 expected", seq.count(SEQ_REG_RETRY, RAIL_COMPUTE)
          ));
  end
  if (int'(stat_bus.reg_retry_count[RAIL_COMPUTE]) != retries_before + 1) begin
    error("compute retry counter did not count the retry");
  end
endtask

// No ack at all: retries run out and the safe point is entered
task automatic test_retries_exhausted();
  start_running();
  wait_settled(SETTLE_LIMIT);
  u_reg_compute.no_ack = 1'b1;
  set_fixed_all(170);
  wait_cycles(200_000);
  if (dvfs_bus.safe_active !== 1'b1) error("safe point not entered after the last retry");
  if (seq.count_code(SEQ_REG_RETRY, RAIL_COMPUTE, cfg.compute_code_for(170)) != cfg.retries) begin
    error($sformatf(
          "%0d retries of the raise seen, %0d expected",
          seq.count_code(
              SEQ_REG_RETRY, RAIL_COMPUTE, cfg.compute_code_for(170)
          ),
          cfg.retries
          ));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(dvfs_bus.fcode_ack[c]) > cfg.safe_fcode) begin
      error($sformatf("cluster %0d above the safe code in the safe point", c));
    end
  end

  // Recovery once the regulator answers again and the fault is cleared
  u_reg_compute.no_ack = 1'b0;
  wait_cycles(int'(cfg.drain_cycles()) + 1000);
  pulse_fault_clear();
  wait_settled(SETTLE_LIMIT);
  check_settled("after fault clear");
endtask

// A clock that never answers: the other clusters carry on
task automatic test_clk_fault();
  start_running();
  wait_settled(SETTLE_LIMIT);
  clock_silent[3] = 1'b1;
  set_fixed_all(120);
  wait_cycles(int'(cfg.relock_cycles()) + 20_000);
  if (dvfs_bus.clk_fault[3] !== 1'b1) error("no clock fault on the silent cluster");
  wait_settled(SETTLE_LIMIT);
  check_settled("one clock faulted");

  // Safe point with the fault still present
  cfg_bus.safe_req <= 1'b1;
  wait_cycles(100_000);
  if (dvfs_bus.partial_safe !== 1'b1) error("partial safe point not reported");
  if (int'(dvfs_bus.vcode_ack[RAIL_COMPUTE]) < cfg.compute_code_for(120)) begin
    error("compute rail lowered below what the faulted cluster needs");
  end
  cfg_bus.safe_req <= 1'b0;
  clock_silent[3] = 1'b0;
endtask

// Small urgent cut relocks under the bridge, a deep cut hops
task automatic test_urgent_cut();
  bit bridge_seen;
  int hops_before;
  set_fixed_all(200);
  start_running();
  wait_settled(SETTLE_LIMIT);

  hops_before = clock_hops[0];
  ceiling[0]  = 190;
  bridge_seen = 1'b0;
  for (int i = 0; i < 2000; i++) begin
    @(posedge clk);
    if (droop_bus.bridge_req[0]) bridge_seen = 1'b1;
    if (bridge_seen && freq_ack[0]) break;
  end
  if (!bridge_seen) error("no bridge request for a small urgent cut");
  wait_settled(SETTLE_LIMIT);
  if (clock_hops[0] != hops_before) error("small urgent cut used a hop");
  if (droop_bus.bridge_req[0]) error("bridge request left on after the acknowledge");
  check_settled("small cut");

  hops_before = clock_hops[1];
  ceiling[1]  = 60;
  wait_settled(SETTLE_LIMIT);
  if (clock_hops[1] == hops_before) error("deep urgent cut made no hop");
  check_settled("deep cut");
endtask

// The target asks for a lower compute code than a held cluster allows. No
// lowering may go out, and no increase may start, until that cluster is down.
task automatic test_lower_waits_held();
  int     low_code;
  int     issues_before;
  longint ack_cycle;
  longint lower_cycle;
  set_fixed_all(200);
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("at 200");

  low_code      = cfg.compute_code_for(60);
  issues_before = seq.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  forced_target = low_code;
  wait_cycles(20_000);
  if (seq.count(SEQ_REG_ISSUE, RAIL_COMPUTE) != issues_before) begin
    error("compute rail commanded below the held clusters");
  end

  // Every cluster but 7 comes down at once, cluster 7 relocks slowly
  clock_lock[7] = 30_000;
  set_fixed_all(60);
  wait_cycles(4000);
  if (seq.acked[RAIL_COMPUTE] <= low_code || seq.count(
          SEQ_REG_ISSUE, RAIL_COMPUTE
      ) != issues_before) begin
    error("compute rail lowered while cluster 7 relocks");
  end
  if (!seq.requesting[7]) error("cluster 7 is not relocking");

  // An increase allowed by the present rail must still wait
  cfg.fixed[0] = 100;
  push_config();
  while (!(freq_req[7] && freq_ack[7])) begin
    @(posedge clk);
    if (freq_req[0]) begin
      error("cluster 0 increased while a compute lowering waits");
      break;
    end
  end
  ack_cycle = cycle;
  while (seq.count(
      SEQ_REG_ISSUE, RAIL_COMPUTE
  ) == issues_before && cycle < ack_cycle + 2000) begin
    @(posedge clk);
  end
  lower_cycle = seq.issue_cycle[RAIL_COMPUTE];
  if (seq.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before) begin
    error("no compute lowering after cluster 7 came down");
  end else if (seq.in_flight_code[RAIL_COMPUTE] != low_code) begin
    error($sformatf(
          "compute rail commanded to %0d, target %0d", seq.in_flight_code[RAIL_COMPUTE], low_code));
  end else if (lower_cycle > ack_cycle + 32) begin
    error($sformatf(
          "compute lowering %0d cycles after the last cluster came down", lower_cycle - ack_cycle));
  end

  clock_lock[7] = 800;
  forced_target = -1;
  wait_settled(SETTLE_LIMIT);
  check_settled("after the forced target");
endtask

// A hop by 3 that cannot reach the grant is followed by a relock, not a hop
task automatic test_hop_then_relock();
  int    hops_before;
  int    hop_code;
  int    first_event;
  string requests = "";
  cfg.safe_fcode = 20;
  set_fixed_all(240);
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("at 240");
  if (!seq.vco_known[0] || (seq.vco[0] + 7) / 8 <= 20) error("cluster 0 VCO too low for the case");

  // The top entry clips the grant, so the VCO is taken from the model
  hop_code    = seq.vco[0] >> 3;
  hops_before = clock_hops[0];
  first_event = seq.history.size();
  oc_ceiling  = 20;
  oc_active   = 1'b1;
  wait_settled(SETTLE_LIMIT);
  check_settled("under the overcurrent ceiling");
  if (clock_hops[0] != hops_before + 1) begin
    error($sformatf("cluster 0 made %0d hops, 1 expected", clock_hops[0] - hops_before));
  end
  for (int i = first_event; i < seq.history.size(); i++) begin
    if (seq.history[i].kind == SEQ_CLK_REQ && seq.history[i].index == 0) begin
      requests = {requests, $sformatf(" %0d", seq.history[i].code)};
    end
  end
  if (requests != $sformatf(" %0d 20", hop_code)) begin
    error($sformatf("cluster 0 requested%s, expected %0d then 20", requests, hop_code));
  end

  oc_active = 1'b0;
  wait_settled(SETTLE_LIMIT);
  check_settled("after the ceiling");
endtask

// A fault that the late acknowledge does not clear, and a FAULT_CLEAR that
// waits for the handshake to go idle
task automatic test_clk_fault_clear();
  int requests_before;
  start_running();
  wait_settled(SETTLE_LIMIT);

  clock_late[2] = int'(cfg.relock_cycles()) + 20_000;
  set_fixed_all(150);
  while (!freq_req[2]) @(posedge clk);
  wait_cycles(int'(cfg.relock_cycles()) + 2000);
  if (dvfs_bus.clk_fault[2] !== 1'b1) error("no clock fault on cluster 2");
  while (freq_req[2] || freq_ack[2]) @(posedge clk);
  wait_cycles(1000);
  if (dvfs_bus.clk_fault[2] !== 1'b1) error("clock fault of cluster 2 cleared by its late ack");
  if (int'(dvfs_bus.fcode_ack[2]) != 150) error("late ack of cluster 2 not taken");

  requests_before = seq.count(SEQ_CLK_REQ, 2);
  clock_late[2]   = 0;
  set_fixed_all(90);
  wait_settled(SETTLE_LIMIT);
  if (seq.count(SEQ_CLK_REQ, 2) != requests_before) error("faulted cluster 2 got a new request");
  check_settled("cluster 2 faulted");

  pulse_fault_clear();
  wait_settled(SETTLE_LIMIT);
  if (dvfs_bus.clk_fault[2] !== 1'b0) error("FAULT_CLEAR left the fault of cluster 2");
  check_settled("after FAULT_CLEAR");

  // Cleared while the request is still open: the fault goes once it is idle
  clock_late[4] = int'(cfg.relock_cycles()) + 20_000;
  set_fixed_all(130);
  while (!freq_req[4]) @(posedge clk);
  wait_cycles(int'(cfg.relock_cycles()) + 2000);
  if (dvfs_bus.clk_fault[4] !== 1'b1) error("no clock fault on cluster 4");
  pulse_fault_clear();
  wait_cycles(100);
  if (dvfs_bus.clk_fault[4] !== 1'b1) error("fault of cluster 4 cleared with its request open");
  clock_late[4] = 0;
  while (freq_req[4] || freq_ack[4]) @(posedge clk);
  wait_cycles(16);
  wait_settled(SETTLE_LIMIT);
  if (dvfs_bus.clk_fault[4] !== 1'b0) error("remembered FAULT_CLEAR not applied to cluster 4");
  check_settled("after the remembered FAULT_CLEAR");
endtask

// The uncore raise at start-up is never answered: a final fault, after which
// the controller runs without that rail until FAULT_CLEAR
task automatic test_final_fault();
  u_reg_uncore.no_ack = 1'b1;
  start_running();
  if (dvfs_bus.reg_fault !== 2'b10)
    error($sformatf("final faults %b, uncore only expected", dvfs_bus.reg_fault));
  if (dvfs_bus.safe_active !== 1'b0) error("safe point held after a start-up final fault");
  set_fixed_all(150);
  wait_settled(SETTLE_LIMIT);
  check_settled("uncore faulted");
  if (seq.count(SEQ_REG_ISSUE, RAIL_UNCORE) != 1) begin
    error($sformatf("%0d uncore codes issued, 1 expected", seq.count(SEQ_REG_ISSUE, RAIL_UNCORE)));
  end

  u_reg_uncore.no_ack = 1'b0;
  pulse_fault_clear();
  wait_settled(SETTLE_LIMIT);
  check_settled("after FAULT_CLEAR");
  if (dvfs_bus.reg_fault !== 2'b00) error("FAULT_CLEAR left a final fault");
endtask

// A guard that leaves a table top below 128: with an unknown VCO code the
// grant at the top would run one code above it, so the channel first rests
// one lower with its VCO code pinned there. The top is then an exact relock
// from the pinned code, and the channel rises to it.
task automatic test_goal_below_top();
  int top;
  cfg.ll_guard[RAIL_COMPUTE] = 175;
  top = cfg.table_top();
  if (top >= 128) error($sformatf("table top %0d leaves no case", top));
  set_fixed_all(200);
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("at the top");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(dvfs_bus.fcode_ack[c]) != top) begin
      error($sformatf("cluster %0d at %0d, table top %0d", c, dvfs_bus.fcode_ack[c], top));
    end
  end
endtask

// Clusters rest pinned at the safe code in cap-and-climb mode, where no
// channel dips. A move to a code that is neither a shift of the pinned code
// nor shifts down to it relocks exactly, and any other move runs one code
// higher and pins the VCO code again. Back in fixed mode only the clusters
// still pinned dip, one code down and back.
localparam int PINNED_SAFE  = 20;
localparam int PINNED_QUIET = 40_000;

task automatic pinned_moves(input string where, input int codes[NUM_CLUSTERS],
                            input bit exact[NUM_CLUSTERS], input bit moved[NUM_CLUSTERS]);
  for (int c = 0; c < NUM_CLUSTERS; c++) request[c] = codes[c];
  wait_settled(SETTLE_LIMIT);
  check_settled(where);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    int expected = exact[c] ? codes[c] : codes[c] + 1;
    if (int'(dvfs_bus.fcode_ack[c]) != codes[c]) begin
      error($sformatf("%s: cluster %0d at %0d, moved to %0d", where, c, dvfs_bus.fcode_ack[c],
                      codes[c]));
    end
    if (int'(dvfs_bus.fcode_want[c]) != expected) begin
      error($sformatf("%s: cluster %0d wants %0d at %0d, expected %0d", where, c,
                      dvfs_bus.fcode_want[c], codes[c], expected));
    end
    if (moved[c] && exact[c] && vco_code[c] != codes[c]) begin
      error($sformatf("%s: cluster %0d VCO code %0d after an exact relock to %0d", where, c,
                      vco_code[c], codes[c]));
    end
  end
endtask

task automatic test_pinned_relock();
  int    up      [NUM_CLUSTERS] = '{21, 39, 40, 41, 42, 80, 83, 84};
  bit    up_exact[NUM_CLUSTERS] = '{1, 1, 0, 0, 1, 0, 0, 1};
  int    down    [NUM_CLUSTERS] = '{21, 39, 20, 39, 42, 41, 41, 84};
  bit    known   [NUM_CLUSTERS] = '{1, 1, 0, 1, 1, 1, 0, 1};
  bit    moved   [NUM_CLUSTERS] = '{0, 0, 1, 1, 0, 1, 1, 0};
  bit    all     [NUM_CLUSTERS] = '{default: 1'b1};
  int    requests_before[NUM_CLUSTERS];
  int    first_event;
  string seen;

  cfg.safe_fcode = PINNED_SAFE;
  cfg.mode       = 1;
  for (int c = 0; c < NUM_CLUSTERS; c++) request[c] = PINNED_SAFE;
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("pinned at the safe code");

  // No dip while climbing
  for (int c = 0; c < NUM_CLUSTERS; c++) requests_before[c] = seq.count(SEQ_CLK_REQ, c);
  wait_cycles(PINNED_QUIET);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq.count(SEQ_CLK_REQ, c) != requests_before[c]) begin
      error($sformatf("cluster %0d moved at rest in cap-and-climb mode", c));
    end
    if (int'(dvfs_bus.fcode_want[c]) != PINNED_SAFE + 1) begin
      error($sformatf("cluster %0d wants %0d pinned at %0d, expected %0d", c,
                      dvfs_bus.fcode_want[c], PINNED_SAFE, PINNED_SAFE + 1));
    end
  end

  // Up from the safe code, then down from the codes that pinned again
  pinned_moves("up from the pinned code", up, up_exact, all);
  pinned_moves("down from the pinned codes", down, known, moved);

  // Fixed mode at the same codes
  first_event = seq.history.size();
  for (int c = 0; c < NUM_CLUSTERS; c++) cfg.fixed[c] = down[c];
  cfg.mode = 0;
  push_config();
  wait_cycles(PINNED_QUIET);
  wait_settled(SETTLE_LIMIT);
  check_settled("fixed mode");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    string expected = known[c] ? "" : $sformatf(" %0d %0d", down[c] - 1, down[c]);
    seen = "";
    for (int i = first_event; i < seq.history.size(); i++) begin
      if (seq.history[i].kind == SEQ_CLK_REQ && seq.history[i].index == c) begin
        seen = {seen, $sformatf(" %0d", seq.history[i].code)};
      end
    end
    if (seen != expected) begin
      error($sformatf("cluster %0d requested%s in fixed mode, expected%s", c, seen,
                      known[c] ? " nothing" : expected));
    end
    if (int'(dvfs_bus.fcode_want[c]) != down[c]) begin
      error($sformatf("cluster %0d wants %0d at %0d with its VCO code known", c,
                      dvfs_bus.fcode_want[c], down[c]));
    end
  end
endtask

// Enable written again before the disable has reached its safe point
task automatic test_enable_during_disable();
  set_fixed_all(200);
  start_running();
  wait_settled(SETTLE_LIMIT);
  cfg_bus.enable <= 1'b0;
  wait_cycles(20);
  cfg_bus.enable <= 1'b1;
  wait_cycles(20);
  if (dvfs_bus.quiet === 1'b1) error("quiet period started before the disable finished");
  enable_and_wait_running(400_000);
  wait_settled(SETTLE_LIMIT);
  check_settled("enabled again");

  cfg_bus.enable <= 1'b0;
  wait_cycles(20_000);
  if (dvfs_bus.running !== 1'b0 || dvfs_bus.safe_active !== 1'b1) begin
    error("disable left the controller running or outside the safe point");
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(dvfs_bus.fcode_ack[c]) != cfg.safe_fcode)
      error($sformatf("cluster %0d at %0d after the disable", c, dvfs_bus.fcode_ack[c]));
  end
endtask

// ----------------------------------------------------------------------------
// Random
// ----------------------------------------------------------------------------
task automatic test_random(input int seed);
  int unsigned state;
  int rounds;
  state  = $urandom(seed);
  rounds = 12;
  start_running();
  wait_settled(SETTLE_LIMIT);
  for (int round = 0; round < rounds; round++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cfg.fixed[c] = 40 + ($urandom % 200);
      ceiling[c] = ($urandom % 4 == 0) ? 40 + ($urandom % 200) : 255;
      clock_lock[c] = 200 + ($urandom % 2000);
      clock_hop[c] = 1 + ($urandom % 20);
      clock_late[c] = $urandom % 8;
    end
    u_reg_compute.ack_delay = 1 + ($urandom % 200);
    u_reg_uncore.ack_delay  = 1 + ($urandom % 200);
    if ($urandom % 4 == 0) u_reg_compute.extra_delay_next = 2000 + ($urandom % 4000);
    if ($urandom % 6 == 0) u_reg_compute.drop_ack_count = 1;
    cfg.uncore_sel = $urandom % VF_ENTRIES;
    push_config();
    if ($urandom % 5 == 0) begin
      oc_active  = !oc_active;
      oc_ceiling = 40 + ($urandom % 150);
    end
    cfg_bus.safe_req <= ($urandom % 6 == 0);

    // Disable and enable again, sometimes before the disable is complete. The
    // regulators are let finish first, as the quiet period is shorter than a
    // delayed answer, and issues they dropped are then forgotten.
    if ($urandom % 8 == 0) begin
      while (seq.in_flight[RAIL_COMPUTE] || seq.in_flight[RAIL_UNCORE]) @(posedge clk);
      cfg_bus.enable <= 1'b0;
      wait_cycles($urandom % 3000);
      cfg_bus.enable <= 1'b1;
      for (int i = 0; i < SETTLE_LIMIT && dvfs_bus.quiet !== 1'b1; i++) @(posedge clk);
      if (dvfs_bus.quiet !== 1'b1) error("no quiet period after the enable");
      u_invariants.forget_outstanding();
    end
    wait_cycles($urandom % 3000);
    if ($urandom % 2 == 0) begin
      wait_settled(SETTLE_LIMIT);
      check_settled($sformatf("round %0d", round));
    end
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) ceiling[c] = 255;
  cfg_bus.safe_req <= 1'b0;
  oc_active = 1'b0;
  wait_settled(SETTLE_LIMIT);
  check_settled("end");
endtask

// A guard that leaves no usable compute entry from the enable on. SAFE.FCODE
// is the fcode of entry 0 and so the table top, which an unknown VCO code
// would overrun by one, so the start-up rests one code lower with the VCO
// code pinned there. The relock back up is an increase and is never allowed,
// yet the start-up completes. Once the guard is lifted the clusters rise.
localparam int NO_USABLE_GUARD = 216;
localparam int NO_USABLE_REST  = 40_000;

task automatic test_startup_no_usable();
  int requests_before[NUM_CLUSTERS];

  cfg.ll_guard[RAIL_COMPUTE] = NO_USABLE_GUARD;
  if (cfg.any_usable() || cfg.table_top() != cfg.safe_fcode) error("guard leaves no case");
  start_running();
  wait_settled(SETTLE_LIMIT);
  check_settled("start-up with no usable entry");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(dvfs_bus.fcode_ack[c]) != cfg.safe_fcode - 1) begin
      error($sformatf("cluster %0d at %0d, expected %0d", c, dvfs_bus.fcode_ack[c],
                      cfg.safe_fcode - 1));
    end
  end

  // At rest below the goal
  for (int c = 0; c < NUM_CLUSTERS; c++) requests_before[c] = seq.count(SEQ_CLK_REQ, c);
  wait_cycles(NO_USABLE_REST);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq.count(SEQ_CLK_REQ, c) != requests_before[c]) begin
      error($sformatf("cluster %0d moved while no compute entry is usable", c));
    end
  end
  check_settled("at rest with no usable entry");

  // Guard lifted
  cfg.ll_guard[RAIL_COMPUTE] = 0;
  push_config();
  wait_settled(SETTLE_LIMIT);
  check_settled("guard lifted");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(dvfs_bus.fcode_ack[c]) != cfg.safe_fcode) begin
      error($sformatf("cluster %0d at %0d after the guard was lifted, expected %0d", c,
                      dvfs_bus.fcode_ack[c], cfg.safe_fcode));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Selection
// ----------------------------------------------------------------------------
task automatic run_test(input string name);
  int seed;
  case (name)
    "dvfs_basic":                 test_basic();
    "dvfs_reg_retry":             test_reg_retry();
    "dvfs_retries_exhausted":     test_retries_exhausted();
    "dvfs_clk_fault":             test_clk_fault();
    "dvfs_urgent_cut":            test_urgent_cut();
    "dvfs_lower_waits_held":      test_lower_waits_held();
    "dvfs_hop_then_relock":       test_hop_then_relock();
    "dvfs_clk_fault_clear":       test_clk_fault_clear();
    "dvfs_enable_during_disable": test_enable_during_disable();
    "dvfs_final_fault":           test_final_fault();
    "dvfs_goal_below_top":        test_goal_below_top();
    "dvfs_pinned_relock":         test_pinned_relock();
    "dvfs_startup_no_usable":     test_startup_no_usable();
    default: begin
      if ($sscanf(name, "dvfs_random_%d", seed) == 1) test_random(seed);
      else error($sformatf("unknown test %s", name));
    end
  endcase
endtask
