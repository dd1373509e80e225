// ============================================================================
// tests_log.svh : residency, energy and event log tests
// ============================================================================

localparam int unsigned LOG_EPOCH_US = 20;
localparam int unsigned LOG_SAFE_FCODE = 64;
localparam int unsigned LOG_SAFE_VCODE = 60;
localparam int unsigned LOG_LL_GUARD_C = 20;
localparam int unsigned LOG_LL_GUARD_U = 4;
localparam int unsigned LOG_UNCORE_SEL = 10;
localparam int unsigned LOG_QUIET = 'h100;
localparam int unsigned LOG_WAIT_LIMIT = 8;
localparam int unsigned LOG_FIFO_DEPTH = 128;
localparam int unsigned LOG_DROP_MAX = 'hFFFF;
localparam int unsigned LOG_WINDOW_CYCLES = 20;

// ============================================================================
// Reference model and monitor
// ============================================================================
log_model                     log_ref;
log_inputs                    log_in;
semaphore                     log_bus_lock;

bit                           log_monitor_on;
int                           log_mismatches;
longint                       log_ticks;
longint                       log_answers;
int                           log_worst_waits;
bit                           log_in_access;
longint                       log_access_start;
logic      [             2:0] log_clear_next;
longint                       log_held;
int                           log_presented       [NUM_EVENT_SRC];
int                           log_drained         [NUM_EVENT_SRC];

// Event and proxy stimulus, forced onto the links while a test owns them
event_t                       log_force_ev        [NUM_EVENT_SRC];
logic      [NUM_CLUSTERS-1:0] log_force_pwr_valid;
pwr_t                         log_force_pwr       [ NUM_CLUSTERS];

initial begin
  log_ref         = new();
  log_in          = new();
  log_bus_lock    = new(1);
  log_monitor_on  = 1'b0;
  log_mismatches  = 0;
  log_ticks       = 0;
  log_answers     = 0;
  log_worst_waits = 0;
  log_in_access   = 1'b0;
  log_clear_next  = '0;
  log_held        = 0;
  foreach (log_presented[s]) log_presented[s] = 0;
  foreach (log_drained[s]) log_drained[s] = 0;
  foreach (log_force_ev[s]) log_force_ev[s] = '0;
  log_force_pwr_valid = '0;
  foreach (log_force_pwr[c]) log_force_pwr[c] = '0;
end

task automatic log_mismatch(input string msg);
  log_mismatches++;
  if (log_mismatches <= 20) begin
    error(msg);
  end else begin
    error_count++;
  end
endtask

function automatic logic [27:0] log_fields(input event_t ev);
  return {ev.code, ev.index, ev.data};
endfunction

