// ============================================================================
// lyr_limit_sva.sv : limiter checks and register enable census
// ============================================================================

module lyr_limit_sva
  import lyr_pkg::*;
  import lyr_limit_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic                           enable,
    input mode_e                          mode,
    input logic                           commit,
    input logic                           pwr_valid,
    input logic    [            3:0]      phase,
    input fcode_t                         ceil_floor,
    input logic    [            7:0]      ceil_fall_us,
    input lambda_t                        lambda_min,
    input lambda_t                        lambda_max,
    input fcode_t                         ceiling,
    input logic                           ceil_active,
    input lambda_t                        lambda,
    input logic                           lambda_valid,
    input pwr_t    [NUM_WINDOWS-1:0]      window,
    input sample_t                        i_filt,
    input logic                           any_hot,
    input logic                           any_high,
    input pwr_t    [NUM_WINDOWS-1:0]      overshoot,
    input sample_t                        iovershoot,
    input logic    [NUM_WINDOWS-1:0][9:0] sample_count,
    input logic                           restart,
    input fcode_t                         held_max,
    input logic                           climbing,
    input logic                           price_valid,
    input logic        [       PWR_W+1:0] asks,
    input logic        [       PWR_W+1:0] ask_max,
    input logic signed [       PWR_W+2:0] room,
    input logic        [             3:0] lambda_span,

    // λ pipeline
    input logic                           hold,
    input logic                           lambda_load,
    input logic                           move_valid,
    input logic        [             3:0] extra,
    input logic                           sign_valid,
    input logic                           sign_flip,
    input logic        [             3:0] span_taken,
    input lambda_t                        move_bound,
    input logic signed [       PWR_W+3:0] move,
    input lambda_t                        low_taken,
    input lambda_t                        high_taken,

    // Register group enables
    input logic                 en_proxy,
    input logic                 en_isnap,
    input logic                 en_total,
    input logic                 en_phase,
    input logic                 en_count,
    input logic                 en_acc,
    input logic                 en_diff,
    input logic                 en_mul,
    input logic                 en_round,
    input logic [NUM_WINDOWS:0] en_value,
    input logic                 en_yl,
    input logic                 en_over,
    input logic                 en_overshoot,
    input logic                 en_margin,
    input logic                 en_excess,
    input logic                 en_step,
    input logic                 en_ceiling,
    input logic                 en_event,
    input logic                 en_lambda_pipe,
    input logic                 en_cut,
    input logic                 en_term,
    input logic                 en_move,
    input logic                 en_history,
    input logic                 en_sign,
    input logic                 en_lambda,
    input logic                 en_lambda_valid
);

  // ==========================================================================
  // Register groups
  // ==========================================================================
  // The widths below add up to every flop of lyr_limit and its submodules.
  // Synthesis compares its flop count with GROUP_TOTAL, so a register added
  // to the unit must be added here too.
  localparam int unsigned NUM_GROUPS = 29;
  localparam int unsigned NUM_CHAN_STEPS = NUM_WINDOWS + 1;

  // verilog_format: off
  localparam int unsigned W_PROXY        = PWR_W + 1;
  localparam int unsigned W_ISNAP        = SAMPLE_W;
  localparam int unsigned W_TOTAL        = PWR_W;
  localparam int unsigned W_PHASE        = 4 + 1 + NUM_CHAN_STEPS;
  localparam int unsigned W_COUNT        = NUM_WINDOWS * 10 + 1;
  localparam int unsigned W_ACC          = NUM_WINDOWS * (PWR_W + 10) + (SAMPLE_W + 10)
                                           + NUM_WINDOWS + NUM_WINDOWS * PWR_W + SAMPLE_W;
  localparam int unsigned W_DIFF         = WVALUE_W + 1 + ALPHA_W;
  localparam int unsigned W_MUL          = 2 * (WVALUE_W + ALPHA_W) - 1 + 1;
  localparam int unsigned W_ROUND        = WVALUE_W + 1 + 1;
  localparam int unsigned W_WINDOW       = WVALUE_W;
  localparam int unsigned W_IFILT        = IVALUE_W;
  localparam int unsigned W_YL           = NUM_WINDOWS * (PWR_W + 1) + (SAMPLE_W + 1);
  localparam int unsigned W_OVER         = (NUM_WINDOWS + 1) + (PWR_W + 1) + 2;
  localparam int unsigned W_OVERSHOOT    = NUM_WINDOWS * PWR_W + SAMPLE_W;
  localparam int unsigned W_MARGIN       = NUM_WINDOWS * 16 + SAMPLE_W + HEADROOM_W;
  localparam int unsigned W_EXCESS       = NUM_WINDOWS * (PWR_W + 2) + (SAMPLE_W + 2)
                                           + NUM_CHAN_STEPS;
  localparam int unsigned W_STEP         = NUM_CHAN_STEPS * 4 + 1 + 1 + 1 + FCODE_W;
  localparam int unsigned W_CEILING      = FCODE_W + 1 + 8 + 8;
  localparam int unsigned W_EVENT        = 1 + 1 + FCODE_W;
  localparam int unsigned W_LAMBDA_PIPE  = 2;
  localparam int unsigned W_CUT          = 1;
  localparam int unsigned W_TERM         = (PWR_W + 4) + 1 + 1 + 4 + 3 * LAMBDA_W;
  localparam int unsigned W_MOVE         = PWR_W + 4;
  localparam int unsigned W_HISTORY      = 4 + 1;
  localparam int unsigned W_SIGN         = 1;
  localparam int unsigned W_LAMBDA       = LAMBDA_W;
  localparam int unsigned W_LAMBDA_VALID = 1;
  // verilog_format: on

  localparam int unsigned GROUP_W[NUM_GROUPS] = '{
      W_PROXY,
      W_ISNAP,
      W_TOTAL,
      W_PHASE,
      W_COUNT,
      W_ACC,
      W_DIFF,
      W_MUL,
      W_ROUND,
      W_WINDOW,
      W_WINDOW,
      W_WINDOW,
      W_IFILT,
      W_YL,
      W_OVER,
      W_OVERSHOOT,
      W_MARGIN,
      W_EXCESS,
      W_STEP,
      W_CEILING,
      W_EVENT,
      W_LAMBDA_PIPE,
      W_CUT,
      W_TERM,
      W_MOVE,
      W_HISTORY,
      W_SIGN,
      W_LAMBDA,
      W_LAMBDA_VALID
  };

  function automatic int unsigned group_total();
    int unsigned sum = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      sum += GROUP_W[g];
    end
    return sum;
  endfunction

  localparam int unsigned GROUP_TOTAL = group_total();

  logic [NUM_GROUPS-1:0] group_en;

  assign group_en = {
    en_lambda_valid,
    en_lambda,
    en_sign,
    en_history,
    en_move,
    en_term,
    en_cut,
    en_lambda_pipe,
    en_event,
    en_ceiling,
    en_step,
    en_excess,
    en_margin,
    en_overshoot,
    en_over,
    en_yl,
    en_value,
    en_round,
    en_mul,
    en_diff,
    en_acc,
    en_count,
    en_phase,
    en_total,
    en_isnap,
    en_proxy
  };

  // --------------------------------------------------------------------------
  // Enable census
  // --------------------------------------------------------------------------
  bit              measure_en = 1'b0;

  longint unsigned flop_cycles;
  longint unsigned flop_cycles_low;
  longint unsigned measured_cycles;
  int unsigned     low_now;

  always_comb begin
    low_now = 0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (!group_en[g]) begin
        low_now += GROUP_W[g];
      end
    end
  end

  lyr_enable_census #(
      .UNIT ("limit"),
      .TOTAL(GROUP_TOTAL)
  ) u_census (
      .clk            (clk),
      .rst_n          (rst_n),
      .measure_en     (measure_en),
      .low_now        (low_now),
      .flop_cycles    (flop_cycles),
      .flop_cycles_low(flop_cycles_low),
      .measured_cycles(measured_cycles)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  a_pwr_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pwr_valid |=> !pwr_valid)
  else $error("pwr_valid high for more than one cycle");

  // A reset clears the values, and $past reaches back across a short one
  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_window
    a_window_on_update :
    assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && (window[k] != $past(
        window[k]
    )) |-> $past(
        en_value[k]
    ))
    else $error("window %0d changed outside its update", k);
  end : g_window

  a_filter_on_update :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && (i_filt != $past(
      i_filt
  )) |-> $past(
      en_value[NUM_WINDOWS]
  ))
  else $error("current filter changed outside its update");

  // The floor can move at a commit, so the range is checked after updates
  a_ceiling_floor :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $past(
      en_ceiling
  ) && ceil_active) |-> (ceiling >= ceil_floor))
  else $error("ceiling %0d below CEIL_FLOOR %0d", ceiling, ceil_floor);

  // Microseconds between ceiling falls
  localparam logic [3:0] PHASE_CEIL = 4'd14;

  logic ceil_on;

  assign ceil_on = enable && (mode != MODE_THERMAL);

  int unsigned evals_since_fall;
  fcode_t      ceiling_prev;
  logic        active_prev;
  logic        ceil_eval;
  logic        fell;

  assign ceil_eval = ceil_on && (phase == PHASE_CEIL);
  assign fell      = ceil_active && active_prev && (ceiling < ceiling_prev);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evals_since_fall <= 0;
      ceiling_prev     <= FCODE_NONE;
      active_prev      <= 1'b0;
    end else begin
      ceiling_prev <= ceiling;
      active_prev  <= ceil_active;
      if (fell || (ceil_active && !active_prev)) begin
        evals_since_fall <= 0;
      end else if (ceil_eval) begin
        evals_since_fall <= evals_since_fall + 1;
      end
    end
  end

  a_fall_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
    fell |-> (evals_since_fall >= ((ceil_fall_us == '0) ? 1 : int'(ceil_fall_us))))
  else
    $error("ceiling fell %0d us after its last fall, FALL_US %0d", evals_since_fall, ceil_fall_us);

  a_ceiling_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ceil_active |-> (ceiling == FCODE_NONE))
  else $error("inactive ceiling reads %0d", ceiling);

  a_ceiling_falls_hot :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && (ceiling < $past(
      ceiling
  )) |-> $past(
      any_hot
  ))
  else $error("ceiling fell with no channel hot");

  a_disabled_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      !enable
  ) |-> !ceil_active)
  else $error("ceiling active while disabled");

  a_thermal_only_inactive :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && ($past(
      mode
  ) == MODE_THERMAL) |-> (!ceil_active && (ceiling == FCODE_NONE)))
  else $error("ceiling %0d active %0b in thermal-only mode", ceiling, ceil_active);

  a_disabled_lambda :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $past(
      !enable
  ) && (lambda_min == $past(
      lambda_min
  ))) |-> (lambda == lambda_min))
  else $error("lambda %0d while disabled, LAMBDA_MIN %0d", lambda, lambda_min);

  // Lambda range of the last price strobe
  lambda_t tick_min;
  lambda_t tick_max;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_min <= '0;
      tick_max <= '0;
    end else if (price_valid) begin
      tick_min <= lambda_min;
      tick_max <= lambda_max;
    end
  end

  a_idle_lambda :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $past(
      !climbing
  ) && (lambda_min == $past(
      lambda_min
  ))) |-> (lambda == lambda_min))
  else $error("lambda %0d while the climber is idle, LAMBDA_MIN %0d", lambda, lambda_min);

  a_lambda_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    lambda_valid |-> ((tick_min > tick_max) ? (lambda == tick_max)
                                            : ((lambda >= tick_min) && (lambda <= tick_max))))
  else $error("lambda %0d outside [%0d, %0d] of its tick", lambda, tick_min, tick_max);

  a_overshoot_unevaluated :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      !ceil_on
  ) |-> ((overshoot == '0) && (iovershoot == '0)))
  else $error("overshoot kept while the ceiling is not evaluated");

  a_restart_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $past(
      commit
  ) |-> ((sample_count == '0) && restart))
  else $error("window interval not restarted by a commit");

  // An inactive ceiling starts below the highest held code
  // No rise while a sample is above its guard band, only a lift to the floor
  a_no_rise_over_guard :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && $past(ceil_eval) && $past(ceil_active) && $past(any_high) && ceil_active
    |-> ((ceiling <= $past(ceiling)) || (ceiling == $past(ceil_floor))))
  else $error("ceiling rose from %0d to %0d with a sample over its guard band", $past(ceiling),
              ceiling);

  a_start_from_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && $rose(
      ceil_active
  ) |-> ((ceiling < $past(
      held_max
  )) || (ceiling == ceil_floor)))
  else $error("ceiling started at %0d, highest held code %0d", ceiling, $past(held_max));

  // λ never falls at a strobe whose asks exceed the headroom, unless the
  // clamp pulls it down to LAMBDA_MAX
  logic    short_at_strobe;
  lambda_t lambda_at_strobe;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      short_at_strobe  <= 1'b0;
      lambda_at_strobe <= '0;
    end else if (price_valid) begin
      short_at_strobe  <= climbing && enable && ($signed({2'b00, asks}) > $signed({room[PWR_W+2], room}));
      lambda_at_strobe <= lambda;
    end
  end

  a_lambda_rises_when_short :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lambda_valid && short_at_strobe && (tick_min <= tick_max) && (lambda_at_strobe <= tick_max))
    |-> (lambda >= lambda_at_strobe))
  else $error("lambda fell from %0d to %0d with the asks over the headroom", lambda_at_strobe,
              lambda);

  // Error of the strobe
  logic signed [PWR_W+4:0] error_now;
  logic signed [PWR_W+4:0] ask_max_now;
  logic                    over_now;

  assign error_now   = $signed({3'b000, asks}) - $signed({{2{room[PWR_W+2]}}, room});
  assign ask_max_now = $signed({3'b000, ask_max});
  assign over_now    = (error_now > ask_max_now) || (error_now < -ask_max_now);

  // λ never falls at a strobe after a ceiling cut, unless the clamp pulls it
  // down to LAMBDA_MAX, and that strobe leaves the sign history alone
  logic cut_seen;
  logic cut_now;
  logic cut_at_strobe;

  assign cut_now = cut_seen || ceil_active;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_seen      <= 1'b0;
      cut_at_strobe <= 1'b0;
    end else begin
      cut_seen <= enable && climbing && !price_valid && cut_now;
      if (price_valid) begin
        cut_at_strobe <= cut_now;
      end
    end
  end

  a_lambda_kept_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lambda_valid && cut_at_strobe && (tick_min <= tick_max) && (lambda_at_strobe <= tick_max))
    |-> (lambda >= lambda_at_strobe))
  else $error("lambda fell from %0d to %0d after a ceiling cut", lambda_at_strobe, lambda);

  a_history_kept_after_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rst_n && price_valid && cut_now && (error_now < 0)) ##1 !(hold || commit)
    |=> ((extra == $past(extra)) && (sign_valid == $past(sign_valid))))
  else $error("sign history changed by a strobe after a ceiling cut");

  // --------------------------------------------------------------------------
  // Adaptive shift and move bound
  // --------------------------------------------------------------------------
  // The active span can shrink at a commit one cycle before the history
  // clears, so the span of the last strobe is the bound in that cycle
  a_extra_in_span :
  assert property (@(posedge clk) disable iff (!rst_n)
    (extra <= span_taken) && (commit || (extra <= lambda_span)))
  else $error("extra shift %0d above the span %0d (taken %0d)", extra, lambda_span, span_taken);

  a_extra_moves_by_one :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && (extra != $past(extra))
    |-> ((extra == '0) || (extra == $past(extra) + 4'd1) || (extra == $past(extra) - 4'd1)))
  else $error("extra shift went from %0d to %0d", $past(extra), extra);

  a_history_clear_held :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(hold)
    |-> ((extra == '0) && !sign_valid))
  else $error("sign history kept while lambda is held");

  a_history_clear_commit :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $past(commit)
    |-> ((extra == '0) && !sign_valid))
  else $error("sign history kept across a commit");

  // An error beyond the largest single ask restarts at full rate, except at
  // a falling error after a ceiling cut, which leaves the history alone
  a_full_rate_over_ask :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && price_valid && over_now && !(cut_now && (error_now < 0)) |=> ##1 (extra == '0))
  else $error("extra shift %0d after an error beyond the largest ask", extra);

  a_move_in_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid && (move_bound != '0)
    |-> ((move <= $signed({6'd0, move_bound})) && (move >= -$signed({6'd0, move_bound}))))
  else $error("move %0d beyond the bound %0d", move, move_bound);

  // A load moves λ by at most the bound, unless the clamp sets it
  a_lambda_step_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && $past(lambda_load) && ($past(move_bound) != '0)
    |-> ((lambda == $past(low_taken)) || (lambda == $past(high_taken)) ||
         ((int'(lambda) - int'($past(lambda)) <= int'($past(move_bound))) &&
          (int'($past(lambda)) - int'(lambda) <= int'($past(move_bound))))))
  else $error("lambda moved from %0d to %0d, bound %0d", $past(lambda), lambda, $past(move_bound));

  // Ticks are at least 20 cycles apart, so no power finds the sequence busy
  a_power_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_valid |-> (phase == '0))
  else $error("power valid in sequence phase %0d", phase);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_ceiling_on :
  cover property (@(posedge clk) disable iff (!rst_n) $past(rst_n) && $rose(ceil_active));

  c_ceiling_off :
  cover property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && $past(ceil_on) && $fell(ceil_active));

  c_fall_spaced :
  cover property (@(posedge clk) disable iff (!rst_n) fell && (evals_since_fall > 1));

  c_ceiling_at_floor :
  cover property (@(posedge clk) disable iff (!rst_n) ceil_active && (ceiling == ceil_floor));

  c_lambda_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) lambda_valid && (lambda == lambda_max));

  c_lambda_empty_range :
  cover property (@(posedge clk) disable iff (!rst_n) lambda_valid && (tick_min > tick_max));

  c_commit_restart :
  cover property (@(posedge clk) disable iff (!rst_n) commit && (sample_count != '0));

  c_lambda_short :
  cover property (@(posedge clk) disable iff (!rst_n) lambda_valid && short_at_strobe);

  c_extra_at_span :
  cover property (@(posedge clk) disable iff (!rst_n) (span_taken != '0) && (extra == span_taken));

  c_sign_flip :
  cover property (@(posedge clk) disable iff (!rst_n) en_move && sign_flip);

  c_move_at_bound :
  cover property (@(posedge clk) disable iff (!rst_n)
    move_valid && (move_bound != '0) &&
    ((move == $signed({6'd0, move_bound})) || (move == -$signed({6'd0, move_bound}))));

  c_commit_clears_history :
  cover property (@(posedge clk) disable iff (!rst_n) commit && sign_valid);

  c_slow_window :
  cover property (@(posedge clk) disable iff (!rst_n) en_value[WIN_SLOW]);

endmodule

bind lyr_limit lyr_limit_sva u_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .enable         (cfg.enable),
    .mode           (cfg.arb_cfg.mode),
    .commit         (cfg.commit),
    .pwr_valid      (telem.pwr_valid),
    .phase          (phase_q),
    .ceil_floor     (cfg.limit_cfg.ceil_floor),
    .ceil_fall_us   (cfg.limit_cfg.ceil_fall_us),
    .lambda_min     (cfg.limit_cfg.lambda_min),
    .lambda_max     (cfg.limit_cfg.lambda_max),
    .ceiling        (limit.ceiling),
    .ceil_active    (limit.ceil_active),
    .lambda         (limit.lambda),
    .lambda_valid   (limit.lambda_valid),
    .window         (limit.window),
    .i_filt         (limit.i_filt),
    .any_hot        (u_ceiling.any_hot_q),
    .any_high       (u_ceiling.any_high_q),
    .overshoot      (overshoot_q),
    .iovershoot     (iovershoot_q),
    .sample_count   (u_window.sample_count_q),
    .restart        (u_window.restart_q),
    .held_max       (u_ceiling.held_max_q),
    .climbing       (climb.running),
    .price_valid    (climb.price_valid),
    .asks           (climb.asks),
    .ask_max        (climb.ask_max),
    .room           (climb.room),
    .lambda_span    (cfg.limit_cfg.lambda_span),
    .hold           (u_lambda.hold),
    .lambda_load    (u_lambda.lambda_load),
    .move_valid     (u_lambda.lambda_stage_q[1]),
    .extra          (u_lambda.extra_q),
    .sign_valid     (u_lambda.sign_valid_q),
    .sign_flip      (u_lambda.sign_flip),
    .span_taken     (u_lambda.lambda_span_q),
    .move_bound     (u_lambda.lambda_move_q),
    .move           (u_lambda.move_q),
    .low_taken      (u_lambda.lambda_low_q),
    .high_taken     (u_lambda.lambda_high_q),
    .en_proxy       (en_proxy),
    .en_isnap       (en_isnap),
    .en_total       (en_total),
    .en_phase       (en_phase),
    .en_count       (u_window.en_count),
    .en_acc         (u_window.en_acc),
    .en_diff        (u_window.en_diff),
    .en_mul         (u_window.en_mul),
    .en_round       (u_window.en_round),
    .en_value       (u_window.en_value),
    .en_yl          (en_yl),
    .en_over        (en_over),
    .en_overshoot   (en_overshoot),
    .en_margin      (en_margin),
    .en_excess      (u_ceiling.en_excess),
    .en_step        (u_ceiling.en_step),
    .en_ceiling     (u_ceiling.en_ceiling),
    .en_event       (u_ceiling.en_event),
    .en_lambda_pipe (u_lambda.en_lambda_pipe),
    .en_cut         (u_lambda.en_cut),
    .en_term        (u_lambda.en_term),
    .en_move        (u_lambda.en_move),
    .en_history     (u_lambda.en_history),
    .en_sign        (u_lambda.en_sign),
    .en_lambda      (u_lambda.en_lambda),
    .en_lambda_valid(u_lambda.en_lambda_valid)
);
