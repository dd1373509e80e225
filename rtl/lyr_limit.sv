// ============================================================================
// lyr_limit.sv : power windows, headroom, lambda and ceiling
// ============================================================================

module lyr_limit
  import lyr_pkg::*;
  import lyr_limit_pkg::*;
(
    input logic              clk,
    input logic              rst_n,
          lyr_cfg_if.limit   cfg,
          lyr_tick_if.unit   tick,
          lyr_telem_if.limit telem,
          lyr_proxy_if.limit proxy,
          lyr_grant_if.limit grant,
          lyr_dvfs_if.limit  dvfs,
          lyr_climb_if.limit climb,
          lyr_limit_if.limit limit,
          lyr_stat_if.limit  stat,
          lyr_event_if.limit events
);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  logic enabled;
  logic ceil_enabled;

  // The ceiling sits out thermal-only mode, whose grants never use it
  assign enabled      = cfg.enable;
  assign ceil_enabled = cfg.enable && (cfg.arb_cfg.mode != MODE_THERMAL);

  // --------------------------------------------------------------------------
  // Proxy estimate
  // --------------------------------------------------------------------------
  logic en_proxy;
  pwr_t proxy_est_q;
  logic proxy_seen_q;

  assign en_proxy = proxy.rail_est_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      proxy_est_q  <= '0;
      proxy_seen_q <= 1'b0;
    end else if (en_proxy) begin
      proxy_est_q  <= proxy.rail_est;
      proxy_seen_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Current sample at the tick that starts the power
  // --------------------------------------------------------------------------
  logic    en_isnap;
  sample_t i_snap_q;

  assign en_isnap = tick.us_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_snap_q <= '0;
    end else if (en_isnap) begin
      i_snap_q <= telem.i_med[RAIL_COMPUTE];
    end
  end

  // ==========================================================================
  // Total power and sequence
  // ==========================================================================
  phase_t phase_q;
  logic   acc_step_q;
  logic   en_total;
  logic   en_phase;
  pwr_t   compute_pwr;
  pwr_t   total_q;

  // A power that arrives while the sequence is still busy is dropped
  assign en_total = telem.pwr_valid && (phase_q == PH_IDLE);
  assign en_phase = en_total || (phase_q != PH_IDLE);

  assign compute_pwr = (telem.stale[RAIL_COMPUTE] && proxy_seen_q)
                       ? proxy_est_q : PWR_W'(telem.rail_pwr[RAIL_COMPUTE]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_q <= '0;
    end else if (en_total) begin
      total_q <= sat_add_pwr(compute_pwr, PWR_W'(telem.rail_pwr[RAIL_UNCORE]));
    end
  end

  // The accumulate step also has its own flop, so that no phase decode sits
  // in front of the accumulator adders
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q    <= PH_IDLE;
      acc_step_q <= 1'b0;
    end else if (en_phase) begin
      phase_q    <= (phase_q == PH_CEIL) ? PH_IDLE : phase_q + PHASE_W'(1);
      acc_step_q <= en_total;
    end
  end

  // ==========================================================================
  // Windows and current filter
  // ==========================================================================
  pwr_t    [NUM_WINDOWS-1:0] window;
  sample_t                   i_filt;

  lyr_limit_window u_window (
      .clk         (clk),
      .rst_n       (rst_n),
      .phase       (phase_q),
      .en_phase    (en_phase),
      .acc_step    (acc_step_q),
      .commit      (cfg.commit),
      .total       (total_q),
      .i_snap      (i_snap_q),
      .window_shift(cfg.limit_cfg.shift),
      .window_alpha(cfg.limit_cfg.alpha),
      .window      (window),
      .i_filt      (i_filt)
  );

  // ==========================================================================
  // Channel tests
  // ==========================================================================
  // Windows use LIMITi and GUARDi, the current channel ILIMIT and IGUARD
  logic [NUM_WINDOWS-1:0][GUARD_W-1:0] guard;

  assign guard = cfg.limit_cfg.guard;

  // --------------------------------------------------------------------------
  // Value over limit
  // --------------------------------------------------------------------------
  logic                          en_yl;
  yl_t         [NUM_WINDOWS-1:0] yl_q;
  logic signed [      IYL_W-1:0] iyl_q;

  assign en_yl = (phase_q == PH_YL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      yl_q  <= '0;
      iyl_q <= '0;
    end else if (en_yl) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        yl_q[k] <= $signed({1'b0, window[k]}) - $signed({1'b0, cfg.limit_cfg.limit[k]});
      end
      iyl_q <= $signed({1'b0, i_filt}) - $signed({1'b0, cfg.limit_cfg.ilimit});
    end
  end

  // --------------------------------------------------------------------------
  // Over test, overshoot and tightest window
  // --------------------------------------------------------------------------
  logic                                 en_over;
  logic                                 en_overshoot;
  logic                                 overshoot_clear;
  logic                                 release_now;
  logic    [   NUM_CHAN-1:0]            over_q;
  logic    [NUM_WINDOWS-1:0][PWR_W-1:0] overshoot_q;
  sample_t                              iovershoot_q;
  yl_t                                  worst_yl_q;
  logic    [            1:0]            tight_q;
  logic                                 first_ge_second;
  logic                                 first_ge_third;
  logic                                 second_ge_third;

  assign en_over = (phase_q == PH_OVER);
  assign overshoot_clear = release_now ||
                           (!ceil_enabled && ((overshoot_q != '0) || (iovershoot_q != '0)));
  assign en_overshoot = (en_over && ceil_enabled) || overshoot_clear;

  assign first_ge_second = (yl_q[WIN_FAST] >= yl_q[WIN_MID]);
  assign first_ge_third = (yl_q[WIN_FAST] >= yl_q[WIN_SLOW]);
  assign second_ge_third = (yl_q[WIN_MID] >= yl_q[WIN_SLOW]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      over_q     <= '0;
      worst_yl_q <= '0;
      tight_q    <= '0;
    end else if (en_over) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        over_q[k] <= (yl_q[k] + $signed({4'b0, guard[k]})) > 0;
      end
      over_q[CHAN_CURRENT] <= (iyl_q + $signed({1'b0, cfg.limit_cfg.iguard})) > 0;
      if (first_ge_second && first_ge_third) begin
        worst_yl_q <= yl_q[WIN_FAST];
        tight_q    <= 2'(WIN_FAST);
      end else if (second_ge_third) begin
        worst_yl_q <= yl_q[WIN_MID];
        tight_q    <= 2'(WIN_MID);
      end else begin
        worst_yl_q <= yl_q[WIN_SLOW];
        tight_q    <= 2'(WIN_SLOW);
      end
    end
  end

  // Overshoot of the present excursion, never below 0. It restarts whenever
  // the channel is not over, so that an old cap step does not keep the margin
  // wide and the ceiling cycling far below the limit in steady running. It is
  // held at 0 while the ceiling is not evaluated, because excursions then go
  // unseen.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overshoot_q  <= '0;
      iovershoot_q <= '0;
    end else if (overshoot_clear) begin
      overshoot_q  <= '0;
      iovershoot_q <= '0;
    end else if (en_overshoot) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        if ((yl_q[k] + $signed({4'b0, guard[k]})) <= 0) begin
          overshoot_q[k] <= '0;
        end else if (yl_q[k] > $signed({1'b0, overshoot_q[k]})) begin
          overshoot_q[k] <= yl_q[k][PWR_W-1:0];
        end
      end
      if ((iyl_q + $signed({1'b0, cfg.limit_cfg.iguard})) <= 0) begin
        iovershoot_q <= '0;
      end else if (iyl_q > $signed({1'b0, iovershoot_q})) begin
        iovershoot_q <= iyl_q[SAMPLE_W-1:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Margin and headroom
  // --------------------------------------------------------------------------
  logic                                       en_margin;
  logic        [NUM_WINDOWS-1:0][GUARD_W-1:0] margin_q;
  sample_t                                    imargin_q;
  headroom_t                                  headroom_q;

  assign en_margin = (phase_q == PH_MARGIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_q     <= '0;
      imargin_q    <= '0;
      headroom_q   <= '0;
    end else if (en_margin) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        margin_q[k] <= (GUARD_W'(overshoot_q[k] >> 2) > guard[k]) ? GUARD_W'(overshoot_q[k] >> 2)
                                                                   : guard[k];
      end
      imargin_q    <= ((iovershoot_q >> 2) > cfg.limit_cfg.iguard) ? (iovershoot_q >> 2)
                                                                   : cfg.limit_cfg.iguard;
      headroom_q   <= -worst_yl_q;
    end
  end

  // ==========================================================================
  // Ceiling
  // ==========================================================================
  fcode_t ceiling;
  logic   ceil_active;
  event_t ceil_event;

  lyr_limit_ceiling u_ceiling (
      .clk            (clk),
      .rst_n          (rst_n),
      .ceil_enabled   (ceil_enabled),
      .phase          (phase_q),
      .total          (total_q),
      .i_snap         (i_snap_q),
      .margin         (margin_q),
      .imargin        (imargin_q),
      .over           (over_q),
      .limit          (cfg.limit_cfg.limit),
      .guard          (guard),
      .ilimit         (cfg.limit_cfg.ilimit),
      .iguard         (cfg.limit_cfg.iguard),
      .ceil_step_shift(cfg.limit_cfg.ceil_step_shift),
      .ceil_step_max  (cfg.limit_cfg.ceil_step_max),
      .ceil_rise_us   (cfg.limit_cfg.ceil_rise_us),
      .ceil_fall_us   (cfg.limit_cfg.ceil_fall_us),
      .ceil_floor     (cfg.limit_cfg.ceil_floor),
      .fcode_held     (dvfs.fcode_held),
      .grant_max      (grant.grant_max),
      .ceiling        (ceiling),
      .ceil_active    (ceil_active),
      .release_now    (release_now),
      .ceil_event     (ceil_event)
  );

  // ==========================================================================
  // Lambda
  // ==========================================================================
  lambda_t lambda;
  logic    lambda_valid;

  // The tightest window no longer enters λ
  logic unused_tight;
  assign unused_tight = ^tight_q;

  lyr_limit_lambda u_lambda (
      .clk         (clk),
      .rst_n       (rst_n),
      .enabled     (enabled),
      .climbing    (climb.running),
      .commit      (cfg.commit),
      .price_valid (climb.price_valid),
      .ceil_active (ceil_active),
      .asks        (climb.asks),
      .ask_max     (climb.ask_max),
      .room        (climb.room),
      .lambda_shift(cfg.limit_cfg.lambda_shift),
      .lambda_span (cfg.limit_cfg.lambda_span),
      .lambda_move (cfg.limit_cfg.lambda_move),
      .lambda_min  (cfg.limit_cfg.lambda_min),
      .lambda_max  (cfg.limit_cfg.lambda_max),
      .lambda      (lambda),
      .lambda_valid(lambda_valid)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign limit.ceiling      = ceiling;
  assign limit.ceil_active  = ceil_active;
  assign limit.headroom     = headroom_q;
  assign limit.lambda       = lambda;
  assign limit.lambda_valid = lambda_valid;
  assign limit.total_pwr    = total_q;
  assign limit.window       = window;
  assign limit.i_filt       = i_filt;
  assign stat.irq_limit     = '0;
  assign events.ev_limit    = ceil_event;

endmodule
