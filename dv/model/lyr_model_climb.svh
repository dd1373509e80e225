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

  // Register reset values
  function new();
    mode         = 0;
    delta        = 4;
    step_min     = 1;
    step_max     = 8;
    filt_k       = 2;
    rail_shift   = 0;
    kappa        = 'h04;
    seed         = 'hACE1;
    settle_us    = 5;
    t_shift      = 0;
    p_shift      = 0;
    phase_thr    = 'h10;
    dead_band    = 0;
    lambda_shift = 8;
    for (int c = 0; c < 8; c++) begin
      fmax[c] = 255;
    end
    f_lo = 1;
    top  = 1;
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

  // Cluster limits from the compute table and its guard
  function void set_limits(int vcode[32], int fcode[32], int ll_guard);
    f_lo = (fcode[0] == 0) ? 1 : fcode[0];
    top  = f_lo;
    for (int i = 0; i < 32; i++) begin
      if (vcode[i] + ll_guard <= 255) begin
        top = fcode[i];
      end
    end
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
  bit [7:0]    clk_busy;
  bit [7:0]    clk_fault;
  int          limit_ceiling;
  bit          ceil_active;
  int          headroom;
  int          i_headroom;
  int          therm_ceiling [8];
  bit          oc_active;
  int          oc_ceiling;
  int          lambda;

  function new();
    cfg = new();
    for (int c = 0; c < 8; c++) begin
      work[c]          = 0;
      cluster_pwr[c]   = 0;
      grant[c]         = 0;
      fcode_ack[c]     = 0;
      therm_ceiling[c] = 255;
    end
    limit_ceiling = 255;
    ceil_active   = 1'b0;
    headroom      = 0;
    i_headroom    = 0;
    oc_ceiling    = 255;
    lambda        = 0;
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
  bit       up_gate;
  bit [7:0] pulled_down;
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
  localparam int COMPUTE_CYCLES = 388;
  localparam int WRITE_FIRST = 163;
  localparam int WRITE_SPACING = 32;
  localparam int DIR_NONE = 0;

  // Visible state
  int       request      [8];
  int       base         [8];
  int       step         [8];
  int       gt           [8];
  int       gp           [8];
  bit [7:0] sign;
  bit [7:0] discarded;
  bit [7:0] skipped;
  bit       pair_active;
  int       pairs;
  int       discard_count;
  int       irq_count;

  // Internal state
  bit       running;
  int       lfsr;
  int       last_dir     [8];
  bit       ref_valid    [8];
  longint   ref_mean     [8];
  int       ref_base     [8];
  int       pair_base    [8];
  int       up_code      [8];
  int       down_code    [8];
  int       plus_request [8];
  int       minus_request[8];
  bit       in_pair;
  bit       half;
  bit       commit_inside;
  bit [7:0] left_out;
  int       since_mid;

  // Measurement
  bit       settle_done;
  bit       in_window;
  int       us_in_epoch;
  bit       work_loaded;
  bit [31:0] work_prev   [8];
  longint   work_sum     [2][8];
  longint   power_sum    [2][8];
  longint   rail_sum     [2];

  // Pair-end computation
  bit       computing;
  int       compute_age;
  bit       pair_ended;
  bit       commit_at_end;
  bit       up_gate;
  climb_config job_cfg;
  int       ceiling      [8];
  int       f_hi         [8];
  int       next_base    [8];
  int       next_step    [8];
  int       next_gt      [8];
  int       next_gp      [8];
  bit [7:0] next_discarded;
  bit       next_counts;
  bit       next_discard;
  bit [7:0] job_sign;
  longint   job_work     [2][8];
  longint   job_power    [2][8];
  longint   job_rail     [2];
  bit [7:0] job_left_out;
  bit       job_commit_inside;
  int       job_base     [8];
  int       job_up       [8];
  int       job_down     [8];
  int       write_mask;

  // Trace for the tests
  climb_pair_record records [$];
  climb_pair_record last_record;
  int       starts;
  int       settle_points;
  int       halves_without_settle;
  int       phase_events;
  int       discard_events;
  int       skip_events;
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
      ref_valid[c] = 1'b0;
      ref_mean[c]  = 0;
      ref_base[c]  = 0;
      work_prev[c] = 0;
    end
    sign          = 0;
    discarded     = 0;
    skipped       = 0;
    pair_active   = 1'b0;
    in_pair       = 1'b0;
    pairs         = 0;
    discard_count = 0;
    irq_count     = 0;
    running       = 1'b0;
    lfsr          = 1;
    computing     = 1'b0;
    compute_age   = 0;
    settle_done   = 1'b0;
    in_window     = 1'b0;
    us_in_epoch   = 0;
    work_loaded   = 1'b0;
    half          = 1'b0;
    commit_inside = 1'b0;
    left_out      = 0;
    since_mid     = 2;
    starts        = 0;
    settle_points = 0;
    halves_without_settle = 0;
    phase_events  = 0;
    discard_events = 0;
    skip_events   = 0;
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

  static function int lfsr_step(int x);
    return (x >> 1) ^ ((x & 1) ? 'hB400 : 0);
  endfunction

  // Band test of section 14.5.1 on two sums and their codes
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

  function int clamp_code(int x, int c);
    return max_int(job_cfg.f_lo, min_int(x, f_hi[c]));
  endfunction

  function void clear_sums(int h);
    for (int c = 0; c < 8; c++) begin
      work_sum[h][c]  = 0;
      power_sum[h][c] = 0;
    end
    rail_sum[h] = 0;
  endfunction

  // --------------------------------------------------------------------------
  // One cycle. Values set here are what the climber shows from the next cycle.
  // --------------------------------------------------------------------------
  function void clock(climb_inputs in);
    bit run_now;
    bit pair_tick;
    bit mid_tick;
    bit busy;
    bit [31:0] delta_work;

    run_now   = in.enable && in.running && !in.safe_active &&
                (in.cfg.mode == 1 || in.cfg.mode == 2);
    pair_tick = in.epoch_tick && !in.pair_phase;
    mid_tick  = in.epoch_tick && in.pair_phase;

    // Stop: pair and computation abandoned
    if (!run_now) begin
      if (running) begin
        computing   = 1'b0;
        in_pair     = 1'b0;
        pair_active = 1'b0;
        work_loaded = 1'b0;
        in_window   = 1'b0;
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
    busy = computing;
    if (computing) begin
      compute_age++;
      if (compute_age == 1) begin
        sample_job(in);
      end
      if (compute_age == 4) begin
        job_cfg.lambda_shift = in.cfg.lambda_shift;
        compute(in.lambda);
      end
      for (int c = 0; c < 8; c++) begin
        if (compute_age == WRITE_FIRST + WRITE_SPACING * c && compute_age >= 4) begin
          write_cluster(c);
        end
      end
      if (compute_age == COMPUTE_CYCLES) begin
        finish_computation();
      end
    end

    // Power sums
    if (in.rail_valid && in_window) begin
      for (int c = 0; c < 8; c++) begin
        power_sum[half][c] += in.cluster_pwr[c];
      end
      rail_sum[half] += in.rail_est;
    end

    // Work sums and settle point
    if (in.us_tick) begin
      if (in_window && work_loaded) begin
        for (int c = 0; c < 8; c++) begin
          delta_work = in.work[c] - work_prev[c];
          work_sum[half][c] += longint'(delta_work);
        end
      end
      for (int c = 0; c < 8; c++) begin
        work_prev[c] = in.work[c];
      end
      work_loaded = 1'b1;

      if (in.epoch_tick) begin
        end_half(in);
        us_in_epoch = 0;
        settle_done = 1'b0;
      end else begin
        us_in_epoch++;
        if (!settle_done && !busy && in_pair &&
            us_in_epoch >= max_int(1, in.cfg.settle_us)) begin
          settle_point(in);
        end
      end
    end else if (in.epoch_tick) begin
      end_half(in);
      us_in_epoch = 0;
      settle_done = 1'b0;
    end

    // Mid tick: the − half
    if (mid_tick && in_pair) begin
      half      = 1'b1;
      since_mid = 0;
      if (in.commit) begin
        commit_inside = 1'b1;
      end
      for (int c = 0; c < 8; c++) begin
        request[c] = minus_request[c];
      end
    end

    // Pair tick: the pair ends and a computation starts
    if (pair_tick && !computing) begin
      pair_ended    = in_pair;
      commit_at_end = in.commit;
      job_sign      = sign;
      job_left_out  = left_out;
      job_commit_inside = commit_inside;
      for (int c = 0; c < 8; c++) begin
        job_base[c] = pair_base[c];
        job_up[c]   = up_code[c];
        job_down[c] = down_code[c];
        for (int h = 0; h < 2; h++) begin
          job_work[h][c]  = work_sum[h][c];
          job_power[h][c] = power_sum[h][c];
        end
      end
      job_rail[0] = rail_sum[0];
      job_rail[1] = rail_sum[1];
      in_pair     = 1'b0;
      in_window   = 1'b0;
      computing   = 1'b1;
      compute_age = 0;
      write_mask  = 0;
    end
  endfunction

  // Values that the window of the ending half still takes at the tick were
  // added above, so the window closes here
  function void end_half(climb_inputs in);
    if (in_pair && !settle_done) begin
      halves_without_settle++;
      left_out = 8'hFF;
      skipped  = 8'hFF;
      skip_events++;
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
    end
    left_out |= out;
    skipped  |= out;
    clear_sums(half);
    in_window = 1'b1;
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
      step[c]      = k_min;
      last_dir[c]  = DIR_NONE;
      ref_valid[c] = 1'b0;
      pair_base[c] = in.grant[c];
    end
    lfsr          = (in.cfg.seed == 0) ? 1 : in.cfg.seed;
    sign          = 0;
    discarded     = 0;
    skipped       = 0;
    pair_active   = 1'b0;
    in_pair       = 1'b0;
    computing     = 1'b0;
    in_window     = 1'b0;
    settle_done   = 1'b1;
    work_loaded   = 1'b0;
    commit_inside = 1'b0;
    left_out      = 0;
  endfunction

  // --------------------------------------------------------------------------
  // Pair-end computation
  // --------------------------------------------------------------------------
  function void sample_job(climb_inputs in);
    int oc;
    job_cfg = in.cfg.copy();
    oc      = in.oc_active ? in.oc_ceiling : 255;
    up_gate = in.ceil_active || in.headroom < 0 || in.i_headroom < 0;
    if (in.commit) begin
      commit_at_end = 1'b1;
    end
    for (int c = 0; c < 8; c++) begin
      f_hi[c]    = min_int(job_cfg.fmax[c], job_cfg.top);
      ceiling[c] = min_int(min_int(in.limit_ceiling, in.therm_ceiling[c]),
                           min_int(oc, job_cfg.fmax[c]));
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

  function void compute(int lambda);
    climb_pair_record record;
    bit [7:0] measured;
    bit [7:0] flag_halves;
    bit [7:0] flag_pair;
    bit       any_flag;
    longint   t_u   [8];
    longint   t_d   [8];
    longint   p_u   [8];
    longint   p_d   [8];
    longint   r_u   [8];
    longint   r_d   [8];
    int       f_u   [8];
    int       f_d   [8];
    int       move;
    int       k;
    int       k_min;
    int       k_max;
    int       delta;
    int       theta;
    bit       effic;

    record        = new();
    record.number = pairs + 1;
    record.ran    = pair_ended;
    record.sign   = job_sign;
    record.lambda = lambda;
    record.mode   = job_cfg.mode;
    record.commit_inside = job_commit_inside;
    record.skipped = job_left_out;
    record.up_gate = up_gate;

    k_min = max_int(1, job_cfg.step_min);
    k_max = max_int(k_min, job_cfg.step_max);
    delta = (job_cfg.delta == 0) ? 1 : job_cfg.delta;
    theta = job_cfg.phase_thr;
    effic = (job_cfg.mode == 2);

    measured    = 0;
    flag_halves = 0;
    flag_pair   = 0;
    for (int c = 0; c < 8; c++) begin
      next_gt[c]   = gt[c];
      next_gp[c]   = gp[c];
      next_step[c] = step[c];
      record.base_before[c] = base[c];
      record.dir_filt[c] = 0;
      record.dir_raw[c]  = 0;
      record.up_code[c]   = job_up[c];
      record.down_code[c] = job_down[c];
      if (job_sign[c]) begin
        t_u[c] = job_work[0][c];
        t_d[c] = job_work[1][c];
        p_u[c] = job_power[0][c];
        p_d[c] = job_power[1][c];
        r_u[c] = job_rail[0];
        r_d[c] = job_rail[1];
      end else begin
        t_u[c] = job_work[1][c];
        t_d[c] = job_work[0][c];
        p_u[c] = job_power[1][c];
        p_d[c] = job_power[0][c];
        r_u[c] = job_rail[1];
        r_d[c] = job_rail[0];
      end
      f_u[c] = job_up[c];
      f_d[c] = job_down[c];
      record.t_up[c]   = t_u[c];
      record.t_down[c] = t_d[c];
      if (pair_ended && !job_left_out[c] && !job_commit_inside) begin
        measured[c] = 1'b1;
      end
    end

    // Phase-change tests
    for (int c = 0; c < 8; c++) begin
      longint mean;
      bit     present_high;
      if (!measured[c]) continue;
      flag_halves[c] = band_flag(t_u[c], t_d[c], f_u[c], f_d[c], theta);
      if (ref_valid[c]) begin
        mean = t_u[c] + t_d[c];
        present_high = (job_base[c] >= ref_base[c]);
        if (present_high) begin
          flag_pair[c] = band_flag(mean, ref_mean[c], job_base[c], ref_base[c], theta);
        end else begin
          flag_pair[c] = band_flag(ref_mean[c], mean, ref_base[c], job_base[c], theta);
        end
      end
    end
    any_flag = ((flag_halves | flag_pair) != 0);

    // Gradients, step rule, step size and base
    for (int c = 0; c < 8; c++) begin
      longint d_t;
      longint d_p;
      longint d_q;
      longint p_term;
      int     g_t;
      int     g_p;
      int     dir_f;
      int     dir_r;
      bit     use_effic;
      longint t_e;
      longint p_e;
      int     n;
      longint a;
      longint z;

      move = 0;
      if (measured[c] && !flag_halves[c] && !flag_pair[c]) begin
        d_t    = t_u[c] - t_d[c];
        d_p    = p_u[c] - p_d[c];
        d_q    = (r_u[c] - r_d[c]) - d_p;
        p_term = any_flag ? d_p : d_p + (d_q >>> job_cfg.rail_shift);
        g_t    = sat16(d_t >>> job_cfg.t_shift);
        g_p    = sat16(p_term >>> job_cfg.p_shift);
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

        // Elastic cluster steps up
        if (effic) begin
          bit below;
          n     = norm_shift(t_u[c] | t_d[c]);
          a     = t_u[c] >> n;
          z     = t_d[c] >> n;
          below = (64 * (a - z) * longint'(f_u[c] + f_d[c]) <
                   (a + z) * (longint'(job_cfg.kappa) * longint'(f_u[c] - f_d[c])));
          if (!below) begin
            dir_f = 1;
            dir_r = 1;
          end
        end

        // Step-up gate
        if (up_gate && dir_f > 0) dir_f = 0;
        record.dir_filt[c] = dir_f;
        record.dir_raw[c]  = dir_r;

        if (dir_f != 0) begin
          k = step[c];
          if (last_dir[c] != DIR_NONE && dir_f != last_dir[c]) begin
            k = k >> 1;
          end else if (last_dir[c] != DIR_NONE && dir_f == last_dir[c] && dir_r == dir_f) begin
            k = 2 * k;
          end
          k = max_int(k_min, min_int(k, k_max));
          next_step[c] = k;
          last_dir[c]  = dir_f;
          move         = dir_f * k * delta;
        end

        ref_mean[c]  = t_u[c] + t_d[c];
        ref_base[c]  = job_base[c];
        ref_valid[c] = !commit_at_end;
      end else begin
        ref_valid[c] = 1'b0;
      end
      next_base[c] = max_int(job_cfg.f_lo, min_int(min_int(base[c] + move, f_hi[c]), ceiling[c]));

      // A limit, not the step, set the base, so the step history restarts
      if (next_base[c] < base[c] + move) begin
        next_step[c] = k_min;
        last_dir[c]  = DIR_NONE;
        record.pulled_down[c] = 1'b1;
      end
    end

    next_discarded = job_commit_inside ? 8'hFF : (flag_halves | flag_pair);
    next_counts    = pair_ended;
    next_discard   = pair_ended && (job_commit_inside || any_flag);

    record.measured       = measured;
    record.flagged_halves = flag_halves;
    record.flagged_pair   = flag_pair;
    for (int c = 0; c < 8; c++) begin
      record.base_after[c] = next_base[c];
      record.step[c]       = next_step[c];
      record.gt[c]         = next_gt[c];
      record.gp[c]         = next_gp[c];
    end
    last_record = record;
  endfunction

  function void write_cluster(int c);
    gt[c]   = next_gt[c];
    gp[c]   = next_gp[c];
    step[c] = next_step[c];
    base[c] = next_base[c];
    write_mask |= (1 << c);
  endfunction

  // Counts, status and the new pair at E + 388
  function void finish_computation();
    int delta;
    computing = 1'b0;
    if (next_counts) begin
      if (pairs < 'hFFFF) pairs++;
      discarded = next_discarded;
      if (next_discard) begin
        if (discard_count < 'hFFFF) discard_count++;
        irq_count++;
        if (job_commit_inside) discard_events++;
        else phase_events++;
      end
      records.push_back(last_record);
    end

    delta = (job_cfg.delta == 0) ? 1 : job_cfg.delta;
    for (int n = 0; n < 8; n++) begin
      lfsr = lfsr_step(lfsr);
    end
    sign = lfsr[7:0];
    for (int c = 0; c < 8; c++) begin
      pair_base[c] = base[c];
      up_code[c]   = clamp_code(base[c] + delta, c);
      down_code[c] = clamp_code(base[c] - delta, c);
      plus_request[c]  = sign[c] ? up_code[c] : down_code[c];
      minus_request[c] = sign[c] ? down_code[c] : up_code[c];
      request[c] = plus_request[c];
    end
    skipped       = 0;
    left_out      = 0;
    pair_active   = 1'b1;
    in_pair       = 1'b1;
    half          = 1'b0;
    commit_inside = 1'b0;
    settle_done   = 1'b0;
    clear_sums(0);
    clear_sums(1);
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
    return {7'h0, pair_active, skipped, discarded, sign};
  endfunction

  function bit [31:0] gradient_word(bit power, int pair_index);
    int even;
    int odd;
    even = power ? gp[2*pair_index] : gt[2*pair_index];
    odd  = power ? gp[2*pair_index+1] : gt[2*pair_index+1];
    return {odd[15:0], even[15:0]};
  endfunction
endclass
