// ============================================================================
// lyr_model_log.svh : residency, energy and event log model
// ============================================================================

// ----------------------------------------------------------------------------
// Inputs of one cycle, as the log saw them
// ----------------------------------------------------------------------------
class log_inputs;
  bit                 us_tick;
  logic        [31:0] timestamp;
  int                 fcode_ack     [8];
  int                 vcode_ack     [2];
  int                 vf_fcode      [2] [32];
  int                 vf_vcode      [2] [32];
  int                 ll_guard      [2];
  logic        [15:0] event_mask;
  bit                 pwr_valid;
  int                 rail_pwr      [2];
  bit                 cluster_valid [8];
  int                 cluster_pwr   [8];
  bit                 event_valid   [8];
  logic        [27:0] event_fields  [8];
  logic        [ 2:0] clear;

  // First access cycle of an APB transfer to the log windows
  bit                 request;
  bit                 request_write;
  int unsigned        request_addr;

  function void idle();
    us_tick   = 1'b0;
    pwr_valid = 1'b0;
    clear     = '0;
    request   = 1'b0;
    foreach (event_valid[s]) event_valid[s] = 1'b0;
    foreach (cluster_valid[c]) cluster_valid[c] = 1'b0;
  endfunction
endclass

// Answer the model expects for one transfer
typedef struct {
  bit          valid;
  longint      cycle;
  logic [31:0] data;
  bit          slverr;
  int unsigned addr;
} log_answer_t;

