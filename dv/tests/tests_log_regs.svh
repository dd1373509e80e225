// ============================================================================
// tests_log_regs.svh : register-file events under log pressure
// ============================================================================

localparam int LOG_REGS_BURST_WRITES = 16;
localparam int LOG_REGS_BURSTS       = 6;
localparam int LOG_REGS_LEGAL_BURSTS = 4;
localparam int LOG_REGS_BUSY_DENSITY = 60;
localparam int LOG_REGS_SPARSE_GAP   = 13;
localparam int LOG_REGS_SPARSE_ODDS  = 20;
localparam int LOG_REGS_FAST_CPU     = 20;
localparam int LOG_REGS_FAST_EPOCH   = 10;
localparam int LOG_REGS_COMMITS      = 40;
localparam int LOG_REGS_QUEUE_DEPTH  = 4;
localparam int LOG_REGS_OVERFILL     = 12;

// ============================================================================
// Other sources
// ============================================================================
// Sources 1 to 7 are forced while the register file reports on its own.
// Sources 5 to 7 hold an event until the log's ready takes it, as their
// units do, and keep their queues busy. Sources 1 to 4 have no ready, so
// they present at most one event in 13 cycles, a rate at which their queues
// never fill while the FIFO has room.
bit          log_regs_forcing;
bit          log_regs_taken      [NUM_EVENT_SRC];
int          log_regs_gap        [NUM_EVENT_SRC];
logic [27:0] log_regs_expected   [NUM_EVENT_SRC] [$];
int          log_regs_logged     [NUM_EVENT_SRC];

initial begin
  log_regs_forcing = 1'b0;
  foreach (log_regs_taken[s]) begin
    log_regs_taken[s]  = 1'b0;
    log_regs_gap[s]    = 0;
    log_regs_logged[s] = 0;
  end
end

function automatic logic log_regs_ready(input int source);
  case (source)
    EVS_THERM: return u_dut.event_bus.ready_therm;
    EVS_DROOP: return u_dut.event_bus.ready_droop;
    EVS_DVFS:  return u_dut.event_bus.ready_dvfs;
    default:   return 1'b1;
  endcase
endfunction

// Events taken at this edge, in the order the log stores them
always @(posedge clk) begin
  if (log_regs_forcing && rst_n === 1'b1) begin
    for (int s = EVS_TELEM; s < NUM_EVENT_SRC; s++) begin
      log_regs_taken[s] = (log_force_ev[s].valid === 1'b1 && log_regs_ready(s) === 1'b1);
      if (log_regs_taken[s]) begin
        log_regs_expected[s].push_back(log_fields(log_force_ev[s]));
      end
    end
  end
end

task automatic log_regs_force_others();
  foreach (log_force_ev[s]) log_force_ev[s] = '0;
  foreach (log_regs_expected[s]) log_regs_expected[s].delete();
  foreach (log_regs_gap[s]) log_regs_gap[s] = 0;
  force u_dut.event_bus.ev_telem = log_force_ev[EVS_TELEM];
  force u_dut.event_bus.ev_proxy = log_force_ev[EVS_PROXY];
  force u_dut.event_bus.ev_limit = log_force_ev[EVS_LIMIT];
  force u_dut.event_bus.ev_climb = log_force_ev[EVS_CLIMB];
  force u_dut.event_bus.ev_therm = log_force_ev[EVS_THERM];
  force u_dut.event_bus.ev_droop = log_force_ev[EVS_DROOP];
  force u_dut.event_bus.ev_dvfs = log_force_ev[EVS_DVFS];
  log_regs_forcing = 1'b1;
endtask

task automatic log_regs_release_others();
  log_regs_forcing = 1'b0;
  release u_dut.event_bus.ev_telem;
  release u_dut.event_bus.ev_proxy;
  release u_dut.event_bus.ev_limit;
  release u_dut.event_bus.ev_climb;
  release u_dut.event_bus.ev_therm;
  release u_dut.event_bus.ev_droop;
  release u_dut.event_bus.ev_dvfs;
endtask

// Event of one source for the cycle of this falling edge
function automatic event_t log_regs_next(input int source, input bit busy);
  if (log_model::has_ready(source)) begin
    if (log_force_ev[source].valid && !log_regs_taken[source]) return log_force_ev[source];
    if (busy && $urandom_range(99) < LOG_REGS_BUSY_DENSITY) return log_random_event(source);
    return event_t'('0);
  end
  if (log_regs_gap[source] > 0) log_regs_gap[source]--;
  if (busy && log_regs_gap[source] == 0 && $urandom_range(99) < LOG_REGS_SPARSE_ODDS) begin
    log_regs_gap[source] = LOG_REGS_SPARSE_GAP - 1;
    return log_random_event(source);
  end
  return event_t'('0);
