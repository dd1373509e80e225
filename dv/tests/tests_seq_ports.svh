// ============================================================================
// tests_seq_ports.svh : sequencer acknowledge, VCO and guard tests at the ports
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
// Steep table from entry 2 on: rail 60 carries fcode 52, rail 76 carries 180
// and rail 80 carries 212
localparam int     PORT_STEEP_KNEE       = 2;
localparam int     PORT_STEEP_VCODE_KNEE = 60;
localparam int     PORT_STEEP_VCODE_STEP = 2;
localparam int     PORT_STEEP_FCODE_KNEE = 52;
localparam int     PORT_STEEP_FCODE_STEP = 16;
localparam int     PORT_STEEP_SAFE_FCODE = 20;

// Table topping out at fcode 100
localparam int     PORT_TOP_FCODE_BASE   = 38;
localparam int     PORT_TOP_FCODE_STEP   = 2;

// Table with fcode 40 exactly on entry 4 (vcode 56)
localparam int     PORT_ENTRY_VCODE_STEP = 4;
localparam int     PORT_ENTRY_FCODE_BASE = 20;
localparam int     PORT_ENTRY_FCODE_STEP = 5;

localparam int     PORT_REG_SETTLE       = 300;
localparam int     PORT_REG_PER_CODE     = 10;
localparam int     PORT_SLOW_CLUSTER     = 3;
localparam int     PORT_SLOW_LOCK        = 2900;
localparam int     PORT_FAST_LOCK        = 300;
localparam int     PORT_HOP_CLUSTER      = 0;
localparam int     PORT_HOP_EXTRA        = 100;
localparam int     PORT_GUARD_HIGH       = 12;
localparam int     PORT_GUARD_FROM       = 190;
localparam int     PORT_GUARD_TO         = 100;
localparam longint PORT_QUIET_US         = 200;

// Table with an entry on every even code from 2, so that a request for an
// even code q covers one entry less than q + 1 would. SAFE.FCODE 2 pins every
// cluster at 2, and a goal of 2 never dips. The slow relock lies between the
// two clock timeouts and spans more than one short epoch.
localparam int     PORT_PIN_FCODE_STEP   = 2;
localparam int     PORT_PIN_SAFE         = 2;
localparam int     PORT_PIN_FIRST        = 4;
localparam int     PORT_PIN_NEXT         = 6;
localparam int     PORT_PIN_DOUBLE       = 8;
localparam int     PORT_PIN_LOCK         = 12_000;

// Cap-and-climb from SAFE.FCODE 60, the fcode of compute entry 0, on a
// table whose entries below 128 hold the whole climb
localparam int     PORT_CLIMB_FCODE_BASE = 60;
localparam int     PORT_CLIMB_FCODE_STEP = 6;
localparam int     PORT_CLIMB_VCODE_BASE = 40;
localparam int     PORT_CLIMB_VCODE_TENTHS = 58;
localparam int     PORT_CLIMB_PAIRS      = 50;
localparam int     PORT_CLIMB_MIN_JUDGED = 30;
localparam string  PORT_CLIMB_SCENARIO   = "dv/tests/cases/seq_climb_low.scn";

// ============================================================================
// Stray acknowledges
// ============================================================================
// Armed by a test, each drives one acknowledge pulse in the first cycle in
// which the watched command or request shows at the pins. Cycles are
// cycle_count values read on the falling edge.
bit     port_reg_stray_armed;
int     port_reg_stray_code;
longint port_reg_stray_cycle;
bit     port_reg_stray_on;

bit     port_clk_stray_armed;
int     port_clk_stray_cluster;
longint port_clk_stray_cycle;
bit     port_clk_stray_on;
logic   [NUM_CLUSTERS-1:0] port_req_last;

initial begin
  port_reg_stray_armed   = 1'b0;
  port_reg_stray_code    = 0;
  port_reg_stray_cycle   = -1;
  port_reg_stray_on      = 1'b0;
  port_clk_stray_armed   = 1'b0;
  port_clk_stray_cluster = 0;
  port_clk_stray_cycle   = -1;
  port_clk_stray_on      = 1'b0;
  port_req_last          = '0;
end