// ----------------------------------------------------------------------------
// Log state, stepped once per clock cycle
// ----------------------------------------------------------------------------
class log_model;
  localparam int CLUSTERS = 8;
  localparam int RAILS = 2;
  localparam int POINTS = 32;
  localparam int SOURCES = 8;
  localparam int ACCUMULATORS = 10;
  localparam int FIFO_DEPTH = 128;
  localparam int QUEUE_DEPTH = 4;
  localparam bit [7:0] READY_SOURCES = 8'b1110_0001;
  localparam int WINDOW_CYCLES = 20;
  localparam longint unsigned ENERGY_MASK = (64'h1 << 48) - 1;
  localparam int DROP_MAX = 'hFFFF;

  longint                 now;

  // Residency and its read-modify-write window
  logic            [31:0] residency      [    CLUSTERS] [POINTS];
  longint                 last_tick;
  bit                     write_due      [    CLUSTERS];
  longint                 write_cycle    [    CLUSTERS];
  int                     write_entry    [    CLUSTERS];

  // Rail residency
  logic            [31:0] rail_residency [       RAILS] [POINTS];
  bit                     rail_due       [       RAILS];
  longint                 rail_cycle     [       RAILS];
  int                     rail_entry     [       RAILS];

  // Energy
  longint unsigned        energy         [ACCUMULATORS];
  logic            [15:0] snapshot       [ACCUMULATORS];

  // Event collector and FIFO
  logic            [63:0] fifo           [           $];
  logic            [63:0] queue          [     SOURCES] [$];
  int                     last_source;
  bit                     ready          [     SOURCES];
  bit                     taken          [     SOURCES];
  int                     drop_count;
  bit                     overflow_irq;
  int                     drops_total;
  int                     events_written;

  // Transfers; a pop acts in the answer cycle of its read
  bit                     pop_due;
  bit                     residency_wait;
  int unsigned            residency_addr;
  log_answer_t            answer;

  // Clusters' points at the last tick, for tests that steer them
  int                     last_point     [    CLUSTERS];
  int                     last_rail_point[       RAILS];

  function new();
    reset();
  endfunction

  function void reset();
    now       = 0;
    last_tick = -1000;
    for (int c = 0; c < CLUSTERS; c++) begin
      for (int i = 0; i < POINTS; i++) residency[c][i] = '0;
      write_due[c]  = 1'b0;
      last_point[c] = -1;
    end
    for (int r = 0; r < RAILS; r++) begin
      for (int i = 0; i < POINTS; i++) rail_residency[r][i] = '0;
      rail_due[r]        = 1'b0;
      last_rail_point[r] = -1;
    end
    foreach (energy[k]) begin
      energy[k]   = 0;
      snapshot[k] = '0;
    end
    fifo.delete();
    foreach (queue[s]) begin
      queue[s].delete();
      ready[s] = 1'b0;
      taken[s] = 1'b0;
    end
    last_source    = SOURCES - 1;
    drop_count     = 0;
    overflow_irq   = 1'b0;
    drops_total    = 0;
    events_written = 0;
    pop_due        = 1'b0;
    residency_wait = 1'b0;
    answer.valid   = 1'b0;
  endfunction

  // ==========================================================================
  // Lookups
  // ==========================================================================
  static function int cluster_point(input log_inputs in, input int c);
    for (int i = 0; i < POINTS; i++) begin
      if (in.vf_fcode[0][i] >= in.fcode_ack[c]) return i;
    end
    return POINTS - 1;
  endfunction

  static function int rail_point(input log_inputs in, input int r);
    for (int i = 0; i < POINTS; i++) begin
      if (in.vf_vcode[r][i] + in.ll_guard[r] >= in.vcode_ack[r]) return i;
    end
    return POINTS - 1;
  endfunction

  // Slot of the write of cluster c in its window
  static function int write_slot(input int c);
    return 5 * (c / 2) + 2 + (c % 2);
  endfunction

  // A residency read waits while the window uses the RAM
  function bit ram_busy(input longint cycle);
    longint slot;
    slot = cycle - last_tick - 1;
    if (slot < 0 || slot >= WINDOW_CYCLES) return 1'b0;
    return (slot % 5) != 4;
  endfunction

  function int fifo_count();
    return fifo.size();
  endfunction

  // Sources 1 to 4 have no ready, so their events are always taken
  static function bit has_ready(input int source);
    return READY_SOURCES[source];
  endfunction

  function logic [63:0] head();
    return (fifo.size() == 0) ? 64'h0 : fifo[0];
  endfunction

  function logic [47:0] energy_value(input int k);
    return energy[k][47:0];
  endfunction

  // ==========================================================================
  // Transfers
  // ==========================================================================
  function void expect_answer(input int unsigned addr, input logic [31:0] data, input bit slverr,
                              input int waits);
    answer.valid  = 1'b1;
    answer.cycle  = now + waits;
    answer.data   = data;
    answer.slverr = slverr;
    answer.addr   = addr;
  endfunction

  // Request cycle of a transfer; a residency read is answered from the
  // first free RAM slot
  function void request(input log_inputs in, output bit pop);
    int unsigned offset;
    int          k;
    pop    = 1'b0;
    offset = in.request_addr & 32'hFFFC;
    if (in.request_write || !log_word_valid(offset)) begin
      expect_answer(offset, 32'h0, 1'b1, 0);
      return;
    end
    if (offset < ADDR_LOG_RAIL_RES) begin
      residency_wait = 1'b1;
      residency_addr = offset;
      return;
    end
    if (offset < ADDR_LOG_ENERGY) begin
      k = (offset - ADDR_LOG_RAIL_RES) / 4;
      expect_answer(offset, rail_residency[k/POINTS][k%POINTS], 1'b0, 1);
      return;
    end
    if (offset < ADDR_LOG_FIFO_LOW) begin
      k = (offset - ADDR_LOG_ENERGY) / 8;
      if (offset[2] == 1'b0) begin
        snapshot[k] = energy[k][47:32];
        expect_answer(offset, energy[k][31:0], 1'b0, 1);
      end else begin
        expect_answer(offset, {16'h0, snapshot[k]}, 1'b0, 1);
      end
      return;
    end
    case (offset)
      ADDR_LOG_FIFO_LOW: expect_answer(offset, head() [31:0], 1'b0, 1);
      ADDR_LOG_FIFO_HIGH: begin
        expect_answer(offset, head() [63:32], 1'b0, 1);
        pop = (fifo.size() != 0);
      end
      default:           expect_answer(offset, 32'(fifo.size()), 1'b0, 1);
    endcase
  endfunction

  function void serve_residency();
    int index;
    if (!residency_wait || ram_busy(now)) return;
    index = (residency_addr - ADDR_LOG_RESIDENCY) / 4;
    expect_answer(residency_addr, residency[index/POINTS][index%POINTS], 1'b0, 2);
    residency_wait = 1'b0;
  endfunction

  // ==========================================================================
  // One cycle
  // ==========================================================================
  function void step(input log_inputs in);
    bit pop;
    bit refill;
    bit clear_events;
    int written;
    int count;
    int drops;
    logic [63:0] entry;

    // Transfers see the state at the start of the cycle
    pop     = pop_due;
    pop_due = 1'b0;
    if (in.request) begin
      request(in, pop_due);
    end
    serve_residency();

    // Tick
    if (in.us_tick) begin
      last_tick = now;
      for (int c = 0; c < CLUSTERS; c++) begin
        write_entry[c] = cluster_point(in, c);
        write_cycle[c] = now + 1 + write_slot(c);
        write_due[c]   = 1'b1;
        last_point[c]  = write_entry[c];
      end
      for (int r = 0; r < RAILS; r++) begin
        rail_entry[r]      = rail_point(in, r);
        rail_cycle[r]      = now + 1;
        rail_due[r]        = 1'b1;
        last_rail_point[r] = rail_entry[r];
      end
    end

    // Counter writes at the end of the cycle
    for (int c = 0; c < CLUSTERS; c++) begin
      if (write_due[c] && write_cycle[c] == now) begin
        residency[c][write_entry[c]] += 1;
        write_due[c] = 1'b0;
      end
    end
    for (int r = 0; r < RAILS; r++) begin
      if (rail_due[r] && rail_cycle[r] == now) begin
        rail_residency[r][rail_entry[r]] += 1;
        rail_due[r] = 1'b0;
      end
    end

    // Energy
    if (in.pwr_valid) begin
      for (int r = 0; r < RAILS; r++) begin
        energy[r] = (energy[r] + longint'(in.rail_pwr[r])) & ENERGY_MASK;
      end
    end
    for (int c = 0; c < CLUSTERS; c++) begin
      if (in.cluster_valid[c]) begin
        energy[2+c] = (energy[2+c] + longint'(in.cluster_pwr[c])) & ENERGY_MASK;
      end
    end

    // Collector: the write of this cycle, then the new events. Queues are
    // served in turn from the one after the last written.
    clear_events = in.clear[LOG_CLEAR_EVENTS];
    count        = fifo.size();
    refill       = pop && count > 1;
    written      = -1;
    if (count < FIFO_DEPTH && !clear_events && !refill) begin
      for (int n = 1; n <= SOURCES; n++) begin
        if (queue[(last_source + n) % SOURCES].size() != 0) begin
          written = (last_source + n) % SOURCES;
          break;
        end
      end
    end
    if (written >= 0) begin
      entry       = queue[written].pop_front();
      last_source = written;
    end

    drops = 0;
    for (int s = 0; s < SOURCES; s++) begin
      taken[s] = in.event_valid[s] && (!has_ready(s) || ready[s]);
      if (!taken[s] || !in.event_mask[s] || clear_events) continue;
      if (queue[s].size() == QUEUE_DEPTH) begin
        drops++;
        continue;
      end
      queue[s].push_back({in.timestamp, 4'(s), in.event_fields[s]});
    end

    // Ready of the next cycle
    for (int s = 0; s < SOURCES; s++) begin
      ready[s] = has_ready(s) && (clear_events || queue[s].size() < QUEUE_DEPTH ||
                                  count == FIFO_DEPTH);
    end

    if (pop) begin
      void'(fifo.pop_front());
    end
    if (written >= 0) begin
      fifo.push_back(entry);
      events_written++;
    end

    drops_total += drops;
    drop_count   = (drop_count + drops > DROP_MAX) ? DROP_MAX : drop_count + drops;
    overflow_irq = (drops != 0);

    // Clear
    if (in.clear[LOG_CLEAR_RESIDENCY]) begin
      for (int c = 0; c < CLUSTERS; c++) begin
        for (int i = 0; i < POINTS; i++) residency[c][i] = '0;
        write_due[c] = 1'b0;
      end
      for (int r = 0; r < RAILS; r++) begin
        for (int i = 0; i < POINTS; i++) rail_residency[r][i] = '0;
        rail_due[r] = 1'b0;
      end
    end
    if (in.clear[LOG_CLEAR_ENERGY]) begin
      foreach (energy[k]) begin
        energy[k]   = 0;
        snapshot[k] = '0;
      end
    end
    if (clear_events) begin
      fifo.delete();
      foreach (queue[s]) queue[s].delete();
      last_source = SOURCES - 1;
    end

    now++;
  endfunction

  // Pending answer due in the cycle just stepped, if any
  function bit take_answer(input longint cycle, output log_answer_t due);
    if (!answer.valid || answer.cycle != cycle) return 1'b0;
    due          = answer;
    answer.valid = 1'b0;
    return 1'b1;
  endfunction

endclass
