// ============================================================================
// lyr_model_power.svh : telemetry and limiter reference model
// ============================================================================

// ----------------------------------------------------------------------------
// Configuration seen by telemetry and the limiter
// ----------------------------------------------------------------------------
class power_config;
  int mode;
  int gain         [2];
  int stale_us;
  int oc_fcode;
  int oc_hold_us;
  int limit        [3];
  int guard        [3];
  int alpha        [3];
  int shift        [3];
  int ilimit;
  int iguard;
  int lambda_shift;
  int lambda_min;
  int lambda_max;
  int lambda_span;
  int lambda_move;
  int step_shift;
  int step_max;
  int rise_us;
  int ceil_floor;
  int fall_us;

  // Register reset values
  function new();
    mode       = 0;
    gain[0]    = 'h4000;
    gain[1]    = 'h4000;
    stale_us   = 'h4;
    oc_fcode   = 'h20;
    oc_hold_us = 'h8;
    for (int w = 0; w < 3; w++) begin
      limit[w] = 'h3FFFF;
      guard[w] = 0;
    end
    alpha[0]     = 'h051F;
    alpha[1]     = 'h028F;
    alpha[2]     = 'h0106;
    shift[0]     = 0;
    shift[1]     = 2;
    shift[2]     = 8;
    ilimit       = 'hFFF;
    iguard       = 0;
    lambda_shift = 3;
    lambda_min   = 0;
    lambda_max   = 'hFFFF;
    lambda_span  = 3;
    lambda_move  = 'h80;
    step_shift   = 4;
    step_max     = 8;
    rise_us      = 4;
    ceil_floor   = 'h10;
    fall_us      = 4;
  endfunction

  function power_config copy();
    power_config other;
    other              = new();
    other.mode         = mode;
    other.gain         = gain;
    other.stale_us     = stale_us;
    other.oc_fcode     = oc_fcode;
    other.oc_hold_us   = oc_hold_us;
    other.limit        = limit;
    other.guard        = guard;
    other.alpha        = alpha;
    other.shift        = shift;
    other.ilimit       = ilimit;
    other.iguard       = iguard;
    other.lambda_shift = lambda_shift;
    other.lambda_min   = lambda_min;
    other.lambda_max   = lambda_max;
    other.lambda_span  = lambda_span;
    other.lambda_move  = lambda_move;
    other.step_shift   = step_shift;
    other.step_max     = step_max;
    other.rise_us      = rise_us;
    other.ceil_floor   = ceil_floor;
    other.fall_us      = fall_us;
    return other;
  endfunction

  // Register images, in the layout of the register map
  function bit [31:0] telem_gain_word();
    return {gain[1][15:0], gain[0][15:0]};
  endfunction

  function bit [31:0] telem_cfg_word();
    return {8'h0, oc_hold_us[7:0], oc_fcode[7:0], stale_us[7:0]};
  endfunction

  function bit [31:0] guard01_word();
    return {guard[1][15:0], guard[0][15:0]};
  endfunction

  function bit [31:0] alpha01_word();
    return {alpha[1][15:0], alpha[0][15:0]};
  endfunction

  function bit [31:0] wshift_word();
    return {20'h0, shift[2][3:0], shift[1][3:0], shift[0][3:0]};
  endfunction

  function bit [31:0] ilimit_word();
    return {4'h0, iguard[11:0], 4'h0, ilimit[11:0]};
  endfunction

  function bit [31:0] lambda_range_word();
    return {lambda_max[15:0], lambda_min[15:0]};
  endfunction

  function bit [31:0] lambda_adapt_word();
    return {lambda_move[15:0], 12'h0, lambda_span[3:0]};
  endfunction

  function bit [31:0] ceil_cfg_word();
    return {fall_us[7:0], ceil_floor[7:0], rise_us[7:0], step_max[3:0], step_shift[3:0]};
  endfunction
endclass

// ----------------------------------------------------------------------------
// Telemetry and limiter state, stepped once per clock cycle
// ----------------------------------------------------------------------------
class power_model;
  localparam int PWR_MAX = (1 << 18) - 1;
  localparam int NO_LIMIT = 255;
  localparam int SHIFT_MAX = 10;
  localparam int HELD_DELAY = 13;
  localparam int FRACTION_BITS = 8;
  localparam int COUNT_MAX = 255;
  localparam int MODE_THERMAL_ONLY = 3;

  power_config cfg;
  power_config staged;
  bit          commit_waiting;
  bit          enabled;

  // Telemetry
  int          v_hist         [2] [3];
  int          i_hist         [2] [3];
  int          since_stale    [2];
  bit          median_due     [2];
  int          v_med          [2];
  int          i_med          [2];
  bit          stale          [2];
  int          stale_count    [2];
  int          rail_pwr       [2];
  bit          power_due;
  int          snap_v         [2];
  int          snap_i         [2];
  int          stale_events   [2];
  int          edge_moves     [2];
  int          tick_moves     [2];
  bit          tick_sample    [2];

  // Limiter
  int          total_pwr;
  longint      acc            [3];
  int          count          [3];
  int          window         [3];
  longint      window_state   [3];
  longint      i_acc;
  int          i_count;
  int          count_at_commit [3];
  int          i_filt;
  longint      i_filt_state;
  int          headroom;
  int          tightest;
  int          lambda;
  int          lambda_strobes;
  int          lambda_drops;

  // Sign history of λ's error
  int          extra_shift;
  bit          last_negative;
  bit          sign_valid;
  bit          history_clear_due;
  int          move_extra;

  // Ceiling cut since the last strobe or held cycle
  bit          cut_flag;
  bit          ceiling_in_cycle;
  bit          ceiling_next;
  int          lambda_cut_holds;

  // Strobe taken in cycle S, and its move formed in S + 1
  bit          taken_valid;
  bit          taken_cut;
  longint      taken_error;
  longint      taken_ask_max;
  int          taken_shift;
  int          taken_span;
  int          taken_bound;
  int          taken_low;
  int          taken_high;
  bit          move_valid;
  longint      move_value;
  int          move_low;
  int          move_high;

  // Ceiling channels: three windows and the current
  int          overshoot      [4];
  bit          hot            [4];
  bit          over           [4];
  int          excess;
  bit          any_hot;
  bit          any_over;
  bit          fell;

  // Ceiling and price. The tests set the highest held code and the
  // climber's price strobe before every clock().
  int          highest_grant;
  int          highest_held;
  bit          climbing;
  bit          price_valid;
  int          price_asks;
  int          price_ask_max;
  int          price_room;
  int          ceiling_wait;
  int          ceiling;
  bit          ceil_active;
  int          rise_count;
  int          since_fall;
  int          activations;
  int          releases;
  int          on_ceiling;
  int          off_ceiling;

  // Overcurrent ceiling
  bit          oc_reg         [2];
  int          oc_hold;
  bit          oc_active;

  function new();
    cfg    = new();
    staged = null;
    reset();
  endfunction

  function void reset();
    for (int r = 0; r < 2; r++) begin
      for (int k = 0; k < 3; k++) begin
        v_hist[r][k] = 0;
        i_hist[r][k] = 0;
      end
      since_stale[r]  = 0;
      median_due[r]   = 1'b0;
      v_med[r]        = 0;
      i_med[r]        = 0;
      stale[r]        = 1'b1;
      stale_count[r]  = 0;
      rail_pwr[r]     = 0;
      snap_v[r]       = 0;
      snap_i[r]       = 0;
      stale_events[r] = 0;
      edge_moves[r]   = 0;
      tick_moves[r]   = 0;
      tick_sample[r]  = 1'b0;
    end
    for (int w = 0; w < 3; w++) begin
      acc[w]             = 0;
      count[w]           = 0;
      count_at_commit[w] = 0;
      window[w]          = 0;
      window_state[w]    = 0;
    end
    for (int n = 0; n < 4; n++) begin
      overshoot[n] = 0;
      hot[n]       = 1'b0;
      over[n]      = 1'b0;
    end
    for (int r = 0; r < 2; r++) begin
      oc_reg[r] = 1'b0;
    end
    oc_hold        = 0;
    oc_active      = 1'b0;
    highest_grant  = NO_LIMIT;
    highest_held   = 0;
    climbing       = 1'b0;
    price_valid    = 1'b0;
    price_asks     = 0;
    price_ask_max  = 0;
    price_room     = 0;
    ceiling_wait   = 0;
    ceiling        = NO_LIMIT;
    ceil_active    = 1'b0;
    rise_count     = 0;
    since_fall     = 0;
    activations    = 0;
    releases       = 0;
    on_ceiling     = NO_LIMIT;
    off_ceiling    = NO_LIMIT;
    fell           = 1'b0;
    power_due      = 1'b0;
    total_pwr      = 0;
    i_acc          = 0;
    i_count        = 0;
    i_filt         = 0;
    i_filt_state   = 0;
    lambda         = 0;
    lambda_strobes = 0;
    lambda_drops   = 0;
    taken_valid    = 1'b0;
    taken_cut      = 1'b0;
    move_valid     = 1'b0;
    history_clear_due = 1'b0;
    cut_flag       = 1'b0;
    ceiling_in_cycle = 1'b0;
    ceiling_next   = 1'b0;
    lambda_cut_holds = 0;
    move_extra     = 0;
    clear_history();
    enabled        = 1'b0;
    commit_waiting = 1'b0;
    cfg            = new();
    update_headroom();
  endfunction

  // A commit written by the test; it lands on the next epoch tick
  function void stage(power_config next);
    staged         = next.copy();
    commit_waiting = 1'b1;
  endfunction

  // Thermal-only grants do not use the ceiling, so it is left idle there
  function bit ceiling_evaluated();
    return enabled && cfg.mode != MODE_THERMAL_ONLY;
  endfunction

  function void set_enabled(bit value);
    enabled = value;
    if (!enabled) begin
      lambda = cfg.lambda_min;
      clear_history();
      drop_strobes();
      release_ceiling();
    end
  endfunction

  // --------------------------------------------------------------------------
  // Telemetry
  // --------------------------------------------------------------------------
  static function int median3(int a, int b, int c);
    if ((a <= b && b <= c) || (c <= b && b <= a)) return b;
    if ((b <= a && a <= c) || (c <= a && a <= b)) return a;
    return c;
  endfunction

  static function int power_of(int v, int i, int gain);
    longint product;
    product = (longint'(v) * longint'(i)) >> 8;
    product = (product * longint'(gain)) >> 16;
    return int'(product & 64'hFFFF);
  endfunction

  // Sample, tick and stale handling of one cycle. The medians of a sample in
  // the cycle before the tick are formed first, so the snapshot holds that
  // sample and not one in the tick cycle itself.
  function void clock(bit us_tick, bit epoch_tick, bit [1:0] valid, int v_code[2], int i_code[2],
                      bit [1:0] oc_alert);
    int stale_limit;
    int prior_power;
    stale_limit = (cfg.stale_us == 0) ? 1 : cfg.stale_us;

    // The limiter shows the model's ceiling state two cycles later
    ceiling_in_cycle = ceiling_next;
    ceiling_next     = ceil_active;

    // Ceiling of the last power valid, with the held codes of V + 13
    if (ceiling_wait > 0) begin
      ceiling_wait--;
      if (ceiling_wait == 0) begin
        ceiling_step();
      end
    end

    // Overcurrent hold counts ticks once the registered alert is low
    if (us_tick && !oc_reg[0] && oc_hold > 0) begin
      oc_hold--;
    end
    for (int r = 0; r < 2; r++) begin
      oc_reg[r] = oc_alert[r];
    end
    if (oc_reg[0]) begin
      oc_hold = cfg.oc_hold_us;
    end
    oc_active = oc_reg[0] || oc_hold > 0;

    // Medians of the last cycle's samples
    for (int r = 0; r < 2; r++) begin
      prior_power = power_of(v_med[r], i_med[r], cfg.gain[r]);
      if (median_due[r]) begin
        v_med[r]      = median3(v_hist[r][0], v_hist[r][1], v_hist[r][2]);
        i_med[r]      = median3(i_hist[r][0], i_hist[r][1], i_hist[r][2]);
        median_due[r] = 1'b0;
      end

      // Snapshots that a sample next to the tick decides
      if (us_tick && power_of(v_med[r], i_med[r], cfg.gain[r]) != prior_power) begin
        edge_moves[r]++;
      end
      if (tick_sample[r] && power_of(v_med[r], i_med[r], cfg.gain[r]) != prior_power) begin
        tick_moves[r]++;
      end
      tick_sample[r] = 1'b0;
    end

    // Tick snapshot
    if (us_tick) begin
      for (int r = 0; r < 2; r++) begin
        snap_v[r] = v_med[r];
        snap_i[r] = i_med[r];
      end
      power_due = 1'b1;
    end

    update_lambda();
    if (epoch_tick && commit_waiting) begin
      cfg               = staged;
      commit_waiting    = 1'b0;
      history_clear_due = 1'b1;
      restart_windows();
      if (!ceiling_evaluated()) begin
        release_ceiling();
      end
    end

    for (int r = 0; r < 2; r++) begin
      if (valid[r]) begin
        v_hist[r][2] = v_hist[r][1];
        v_hist[r][1] = v_hist[r][0];
        v_hist[r][0] = v_code[r];
        i_hist[r][2] = i_hist[r][1];
        i_hist[r][1] = i_hist[r][0];
        i_hist[r][0] = i_code[r];
        if (since_stale[r] < 3) begin
          since_stale[r]++;
        end
        if (since_stale[r] >= 3) begin
          median_due[r]  = 1'b1;
          tick_sample[r] = us_tick;
        end
        if (stale[r] && since_stale[r] >= 3) begin
          stale[r] = 1'b0;
          stale_events[r]++;
        end
        stale_count[r] = 0;
      end else if (us_tick) begin
        if (stale_count[r] < 255) begin
          stale_count[r]++;
        end
        if (!stale[r] && stale_count[r] >= stale_limit) begin
          stale[r]       = 1'b1;
          since_stale[r] = 0;
          stale_events[r]++;
        end
      end
    end
  endfunction

  // Rail powers of the last tick snapshot, taken when the controller shows
  // its power valid
  function void power_valid();
    for (int r = 0; r < 2; r++) begin
      rail_pwr[r] = power_of(snap_v[r], snap_i[r], cfg.gain[r]);
    end
    power_due = 1'b0;
    limiter_step();
  endfunction

  // --------------------------------------------------------------------------
  // Limiter
  // --------------------------------------------------------------------------
  // State with fraction bits, rounded up so that it reaches a steady mean
  static function longint ewma(longint state, int m, int alpha);
    longint d;
    longint q;
    d = (longint'(m) <<< FRACTION_BITS) - state;
    q = (longint'(alpha) * ((d < 0) ? -d : d) + 64'd65535) >> 16;
    return (d >= 0) ? state + q : state - q;
  endfunction

  function int clamp_shift(int s);
    return (s > SHIFT_MAX) ? SHIFT_MAX : s;
  endfunction

  function void update_headroom();
    int room;
    headroom = cfg.limit[0] - window[0];
    tightest = 0;
    for (int w = 1; w < 3; w++) begin
      room = cfg.limit[w] - window[w];
      if (room < headroom) begin
        headroom = room;
        tightest = w;
      end
    end
  endfunction

  // The power of the commit's own microsecond opens the new interval
  function void restart_windows();
    for (int w = 0; w < 3; w++) begin
      count_at_commit[w] = count[w];
      acc[w]             = 0;
      count[w]           = 0;
    end
    i_acc   = 0;
    i_count = 0;
  endfunction

  function void limiter_step();
    int s;
    int sum;
    sum       = rail_pwr[0] + rail_pwr[1];
    total_pwr = (sum > PWR_MAX) ? PWR_MAX : sum;

    for (int w = 0; w < 3; w++) begin
      s = clamp_shift(cfg.shift[w]);
      acc[w] += longint'(total_pwr);
      count[w]++;
      if (count[w] >= (1 << s)) begin
        window_state[w] = ewma(window_state[w], int'(acc[w] >> s), cfg.alpha[w]);
        window[w]       = int'(window_state[w] >>> FRACTION_BITS);
        acc[w]    = 0;
        count[w]  = 0;
      end
    end

    s = clamp_shift(cfg.shift[0]);
    i_acc += longint'(snap_i[0]);
    i_count++;
    if (i_count >= (1 << s)) begin
      i_filt_state = ewma(i_filt_state, int'(i_acc >> s), cfg.alpha[0]);
      i_filt       = int'(i_filt_state >>> FRACTION_BITS);
      i_acc   = 0;
      i_count = 0;
    end

    update_headroom();
    evaluate_channels();
    ceiling_wait = HELD_DELAY;
  endfunction

  // Move of one strobe: the error shifted by the base and extra shifts,
  // within ±bound unless the bound is 0
  static function longint lambda_move(longint error_value, int shift, int bound);
    longint move;
    move = error_value >>> shift;
    if (bound != 0) begin
      if (move > longint'(bound)) move = longint'(bound);
      if (move < -longint'(bound)) move = -longint'(bound);
    end
    return move;
  endfunction

  // The lower clamp is applied first, so an empty range gives LAMBDA_MAX
  static function int lambda_clamp(longint value, int low, int high);
    if (value < longint'(low)) value = longint'(low);
    if (value > longint'(high)) value = longint'(high);
    return int'(value);
  endfunction

  static function longint magnitude(longint value);
    return (value < 0) ? -value : value;
  endfunction

  // Extra shift after an error: 0 past the largest single ask, one more on a
  // sign change, one less on a repeat, unchanged with no valid sign
  static function int next_extra_shift(longint error_value, longint ask_max, int extra,
                                       bit negative, bit valid, int span);
    if (magnitude(error_value) > ask_max) return 0;
    if (!valid) return extra;
    if ((error_value < 0) != negative) return (extra + 1 > span) ? span : extra + 1;
    return (extra > 0) ? extra - 1 : 0;
  endfunction

  function void clear_history();
    extra_shift   = 0;
    last_negative = 1'b0;
    sign_valid    = 1'b0;
  endfunction

  function void drop_strobes();
    if (taken_valid || move_valid) lambda_drops++;
    taken_valid = 1'b0;
    move_valid  = 1'b0;
  endfunction

  // One cycle of λ. A strobe is taken with the settings of its cycle S, reads
  // and writes the sign history in S + 1 and loads λ at the end of S + 2. A
  // held cycle sets λ to LAMBDA_MIN, clears the history and drops every
  // strobe in flight. The commit's clear lands at the end of E + 1 and
  // overrides that cycle's history update.
  function void update_lambda();
    bit held;
    int extra;
    held = !climbing || !enabled;

    if (held) begin
      lambda = cfg.lambda_min;
      drop_strobes();
      clear_history();
    end else begin
      if (move_valid) begin
        lambda     = lambda_clamp(longint'(lambda) + move_value, move_low, move_high);
        move_valid = 1'b0;
      end
      if (taken_valid && taken_cut && taken_error < 0) begin
        move_value    = 0;
        move_low      = taken_low;
        move_high     = taken_high;
        move_valid    = 1'b1;
        taken_valid   = 1'b0;
        lambda_cut_holds++;
      end else if (taken_valid) begin
        extra = next_extra_shift(taken_error, taken_ask_max, extra_shift, last_negative,
                                 sign_valid, taken_span);
        last_negative = (taken_error < 0);
        sign_valid    = 1'b1;
        extra_shift   = extra;
        move_extra    = extra;
        move_value    = lambda_move(taken_error, taken_shift + extra, taken_bound);
        move_low      = taken_low;
        move_high     = taken_high;
        move_valid    = 1'b1;
        taken_valid   = 1'b0;
      end
      if (price_valid) begin
        lambda_strobes++;
        taken_error   = longint'(price_asks) - longint'(price_room);
        taken_ask_max = longint'(price_ask_max);
        taken_shift   = cfg.lambda_shift;
        taken_span    = cfg.lambda_span;
        taken_bound   = cfg.lambda_move;
        taken_low     = cfg.lambda_min;
        taken_high    = cfg.lambda_max;
        taken_cut     = cut_flag || ceiling_in_cycle;
        taken_valid   = 1'b1;
      end
    end

    // A strobe or a held cycle clears the cut flag, and a clear wins
    if (held || price_valid) cut_flag = 1'b0;
    else if (ceiling_in_cycle) cut_flag = 1'b1;

    if (history_clear_due) begin
      clear_history();
      history_clear_due = 1'b0;
    end
  endfunction

  // Over and hot flags of the four channels for this microsecond
  function void evaluate_channels();
    int limit_value;
    int guard_value;
    int value;
    int sample;
    int margin;
    any_hot  = 1'b0;
    any_over = 1'b0;
    excess   = 0;
    for (int n = 0; n < 4; n++) begin
      if (n < 3) begin
        limit_value = cfg.limit[n];
        guard_value = cfg.guard[n];
        value       = window[n];
        sample      = total_pwr;
      end else begin
        limit_value = cfg.ilimit;
        guard_value = cfg.iguard;
        value       = i_filt;
        sample      = snap_i[0];
      end
      over[n] = value > limit_value - guard_value;

      if (!ceiling_evaluated() || !over[n]) begin
        overshoot[n] = 0;
      end else if (value - limit_value > overshoot[n]) begin
        overshoot[n] = value - limit_value;
      end

      margin = (guard_value > (overshoot[n] >> 2)) ? guard_value : (overshoot[n] >> 2);
      hot[n] = over[n] && (sample > limit_value - margin);
      if (over[n]) any_over = 1'b1;
      if (hot[n]) begin
        any_hot = 1'b1;
        if (sample - (limit_value - margin) > excess) begin
          excess = sample - (limit_value - margin);
        end
      end
    end
  endfunction

  function bit [3:0] hot_flags();
    return {hot[3], hot[2], hot[1], hot[0]};
  endfunction

  function bit [3:0] over_flags();
    return {over[3], over[2], over[1], over[0]};
  endfunction

  // Ceiling step while any channel is hot
  function int fall_step();
    int step;
    int step_limit;
    step_limit = (cfg.step_max == 0) ? 1 : cfg.step_max;
    step       = 1 + (excess >> cfg.step_shift);
    return (step > step_limit) ? step_limit : step;
  endfunction

  // Any channel's sample above its limit less its guard, which holds back a
  // due rise
  function bit sample_high();
    if (total_pwr > cfg.limit[0] - cfg.guard[0]) return 1'b1;
    if (total_pwr > cfg.limit[1] - cfg.guard[1]) return 1'b1;
    if (total_pwr > cfg.limit[2] - cfg.guard[2]) return 1'b1;
    return snap_i[0] > cfg.ilimit - cfg.iguard;
  endfunction

  function void release_ceiling();
    if (ceil_active) begin
      releases++;
      off_ceiling = ceiling;
    end
    ceil_active = 1'b0;
    ceiling     = NO_LIMIT;
    since_fall  = 0;
    for (int n = 0; n < 4; n++) begin
      overshoot[n] = 0;
    end
  endfunction

  // One microsecond of the ceiling, after the channels. A fall from an
  // inactive ceiling starts at the highest held code. A due rise releases a
  // ceiling at or above the highest grant without the limiter ceiling, and
  // otherwise waits while any sample is above its limit less its guard. An
  // active ceiling is never left under the floor.
  function void ceiling_step();
    int base;
    int next;
    int rise_limit;
    int fall_limit;
    rise_limit = (cfg.rise_us == 0) ? 1 : cfg.rise_us;
    fall_limit = (cfg.fall_us == 0) ? 1 : cfg.fall_us;
    fell       = 1'b0;

    if (!ceiling_evaluated()) begin
      release_ceiling();
      rise_count = 0;
      return;
    end

    // Falls spaced by FALL_US
    if (ceil_active && since_fall < 255) begin
      since_fall++;
    end

    if (any_hot && ceil_active && since_fall < fall_limit) begin
      rise_count = 0;
    end else if (any_hot) begin
      base = ceil_active ? ceiling : highest_held;
      next = base - fall_step();
      if (next < cfg.ceil_floor) begin
        next = cfg.ceil_floor;
      end
      if (!ceil_active) begin
        activations++;
        on_ceiling = next;
      end
      fell        = !ceil_active || next < ceiling;
      ceiling     = next;
      ceil_active = 1'b1;
      rise_count  = 0;
      since_fall  = 0;
    end else if (any_over) begin
      rise_count = 0;
    end else begin
      if (rise_count < COUNT_MAX) begin
        rise_count++;
      end
      if (rise_count >= rise_limit) begin
        if (!ceil_active) begin
          rise_count = 0;
        end else if (ceiling >= highest_grant) begin
          rise_count = 0;
          release_ceiling();
        end else if (!sample_high()) begin
          rise_count = 0;
          ceiling++;
        end
      end
    end

    if (ceil_active && ceiling < cfg.ceil_floor) begin
      ceiling = cfg.ceil_floor;
    end
  endfunction

  // Takes the controller's ceiling after a reported mismatch, so that one
  // difference is not repeated every microsecond
  function void follow_ceiling(int seen_ceiling, bit seen_active);
    if (ceil_active && !seen_active) begin
      release_ceiling();
    end
    if (seen_active && seen_ceiling != ceiling) begin
      since_fall = 0;
    end
    ceiling     = seen_ceiling;
    ceil_active = seen_active;
  endfunction
endclass
