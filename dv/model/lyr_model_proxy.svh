// ============================================================================
// lyr_model_proxy.svh : reference model of the proxy unit
// ============================================================================

// ----------------------------------------------------------------------------
// Configuration seen by the proxy
// ----------------------------------------------------------------------------
class proxy_config;
  int vmap_slope;
  int vmap_offset;
  int cal_us;
  int cal_step;
  int scale_min;
  int scale_max;
  int base_power;
  int leak_v_base;
  int leak_v_shift;
  int leak_t_base;
  int leak_t_shift;
  int dyn_shift;
  int cal_dead;

  // Register reset values
  function new();
    vmap_slope   = 'h100;
    vmap_offset  = 0;
    cal_us       = 'h64;
    cal_step     = 1;
    scale_min    = 0;
    scale_max    = 'hFFFF;
    base_power   = 0;
    leak_v_base  = 0;
    leak_v_shift = 9;
    leak_t_base  = 0;
    leak_t_shift = 7;
    dyn_shift    = 'h10;
    cal_dead     = 0;
  endfunction

  function proxy_config copy();
    proxy_config other;
    other              = new();
    other.vmap_slope   = vmap_slope;
    other.vmap_offset  = vmap_offset;
    other.cal_us       = cal_us;
    other.cal_step     = cal_step;
    other.scale_min    = scale_min;
    other.scale_max    = scale_max;
    other.base_power   = base_power;
    other.leak_v_base  = leak_v_base;
    other.leak_v_shift = leak_v_shift;
    other.leak_t_base  = leak_t_base;
    other.leak_t_shift = leak_t_shift;
    other.dyn_shift    = dyn_shift;
    other.cal_dead     = cal_dead;
    return other;
  endfunction

  // Register images, in the layout of the register map
  function bit [31:0] vmap_word();
    return {4'h0, vmap_offset[11:0], vmap_slope[15:0]};
  endfunction

  function bit [31:0] cal_word();
    return {8'h0, cal_step[7:0], cal_us[15:0]};
  endfunction

  function bit [31:0] range_word();
    return {scale_max[15:0], scale_min[15:0]};
  endfunction

  function bit [31:0] base_word();
    return {14'h0, base_power[17:0]};
  endfunction

  function bit [31:0] leak_word();
    return {leak_t_shift[3:0], 2'b00, leak_t_base[9:0], leak_v_shift[3:0], leak_v_base[11:0]};
  endfunction

  function bit [31:0] dyn_word();
    return {cal_dead[15:0], 11'h0, dyn_shift[4:0]};
  endfunction
endclass

// ----------------------------------------------------------------------------
// Inputs of one cycle, as the proxy sees them
// ----------------------------------------------------------------------------
typedef struct {
  bit              us_tick;
  bit              epoch_tick;
  bit [7:0]        act_valid;
  bit [7:0][15:0][15:0] act_count;
  bit              stale;
  int              v_med;
  int              vcode_ack;
  int              vcode_out;
  int              zone_temp   [8];
  bit              pwr_valid;
  int              rail_pwr;
  bit              est_req;
  int              est_vcode   [2];
} proxy_inputs_t;

// Outputs of one cycle, on the links and in the counters
typedef struct {
  bit [7:0]        cluster_valid;
  int              cluster_pwr [8];
  bit              rail_valid;
  int              rail_est;
  int              scale;
  bit              cal_frozen;
  bit              at_min;
  bit              at_max;
  int              overrun_count;
  bit              irq_overrun;
  bit              event_valid;
  int              event_code;
  int              event_index;
  int              event_data;
  bit              est_valid;
  int              est_rail    [2];
} proxy_outputs_t;

// ----------------------------------------------------------------------------
// Proxy state, stepped once per clock cycle
// ----------------------------------------------------------------------------
class proxy_model;
  localparam int ROUND_LAST  = 209;
  localparam int TAKE_FIRST  = 5;
  localparam int LEAK_FIRST  = 132;
  localparam int OUT_FIRST   = 148;
  localparam int RAIL_OUT    = 206;
  localparam int STEP_FORM   = 208;
  localparam int EST_FIRST   = 210;
  localparam int EST_PASS    = 80;
  localparam int EST_LAST    = 369;
  localparam int PWR_MAX     = (1 << 18) - 1;
  localparam int COUNT_MAX   = 'hFFFF;
  localparam int EV_OVERRUN  = 'h20;
  localparam int EV_BOUND    = 'h21;

  proxy_config    cfg;
  proxy_config    staged;
  bit             commit_waiting;
  int             weight       [16];
  int             leak         [64];

  // Table writes wait for the cycle they take effect in
  int             write_kind   [$];
  int             write_index  [$];
  int             write_value  [$];
  longint         write_cycle  [$];

  // Capture
  int             bank         [8] [16];
  bit             pending      [8];

  // Round
  bit             running;
  int             r;
  bit             snap_stale;
  int             snap_vm;
  int             snap_va;
  int             snap_vo;
  int             snap_temp    [8];
  longint         vmap_product;
  int             v;
  int             v_point;
  int             v_frac;
  int             t_point      [8];
  int             t_frac       [8];
  bit             taken        [8];
  int             batch        [8] [16];
  longint         weighted     [8];
  int             dyn          [8];
  int             leakage      [8];
  int             estimate     [8];
  int             round_scale;
  int             base;
  longint         rail_sum;
  int             measured;
  int             step_sign;
  int             step_scale;

  // Rail estimates for the climber
  bit             est_pending;
  int             est_code     [2];
  bit             est_forming;
  int             est_pass_code [2];
  longint         est_product;
  int             est_v;
  int             est_v_point;
  int             est_v_frac;
  int             est_t_point  [8];
  int             est_t_frac   [8];
  longint         est_sum;
  int             est_base;
  int             est_value    [2];
  int             est_out_wait;
  int             est_answers;

  // Calibration
  int             scale;
  bit             at_min;
  bit             at_max;
  bit             cal_frozen;
  int             cal_count;
  bit             last_due;
  bit             due_formed;
  bit             flags_due;
  bit             bound_wait;
  int             bound_wait_flags;
  int             last_rail_pwr;

  // Registered outputs, as seen in the present cycle
  proxy_outputs_t out;
  int             deferred_mask;

  // Statistics for the tests
  int             rounds;
  int             steps_up;
  int             steps_down;
  int             overruns;
  int             bound_events;
  int             batches_taken;
  int             stale_rounds;
  int             rounds_skipped;
  int             rail_history [$];
  int             measured_history [$];

  function new();
    reset();
  endfunction

  function void reset();
    cfg            = new();
    staged         = null;
    commit_waiting = 0;
    for (int k = 0; k < 16; k++) weight[k] = 0;
    for (int e = 0; e < 64; e++) leak[e] = 0;
    write_kind.delete();
    write_index.delete();
    write_value.delete();
    write_cycle.delete();
    for (int c = 0; c < 8; c++) begin
      for (int k = 0; k < 16; k++) begin
        bank[c][k]  = 0;
        batch[c][k] = 0;
      end
      pending[c]   = 0;
      taken[c]     = 0;
      weighted[c]  = 0;
      dyn[c]       = 0;
      leakage[c]   = 0;
      estimate[c]  = 0;
      snap_temp[c] = 0;
      t_point[c]   = 0;
      t_frac[c]    = 0;
    end
    running       = 0;
    r             = 0;
    est_pending   = 0;
    est_forming   = 0;
    est_out_wait  = 0;
    est_answers   = 0;
    for (int p = 0; p < 2; p++) begin
      est_code[p]      = 0;
      est_pass_code[p] = 0;
      est_value[p]     = 0;
    end
    scale         = 'h4000;
    at_min        = 0;
    at_max        = 0;
    cal_frozen    = 1;
    cal_count     = 0;
    last_due      = 0;
    due_formed    = 0;
    flags_due     = 0;
    bound_wait    = 0;
    bound_wait_flags = 0;
    last_rail_pwr = 0;
    deferred_mask = 0;
    out           = '{default: 0};
    out.scale      = scale;
    out.cal_frozen = 1;
    for (int c = 0; c < 8; c++) out.cluster_pwr[c] = 0;
    out.est_rail[0] = 0;
    out.est_rail[1] = 0;
    rounds         = 0;
    steps_up       = 0;
    steps_down     = 0;
    overruns       = 0;
    bound_events   = 0;
    batches_taken  = 0;
    stale_rounds   = 0;
    rounds_skipped = 0;
  endfunction

  // A commit written by the test; it lands on the next epoch tick
  function void stage(proxy_config next);
    staged         = next.copy();
    commit_waiting = 1;
  endfunction

  // Table writes: kind 0 for ACT_WEIGHT, 1 for LEAK, valid from a cycle on
  function void table_write(int kind, int index, int value, longint from_cycle);
    write_kind.push_back(kind);
    write_index.push_back(index);
    write_value.push_back(value);
    write_cycle.push_back(from_cycle);
  endfunction

  // --------------------------------------------------------------------------
  // Arithmetic
  // --------------------------------------------------------------------------
  static function int lerp(int a, int b, int f);
    if (b >= a) return a + (((b - a) * f) >> 8);
    return a - (((a - b) * f) >> 8);
  endfunction

  // Point index and 8-bit fraction of a value against a grid
  static function void place(int x, int grid_base, int shift, output int point, output int frac);
    int d;
    int q;
    if (x < grid_base) begin
      point = 0;
      frac  = 0;
      return;
    end
    d = x - grid_base;
    q = d >> shift;
    if (q >= 7) begin
      point = 7;
      frac  = 0;
    end else begin
      point = q;
      frac  = ((d << 8) >> shift) % 256;
    end
  endfunction

  function int leak_at(int vp, int vf, int tp, int tf);
    int i1;
    int j1;
    int la;
    int lb;
    i1 = (vp < 7) ? vp + 1 : 7;
    j1 = (tp < 7) ? tp + 1 : 7;
    la = lerp(leak[8 * vp + tp], leak[8 * vp + j1], tf);
    lb = lerp(leak[8 * i1 + tp], leak[8 * i1 + j1], tf);
    return lerp(la, lb, vf);
  endfunction

  function int leak_of(int c);
    int i1;
    int j1;
    int la;
    int lb;
    i1 = (v_point < 7) ? v_point + 1 : 7;
    j1 = (t_point[c] < 7) ? t_point[c] + 1 : 7;
    la = lerp(leak[8 * v_point + t_point[c]], leak[8 * v_point + j1], t_frac[c]);
    lb = lerp(leak[8 * i1 + t_point[c]], leak[8 * i1 + j1], t_frac[c]);
    return lerp(la, lb, v_frac);
  endfunction

  function int estimate_of(int c);
    longint q;
    longint p;
    longint product;
    q       = ((longint'(v) << 4) * (longint'(v) << 4)) >> 16;
    p       = (longint'(dyn[c]) * q) >> 16;
    product = ((p + longint'(leakage[c])) * longint'(round_scale)) >> 14;
    return (product > PWR_MAX) ? PWR_MAX : int'(product);
  endfunction

  static function int clamp_scale(longint value, int low, int high);
    if (value < longint'(low)) value = low;
    if (value > longint'(high)) value = high;
    return int'(value);
  endfunction

  // Flags formed in the cycle after a scale write, with the bound event
  function bit form_flags(output int newly);
    bit min_now;
    bit max_now;
    min_now = (scale == cfg.scale_min);
    max_now = (scale == cfg.scale_max);
    newly   = {max_now && !at_max, min_now && !at_min};
    at_min  = min_now;
    at_max  = max_now;
    return newly != 0;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle: in holds the inputs of cycle n, and out moves on to what the
  // links show in cycle n + 1
  // --------------------------------------------------------------------------
  function void clock(longint n, proxy_inputs_t in);
    bit             bound;
    int             bound_flags;
    int             mask;
    int             overran;
    proxy_outputs_t next;

    next               = out;
    next.cluster_valid = 0;
    next.rail_valid    = 0;
    next.est_valid     = 0;
    next.irq_overrun   = 0;
    next.event_valid   = 0;
    bound              = 0;
    bound_flags        = 0;

    // Table writes that have taken effect by this cycle
    while (write_cycle.size() > 0 && write_cycle[0] <= n) begin
      if (write_kind[0] == 0) weight[write_index[0]] = write_value[0];
      else leak[write_index[0]] = write_value[0];
      void'(write_kind.pop_front());
      void'(write_index.pop_front());
      void'(write_value.pop_front());
      void'(write_cycle.pop_front());
    end

    // Flags of the scale written in the last cycle. The design presents the
    // bound event one cycle after the new flags show, so it waits a cycle.
    bound       = bound_wait;
    bound_flags = bound_wait_flags;
    bound_wait  = 0;
    if (flags_due) begin
      bound_wait = form_flags(bound_wait_flags);
      flags_due  = 0;
    end

    // Estimates shown three cycles after the passes end
    if (est_out_wait > 0) begin
      est_out_wait--;
      if (est_out_wait == 0) begin
        next.est_valid   = 1;
        next.est_rail[0] = est_value[0];
        next.est_rail[1] = est_value[1];
        est_answers++;
      end
    end

    // Round start and the snapshot
    if (in.us_tick) begin
      if (running) begin
        rounds_skipped++;
      end else begin
        running    = 1;
        r          = 0;
        snap_stale = in.stale;
        snap_vm    = in.v_med;
        snap_va    = in.vcode_ack;
        snap_vo    = in.vcode_out;
        for (int c = 0; c < 8; c++) begin
          snap_temp[c] = in.zone_temp[c];
          taken[c]     = 0;
        end
      end
    end

    if (running) begin
      if (r == 0) begin
        next.cal_frozen = snap_stale;
      end

      // Scale clamp and the voltage
      if (r == 1) begin
        scale       = clamp_scale(scale, cfg.scale_min, cfg.scale_max);
        round_scale = scale;
        flags_due   = 1;
        vmap_product = longint'((snap_va > snap_vo) ? snap_va : snap_vo) * longint'(cfg.vmap_slope);
      end
      if (r == 4) begin
        if (snap_stale) begin
          longint mapped;
          mapped = longint'(cfg.vmap_offset) + (vmap_product >> 8);
          v      = (mapped > 4095) ? 4095 : int'(mapped);
        end else begin
          v = snap_vm;
        end
      end
      if (r == 5) begin
        place(v, cfg.leak_v_base, cfg.leak_v_shift, v_point, v_frac);
      end

      // Dynamic terms
      for (int c = 0; c < 8; c++) begin
        if (r == TAKE_FIRST + 16 * c && pending[c]) begin
          taken[c]    = 1;
          pending[c]  = 0;
          weighted[c] = 0;
          for (int k = 0; k < 16; k++) batch[c][k] = bank[c][k];
          batches_taken++;
        end
        if (taken[c] && r > TAKE_FIRST + 16 * c && r <= TAKE_FIRST + 16 * c + 16) begin
          int k;
          k = r - TAKE_FIRST - 16 * c - 1;
          weighted[c] += longint'(weight[k]) * longint'(batch[c][k]);
        end
        if (taken[c] && r == 25 + 16 * c) begin
          longint shifted;
          shifted = weighted[c] >> cfg.dyn_shift;
          dyn[c]  = (shifted > 65535) ? 65535 : int'(shifted);
        end
      end

      // Leakage and the cluster estimates
      for (int c = 0; c < 8; c++) begin
        if (r == LEAK_FIRST + 8 * c) begin
          place(snap_temp[c], cfg.leak_t_base, cfg.leak_t_shift, t_point[c], t_frac[c]);
        end
        if (r == LEAK_FIRST + 1 + 8 * c) begin
          leakage[c] = leak_of(c);
        end
        if (r == OUT_FIRST - 1 + 8 * c) begin
          estimate[c]            = estimate_of(c);
          next.cluster_valid[c]  = 1;
          next.cluster_pwr[c]    = estimate[c];
        end
      end
      if (r == OUT_FIRST) begin
        base = cfg.base_power;
      end

      // Rail estimate and calibration
      if (r == RAIL_OUT - 1) begin
        rail_sum = longint'(base);
        for (int c = 0; c < 8; c++) rail_sum += longint'(estimate[c]);
        next.rail_est   = (rail_sum > PWR_MAX) ? PWR_MAX : int'(rail_sum);
        next.rail_valid = 1;
      end
      if (r == RAIL_OUT) begin
        measured = in.rail_pwr;
        if (measured > out.rail_est + cfg.cal_dead) step_sign = 1;
        else if (measured + cfg.cal_dead < out.rail_est) step_sign = -1;
        else step_sign = 0;
        if (!snap_stale) begin
          rail_history.push_back(out.rail_est);
          measured_history.push_back(measured);
        end
      end
      if (r == STEP_FORM) begin
        int limit;
        step_scale = scale + step_sign * cfg.cal_step;
        limit      = (cfg.cal_us == 0) ? 1 : cfg.cal_us;
        due_formed = !snap_stale && cal_count + 1 >= limit;
      end
      if (r == ROUND_LAST) begin
        if (snap_stale) begin
          cal_count = 0;
          stale_rounds++;
        end else if (due_formed) begin
          cal_count = 0;
        end else begin
          cal_count++;
        end
        last_due = due_formed;
        if (due_formed && step_sign != 0) begin
          scale = clamp_scale(step_scale, cfg.scale_min, cfg.scale_max);
          if (step_sign > 0) steps_up++;
          else steps_down++;
        end
        flags_due = 1;
        rounds++;
        if (est_pending) begin
          est_forming   = 1;
          est_pending   = 0;
          est_pass_code = est_code;
        end else begin
          running = 0;
        end
      end

      // Two estimate passes after the round
      if (est_forming && r >= EST_FIRST) begin
        int p;
        int u;
        p = (r - EST_FIRST) / EST_PASS;
        u = r - EST_FIRST - EST_PASS * p;
        if (p < 2) begin
          if (u == 0) begin
            est_product = longint'(est_pass_code[p]) * longint'(cfg.vmap_slope);
            est_sum     = 0;
          end
          if (u == 3) begin
            longint mapped;
            mapped = longint'(cfg.vmap_offset) + (est_product >> 8);
            est_v  = (mapped > 4095) ? 4095 : int'(mapped);
          end
          if (u == 4) begin
            place(est_v, cfg.leak_v_base, cfg.leak_v_shift, est_v_point, est_v_frac);
          end
          for (int c = 0; c < 8; c++) begin
            if (u == 8 + 8 * c) begin
              place(snap_temp[c], cfg.leak_t_base, cfg.leak_t_shift, est_t_point[c],
                    est_t_frac[c]);
            end
            if (u == 9 + 8 * c) begin
              longint q;
              longint dynamic;
              longint product;
              int     leakage_now;
              leakage_now = leak_at(est_v_point, est_v_frac, est_t_point[c], est_t_frac[c]);
              q       = ((longint'(est_v) << 4) * (longint'(est_v) << 4)) >> 16;
              dynamic = (longint'(dyn[c]) * q) >> 16;
              product = ((dynamic + longint'(leakage_now)) * longint'(scale)) >> 14;
              est_sum += (product > PWR_MAX) ? PWR_MAX : product;
            end
          end
          if (u == 24) begin
            est_base = cfg.base_power;
          end
          if (u == EST_PASS - 1) begin
            est_sum += longint'(est_base);
            est_value[p] = (est_sum > PWR_MAX) ? PWR_MAX : int'(est_sum);
          end
        end
        if (r == EST_LAST) begin
          est_forming  = 0;
          running      = 0;
          est_out_wait = 2;
        end
      end
      r++;
    end
    next.scale  = scale;
    next.at_min = at_min;
    next.at_max = at_max;

    // Measured power of the latest telemetry valid
    if (in.pwr_valid) last_rail_pwr = in.rail_pwr;

    // Capture, after the take of this cycle
    mask = 0;
    for (int c = 0; c < 8; c++) begin
      if (in.act_valid[c]) begin
        bit take_cycle;
        take_cycle = running && r - 1 == TAKE_FIRST + 16 * c;
        if (pending[c] && !take_cycle) mask |= 1 << c;
        for (int k = 0; k < 16; k++) bank[c][k] = in.act_count[c][k];
        pending[c] = 1;
      end
    end
    overran = $countones(mask);
    if (overran > 0) begin
      overruns += overran;
      next.overrun_count = (out.overrun_count + overran > COUNT_MAX) ? COUNT_MAX
                                                                      : out.overrun_count + overran;
      next.irq_overrun   = 1;
    end

    // One event a cycle, the bound event first
    if (bound) begin
      bound_events++;
      next.event_valid = 1;
      next.event_code  = EV_BOUND;
      next.event_index = bound_flags;
      next.event_data  = scale;
      deferred_mask    = mask;
    end else if ((mask | deferred_mask) != 0) begin
      int merged;
      merged           = mask | deferred_mask;
      next.event_valid = 1;
      next.event_code  = EV_OVERRUN;
      next.event_index = 0;
      while (((merged >> next.event_index) & 1) == 0) next.event_index++;
      next.event_data  = merged;
      deferred_mask    = 0;
    end

    // Requests are pending from the next cycle
    if (in.est_req) begin
      est_pending = 1;
      est_code[0] = in.est_vcode[0];
      est_code[1] = in.est_vcode[1];
    end

    // Commit at the epoch tick, seen from the next cycle; the count runs on
    if (in.epoch_tick && commit_waiting) begin
      cfg            = staged;
      commit_waiting = 0;
    end

    out = next;
  endfunction

  // Takes the design's scale after a reported mismatch, so that one
  // difference is not repeated every round
  function void follow_scale(int seen_scale, bit seen_min, bit seen_max);
    scale     = seen_scale;
    at_min    = seen_min;
    at_max    = seen_max;
    out.scale  = seen_scale;
    out.at_min = seen_min;
    out.at_max = seen_max;
  endfunction

  function void follow_count(int seen);
    out.overrun_count = seen;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Limiter model that takes the proxy's rail estimate while compute is stale
// ----------------------------------------------------------------------------
class proxy_power_model extends power_model;
  int latest_estimate;
  bit estimate_seen;

  function new();
    super.new();
    latest_estimate = 0;
    estimate_seen   = 0;
  endfunction

  function void reset();
    super.reset();
    latest_estimate = 0;
    estimate_seen   = 0;
  endfunction

  function void take_estimate(int estimate);
    latest_estimate = estimate;
    estimate_seen   = 1;
  endfunction

  // Rail powers of the tick snapshot, with the compute power replaced by the
  // proxy for the total while the compute rail is stale
  function void power_valid_proxy();
    int measured;
    for (int r = 0; r < 2; r++) begin
      rail_pwr[r] = power_of(snap_v[r], snap_i[r], cfg.gain[r]);
    end
    power_due = 1'b0;
    measured  = rail_pwr[0];
    if (stale[0] && estimate_seen) rail_pwr[0] = latest_estimate;
    limiter_step();
    rail_pwr[0] = measured;
  endfunction
endclass
