// ============================================================================
// tests_seq.svh : sequencing tests in fixed mode
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int     SEQ_GUARD_C      = 16;
localparam int     SEQ_SLEW         = 7;
localparam int     SEQ_QUIET        = 'h100;
localparam int     SEQ_SAFE_FCODE   = 64;
localparam int     SEQ_SAFE_VCODE_C = 48;
localparam int     SEQ_SAFE_VCODE_U = 44;
localparam int     SEQ_UNCORE_SEL   = 4;
localparam longint SEQ_SETTLE_LIMIT = 600_000;

seq_config seq_cfg;
arb_model  seq_arb;
seq_model  seq_ref;
bit        seq_monitor_on;
logic [NUM_CLUSTERS-1:0] seq_req_seen;

// Clock knobs by cluster index, since generate blocks take constant indices
int seq_lock_cycles [NUM_CLUSTERS];
int seq_hop_cycles  [NUM_CLUSTERS];
int seq_ack_late    [NUM_CLUSTERS];
bit seq_no_ack      [NUM_CLUSTERS];
int seq_hop_count   [NUM_CLUSTERS];
int seq_clock_errors[NUM_CLUSTERS];

for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_seq_clock
  always @* begin
    u_plant.g_cluster[c].u_clkgen.lock_cycles     = seq_lock_cycles[c];
    u_plant.g_cluster[c].u_clkgen.hop_cycles      = seq_hop_cycles[c];
    u_plant.g_cluster[c].u_clkgen.ack_late_cycles = seq_ack_late[c];
    u_plant.g_cluster[c].u_clkgen.no_ack          = seq_no_ack[c];
  end

  always @(posedge clk) begin
    seq_hop_count[c]    <= u_plant.g_cluster[c].u_clkgen.hop_count;
    seq_clock_errors[c] <= u_plant.g_cluster[c].u_clkgen.error_count;
  end
end

initial begin
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    seq_lock_cycles[c] = 800;
    seq_hop_cycles[c]  = 4;
    seq_ack_late[c]    = 0;
    seq_no_ack[c]      = 1'b0;
  end
  seq_cfg        = new();
  seq_arb        = new(seq_cfg);
  seq_ref        = new(seq_cfg);
  seq_monitor_on = 1'b0;
  seq_req_seen   = '0;
end

