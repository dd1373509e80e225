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
  cfg_bus.fault_clear <= 1'b1;
  @(posedge clk);
  cfg_bus.fault_clear <= 1'b0;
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
    wait_cycles($urandom % 3000);
    if ($urandom % 2 == 0) begin
      wait_settled(SETTLE_LIMIT);
      check_settled($sformatf("round %0d", round));
    end
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) ceiling[c] = 255;
  wait_settled(SETTLE_LIMIT);
  check_settled("end");
endtask

// ----------------------------------------------------------------------------
// Selection
// ----------------------------------------------------------------------------
task automatic run_test(input string name);
  int seed;
  case (name)
    "dvfs_basic":             test_basic();
    "dvfs_reg_retry":         test_reg_retry();
    "dvfs_retries_exhausted": test_retries_exhausted();
    "dvfs_clk_fault":         test_clk_fault();
    "dvfs_urgent_cut":        test_urgent_cut();
    default: begin
      if ($sscanf(name, "dvfs_random_%d", seed) == 1) test_random(seed);
      else error($sformatf("unknown test %s", name));
    end
  endcase
endtask