// Links of the cycle that ends at this edge
function automatic void log_sample();
  event_t events[NUM_EVENT_SRC];

  log_in.idle();
  log_in.us_tick   = (u_dut.tick_bus.us_tick === 1'b1);
  log_in.timestamp = u_dut.tick_bus.timestamp;
  if (log_in.us_tick) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      log_in.fcode_ack[c] = int'(u_dut.dvfs_bus.fcode_ack[c]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      log_in.vcode_ack[r] = int'(u_dut.dvfs_bus.vcode_ack[r]);
      log_in.ll_guard[r]  = int'(u_dut.cfg_bus.arb_cfg.ll_guard[r]);
      for (int i = 0; i < VF_ENTRIES; i++) begin
        log_in.vf_fcode[r][i] = int'(u_dut.cfg_bus.vf[r][i].fcode);
        log_in.vf_vcode[r][i] = int'(u_dut.cfg_bus.vf[r][i].vcode);
      end
    end
  end
  log_in.event_mask = u_dut.cfg_bus.log_cfg.event_mask;

  // Energy inputs
  log_in.pwr_valid  = (u_dut.telem_bus.pwr_valid === 1'b1);
  for (int r = 0; r < NUM_RAILS; r++) begin
    log_in.rail_pwr[r] = int'(u_dut.telem_bus.rail_pwr[r]);
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    log_in.cluster_valid[c] = (u_dut.proxy_bus.cluster_valid[c] === 1'b1);
    log_in.cluster_pwr[c]   = int'(u_dut.proxy_bus.cluster_pwr[c]);
  end

  // Event reports
  events[EVS_REGS]  = u_dut.event_bus.ev_regs;
  events[EVS_TELEM] = u_dut.event_bus.ev_telem;
  events[EVS_PROXY] = u_dut.event_bus.ev_proxy;
  events[EVS_LIMIT] = u_dut.event_bus.ev_limit;
  events[EVS_CLIMB] = u_dut.event_bus.ev_climb;
  events[EVS_THERM] = u_dut.event_bus.ev_therm;
  events[EVS_DROOP] = u_dut.event_bus.ev_droop;
  events[EVS_DVFS]  = u_dut.event_bus.ev_dvfs;
  for (int s = 0; s < NUM_EVENT_SRC; s++) begin
    log_in.event_valid[s]  = (events[s].valid === 1'b1);
    log_in.event_fields[s] = log_fields(events[s]);
  end

  log_in.clear = log_clear_next;
endfunction

// Readies of the cycle that ends at this edge
task automatic log_compare_ready();
  logic ready_seen [NUM_EVENT_SRC];
  ready_seen[EVS_REGS]  = u_dut.event_bus.ready_regs;
  ready_seen[EVS_THERM] = u_dut.event_bus.ready_therm;
  ready_seen[EVS_DROOP] = u_dut.event_bus.ready_droop;
  ready_seen[EVS_DVFS]  = u_dut.event_bus.ready_dvfs;
  for (int s = 0; s < NUM_EVENT_SRC; s++) begin
    if (log_model::has_ready(s) && ready_seen[s] !== log_ref.ready[s]) begin
      log_mismatch($sformatf("source %0d ready %b, model %0b", s, ready_seen[s], log_ref.ready[s]));
    end
  end
endtask

// Transfer state from the pins. The first access cycle is the request
// cycle, and a LOG_CLEAR write reaches the log in the cycle after it ends.
task automatic log_bus_monitor(output bit done);
  bit          access;
  int unsigned addr;

  done   = 1'b0;
  access = (apb.psel === 1'b1 && apb.penable === 1'b1);
  addr   = int'(apb.paddr) & 32'hFFFC;
  if (access && !log_in_access) begin
    log_in_access    = 1'b1;
    log_access_start = log_ref.now;
    if (in_log_window(addr)) begin
      log_in.request       = 1'b1;
      log_in.request_write = (apb.pwrite === 1'b1);
      log_in.request_addr  = addr;
    end
  end
  done = access && apb.pready === 1'b1;
endtask

task automatic log_check_answer();
  int unsigned addr;
  log_answer_t due;
  int          waits;

  addr = int'(apb.paddr) & 32'hFFFC;
  waits = int'(log_ref.now - 1 - log_access_start);
  log_in_access = 1'b0;

  // Clear pulse of a LOG_CLEAR write
  if (addr == ADDR_LOG_CLEAR && apb.pwrite === 1'b1 && apb.pslverr !== 1'b1 &&
      apb.pstrb[0] === 1'b1) begin
    log_clear_next = apb.pwdata[2:0];
  end
  if (!in_log_window(addr)) return;

  if (waits > log_worst_waits && apb.pslverr !== 1'b1) begin
    log_worst_waits = waits;
  end
  if (!log_ref.take_answer(log_ref.now - 1, due)) begin
    log_mismatch($sformatf(
                 "log %s 0x%03h answered after %0d wait states, model expects %s",
                 apb.pwrite ? "write" : "read",
                 addr,
                 waits,
                 log_ref.answer.valid ? $sformatf(
                     "%0d", log_ref.answer.cycle - log_access_start
                 ) : "none"
                 ));
    log_ref.answer.valid   = 1'b0;
    log_ref.residency_wait = 1'b0;
    return;
  end
  log_answers++;
  if ((apb.pslverr === 1'b1) != due.slverr) begin
    log_mismatch($sformatf("log 0x%03h pslverr %b, model %0b", addr, apb.pslverr, due.slverr));
  end else if (apb.pwrite !== 1'b1 && apb.prdata !== due.data) begin
    log_mismatch($sformatf("log read 0x%03h: 0x%08h, model 0x%08h", addr, apb.prdata, due.data));
  end
endtask

// The model runs only in the log tests, so that it costs the others nothing
always @(posedge clk) begin
  bit          done;
  logic [15:0] irq_expected;

  if (rst_n !== 1'b1) begin
    if (log_monitor_on && {u_dut.event_bus.ready_regs, u_dut.event_bus.ready_therm,
                           u_dut.event_bus.ready_droop, u_dut.event_bus.ready_dvfs} !== 4'b0000)
    begin
      log_mismatch($sformatf("readies %b to the regs, therm, droop and dvfs units in a reset cycle",
                             {u_dut.event_bus.ready_regs, u_dut.event_bus.ready_therm,
                              u_dut.event_bus.ready_droop, u_dut.event_bus.ready_dvfs}));
    end
    log_ref.reset();
    log_in_access  = 1'b0;
    log_clear_next = '0;
    log_ticks      = 0;
  end else if (log_monitor_on) begin
    // Link outputs of the cycle that ends here, against the model state
    if (int'(u_dut.stat_bus.log_drop_count) != log_ref.drop_count) begin
      log_mismatch(
          $sformatf(
          "LOG_DROP count %0d, model %0d", u_dut.stat_bus.log_drop_count, log_ref.drop_count));
    end
    irq_expected = log_ref.overflow_irq ? (16'h1 << IRQ_LOG_OVERFLOW) : 16'h0;
    if (u_dut.stat_bus.irq_log !== irq_expected) begin
      log_mismatch($sformatf(
                   "log interrupt pulses %b, model %b", u_dut.stat_bus.irq_log, irq_expected));
    end
    log_compare_ready();
    if (u_dut.log_bus.clear !== log_clear_next) begin
      log_mismatch($sformatf(
                   "clear pulse %b at the log, expected %b", u_dut.log_bus.clear, log_clear_next));
    end

    log_sample();
    log_bus_monitor(done);
    log_ref.step(log_in);
    if (log_in.us_tick) log_ticks++;
    if (log_in.clear[LOG_CLEAR_RESIDENCY]) log_ticks = 0;
    log_clear_next = '0;
    if (done) begin
      log_check_answer();
    end
  end
end

// ============================================================================
// Stimulus
// ============================================================================
task automatic log_force_events();
  force u_dut.event_bus.ev_regs = log_force_ev[EVS_REGS];
  force u_dut.event_bus.ev_telem = log_force_ev[EVS_TELEM];
  force u_dut.event_bus.ev_proxy = log_force_ev[EVS_PROXY];
  force u_dut.event_bus.ev_limit = log_force_ev[EVS_LIMIT];
  force u_dut.event_bus.ev_climb = log_force_ev[EVS_CLIMB];
  force u_dut.event_bus.ev_therm = log_force_ev[EVS_THERM];
  force u_dut.event_bus.ev_droop = log_force_ev[EVS_DROOP];
  force u_dut.event_bus.ev_dvfs = log_force_ev[EVS_DVFS];
endtask

task automatic log_release_events();
  release u_dut.event_bus.ev_regs;
  release u_dut.event_bus.ev_telem;
  release u_dut.event_bus.ev_proxy;
  release u_dut.event_bus.ev_limit;
  release u_dut.event_bus.ev_climb;
  release u_dut.event_bus.ev_therm;
  release u_dut.event_bus.ev_droop;
  release u_dut.event_bus.ev_dvfs;
endtask

// The cluster estimates are forced so that the accumulators reach their high
// words within a short test. The proxy's checker is switched off meanwhile,
// because it also ties the estimates to the proxy's own round and to its
// rail estimate, which keeps its own timing.
task automatic log_force_proxy();
  foreach (log_force_pwr[c]) log_force_pwr[c] = '0;
  log_force_pwr_valid = '0;
  $assertoff(0, u_dut.u_proxy.u_sva);
  force u_dut.proxy_bus.cluster_valid = log_force_pwr_valid;
  force u_dut.proxy_bus.cluster_pwr = {
    log_force_pwr[7],
    log_force_pwr[6],
    log_force_pwr[5],
    log_force_pwr[4],
    log_force_pwr[3],
    log_force_pwr[2],
    log_force_pwr[1],
    log_force_pwr[0]
  };
endtask

task automatic log_release_proxy();
  release u_dut.proxy_bus.cluster_valid;
  release u_dut.proxy_bus.cluster_pwr;
  wait_cycles(2 * CYCLES_PER_US);
  $asserton(0, u_dut.u_proxy.u_sva);
endtask

// Random clusters valid for a number of cycles; full power sets every
// estimate near the top of its range
task automatic log_proxy_samples(input int cycles, input int density, input bit full_power);
  repeat (cycles) begin
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      log_force_pwr_valid[c] = ($urandom_range(99) < density);
      log_force_pwr[c]       = full_power ? PWR_MAX - pwr_t'(c) : pwr_t'($urandom);
    end
  end
  @(negedge clk);
  log_force_pwr_valid = '0;
endtask

// Codes and indices each source can report, so that the units' own
// checkers accept the forced reports
function automatic event_t log_random_event(input int source);
  event_t ev;
  ev.valid = 1'b1;
  ev.data  = 16'($urandom);
  case (source)
    EVS_REGS: begin
      ev.code  = 8'($urandom_range(EV_TABLE_ERR, EV_COMMIT));
      ev.index = 4'h0;
    end
    EVS_TELEM: begin
      ev.code  = 8'($urandom_range(EV_OC, EV_STALE));
      ev.index = 4'($urandom_range(NUM_RAILS - 1));
    end
    EVS_PROXY: begin
      ev.code  = 8'($urandom_range(EV_CAL_BOUND, EV_OVERRUN));
      ev.index = 4'($urandom_range(NUM_CLUSTERS - 1));
    end
    EVS_LIMIT: begin
      ev.code  = 8'($urandom_range(EV_CEIL_OFF, EV_CEIL_ON));
      ev.index = 4'h0;
    end
    EVS_CLIMB: begin
      ev.code  = 8'($urandom_range(EV_CLIMB_START, EV_PAIR_DISCARD));
      ev.index = 4'($urandom_range(NUM_CLUSTERS - 1));
    end
    EVS_THERM: begin
      ev.code  = 8'($urandom_range(EV_THERM_STALE, EV_THERM_THROTTLE));
      ev.index = 4'($urandom_range(NUM_ZONES - 1));
    end
    EVS_DROOP: begin
      ev.code  = EV_DROOP;
      ev.index = 4'($urandom_range(NUM_CLUSTERS - 1));
    end
    default: begin
      ev.code  = 8'($urandom_range(EV_CLK_TRANS, EV_REG_RETRY));
      ev.index = 4'($urandom_range(NUM_CLUSTERS - 1));
    end
  endcase
  return ev;
endfunction

// Event of a source for the cycle of this falling edge. A source with a
// ready presents an event the log did not take again, as its unit would, and
// a new one of that source waits. The model's flags belong to the last cycle.
function automatic event_t log_next_event(input int source, input bit fresh);
  if (log_model::has_ready(source) && log_force_ev[source].valid && !log_ref.taken[source]) begin
    log_held++;
    return log_force_ev[source];
  end
  if (!fresh) return event_t'('0);
  log_presented[source]++;
  return log_random_event(source);
endfunction

// Held events are presented until the log takes them
task automatic log_present_end();
  bit waiting;
  do begin
    @(negedge clk);
    waiting = 1'b0;
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      log_force_ev[s] = log_next_event(s, 1'b0);
      waiting |= log_force_ev[s].valid;
    end
  end while (waiting);
endtask

// Events of consecutive cycles, each set from the falling edge before it
task automatic log_present(input logic [NUM_EVENT_SRC-1:0] batches[$]);
  foreach (batches[n]) begin
    @(negedge clk);
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      log_force_ev[s] = log_next_event(s, batches[n][s]);
    end
  end
  log_present_end();
endtask

// Random sources every cycle; density in percent per source
task automatic log_event_storm(input int cycles, input int density);
  repeat (cycles) begin
    @(negedge clk);
    for (int s = 0; s < NUM_EVENT_SRC; s++) begin
      log_force_ev[s] = log_next_event(s, $urandom_range(99) < density);
    end
  end
  log_present_end();
endtask

// ============================================================================
// Bus access shared by concurrent processes
// ============================================================================
// A transfer begins after a rising edge; one begun at a falling edge would
// hold the last access phase for a cycle
task automatic log_read(input addr_t addr, output logic [31:0] data, output bit slverr);
  log_bus_lock.get(1);
  if (clk !== 1'b1) @(posedge clk);
  apb_read(addr, data, slverr);
  log_bus_lock.put(1);
endtask

task automatic log_write(input addr_t addr, input logic [31:0] data, output bit slverr);
  log_bus_lock.get(1);
  if (clk !== 1'b1) @(posedge clk);
  apb_write(addr, data, 4'hF, slverr);
  log_bus_lock.put(1);
endtask

task automatic log_read_ok(input addr_t addr, output logic [31:0] data);
  bit slverr;
  log_read(addr, data, slverr);
  if (slverr) begin
    error($sformatf("log read 0x%03h: unexpected pslverr", addr));
  end
endtask

task automatic log_write_ok(input addr_t addr, input logic [31:0] data);
  bit slverr;
  log_write(addr, data, slverr);
  if (slverr) begin
    error($sformatf("write 0x%03h = 0x%08h: unexpected pslverr", addr, data));
  end
endtask

task automatic log_clear(input logic [2:0] groups);
  log_write_ok(ADDR_LOG_CLEAR, 32'(groups));
endtask

function automatic addr_t log_random_addr();
  case ($urandom_range(
      9
  ))
    0, 1:    return log_residency_addr($urandom_range(7), $urandom_range(31));
    2:       return log_rail_res_addr($urandom_range(1), $urandom_range(31));
    3, 4:    return log_energy_addr($urandom_range(9)) + addr_t'(4 * $urandom_range(1));
    5:       return ADDR_LOG_FIFO_LOW;
    6:       return ADDR_LOG_FIFO_HIGH;
    7:       return ADDR_LOG_FIFO_COUNT;
    8:       return addr_t'($urandom_range(LOG_LAST, LOG_BASE)) & 16'hFFFC;
    default: return ADDR_LOG_FIFO_HIGH;
  endcase
endfunction

// Reads at random spacing; every answer is checked by the monitor
task automatic log_read_traffic(input int count, input int max_gap);
  logic [31:0] data;
  bit          slverr;
  repeat (count) begin
    log_read(log_random_addr(), data, slverr);
    if ($urandom_range(3) == 0) begin
      log_write(log_random_addr(), $urandom, slverr);
    end
    wait_cycles($urandom_range(max_gap));
  end
endtask

// ============================================================================
// Controller setup
// ============================================================================
task automatic log_reset();
  log_monitor_on = 1'b0;
  reset_dut(RESET_CYCLES);
  log_mismatches  = 0;
  log_answers     = 0;
  log_worst_waits = 0;
  log_monitor_on  = 1'b1;
endtask

function automatic logic [31:0] log_random_fixed_word();
  logic [31:0] word;
  for (int b = 0; b < 4; b++) begin
    case ($urandom_range(
        5
    ))
      0:       word[8*b+:8] = 8'($urandom_range(63, 1));
      1:       word[8*b+:8] = 8'($urandom_range(255, 251));
      default: word[8*b+:8] = 8'($urandom_range(250, 64));
    endcase
  end
  return word;
endfunction

// Fixed mode with a random point per cluster, then enabled and running
task automatic log_start_controller(input int cycles_per_us = CYCLES_PER_US);
  program_vf_tables(default_vf_table(), default_vf_table());
  set_safe(FCODE_W'(LOG_SAFE_FCODE), VCODE_W'(LOG_SAFE_VCODE), VCODE_W'(LOG_SAFE_VCODE));
  apb_write_ok(ADDR_MODE, 32'h30 | 32'(MODE_FIXED));
  apb_write_ok(
      ADDR_TIMEBASE,
      (32'(LOG_EPOCH_US) << TIMEBASE_EPOCH_LSB) | (32'(cycles_per_us) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_RAIL_CFG, {
               4'hF, 4'hF, 3'b0, 5'(LOG_UNCORE_SEL), 8'(LOG_LL_GUARD_U), 8'(LOG_LL_GUARD_C)});
  apb_write_ok(ADDR_QUIET, 32'(LOG_QUIET));
  apb_write_ok(ADDR_FIXED0, log_random_fixed_word());
  apb_write_ok(ADDR_FIXED1, log_random_fixed_word());
  commit_and_wait();
  enable_and_wait_running();
endtask

// New random points per cluster, committed at the next epoch boundary
task automatic log_move_points(input int count, input int gap_cycles);
  repeat (count) begin
    wait_cycles(gap_cycles);
    log_write_ok(ADDR_FIXED0, log_random_fixed_word());
    log_write_ok(ADDR_FIXED1, log_random_fixed_word());
    log_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
  end
endtask

task automatic log_wait_tick();
  do @(posedge clk); while (u_dut.tick_bus.us_tick !== 1'b1);
endtask

// ============================================================================
// Checks
// ============================================================================
// Each cluster's and rail's counters are read between two ticks, after the
// window, so that their sum is the number of ticks since reset or the last
// clear. The model checks every word on its own as well.
task automatic log_check_sums();
  logic   [31:0] data;
  logic   [31:0] sum;
  longint        ticks;
  bit            slverr;
  int            tries;

  for (int unit = 0; unit < NUM_CLUSTERS + NUM_RAILS; unit++) begin
    tries = 0;
    do begin
      log_bus_lock.get(1);
      log_wait_tick();
      wait_cycles(LOG_WINDOW_CYCLES + 2);
      ticks = log_ticks;
      sum   = '0;
      for (int i = 0; i < VF_ENTRIES; i++) begin
        if (unit < NUM_CLUSTERS) begin
          apb_read(log_residency_addr(unit, i), data, slverr);
        end else begin
          apb_read(log_rail_res_addr(unit - NUM_CLUSTERS, i), data, slverr);
        end
        sum += data;
      end
      log_bus_lock.put(1);
      tries++;
    end while (log_ticks != ticks && tries < 4);

    if (log_ticks != ticks) begin
      error($sformatf(
            "residency of %s %0d: no readout fits between two ticks",
            unit < NUM_CLUSTERS ? "cluster" : "rail",
            unit < NUM_CLUSTERS ? unit : unit - NUM_CLUSTERS
            ));
    end else if (sum != 32'(ticks)) begin
      error($sformatf(
            "residency of %s %0d sums to %0d, %0d ticks elapsed",
            unit < NUM_CLUSTERS ? "cluster" : "rail",
            unit < NUM_CLUSTERS ? unit : unit - NUM_CLUSTERS,
            sum,
            ticks
            ));
    end
  end
endtask

// Low then high word of every accumulator; the two halves of one read pair
// never go backwards against the last pair
longint unsigned log_energy_seen[10];

task automatic log_read_energy();
  logic            [31:0] low;
  logic            [31:0] high;
  longint unsigned        value;
  for (int k = 0; k < LOG_ACCUMULATORS; k++) begin
    log_read_ok(log_energy_addr(k), low);
    log_read_ok(log_energy_addr(k) + 16'h4, high);
    if (high[31:16] != 16'h0) begin
      error($sformatf("energy %0d high word 0x%08h has bits above 47", k, high));
    end
    value = {16'h0, high[15:0], low};
    if (value < log_energy_seen[k]) begin
      error($sformatf("energy %0d went back from 0x%012h to 0x%012h", k, log_energy_seen[k], value
            ));
    end
    log_energy_seen[k] = value;
  end
endtask

task automatic log_forget_energy();
  foreach (log_energy_seen[k]) log_energy_seen[k] = 0;
endtask

// Pops every entry and checks that entries come out in time order
// Pops every entry. Entries of one source keep their order, so their stamps
// never fall; sources are served in turn, so stamps of different sources may.
task automatic log_drain(output int popped);
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [31:0] last_stamp [NUM_EVENT_SRC];
  int          source;
  popped = 0;
  foreach (last_stamp[s]) last_stamp[s] = '0;
  log_read_ok(ADDR_LOG_FIFO_COUNT, count);
  while (count != 0 && popped < 4 * LOG_FIFO_DEPTH) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, low);
    log_read_ok(ADDR_LOG_FIFO_HIGH, high);
    source = int'(low[31:28]);
    if (low == 32'h0) begin
      error("FIFO head reads 0 with entries counted");
    end else if (source >= NUM_EVENT_SRC) begin
      error($sformatf("entry %0d from source %0d", popped, source));
    end else begin
      if (high < last_stamp[source]) begin
        error($sformatf("source %0d entry stamped %0d after one stamped %0d", source, high,
                        last_stamp[source]));
      end
      last_stamp[source] = high;
      log_drained[source]++;
    end
    popped++;
    log_read_ok(ADDR_LOG_FIFO_COUNT, count);
  end
endtask

// Every check the monitor made is worth something only if it made some
task automatic log_finish(input int min_answers);
  if (log_answers < min_answers) begin
    error($sformatf("only %0d log answers checked, at least %0d expected", log_answers, min_answers
          ));
  end
  note($sformatf(
       "log checks: %0d answers, %0d written events, %0d drops, %0d mismatches",
       log_answers,
       log_ref.events_written,
       log_ref.drops_total,
       log_mismatches
       ));
  metric("log_read_wait_states_max", real'(log_worst_waits), "cycles", real'(LOG_WAIT_LIMIT));
  if (log_worst_waits > LOG_WAIT_LIMIT) begin
    error($sformatf("a log read took %0d wait states", log_worst_waits));
  end
endtask

task automatic log_expect_drop(input int expected);
  logic [31:0] data;
  apb_read_ok(ADDR_LOG_DROP, data);
  if (data != 32'(expected)) begin
    error($sformatf("LOG_DROP %0d, expected %0d", data, expected));
  end
endtask

task automatic log_expect_count(input int expected);
  logic [31:0] data;
  log_read_ok(ADDR_LOG_FIFO_COUNT, data);
  if (data != 32'(expected)) begin
    error($sformatf("FIFO count %0d, expected %0d", data, expected));
  end
endtask

// ============================================================================
// Tests
// ============================================================================
// ----------------------------------------------------------------------------
// Residency against elapsed time
// ----------------------------------------------------------------------------
task automatic test_log_residency();
  int popped;

  set_max_cycles(3_000_000);
  log_reset();

  // Disabled: every cluster sits at one point from the first tick
  wait_us(30);
  log_check_sums();

  log_start_controller();
  log_move_points(12, 30 * CYCLES_PER_US);
  log_check_sums();

  // Events of the units themselves
  log_drain(popped);
  if (popped == 0) begin
    error("no event reached the FIFO while the controller started and moved");
  end

  log_clear(3'b001);
  log_move_points(6, 30 * CYCLES_PER_US);
  log_check_sums();
  log_finish(900);
endtask

// ----------------------------------------------------------------------------
// Energy accumulators
// ----------------------------------------------------------------------------
task automatic test_log_energy();
  logic [31:0] data;

  set_max_cycles(3_000_000);
  log_reset();
  log_forget_energy();

  // Measured rails and the proxy's own estimates
  log_start_controller();
  repeat (20) begin
    wait_us(10);
    log_read_energy();
  end

  // Full power every cycle carries into the high words after 16,384
  // cycles; pairs are read across the carry
  log_force_proxy();
  fork
    log_proxy_samples(17_000, 100, 1'b1);
    repeat (60) begin
      log_read_energy();
      wait_cycles($urandom_range(200));
    end
  join
  log_proxy_samples(2000, 30, 1'b0);
  log_release_proxy();
  wait_cycles(4);
  log_read_energy();

  // High word before any low read of its accumulator since the clear
  log_clear(3'b010);
  log_forget_energy();
  log_read_ok(log_energy_addr(3) + 16'h4, data);
  if (data != 32'h0) begin
    error($sformatf("high word of energy 3 after the clear: 0x%08h", data));
  end
  log_read_energy();
  wait_us(20);
  log_read_energy();
  log_finish(500);
endtask

// ----------------------------------------------------------------------------
// Events from every source in one cycle
// ----------------------------------------------------------------------------
task automatic test_log_events_all_units();
  logic [31:0] data;
  logic [31:0] low;
  logic [31:0] high;
  int          popped;
  int          expected_source[$];

  log_reset();
  log_force_events();

  // Two cycles in a row from all eight, then all eight again once the
  // queues have emptied. Every event is kept and the queues are written in
  // turn from source 0.
  log_present('{8'hFF, 8'hFF});
  wait_cycles(LOG_WINDOW_CYCLES);
  log_present('{8'hFF});
  wait_cycles(LOG_WINDOW_CYCLES);
  for (int n = 0; n < 3 * NUM_EVENT_SRC; n++) expected_source.push_back(n % NUM_EVENT_SRC);
  log_expect_count(expected_source.size());
  log_expect_drop(0);
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (data[IRQ_BIT_LOG_OVERFLOW]) error("IRQ_STATUS.LOG_OVERFLOW set with no drop");

  foreach (expected_source[n]) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, low);
    log_read_ok(ADDR_LOG_FIFO_HIGH, high);
    if (int'(low[31:28]) != expected_source[n]) begin
      error($sformatf("entry %0d from source %0d, expected %0d", n, low[31:28], expected_source[n]
            ));
    end
  end
  log_expect_count(0);

  // Six cycles in a row from all eight: a queue holds four, so sources
  // without a ready lose events, and the others are held until taken and
  // lose none
  foreach (log_presented[s]) log_presented[s] = 0;
  log_present('{8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF, 8'hFF});
  wait_cycles(4 * LOG_WINDOW_CYCLES);
  foreach (log_drained[s]) log_drained[s] = 0;
  log_drain(popped);
  for (int s = 0; s < NUM_EVENT_SRC; s++) begin
    if (log_model::has_ready(s) && log_drained[s] != log_presented[s]) begin
      error($sformatf("source %0d: %0d of %0d events logged", s, log_drained[s], log_presented[s]));
    end
  end
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_LOG_OVERFLOW]) error("IRQ_STATUS.LOG_OVERFLOW not set after a drop");

  // Masked sources are ignored and not counted
  apb_write_ok(ADDR_LOG_CFG, 32'h0000_00A5);
  commit_and_wait();
  apb_read_ok(ADDR_LOG_DROP, data);
  log_present('{8'hFF});
  wait_cycles(LOG_WINDOW_CYCLES);
  log_expect_count(4);
  log_expect_drop(int'(data));
  log_drain(popped);

  log_release_events();
  log_finish(30);
endtask

// ----------------------------------------------------------------------------
// Same-cycle bursts from every source, repeated
// ----------------------------------------------------------------------------
// Within the bound of one event per 12 cycles no source loses an event while
// the FIFO has room. Faster bursts with pops under way, and bursts into a full
// FIFO, drop only what the model predicts, and a source with a ready loses
// nothing until the FIFO is full.
localparam int LOG_BURST_GAP = 12;

task automatic test_log_event_bursts();
  logic [NUM_EVENT_SRC-1:0] batches[$];
  int                       popped;

  set_max_cycles(2_000_000);
  log_reset();
  log_force_events();

  // Within the bound
  for (int burst = 0; burst < LOG_FIFO_DEPTH / NUM_EVENT_SRC - 1; burst++) begin
    batches.push_back('1);
    repeat (LOG_BURST_GAP - 1) batches.push_back('0);
  end
  foreach (log_presented[s]) log_presented[s] = 0;
  log_present(batches);
  wait_cycles(LOG_WINDOW_CYCLES);
  log_expect_drop(0);
  foreach (log_drained[s]) log_drained[s] = 0;
  log_drain(popped);
  for (int s = 0; s < NUM_EVENT_SRC; s++) begin
    if (log_drained[s] != log_presented[s]) begin
      error($sformatf("source %0d: %0d of %0d events logged within the bound", s, log_drained[s],
                      log_presented[s]));
    end
  end

  // Every third cycle from all eight, with pops under way
  batches.delete();
  repeat (200) begin
    batches.push_back('1);
    batches.push_back('0);
    batches.push_back('0);
  end
  fork
    log_present(batches);
    log_read_traffic(120, 2);
  join
  wait_cycles(LOG_WINDOW_CYCLES);
  log_drain(popped);

  // Random bursts of random sources into a FIFO that fills and drains
  for (int round = 0; round < 4; round++) begin
    fork
      log_event_storm(400, 20 + 25 * round);
      log_read_traffic(40 * round, 4);
    join
    wait_cycles(LOG_WINDOW_CYCLES);
  end
  log_drain(popped);

  note($sformatf("%0d held events presented again", log_held));
  log_release_events();
  log_finish(200);
endtask

// ----------------------------------------------------------------------------
// Full FIFO, drops and the drop count
// ----------------------------------------------------------------------------
task automatic test_log_fifo_overflow();
  int          popped;
  logic [31:0] data;

  set_max_cycles(1_000_000);
  log_reset();
  log_force_events();

  // One source every cycle until well past full
  begin
    logic [NUM_EVENT_SRC-1:0] batches[$];
    repeat (LOG_FIFO_DEPTH + 40) batches.push_back(8'h08);
    log_present(batches);
  end
  wait_cycles(8);
  log_expect_count(LOG_FIFO_DEPTH);
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_LOG_OVERFLOW]) begin
    error("IRQ_STATUS.LOG_OVERFLOW not set with the FIFO full");
  end

  // Pops make room for pending slots and new events
  for (int n = 0; n < 5; n++) begin
    log_read_ok(ADDR_LOG_FIFO_HIGH, data);
  end
  fork
    log_event_storm(200, 50);
    log_read_traffic(30, 6);
  join
  wait_cycles(8);

  // Drop count saturates
  log_event_storm(LOG_DROP_MAX / NUM_EVENT_SRC + 200, 100);
  wait_cycles(8);
  log_expect_drop(LOG_DROP_MAX);

  // Clear empties the FIFO and keeps the count; pops of an empty FIFO
  log_clear(3'b100);
  log_expect_count(0);
  log_expect_drop(LOG_DROP_MAX);
  for (int n = 0; n < 3; n++) begin
    log_read_ok(ADDR_LOG_FIFO_LOW, data);
    log_read_ok(ADDR_LOG_FIFO_HIGH, data);
  end
  log_present('{8'h81});
  wait_cycles(4);
  log_drain(popped);
  if (popped != 2) begin
    error($sformatf("%0d entries after the clear, expected 2", popped));
  end

  log_release_events();
  log_finish(40);
endtask

// ----------------------------------------------------------------------------
// Pop of the head meeting the write of an event
// ----------------------------------------------------------------------------
// With 0, 1 or 2 entries in the FIFO, a head read of 0xE04 meets an event
// presented from its setup cycle to two cycles after its request cycle. An
// event presented in the request cycle T is written in the pop cycle T + 1.
task automatic test_log_pop_meets_write();
  logic [31:0] data;
  int          popped;
  int          expected;

  set_max_cycles(600_000);
  log_reset();
  log_force_events();
  for (int level = 0; level <= 2; level++) begin
    for (int delay = 0; delay <= 3; delay++) begin
      logic [NUM_EVENT_SRC-1:0] batches[$];
      if (level > 0) begin
        repeat (level) batches.push_back(8'h01);
        log_present(batches);
        wait_cycles(4);
        batches.delete();
      end
      repeat (delay) batches.push_back(8'h00);
      batches.push_back(8'h01);
      fork
        log_read_ok(ADDR_LOG_FIFO_HIGH, data);
        log_present(batches);
      join
      wait_cycles(4);
      log_drain(popped);
      expected = (level == 0) ? 1 : level;
      if (popped != expected) begin
        error($sformatf("%0d entries and the event %0d cycles after the setup cycle: %0d left, expected %0d",
                        level, delay, popped, expected));
      end
    end
  end
  log_release_events();
  log_finish(40);
endtask

// ----------------------------------------------------------------------------
// Event clear meeting the write of an event
// ----------------------------------------------------------------------------
// An event is presented from the setup cycle of a LOG_CLEAR write to seven
// cycles after it, so that arrivals before, at and after the clear pulse are
// each checked against the model. One entry is popped first, so that the RAM
// read register holds an older event that a wrong head load would show.
task automatic test_log_clear_meets_write();
  logic [31:0] data;
  int          popped;

  set_max_cycles(600_000);
  log_reset();
  log_force_events();
  for (int delay = 0; delay <= 7; delay++) begin
    logic [NUM_EVENT_SRC-1:0] batches[$];
    repeat (3) batches.push_back(8'h01);
    log_present(batches);
    wait_cycles(4);
    log_read_ok(ADDR_LOG_FIFO_HIGH, data);
    wait_cycles(4);

    batches.delete();
    repeat (delay) batches.push_back(8'h00);
    batches.push_back(8'h01);
    fork
      log_clear(3'(1 << LOG_CLEAR_EVENTS));
      log_present(batches);
    join
    wait_cycles(4);
    log_read_ok(ADDR_LOG_FIFO_LOW, data);
    log_read_ok(ADDR_LOG_FIFO_HIGH, data);
    log_drain(popped);
  end
  log_release_events();
  log_finish(32);
endtask

// ----------------------------------------------------------------------------
// Reads with wait states under heavy event traffic
// ----------------------------------------------------------------------------
task automatic test_log_apb_traffic();
  set_max_cycles(3_000_000);
  log_reset();
  log_force_proxy();
  log_start_controller();
  log_force_events();

  fork
    log_event_storm(250 * CYCLES_PER_US, 35);
    log_read_traffic(6000, 12);
    log_move_points(6, 40 * CYCLES_PER_US);
    log_proxy_samples(40_000, 5, 1'b0);
  join

  log_release_events();
  log_release_proxy();
  log_check_sums();
  log_finish(6000);
endtask

// ----------------------------------------------------------------------------
// Reads at every cycle around a tick and its window
// ----------------------------------------------------------------------------
// The counters that move at a tick are read with the request cycle placed
// from two cycles before the tick to past its window, so that every read slot
// and increment edge meets a read. The µs is 100 cycles, and a transfer
// started after the edge that ends tick cycle K has its request in cycle
// K + 2 + n after n idle cycles.
localparam int unsigned LOG_TIMING_CPU = 100;

task automatic test_log_read_timing();
  logic  [31:0] data;
  addr_t        targets[$];

  set_max_cycles(2_000_000);
  log_reset();
  log_start_controller(LOG_TIMING_CPU);
  wait_cycles(4 * LOG_TIMING_CPU);

  for (int offset = -2; offset < int'(LOG_WINDOW_CYCLES) + 6; offset++) begin
    targets = {};
    for (int r = 0; r < NUM_RAILS; r++) begin
      targets.push_back(log_rail_res_addr(r, log_ref.last_rail_point[r]));
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      targets.push_back(log_residency_addr(c, log_ref.last_point[c]));
    end
    targets.push_back(log_energy_addr(LOG_ENERGY_COMPUTE));
    targets.push_back(log_energy_addr(LOG_ENERGY_COMPUTE) + 16'h4);
    targets.push_back(log_energy_addr(LOG_ENERGY_CLUSTER0 + offset % NUM_CLUSTERS));
    foreach (targets[n]) begin
      log_bus_lock.get(1);
      log_wait_tick();
      wait_cycles(int'(LOG_TIMING_CPU) - 2 + offset);
      apb_read_ok(targets[n], data);
      log_bus_lock.put(1);
    end
  end
  log_finish(300);
endtask

// ----------------------------------------------------------------------------
// LOG_CLEAR against ticks, samples and events
// ----------------------------------------------------------------------------
task automatic test_log_clear();
  int          popped;
  logic [31:0] data;
  bit          slverr;

  set_max_cycles(3_000_000);
  log_reset();
  log_force_proxy();
  log_start_controller();
  log_force_events();

  // Each group alone and together, at every phase of the residency window
  fork
    log_event_storm(200 * CYCLES_PER_US, 20);
    begin
      for (int n = 0; n < 48; n++) begin
        log_bus_lock.get(1);
        log_wait_tick();
        wait_cycles(n % (LOG_WINDOW_CYCLES + 4));
        apb_write_ok(ADDR_LOG_CLEAR, 32'((n % 7) + 1));
        log_bus_lock.put(1);
        fork
          log_proxy_samples(30, 50, 1'b0);
          for (int i = 0; i < 6; i++) begin
            log_read(log_random_addr(), data, slverr);
          end
        join
        wait_cycles($urandom_range(1000));
      end
    end
  join

  log_release_events();
  log_release_proxy();
  log_clear(3'b111);
  log_check_sums();
  log_read_energy();
  log_drain(popped);
  log_finish(300);
endtask

// ----------------------------------------------------------------------------
// Reset in the middle of traffic
// ----------------------------------------------------------------------------
task automatic test_log_reset_traffic();
  logic [31:0] data;
  bit          slverr;
  int          hold;

  // Rail samples are held off, because the telemetry and limiter checkers
  // flag the medians and windows that reset clears under live samples
  set_max_cycles(3_000_000);
  rail_valid_block = '1;
  log_reset();
  log_force_events();

  for (int trial = 0; trial < 4; trial++) begin
    if (trial % 2 == 0) begin
      log_start_controller(trial == 0 ? CYCLES_PER_US : 20 + $urandom_range(40));
    end
    fork
      log_event_storm(1_000_000, 25);
      log_read_traffic(1_000_000, 10);
      wait_cycles($urandom_range(20 * CYCLES_PER_US, 2000));
    join_any
    disable fork;
    log_bus_lock = new(1);

    // The bus holds the interrupted transfer through reset and goes idle in
    // the last reset cycle
    hold         = $urandom_range(6, 2);
    apb_busy     = 1'b1;
    rst_n <= 1'b0;
    for (int n = 0; n < hold; n++) begin
      if (n == hold - 1) begin
        apb_busy = 1'b0;
      end
      @(posedge clk);
    end
    foreach (log_force_ev[s]) log_force_ev[s] = '0;

    // Access in the first cycle after reset
    rst_n <= 1'b1;
    apb_read(trial % 2 == 0 ? ADDR_LOG_FIFO_COUNT : log_residency_addr(trial, 0), data, slverr);
    if (slverr || data != 32'h0) begin
      error($sformatf("first log read after reset: 0x%08h, pslverr %0d", data, slverr));
    end

    fork
      log_event_storm(40 * CYCLES_PER_US, 30);
      log_read_traffic(300, 10);
    join
    log_check_sums();
  end

  log_release_events();
  log_finish(500);
endtask

// ----------------------------------------------------------------------------
// Error responses of the windows
// ----------------------------------------------------------------------------
task automatic test_log_window_errors();
  logic [31:0] data;
  bit slverr;
  addr_t addr;
  addr_t valid_words[] = '{
      16'h800,
      16'hBFC,
      16'hC00,
      16'hCFC,
      16'hD00,
      16'hD4C,
      16'hE00,
      16'hE04,
      16'hE08
  };

  log_reset();

  // Unmapped words read as errors with data 0
  for (int unsigned offset = LOG_BASE; offset <= LOG_LAST; offset += 4) begin
    if (!log_word_valid(offset)) begin
      apb_read(addr_t'(offset), data, slverr);
    end
  end

  // Writes everywhere in the windows
  foreach (valid_words[i]) begin
    apb_write(valid_words[i], $urandom, 4'hF, slverr);
    apb_write(valid_words[i] | 16'h2, $urandom, 4'($urandom), slverr);
  end
  repeat (64) begin
    addr = addr_t'($urandom_range(LOG_LAST, LOG_BASE));
    apb_write(addr, $urandom, 4'($urandom), slverr);
  end

  // Byte offsets within a word read the word
  foreach (valid_words[i]) begin
    apb_read(valid_words[i] | addr_t'($urandom_range(3)), data, slverr);
  end
  log_finish(100);
endtask

// ----------------------------------------------------------------------------
// Random mix from a random start state
// ----------------------------------------------------------------------------
task automatic test_log_random();
  int cycles_per_us;

  set_max_cycles(3_000_000);
  log_reset();
  log_forget_energy();
  cycles_per_us = ($urandom_range(1) == 0) ? 20 + $urandom_range(30) : 200 + $urandom_range(200);
  note($sformatf("%0d cycles per µs", cycles_per_us));
  log_force_proxy();
  log_start_controller(cycles_per_us);
  apb_write_ok(ADDR_LOG_CFG, 32'($urandom));
  commit_and_wait();
  log_force_events();

  fork
    log_event_storm(120_000, $urandom_range(60, 5));
    log_read_traffic(3000, 30);
    log_move_points(6, 20_000);
    begin
      repeat (6) begin
        wait_cycles($urandom_range(40_000, 5_000));
        log_clear(3'($urandom_range(7, 1)));
      end
    end
    log_proxy_samples(100_000, 3, 1'b0);
  join

  log_release_events();
  log_release_proxy();
  if (cycles_per_us >= 200) begin
    log_check_sums();
  end
  log_read_energy();
  log_finish(2500);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_log_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "log_residency":        test_log_residency();
    "log_energy":           test_log_energy();
    "log_events_all_units": test_log_events_all_units();
    "log_event_bursts":     test_log_event_bursts();
    "log_fifo_overflow":    test_log_fifo_overflow();
    "log_apb_traffic":      test_log_apb_traffic();
    "log_clear":            test_log_clear();
    "log_read_timing":      test_log_read_timing();
    "log_reset_traffic":    test_log_reset_traffic();
    "log_window_errors":    test_log_window_errors();
    "log_pop_meets_write":  test_log_pop_meets_write();
    "log_clear_meets_write": test_log_clear_meets_write();
    "log_random_1":         test_log_random();
    default:                found = 1'b0;
  endcase
endtask