// ============================================================================
// Pin monitor
// ============================================================================
always @(posedge clk) begin
  if (seq_monitor_on && rst_n) begin
    seq_ref.on_clock_cycle(cycle_count, freq_req, freq_ack);
    for (int r = 0; r < NUM_RAILS; r++) begin
      seq_ref.on_abandon_check(r, cycle_count);
      if (reg_ack[r] === 1'b1) seq_ref.on_reg_ack(r, cycle_count);
      if (reg_cmd_valid[r] === 1'b1) seq_ref.on_reg_cmd(r, int'(reg_vcode[r]), cycle_count);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (freq_req[c] === 1'b1 && freq_ack[c] === 1'b1) seq_ref.on_freq_ack(c, cycle_count);
      if (freq_req[c] === 1'b1 && !seq_req_seen[c]) begin
        seq_ref.on_freq_req(c, int'(freq_code[c]), cycle_count);
      end
    end
    while (seq_ref.errors.size() > 0) error(seq_ref.errors.pop_front());
  end
  seq_req_seen <= freq_req;
end

// ============================================================================
// Helpers
// ============================================================================
function automatic vf_table_t seq_compute_table();
  vf_table_t entries = default_vf_table();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    seq_cfg.set_entry(RAIL_COMPUTE, i, int'(entries[i].vcode), int'(entries[i].fcode));
    seq_cfg.set_entry(RAIL_UNCORE, i, int'(entries[i].vcode), int'(entries[i].fcode));
  end
  return entries;
endfunction

task automatic seq_write_rail_cfg(input int guard_c, input int slew);
  apb_write_ok(ADDR_RAIL_CFG, (32'(slew) << 28) | (32'(slew) << 24) |
                              (32'(SEQ_UNCORE_SEL) << 16) | 32'(guard_c));
  seq_cfg.ll_guard[RAIL_COMPUTE] = guard_c;
  seq_cfg.slew[RAIL_COMPUTE]     = slew;
  seq_cfg.slew[RAIL_UNCORE]      = slew;
  seq_cfg.uncore_sel             = SEQ_UNCORE_SEL;
endtask

task automatic seq_write_fixed(input int codes[NUM_CLUSTERS]);
  logic [31:0] words [2];
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    words[c / 4][8 * (c % 4) +: 8] = 8'(codes[c]);
    seq_cfg.fixed[c] = codes[c];
  end
  apb_write_ok(ADDR_FIXED0, words[0]);
  apb_write_ok(ADDR_FIXED1, words[1]);
endtask

task automatic seq_fixed_all(input int code);
  int codes [NUM_CLUSTERS];
  foreach (codes[c]) codes[c] = code;
  seq_write_fixed(codes);
  commit_and_wait();
endtask

// Tables, safe point, rail settings and a short quiet period, then enable
task automatic seq_prepare(input int guard_c = SEQ_GUARD_C, input int slew = SEQ_SLEW);
  vf_table_t entries;
  entries = seq_compute_table();
  program_vf_tables(entries, entries);
  set_safe(fcode_t'(SEQ_SAFE_FCODE), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_SAFE_VCODE_U));
  seq_cfg.safe_fcode                = SEQ_SAFE_FCODE;
  seq_cfg.safe_vcode[RAIL_COMPUTE] = SEQ_SAFE_VCODE_C;
  seq_cfg.safe_vcode[RAIL_UNCORE]  = SEQ_SAFE_VCODE_U;
  seq_write_rail_cfg(guard_c, slew);
  apb_write_ok(ADDR_QUIET, (32'h4 << 16) | 32'(SEQ_QUIET));
  seq_cfg.quiet = SEQ_QUIET;
  commit_and_wait();
  u_plant.u_invariants.drain_cycles = seq_cfg.drain_cycles();
endtask

// STATUS bits ENABLED, RUNNING, QUIET and SAFE against the expected values
task automatic seq_expect_state(input string where, input bit enabled, input bit running,
                                input bit quiet, input bit safe);
  logic [31:0] status;
  apb_read_ok(ADDR_STATUS, status);
  if (status[STATUS_ENABLED] !== enabled || status[STATUS_RUNNING] !== running ||
      status[STATUS_QUIET] !== quiet || status[STATUS_SAFE] !== safe) begin
    error($sformatf(
          "%s: STATUS ENABLED %0b RUNNING %0b QUIET %0b SAFE %0b, expected %0b %0b %0b %0b",
          where,
          status[STATUS_ENABLED],
          status[STATUS_RUNNING],
          status[STATUS_QUIET],
          status[STATUS_SAFE],
          enabled,
          running,
          quiet,
          safe
          ));
  end
endtask

// IRQ_STATUS.SAFE is set on no start-up and no disable
task automatic seq_expect_no_safe_irq(input string where);
  logic [31:0] irq_status;
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_BIT_SAFE]) error($sformatf("%s: IRQ_STATUS.SAFE set", where));
endtask

task automatic seq_enable();
  logic [31:0] ctrl;
  seq_ref.start_up();
  seq_monitor_on = 1'b1;
  apb_read_ok(ADDR_CTRL, ctrl);
  seq_expect_state("disabled", 1'b0, 1'b0, 1'b0, 1'b1);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_SAFE);
  apb_write_ok(ADDR_CTRL, ctrl | (32'h1 << CTRL_EN));
  wait_cycles(8);
  seq_expect_state("quiet period", 1'b1, 1'b0, 1'b1, 1'b1);
  enable_and_wait_running();
  seq_expect_state("running", 1'b1, 1'b1, 1'b0, ctrl[CTRL_SAFE_REQ]);
  seq_expect_no_safe_irq("start-up");
  u_plant.u_invariants.arm();
endtask

task automatic seq_disable();
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_SAFE);
  seq_ctrl(1'b0, 1'b0);
  wait_cycles(8);
  seq_expect_state("disable", 1'b0, 1'b0, 1'b0, 1'b1);
  seq_wait_settled();
  seq_expect_state("disabled", 1'b0, 1'b0, 1'b0, 1'b1);
  seq_expect_no_safe_irq("disable");
endtask

// No request or command open, and nothing new for a while
task automatic seq_wait_settled(input longint                  limit_cycles = SEQ_SETTLE_LIMIT,
                                input logic [NUM_CLUSTERS-1:0] faulted      = '0);
  longint start = cycle_count;
  int     calm  = 0;
  while (calm < 2000 && cycle_count - start < limit_cycles) begin
    @(posedge clk);
    if ((freq_req & ~faulted) == '0 && !seq_ref.in_flight[RAIL_COMPUTE] &&
        !seq_ref.in_flight[RAIL_UNCORE] &&
        reg_cmd_valid == '0) begin
      calm++;
    end else begin
      calm = 0;
    end
  end
  if (calm < 2000) error($sformatf("no settled state within %0d cycles", limit_cycles));
endtask

// Grants first, then the target with the codes the clusters want for them
function automatic arb_result_t seq_expected(input bit safe_active);
  int          held [NUM_CLUSTERS];
  int          want [NUM_CLUSTERS];
  arb_result_t grants;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    held[c] = seq_ref.held(c);
    want[c] = 0;
  end
  grants = seq_arb.fixed_point(held, want, safe_active);
  for (int c = 0; c < NUM_CLUSTERS; c++) want[c] = seq_ref.wanted(c, grants.grant[c]);
  return seq_arb.fixed_point(held, want, safe_active);
endfunction

task automatic seq_clock_faults(output bit faults[NUM_CLUSTERS]);
  logic [31:0] value;
  apb_read_ok(ADDR_CLK_STATUS, value);
  for (int c = 0; c < NUM_CLUSTERS; c++) faults[c] = value[8 + c];
endtask

// Model state against the grants, then the status registers against both
task automatic seq_check_settled(input string where, input bit safe_active = 1'b0);
  arb_result_t expected;
  bit          faults [NUM_CLUSTERS];
  logic [31:0] acks [2];
  logic [31:0] rail;
  expected = seq_expected(safe_active);
  seq_clock_faults(faults);
  seq_ref.check_settled(expected, faults);
  while (seq_ref.errors.size() > 0) error($sformatf("%s: %s", where, seq_ref.errors.pop_front()));
  apb_read_ok(ADDR_FCODE_ACK0, acks[0]);
  apb_read_ok(ADDR_FCODE_ACK1, acks[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (!faults[c] && int'(acks[c / 4][8 * (c % 4) +: 8]) != seq_ref.goal(c, expected.grant[c]))
    begin
      error($sformatf("%s: FCODE_ACK of cluster %0d is %0d, expected %0d", where, c,
                      acks[c / 4][8 * (c % 4) +: 8], expected.grant[c]));
    end
  end
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[7:0]) != expected.target[RAIL_COMPUTE]) begin
    error($sformatf("%s: compute rail acknowledged at %0d, expected %0d", where, rail[7:0],
                    expected.target[RAIL_COMPUTE]));
  end
  if (int'(rail[15:8]) != expected.target[RAIL_UNCORE]) begin
    error($sformatf("%s: uncore rail acknowledged at %0d, expected %0d", where, rail[15:8],
                    expected.target[RAIL_UNCORE]));
  end
endtask

task automatic seq_expect_status(input int bit_index, input bit value, input string what);
  logic [31:0] status;
  apb_read_ok(ADDR_STATUS, status);
  if (status[bit_index] !== value) error($sformatf("STATUS.%s is %0b, expected %0b", what,
                                                   status[bit_index], value));
endtask

task automatic seq_expect_irq(input int bit_index, input string what);
  logic [31:0] status;
  apb_read_ok(ADDR_IRQ_STATUS, status);
  if (!status[bit_index]) error($sformatf("IRQ_STATUS.%s not set", what));
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << bit_index);
endtask

task automatic seq_counter(input addr_t addr, input int field, output int value);
  logic [31:0] word_value;
  apb_read_ok(addr, word_value);
  value = int'(word_value[16 * field +: 16]);
endtask

task automatic seq_ctrl(input bit enable, input bit safe_request);
  apb_write_ok(ADDR_CTRL, (32'(safe_request) << CTRL_SAFE_REQ) | (32'(enable) << CTRL_EN));
endtask

task automatic seq_fault_clear();
  apb_write_ok(ADDR_FAULT_CLEAR, 32'h1 << FAULT_CLEAR_BIT);
  seq_ref.on_fault_clear(cycle_count);
endtask

function automatic longint seq_raise_timeout(input int from_code, input int to_code);
  return seq_cfg.reg_timeout(RAIL_COMPUTE, (to_code > from_code) ? to_code - from_code
                                                                 : from_code - to_code);
endfunction

// ============================================================================
// Safe point, enable and disable
// ============================================================================
task automatic test_safe_point_and_exit();
  set_max_cycles(6_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  seq_fixed_all(180);
  seq_wait_settled();
  seq_check_settled("raised");

  seq_ctrl(1'b1, 1'b1);
  seq_wait_settled();
  seq_expect_status(STATUS_SAFE, 1'b1, "SAFE");
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b0, "PARTIAL_SAFE");
  seq_expect_irq(IRQ_BIT_SAFE, "SAFE");
  seq_check_settled("safe point", 1'b1);

  seq_ctrl(1'b1, 1'b0);
  seq_wait_settled();
  seq_expect_status(STATUS_SAFE, 1'b0, "SAFE");
  seq_check_settled("after safe exit");
endtask

task automatic test_enable_disable_under_traffic();
  int codes [NUM_CLUSTERS];
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  for (int round = 0; round < 3; round++) begin
    foreach (codes[c]) codes[c] = 80 + 40 * ((c + round) % 4);
    seq_write_fixed(codes);
    commit_and_wait();
    wait_cycles(300 + 500 * round);

    seq_disable();
    seq_check_settled($sformatf("disabled %0d", round), 1'b1);

    seq_enable();
    seq_wait_settled();
    seq_check_settled($sformatf("enabled again %0d", round));
  end
endtask

// ============================================================================
// Regulator timeouts
// ============================================================================
task automatic test_reg_timeout_retry_ok();
  int retries;
  set_max_cycles(6_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  u_plant.u_reg_compute.drop_ack_count = 1;
  seq_fixed_all(200);
  seq_wait_settled();
  seq_check_settled("after one retry");
  seq_counter(ADDR_REG_RETRY, RAIL_COMPUTE, retries);
  if (retries != 1) error($sformatf("REG_RETRY compute is %0d, expected 1", retries));
  if (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) != 1) error("one compute retry expected on the pins");
  seq_expect_irq(IRQ_BIT_REG_RETRY, "REG_RETRY");
  seq_expect_status(STATUS_SAFE, 1'b0, "SAFE");
endtask

task automatic test_reg_retries_exhausted_safe();
  set_max_cycles(10_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  u_plant.u_reg_compute.no_ack = 1'b1;
  seq_fixed_all(200);
  wait_cycles((seq_cfg.retries + 2) * seq_raise_timeout(0, 255));
  seq_expect_status(STATUS_SAFE, 1'b1, "SAFE");
  seq_expect_irq(IRQ_BIT_SAFE, "SAFE");
  if (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) != seq_cfg.retries) begin
    error($sformatf("%0d compute retries on the pins, %0d expected",
                    seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE), seq_cfg.retries));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq_ref.freq_acked[c] > SEQ_SAFE_FCODE) error($sformatf("cluster %0d above the safe code", c));
  end

  // Regulator back, fault cleared: the fixed point is reached again
  u_plant.u_reg_compute.no_ack = 1'b0;
  wait_cycles(seq_cfg.drain_cycles() + 4 * seq_raise_timeout(0, 255));
  seq_fault_clear();
  seq_wait_settled();
  seq_check_settled("after fault clear");
endtask

// A late first ack and a retry, then a further raise (design review R9)
task automatic test_reg_r9_late_ack_then_raise();
  logic [31:0] rail;
  int          from_code;
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();

  apb_read_ok(ADDR_RAIL_STATUS, rail);
  from_code = int'(rail[7:0]);
  u_plant.u_reg_compute.extra_delay_next =
      int'(seq_raise_timeout(from_code, seq_cfg.compute_code_for(160))) + 3000;
  seq_fixed_all(160);
  wait_cycles(seq_raise_timeout(from_code, 255) + 1000);
  if (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) < 1) error("the delayed raise was not retried");

  seq_fixed_all(230);
  seq_wait_settled();
  seq_check_settled("after the further raise");
endtask

// One of two issues never answered (drain rule)
task automatic test_reg_retry_one_ack_lost();
  longint drain_start;
  longint issued_at;
  int     issues_before;
  set_max_cycles(10_000_000);
  seq_prepare();
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();

  u_plant.u_reg_compute.drop_ack_count = 1;
  seq_fixed_all(150);
  seq_wait_settled();
  if (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) != 1) error("one compute retry expected");
  drain_start = seq_ref.drain_start[RAIL_COMPUTE];

  // The next code must wait for the drain time from the last ack
  issues_before = seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  seq_fixed_all(220);
  while (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before &&
         cycle_count < drain_start + 2 * seq_cfg.drain_cycles()) begin
    @(posedge clk);
  end
  issued_at = seq_ref.issue_cycle[RAIL_COMPUTE];
  if (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before) begin
    error("no new compute code after the drain time");
  end else if (issued_at < drain_start + seq_cfg.drain_cycles()) begin
    error($sformatf("new compute code %0d cycles after the last ack, drain is %0d",
                    issued_at - drain_start, seq_cfg.drain_cycles()));
  end
  seq_wait_settled();
  seq_check_settled("after drain");
endtask

// ============================================================================
// Reset in mid-transfer (design review R10)
// ============================================================================
// The first access after reset is the enable itself. The tables are back at
// their reset values then, so that enable must be refused. The real enable
// follows at once, with the commit still pending and the quiet period at its
// reset length, while the peer is still finishing the transfer begun before
// the reset.
task automatic seq_reset_and_reenable();
  logic [31:0] status;
  vf_table_t   entries;
  reset_dut(RESET_CYCLES);
  seq_monitor_on = 1'b0;
  seq_ref.reset();
  u_plant.u_invariants.forget_outstanding();
  seq_ctrl(1'b1, 1'b0);
  apb_read_ok(ADDR_STATUS, status);
  if (status[STATUS_ENABLED]) error("enable with reset tables was accepted");
  seq_expect_irq(IRQ_BIT_TABLE_ERR, "TABLE_ERR");

  entries = seq_compute_table();
  program_vf_tables(entries, entries);
  set_safe(fcode_t'(SEQ_SAFE_FCODE), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_SAFE_VCODE_U));
  seq_write_rail_cfg(SEQ_GUARD_C, SEQ_SLEW);
  seq_cfg.quiet = 'h1200;
  foreach (seq_cfg.fixed[c]) seq_cfg.fixed[c] = 'h20;
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("after reset and enable");
endtask

task automatic test_reset_mid_relock_enable_next_cycle();
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();

  for (int c = 0; c < NUM_CLUSTERS; c++) seq_lock_cycles[c] = 20_000;
  seq_fixed_all(97);
  wait_cycles(1000);
  if (freq_req == '0) error("no relock in progress at the reset");
  for (int c = 0; c < NUM_CLUSTERS; c++) seq_lock_cycles[c] = 800;
  seq_reset_and_reenable();
endtask

task automatic test_reset_mid_regcmd_enable_next_cycle();
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  u_plant.u_reg_compute.extra_delay_next = 20_000;
  seq_fixed_all(240);
  wait_cycles(1000);
  if (!seq_ref.in_flight[RAIL_COMPUTE]) error("no compute command in flight at the reset");
  seq_reset_and_reenable();
endtask

// ============================================================================
// Clock timeouts (design review R11)
// ============================================================================
// Cluster 2 acknowledges long after its relock timeout. The late ack completes
// the request, and the fault holds through a grant change until FAULT_CLEAR.
task automatic test_clk_timeout_running();
  bit faults [NUM_CLUSTERS];
  int requests_before;
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  seq_ack_late[2] = int'(seq_cfg.relock_cycles()) + 30_000;
  seq_fixed_all(170);
  while (freq_req[2] !== 1'b1) @(posedge clk);
  wait_cycles(seq_cfg.relock_cycles() + 2000);
  seq_clock_faults(faults);
  if (!faults[2]) error("no clock fault on cluster 2 after its timeout");
  seq_expect_irq(IRQ_BIT_CLK_FAULT, "CLK_FAULT");

  while (freq_req[2] !== 1'b0 || freq_ack[2] !== 1'b0) @(posedge clk);
  wait_cycles(1000);
  seq_clock_faults(faults);
  if (!faults[2]) error("clock fault of cluster 2 cleared by its late ack");
  if (seq_ref.freq_acked[2] != 170) error("late ack of cluster 2 not taken");
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b0, "PARTIAL_SAFE");

  seq_ack_late[2] = 0;
  requests_before = seq_ref.count(SEQ_CLK_REQ, 2);
  seq_fixed_all(120);
  seq_wait_settled(SEQ_SETTLE_LIMIT, 8'h04);
  if (seq_ref.count(SEQ_CLK_REQ, 2) != requests_before) error("faulted cluster 2 got a request");
  seq_check_settled("cluster 2 faulted");
  seq_clock_faults(faults);
  if (!faults[2]) error("clock fault of cluster 2 cleared without FAULT_CLEAR");

  seq_fault_clear();
  seq_wait_settled();
  seq_clock_faults(faults);
  if (faults[2]) error("FAULT_CLEAR left the clock fault of cluster 2");
  seq_check_settled("after the fault clear");
endtask

// FAULT_CLEAR written while the late request is still open is remembered and
// takes effect once the handshake is idle
task automatic test_clk_fault_clear_remembered();
  bit faults [NUM_CLUSTERS];
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();

  seq_ack_late[6] = int'(seq_cfg.relock_cycles()) + 30_000;
  seq_fixed_all(150);
  while (freq_req[6] !== 1'b1) @(posedge clk);
  wait_cycles(seq_cfg.relock_cycles() + 2000);
  seq_clock_faults(faults);
  if (!faults[6]) error("no clock fault on cluster 6 after its timeout");

  seq_fault_clear();
  wait_cycles(200);
  seq_clock_faults(faults);
  if (!faults[6]) error("clock fault of cluster 6 cleared with its request open");

  seq_ack_late[6] = 0;
  while (freq_req[6] !== 1'b0 || freq_ack[6] !== 1'b0) @(posedge clk);
  wait_cycles(100);
  seq_clock_faults(faults);
  if (faults[6]) error("remembered FAULT_CLEAR not applied to cluster 6");

  seq_fixed_all(110);
  seq_wait_settled();
  seq_check_settled("after the remembered FAULT_CLEAR");
endtask

task automatic test_clk_timeout_during_safe_entry();
  logic [31:0] rail;
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_fixed_all(200);
  seq_enable();
  seq_wait_settled();

  seq_no_ack[5] = 1'b1;
  seq_ctrl(1'b1, 1'b1);
  wait_cycles(seq_cfg.relock_cycles() + 2000);
  seq_wait_settled(SEQ_SETTLE_LIMIT, 8'h20);
  seq_expect_status(STATUS_SAFE, 1'b1, "SAFE");
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b1, "PARTIAL_SAFE");
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[7:0]) < seq_cfg.compute_code_for(seq_ref.held(5))) begin
    error($sformatf("compute rail at %0d, below what cluster 5 at %0d needs", rail[7:0],
                    seq_ref.held(5)));
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (c != 5 && seq_ref.freq_acked[c] != SEQ_SAFE_FCODE) begin
      error($sformatf("cluster %0d at %0d in the partial safe point", c, seq_ref.freq_acked[c]));
    end
  end
  seq_no_ack[5] = 1'b0;
endtask

// ============================================================================
// Hops, bridge and load line
// ============================================================================
// VCO at 201 and a grant of 100: 201 >> 1 hops to 100.5, above the entry at
// 100, so the rail must be held for the effective code.
task automatic test_hop_inexact_vco();
  set_max_cycles(6_000_000);
  seq_prepare();
  seq_fixed_all(201);
  seq_enable();
  seq_wait_settled();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (u_plant.vco_code[c] != 201) error($sformatf("cluster %0d VCO at %0d, not 201", c,
                                                    u_plant.vco_code[c]));
  end

  seq_fixed_all(100);
  seq_wait_settled();
  seq_check_settled("after the inexact hop");
  if (u_plant.u_invariants.total_violations() != 0) error("invariant violated around the hop");
endtask

task automatic test_small_urgent_cut_bridge();
  logic [31:0] total;
  int          hops_before [NUM_CLUSTERS];
  bit          bridge_seen;
  bit          ack_seen;
  set_max_cycles(8_000_000);
  seq_prepare();
  seq_fixed_all(200);
  seq_enable();
  seq_wait_settled();
  wait_us(200);

  // A cap a little under the present power trims the grant by a few codes
  apb_read_ok(ADDR_TOTAL_PWR, total);
  foreach (hops_before[c]) hops_before[c] = seq_hop_count[c];
  apb_write_ok(ADDR_LIMIT0, (total[17:0] * 97) / 100);
  commit_and_wait();
  bridge_seen = 1'b0;
  ack_seen    = 1'b0;
  for (int i = 0; i < 400 * 400 && !ack_seen; i++) begin
    @(posedge clk);
    if (droop_bus_bridge_any()) bridge_seen = 1'b1;
    if (bridge_seen && (freq_req & freq_ack) != '0) ack_seen = 1'b1;
  end
  if (!bridge_seen) error("no bridge request for the small urgent cut");
  wait_cycles(4);
  seq_wait_settled();
  if (droop_bus_bridge_any()) error("bridge request still raised after the acknowledge");
  foreach (hops_before[c]) begin
    if (seq_hop_count[c] != hops_before[c]) begin
      error($sformatf("cluster %0d hopped for a small cut", c));
    end
  end
endtask

function automatic bit droop_bus_bridge_any();
  return u_dut.droop_bus.bridge_req != '0;
endfunction

// Limiter cut while a raise is in flight
task automatic test_cap_lowered_during_raise();
  logic [31:0] total;
  set_max_cycles(8_000_000);
  seq_prepare(SEQ_GUARD_C, 0);
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();
  wait_us(200);
  apb_read_ok(ADDR_TOTAL_PWR, total);

  seq_fixed_all(240);
  while (!seq_ref.in_flight[RAIL_COMPUTE]) @(posedge clk);
  apb_write_ok(ADDR_LIMIT0, total[17:0]);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  wait_us(2000);
  if (u_plant.u_invariants.total_violations() != 0) error("invariant violated under the cap cut");
endtask

// Top table entry at full load: the guard must cover the load line
task automatic test_r3_max_current();
  real worst_drop;
  int  guard;
  set_max_cycles(8_000_000);
  worst_drop = 0.0;
  guard = 20;
  seq_prepare(guard);
  seq_fixed_all(255);
  seq_enable();
  seq_wait_settled();
  for (int i = 0; i < 200; i++) begin
    wait_us(1);
    if (u_plant.v_set[RAIL_COMPUTE] - u_plant.v_out[RAIL_COMPUTE] > worst_drop) begin
      worst_drop = u_plant.v_set[RAIL_COMPUTE] - u_plant.v_out[RAIL_COMPUTE];
    end
  end
  metric("seq_load_line_drop", worst_drop * 1000.0, "mV", real'(guard) * 4.0);
  if (u_plant.u_invariants.total_violations() != 0) error("table rule broken on the loaded output");
endtask

// ============================================================================
// Random
// ============================================================================
task automatic test_seq_random(input int seed);
  int codes [NUM_CLUSTERS];
  int fmax  [NUM_CLUSTERS];
  logic [31:0] words [2];
  void'($urandom(seed));
  set_max_cycles(20_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();
  for (int round = 0; round < 10; round++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      codes[c] = 64 + ($urandom % 192);
      fmax[c]  = ($urandom % 3 == 0) ? 64 + ($urandom % 192) : 255;
      words[c / 4][8 * (c % 4) +: 8] = 8'(fmax[c]);
      seq_cfg.fmax[c] = fmax[c];
      seq_lock_cycles[c] = 200 + ($urandom % 2000);
      seq_hop_cycles[c]  = 1 + ($urandom % 30);
    end
    u_plant.u_reg_compute.ack_delay = 1 + ($urandom % 300);
    seq_write_fixed(codes);
    apb_write_ok(ADDR_FMAX0, words[0]);
    apb_write_ok(ADDR_FMAX1, words[1]);
    commit_and_wait();
    if ($urandom % 2 == 0) begin
      seq_wait_settled();
      seq_check_settled($sformatf("round %0d", round));
    end
  end
  seq_wait_settled();
  seq_check_settled("end");
endtask

// ============================================================================
// Selection
// ============================================================================
// Plant checks report through the simulator; their counts are also folded in
// here so that the test result line shows them.
task automatic seq_plant_errors();
  int clock_errors = 0;
  @(posedge clk);
  for (int c = 0; c < NUM_CLUSTERS; c++) clock_errors += seq_clock_errors[c];
  if (u_plant.u_invariants.error_count != 0) begin
    error($sformatf("%0d plant invariant violations", u_plant.u_invariants.error_count));
  end
  if (clock_errors != 0) error($sformatf("%0d clock handshake violations", clock_errors));
endtask

task automatic run_seq_test(input string name, output bit found);
  int seed;
  found = 1'b1;
  case (name)
    "safe_point_and_exit":                test_safe_point_and_exit();
    "enable_disable_under_traffic":       test_enable_disable_under_traffic();
    "reg_timeout_retry_ok":               test_reg_timeout_retry_ok();
    "reg_retries_exhausted_safe":         test_reg_retries_exhausted_safe();
    "reg_r9_late_ack_then_raise":         test_reg_r9_late_ack_then_raise();
    "reg_retry_one_ack_lost":             test_reg_retry_one_ack_lost();
    "reset_mid_relock_enable_next_cycle": test_reset_mid_relock_enable_next_cycle();
    "reset_mid_regcmd_enable_next_cycle": test_reset_mid_regcmd_enable_next_cycle();
    "clk_timeout_running":                test_clk_timeout_running();
    "clk_fault_clear_remembered":         test_clk_fault_clear_remembered();
    "clk_timeout_during_safe_entry":      test_clk_timeout_during_safe_entry();
    "hop_inexact_vco":                    test_hop_inexact_vco();
    "small_urgent_cut_bridge":            test_small_urgent_cut_bridge();
    "cap_lowered_during_raise":           test_cap_lowered_during_raise();
    "r3_max_current":                     test_r3_max_current();
    default: begin
      if ($sscanf(name, "seq_random_%d", seed) == 1) test_seq_random(seed);
      else found = 1'b0;
    end
  endcase
  if (found) seq_plant_errors();
endtask
