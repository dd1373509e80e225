// ============================================================================
// tests_seq.svh : sequencing tests in fixed mode
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam int     SEQ_GUARD_C        = 16;
localparam int     SEQ_SLEW           = 7;
localparam int     SEQ_QUIET          = 'h100;
localparam int     SEQ_LONG_QUIET     = 'h400;
localparam int     SEQ_SAFE_FCODE     = 64;
localparam int     SEQ_HOP_SAFE_FCODE = 40;
localparam int     SEQ_SAFE_VCODE_C   = 48;
localparam int     SEQ_SAFE_VCODE_U   = 44;
localparam int     SEQ_UNCORE_SEL     = 4;
localparam longint SEQ_SETTLE_LIMIT   = 600_000;

// Compute table topping out below 128
localparam int     SEQ_LOW_FCODE_BASE = 30;
localparam int     SEQ_LOW_FCODE_STEP = 3;
localparam int     SEQ_LOW_VCODE_BASE = 40;
localparam int     SEQ_LOW_VCODE_STEP = 6;

seq_config seq_cfg;
arb_model  seq_arb;
seq_model  seq_ref;
bit        seq_monitor_on;
logic [NUM_CLUSTERS-1:0] seq_req_seen;

// Window in which the sequencer must issue nothing (quiet period)
bit        seq_quiet_watch;
longint    seq_quiet_until;

// Controller phases checked by the model from the link signals
bit        seq_phase_watch;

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
  seq_monitor_on  = 1'b0;
  seq_req_seen    = '0;
  seq_quiet_watch = 1'b0;
  seq_quiet_until = 0;
  seq_phase_watch = 1'b0;
end

// ============================================================================
// Pin monitor
// ============================================================================
always @(posedge clk) begin
  if (seq_monitor_on && rst_n) begin
    if (seq_phase_watch) seq_watch_phase();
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