always @(negedge clk) begin
  if (port_reg_stray_on) begin
    reg_ack_inject[RAIL_COMPUTE] = 1'b0;
    port_reg_stray_on            = 1'b0;
  end
  if (port_reg_stray_armed && reg_cmd_valid[RAIL_COMPUTE] === 1'b1 &&
      int'(reg_vcode[RAIL_COMPUTE]) == port_reg_stray_code) begin
    reg_ack_inject[RAIL_COMPUTE] = 1'b1;
    port_reg_stray_on            = 1'b1;
    port_reg_stray_armed         = 1'b0;
    port_reg_stray_cycle         = cycle_count;
  end

  if (port_clk_stray_on) begin
    freq_ack_inject[port_clk_stray_cluster] = 1'b0;
    port_clk_stray_on                       = 1'b0;
  end
  if (port_clk_stray_armed && freq_req[port_clk_stray_cluster] === 1'b1 &&
      !port_req_last[port_clk_stray_cluster]) begin
    freq_ack_inject[port_clk_stray_cluster] = 1'b1;
    port_clk_stray_on                       = 1'b1;
    port_clk_stray_armed                    = 1'b0;
    port_clk_stray_cycle                    = cycle_count;
  end
  port_req_last = freq_req;
end

// ============================================================================
// Climb watch
// ============================================================================
// Pairs are counted from the pair ticks at which the climber runs. From the
// + settle point of each pair after the first to the pair's end no compute
// command may be issued, unless a ceiling, a fault or the safe point was
// seen in that pair. A request for g - 1 followed by one for g, with the
// grant at g throughout, is a dip.
bit     port_climb_watch;
int     port_climb_pair;
int     port_climb_us;
bit     port_climb_held;
bit     port_climb_waived;
bit     port_climb_moved;
int     port_climb_judged;
int     port_climb_waived_pairs;
int     port_climb_rail_moves;
int     port_climb_rail_starts;
int     port_climb_dips;
int     port_climb_requests;
int     port_climb_highest;
int     port_climb_grant       [NUM_CLUSTERS];
int     port_climb_changes     [NUM_CLUSTERS];
int     port_climb_last_code   [NUM_CLUSTERS];
int     port_climb_last_change [NUM_CLUSTERS];
logic   [NUM_CLUSTERS-1:0] port_climb_req_last;

task automatic port_climb_watch_start();
  port_climb_pair         = 0;
  port_climb_us           = 0;
  port_climb_held         = 1'b0;
  port_climb_waived       = 1'b0;
  port_climb_moved        = 1'b0;
  port_climb_judged       = 0;
  port_climb_waived_pairs = 0;
  port_climb_rail_moves   = 0;
  port_climb_rail_starts  = 0;
  port_climb_dips         = 0;
  port_climb_requests     = 0;
  port_climb_highest      = 0;
  port_climb_req_last     = freq_req;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    port_climb_grant[c]       = int'(u_dut.grant_bus.grant[c]);
    port_climb_changes[c]     = 0;
    port_climb_last_code[c]   = -1;
    port_climb_last_change[c] = -1;
  end
  port_climb_watch = 1'b1;
endtask

initial port_climb_watch = 1'b0;

always @(posedge clk) begin
  int  grant;
  int  code;
  bit  pair_tick;
  bit  disturbed;

  if (port_climb_watch && rst_n === 1'b1) begin
    // Requests against steady grants
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      grant = int'(u_dut.grant_bus.grant[c]);
      if (grant != port_climb_grant[c]) begin
        port_climb_grant[c] = grant;
        port_climb_changes[c]++;
      end
      if (freq_req[c] === 1'b1 && !port_climb_req_last[c]) begin
        code = int'(freq_code[c]);
        port_climb_requests++;
        if (code > port_climb_highest) port_climb_highest = code;
        if (code == port_climb_last_code[c] + 1 && grant == code &&
            port_climb_last_change[c] == port_climb_changes[c]) begin
          port_climb_dips++;
          error($sformatf("cluster %0d dipped: requests %0d then %0d with its grant at %0d", c,
                          port_climb_last_code[c], code, grant));
        end
        port_climb_last_code[c]   = code;
        port_climb_last_change[c] = (grant == code + 1) ? port_climb_changes[c] : -1;
      end
    end
    port_climb_req_last = freq_req;

    // Rail held from the + settle point to the end of the pair
    disturbed = (u_dut.limit_bus.ceil_active === 1'b1) || (u_dut.telem_bus.oc_active === 1'b1) ||
                (u_dut.dvfs_bus.clk_fault != '0) || (u_dut.dvfs_bus.safe_active === 1'b1);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (int'(u_dut.therm_bus.ceiling[c]) != 255) disturbed = 1'b1;
    end
    if (disturbed) port_climb_waived = 1'b1;
    pair_tick = (u_dut.tick_bus.epoch_tick === 1'b1) && (u_dut.tick_bus.pair_phase !== 1'b1) &&
                (u_dut.climb_bus.running === 1'b1);
    if (pair_tick) begin
      if (port_climb_held && port_climb_waived) port_climb_waived_pairs++;
      else if (port_climb_held) port_climb_judged++;
      port_climb_pair++;
      port_climb_us     = 0;
      port_climb_held   = 1'b0;
      port_climb_waived = disturbed;
      port_climb_moved  = 1'b0;
    end else if (u_dut.tick_bus.us_tick === 1'b1 && port_climb_pair > 0) begin
      port_climb_us++;
      if (port_climb_us == CLB_SETTLE_US && port_climb_pair >= 2) port_climb_held = 1'b1;
    end
    if (!port_climb_held && port_climb_pair >= 2 && reg_cmd_valid[RAIL_COMPUTE] === 1'b1) begin
      port_climb_rail_starts++;
    end
    if (port_climb_held && reg_cmd_valid[RAIL_COMPUTE] === 1'b1) begin
      port_climb_rail_moves++;
      if (!port_climb_waived && !port_climb_moved) begin
        error($sformatf("pair %0d: compute commanded to %0d %0d us after its pair tick",
                        port_climb_pair, reg_vcode[RAIL_COMPUTE], port_climb_us));
      end
      port_climb_moved = 1'b1;
    end
  end
end

// ============================================================================
// Helpers
// ============================================================================
function automatic vf_table_t port_steep_table();
  vf_table_t entries;
  int        fcode;
  entries[0] = '{vcode: 8'd44, fcode: 8'(PORT_STEEP_SAFE_FCODE)};
  entries[1] = '{vcode: 8'd52, fcode: 8'd36};
  for (int i = PORT_STEEP_KNEE; i < VF_ENTRIES; i++) begin
    fcode            = PORT_STEEP_FCODE_KNEE + PORT_STEEP_FCODE_STEP * (i - PORT_STEEP_KNEE);
    entries[i].vcode = VCODE_W'(PORT_STEEP_VCODE_KNEE +
                                PORT_STEEP_VCODE_STEP * (i - PORT_STEEP_KNEE));
    entries[i].fcode = FCODE_W'((fcode > 255) ? 255 : fcode);
  end
  return entries;
endfunction

function automatic vf_table_t port_top_100_table();
  vf_table_t entries;
  for (int i = 0; i < VF_ENTRIES; i++) begin
    entries[i].vcode = VCODE_W'(SEQ_LOW_VCODE_BASE + SEQ_LOW_VCODE_STEP * i);
    entries[i].fcode = FCODE_W'(PORT_TOP_FCODE_BASE + PORT_TOP_FCODE_STEP * i);
  end
  return entries;
endfunction

function automatic vf_table_t port_entry_40_table();
  vf_table_t entries;
  for (int i = 0; i < VF_ENTRIES; i++) begin
    entries[i].vcode = VCODE_W'(SEQ_LOW_VCODE_BASE + PORT_ENTRY_VCODE_STEP * i);
    entries[i].fcode = FCODE_W'(PORT_ENTRY_FCODE_BASE + PORT_ENTRY_FCODE_STEP * i);
  end
  return entries;
endfunction

function automatic vf_table_t port_pin_table();
  vf_table_t entries;
  for (int i = 0; i < VF_ENTRIES; i++) begin
    entries[i].vcode = VCODE_W'(SEQ_LOW_VCODE_BASE + PORT_ENTRY_VCODE_STEP * i);
    entries[i].fcode = FCODE_W'(PORT_PIN_SAFE + PORT_PIN_FCODE_STEP * i);
  end
  return entries;
endfunction

function automatic vf_table_t port_climb_table();
  vf_table_t entries;
  for (int i = 0; i < VF_ENTRIES; i++) begin
    entries[i].vcode = VCODE_W'(PORT_CLIMB_VCODE_BASE + (PORT_CLIMB_VCODE_TENTHS * i) / 10);
    entries[i].fcode = FCODE_W'(PORT_CLIMB_FCODE_BASE + PORT_CLIMB_FCODE_STEP * i);
  end
  return entries;
endfunction

// These tests run with guard 0, which leaves no margin for the load line, so
// the plant's compute regulator is given none
function automatic void port_no_load_line();
  u_plant.u_reg_compute.load_line_ohm = 0.0;
endfunction

typedef int port_codes_t [NUM_CLUSTERS];

function automatic port_codes_t port_codes(input int code);
  port_codes_t codes;
  foreach (codes[c]) codes[c] = code;
  return codes;
endfunction

// Every cluster acknowledged at the code and known to the model at it
task automatic port_expect_all_at(input string where, input int code, input bit vco_known);
  int acks [NUM_CLUSTERS];
  seq_read_codes(ADDR_FCODE_ACK0, acks);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (acks[c] != code) begin
      error($sformatf("%s: FCODE_ACK of cluster %0d is %0d, expected %0d", where, c, acks[c],
                      code));
    end
    if (vco_known && (!seq_ref.vco_known[c] || seq_ref.vco[c] != code)) begin
      error($sformatf("%s: VCO code of cluster %0d not known at %0d", where, c, code));
    end
  end
endtask

// No request or command while nothing changes
task automatic port_expect_at_rest(input string where);
  int requests_seen [NUM_CLUSTERS];
  int issues_seen   [NUM_RAILS];
  foreach (requests_seen[c]) requests_seen[c] = seq_ref.count(SEQ_CLK_REQ, c);
  foreach (issues_seen[r]) issues_seen[r] = seq_ref.count(SEQ_REG_ISSUE, r);
  wait_us(PORT_QUIET_US);
  foreach (requests_seen[c]) begin
    if (seq_ref.count(SEQ_CLK_REQ, c) != requests_seen[c]) begin
      error($sformatf("%s: cluster %0d requested %0d more times at rest", where, c,
                      seq_ref.count(SEQ_CLK_REQ, c) - requests_seen[c]));
    end
  end
  foreach (issues_seen[r]) begin
    if (seq_ref.count(SEQ_REG_ISSUE, r) != issues_seen[r]) begin
      error($sformatf("%s: rail %0d commanded again at rest", where, r));
    end
  end
endtask

task automatic port_expect_unexp(input string where, input addr_t addr, input int field,
                                 input int expected);
  int value;
  seq_counter(addr, field, value);
  if (value != expected) begin
    error($sformatf("%s: unexpected acknowledge count %0d, expected %0d", where, value, expected));
  end
endtask

task automatic port_expect_no_clock_fault(input string where);
  bit faults [NUM_CLUSTERS];
  seq_clock_faults(faults);
  foreach (faults[c]) if (faults[c]) error($sformatf("%s: clock fault on cluster %0d", where, c));
endtask

task automatic port_expect_invariants(input string where);
  if (u_plant.u_invariants.total_violations() != 0) begin
    error($sformatf("%s: invariant violated", where));
  end
endtask

typedef int port_code_list_t [$];

// Compute commands issued after a cycle, from the pin history
function automatic port_code_list_t port_compute_issues(input longint after);
  port_code_list_t codes;
  foreach (seq_ref.history[n]) begin
    if (seq_ref.history[n].kind == SEQ_REG_ISSUE && seq_ref.history[n].index == RAIL_COMPUTE &&
        seq_ref.history[n].cycle > after) begin
      codes.push_back(seq_ref.history[n].code);
    end
  end
  return codes;
endfunction

function automatic port_code_list_t port_requests(input int cluster, input longint after);
  port_code_list_t codes;
  foreach (seq_ref.history[n]) begin
    if (seq_ref.history[n].kind == SEQ_CLK_REQ && seq_ref.history[n].index == cluster &&
        seq_ref.history[n].cycle > after) begin
      codes.push_back(seq_ref.history[n].code);
    end
  end
  return codes;
endfunction

// Cycle of the last acknowledge of a code on any cluster, or -1
function automatic longint port_last_ack(input int code);
  longint last = -1;
  foreach (seq_ref.history[n]) begin
    if (seq_ref.history[n].kind == SEQ_CLK_ACK && seq_ref.history[n].code == code) begin
      last = seq_ref.history[n].cycle;
    end
  end
  return last;
endfunction

function automatic string port_list_text(input port_code_list_t codes);
  string text = "";
  foreach (codes[n]) text = {text, $sformatf(" %0d", codes[n])};
  return (codes.size() == 0) ? " none" : text;
endfunction

task automatic port_expect_list(input string where, input port_code_list_t seen,
                                input port_code_list_t expected);
  bit same = (seen.size() == expected.size());
  foreach (seen[n]) if (same && seen[n] != expected[n]) same = 1'b0;
  if (!same) begin
    error($sformatf("%s:%s, expected%s", where, port_list_text(seen), port_list_text(expected)));
  end
endtask

// Only the highest command is judged, because the arbiter's lag behind a
// new grant can add a short-lived target on the way
task automatic port_expect_highest(input string where, input port_code_list_t seen,
                                   input int expected);
  int highest = -1;
  foreach (seen[n]) if (seen[n] > highest) highest = seen[n];
  if (highest != expected) begin
    error($sformatf("%s:%s, highest expected %0d", where, port_list_text(seen), expected));
  end
endtask

task automatic port_expect_requests(input string where, input longint after,
                                    input port_code_list_t expected);
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    port_expect_list($sformatf("%s: cluster %0d requested", where, c), port_requests(c, after),
                     expected);
  end
endtask

task automatic port_expect_compute(input string where, input int target, input int acked);
  logic [31:0] rail;
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[23:16]) != target || int'(rail[7:0]) != acked) begin
    error($sformatf("%s: compute target %0d and rail %0d, expected %0d and %0d", where,
                    rail[23:16], rail[7:0], target, acked));
  end
endtask

// Waits until every cluster shows a request for the code, then commits new
// FIXED codes, which must land before any of those requests is answered
task automatic port_commit_during(input int code, input int next_code);
  longint start = cycle_count;
  bit     all_up;
  do begin
    @(posedge clk);
    all_up = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!seq_ref.requesting[c] || seq_ref.request_code[c] != code) all_up = 1'b0;
    end
  end while (!all_up && cycle_count - start < SEQ_SETTLE_LIMIT);
  if (!all_up) error($sformatf("the clusters never requested %0d together", code));
  seq_write_fixed(port_codes(next_code));
  commit_and_wait();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (!seq_ref.requesting[c] || seq_ref.request_code[c] != code) begin
      error($sformatf("cluster %0d finished its request for %0d before FIXED %0d was committed",
                      c, code, next_code));
    end
  end
endtask

// Even-code table, guard 0 and short epochs, every relock slow
task automatic port_pinned_prepare();
  set_max_cycles(8_000_000);
  port_no_load_line();
  seq_prepare_tables(port_pin_table(), default_vf_table(), PORT_PIN_SAFE, 0);
  seq_clock_start(seq_cfg.table_top());
  seq_short_epochs();
  commit_and_wait();
  for (int c = 0; c < NUM_CLUSTERS; c++) seq_lock_cycles[c] = PORT_PIN_LOCK;
endtask

// Guarded code of the lowest compute entry that covers a frequency code
function automatic int port_cover(input int fcode);
  return seq_cfg.compute_code_for(fcode);
endfunction

// ============================================================================
// Stray acknowledge in the command or request cycle
// ============================================================================
// Clusters at 48 on a compute rail at 60 (table maximum 52). The raise for
// FIXED 176 meets a regulator pulse in its own command cycle: the pulse is
// unexpected and no cluster may rise before the regulator's real answer.
task automatic test_port_stray_reg_ack_raise();
  longint real_ack;
  longint first_raise;
  logic [31:0] rail;
  int unexp_before;

  set_max_cycles(6_000_000);
  seq_prepare_tables(port_steep_table(), default_vf_table(), PORT_STEEP_SAFE_FCODE, 0);
  port_no_load_line();
  u_plant.u_reg_compute.settle_cycles   = PORT_REG_SETTLE;
  u_plant.u_reg_compute.settle_per_code = PORT_REG_PER_CODE;
  u_plant.u_reg_compute.settle_jitter   = 0;
  seq_fixed_all(48);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("at 48");
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[7:0]) != 60) error($sformatf("compute rail at %0d, expected 60", rail[7:0]));
  seq_counter(ADDR_REG_UNEXP, RAIL_COMPUTE, unexp_before);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_UNEXP_ACK);

  port_reg_stray_code  = 76;
  port_reg_stray_cycle = -1;
  port_reg_stray_armed = 1'b1;
  seq_write_fixed(port_codes(176));
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);

  // Real answer and first raise request, both as seen on the falling edge
  real_ack    = -1;
  first_raise = -1;
  fork
    while (real_ack < 0 || first_raise < 0) begin
      @(negedge clk);
      if (real_ack < 0 && port_reg_stray_cycle >= 0 && plant_reg_ack[RAIL_COMPUTE] === 1'b1) begin
        real_ack = cycle_count;
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (first_raise < 0 && freq_req[c] === 1'b1 && int'(freq_code[c]) > 48) begin
          first_raise = cycle_count;
        end
      end
    end
    begin
      while (port_reg_stray_cycle < 0) @(posedge clk);
      wait_cycles(40);
      port_expect_unexp("40 cycles after the stray pulse", ADDR_REG_UNEXP, RAIL_COMPUTE,
                        unexp_before + 1);
    end
  join
  if (port_reg_stray_cycle < 0) error("no raise to 76 reached the pins");
  note($sformatf("stray pulse %0d, real answer %0d, first raise request %0d", port_reg_stray_cycle,
                 real_ack, first_raise));
  if (first_raise <= real_ack) begin
    error($sformatf("cluster raised %0d cycles before the regulator answered the raise",
                    real_ack - first_raise + 1));
  end

  seq_wait_settled();
  seq_check_settled("at 176");
  port_expect_unexp("after the raise", ADDR_REG_UNEXP, RAIL_COMPUTE, unexp_before + 1);
  seq_expect_irq(IRQ_BIT_UNEXP_ACK, "UNEXP_ACK");
  port_expect_no_clock_fault("after the raise");
  port_expect_invariants("stray regulator pulse");
endtask

// Every cluster at 200 is lowered to 48. Cluster 3 relocks in 2,900 cycles
// and the others in 300, and cluster 3 sees a pulse of freq_ack in the first
// cycle of its request. The pulse is unexpected, the request stays up and
// the rail is lowered only after the generator's real answer.
task automatic test_port_stray_freq_ack_request();
  int     c;
  int     unexp_before;
  longint real_ack;
  longint first_lower;
  int     codes [NUM_CLUSTERS];

  set_max_cycles(6_000_000);
  c = PORT_SLOW_CLUSTER;
  port_no_load_line();
  seq_prepare_tables(port_steep_table(), default_vf_table(), PORT_STEEP_SAFE_FCODE, 0);
  seq_fixed_all(200);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("at 200");
  for (int n = 0; n < NUM_CLUSTERS; n++) seq_lock_cycles[n] = PORT_FAST_LOCK;
  seq_lock_cycles[c] = PORT_SLOW_LOCK;
  seq_counter(ADDR_CLK_UNEXP, 0, unexp_before);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_UNEXP_ACK);

  port_clk_stray_cluster = c;
  port_clk_stray_cycle   = -1;
  port_clk_stray_armed   = 1'b1;
  seq_write_fixed(port_codes(48));
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);

  real_ack    = -1;
  first_lower = -1;
  fork
    while (real_ack < 0 || first_lower < 0) begin
      @(negedge clk);
      if (real_ack < 0 && port_clk_stray_cycle >= 0 && plant_freq_ack[c] === 1'b1) begin
        real_ack = cycle_count;
      end
      if (first_lower < 0 && reg_cmd_valid[RAIL_COMPUTE] === 1'b1 &&
          int'(reg_vcode[RAIL_COMPUTE]) < seq_ref.acked[RAIL_COMPUTE]) begin
        first_lower = cycle_count;
      end
    end
    begin
      while (port_clk_stray_cycle < 0) @(posedge clk);
      wait_cycles(40);
      if (freq_req[c] !== 1'b1) begin
        error($sformatf("request of cluster %0d fell after the stray pulse", c));
      end
      port_expect_unexp("40 cycles after the stray pulse", ADDR_CLK_UNEXP, 0, unexp_before + 1);
      seq_read_codes(ADDR_FCODE_ACK0, codes);
      if (codes[c] != 200) begin
        error($sformatf("FCODE_ACK of cluster %0d took %0d before its answer", c, codes[c]));
      end
    end
  join
  note($sformatf("stray pulse %0d, real answer %0d, first lowering %0d", port_clk_stray_cycle,
                 real_ack, first_lower));
  if (first_lower <= real_ack) begin
    error($sformatf("compute rail lowered %0d cycles before cluster %0d answered",
                    real_ack - first_lower + 1, c));
  end

  seq_wait_settled();
  seq_check_settled("at 48");
  port_expect_unexp("after the lowering", ADDR_CLK_UNEXP, 0, unexp_before + 1);
  seq_expect_irq(IRQ_BIT_UNEXP_ACK, "UNEXP_ACK");
  port_expect_no_clock_fault("after the lowering");
  port_expect_invariants("stray clock pulse");
endtask

// ============================================================================
// VCO codes below 128
// ============================================================================
// A table topping out at 100 with FIXED 100: every cluster must reach 100
// and stay there with its VCO code known
task automatic port_settle_at_top_100();
  seq_prepare_tables(port_top_100_table(), default_vf_table(), PORT_TOP_FCODE_BASE);
  seq_clock_start(seq_cfg.table_top());
  if (seq_cfg.table_top() != 100) begin
    error($sformatf("table top %0d, expected 100", seq_cfg.table_top()));
  end
  seq_fixed_all(100);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("FIXED 100");
  port_expect_all_at("FIXED 100", 100, 1'b1);
endtask

task automatic test_port_fixed_table_top_100();
  logic [31:0] value;
  set_max_cycles(6_000_000);
  port_settle_at_top_100();
  apb_read_ok(ADDR_FCODE_ACK0, value);
  if (value != 32'h6464_6464) error($sformatf("FCODE_ACK0 0x%08h, expected 0x64646464", value));
  port_expect_at_rest("FIXED 100");
  port_expect_no_clock_fault("FIXED 100");
  port_expect_invariants("table top 100");
endtask

// FIXED 40 on compute entry 4 (vcode 56, guard 0): the clusters settle at
// 40 with known VCO codes and the compute target comes down to entry 4
task automatic test_port_fixed_on_entry_40();
  logic [31:0] rail;
  set_max_cycles(6_000_000);
  port_no_load_line();
  seq_prepare_tables(port_entry_40_table(), default_vf_table(), PORT_ENTRY_FCODE_BASE, 0);
  seq_clock_start(128);
  if (seq_cfg.vf_fcode[RAIL_COMPUTE][4] != 40 || seq_cfg.vf_vcode[RAIL_COMPUTE][4] != 56) begin
    error("compute entry 4 is not {56, 40}");
  end
  seq_fixed_all(40);
  seq_enable();
  seq_wait_settled();
  seq_check_settled("FIXED 40");
  port_expect_all_at("FIXED 40", 40, 1'b1);
  apb_read_ok(ADDR_RAIL_STATUS, rail);
  if (int'(rail[23:16]) != 56 || int'(rail[7:0]) != 56) begin
    error($sformatf("compute target %0d and rail %0d, expected entry 4 at 56", rail[23:16],
                    rail[7:0]));
  end
  port_expect_at_rest("FIXED 40");
  port_expect_no_clock_fault("FIXED 40");
  port_expect_invariants("entry 40");
endtask

// With every VCO known at 100, FIXED 50 is a hop by one. Cluster 0's hop
// takes longer than HOP_TMO, so it must take a clock fault HOP_TMO + 1
// cycles after its request. The late answer then completes the request.
task automatic test_port_hop_below_128_timeout();
  int     c;
  int     hops_before [NUM_CLUSTERS];
  longint request_cycle;
  longint fault_cycle;

  set_max_cycles(6_000_000);
  c = PORT_HOP_CLUSTER;
  port_settle_at_top_100();
  for (int n = 0; n < NUM_CLUSTERS; n++) hops_before[n] = seq_hop_count[n];
  seq_hop_cycles[c] = seq_cfg.hop_tmo + PORT_HOP_EXTRA;
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_CLK_FAULT);

  seq_write_fixed(port_codes(50));
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  request_cycle = -1;
  fault_cycle   = -1;
  while (fault_cycle < 0 &&
         (request_cycle < 0 || cycle_count - request_cycle < seq_cfg.relock_cycles() + 40)) begin
    @(negedge clk);
    if (request_cycle < 0 && freq_req[c] === 1'b1) request_cycle = cycle_count;
    if (request_cycle >= 0 && u_dut.dvfs_bus.clk_fault[c] === 1'b1) fault_cycle = cycle_count;
  end
  if (fault_cycle < 0) begin
    error($sformatf("no clock fault on the hop of cluster %0d to 50", c));
  end else begin
    note($sformatf("clock fault %0d cycles after the hop request", fault_cycle - request_cycle));
    if (fault_cycle - request_cycle != longint'(seq_cfg.hop_tmo) + 1) begin
      error($sformatf("hop of cluster %0d timed out after %0d cycles, expected %0d", c,
                      fault_cycle - request_cycle, seq_cfg.hop_tmo + 1));
    end
  end
  @(posedge clk);
  seq_expect_irq(IRQ_BIT_CLK_FAULT, "CLK_FAULT");

  // Late answer, then the fault is cleared
  seq_wait_settled();
  seq_fault_clear();
  seq_hop_cycles[c] = 4;
  seq_wait_settled();
  seq_check_settled("FIXED 50");
  for (int n = 0; n < NUM_CLUSTERS; n++) begin
    if (seq_hop_count[n] != hops_before[n] + 1 || u_plant.vco_code[n] != 100) begin
      error($sformatf("cluster %0d reached 50 with %0d hops and VCO %0d", n,
                      seq_hop_count[n] - hops_before[n], u_plant.vco_code[n]));
    end
  end
  port_expect_all_at("FIXED 50", 50, 1'b0);
  port_expect_no_clock_fault("FIXED 50");
  port_expect_invariants("hop below 128");
endtask

// ============================================================================
// Requests from a pinned VCO code
// ============================================================================
// Each enable pins every cluster at 2, and FIXED 4 (2 x 2) then pins it at 4
// with effective code 5. Further FIXED codes are committed while a request
// is open, so that each is requested at the acknowledge, never from rest.
// From 4, a request for 6 is exact: the rail stays at entry 2 (48) and never
// rises to entry 3 (52) for 7. After the next enable the clusters go from 4
// to 8 (effective 9, rail at entry 4) and then down to 6, which is exact from
// 8: the rail comes down straight to entry 2, without the stop at entry 3.
// No dip follows either request. Every relock outlasts HOP_TMO.
task automatic test_port_pinned_exact_relock();
  longint          start_acks;
  longint          double_acks;
  port_code_list_t expected;

  port_pinned_prepare();
  seq_fixed_all(PORT_PIN_FIRST);
  seq_enable();
  start_acks = port_last_ack(PORT_PIN_SAFE);
  port_commit_during(PORT_PIN_FIRST, PORT_PIN_NEXT);
  seq_wait_settled();
  seq_check_settled("6 from 4");
  port_expect_highest("compute commands after the start-up", port_compute_issues(start_acks),
                      port_cover(PORT_PIN_NEXT));
  expected = '{PORT_PIN_FIRST, PORT_PIN_NEXT};
  port_expect_requests("6 from 4", start_acks, expected);
  port_expect_all_at("6 from 4", PORT_PIN_NEXT, 1'b1);
  port_expect_compute("6 from 4", port_cover(PORT_PIN_NEXT), port_cover(PORT_PIN_NEXT));
  port_expect_no_clock_fault("6 from 4");

  // Pinned at 8, then a decrease below it
  seq_disable();
  seq_fixed_all(PORT_PIN_FIRST);
  seq_enable();
  port_commit_during(PORT_PIN_FIRST, PORT_PIN_DOUBLE);
  port_commit_during(PORT_PIN_DOUBLE, PORT_PIN_NEXT);
  seq_wait_settled();
  seq_check_settled("6 from 8");
  double_acks = port_last_ack(PORT_PIN_DOUBLE);
  expected    = '{port_cover(PORT_PIN_NEXT)};
  port_expect_list("compute commands after the acknowledges of 8",
                   port_compute_issues(double_acks), expected);
  expected = '{PORT_PIN_NEXT};
  port_expect_requests("after the acknowledges of 8", double_acks, expected);
  port_expect_all_at("6 from 8", PORT_PIN_NEXT, 1'b1);
  port_expect_compute("6 from 8", port_cover(PORT_PIN_NEXT), port_cover(PORT_PIN_NEXT));
  port_expect_no_clock_fault("6 from 8");
  port_expect_at_rest("6 from 8");
  port_expect_invariants("pinned exact relocks");
endtask

// From 4 a request for 8 keeps the effective code 9, so the rail rises to
// entry 4 (56) rather than entry 3. From 8 a request for 4 keeps 5: the rail
// comes down to entry 2 (48) rather than entry 1. The channel then rests
// pinned at its goal 4 in fixed mode and dips through 3, after which the rail
// reaches entry 1 (44).
task automatic test_port_pinned_double_half();
  longint          start_acks;
  port_code_list_t expected;

  port_pinned_prepare();
  seq_fixed_all(PORT_PIN_FIRST);
  seq_enable();
  start_acks = port_last_ack(PORT_PIN_SAFE);
  port_commit_during(PORT_PIN_FIRST, PORT_PIN_DOUBLE);
  port_commit_during(PORT_PIN_DOUBLE, PORT_PIN_FIRST);
  port_expect_compute("request for 8 open", port_cover(PORT_PIN_DOUBLE + 1),
                      port_cover(PORT_PIN_DOUBLE + 1));
  seq_wait_settled();
  seq_check_settled("4 from 8");
  port_expect_highest("compute commands after the start-up", port_compute_issues(start_acks),
                      port_cover(PORT_PIN_DOUBLE + 1));
  expected = '{port_cover(PORT_PIN_FIRST + 1), port_cover(PORT_PIN_FIRST)};
  port_expect_list("compute commands after the acknowledges of 8",
                   port_compute_issues(port_last_ack(PORT_PIN_DOUBLE)), expected);
  expected = '{PORT_PIN_FIRST, PORT_PIN_DOUBLE, PORT_PIN_FIRST, PORT_PIN_FIRST - 1,
               PORT_PIN_FIRST};
  port_expect_requests("4 from 8", start_acks, expected);
  port_expect_all_at("4 from 8", PORT_PIN_FIRST, 1'b1);
  port_expect_compute("4 from 8", port_cover(PORT_PIN_FIRST), port_cover(PORT_PIN_FIRST));
  port_expect_no_clock_fault("4 from 8");
  port_expect_at_rest("4 from 8");
  port_expect_invariants("pinned double and half");
endtask

// ============================================================================
// Guard commit against a waiting lowering
// ============================================================================
// Every cluster relocks from 190 to 100 with guard 0 and the rail at 166.
// The relock answers are held back and released at an offset from the epoch
// tick at which LL_GUARD_C = 12 is committed. A compute lowering on the pins
// after that tick must fit the held codes with the new guard.
task automatic port_guard_trial(input int offset, output bit lowered_before);
  longint tick;
  longint period;
  longint release_cycle;
  int     bad;

  // Rest at the high code with guard 0
  seq_commit_guard(0);
  seq_fixed_all(PORT_GUARD_FROM);
  seq_wait_settled();
  seq_check_settled($sformatf("offset %0d: at %0d", offset, PORT_GUARD_FROM));

  // Relocks answered by the generators but held from the block
  @(negedge clk);
  freq_ack_block = '1;
  @(posedge clk);
  seq_fixed_all(PORT_GUARD_TO);
  while (plant_freq_ack !== '1) @(negedge clk);

  // Guard commit lands at the next tick
  do @(negedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  tick = cycle_count;
  do @(negedge clk); while (u_dut.tick_bus.epoch_tick !== 1'b1);
  period = cycle_count - tick;
  tick   = cycle_count;
  @(posedge clk);
  apb_write_ok(ADDR_RAIL_CFG, (32'(SEQ_SLEW) << 28) | (32'(SEQ_SLEW) << 24) |
                              (32'(SEQ_UNCORE_SEL) << 16) | 32'(PORT_GUARD_HIGH));
  apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  release_cycle = tick + period + offset;
  bad            = 0;
  lowered_before = 1'b0;
  while (cycle_count < tick + period + 200) begin
    @(negedge clk);
    if (cycle_count == release_cycle) freq_ack_block = '0;
    if (cycle_count > tick + period && seq_cfg.ll_guard[RAIL_COMPUTE] != PORT_GUARD_HIGH) begin
      if (u_dut.tick_bus.epoch_tick === 1'b1) error("epoch ticks closer than one period");
      seq_cfg.ll_guard[RAIL_COMPUTE] = PORT_GUARD_HIGH;
    end
    if (cycle_count == tick + period && u_dut.tick_bus.epoch_tick !== 1'b1) begin
      error($sformatf("offset %0d: no epoch tick where one was expected", offset));
    end
    if (reg_cmd_valid[RAIL_COMPUTE] === 1'b1 && cycle_count <= tick + period &&
        int'(reg_vcode[RAIL_COMPUTE]) < seq_ref.acked[RAIL_COMPUTE]) begin
      lowered_before = 1'b1;
    end
    if (reg_cmd_valid[RAIL_COMPUTE] === 1'b1) begin
      note($sformatf("offset %0d: compute command %0d at %0d from the guard tick", offset,
                     reg_vcode[RAIL_COMPUTE], cycle_count - tick - period));
    end
    if (cycle_count > tick + period && reg_cmd_valid[RAIL_COMPUTE] === 1'b1 &&
        seq_cfg.allowed_fcode(int'(reg_vcode[RAIL_COMPUTE])) < PORT_GUARD_TO) begin
      bad++;
      error($sformatf("offset %0d: compute lowered to %0d %0d cycles after the guard tick",
                      offset, reg_vcode[RAIL_COMPUTE], cycle_count - tick - period));
    end
  end
  freq_ack_block = '0;
  @(posedge clk);
  seq_wait_settled();
  seq_check_settled($sformatf("offset %0d: guard %0d", offset, PORT_GUARD_HIGH));
  note($sformatf("offset %0d: %0d bad lowerings", offset, bad));
endtask

task automatic test_port_guard_commit_lowering();
  int offsets [12];
  bit lowered_before;
  int before_count;
  set_max_cycles(16_000_000);
  foreach (offsets[n]) offsets[n] = n - 10;
  before_count = 0;
  port_no_load_line();
  seq_short_epochs();
  seq_prepare(0);
  seq_fixed_all(PORT_GUARD_FROM);
  seq_enable();
  seq_wait_settled();
  foreach (offsets[n]) begin
    port_guard_trial(offsets[n], lowered_before);
    if (lowered_before) before_count++;
  end

  // The offsets must straddle the last lowering the old guard allows
  if (before_count == 0 || before_count == $size(offsets)) begin
    error($sformatf("%0d of %0d trials lowered before the guard tick", before_count,
                    $size(offsets)));
  end
  port_expect_no_clock_fault("after the guard trials");
  port_expect_invariants("guard commit");
endtask

// ============================================================================
// Cap-and-climb below 128
// ============================================================================
// Reference plant and firmware of the draws on the low table, enabled
// straight into cap-and-climb, so that every cluster leaves the start-up
// pinned at SAFE.FCODE 60 and the climber starts from there
task automatic port_climb_setup();
  vf_table_t compute;
  vf_table_t uncore;
  compute = port_climb_table();
  uncore  = draw_uncore_table();
  load_scenario(PORT_CLIMB_SCENARIO);
  set_max_cycles(longint'(u_plant.scenario_real("run_us", 2000.0)) * CYCLES_PER_US);
  pwr_align_samples();

  program_vf_tables(compute, uncore);
  set_safe(FCODE_W'(PORT_CLIMB_FCODE_BASE), compute[0].vcode, uncore[0].vcode);
  pwr_arb_cfg = new();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    pwr_arb_cfg.set_entry(RAIL_COMPUTE, i, int'(compute[i].vcode), int'(compute[i].fcode));
    pwr_arb_cfg.set_entry(RAIL_UNCORE, i, int'(uncore[i].vcode), int'(uncore[i].fcode));
  end
  pwr_arb_cfg.uncore_sel    = PWR_UNCORE_SEL;
  pwr_arb_cfg.safe_fcode    = PORT_CLIMB_FCODE_BASE;
  pwr_arb_cfg.safe_vcode[0] = int'(compute[0].vcode);
  pwr_arb_cfg.safe_vcode[1] = int'(uncore[0].vcode);
  pwr_arb_cfg.mode          = MODE_CLIMB;
  seq_cfg.vf_vcode          = pwr_arb_cfg.vf_vcode;
  seq_cfg.vf_fcode          = pwr_arb_cfg.vf_fcode;
  seq_cfg.uncore_sel        = PWR_UNCORE_SEL;
  seq_cfg.safe_fcode        = PORT_CLIMB_FCODE_BASE;
  seq_cfg.safe_vcode        = pwr_arb_cfg.safe_vcode;
  seq_cfg.mode              = MODE_CLIMB;
  pwr_arb                   = new(pwr_arb_cfg);

  clb_write_mode(MODE_CLIMB);
  apb_write_ok(ADDR_TIMEBASE, (32'(CLB_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL), 8'h0, 8'h0});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));
  apb_write_ok(ADDR_CLK_TMO, 32'(DRAW_HOP_TMO) | (32'(DRAW_RELOCK_TMO) << 16));
  seq_cfg.quiet      = PWR_QUIET;
  seq_cfg.hop_tmo    = DRAW_HOP_TMO;
  seq_cfg.relock_tmo = DRAW_RELOCK_TMO;
  clb_cfg      = clb_default_config();
  clb_cfg.mode = MODE_CLIMB;
  clb_write_config(clb_cfg);

  // Activity lane 0 only, and no leakage
  draw_proxy_config();
  for (int k = 0; k < NUM_ACT; k++) begin
    apb_write_ok(word(ADDR_ACT_WEIGHT0, k), (k == 0) ? 32'(DRAW_ACT_WEIGHT) : 32'h0);
  end
  for (int i = 0; i < LEAK_V_POINTS * LEAK_T_POINTS; i++) begin
    apb_write_ok(word(ADDR_LEAK0, i), 32'h0);
  end
  prx_write_config(prx_cfg);

  draw_limit_config(int'(u_plant.scenario_real("cap_units", 262143.0)));
  pwr_commit(pwr_cfg);
  u_plant.u_invariants.drain_cycles = seq_cfg.drain_cycles();

  seq_ref.start_up();
  seq_monitor_on = 1'b1;
  clb_check_on   = 1'b1;
  port_climb_watch_start();
  pwr_monitor_on = 1'b1;
  pwr_enable();
  u_plant.u_invariants.arm();
  clb_epoch_index = 0;
endtask

// Memory-bound clusters with knees at codes 81 to 98 climb from 60 under a
// cap they never meet. No cluster may dip, and from the second pair on the
// compute rail may not move after the + settle point. Every request stays
// below 128, where the VCO codes start pinned.
task automatic test_port_climb_low_no_dip();
  port_climb_setup();
  clb_run_pairs(PORT_CLIMB_PAIRS);
  port_climb_watch = 1'b0;
  note($sformatf("%0d requests up to code %0d, %0d dips, %0d pairs judged, %0d waived",
                 port_climb_requests, port_climb_highest, port_climb_dips, port_climb_judged,
                 port_climb_waived_pairs));
  note($sformatf("compute commands: %0d at pair starts, %0d after a settle point",
                 port_climb_rail_starts, port_climb_rail_moves));
  if (port_climb_judged < PORT_CLIMB_MIN_JUDGED) begin
    error($sformatf("only %0d pairs judged, %0d needed", port_climb_judged,
                    PORT_CLIMB_MIN_JUDGED));
  end
  if (port_climb_highest >= 128) begin
    error($sformatf("a cluster requested %0d, above the codes this row covers",
                    port_climb_highest));
  end
  if (port_climb_highest <= PORT_CLIMB_FCODE_BASE) error("no cluster climbed");
  if (port_climb_rail_starts == 0) error("the compute rail never moved between pairs");
  port_expect_no_clock_fault("climb below 128");
  port_expect_invariants("climb below 128");
  clb_finish_checks(PORT_CLIMB_PAIRS);
endtask

// ============================================================================
// Selection
// ============================================================================
task automatic run_seq_ports_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "port_stray_reg_ack_raise":    test_port_stray_reg_ack_raise();
    "port_stray_freq_ack_request": test_port_stray_freq_ack_request();
    "port_fixed_table_top_100":    test_port_fixed_table_top_100();
    "port_fixed_on_entry_40":      test_port_fixed_on_entry_40();
    "port_hop_below_128_timeout":  test_port_hop_below_128_timeout();
    "port_guard_commit_lowering":  test_port_guard_commit_lowering();
    "port_pinned_exact_relock":    test_port_pinned_exact_relock();
    "port_pinned_double_half":     test_port_pinned_double_half();
    "port_climb_low_no_dip":       test_port_climb_low_no_dip();
    default:                       found = 1'b0;
  endcase
  if (found) seq_plant_errors();
endtask