endfunction

// Busy for a number of cycles, then until every held event is taken
task automatic log_regs_busy(input int cycles);
  bit waiting;
  repeat (cycles) begin
    @(negedge clk);
    for (int s = EVS_TELEM; s < NUM_EVENT_SRC; s++) begin
      log_force_ev[s] = log_regs_next(s, 1'b1);
    end
  end
  do begin
    @(negedge clk);
    waiting = 1'b0;
    for (int s = EVS_TELEM; s < NUM_EVENT_SRC; s++) begin
      log_force_ev[s] = log_regs_next(s, 1'b0);
      waiting |= log_force_ev[s].valid;
    end
  end while (waiting);
  @(posedge clk);
endtask

// ============================================================================
// Checks
// ============================================================================
// Pops every entry. Source 0 is held against the register model's events
// and the other sources against the events they had taken, each in order.
task automatic log_regs_drain(input string where, input int limit = 4 * LOG_FIFO_DEPTH);
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [27:0] logged[$];
  logic [27:0] expected;
  int          source;
  int          popped;

  wait_cycles(LOG_WINDOW_CYCLES);
  popped = 0;
  log_read_ok(ADDR_LOG_FIFO_COUNT, count);
  while (count[7:0] != 0 && popped < limit) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, low);
    log_read_ok(ADDR_LOG_FIFO_HIGH, high);
    popped++;
    source = int'(low[31:28]);
    if (source == REG_EVENT_SOURCE) begin
      logged.push_back(low[27:0]);
    end else if (log_regs_expected[source].size() == 0) begin
      error($sformatf("%s: entry 0x%07h of source %0d was never taken", where, low[27:0], source));
    end else begin
      expected = log_regs_expected[source].pop_front();
      log_regs_logged[source]++;
      if (low[27:0] !== expected) begin
        error($sformatf("%s: source %0d logged 0x%07h, expected 0x%07h", where, source, low[27:0],
                        expected));
      end
    end
    log_read_ok(ADDR_LOG_FIFO_COUNT, count);
  end

  for (int s = EVS_TELEM; s < NUM_EVENT_SRC; s++) begin
    if (log_regs_expected[s].size() != 0) begin
      error($sformatf("%s: %0d taken events of source %0d not logged", where,
                      log_regs_expected[s].size(), s));
      log_regs_expected[s].delete();
    end
  end
  log_regs_compare(where, logged);
endtask

// The first difference is enough to place a loss
task automatic log_regs_compare(input string where, input logic [27:0] logged[$]);
  int mismatches;
  if (logged.size() != reg_model.events.size()) begin
    error($sformatf("%s: %0d events of source 0 logged, %0d expected", where, logged.size(),
                    reg_model.events.size()));
  end
  mismatches = 0;
  log_regs_logged[REG_EVENT_SOURCE] += logged.size();
  foreach (reg_model.events[n]) begin
    if (n >= logged.size() || mismatches != 0) break;
    if (logged[n] !== reg_model.events[n]) begin
      error($sformatf("%s: source 0 event %0d is code 0x%02h data 0x%04h, expected 0x%02h data 0x%04h",
                      where, n, logged[n][27:20], logged[n][15:0], reg_model.events[n][27:20],
                      reg_model.events[n][15:0]));
      mismatches++;
    end
  end
  reg_model.events.delete();
endtask

task automatic log_regs_expect_no_loss(input string where);
  logic [31:0] data;
  log_read_ok(ADDR_LOG_DROP, data);
  if (data != 32'h0) error($sformatf("%s: LOG_DROP %0d, expected 0", where, data));
  log_read_ok(ADDR_IRQ_STATUS, data);
  if (data[IRQ_BIT_LOG_OVERFLOW]) error($sformatf("%s: IRQ_STATUS.LOG_OVERFLOW set", where));
endtask

task automatic log_regs_report();
  note($sformatf("entries checked by source: %0d %0d %0d %0d %0d %0d %0d %0d", log_regs_logged[0],
                 log_regs_logged[1], log_regs_logged[2], log_regs_logged[3], log_regs_logged[4], log_regs_logged[5],
                 log_regs_logged[6], log_regs_logged[7]));
endtask

// Events the units raised before the other sources were forced are cleared
task automatic log_regs_start();
  regs_quiet_reset();
  log_regs_force_others();
  wait_cycles(LOG_WINDOW_CYCLES);
  log_clear(3'(1 << LOG_CLEAR_EVENTS));
endtask

// Polls COMMIT under the bus lock, then applies the commit to the model
task automatic log_regs_wait_commit(input longint limit_cycles, output longint seen);
  logic   [31:0] data;
  longint        start;
  start = cycle_count;
  do begin
    log_read_ok(ADDR_COMMIT, data);
    if (data[COMMIT_PENDING] && cycle_count - start > limit_cycles) begin
      error($sformatf("COMMIT.PENDING still set after %0d cycles", cycle_count - start));
      break;
    end
  end while (data[COMMIT_PENDING]);
  seen = current_cycle();
  reg_model.commit();
endtask

// ============================================================================
// Tests
// ============================================================================
// ----------------------------------------------------------------------------
// CTRL writes back to back with the other queues busy
// ----------------------------------------------------------------------------
// Each burst is 16 CTRL writes at one write every two cycles. The first
// bursts alternate EN so that each write logs EV_ENABLE or EV_DISABLE. The
// last bursts set EN against a zero SAFE.FCODE, so that each write logs the
// refused enable as EV_TABLE_ERR. Each burst adds fewer than 128 entries, so
// the FIFO never fills.
task automatic test_log_ctrl_burst();
  logic [31:0] safe;

  set_max_cycles(400_000);
  log_regs_start();
  model_program_legal();
  log_regs_drain("before the bursts");

  for (int burst = 0; burst < LOG_REGS_BURSTS; burst++) begin
    if (burst == LOG_REGS_LEGAL_BURSTS) begin
      safe = reg_model.value[ADDR_SAFE];
      check_write(ADDR_SAFE, {safe[31:8], 8'h00});
    end
    fork
      log_regs_busy(2 * LOG_REGS_BURST_WRITES + 12);
      begin
        wait_cycles(6);
        for (int n = 0; n < LOG_REGS_BURST_WRITES; n++) begin
          if (burst < LOG_REGS_LEGAL_BURSTS) begin
            check_write(ADDR_CTRL, 32'(n % 2 == 0) << CTRL_EN);
          end else begin
            check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
          end
        end
      end
    join
    log_regs_drain($sformatf("burst %0d", burst));
    log_regs_expect_no_loss($sformatf("burst %0d", burst));
  end

  log_regs_release_others();
  log_regs_report();
endtask

// ----------------------------------------------------------------------------
// Commits that leave no usable compute entry, one every epoch
// ----------------------------------------------------------------------------
// Epochs are 200 cycles, the shortest the timebase allows. Each commit is
// made while enabled with entry 0 past the code range, so it logs EV_COMMIT
// and then EV_TABLE_ERR. The other queues are kept busy from 15 cycles
// before each expected boundary to 15 after it, and the FIFO is drained in
// the rest of the epoch. The enable's quiet period outlasts the test, so
// the rails are never commanded.
task automatic test_log_commit_burst();
  vf_table_t table_value;
  longint    seen;
  longint    period;

  set_max_cycles(400_000);
  log_regs_start();
  table_value = default_vf_table();
  model_program_legal();
  period = LOG_REGS_FAST_EPOCH * LOG_REGS_FAST_CPU;

  check_write(ADDR_TIMEBASE, 32'(LOG_REGS_FAST_CPU) | (32'(LOG_REGS_FAST_EPOCH) << TIMEBASE_EPOCH_LSB));
  check_write(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  log_regs_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US, seen);
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_write(ADDR_RAIL_CFG, 32'(256 - int'(table_value[0].vcode)));
  check_write(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  log_regs_wait_commit(4 * period, seen);
  log_regs_drain("before the commits");

  for (int n = 0; n < LOG_REGS_COMMITS; n++) begin
    check_write(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
    while (seen + period - 15 < current_cycle()) seen += period;
    wait_until_cycle(seen + period - 15);
    fork
      log_regs_busy(30);
      log_regs_wait_commit(4 * period, seen);
    join
    log_regs_drain($sformatf("commit %0d", n));
  end
  log_regs_expect_no_loss("after the commits");

  log_regs_release_others();
  check_write(ADDR_CTRL, 32'h0);
  log_regs_report();
endtask

// ----------------------------------------------------------------------------
// Register-file events into a full FIFO
// ----------------------------------------------------------------------------
// Only source 0 is unmasked, so every entry is a register-file event. With
// the FIFO at 128 entries queue 0 takes four more events, and each later
// event is dropped and counted. Pops then let the four queued events in, and
// events made once the FIFO has room are all logged. The cycle monitor of
// the log runs throughout.
task automatic test_log_full_fifo_regs();
  logic [31:0] data;
  logic [27:0] kept[$];
  logic [27:0] logged[$];
  logic [31:0] low;
  logic [31:0] high;
  int          writes;
  int          made;

  set_max_cycles(400_000);
  rail_valid_block = '1;
  log_reset();
  reg_model = new();
  model_program_legal();
  check_write(ADDR_LOG_CFG, 32'h1 << REG_EVENT_SOURCE);
  check_write(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  model_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  log_clear(3'(1 << LOG_CLEAR_EVENTS));
  reg_model.events.delete();

  // Fill to 128, then overfill. An even count leaves the controller disabled.
  writes = LOG_FIFO_DEPTH + LOG_REGS_QUEUE_DEPTH + LOG_REGS_OVERFILL;
  for (int n = 0; n < writes; n++) begin
    check_write(ADDR_CTRL, 32'(n % 2 == 0) << CTRL_EN);
  end
  wait_cycles(LOG_WINDOW_CYCLES);
  made = reg_model.events.size();
  log_expect_count(LOG_FIFO_DEPTH);
  log_expect_drop(made - LOG_FIFO_DEPTH - LOG_REGS_QUEUE_DEPTH);
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_LOG_OVERFLOW]) error("IRQ_STATUS.LOG_OVERFLOW not set after the drops");
  for (int n = 0; n < LOG_FIFO_DEPTH + LOG_REGS_QUEUE_DEPTH; n++) begin
    kept.push_back(reg_model.events[n]);
  end

  // Eight pops: four for the queue, four for new events
  for (int n = 0; n < 2 * LOG_REGS_QUEUE_DEPTH; n++) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, low);
    log_read_ok(ADDR_LOG_FIFO_HIGH, high);
    logged.push_back(low[27:0]);
  end
  wait_cycles(LOG_WINDOW_CYCLES);
  log_expect_count(LOG_FIFO_DEPTH - LOG_REGS_QUEUE_DEPTH);
  for (int n = 0; n < LOG_REGS_QUEUE_DEPTH; n++) begin
    check_write(ADDR_CTRL, 32'(n % 2 == 0) << CTRL_EN);
    kept.push_back(reg_model.events[$]);
  end
  wait_cycles(LOG_WINDOW_CYCLES);
  log_expect_count(LOG_FIFO_DEPTH);

  // Drain the rest; then a burst into an empty FIFO loses nothing
  log_read_ok(ADDR_LOG_FIFO_COUNT, data);
  while (data[7:0] != 0) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, low);
    log_read_ok(ADDR_LOG_FIFO_HIGH, high);
    logged.push_back(low[27:0]);
    log_read_ok(ADDR_LOG_FIFO_COUNT, data);
  end
  reg_model.events = kept;
  log_regs_compare("full FIFO", logged);
  log_expect_drop(made - LOG_FIFO_DEPTH - LOG_REGS_QUEUE_DEPTH);

  for (int n = 0; n < 2 * LOG_REGS_BURST_WRITES; n++) begin
    check_write(ADDR_CTRL, 32'(n % 2 == 0) << CTRL_EN);
  end
  log_regs_drain("after the drain");
  log_expect_drop(made - LOG_FIFO_DEPTH - LOG_REGS_QUEUE_DEPTH);
  log_finish(3 * LOG_FIFO_DEPTH);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_log_regs_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "log_ctrl_burst":     test_log_ctrl_burst();
    "log_commit_burst":   test_log_commit_burst();
    "log_full_fifo_regs": test_log_full_fifo_regs();
    default:              found = 1'b0;
  endcase
endtask