// Quiet-period watch
always @(posedge clk) begin
  if (seq_quiet_watch && rst_n && cycle_count <= seq_quiet_until) begin
    if (reg_cmd_valid != '0) begin
      error($sformatf("regulator command 0x%0h during the quiet period", reg_cmd_valid));
    end
    if ((freq_req & ~seq_req_seen) != '0) begin
      error($sformatf("clock request 0x%02h during the quiet period", freq_req & ~seq_req_seen));
    end
  end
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

// Compute table whose top entry is below 128, uncore table left at the default
function automatic vf_table_t seq_low_table();
  vf_table_t entries;
  for (int i = 0; i < VF_ENTRIES; i++) begin
    entries[i].vcode = VCODE_W'(SEQ_LOW_VCODE_BASE + SEQ_LOW_VCODE_STEP * i);
    entries[i].fcode = FCODE_W'(SEQ_LOW_FCODE_BASE + SEQ_LOW_FCODE_STEP * i);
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
  seq_prepare_tables(entries, entries, SEQ_SAFE_FCODE, guard_c, slew);
endtask

task automatic seq_prepare_tables(input vf_table_t compute, input vf_table_t uncore,
                                  input int safe_fcode, input int guard_c = SEQ_GUARD_C,
                                  input int slew = SEQ_SLEW);
  for (int i = 0; i < VF_ENTRIES; i++) begin
    seq_cfg.set_entry(RAIL_COMPUTE, i, int'(compute[i].vcode), int'(compute[i].fcode));
    seq_cfg.set_entry(RAIL_UNCORE, i, int'(uncore[i].vcode), int'(uncore[i].fcode));
  end
  program_vf_tables(compute, uncore);
  set_safe(fcode_t'(safe_fcode), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_SAFE_VCODE_U));
  seq_cfg.safe_fcode                = safe_fcode;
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
  int          code;
  expected = seq_expected(safe_active);
  seq_clock_faults(faults);
  seq_ref.check_settled(expected, faults);
  while (seq_ref.errors.size() > 0) error($sformatf("%s: %s", where, seq_ref.errors.pop_front()));
  apb_read_ok(ADDR_FCODE_ACK0, acks[0]);
  apb_read_ok(ADDR_FCODE_ACK1, acks[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    code = seq_ref.settled_code(c, expected.grant[c]);
    if (!faults[c] && int'(acks[c / 4][8 * (c % 4) +: 8]) != code) begin
      error($sformatf("%s: FCODE_ACK of cluster %0d is %0d, expected %0d", where, c,
                      acks[c / 4][8 * (c % 4) +: 8], code));
    end
  end
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[23:16]) != expected.target[RAIL_COMPUTE]) begin
    error($sformatf("%s: compute target %0d, expected %0d", where, rail[23:16],
                    expected.target[RAIL_COMPUTE]));
  end
  if (int'(rail[31:24]) != expected.target[RAIL_UNCORE]) begin
    error($sformatf("%s: uncore target %0d, expected %0d", where, rail[31:24],
                    expected.target[RAIL_UNCORE]));
  end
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

// Latest cycle, counted from a grant change, at which a raise that needs one
// compute command and one relock can complete: arbiter latency, regulator
// timeout window, floor lookup, relock timeout window and the falling request
function automatic longint seq_raise_bound(input int from_code, input int to_code);
  return 3 + 1 + seq_raise_timeout(from_code, to_code) + 18 + 4 + 1 +
         seq_cfg.relock_cycles() + 17 + 1;
endfunction

// One code per cluster from a register pair (FCODE_ACK0..1, GRANT0..1)
task automatic seq_read_codes(input addr_t first, output int codes[NUM_CLUSTERS]);
  logic [31:0] words [2];
  apb_read_ok(first, words[0]);
  apb_read_ok(word(first, 1), words[1]);
  for (int c = 0; c < NUM_CLUSTERS; c++) codes[c] = int'(words[c / 4][8 * (c % 4) +: 8]);
endtask

// Acknowledged code and clock fault of one cluster
task automatic seq_expect_cluster(input string where, input int cluster, input int code,
                                  input bit fault);
  int codes [NUM_CLUSTERS];
  bit faults[NUM_CLUSTERS];
  seq_read_codes(ADDR_FCODE_ACK0, codes);
  seq_clock_faults(faults);
  if (codes[cluster] != code) begin
    error($sformatf("%s: FCODE_ACK of cluster %0d is %0d, expected %0d", where, cluster,
                    codes[cluster], code));
  end
  if (faults[cluster] != fault) begin
    error($sformatf("%s: clock fault of cluster %0d is %0b, expected %0b", where, cluster,
                    faults[cluster], fault));
  end
endtask

// The plant clocks start at code 128, above a table that tops out lower, so
// they are moved inside it before the first command
task automatic seq_clock_start(input int code);
  u_plant.g_cluster[0].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[1].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[2].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[3].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[4].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[5].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[6].u_clkgen.set_point(code, 0);
  u_plant.g_cluster[7].u_clkgen.set_point(code, 0);
endtask

// Every cluster acknowledged at the code with no request open, on the pins
function automatic bit seq_all_at(input int code);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (seq_ref.requesting[c] || seq_ref.freq_acked[c] != code) return 1'b0;
  end
  return 1'b1;
endfunction

// Drives a stimulus override for some cycles, clear of the sampling edge
task automatic seq_pulse_freq_ack(input int cluster, input int cycles);
  @(negedge clk);
  freq_ack_inject[cluster] = 1'b1;
  repeat (cycles) @(negedge clk);
  freq_ack_inject[cluster] = 1'b0;
endtask

task automatic seq_pulse_reg_ack(input int rail);
  @(negedge clk);
  reg_ack_inject[rail] = 1'b1;
  @(negedge clk);
  reg_ack_inject[rail] = 1'b0;
endtask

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

// A command that times out in the safe point is a final fault
task automatic test_reg_final_fault_in_safe();
  int issues_at_fault;
  set_max_cycles(12_000_000);
  seq_prepare();
  seq_enable();
  seq_wait_settled();
  seq_fixed_all(180);
  seq_wait_settled();

  // Compute regulator silent, then the firmware safe point lowers the rail
  u_plant.u_reg_compute.no_ack = 1'b1;
  seq_ctrl(1'b1, 1'b1);
  wait_cycles((seq_cfg.retries + 2) * seq_raise_timeout(0, 255));
  seq_expect_status(STATUS_REG_FAULT + RAIL_COMPUTE, 1'b1, "REG_FAULT compute");
  seq_expect_status(STATUS_REG_FAULT + RAIL_UNCORE, 1'b0, "REG_FAULT uncore");
  seq_expect_irq(IRQ_BIT_REG_FAULT, "REG_FAULT");

  // The faulted rail gets nothing more, even after the safe request is gone
  issues_at_fault = seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  seq_ctrl(1'b1, 1'b0);
  wait_cycles(4 * seq_raise_timeout(0, 255));
  if (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) != issues_at_fault) begin
    error("a command went to a rail with a final fault");
  end
  seq_expect_status(STATUS_REG_FAULT + RAIL_COMPUTE, 1'b1, "REG_FAULT compute held");

  // Regulator back and fault cleared
  u_plant.u_reg_compute.no_ack = 1'b0;
  wait_cycles(seq_cfg.drain_cycles() + seq_raise_timeout(0, 255));
  seq_fault_clear();
  seq_wait_settled();
  seq_expect_status(STATUS_REG_FAULT + RAIL_COMPUTE, 1'b0, "REG_FAULT compute after clear");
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
  seq_cfg.quiet = 'h1100;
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

// Every commit restarts the limiter's windows, so the power model is staged
// with its present settings at each COMMIT write that finds none staged
task automatic seq_follow_commits();
  forever begin
    @(posedge clk);
    if (apb.psel === 1'b1 && apb.penable === 1'b1 && apb.pwrite === 1'b1 &&
        apb.pready === 1'b1 && apb.paddr == ADDR_COMMIT && apb.pstrb[0] === 1'b1 &&
        apb.pwdata[COMMIT_PENDING] === 1'b1 && !pwr_model.commit_waiting) begin
      pwr_model.stage(pwr_model.cfg);
    end
  end
endtask

// Limiter cut while a raise is in flight. The power model follows the whole
// test and checks the limiter's windows and ceiling every microsecond once
// the raise is committed.
task automatic test_cap_lowered_during_raise();
  logic [31:0] total;
  power_config lowered;
  set_max_cycles(8_000_000);
  fork
    seq_follow_commits();
  join_none
  seq_prepare(SEQ_GUARD_C, 0);
  seq_fixed_all(100);
  pwr_model.set_enabled(1'b1);
  seq_enable();
  pwr_running = 1'b1;
  seq_wait_settled();
  wait_us(200);
  apb_read_ok(ADDR_TOTAL_PWR, total);

  seq_fixed_all(240);
  pwr_arb              = seq_arb;
  pwr_monitor_on       = 1'b1;
  pwr_ceiling_check_on = 1'b1;
  while (!seq_ref.in_flight[RAIL_COMPUTE]) @(posedge clk);
  lowered          = pwr_model.cfg.copy();
  lowered.limit[0] = int'(total[17:0]);
  apb_write_ok(ADDR_LIMIT0, total[17:0]);
  pwr_model.stage(lowered);
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  wait_us(2000);
  if (u_plant.u_invariants.total_violations() != 0) error("invariant violated under the cap cut");
  if (!pwr_active_seen) error("limiter ceiling never activated under the cap cut");
  pwr_finish_checks(1900);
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
// Faulted clusters across a re-enable
// ============================================================================
// Cluster 3 times out on a raise to 170 and its late ack completes the
// request. Its fault then keeps it at 170 through a disable and a re-enable,
// and the compute rail settles for 170, not for the table top.
task automatic test_reenable_keeps_faulted_cluster();
  int          faulted_code;
  int          issues_before;
  bit          faults      [NUM_CLUSTERS];
  logic [31:0] rail;
  set_max_cycles(10_000_000);
  faulted_code = 170;
  seq_prepare();
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();

  // Late ack on a raise
  seq_ack_late[3] = int'(seq_cfg.relock_cycles()) + 30_000;
  seq_fixed_all(faulted_code);
  while (freq_req[3] !== 1'b1) @(posedge clk);
  wait_cycles(seq_cfg.relock_cycles() + 2000);
  seq_clock_faults(faults);
  if (!faults[3]) error("no clock fault on cluster 3 after its timeout");
  seq_expect_irq(IRQ_BIT_CLK_FAULT, "CLK_FAULT");
  while (freq_req[3] !== 1'b0 || freq_ack[3] !== 1'b0) @(posedge clk);
  seq_ack_late[3] = 0;

  // The others fall below the faulted cluster
  seq_fixed_all(120);
  seq_wait_settled();
  seq_check_settled("cluster 3 faulted");
  seq_expect_cluster("before the disable", 3, faulted_code, 1'b1);

  seq_disable();
  seq_check_settled("disabled", 1'b1);
  seq_expect_cluster("disabled", 3, faulted_code, 1'b1);
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b1, "PARTIAL_SAFE");

  seq_enable();
  seq_wait_settled();
  seq_check_settled("enabled again");
  seq_expect_cluster("enabled again", 3, faulted_code, 1'b1);
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b0, "PARTIAL_SAFE");
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[23:16]) != seq_cfg.compute_code_for(faulted_code) ||
      int'(rail[7:0]) != seq_cfg.compute_code_for(faulted_code)) begin
    error($sformatf("compute rail at %0d with target %0d, cluster 3 at %0d needs %0d", rail[7:0],
                    rail[23:16], faulted_code, seq_cfg.compute_code_for(faulted_code)));
  end

  // Nothing moves while the fault holds
  issues_before = seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  wait_us(100);
  if (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) != issues_before) begin
    error("compute rail commanded again with the grants unchanged");
  end

  seq_fault_clear();
  seq_wait_settled();
  seq_expect_cluster("after the fault clear", 3, 120, 1'b0);
  seq_check_settled("after the fault clear");
endtask

// Cluster 5 never answers a raise to 180, times out and is disabled with its
// request still high while the others run at 120. In the quiet period of the
// re-enable a stray clock ack and a stray regulator ack are ignored, and the
// ack of cluster 5 is taken.
task automatic test_quiet_period_faulted_ack();
  int          clk_unexp_before;
  int          reg_unexp_before;
  int          count_now;
  int          codes_before[NUM_CLUSTERS];
  int          codes_now   [NUM_CLUSTERS];
  bit          faults      [NUM_CLUSTERS];
  logic [31:0] rail_before;
  logic [31:0] rail_now;
  logic [31:0] ctrl;
  logic [31:0] irq_status;
  longint      enabled_at;
  longint      quiet_end;
  set_max_cycles(10_000_000);
  seq_prepare();
  apb_write_ok(ADDR_QUIET, (32'h4 << 16) | 32'(SEQ_LONG_QUIET));
  seq_cfg.quiet = SEQ_LONG_QUIET;
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();

  // Raise left unanswered
  seq_no_ack[5] = 1'b1;
  seq_fixed_all(180);
  while (freq_req[5] !== 1'b1) @(posedge clk);
  wait_cycles(seq_cfg.relock_cycles() + 2000);
  seq_clock_faults(faults);
  if (!faults[5]) error("no clock fault on cluster 5 after its timeout");
  seq_expect_irq(IRQ_BIT_CLK_FAULT, "CLK_FAULT");
  seq_fixed_all(120);
  seq_wait_settled(SEQ_SETTLE_LIMIT, 8'h20);
  seq_check_settled("cluster 5 faulted");

  // Disable with the request open
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_SAFE);
  seq_ctrl(1'b0, 1'b0);
  seq_wait_settled(SEQ_SETTLE_LIMIT, 8'h20);
  seq_expect_state("disabled", 1'b0, 1'b0, 1'b0, 1'b1);
  seq_check_settled("disabled", 1'b1);
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b1, "PARTIAL_SAFE");
  if (freq_req[5] !== 1'b1) error("request of cluster 5 fell without an ack");
  seq_counter(ADDR_CLK_UNEXP, 0, clk_unexp_before);
  seq_counter(ADDR_REG_UNEXP, RAIL_COMPUTE, reg_unexp_before);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_UNEXP_ACK);

  // Re-enable
  seq_ref.start_up();
  apb_read_ok(ADDR_CTRL, ctrl);
  apb_write_ok(ADDR_CTRL, ctrl | (32'h1 << CTRL_EN));
  enabled_at      = cycle_count;
  quiet_end       = enabled_at + seq_cfg.quiet_cycles();
  seq_quiet_until = quiet_end;
  seq_quiet_watch = 1'b1;
  wait_cycles(8);
  seq_expect_state("quiet period", 1'b1, 1'b0, 1'b1, 1'b1);
  seq_read_codes(ADDR_FCODE_ACK0, codes_before);
  apb_read_ok(ADDR_RAIL_STATUS, rail_before);

  // Stray acks on an idle channel and on the compute rail
  seq_pulse_freq_ack(1, 4);
  seq_pulse_reg_ack(RAIL_COMPUTE);
  wait_cycles(16);
  seq_read_codes(ADDR_FCODE_ACK0, codes_now);
  foreach (codes_now[c]) begin
    if (codes_now[c] != codes_before[c]) begin
      error($sformatf("stray ack in the quiet period moved cluster %0d from %0d to %0d", c,
                      codes_before[c], codes_now[c]));
    end
  end
  apb_read_ok(ADDR_RAIL_STATUS, rail_now);
  if (rail_now[15:0] !== rail_before[15:0]) begin
    error($sformatf("stray regulator ack moved RAIL_STATUS codes from 0x%04h to 0x%04h",
                    rail_before[15:0], rail_now[15:0]));
  end

  // The faulted channel takes its own ack
  seq_no_ack[5] = 1'b0;
  for (int i = 0; i < 64 && freq_req[5] === 1'b1; i++) @(posedge clk);
  if (freq_req[5] !== 1'b0) error("request of cluster 5 still high after its ack");
  wait_cycles(8);
  seq_expect_status(STATUS_QUIET, 1'b1, "QUIET");
  seq_read_codes(ADDR_FCODE_ACK0, codes_now);
  foreach (codes_now[c]) begin
    if (c == 5 && codes_now[c] != 180) begin
      error($sformatf("cluster 5 at %0d after its ack in the quiet period, expected 180",
                      codes_now[c]));
    end else if (c != 5 && codes_now[c] != codes_before[c]) begin
      error($sformatf("cluster %0d moved from %0d to %0d in the quiet period", c,
                      codes_before[c], codes_now[c]));
    end
  end
  seq_clock_faults(faults);
  if (!faults[5]) error("clock fault of cluster 5 cleared by its late ack");
  seq_counter(ADDR_CLK_UNEXP, 0, count_now);
  if (count_now != clk_unexp_before) begin
    error($sformatf("CLK_UNEXP went from %0d to %0d in the quiet period", clk_unexp_before,
                    count_now));
  end
  seq_counter(ADDR_REG_UNEXP, RAIL_COMPUTE, count_now);
  if (count_now != reg_unexp_before) begin
    error($sformatf("REG_UNEXP compute went from %0d to %0d in the quiet period",
                    reg_unexp_before, count_now));
  end
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_BIT_UNEXP_ACK]) error("IRQ_STATUS.UNEXP_ACK set in the quiet period");
  if (cycle_count >= quiet_end) error("quiet-period stimulus ran past the shortest quiet period");

  // Running with cluster 5 held by its fault
  enable_and_wait_running();
  seq_quiet_watch = 1'b0;
  seq_expect_state("running", 1'b1, 1'b1, 1'b0, 1'b0);
  seq_wait_settled();
  seq_check_settled("running");
  seq_expect_cluster("running", 5, 180, 1'b1);
  seq_counter(ADDR_CLK_UNEXP, 0, count_now);
  if (count_now != clk_unexp_before) error("CLK_UNEXP counted after the quiet period");

  seq_fault_clear();
  seq_wait_settled();
  seq_expect_cluster("after the fault clear", 5, 120, 1'b0);
  seq_check_settled("after the fault clear");
endtask

// ============================================================================
// Goal and wanted code
// ============================================================================
// After an enable every VCO code is unknown, so a request below 128 counts
// one code above itself. With FIXED exactly on an entry the rail target must
// cover that code, or the raise waits for a rail that never rises. At rest
// the clusters dip one code and return, after which the VCO codes are known
// and the target falls to the grant's own entry. The second entry is raised
// from the first.
task automatic test_grant_on_entry_unknown_vco();
  int          entries[2];
  int          grant;
  longint      bound;
  longint      start;
  logic [31:0] rail;
  bit          faults [NUM_CLUSTERS];
  set_max_cycles(6_000_000);
  entries = '{6, 10};
  seq_prepare();
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  foreach (entries[n]) begin
    grant = seq_cfg.vf_fcode[RAIL_COMPUTE][entries[n]];
    if (grant >= 128) error($sformatf("entry %0d at %0d is not below 128", entries[n], grant));
    apb_read_ok(ADDR_RAIL_STATUS, rail);
    bound = seq_raise_bound(int'(rail[7:0]), seq_cfg.compute_code_for(grant + 1));
    seq_fixed_all(grant);
    start = cycle_count;
    while (!seq_all_at(grant) && cycle_count - start < bound) @(posedge clk);
    if (!seq_all_at(grant)) begin
      error($sformatf("clusters not at the grant %0d within %0d cycles", grant, bound));
    end
    metric($sformatf("seq_entry_%0d_raise", entries[n]), real'(cycle_count - start), "cycles",
           real'(bound));
    seq_wait_settled();
    seq_check_settled($sformatf("grant %0d", grant));
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!seq_ref.vco_known[c] || seq_ref.vco[c] != grant) begin
        error($sformatf("cluster %0d VCO code not known at %0d", c, grant));
      end
    end
    apb_read_ok(ADDR_RAIL_STATUS, rail);
    if (int'(rail[23:16]) != seq_cfg.compute_code_for(grant)) begin
      error($sformatf("compute target %0d for grant %0d, which needs %0d", rail[23:16], grant,
                      seq_cfg.compute_code_for(grant)));
    end
  end
  seq_clock_faults(faults);
  foreach (faults[c]) if (faults[c]) error($sformatf("clock fault on cluster %0d", c));
  if (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) != 0) error("compute command retried");
endtask

// A table topping out below 128 with FIXED at the top: with the VCO codes
// unknown the grant would run one code above the table, so every cluster
// first rests one code lower, with its VCO code pinned there. A dip of one
// code and back makes the code known, and the cluster then rises to the
// table top. FIXED at 255 clips to the same grant.
task automatic test_grant_at_table_top_below_128();
  int        top;
  int        grants        [NUM_CLUSTERS];
  int        acks          [NUM_CLUSTERS];
  int        requests_seen [NUM_CLUSTERS];
  int        issues_seen   [NUM_RAILS];
  int        settings      [2];
  set_max_cycles(8_000_000);
  seq_prepare_tables(seq_low_table(), default_vf_table(), SEQ_LOW_FCODE_BASE);
  top = seq_cfg.table_top();
  seq_clock_start(top);
  if (top >= 128) error($sformatf("table top %0d is not below 128", top));
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  settings = '{top, 255};
  foreach (settings[n]) begin
    seq_fixed_all(settings[n]);
    seq_wait_settled();
    seq_check_settled($sformatf("FIXED %0d", settings[n]));
    seq_read_codes(ADDR_GRANT0, grants);
    seq_read_codes(ADDR_FCODE_ACK0, acks);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (grants[c] != top) begin
        error($sformatf("FIXED %0d: grant of cluster %0d is %0d, table top %0d", settings[n], c,
                        grants[c], top));
      end
      if (acks[c] != top) begin
        error($sformatf("FIXED %0d: cluster %0d at %0d, expected %0d", settings[n], c, acks[c],
                        top));
      end
      if (!seq_ref.vco_known[c] || seq_ref.vco[c] != top) begin
        error($sformatf("FIXED %0d: VCO code of cluster %0d not known at %0d", settings[n], c,
                        top));
      end
    end

    // No request or command while nothing changes
    foreach (requests_seen[c]) requests_seen[c] = seq_ref.count(SEQ_CLK_REQ, c);
    foreach (issues_seen[r]) issues_seen[r] = seq_ref.count(SEQ_REG_ISSUE, r);
    wait_us(200);
    foreach (requests_seen[c]) begin
      if (seq_ref.count(SEQ_CLK_REQ, c) != requests_seen[c]) begin
        error($sformatf("FIXED %0d: cluster %0d requested %0d more times at its goal",
                        settings[n], c, seq_ref.count(SEQ_CLK_REQ, c) - requests_seen[c]));
      end
    end
    foreach (issues_seen[r]) begin
      if (seq_ref.count(SEQ_REG_ISSUE, r) != issues_seen[r]) begin
        error($sformatf("FIXED %0d: rail %0d commanded again at rest", settings[n], r));
      end
    end
  end
  if (u_plant.u_invariants.total_violations() != 0) error("invariant violated at the table top");
endtask

// Every cluster relocks to an odd VCO code V and hops to V >> 1, which runs
// at V / 2, half a code above its code. It then hops down to V >> 2 and is
// granted V >> 1 again: that raise is a hop whose effective code lies in the
// next table entry, so the rail target must cover it. The last raise, to
// the code V / 2 rounds up to, is a relock. The safe code is lowered so that
// V >> 2 can be granted.
task automatic test_hop_odd_vco_then_raise();
  int vco_codes  [NUM_CLUSTERS];
  int codes      [NUM_CLUSTERS];
  int hops_before[NUM_CLUSTERS];
  int shifts     [3];
  vf_table_t entries;
  set_max_cycles(10_000_000);
  vco_codes = '{201, 213, 177, 237, 189, 225, 249, 203};
  entries = seq_compute_table();
  seq_prepare_tables(entries, entries, SEQ_HOP_SAFE_FCODE);
  seq_write_fixed(vco_codes);
  commit_and_wait();
  seq_enable();
  seq_wait_settled();
  seq_check_settled("at the odd VCO codes");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (u_plant.vco_code[c] != vco_codes[c]) begin
      error($sformatf("cluster %0d VCO at %0d, not %0d", c, u_plant.vco_code[c], vco_codes[c]));
    end
  end

  // Hops: down by one, down by two, back up to one
  shifts = '{1, 2, 1};
  foreach (shifts[n]) begin
    foreach (codes[c]) begin
      codes[c]       = vco_codes[c] >> shifts[n];
      hops_before[c] = seq_hop_count[c];
    end
    seq_write_fixed(codes);
    commit_and_wait();
    seq_wait_settled();
    seq_check_settled($sformatf("after hop %0d to V >> %0d", n, shifts[n]));
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      seq_expect_cluster($sformatf("after hop %0d", n), c, codes[c], 1'b0);
      if (seq_hop_count[c] != hops_before[c] + 1 || u_plant.vco_code[c] != vco_codes[c]) begin
        error($sformatf("cluster %0d reached %0d with %0d hops and VCO %0d", c, codes[c],
                        seq_hop_count[c] - hops_before[c], u_plant.vco_code[c]));
      end
    end
  end

  // Relock to the rounded-up code
  foreach (codes[c]) codes[c] = (vco_codes[c] + 1) >> 1;
  seq_write_fixed(codes);
  commit_and_wait();
  seq_wait_settled();
  seq_check_settled("after the raise");
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    seq_expect_cluster("after the raise", c, codes[c], 1'b0);
    if (u_plant.vco_code[c] != codes[c]) begin
      error($sformatf("cluster %0d VCO at %0d after the raise, expected a relock to %0d", c,
                      u_plant.vco_code[c], codes[c]));
    end
  end
  if (u_plant.u_invariants.total_violations() != 0) error("invariant violated around the hops");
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
// Usable compute entries
// ============================================================================
// With the default tables entry 0 has voltage code 40, so a guard of 216
// leaves no usable entry and a guard of 215 leaves entry 0 alone.
localparam int SEQ_GUARD_NONE   = 216;
localparam int SEQ_GUARD_FIRST  = 215;
localparam int SEQ_SHORT_EPOCH  = 10;
localparam int SEQ_COMMIT_LEAD  = 2000;

task automatic seq_expect_table_err(input string where, input logic [31:0] info);
  logic [31:0] value;
  apb_read_ok(ADDR_TABLE_ERR_INFO, value);
  if (value != info) begin
    error($sformatf("%s: TABLE_ERR_INFO 0x%02h, expected 0x%02h", where, value, info));
  end
endtask

task automatic seq_expect_no_table_irq(input string where);
  logic [31:0] irq_status;
  apb_read_ok(ADDR_IRQ_STATUS, irq_status);
  if (irq_status[IRQ_BIT_TABLE_ERR]) error($sformatf("%s: IRQ_STATUS.TABLE_ERR set", where));
endtask

// Epochs of 10 µs, so that a commit is made within 4,000 cycles
task automatic seq_short_epochs();
  apb_write_ok(ADDR_TIMEBASE, 32'(400) | (32'(SEQ_SHORT_EPOCH) << TIMEBASE_EPOCH_LSB));
endtask

task automatic seq_commit_guard(input int guard_c);
  seq_write_rail_cfg(guard_c, SEQ_SLEW);
  commit_and_wait();
endtask

// The enable is refused with TABLE_ERR_INFO bit 5 alone, and nothing is
// commanded. While disabled every grant is SAFE.FCODE and the compute target
// is 255.
task automatic test_enable_no_usable_entry();
  logic [31:0] value;
  logic [31:0] status;
  int          seen_before;
  int          moves;

  set_max_cycles(2_000_000);
  seq_prepare(SEQ_GUARD_NONE);
  seq_fixed_all(200);
  wait_cycles(16);

  apb_read_ok(ADDR_GRANT0, value);
  if (value != {4{8'(SEQ_SAFE_FCODE)}}) error($sformatf("GRANT0 0x%08h", value));
  apb_read_ok(ADDR_GRANT1, value);
  if (value != {4{8'(SEQ_SAFE_FCODE)}}) error($sformatf("GRANT1 0x%08h", value));
  apb_read_ok(ADDR_RAIL_STATUS, value);
  if (value[23:16] != 8'hFF) error($sformatf("compute target %0d, expected 255", value[23:16]));

  seq_monitor_on = 1'b1;
  seen_before    = seq_ref.history.size();
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_TABLE_ERR);
  seq_ctrl(1'b1, 1'b0);
  apb_read_ok(ADDR_STATUS, status);
  if (status[STATUS_ENABLED]) error("enable with no usable compute entry was accepted");
  apb_read_ok(ADDR_CTRL, value);
  if (value[CTRL_EN]) error("CTRL.EN set after a refused enable");
  seq_expect_table_err("refused", 32'h1 << TERR_NO_USABLE);
  seq_expect_irq(IRQ_BIT_TABLE_ERR, "TABLE_ERR");

  wait_cycles(3 * seq_cfg.quiet_cycles());
  moves = seq_ref.history.size() - seen_before;
  if (moves != 0) error($sformatf("%0d commands or requests after a refused enable", moves));
  seq_expect_state("after the refused enable", 1'b0, 1'b0, 1'b0, 1'b1);
endtask

// Entry 0 alone is usable: the start-up reaches RUNNING, the grants stop at
// its fcode and the rail settles at its guarded code of 255
task automatic test_enable_first_entry_only();
  set_max_cycles(4_000_000);
  seq_prepare(SEQ_GUARD_FIRST);
  seq_fixed_all(200);
  seq_enable();
  seq_expect_table_err("enabled", 32'h0);
  seq_wait_settled();
  seq_check_settled("entry 0 only");

  seq_ctrl(1'b1, 1'b1);
  seq_wait_settled();
  seq_check_settled("safe point", 1'b1);
  seq_ctrl(1'b1, 1'b0);
  seq_wait_settled();
  seq_check_settled("after the safe point");
endtask

// A guard committed while enabled that leaves no usable entry is reported as
// a table error. The controller stays enabled, the clusters fall to the safe
// code and the rail rises to 255 until a later commit restores the guard. A
// commit while disabled reports nothing, and the next enable is refused.
task automatic test_guard_commit_no_usable_entry();
  logic [31:0] status;
  longint      tick_cycle;
  longint      period;

  set_max_cycles(6_000_000);
  seq_short_epochs();
  seq_prepare();
  seq_fixed_all(180);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  // Running
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_TABLE_ERR);
  seq_commit_guard(SEQ_GUARD_NONE);
  seq_expect_table_err("guard committed while running", 32'h1 << TERR_NO_USABLE);
  seq_expect_irq(IRQ_BIT_TABLE_ERR, "TABLE_ERR");
  seq_expect_state("guard committed while running", 1'b1, 1'b1, 1'b0, 1'b0);
  seq_wait_settled();
  seq_check_settled("no usable entry");

  seq_commit_guard(SEQ_GUARD_C);
  seq_expect_table_err("guard restored", 32'h0);
  seq_expect_no_table_irq("guard restored");
  seq_wait_settled();
  seq_check_settled("guard restored");

  // Disabled
  seq_disable();
  seq_commit_guard(SEQ_GUARD_NONE);
  seq_expect_table_err("guard committed while disabled", 32'h0);
  seq_expect_no_table_irq("guard committed while disabled");
  seq_ctrl(1'b1, 1'b0);
  apb_read_ok(ADDR_STATUS, status);
  if (status[STATUS_ENABLED]) error("enable with no usable compute entry was accepted");
  seq_expect_table_err("refused", 32'h1 << TERR_NO_USABLE);
  seq_expect_irq(IRQ_BIT_TABLE_ERR, "TABLE_ERR");

  // Quiet period: the enable passes on the active guard, and the commit that
  // leaves no usable entry lands 2,000 cycles into the quiet period. The phase
  // model times RUNNING against the start-up safe point.
  seq_phase_watch = 1'b1;
  seq_commit_guard(SEQ_GUARD_C);
  apb_write_ok(ADDR_RAIL_CFG, (32'(SEQ_SLEW) << 28) | (32'(SEQ_SLEW) << 24) |
                              (32'(SEQ_UNCORE_SEL) << 16) | 32'(SEQ_GUARD_NONE));
  do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  tick_cycle = cycle_count;
  do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  period     = cycle_count - tick_cycle;
  tick_cycle = cycle_count;
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  wait_until_cycle(tick_cycle + period - SEQ_COMMIT_LEAD);
  seq_cfg.ll_guard[RAIL_COMPUTE] = SEQ_GUARD_NONE;
  fork
    seq_enable();
    begin
      do @(posedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
      if (u_dut.dvfs_bus.quiet !== 1'b1) error("the guard was committed outside the quiet period");
    end
  join
  seq_expect_table_err("guard committed in the quiet period", 32'h1 << TERR_NO_USABLE);
  seq_expect_irq(IRQ_BIT_TABLE_ERR, "TABLE_ERR");
  seq_wait_settled();
  seq_check_settled("start-up with no usable entry");
endtask

// ============================================================================
// DRAIN committed while a command is unanswered
// ============================================================================
// The compute regulator answers none of the three issues of a raise, and a
// shorter DRAIN is committed before the last one times out. The abandoned
// command keeps the drain time loaded at its last issue, so the safe point's
// lowering waits the long DRAIN from the abandonment. After the fault clear
// the new DRAIN applies from the next acknowledge.
localparam int SEQ_DRAIN_SHORT = 'h40;

task automatic test_drain_commit_unanswered();
  longint last_retry;
  longint timeout;
  longint long_drain;
  longint drain_start;
  longint issued_at;
  int     issues_before;

  set_max_cycles(4_000_000);
  seq_short_epochs();
  seq_prepare();
  seq_fixed_all(100);

  // The phase model tells the model which issues fall in the safe point
  seq_phase_watch = 1'b1;
  seq_enable();
  seq_wait_settled();
  long_drain = seq_cfg.drain_cycles();

  // Raise never answered
  u_plant.u_reg_compute.no_ack = 1'b1;
  seq_fixed_all(160);
  while (seq_ref.count(SEQ_REG_RETRY, RAIL_COMPUTE) < seq_cfg.retries) @(posedge clk);
  last_retry = seq_ref.issue_cycle[RAIL_COMPUTE];
  timeout    = seq_ref.timeout_len[RAIL_COMPUTE];

  apb_write_ok(ADDR_REG_DRAIN, 32'(SEQ_DRAIN_SHORT));
  commit_and_wait();
  seq_cfg.drain = SEQ_DRAIN_SHORT;
  u_plant.u_invariants.drain_cycles = seq_cfg.drain_cycles();
  if (!seq_ref.in_flight[RAIL_COMPUTE] || cycle_count >= last_retry + timeout) begin
    error("DRAIN committed after the last retry timed out");
  end

  // Abandoned, then the safe point lowers the rail after the old drain time
  issues_before = seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  while (seq_ref.in_flight[RAIL_COMPUTE]) @(posedge clk);
  u_plant.u_reg_compute.no_ack = 1'b0;
  while (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before &&
         cycle_count < last_retry + timeout + 2 * long_drain) begin
    @(posedge clk);
  end
  issued_at = seq_ref.issue_cycle[RAIL_COMPUTE];
  if (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before) begin
    error("no compute command after the abandonment");
  end else if (issued_at < last_retry + timeout + long_drain) begin
    error($sformatf("compute code issued %0d cycles after the last retry, timeout %0d, drain %0d",
                    issued_at - last_retry, timeout, long_drain));
  end
  seq_expect_status(STATUS_SAFE, 1'b1, "SAFE");
  seq_expect_irq(IRQ_BIT_SAFE, "SAFE");
  seq_wait_settled();
  seq_check_settled("safe point", 1'b1);

  // Back at the fixed point, then one acknowledge lost under the new DRAIN
  seq_fault_clear();
  seq_wait_settled();
  seq_check_settled("after fault clear");
  u_plant.u_reg_compute.drop_ack_count = 1;
  seq_fixed_all(200);
  seq_wait_settled();
  drain_start   = seq_ref.drain_start[RAIL_COMPUTE];
  issues_before = seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE);
  seq_fixed_all(230);
  while (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before &&
         cycle_count < drain_start + long_drain) begin
    @(posedge clk);
  end
  issued_at = seq_ref.issue_cycle[RAIL_COMPUTE];
  if (seq_ref.count(SEQ_REG_ISSUE, RAIL_COMPUTE) == issues_before) begin
    error("new DRAIN not in force after the next acknowledge");
  end else if (issued_at < drain_start + seq_cfg.drain_cycles()) begin
    error($sformatf("new compute code %0d cycles after the last ack, drain is %0d",
                    issued_at - drain_start, seq_cfg.drain_cycles()));
  end
  seq_wait_settled();
  seq_check_settled("after the new drain");
endtask

// The uncore target saturates at 255 when the guard takes the selected entry
// past the top of the code range
localparam int SEQ_UNCORE_VCODE_BASE = 100;
localparam int SEQ_UNCORE_VCODE_STEP = 5;
localparam int SEQ_HIGH_GUARD_U      = 200;

task automatic test_arb_uncore_saturated();
  vf_table_t   uncore;
  logic [31:0] value;

  set_max_cycles(4_000_000);
  uncore = default_vf_table();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    uncore[i].vcode = VCODE_W'(SEQ_UNCORE_VCODE_BASE + SEQ_UNCORE_VCODE_STEP * i);
  end
  seq_prepare_tables(default_vf_table(), uncore, SEQ_SAFE_FCODE);
  set_safe(fcode_t'(SEQ_SAFE_FCODE), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_UNCORE_VCODE_BASE));
  seq_cfg.safe_vcode[RAIL_UNCORE] = SEQ_UNCORE_VCODE_BASE;
  apb_write_ok(ADDR_RAIL_CFG, (32'(SEQ_SLEW) << 28) | (32'(SEQ_SLEW) << 24) |
                              (32'(SEQ_UNCORE_SEL) << 16) | (32'(SEQ_HIGH_GUARD_U) << 8) |
                              32'(SEQ_GUARD_C));
  seq_cfg.ll_guard[RAIL_UNCORE] = SEQ_HIGH_GUARD_U;
  seq_fixed_all(160);

  seq_enable();
  seq_wait_settled();
  seq_check_settled("uncore saturated");
  apb_read_ok(ADDR_RAIL_STATUS, value);
  if (value[31:24] != 8'hFF || value[15:8] != 8'hFF) begin
    error($sformatf("uncore target %0d, acknowledged %0d, expected 255", value[31:24], value[15:8]));
  end

  // The safe point takes SAFE.VCODE_U instead
  seq_ctrl(1'b1, 1'b1);
  seq_wait_settled();
  seq_check_settled("safe point", 1'b1);
  seq_ctrl(1'b1, 1'b0);
  seq_wait_settled();
  seq_check_settled("after the safe point");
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
    "reg_final_fault_in_safe":            test_reg_final_fault_in_safe();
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
    "reenable_keeps_faulted_cluster":     test_reenable_keeps_faulted_cluster();
    "quiet_period_faulted_ack":           test_quiet_period_faulted_ack();
    "grant_on_entry_unknown_vco":         test_grant_on_entry_unknown_vco();
    "grant_at_table_top_below_128":       test_grant_at_table_top_below_128();
    "hop_odd_vco_then_raise":             test_hop_odd_vco_then_raise();
    "disable_during_start_up":            test_disable_during_start_up();
    "disable_before_start_command":       test_disable_before_start_command();
    "fault_clear_meets_clock_fault":      test_fault_clear_meets_clock_fault();
    "enable_no_usable_entry":             test_enable_no_usable_entry();
    "enable_first_entry_only":            test_enable_first_entry_only();
    "guard_commit_no_usable_entry":       test_guard_commit_no_usable_entry();
    "drain_commit_unanswered":            test_drain_commit_unanswered();
    "arb_uncore_saturated":               test_arb_uncore_saturated();
    "table_write_while_stopping":         test_table_write_while_stopping();
    default: begin
      if ($sscanf(name, "seq_random_%d", seed) == 1) test_seq_random(seed);
      else found = 1'b0;
    end
  endcase
  if (found) seq_plant_errors();
endtask

// ============================================================================
// Table write while the disable settles
// ============================================================================
localparam int STOP_TABLE_SAFE = 70;
localparam int STOP_TABLE_CAP  = 66;
localparam int STOP_TABLE_HIGH = 100;
localparam int STOP_TABLE_LAST = VF_ENTRIES - 1;

// Compute table capped below the safe code, with its last entry out of use
// (guarded code past 255) or brought into use at the voltage of the entry
// below it
function automatic vf_table_t seq_stop_table(input bit last_in_use);
  vf_table_t entries = default_vf_table();
  for (int i = 1; i < STOP_TABLE_LAST; i++) entries[i].fcode = FCODE_W'(STOP_TABLE_CAP);
  entries[STOP_TABLE_LAST].vcode = last_in_use ? entries[STOP_TABLE_LAST-1].vcode : VCODE_W'(250);
  entries[STOP_TABLE_LAST].fcode = FCODE_W'(STOP_TABLE_HIGH);
  return entries;
endfunction

task automatic seq_write_stop_entry(input vf_table_t entries);
  apb_write_ok(word(ADDR_VF_COMPUTE0, STOP_TABLE_LAST), {16'h0, entries[STOP_TABLE_LAST]});
  seq_cfg.set_entry(RAIL_COMPUTE, STOP_TABLE_LAST, int'(entries[STOP_TABLE_LAST].vcode),
                    int'(entries[STOP_TABLE_LAST].fcode));
  u_plant.store_vf_table(RAIL_COMPUTE, entries);
endtask

// After a disable the safe code is raised above every usable table entry, so
// the clusters wait at the top while the sequencer settles. Two back-to-back
// writes of the last entry bring it into use and take it out again. No
// cluster may rise on the entry that was in use for two cycles only; the
// model and the plant check every request against the table in force.
task automatic test_table_write_while_stopping();
  vf_table_t   capped;
  vf_table_t   opened;
  logic [31:0] status;
  int          codes[NUM_CLUSTERS];
  longint      start;
  set_max_cycles(6_000_000);
  capped = seq_stop_table(1'b0);
  opened = seq_stop_table(1'b1);
  seq_prepare_tables(capped, default_vf_table(), SEQ_SAFE_FCODE);
  seq_clock_start(seq_cfg.table_top());
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  seq_ctrl(1'b0, 1'b0);
  set_safe(fcode_t'(STOP_TABLE_SAFE), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_SAFE_VCODE_U));
  seq_cfg.safe_fcode = STOP_TABLE_SAFE;
  seq_wait_settled();
  apb_read_ok(ADDR_STATUS, status);
  if (status[STATUS_ENABLED] || !status[STATUS_SAFE]) begin
    error($sformatf("STATUS 0x%08h while the disable settles", status));
  end
  seq_read_codes(ADDR_FCODE_ACK0, codes);
  foreach (codes[c]) begin
    if (codes[c] > STOP_TABLE_CAP) begin
      error($sformatf("cluster %0d at %0d above the capped table", c, codes[c]));
    end
  end

  seq_write_stop_entry(opened);
  seq_write_stop_entry(capped);
  wait_cycles(4 * seq_cfg.relock_cycles());
  seq_read_codes(ADDR_FCODE_ACK0, codes);
  foreach (codes[c]) begin
    if (codes[c] > STOP_TABLE_CAP) begin
      error($sformatf("cluster %0d at %0d after the entry was taken out of use", c, codes[c]));
    end
  end

  // The entry in use for good lets the clusters reach the safe code
  seq_write_stop_entry(opened);
  start = cycle_count;
  while (!seq_all_at(STOP_TABLE_SAFE) && cycle_count - start < SEQ_SETTLE_LIMIT) @(posedge clk);
  if (!seq_all_at(STOP_TABLE_SAFE)) error("clusters not at the safe code once the entry is in use");
  seq_wait_settled();
endtask

// ============================================================================
// Disable during start-up
// ============================================================================
localparam longint START_UP_LIMIT = 200_000;

// CTRL.EN is cleared once the start-up safe point has sent its first command
task automatic test_disable_during_start_up();
  logic   [31:0] ctrl;
  logic   [31:0] status;
  longint        start;

  set_max_cycles(8_000_000);
  seq_prepare();
  seq_ref.start_up();
  seq_monitor_on = 1'b1;
  apb_read_ok(ADDR_CTRL, ctrl);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_SAFE);
  apb_write_ok(ADDR_CTRL, ctrl | (32'h1 << CTRL_EN));

  start = cycle_count;
  do begin
    apb_read_ok(ADDR_STATUS, status);
  end while (status[STATUS_QUIET] && cycle_count - start < START_UP_LIMIT);
  while (freq_req == '0 && reg_cmd_valid == '0 && cycle_count - start < START_UP_LIMIT) begin
    @(posedge clk);
  end
  if (cycle_count - start >= START_UP_LIMIT) begin
    error($sformatf("no start-up command within %0d cycles", START_UP_LIMIT));
  end

  seq_expect_state("start-up", 1'b1, 1'b0, 1'b0, 1'b1);
  seq_disable();
  seq_check_settled("disabled in start-up", 1'b1);

  seq_enable();
  seq_wait_settled();
  seq_check_settled("enabled after an aborted start-up");
endtask

// ============================================================================
// Disable before the first start-up command
// ============================================================================
localparam int SEQ_ABORT_DELAYS   = 16;
localparam int SEQ_ABORT_WATCH    = 400;
localparam int SEQ_ABORT_SILENCE  = 6000;
localparam int SEQ_ACK_HOLDER     = 0;

// Phase model fed from the link signals. The targets are the model's, for
// the safe point outside the running phase.
function automatic void seq_watch_phase();
  arb_result_t expected;
  expected = seq_expected(seq_ref.phase != CTRL_RUN || seq_ref.safe_now);
  seq_ref.on_controller_cycle(cycle_count, u_dut.cfg_bus.enable === 1'b1,
                              u_dut.cfg_bus.safe_req === 1'b1, expected.target,
                              u_dut.dvfs_bus.quiet === 1'b1, u_dut.dvfs_bus.safe_active === 1'b1,
                              u_dut.dvfs_bus.running === 1'b1,
                              u_dut.dvfs_bus.partial_safe === 1'b1,
                              u_dut.dvfs_bus.clk_fault != '0);
endfunction

// Nothing may be commanded for a while from now
task automatic seq_expect_silence(input string where);
  seq_quiet_watch = 1'b1;
  seq_quiet_until = cycle_count + SEQ_ABORT_SILENCE;
  wait_cycles(SEQ_ABORT_SILENCE);
  seq_quiet_watch = 1'b0;
  seq_expect_state(where, 1'b0, 1'b0, 1'b0, 1'b1);
endtask

// One enable whose quiet period is held open by an acknowledge, then closed
// by releasing it. CTRL.EN is written to 0 so that the disable lands delay
// cycles after the release. Cycles are those of current_cycle(), -1 if the
// event was not seen.
task automatic seq_abort_enable(input int delay, output longint disable_cycle,
                                output longint quiet_end, output longint first_command);
  logic [NUM_CLUSTERS-1:0] requests;
  longint                  release_cycle;

  seq_ctrl(1'b1, 1'b0);
  wait_cycles(16);
  @(negedge clk);
  freq_ack_inject[SEQ_ACK_HOLDER] = 1'b1;
  wait_cycles(seq_cfg.quiet_cycles() + 64);
  if (u_dut.dvfs_bus.quiet !== 1'b1) error("held acknowledge did not keep the quiet period open");

  disable_cycle = -1;
  quiet_end     = -1;
  first_command = -1;
  requests      = freq_req;
  @(negedge clk);
  freq_ack_inject[SEQ_ACK_HOLDER] = 1'b0;
  release_cycle = current_cycle();
  fork
    begin
      repeat (delay + 1) @(posedge clk);
      seq_ctrl(1'b0, 1'b0);
    end
    repeat (SEQ_ABORT_WATCH) begin
      @(posedge clk);
      if (quiet_end < 0 && u_dut.dvfs_bus.quiet === 1'b0) quiet_end = current_cycle();
      if (disable_cycle < 0 && u_dut.cfg_bus.enable === 1'b0) disable_cycle = current_cycle();
      if (first_command < 0 && (reg_cmd_valid != '0 || (freq_req & ~requests) != '0)) begin
        first_command = current_cycle();
      end
      requests = freq_req;
    end
  join
  note($sformatf("delay %0d: quiet over %0d, disable %0d, first command %0d cycles after release",
                 delay, quiet_end - release_cycle, disable_cycle - release_cycle,
                 (first_command < 0) ? -1 : first_command - release_cycle));
endtask

// CTRL.EN cleared in the quiet period, and between its end and the first
// command of start-up, returns to the disabled state at once and commands
// nothing. Each disable is moved one cycle later until it follows the first
// command, which then takes the safe-point path.
task automatic test_disable_before_start_command();
  longint disable_cycle;
  longint quiet_end;
  longint first_command;
  int     in_window;
  int     after_command;
  int     unexpected;
  logic [31:0] status;

  set_max_cycles(8_000_000);
  seq_prepare();
  seq_monitor_on  = 1'b1;
  seq_phase_watch = 1'b1;

  // Disable in the middle of the quiet period
  seq_ctrl(1'b1, 1'b0);
  wait_cycles(seq_cfg.quiet_cycles() / 2);
  apb_read_ok(ADDR_STATUS, status);
  if (!status[STATUS_QUIET]) error($sformatf("not in the quiet period, STATUS 0x%08h", status));
  seq_ctrl(1'b0, 1'b0);
  wait_cycles(2);
  seq_expect_state("disabled in the quiet period", 1'b0, 1'b0, 1'b0, 1'b1);
  seq_expect_silence("after the quiet-period disable");

  // Disables that close in on the first command
  in_window     = 0;
  after_command = 0;
  for (int delay = 0; delay < SEQ_ABORT_DELAYS && after_command == 0; delay++) begin
    seq_abort_enable(delay, disable_cycle, quiet_end, first_command);
    if (disable_cycle < 0 || quiet_end < 0) begin
      error($sformatf("delay %0d: disable or end of the quiet period not seen", delay));
    end else if (first_command >= 0 && first_command <= disable_cycle + 1) begin
      after_command++;
      seq_wait_settled();
      seq_expect_state("disabled after the first command", 1'b0, 1'b0, 1'b0, 1'b1);
      seq_check_settled("disabled after the first command", 1'b1);
    end else begin
      if (first_command >= 0) begin
        error($sformatf("delay %0d: command %0d cycles after a disable that came before any",
                        delay, first_command - disable_cycle));
      end
      if (quiet_end <= disable_cycle) in_window++;
      seq_expect_state($sformatf("disabled with delay %0d", delay), 1'b0, 1'b0, 1'b0, 1'b1);
      seq_expect_silence($sformatf("after the disable with delay %0d", delay));
    end
  end
  note($sformatf("%0d disables between the quiet period and the first command", in_window));
  if (in_window == 0) error("no disable landed between the quiet period and the first command");
  if (after_command == 0) error("no disable followed the first command");

  // Acknowledges during the quiet periods were ignored, not counted
  seq_counter(ADDR_CLK_UNEXP, 0, unexpected);
  if (unexpected != 0) error($sformatf("CLK_UNEXP is %0d after quiet-period acknowledges",
                                       unexpected));

  seq_enable();
  seq_wait_settled();
  seq_check_settled("enabled after the aborted start-ups");
endtask

// ============================================================================
// FAULT_CLEAR meeting a new clock fault
// ============================================================================
localparam int SEQ_MEET_CLUSTER = 3;
localparam int SEQ_MEET_CODE    = 200;

// Overcurrent makes every cluster hop down, and the cluster under test never
// answers its hop, so its fault comes a fixed time after its request. Returns
// the cycles whose edges raised the fault and completed the FAULT_CLEAR
// write (offset cycles after the request's edge, no write if offset < 0).
task automatic seq_meet_trial(input int offset, output longint request_edge,
                              output longint fault_edge, output longint clear_edge);
  int c;
  c            = SEQ_MEET_CLUSTER;
  fault_edge   = -1;
  clear_edge   = -1;
  request_edge = -1;
  seq_no_ack[c] = 1'b1;
  @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b1;
  while (freq_req[c] !== 1'b1) @(posedge clk);
  request_edge = current_cycle() - 1;

  fork
    if (offset >= 0) begin
      while (current_cycle() < request_edge + offset - 2) @(posedge clk);
      apb_write_ok(ADDR_FAULT_CLEAR, 32'h1 << FAULT_CLEAR_BIT);
      clear_edge = current_cycle();
      seq_ref.on_fault_clear(cycle_count);
    end
    while (fault_edge < 0) begin
      @(posedge clk);
      if (u_dut.dvfs_bus.clk_fault[c] === 1'b1) fault_edge = current_cycle() - 1;
      if (u_dut.cfg_bus.fault_clear === 1'b1) begin
        note($sformatf("clear pulse at the sequencer in the cycle from edge %0d of the request",
                       current_cycle() - 1 - request_edge));
      end
    end
  join

  // Late answer, then the handshake goes idle
  wait_cycles(200);
  seq_no_ack[c] = 1'b0;
  while (freq_req[c] !== 1'b0 || freq_ack[c] !== 1'b0) @(posedge clk);
  wait_cycles(20);
endtask

// Ends a trial: overcurrent released, every cluster back at the start code
task automatic seq_meet_restore();
  bit faults [NUM_CLUSTERS];
  @(negedge clk);
  oc_alert_inject[RAIL_COMPUTE] = 1'b0;
  @(posedge clk);
  seq_clock_faults(faults);
  if (faults[SEQ_MEET_CLUSTER]) seq_fault_clear();
  seq_wait_settled();
  seq_check_settled("after a fault-clear trial");
  apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
endtask

// A FAULT_CLEAR write completing at the edge that raises a clock fault leaves
// that fault set. Writes one and two cycles on either side check the
// neighbours: an earlier clear finds no fault, a later one is remembered and
// clears the fault once the late acknowledge has ended the handshake.
task automatic test_fault_clear_meets_clock_fault();
  longint request_edge;
  longint fault_edge;
  longint clear_edge;
  longint latency;
  int     met;
  bit     faults [NUM_CLUSTERS];
  bit     expected;

  set_max_cycles(12_000_000);
  seq_prepare();
  seq_fixed_all(SEQ_MEET_CODE);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("start");

  // Fault latency from the request, with no clear
  seq_meet_trial(-1, request_edge, fault_edge, clear_edge);
  latency = fault_edge - request_edge;
  note($sformatf("clock fault raised %0d cycles after the hop request", latency));
  if (latency != longint'(seq_cfg.hop_tmo) + 1) begin
    error($sformatf("hop timeout after %0d cycles, expected %0d", latency, seq_cfg.hop_tmo + 1));
  end
  seq_expect_irq(IRQ_BIT_CLK_FAULT, "CLK_FAULT");
  seq_meet_restore();

  met = 0;
  for (int shift = -2; shift <= 2; shift++) begin
    seq_meet_trial(int'(latency) + shift, request_edge, fault_edge, clear_edge);
    seq_clock_faults(faults);
    expected = (fault_edge >= clear_edge);
    note($sformatf("clear at edge %0d from the fault: fault %0b after the handshake, expected %0b",
                   clear_edge - fault_edge, faults[SEQ_MEET_CLUSTER], expected));
    if (clear_edge == fault_edge) met++;
    if (faults[SEQ_MEET_CLUSTER] != expected) begin
      error($sformatf("FAULT_CLEAR %0d cycles from the fault's edge left the fault at %0b",
                      clear_edge - fault_edge, faults[SEQ_MEET_CLUSTER]));
    end
    seq_meet_restore();
  end
  if (met == 0) error("no FAULT_CLEAR completed at the edge that raised the fault");
endtask
