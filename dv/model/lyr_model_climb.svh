// ============================================================================
// lyr_model_climb.svh : reference model of the climb unit
// ============================================================================

// ----------------------------------------------------------------------------
// Climber settings, one copy per active configuration
// ----------------------------------------------------------------------------
class climb_config;
  int mode;
  int delta;
  int step_min;
  int step_max;
  int filt_k;
  int rail_shift;
  int kappa;
  int seed;
  int settle_us;
  int t_shift;
  int p_shift;
  int phase_thr;
  int dead_band;
  int lambda_shift;
  int fmax        [8];
  int f_lo;
  int top;

  // Compute table and the window limits that the budget reads
  int vcode       [32];
  int fcode       [32];
  int ll_guard;
  int top_entry;
  int limit       [3];
  int guard       [3];

  // Register reset values
  function new();
    mode         = 0;
    delta        = 4;
    step_min     = 1;
    step_max     = 8;
    filt_k       = 2;
    rail_shift   = 0;
    kappa        = 'h08;
    seed         = 'hACE1;
    settle_us    = 7;
    t_shift      = 5;
    p_shift      = 0;
    phase_thr    = 'h10;
    dead_band    = 'hA0;
    lambda_shift = 4;
    for (int c = 0; c < 8; c++) begin
      fmax[c] = 255;
    end
    for (int i = 0; i < 32; i++) begin
      vcode[i] = 0;
      fcode[i] = 0;
    end
    for (int w = 0; w < 3; w++) begin
      limit[w] = (1 << 18) - 1;
      guard[w] = 0;
    end
    ll_guard  = 0;
    top_entry = 0;
    f_lo      = 1;
    top       = 1;
  endfunction

  function climb_config copy();
    climb_config other;
    other = new();
    other.mode         = mode;
    other.delta        = delta;
    other.step_min     = step_min;
    other.step_max     = step_max;
    other.filt_k       = filt_k;
    other.rail_shift   = rail_shift;
    other.kappa        = kappa;
    other.seed         = seed;
    other.settle_us    = settle_us;
    other.t_shift      = t_shift;
    other.p_shift      = p_shift;
    other.phase_thr    = phase_thr;
    other.dead_band    = dead_band;
    other.lambda_shift = lambda_shift;
    other.fmax         = fmax;
    other.f_lo         = f_lo;
    other.top          = top;
    other.vcode        = vcode;
    other.fcode        = fcode;
    other.ll_guard     = ll_guard;
    other.top_entry    = top_entry;
    other.limit        = limit;
    other.guard        = guard;
    return other;
  endfunction

  // Register images
  function bit [31:0] cfg0_word();
    return {kappa[7:0], 4'h0, rail_shift[3:0], 1'b0, filt_k[2:0], step_max[3:0], step_min[3:0],
            delta[3:0]};
  endfunction

  function bit [31:0] cfg1_word();
    return {6'h0, settle_us[9:0], seed[15:0]};
  endfunction

  function bit [31:0] cfg2_word();
    return {8'h0, phase_thr[7:0], 2'b0, p_shift[5:0], 2'b0, t_shift[5:0]};
  endfunction

  function bit [31:0] dead_word();
    return {16'h0, dead_band[15:0]};
  endfunction

  function bit [31:0] cfg3_word();
    return {28'h0, lambda_shift[3:0]};
  endfunction

  function bit [31:0] fmax_word(int half);
    return {fmax[4*half+3][7:0], fmax[4*half+2][7:0], fmax[4*half+1][7:0], fmax[4*half][7:0]};
  endfunction

  // Cluster limits and usable entries from the compute table and its guard
  function void set_limits(int vcode_in[32], int fcode_in[32], int ll_guard_in);
    vcode     = vcode_in;
    fcode     = fcode_in;
    ll_guard  = ll_guard_in;
    f_lo      = (fcode[0] == 0) ? 1 : fcode[0];
    top       = f_lo;
    top_entry = 0;
    for (int i = 0; i < 32; i++) begin
      if (vcode[i] + ll_guard <= 255) begin
        top       = fcode[i];
        top_entry = i;
      end
    end
  endfunction

  function void set_window_limits(int limit_in[3], int guard_in[3]);
    limit = limit_in;
    guard = guard_in;
  endfunction

  // ------------------------------------------------------------------
  // Entries, found as the arbiter finds them
  // ------------------------------------------------------------------
  function int entry_of(int code);
    for (int i = 0; i <= top_entry; i++) begin
      if (fcode[i] >= code) return i;
    end
    return top_entry;
  endfunction

  function int entry_top(int e);
    return fcode[e];
  endfunction

  function int entry_low(int e);
    return (e == 0) ? f_lo : fcode[e-1] + 1;
  endfunction

  function int entry_vcode(int e);
    return (vcode[e] + ll_guard > 255) ? 255 : vcode[e] + ll_guard;
  endfunction

  // Lowest window limit less its guard, in 0 to 65535
  function int least_limit();
    int least;
    least = limit[0] - guard[0];
    for (int w = 1; w < 3; w++) begin
      if (limit[w] - guard[w] < least) least = limit[w] - guard[w];
    end
    if (least < 0) least = 0;
    if (least > 65535) least = 65535;
    return least;
  endfunction
endclass

// ----------------------------------------------------------------------------
// What the climber sees in one cycle
// ----------------------------------------------------------------------------
class climb_inputs;
  bit          us_tick;
  bit          epoch_tick;
  bit          pair_phase;
  bit          enable;
  bit          running;
  bit          safe_active;
  bit          commit;
  climb_config cfg;
  bit [31:0]   work        [8];
  bit          rail_valid;
  int          rail_est;
  int          cluster_pwr [8];
  int          grant       [8];
  int          fcode_ack   [8];
  int          fcode_held  [8];
  bit [7:0]    clk_busy;
  bit [7:0]    clk_fault;
  int          vcode_ack;
  int          limit_ceiling;
  bit          ceil_active;
  int          headroom;
  int          total_pwr;
  int          therm_ceiling [8];
  bit          oc_active;
  int          oc_ceiling;
  int          lambda;
  int          lambda_min;
  bit          est_valid;
  int          est_rail    [2];

  // Compute rail telemetry and the settings of the current term
  int          v_med;
  int          i_med;
  bit          stale;
  int          ilimit;
  int          iguard;
  int          gain;
  int          vmap_slope;

  function new();
    cfg = new();
    for (int c = 0; c < 8; c++) begin
      work[c]          = 0;
      cluster_pwr[c]   = 0;
      grant[c]         = 0;
      fcode_ack[c]     = 0;
      fcode_held[c]    = 0;
      therm_ceiling[c] = 255;
    end
    limit_ceiling = 255;
    ceil_active   = 1'b0;
    headroom      = 0;
    total_pwr     = 0;
    vcode_ack     = 0;
    oc_ceiling    = 255;
    lambda        = 0;
    lambda_min    = 0;
    est_valid     = 1'b0;
    est_rail[0]   = 0;
    est_rail[1]   = 0;
    v_med         = 0;
    i_med         = 0;
    stale         = 1'b1;
    ilimit        = 'hFFF;
    iguard        = 0;
    gain          = 0;
    vmap_slope    = 'h100;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Outcome of one pair, for the scoreboard and the tests
// ----------------------------------------------------------------------------
class climb_pair_record;
  int       number;
  bit       ran;
  bit       commit_inside;
  bit [7:0] sign;
  bit [7:0] measured;
  bit [7:0] flagged_halves;
  bit [7:0] flagged_pair;
  bit [7:0] skipped;
  bit [7:0] pulled_down;
  bit [7:0] elastic;
  bit [7:0] parked;
  bit [7:0] limited;
  bit       budget_cut;
  bit       half_delta;
  bit       estimates;
  bit       crossed;
  bit       fit_tested;
  bit       fits;
  int       best_member;
  bit [7:0] poorer;
  bit [7:0] held;
  longint   smallest_cost;
  longint   freed;
  longint   target_room;
  int       level;
  int       final_entry;
  int       hi_fault;
  bit       rail_out;
  int       delta_next;
  int       entry;
  int       target_entry;
  int       est_rail    [2];
  longint   headroom;
  longint   cost;
  int       base_before [8];
  int       base_after  [8];
  int       up_code     [8];
  int       down_code   [8];
  int       dir_filt    [8];
  int       dir_raw     [8];
  int       step        [8];
  int       gt          [8];
  int       gp          [8];
  longint   t_up        [8];
  longint   t_down      [8];
  int       lambda;
  int       mode;
endclass


// ----------------------------------------------------------------------------
// Climber state, stepped once per clock cycle
// ----------------------------------------------------------------------------
class climb_model;
  localparam int LIMITS_AT     = 1;
  localparam int LAMBDA_AT     = 132;
  localparam int WRITE_FIRST   = 163;
  localparam int WRITE_SPACING = 32;
  localparam int REQUEST_AT    = 392;
  localparam int WAIT_FIRST    = 393;
  localparam int WAIT_LAST     = 2440;
  localparam int END_AFTER_W   = 208;
  localparam int DIR_NONE      = 0;
  localparam int EV_DISCARD    = 'h40;
  localparam int EV_PHASE      = 'h41;
  localparam int EV_SKIP       = 'h42;
  localparam int EV_START      = 'h43;

  // Visible state
  int       request      [8];
  int       base         [8];
  int       step         [8];
  int       gt           [8];
  int       gp           [8];
  bit [7:0] sign;
  bit [7:0] discarded;
  bit [7:0] skipped;
  bit [7:0] parked;
  bit       budget_cut;
  bit       half_delta;
  int       entry;
  bit       pair_active;
  int       pairs;
  int       discard_count;
  int       irq_count;
  bit       irq;
  bit       est_req;
  int       est_vcode    [2];

  // Price strobe to the limiter, high in the cycle after a pair end
  bit       price_valid;
  bit       price_formed;
  int       asks;
  int       ask_max;
  int       room;

  // Event shown in the next cycle
  bit       ev_valid;
  int       ev_code;
  int       ev_index;
  int       ev_data;

  // Per cluster
  bit       running;
  int       lfsr;
  int       last_dir     [8];
  int       cost_code    [8];
  int       gain_code    [8];
  int       knee_floor   [8];
  longint   knee_t       [8];
  bit       knee_t_valid [8];
  bit       ref_valid    [8];
  longint   ref_mean     [8];
  int       ref_base     [8];
  bit [7:0] held_poorer;

  // Present pair
  int       pair_base    [8];
  int       up_code      [8];
  int       down_code    [8];
  int       minus_request[8];
  bit       in_pair;
  bit       half;
  bit       commit_inside;
  int       since_mid;
  bit [7:0] left_out;
  bit       rail_bad;
  int       rail_ref;
  int       pair_starts;

  // Measurement
  bit       settle_done;
  bit       in_window;
  int       us_in_epoch;
  bit       work_loaded;
  bit [31:0] work_prev   [8];
  longint   work_sum     [2][8];
  longint   power_sum    [2][8];
  longint   total_sum    [2];
  longint   current_sum  [2];
  int       sample_count [2];

  // Pair-end computation
  bit       computing;
  int       compute_age;
  int       end_age;
  bit       waiting;
  bit       pair_ended;
  bit       commit_at_end;
  climb_config job_cfg;
  int       job_lambda;
  int       job_entry;
  int       hi_fault;
  longint   job_least;
  longint   job_total;
  int       f_hi         [8];
  int       ceiling      [8];
  int       top_c        [8];
  bit [7:0] job_sign;
  bit [7:0] job_left_out;
  bit       job_rail_bad;
  bit       job_commit_inside;
  int       job_base     [8];
  int       job_up       [8];
  int       job_down     [8];
  longint   job_work     [2][8];
  longint   job_power    [2][8];
  longint   job_total_sum[2];
  longint   job_current_sum[2];
  int       job_voltage;
  int       job_current;
  bit       job_stale;
  int       job_ilimit;
  int       job_iguard;
  int       job_gain;
  int       job_vmap_slope;
  longint   limit_current;
  bit       room_unresolved;
  longint   current_term;
  int       job_count    [2];
  bit [7:0] kept;
  bit [7:0] limited;
  bit       up_priced;
  bit [7:0] elastic;
  bit [7:0] flag_halves;
  bit [7:0] flag_pair;
  int       move         [8];
  int       step_move    [8];
  int       next_gt      [8];
  int       next_gp      [8];
  int       next_step    [8];
  int       next_dir     [8];
  int       next_cost    [8];
  int       next_gain    [8];
  int       target       [8];
  int       cross_limit  [8];
  int       full_entry;
  bit       estimates;
  int       est_rail     [2];
  longint   headroom;
  longint   full_cost;
  longint   level_cost;
  int       level;
  bit [7:0] next_parked;
  bit [7:0] next_held;
  bit       next_budget_cut;
  climb_pair_record record;

  // Trace for the tests
  climb_pair_record records [$];
  climb_pair_record last_record;
  int       starts;
  int       settle_points;
  int       halves_without_settle;
  int       phase_events;
  int       discard_events;
  int       skip_events;
  int       crossings_up;
  int       crossings_down;
  int       refusals;
  int       fit_refusals;
  int       current_refusals;
  int       current_checks;
  int       fits_by_freed;
  int       poorer_counted;
  int       best_class_hits [3];
  int       budget_refusals;
  int       unused_savings;
  int       saturated_changes;
  int       fault_entries;
  int       rail_outs;
  int       sample_outs;
  int       inelastic_refusals;
  int       budget_cuts;
  int       level_hits   [9];
  int       absent_estimates;
  int       current_limited;
  int       silent_pairs;
  bit       trace;

  function new();
    job_cfg = new();
    trace   = 1'b0;
    reset();
  endfunction

  function void reset();
    for (int c = 0; c < 8; c++) begin
      request[c]   = 255;
      base[c]      = 0;
      step[c]      = 0;
      gt[c]        = 0;
      gp[c]        = 0;
      last_dir[c]  = DIR_NONE;
      cost_code[c] = 0;
      gain_code[c] = 0;
      knee_floor[c] = 0;
      knee_t_valid[c] = 1'b0;
      knee_t[c]     = 0;
      ref_valid[c] = 1'b0;
      ref_mean[c]  = 0;
      ref_base[c]  = 0;
      work_prev[c] = 0;
      pair_base[c] = 0;
      up_code[c]   = 0;
      down_code[c] = 0;
    end
    sign          = 0;
    discarded     = 0;
    skipped       = 0;
    parked        = 0;
    held_poorer   = 0;
    budget_cut    = 1'b0;
    half_delta    = 1'b0;
    entry         = 0;
    pair_active   = 1'b0;
    pairs         = 0;
    discard_count = 0;
    irq_count     = 0;
    irq           = 1'b0;
    est_req       = 1'b0;
    est_vcode[0]  = 0;
    est_vcode[1]  = 0;
    ev_valid      = 1'b0;
    ev_code       = 0;
    ev_index      = 0;
    ev_data       = 0;
    running       = 1'b0;
    lfsr          = 1;
    in_pair       = 1'b0;
    half          = 1'b0;
    commit_inside = 1'b0;
    since_mid     = 2;
    left_out      = 0;
    rail_bad      = 1'b0;
    rail_ref      = 0;
    settle_done   = 1'b0;
    in_window     = 1'b0;
    us_in_epoch   = 0;
    work_loaded   = 1'b0;
    computing     = 1'b0;
    waiting       = 1'b0;
    compute_age   = 0;
    end_age       = 0;
    pair_starts   = 0;
    starts        = 0;
    settle_points = 0;
    halves_without_settle = 0;
    phase_events  = 0;
    discard_events = 0;
    skip_events   = 0;
    crossings_up  = 0;
    crossings_down = 0;
    refusals      = 0;
    fit_refusals  = 0;
    current_refusals = 0;
    current_checks   = 0;
    fits_by_freed = 0;
    poorer_counted = 0;
    for (int k = 0; k < 3; k++) best_class_hits[k] = 0;
    budget_refusals = 0;
    unused_savings  = 0;
    saturated_changes = 0;
    fault_entries = 0;
    rail_outs     = 0;
    sample_outs   = 0;
    inelastic_refusals = 0;
    budget_cuts   = 0;
    for (int j = 0; j < 9; j++) level_hits[j] = 0;
    absent_estimates = 0;
    current_limited  = 0;
    silent_pairs     = 0;
    records.delete();
    last_record   = null;
    clear_sums(0);
    clear_sums(1);
  endfunction

  // --------------------------------------------------------------------------
  // Arithmetic helpers
  // --------------------------------------------------------------------------
  static function int msb(longint x);
    for (int n = 62; n >= 0; n--) begin
      if (x[n]) return n;
    end
    return -1;
  endfunction

  static function int norm_shift(longint x);
    int n;
    n = msb(x) - 14;
    return (n < 0) ? 0 : n;
  endfunction

  static function int sat16(longint x);
    if (x > 32767) return 32767;
    if (x < -32768) return -32768;
    return int'(x);
  endfunction

  static function int max_int(int a, int b);
    return (a > b) ? a : b;
  endfunction

  static function int min_int(int a, int b);
    return (a < b) ? a : b;
  endfunction

  static function longint min_long(longint a, longint b);
    return (a < b) ? a : b;
  endfunction

  static function int lfsr_step(int x);
    return (x >> 1) ^ ((x & 1) ? 'hB400 : 0);
  endfunction

  // Ceiling of 32768 / g for a gap of 1 to 30
  static function longint recip(int g);
    return (32768 + g - 1) / g;
  endfunction

  // Band test on two sums and their codes
  static function bit band_flag(longint high_sum, longint low_sum, int f_high, int f_low,
                                int theta);
    int     n;
    longint a;
    longint z;
    longint w;
    n = norm_shift(high_sum | low_sum);
    a = high_sum >> n;
    z = low_sum >> n;
    w = ((256 + theta) * longint'(f_high)) >> 1;
    return (256 * a < (256 - theta) * z) || (128 * (a * f_low) > z * w);
  endfunction

  function void clear_sums(int h);
    for (int c = 0; c < 8; c++) begin
      work_sum[h][c]  = 0;
      power_sum[h][c] = 0;
    end
    total_sum[h]    = 0;
    current_sum[h]  = 0;
    sample_count[h] = 0;
  endfunction

  // Entry of the highest of a set of codes and the faulted held code
  function int entry_of_top(int codes[8], int held);
    int high;
    high = held;
    for (int c = 0; c < 8; c++) begin
      high = max_int(high, codes[c]);
    end
    return job_cfg.entry_of(high);
  endfunction

  // --------------------------------------------------------------------------
  // One cycle. Values set here are what the climber shows from the next cycle.
  // --------------------------------------------------------------------------
  function void clock(climb_inputs in);
    bit run_now;
    bit pair_tick;
    bit mid_tick;
    bit [31:0] delta_work;

    run_now   = in.enable && in.running && !in.safe_active &&
                (in.cfg.mode == 1 || in.cfg.mode == 2);
    pair_tick = in.epoch_tick && !in.pair_phase;
    mid_tick  = in.epoch_tick && in.pair_phase;
    est_req   = 1'b0;
    ev_valid  = 1'b0;
    price_valid = 1'b0;
    price_formed = 1'b0;
    irq       = 1'b0;

    // Stop: pair, computation and any awaited estimate abandoned
    if (!run_now) begin
      if (running) begin
        computing   = 1'b0;
        waiting     = 1'b0;
        in_pair     = 1'b0;
        in_window   = 1'b0;
        pair_active = 1'b0;
        budget_cut  = 1'b0;
        work_loaded = 1'b0;
      end
      running = 1'b0;
      for (int c = 0; c < 8; c++) begin
        request[c] = in.grant[c];
      end
      return;
    end

    // Start
    if (!running) begin
      running = 1'b1;
      start(in);
    end

    // A commit pulse in the cycle after a mid tick belongs to that tick
    if (since_mid < 2) begin
      since_mid++;
    end
    if (since_mid == 1 && in.commit && in_pair) begin
      commit_inside = 1'b1;
    end

    // Computation schedule
    if (computing) begin
      compute_age++;
      if (compute_age == LIMITS_AT) begin
        sample_job(in);
      end
      if (compute_age == LAMBDA_AT) begin
        job_lambda = in.lambda;
        gradients();
      end
      for (int c = 0; c < 8; c++) begin
        if (compute_age == WRITE_FIRST + WRITE_SPACING * c) begin
          write_cluster(c);
        end
      end
      if (compute_age == REQUEST_AT - 1) begin
        request_estimates();
      end
      if (waiting && compute_age >= WAIT_FIRST && compute_age <= WAIT_LAST &&
          (in.est_valid || compute_age == WAIT_LAST)) begin
        waiting     = 1'b0;
        estimates   = in.est_valid;
        est_rail[0] = in.est_rail[0];
        est_rail[1] = in.est_rail[1];
        end_age     = compute_age + END_AFTER_W;
        decide();
      end
      if (!waiting && compute_age == end_age) begin
        finish_computation();
      end
    end

    // Rail code through the windows
    if (in_window && in.vcode_ack != rail_ref) begin
      rail_bad = 1'b1;
    end

    // Power sums
    if (in.rail_valid && in_window) begin
      for (int c = 0; c < 8; c++) begin
        power_sum[half][c] = (power_sum[half][c] + in.cluster_pwr[c]) & 64'hFFFF_FFFF;
      end
      total_sum[half] = (total_sum[half] + in.total_pwr) & 64'hFFFF_FFFF;
      current_sum[half] = (current_sum[half] + in.i_med) & 64'hFFF_FFFF;
      if (sample_count[half] < 'hFFFF) sample_count[half]++;
    end

    // Work sums and settle point
    if (in.us_tick) begin
      if (in_window && work_loaded) begin
        for (int c = 0; c < 8; c++) begin
          delta_work = in.work[c] - work_prev[c];
          work_sum[half][c] = (work_sum[half][c] + longint'(delta_work)) & 64'hFFFF_FFFF_FFFF;
        end
      end
      for (int c = 0; c < 8; c++) begin
        work_prev[c] = in.work[c];
      end
      work_loaded = 1'b1;

      if (in.epoch_tick) begin
        end_half();
        us_in_epoch = 0;
      end else begin
        us_in_epoch++;
        if (in_pair && !settle_done && !computing &&
            us_in_epoch == max_int(1, in.cfg.settle_us)) begin
          settle_point(in);
        end
      end
    end else if (in.epoch_tick) begin
      end_half();
      us_in_epoch = 0;
    end

    // Mid tick: the − half
    if (mid_tick && in_pair) begin
      half        = 1'b1;
      settle_done = 1'b0;
      since_mid   = 0;
      if (in.commit) begin
        commit_inside = 1'b1;
      end
      for (int c = 0; c < 8; c++) begin
        request[c] = minus_request[c];
      end
    end

    // Pair tick: the pair ends and a computation starts
    if (pair_tick && !computing) begin
      pair_ended        = in_pair;
      commit_at_end     = in.commit;
      job_sign          = sign;
      job_left_out      = left_out;
      job_rail_bad      = rail_bad;
      job_commit_inside = commit_inside;
      job_entry         = entry;
      for (int c = 0; c < 8; c++) begin
        job_base[c] = pair_base[c];
        job_up[c]   = up_code[c];
        job_down[c] = down_code[c];
        for (int h = 0; h < 2; h++) begin
          job_work[h][c]  = work_sum[h][c];
          job_power[h][c] = power_sum[h][c];
        end
      end
      for (int h = 0; h < 2; h++) begin
        job_total_sum[h] = total_sum[h];
        job_current_sum[h] = current_sum[h];
        job_count[h]     = sample_count[h];
      end
      in_pair     = 1'b0;
      in_window   = 1'b0;
      computing   = 1'b1;
      waiting     = 1'b0;
      compute_age = 0;
      end_age     = -1;
    end
  endfunction

  // The window of the ending half took this tick's values above, so it
  // closes here. A half with no settle point leaves every cluster out.
  function void end_half();
    if (in_pair && !settle_done) begin
      halves_without_settle++;
      left_out = 8'hFF;
      skipped  = 8'hFF;
      skip_events++;
      set_event(EV_SKIP, half, 16'h00FF);
    end
    in_window = 1'b0;
  endfunction

  function void settle_point(climb_inputs in);
    bit [7:0] out;
    settle_done = 1'b1;
    settle_points++;
    out = 0;
    for (int c = 0; c < 8; c++) begin
      if (in.clk_busy[c] || in.clk_fault[c] || in.fcode_ack[c] != in.grant[c] ||
          in.grant[c] != request[c]) begin
        out[c] = 1'b1;
      end
    end
    if (out != 0) begin
      skip_events++;
      set_event(EV_SKIP, half, {out & in.clk_fault, out});
    end
    if (!half) begin
      rail_ref = in.vcode_ack;
    end else if (in.vcode_ack != rail_ref) begin
      rail_bad = 1'b1;
    end
    left_out |= out;
    skipped  |= out;
    clear_sums(half);
    in_window = 1'b1;
  endfunction

  function void set_event(int code, int index, int data);
    ev_valid = 1'b1;
    ev_code  = code;
    ev_index = index;
    ev_data  = data;
  endfunction

  function void start(climb_inputs in);
    int k_min;
    starts++;
    k_min = max_int(1, in.cfg.step_min);
    for (int c = 0; c < 8; c++) begin
      base[c]      = in.grant[c];
      request[c]   = in.grant[c];
      gt[c]        = 0;
      gp[c]        = 0;
      cost_code[c] = 0;
      gain_code[c] = 0;
      knee_floor[c] = 0;
      knee_t_valid[c] = 1'b0;
      knee_t[c]     = 0;
      step[c]      = k_min;
      last_dir[c]  = DIR_NONE;
      ref_valid[c] = 1'b0;
    end
    lfsr          = (in.cfg.seed == 0) ? 1 : in.cfg.seed;
    sign          = 0;
    discarded     = 0;
    skipped       = 0;
    parked        = 0;
    held_poorer   = 0;
    budget_cut    = 1'b0;
    half_delta    = 1'b0;
    entry         = 0;
    pair_active   = 1'b0;
    in_pair       = 1'b0;
    computing     = 1'b0;
    waiting       = 1'b0;
    in_window     = 1'b0;
    settle_done   = 1'b1;
    work_loaded   = 1'b0;
    commit_inside = 1'b0;
    left_out      = 0;
    set_event(EV_START, in.cfg.mode, in.cfg.seed);
  endfunction

  // --------------------------------------------------------------------------
  // Pair-end computation
  // --------------------------------------------------------------------------
  function void sample_job(climb_inputs in);
    int oc;
    int hold;
    job_cfg = in.cfg.copy();
    oc      = in.oc_active ? in.oc_ceiling : 255;
    if (in.commit) begin
      commit_at_end = 1'b1;
    end
    job_least = job_cfg.least_limit();
    job_total = min_int(in.total_pwr, 65535);
    job_voltage = in.v_med;
    job_current = in.i_med;
    job_stale   = in.stale;
    job_ilimit  = in.ilimit;
    job_iguard  = in.iguard;
    job_gain    = in.gain;
    job_vmap_slope = in.vmap_slope;
    hi_fault  = min_int(255, job_cfg.f_lo + ((job_cfg.delta == 0) ? 1 : job_cfg.delta));

    // Active limiter ceiling less delta while λ is at LAMBDA_MIN
    hold = in.limit_ceiling;
    if (in.ceil_active && in.lambda == in.lambda_min) begin
      hold = max_int(job_cfg.f_lo, in.limit_ceiling - ((job_cfg.delta == 0) ? 1 : job_cfg.delta));
    end

    for (int c = 0; c < 8; c++) begin
      if (in.clk_fault[c]) hi_fault = max_int(hi_fault, in.fcode_held[c]);
      f_hi[c]    = min_int(job_cfg.fmax[c], job_cfg.top);
      ceiling[c] = min_int(min_int(hold, in.therm_ceiling[c]),
                           min_int(oc, job_cfg.fmax[c]));
      top_c[c]   = min_int(f_hi[c], ceiling[c]);
    end
  endfunction

  // Direction of one rule evaluation
  function int direction(longint g_t, longint g_p, bit effic, longint t_e, longint p_e,
                         int lambda);
    longint x;
    longint d;
    d = job_cfg.dead_band;
    if (!effic) begin
      x = (g_t <<< job_cfg.lambda_shift) - longint'(lambda) * g_p;
      if (x > (d <<< job_cfg.lambda_shift)) return 1;
      if (x < -(d <<< job_cfg.lambda_shift)) return -1;
      return 0;
    end
    x = g_t * p_e - g_p * t_e;
    if (x > d * p_e) return 1;
    if (x < -(d * p_e)) return -1;
    return 0;
  endfunction

  // Phase tests, gradients, step rule, step size and per-code terms
  function void gradients();
    longint t_u [8];
    longint t_d [8];
    longint p_u [8];
    longint p_d [8];
    int     f_u [8];
    int     f_d [8];
    bit [7:0] measured;
    bit     all_out;
    int     k_min;
    int     k_max;
    int     delta;
    int     theta;
    bit     effic;
    int     lambda;

    lambda = job_lambda;
    record = new();
    record.number        = pairs + 1;
    record.ran           = pair_ended;
    record.sign          = job_sign;
    record.lambda        = lambda;
    record.mode          = job_cfg.mode;
    record.commit_inside = job_commit_inside;
    record.skipped       = job_left_out;
    record.entry         = job_entry;

    k_min = max_int(1, job_cfg.step_min);
    k_max = max_int(k_min, job_cfg.step_max);
    delta = (job_cfg.delta == 0) ? 1 : job_cfg.delta;
    theta = job_cfg.phase_thr;
    effic = (job_cfg.mode == 2);

    // Rail and sample conditions leave every cluster out
    all_out = job_rail_bad || job_count[0] != job_count[1] || job_count[1] == 0;
    record.rail_out = pair_ended && job_rail_bad;
    if (pair_ended && !job_rail_bad && job_count[0] != job_count[1]) sample_outs++;
    record.hi_fault = hi_fault;
    if (pair_ended && job_rail_bad) rail_outs++;

    measured    = 0;
    kept        = 0;
    elastic     = 0;
    limited   = 0;
    up_priced = 1'b0;
    flag_halves = 0;
    flag_pair   = 0;
    for (int c = 0; c < 8; c++) begin
      next_gt[c]   = gt[c];
      next_gp[c]   = gp[c];
      next_step[c] = step[c];
      next_dir[c]  = last_dir[c];
      next_cost[c] = cost_code[c];
      next_gain[c] = gain_code[c];
      move[c]      = 0;
      step_move[c] = 0;
      record.base_before[c] = base[c];
      record.dir_filt[c]    = 0;
      record.dir_raw[c]     = 0;
      record.up_code[c]     = job_up[c];
      record.down_code[c]   = job_down[c];
      if (job_sign[c]) begin
        t_u[c] = job_work[0][c];
        t_d[c] = job_work[1][c];
        p_u[c] = job_power[0][c];
        p_d[c] = job_power[1][c];
      end else begin
        t_u[c] = job_work[1][c];
        t_d[c] = job_work[0][c];
        p_u[c] = job_power[1][c];
        p_d[c] = job_power[0][c];
      end
      f_u[c] = job_up[c];
      f_d[c] = job_down[c];
      record.t_up[c]   = t_u[c];
      record.t_down[c] = t_d[c];
      if (pair_ended && !job_left_out[c] && !all_out && f_u[c] - f_d[c] > 0 &&
          !job_commit_inside) begin
        measured[c] = 1'b1;
      end
    end

    // Phase-change tests
    for (int c = 0; c < 8; c++) begin
      longint mean;
      if (!measured[c]) continue;
      flag_halves[c] = band_flag(t_u[c], t_d[c], f_u[c], f_d[c], theta);
      if (ref_valid[c]) begin
        mean = t_u[c] + t_d[c];
        if (job_base[c] >= ref_base[c]) begin
          flag_pair[c] = band_flag(mean, ref_mean[c], job_base[c], ref_base[c], theta);
        end else begin
          flag_pair[c] = band_flag(ref_mean[c], mean, ref_base[c], job_base[c], theta);
        end
      end
    end
    kept = measured & ~flag_halves & ~flag_pair;
    for (int c = 0; c < 8; c++) begin
      if (flag_halves[c] || flag_pair[c]) begin
        knee_floor[c]   = 0;
        knee_t_valid[c] = 1'b0;
      end
    end

    for (int c = 0; c < 8; c++) begin
      longint d_t;
      longint d_p;
      int     g_t;
      int     g_p;
      int     dir_f;
      int     dir_r;
      int     dir;
      int     k;
      int     gap;
      bit     use_effic;
      bit     below;
      bit     forced;
      longint t_e;
      longint p_e;
      int     n;
      longint a;
      longint z;
      longint magnitude;

      if (!kept[c]) begin
        ref_valid[c] = 1'b0;
        continue;
      end

      // Falling knee. The first pair at the floor keeps its throughput. A
      // later pair whose throughput fell in proportion lowers the floor by δ
      // and keeps its own throughput as the one at the new floor.
      if (effic && knee_floor[c] != 0 && base[c] == knee_floor[c]) begin
        longint t_now;
        t_now = t_u[c] + t_d[c];
        if (!knee_t_valid[c]) begin
          knee_t[c]       = t_now;
          knee_t_valid[c] = 1'b1;
        end else if (knee_floor[c] > delta &&
                     longint'(knee_floor[c] - delta) * knee_t[c] >=
                     longint'(knee_floor[c]) * t_now) begin
          knee_floor[c] = knee_floor[c] - delta;
          knee_t[c]     = t_now;
        end
      end

      gap = f_u[c] - f_d[c];
      d_t = t_u[c] - t_d[c];
      d_p = p_u[c] - p_d[c];
      g_t = sat16(d_t >>> job_cfg.t_shift);
      g_p = sat16(d_p >>> job_cfg.p_shift);
      next_gt[c] = gt[c] + int'((longint'(g_t) - longint'(gt[c])) >>> job_cfg.filt_k);
      next_gp[c] = gp[c] + int'((longint'(g_p) - longint'(gp[c])) >>> job_cfg.filt_k);

      use_effic = 1'b0;
      t_e       = 0;
      p_e       = 0;
      if (effic) begin
        longint t_pair;
        longint p_pair;
        t_pair = (t_u[c] + t_d[c]) >> job_cfg.t_shift;
        p_pair = (p_u[c] + p_d[c]) >> job_cfg.p_shift;
        n      = norm_shift(t_pair | p_pair);
        t_e    = t_pair >> n;
        p_e    = p_pair >> n;
        use_effic = !(longint'(lambda) * p_e >= (t_e <<< job_cfg.lambda_shift));
      end
      dir_f = direction(next_gt[c], next_gp[c], use_effic, t_e, p_e, lambda);
      dir_r = direction(g_t, g_p, use_effic, t_e, p_e, lambda);

      // Elasticity overrides the rule in both modes. A step up is forced
      // when the rule had not given +1 in both evaluations.
      n     = norm_shift(t_u[c] | t_d[c]);
      a     = t_u[c] >> n;
      z     = t_d[c] >> n;
      below = (64 * (a - z) * longint'(f_u[c] + f_d[c]) <
               (a + z) * (longint'(job_cfg.kappa) * longint'(gap)));
      elastic[c] = !below;
      forced     = effic && !below && !(dir_f == 1 && dir_r == 1);
      if (effic && !below) begin
        dir_f = 1;
        dir_r = 1;
      end
      if (!effic && below) begin
        dir_f = -1;
        dir_r = -1;
      end
      record.dir_filt[c] = dir_f;
      record.dir_raw[c]  = dir_r;
      dir = (dir_r == dir_f) ? dir_f : 0;

      // A flip or a forced step up halves k and clears h, so the next step
      // the same way starts from the halved size
      if (dir != 0) begin
        k = step[c];
        next_dir[c] = dir;
        if (forced || (last_dir[c] != DIR_NONE && dir != last_dir[c])) begin
          k = k >> 1;
          next_dir[c] = DIR_NONE;
        end else if (last_dir[c] == dir) begin
          k = 2 * k;
        end
        k = max_int(k_min, min_int(k, k_max));
        next_step[c] = k;
        step_move[c] = dir * k * delta;
        move[c]      = step_move[c];

        // Knee floor
        if (forced) begin
          knee_floor[c]   = min_int(255, base[c] + k * delta);
          knee_t_valid[c] = 1'b0;
        end
        if (effic && dir == -1) begin
          move[c] = -min_int(k * delta, max_int(0, base[c] - knee_floor[c]));
        end
      end

      // Per-code terms
      next_cost[c] = int'((longint'(max_int(g_p, 0)) * recip(gap)) >> 15);
      magnitude    = (longint'((g_t < 0) ? -g_t : g_t) * recip(gap)) >> 15;
      next_gain[c] = (g_t < 0) ? -int'(magnitude) : int'(magnitude);

      ref_mean[c]  = t_u[c] + t_d[c];
      ref_base[c]  = job_base[c];
      ref_valid[c] = !commit_at_end;
    end

    // A limit, not the step, sets the base
    for (int c = 0; c < 8; c++) begin
      if (base[c] + step_move[c] > top_c[c] && base[c] + step_move[c] > job_cfg.f_lo) begin
        next_step[c] = k_min;
        next_dir[c]  = DIR_NONE;
        record.pulled_down[c] = 1'b1;
      end
      cross_limit[c] = 255;
      target[c]      = target_at(c, 0);
    end
    full_entry = entry_of_top(target, hi_fault);

    record.measured       = measured;
    record.flagged_halves = flag_halves;
    record.flagged_pair   = flag_pair;
    record.elastic        = elastic;
    record.target_entry   = full_entry;
  endfunction

  // Target of a cluster at a budget level
  function int target_at(int c, int j);
    int v;
    if (move[c] <= 0) v = move[c];
    else if (j < 8) v = move[c] >> j;
    else v = 0;
    return max_int(job_cfg.f_lo, min_int(min_int(base[c] + v, top_c[c]), cross_limit[c]));
  endfunction

  function void write_cluster(int c);
    gt[c]        = next_gt[c];
    gp[c]        = next_gp[c];
    step[c]      = next_step[c];
    last_dir[c]  = next_dir[c];
    cost_code[c] = next_cost[c];
    gain_code[c] = next_gain[c];
  endfunction

  function void request_estimates();
    est_req      = 1'b1;
    est_vcode[0] = job_cfg.entry_vcode(job_entry);
    if (full_entry > job_entry) begin
      est_vcode[1] = job_cfg.entry_vcode(full_entry);
    end else begin
      est_vcode[1] = job_cfg.entry_vcode((job_entry > 0) ? job_entry - 1 : 0);
    end
    waiting = 1'b1;
  endfunction

  // Codes that a crossing up opens to a member: up to the top of the entry
  // the full step needs, or the member's own top
  function int credited(int c);
    return max_int(target[c], min_int(top_c[c], job_cfg.entry_top(full_entry)));
  endfunction

  // Codes credited to a crossing up: every member, and every other cluster
  // that steps up, gains the codes of entry e* above F(e)
  function int credit_codes(int c);
    if (target[c] <= job_cfg.entry_top(job_entry) && move[c] <= 0) return 0;
    return max_int(0, credited(c) - job_cfg.entry_top(job_entry));
  endfunction

  // Kept clusters with their own down verdict in this pair
  function bit [7:0] going_down();
    bit [7:0] result;
    result = 0;
    for (int c = 0; c < 8; c++) begin
      if (kept[c] && move[c] < 0) result[c] = 1'b1;
    end
    return result;
  endfunction

  // Rank class of a member by gain per cost: free gain, priced, free loss
  function int rank_class(int c);
    if (next_cost[c] == 0) return (next_gain[c] > 0) ? 0 : 2;
    return 1;
  endfunction

  // Member i ranks above member j by y/q, cross-multiplied in the middle class
  function bit ranks_above(int i, int j);
    if (rank_class(i) != rank_class(j)) return rank_class(i) < rank_class(j);
    if (rank_class(i) != 1) return 1'b0;
    return longint'(next_gain[i]) * longint'(next_cost[j]) >
           longint'(next_gain[j]) * longint'(next_cost[i]);
  endfunction

  // A crossing up that passed its λ test could fit when the headroom and the
  // power that the poorer clusters could free from their bases down to F_LO
  // cover its smallest cost, the rail change and the best member's full step
  function bit crossing_fits(bit [7:0] members, longint gain, longint cost, longint rail_change);
    int     best;
    int     shift;
    longint gain_scaled;
    longint cost_scaled;
    longint smallest;
    longint freed;
    longint rate;
    bit [7:0] poorer;
    bit [7:0] fresh;

    best = -1;
    for (int c = 0; c < 8; c++) begin
      if (members[c] && (best < 0 || ranks_above(c, best))) best = c;
    end
    smallest = rail_change +
               longint'(next_cost[best]) * longint'(max_int(0, target[best] - base[best]));

    shift       = msb(gain | cost) - 15;
    if (shift < 0) shift = 0;
    gain_scaled = gain >> shift;
    cost_scaled = cost >> shift;

    // A cluster held from the last taken crossing skips the ratio test, and
    // only those that pass it here are held for the next pair
    poorer = 0;
    fresh  = 0;
    freed  = 0;
    for (int p = 0; p < 8; p++) begin
      if (p == best || !kept[p] || !elastic[p] || next_gp[p] <= 0) continue;
      rate = longint'(next_gt[p]) * cost_scaled + longint'(job_cfg.dead_band) * cost_scaled;
      if (rate < gain_scaled * longint'(next_gp[p])) fresh[p] = 1'b1;
      if (fresh[p] || held_poorer[p]) begin
        poorer[p] = 1'b1;
        freed += longint'(next_cost[p]) * longint'(max_int(0, base[p] - job_cfg.f_lo));
      end
    end
    next_held = fresh;

    record.fit_tested    = 1'b1;
    record.best_member   = best;
    record.poorer        = poorer;
    record.held          = held_poorer;
    record.smallest_cost = smallest;
    record.freed         = freed;
    record.target_room   = target_room(job_cfg.entry_vcode(full_entry) -
                                       job_cfg.entry_vcode(job_entry));
    // A target room of 65535 leaves the current side out
    record.fits          = (headroom + freed >= smallest) &&
                           (record.target_room == 65535 ||
                            record.target_room + freed >= smallest);
    best_class_hits[rank_class(best)]++;
    poorer_counted += $countones(poorer);
    current_checks++;
    if (record.fits && headroom < smallest) fits_by_freed++;
    if (headroom + freed >= smallest && !record.fits) current_refusals++;
    return record.fits;
  endfunction

  // Room under the current limit less its guard at the voltage of the entry
  // the crossing needs: the present current room plus the power that the
  // limit allows over the code rise, on a 16-bit mantissa of L_n
  function longint target_room(int rise);
    int     exponent;
    longint mantissa;
    longint first;
    longint second;
    longint extra;
    if (job_stale || room_unresolved) return 65535;
    exponent = msb(limit_current) - 15;
    mantissa = (exponent >= 0) ? (limit_current >> exponent) : (limit_current << -exponent);
    first    = (mantissa * job_vmap_slope) >> 16;
    second   = (first * job_gain) >> 16;
    extra    = second * rise;
    if (exponent - job_cfg.p_shift >= 0) extra = extra << (exponent - job_cfg.p_shift);
    else extra = extra >> (job_cfg.p_shift - exponent);
    return min_long(65535, current_term + extra);
  endfunction

  // Headroom from the window limits, the present power and the present
  // current, the last left out while compute telemetry is stale
  function void form_headroom(int n);
    longint a_term;
    longint b_term;
    longint c_term;
    longint limit_n;
    longint latest_n;
    longint pair_n;
    longint room_n;
    longint volt_room;
    a_term   = (job_least * n) >> job_cfg.p_shift;
    b_term   = (job_total * n) >> job_cfg.p_shift;
    c_term   = (job_total_sum[0] + job_total_sum[1]) >> (1 + job_cfg.p_shift);
    headroom = a_term - ((b_term > c_term) ? b_term : c_term);

    limit_n   = longint'(max_int(0, job_ilimit - job_iguard)) * n;
    limit_current = limit_n;
    latest_n  = longint'(job_current) * n;
    pair_n    = (job_current_sum[0] + job_current_sum[1]) >> 1;
    if (pair_n > latest_n) latest_n = pair_n;
    room_n    = (limit_n > latest_n) ? min_long(65535, limit_n - latest_n) : 0;
    volt_room = min_long(65535, (room_n * job_voltage) >> 8);
    room_unresolved = (volt_room == 65535);
    current_term = ((volt_room * job_gain) >> 16) >> job_cfg.p_shift;
    if (!job_stale && current_term < headroom) begin
      headroom = current_term;
      current_limited++;
    end
  endfunction

  // Crossings and the budget level, once the estimates are in or given up
  function void decide();
    longint change;
    longint rail_change;
    longint rail_weight;
    longint gain;
    longint cost;
    longint single;
    longint largest;
    bit     crossed_up;
    bit     passed;
    bit [7:0] members;
    int     e;
    int     n;
    int     targets [8];
    int     delta_codes;

    e = job_entry;
    n = job_count[1];
    next_parked = 0;
    next_held   = 0;
    crossed_up  = 1'b0;

    // Predicted rail change and its weight
    rail_change = 0;
    rail_weight = 0;
    if (estimates) begin
      change      = longint'(est_rail[1]) - longint'(est_rail[0]);
      if (change < 0) change = -change;
      rail_change = min_long(65535, (min_long(change, 65535) * n) >> job_cfg.p_shift);
      if (rail_change == 65535) saturated_changes++;
      rail_weight = (longint'(job_lambda) * rail_change) >> job_cfg.lambda_shift;
    end else begin
      absent_estimates++;
    end

    form_headroom(n);

    // Crossing up: its λ test, then in cap-and-climb mode whether it could fit
    if (pair_ended && full_entry > e) begin
      members = 0;
      gain    = 0;
      cost    = rail_change;
      for (int c = 0; c < 8; c++) begin
        if (target[c] > job_cfg.entry_top(e)) members[c] = 1'b1;
        gain += longint'(next_gain[c]) * longint'(credit_codes(c));
        cost += longint'(next_cost[c]) * longint'(credit_codes(c));
      end
      passed = estimates && ((job_cfg.mode == 1 && gain > rail_weight + job_cfg.dead_band) ||
                             (job_cfg.mode == 2 && (members & ~(kept & elastic)) == 0));
      up_priced = passed && job_cfg.mode == 1;
      if (passed && job_cfg.mode == 1 && !crossing_fits(members, gain, cost, rail_change)) begin
        passed = 1'b0;
        fit_refusals++;
      end
      if (passed) begin
        crossed_up = 1'b1;
        crossings_up++;
      end else begin
        refusals++;
        if (estimates && job_cfg.mode == 2) inelastic_refusals++;
        for (int c = 0; c < 8; c++) begin
          if (members[c]) begin
            cross_limit[c] = job_cfg.entry_top(e);
            next_parked[c] = 1'b1;
          end
        end
      end
    end

    // Held poorer set: kept only by a crossing up that was taken
    held_poorer = crossed_up ? next_held : 8'h00;

    // Crossing down, cap-and-climb only, when every cluster of the top entry
    // steps down by its own verdict
    if (pair_ended && job_cfg.mode == 1 && full_entry == e && e > 0 &&
        hi_fault <= job_cfg.entry_top(e - 1) && estimates) begin
      members = 0;
      gain    = 0;
      for (int c = 0; c < 8; c++) begin
        if (target[c] > job_cfg.entry_top(e - 1)) begin
          members[c] = 1'b1;
          gain += longint'(next_gain[c]) * longint'(target[c] - job_cfg.entry_top(e - 1));
        end
      end
      if ((members & ~going_down()) == 0 && rail_weight > gain + job_cfg.dead_band) begin
        crossings_down++;
        for (int c = 0; c < 8; c++) begin
          if (members[c]) cross_limit[c] = job_cfg.entry_top(e - 1);
        end
      end
    end

    // Lowest level that fits
    level   = 8;
    largest = 0;
    for (int j = 0; j < 8; j++) begin
      int     level_entry;
      longint room_left;
      level_cost = 0;
      for (int c = 0; c < 8; c++) begin
        targets[c] = target_at(c, j);
        single     = longint'(next_cost[c]) * longint'(max_int(0, targets[c] - base[c]));
        level_cost += single;
        if (j == 0 && single > largest) largest = single;
      end
      if (j == 0) full_cost = level_cost;
      if (level_cost > headroom) continue;
      level_entry = entry_of_top(targets, hi_fault);
      if (crossed_up && level_entry > e) begin
        room_left = min_long(headroom - level_cost, 65535);
        if (room_left * longint'(job_cfg.entry_vcode(full_entry) - job_cfg.entry_vcode(e)) <
            rail_change * longint'(job_cfg.entry_vcode(level_entry) - job_cfg.entry_vcode(e))) begin
          continue;
        end
      end
      level = j;
      break;
    end
    level_cost = 0;
    for (int c = 0; c < 8; c++) begin
      targets[c] = target_at(c, level);
      level_cost += longint'(next_cost[c]) * longint'(max_int(0, targets[c] - base[c]));
    end

    next_budget_cut = 1'b0;
    for (int c = 0; c < 8; c++) begin
      if (level > 0 && target_at(c, 0) > base[c]) next_budget_cut = 1'b1;
      target[c] = targets[c];
    end
    if (next_budget_cut) begin
      budget_cuts++;
      level_hits[level]++;
    end
    record.crossed     = crossed_up;
    record.final_entry = entry_of_top(targets, hi_fault);
    if (crossed_up && record.final_entry <= e) budget_refusals++;

    // Asks, the largest single ask and the headroom for λ: the full step,
    // with the rail change of a crossing that passed both tests
    if (crossed_up && job_cfg.mode == 1) begin
      full_cost += rail_change;
      if (rail_change > largest) largest = rail_change;
    end
    asks    = int'(min_long(full_cost, (1 << 20) - 1));
    ask_max = int'(min_long(largest, (1 << 20) - 1));
    room    = int'((headroom > (1 << 20) - 1) ? (1 << 20) - 1 :
                   (headroom < -((1 << 20) - 1)) ? -((1 << 20) - 1) : headroom);

    // Limited steps down: a price step down that the headroom left after
    // the asks already covers is not taken, unless a crossing up passed its test
    delta_codes = (job_cfg.delta == 0) ? 1 : job_cfg.delta;
    limited     = 0;
    for (int c = 0; c < 8; c++) begin
      if (job_cfg.mode == 1 && !up_priced && elastic[c] && move[c] < 0 &&
          longint'(room) - longint'(asks) >= longint'(next_cost[c]) * longint'(delta_codes)) begin
        limited[c] = 1'b1;
        target[c]  = max_int(job_cfg.f_lo,
                             min_int(min_int(base[c], top_c[c]), cross_limit[c]));
      end
    end

    record.parked     = next_parked;
    record.limited  = limited;
    record.budget_cut = next_budget_cut;
    record.level      = level;
    record.headroom   = headroom;
    record.cost       = level_cost;
    record.estimates  = estimates;
    record.est_rail   = est_rail;
  endfunction

  // Throughput that a crossing of the computation in progress weighs against
  // T_R, so that a test can place the estimates on the decision's edge
  function bit crossing_gain(output longint gain, output bit up);
    int e;
    int edge_code;
    gain = 0;
    up   = 1'b0;
    if (!computing || !waiting || !pair_ended) return 1'b0;
    e = job_entry;
    if (full_entry > e) begin
      up        = 1'b1;
      edge_code = job_cfg.entry_top(e);
    end else if (job_cfg.mode == 1 && full_entry == e && e > 0 &&
                 hi_fault <= job_cfg.entry_top(e - 1)) begin
      bit [7:0] down;
      down      = going_down();
      edge_code = job_cfg.entry_top(e - 1);
      for (int c = 0; c < 8; c++) begin
        if (target[c] > edge_code && !down[c]) return 1'b0;
      end
    end else begin
      return 1'b0;
    end
    for (int c = 0; c < 8; c++) begin
      if (up) begin
        gain += longint'(next_gain[c]) * longint'(credit_codes(c));
      end else if (target[c] > edge_code) begin
        gain += longint'(next_gain[c]) * longint'(target[c] - edge_code);
      end
    end
    return 1'b1;
  endfunction

  // Counts, status and the new pair at Z
  function void finish_computation();
    int     delta;
    int     delta_pair;
    int     k_min;
    longint plus_cost;
    longint minus_cost;
    longint spread;

    computing = 1'b0;
    k_min     = max_int(1, job_cfg.step_min);
    delta     = (job_cfg.delta == 0) ? 1 : job_cfg.delta;

    for (int c = 0; c < 8; c++) begin
      base[c] = target[c];
      if (next_parked[c]) begin
        step[c]     = k_min;
        last_dir[c] = DIR_NONE;
      end else if (limited[c]) begin
        step[c] = max_int(k_min, step[c] >> 1);
      end else if (move[c] > 0 && level > 0) begin
        step[c]     = max_int(k_min, (level < 8) ? step[c] >> level : 0);
        last_dir[c] = DIR_NONE;
      end
    end
    parked       = next_parked;
    budget_cut   = next_budget_cut;
    price_formed = pair_ended;
    price_valid  = pair_ended && kept != 0;
    if (pair_ended && kept == 0) silent_pairs++;

    if (pair_ended) begin
      if (pairs < 'hFFFF) pairs++;
      discarded = job_commit_inside ? 8'hFF : (flag_halves | flag_pair);
      if (job_commit_inside || (flag_halves | flag_pair) != 0) begin
        if (discard_count < 'hFFFF) discard_count++;
        irq_count++;
        irq = 1'b1;
        if (job_commit_inside) begin
          discard_events++;
          set_event(EV_DISCARD, 0, {job_sign, 8'hFF});
        end else begin
          int lowest;
          lowest = 0;
          while (!(flag_halves[lowest] || flag_pair[lowest])) lowest++;
          phase_events++;
          set_event(EV_PHASE, lowest, {flag_pair, flag_halves});
        end
      end
    end

    // New pair
    for (int n = 0; n < 8; n++) begin
      lfsr = lfsr_step(lfsr);
    end
    sign = lfsr[7:0];

    plus_cost  = 0;
    minus_cost = 0;
    for (int c = 0; c < 8; c++) begin
      if (sign[c]) plus_cost += cost_code[c];
      else minus_cost += cost_code[c];
    end
    spread     = min_long(65535, (plus_cost > minus_cost) ? plus_cost : minus_cost);
    half_delta = !(spread * delta <= headroom - level_cost);
    delta_pair = half_delta ? max_int(1, delta >> 1) : delta;

    entry = entry_of_top(base, hi_fault);
    if (hi_fault > 0 && job_cfg.entry_of(hi_fault) == entry) begin
      int high;
      high = 0;
      for (int c = 0; c < 8; c++) high = max_int(high, base[c]);
      if (job_cfg.entry_of(high) < entry) fault_entries++;
    end
    for (int c = 0; c < 8; c++) begin
      int high;
      int low;
      high = min_int(f_hi[c], job_cfg.entry_top(entry));
      low  = job_cfg.f_lo;
      if (base[c] >= job_cfg.entry_low(entry)) begin
        low = max_int(low, job_cfg.entry_low(entry));
      end
      pair_base[c]     = base[c];
      up_code[c]       = max_int(low, min_int(base[c] + delta_pair, high));
      down_code[c]     = max_int(low, min_int(base[c] - delta_pair, high));
      request[c]       = sign[c] ? up_code[c] : down_code[c];
      minus_request[c] = sign[c] ? down_code[c] : up_code[c];
    end

    if (pair_ended) begin
      for (int c = 0; c < 8; c++) begin
        record.base_after[c] = base[c];
        record.step[c]       = step[c];
        record.gt[c]         = gt[c];
        record.gp[c]         = gp[c];
      end
      record.half_delta = half_delta;
      record.delta_next = delta_pair;
      records.push_back(record);
    end
    last_record = record;

    pair_starts++;
    skipped       = 0;
    left_out      = 0;
    rail_bad      = 1'b0;
    pair_active   = 1'b1;
    in_pair       = 1'b1;
    half          = 1'b0;
    commit_inside = 1'b0;
    settle_done   = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // Register images
  // --------------------------------------------------------------------------
  function bit [31:0] base_word(int half_index);
    bit [31:0] value;
    for (int n = 0; n < 4; n++) begin
      value[8*n+:8] = base[4*half_index+n][7:0];
    end
    return value;
  endfunction

  function bit [31:0] step_word();
    bit [31:0] value;
    for (int c = 0; c < 8; c++) begin
      value[4*c+:4] = step[c][3:0];
    end
    return value;
  endfunction

  function bit [31:0] status_word();
    return {parked, skipped, discarded, sign};
  endfunction

  function bit [31:0] pairs_word();
    bit [31:0] value;
    value        = 0;
    value[15:0]  = pairs[15:0];
    value[16]    = pair_active;
    value[17]    = budget_cut;
    value[18]    = half_delta;
    value[28:24] = entry[4:0];
    return value;
  endfunction

  function bit [31:0] gradient_word(bit power, int pair_index);
    int even;
    int odd;
    even = power ? gp[2*pair_index] : gt[2*pair_index];
    odd  = power ? gp[2*pair_index+1] : gt[2*pair_index+1];
    return {odd[15:0], even[15:0]};
  endfunction
endclass
