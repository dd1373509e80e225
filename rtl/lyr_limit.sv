// ============================================================================
// lyr_limit.sv : power windows, headroom, lambda and ceiling
// ============================================================================

module lyr_limit
  import lyr_pkg::*;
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

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned NUM_CHAN     = NUM_WINDOWS + 1;
  localparam int unsigned CHAN_CURRENT = NUM_WINDOWS;
  localparam int unsigned CHAN_W       = $clog2(NUM_CHAN);
  localparam int unsigned SHIFT_MAX    = 10;
  localparam int unsigned ACC_W        = PWR_W + SHIFT_MAX;
  localparam int unsigned IACC_W       = SAMPLE_W + SHIFT_MAX;
  localparam int unsigned SCOUNT_W     = SHIFT_MAX;
  localparam int unsigned DIFF_W       = PWR_W;
  localparam int unsigned ROUND_SHIFT  = 15;
  localparam int unsigned MPROD_W      = DIFF_W + ALPHA_W;
  localparam int unsigned RPROD_W      = MPROD_W - ROUND_SHIFT;
  localparam int unsigned DIGIT_W      = 4;
  localparam int unsigned NUM_PARTS    = ALPHA_W / DIGIT_W;
  localparam int unsigned PART_W       = DIFF_W + DIGIT_W;
  localparam int unsigned GUARD_W      = 16;
  localparam int unsigned YL_W         = PWR_W + 1;
  localparam int unsigned IYL_W        = SAMPLE_W + 1;
  localparam int unsigned EXCESS_W     = PWR_W + 2;
  localparam int unsigned IEXCESS_W    = SAMPLE_W + 2;
  localparam int unsigned STEP_W       = 4;
  localparam int unsigned RISE_W       = 8;
  localparam int unsigned PHASE_W      = 4;
  // verilog_format: on

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [YL_W-1:0] yl_t;
  typedef logic signed [EXCESS_W-1:0] excess_t;

  // Phase of the per-microsecond sequence, counted from the cycle after pwr_valid
  // verilog_format: off
  localparam phase_t PH_IDLE   = 4'd0;
  localparam phase_t PH_DIFF   = 4'd2;
  localparam phase_t PH_MUL    = 4'd3;
  localparam phase_t PH_ROUND  = 4'd4;
  localparam phase_t PH_UPDATE = 4'd5;
  localparam phase_t PH_YL     = 4'd9;
  localparam phase_t PH_OVER   = 4'd10;
  localparam phase_t PH_MARGIN = 4'd11;
  localparam phase_t PH_EXCESS = 4'd12;
  localparam phase_t PH_STEP   = 4'd13;
  localparam phase_t PH_CEIL   = 4'd14;
  // verilog_format: on

  // ==========================================================================
  // Inputs
  // ==========================================================================
  logic enabled;

  assign enabled = cfg.enable;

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
  // Accumulators
  // ==========================================================================
  logic [NUM_WINDOWS-1:0][WSHIFT_W-1:0] shift;
  logic [NUM_WINDOWS-1:0][SCOUNT_W-1:0] count_last;
  logic [NUM_WINDOWS-1:0]               window_due;

  always_comb begin
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      shift[k]      = (cfg.limit_cfg.shift[k] > WSHIFT_W'(SHIFT_MAX)) ? WSHIFT_W'(SHIFT_MAX)
                                                                   : cfg.limit_cfg.shift[k];
      count_last[k] = ~(SCOUNT_W'('1) << shift[k]);
    end
  end

  logic                                 en_acc;
  logic                                 en_restart;
  logic                                 en_count;
  logic                                 restart_q;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_q;
  logic [     IACC_W-1:0]               iacc_q;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_base;
  logic [     IACC_W-1:0]               iacc_base;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_next;
  logic [     IACC_W-1:0]               iacc_next;
  logic [NUM_WINDOWS-1:0][SCOUNT_W-1:0] sample_count_q;
  logic [NUM_WINDOWS-1:0]               due_q;
  logic [   NUM_CHAN-1:0]               chan_due;

  assign en_acc     = acc_step_q;
  assign en_restart = cfg.commit;
  assign en_count   = en_acc || en_restart;

  // A sum restarts at the first sample after its mean or after a commit. The
  // old sum is dropped there rather than cleared, so that only flops gate the
  // adder inputs.
  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_due
    assign window_due[k] = (sample_count_q[k] >= count_last[k]);
    assign acc_base[k]   = (chan_due[k] || restart_q) ? '0 : acc_q[k];
    assign acc_next[k]   = acc_base[k] + ACC_W'(total_q);
  end : g_due

  assign iacc_base = (chan_due[CHAN_CURRENT] || restart_q) ? '0 : iacc_q;
  assign iacc_next = iacc_base + IACC_W'(i_snap_q);

  // A commit starts a new interval in every window, so that no mean mixes
  // samples taken under two settings of SHIFTi
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count_q <= '0;
      restart_q      <= 1'b0;
    end else if (en_count) begin
      restart_q <= en_restart;
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        if (en_restart || window_due[k]) begin
          sample_count_q[k] <= '0;
        end else begin
          sample_count_q[k] <= sample_count_q[k] + SCOUNT_W'(1);
        end
      end
    end
  end

  // The current filter runs on the schedule of window 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (en_acc) begin
      due_q <= window_due;
    end
  end

  assign chan_due = {due_q[WIN_FAST], due_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q  <= '0;
      iacc_q <= '0;
    end else if (en_acc) begin
      acc_q  <= acc_next;
      iacc_q <= iacc_next;
    end
  end

  // --------------------------------------------------------------------------
  // Means
  // --------------------------------------------------------------------------
  // Every channel's mean is formed beside its sum, so that the difference
  // stage only selects one. An interval never holds more than 2^SHIFTi
  // samples, so the mean fits its channel and is cut to width.
  pwr_t    [NUM_WINDOWS-1:0] mean_q;
  sample_t                   imean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_q  <= '0;
      imean_q <= '0;
    end else if (en_acc) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        mean_q[k] <= PWR_W'(acc_next[k] >> shift[k]);
      end
      imean_q <= SAMPLE_W'(iacc_next >> shift[WIN_FAST]);
    end
  end

  // ==========================================================================
  // Window and filter updates on the shared multiplier
  // ==========================================================================
  // Channel c enters the difference stage at PH_DIFF + c and leaves the
  // update stage at PH_UPDATE + c, one channel per cycle.
  pwr_t    [NUM_WINDOWS-1:0] window_q;
  sample_t                   i_filt_q;

  logic    [     CHAN_W-1:0] diff_chan;
  logic    [     CHAN_W-1:0] mul_chan;
  logic    [     CHAN_W-1:0] round_chan;
  logic    [     CHAN_W-1:0] update_chan;
  logic                      diff_slot;
  logic                      mul_slot;
  logic                      round_slot;
  logic                      update_slot;

  assign diff_chan   = CHAN_W'(phase_q - PH_DIFF);
  assign mul_chan    = CHAN_W'(phase_q - PH_MUL);
  assign round_chan  = CHAN_W'(phase_q - PH_ROUND);
  assign update_chan = CHAN_W'(phase_q - PH_UPDATE);
  assign diff_slot   = (phase_q >= PH_DIFF) && (phase_q < PH_DIFF + PHASE_W'(NUM_CHAN));
  assign mul_slot    = (phase_q >= PH_MUL) && (phase_q < PH_MUL + PHASE_W'(NUM_CHAN));
  assign round_slot  = (phase_q >= PH_ROUND) && (phase_q < PH_ROUND + PHASE_W'(NUM_CHAN));
  assign update_slot = (phase_q >= PH_UPDATE) && (phase_q < PH_UPDATE + PHASE_W'(NUM_CHAN));

  // --------------------------------------------------------------------------
  // Difference to the mean
  // --------------------------------------------------------------------------
  logic                en_diff;
  pwr_t                mean;
  pwr_t                value;
  logic   [  DIFF_W:0] diff_up;
  logic   [DIFF_W-1:0] diff_down;
  logic   [DIFF_W-1:0] diff_q;
  logic                diff_neg_q;
  alpha_t              alpha_q;

  assign en_diff = diff_slot && chan_due[diff_chan];

  // One-hot channel of the difference stage, shifted along with the phase,
  // so that the selects in front of the subtracters come straight from flops
  logic [NUM_CHAN-1:0] diff_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_pick_q <= '0;
    end else if (en_phase) begin
      diff_pick_q <= {diff_pick_q[NUM_CHAN-2:0], (phase_q == PH_DIFF - PHASE_W'(1))};
    end
  end

  // Four channels fill the two-bit select, so no read passes the end
  pwr_t   [NUM_CHAN-1:0] chan_mean;
  pwr_t   [NUM_CHAN-1:0] chan_value;
  alpha_t [NUM_CHAN-1:0] chan_alpha;

  assign chan_mean  = {PWR_W'(imean_q), mean_q};
  assign chan_value = {PWR_W'(i_filt_q), window_q};
  assign chan_alpha = {cfg.limit_cfg.alpha[WIN_FAST], cfg.limit_cfg.alpha};

  always_comb begin
    mean  = '0;
    value = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      mean  = mean | (diff_pick_q[c] ? chan_mean[c] : '0);
      value = value | (diff_pick_q[c] ? chan_value[c] : '0);
    end
  end

  assign diff_up    = {1'b0, mean} - {1'b0, value};
  assign diff_down  = value - mean;

  // Alpha is registered with the difference, so that no select sits in
  // front of the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_q     <= '0;
      diff_neg_q <= 1'b0;
      alpha_q    <= '0;
    end else if (en_diff) begin
      diff_neg_q <= diff_up[DIFF_W];
      diff_q     <= diff_up[DIFF_W] ? diff_down : diff_up[DIFF_W-1:0];
      alpha_q    <= chan_alpha[diff_chan];
    end
  end

  // --------------------------------------------------------------------------
  // Product with alpha
  // --------------------------------------------------------------------------
  // A wide product misses the cycle at the slow corner, so alpha is split into
  // 4-bit digits and the partial products are added in the rounding stage.
  // They are loaded before each use and carry no reset, which keeps the reset
  // out of the multiplier cone.
  logic                                  en_mul;
  logic [PART_W-DIGIT_W-1:0]             part_first_q;
  logic [     NUM_PARTS-1:1][PART_W-1:0] part_q;
  logic                                  product_neg_q;

  assign en_mul = mul_slot && chan_due[mul_chan];

  // The lowest digit of the first product lies below the rounding bit and
  // never carries into it, so it is not stored
  always_ff @(posedge clk) begin
    if (en_mul) begin
      part_first_q <= (PART_W - DIGIT_W)'(
          (PART_W'(diff_q) * PART_W'(alpha_q[DIGIT_W-1:0])) >> DIGIT_W);
      for (int n = 1; n < NUM_PARTS; n++) begin
        part_q[n] <= PART_W'(diff_q) * PART_W'(alpha_q[n*DIGIT_W+:DIGIT_W]);
      end
      product_neg_q <= diff_neg_q;
    end
  end

  // --------------------------------------------------------------------------
  // Round half up
  // --------------------------------------------------------------------------
  // The step keeps one bit below the result, and the update adds it as the
  // carry in, so that the rounding increment needs no adder of its own
  logic               en_round;
  logic [MPROD_W-1:0] product_sum;
  logic [RPROD_W-1:0] step_q;
  logic               step_neg_q;

  assign en_round = round_slot && chan_due[round_chan];

  always_comb begin
    product_sum = MPROD_W'(part_first_q) << DIGIT_W;
    for (int n = 1; n < NUM_PARTS; n++) begin
      product_sum = product_sum + (MPROD_W'(part_q[n]) << (n * DIGIT_W));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q     <= '0;
      step_neg_q <= 1'b0;
    end else if (en_round) begin
      step_q     <= RPROD_W'(product_sum >> ROUND_SHIFT);
      step_neg_q <= product_neg_q;
    end
  end

  // --------------------------------------------------------------------------
  // Window and filter values
  // --------------------------------------------------------------------------
  // With the step s = 2h + b, the rounded step is h + b. A negative step is
  // subtracted by adding ~h with the carry !b.
  logic [NUM_CHAN-1:0] en_value;
  pwr_t                value_now;
  pwr_t                step_half;
  pwr_t                step_addend;
  logic                step_carry;
  pwr_t                value_next;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      en_value[c] = update_slot && (update_chan == CHAN_W'(c)) && chan_due[c];
    end
  end

  assign value_now   = chan_value[update_chan];
  assign step_half   = step_q[RPROD_W-1:1];
  assign step_addend = step_neg_q ? ~step_half : step_half;
  assign step_carry  = step_neg_q ^ step_q[0];
  assign value_next  = value_now + step_addend + PWR_W'(step_carry);

  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_window
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_q[k] <= '0;
      end else if (en_value[k]) begin
        window_q[k] <= value_next;
      end
    end
  end : g_window

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_filt_q <= '0;
    end else if (en_value[CHAN_CURRENT]) begin
      i_filt_q <= value_next[SAMPLE_W-1:0];
    end
  end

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
        yl_q[k] <= $signed({1'b0, window_q[k]}) - $signed({1'b0, cfg.limit_cfg.limit[k]});
      end
      iyl_q <= $signed({1'b0, i_filt_q}) - $signed({1'b0, cfg.limit_cfg.ilimit});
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
                           (!enabled && ((overshoot_q != '0) || (iovershoot_q != '0)));
  assign en_overshoot = (en_over && enabled) || overshoot_clear;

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
  // held at 0 while disabled, because excursions then go unseen.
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
  logic signed [      IYL_W-1:0]              i_headroom_q;

  assign en_margin = (phase_q == PH_MARGIN);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_q     <= '0;
      imargin_q    <= '0;
      headroom_q   <= '0;
      i_headroom_q <= '0;
    end else if (en_margin) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        margin_q[k] <= (GUARD_W'(overshoot_q[k] >> 2) > guard[k]) ? GUARD_W'(overshoot_q[k] >> 2)
                                                                   : guard[k];
      end
      imargin_q    <= ((iovershoot_q >> 2) > cfg.limit_cfg.iguard) ? (iovershoot_q >> 2)
                                                                   : cfg.limit_cfg.iguard;
      headroom_q <= -worst_yl_q;
      i_headroom_q <= -iyl_q;
    end
  end

  // --------------------------------------------------------------------------
  // Sample excess over the hot level
  // --------------------------------------------------------------------------
  logic                          en_excess;
  excess_t     [NUM_WINDOWS-1:0] excess_q;
  logic signed [  IEXCESS_W-1:0] iexcess_q;

  assign en_excess = (phase_q == PH_EXCESS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_q  <= '0;
      iexcess_q <= '0;
    end else if (en_excess) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        excess_q[k] <= $signed({2'b0, total_q}) + $signed({4'b0, margin_q[k]}) -
            $signed({2'b0, cfg.limit_cfg.limit[k]});
      end
      iexcess_q <= $signed(
          {2'b0, i_snap_q}
      ) + $signed(
          {2'b0, imargin_q}
      ) - $signed(
          {2'b0, cfg.limit_cfg.ilimit}
      );
    end
  end

  // --------------------------------------------------------------------------
  // Hot channels and fall step
  // --------------------------------------------------------------------------
  logic                              en_step;
  logic [NUM_CHAN-1:0]               hot;
  logic [NUM_CHAN-1:0][EXCESS_W-1:0] excess_all;
  logic [NUM_CHAN-1:0][  STEP_W-1:0] chan_step;
  logic [NUM_CHAN-1:0][  STEP_W-1:0] hot_step_q;
  logic [  STEP_W-1:0]               fall_step;
  logic                              any_hot_q;
  logic                              any_over_q;
  fcode_t [NUM_CLUSTERS/2-1:0]       held_pair;
  fcode_t [NUM_CLUSTERS/4-1:0]       held_quad;
  fcode_t                            held_max;
  fcode_t                            held_max_q;

  assign en_step = (phase_q == PH_STEP);

  always_comb begin
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      excess_all[k] = excess_q[k];
    end
    excess_all[CHAN_CURRENT] = EXCESS_W'(iexcess_q);
  end

  // Each hot channel's step is registered, and the largest is taken in the
  // ceiling stage, because the shift and the four-way maximum together miss
  // the cycle at the slow corner
  always_comb begin
    logic [EXCESS_W-1:0] scaled;
    for (int c = 0; c < NUM_CHAN; c++) begin
      hot[c] = over_q[c] && !excess_all[c][EXCESS_W-1] && (excess_all[c] != '0);
      scaled = excess_all[c] >> cfg.limit_cfg.ceil_step_shift;
      chan_step[c] = (scaled < EXCESS_W'(cfg.limit_cfg.ceil_step_max))
                     ? STEP_W'(scaled) + STEP_W'(1) : cfg.limit_cfg.ceil_step_max;
    end
  end

  // Highest held code, where an inactive ceiling starts
  always_comb begin
    for (int k = 0; k < NUM_CLUSTERS / 2; k++) begin
      held_pair[k] = (dvfs.fcode_held[2*k] > dvfs.fcode_held[2*k+1]) ? dvfs.fcode_held[2*k]
                                                                    : dvfs.fcode_held[2*k+1];
    end
    for (int k = 0; k < NUM_CLUSTERS / 4; k++) begin
      held_quad[k] = (held_pair[2*k] > held_pair[2*k+1]) ? held_pair[2*k] : held_pair[2*k+1];
    end
    held_max = (held_quad[0] > held_quad[1]) ? held_quad[0] : held_quad[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_step_q <= '0;
      any_hot_q  <= 1'b0;
      any_over_q <= 1'b0;
      held_max_q <= '0;
    end else if (en_step) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        hot_step_q[c] <= hot[c] ? chan_step[c] : '0;
      end
      any_hot_q  <= |hot;
      any_over_q <= |over_q;
      held_max_q <= held_max;
    end
  end

  // The step grows with the excess, so the largest step is the step of the
  // largest excess
  always_comb begin
    logic [STEP_W-1:0] low_pair;
    logic [STEP_W-1:0] high_pair;
    low_pair  = (hot_step_q[0] > hot_step_q[1]) ? hot_step_q[0] : hot_step_q[1];
    high_pair = (hot_step_q[2] > hot_step_q[3]) ? hot_step_q[2] : hot_step_q[3];
    fall_step = (low_pair > high_pair) ? low_pair : high_pair;
  end

  // ==========================================================================
  // Ceiling
  // ==========================================================================
  logic                en_ceil_eval;
  logic                en_ceiling;
  fcode_t              ceiling_q;
  logic                ceil_active_q;
  logic   [RISE_W-1:0] rise_count_q;
  logic   [RISE_W-1:0] rise_last;
  logic   [RISE_W-1:0] fall_count_q;
  logic   [RISE_W-1:0] fall_last;
  logic                fall_due;
  logic                fall_now;
  fcode_t              fall_base;
  logic   [ FCODE_W:0] fall_raw;
  fcode_t              fall_code;
  logic                rise_due;
  logic                activate_now;

  assign en_ceil_eval = (phase_q == PH_CEIL) && enabled;
  assign en_ceiling = en_ceil_eval || (!enabled && ceil_active_q);

  assign rise_last = (cfg.limit_cfg.ceil_rise_us == '0) ? RISE_W'(0)
                                                       : cfg.limit_cfg.ceil_rise_us - RISE_W'(1);
  assign rise_due = (rise_count_q >= rise_last);
  assign fall_last = (cfg.limit_cfg.ceil_fall_us == '0) ? RISE_W'(0)
                                                       : cfg.limit_cfg.ceil_fall_us - RISE_W'(1);
  assign fall_due = (fall_count_q >= fall_last);
  assign fall_base = ceil_active_q ? ceiling_q : held_max_q;
  assign fall_raw = {1'b0, fall_base} - (FCODE_W + 1)'(fall_step);
  assign fall_code = (fall_raw[FCODE_W] || (fall_raw[FCODE_W-1:0] < cfg.limit_cfg.ceil_floor))
                     ? cfg.limit_cfg.ceil_floor : fall_raw[FCODE_W-1:0];

  assign activate_now = en_ceil_eval && any_hot_q && !ceil_active_q;
  assign fall_now = en_ceil_eval && any_hot_q && (fall_due || !ceil_active_q);
  assign release_now  = ceil_active_q &&
                        (!enabled || (en_ceil_eval && !any_over_q && rise_due &&
                                      (ceiling_q >= grant.grant_max)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceiling_q     <= FCODE_NONE;
      ceil_active_q <= 1'b0;
      rise_count_q  <= '0;
    end else if (en_ceiling) begin
      if (release_now) begin
        ceiling_q     <= FCODE_NONE;
        ceil_active_q <= 1'b0;
        rise_count_q  <= '0;
      end else if (fall_now) begin
        ceiling_q     <= fall_code;
        ceil_active_q <= 1'b1;
        rise_count_q  <= '0;
      end else if (any_over_q || !ceil_active_q) begin
        rise_count_q <= '0;
      end else if (rise_due) begin
        ceiling_q    <= ceiling_q + FCODE_W'(1);
        rise_count_q <= '0;
      end else begin
        rise_count_q <= rise_count_q + RISE_W'(1);
      end
    end
  end

  // Microseconds since the last fall, held at the top of the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fall_count_q <= '0;
    end else if (en_ceiling) begin
      if (release_now || fall_now) begin
        fall_count_q <= '0;
      end else if (ceil_active_q && (fall_count_q != '1)) begin
        fall_count_q <= fall_count_q + RISE_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ceiling events
  // --------------------------------------------------------------------------
  logic   en_event;
  logic   event_valid_q;
  logic   event_on_q;
  fcode_t event_code_q;
  event_t event_out;

  assign en_event = activate_now || release_now || event_valid_q;

  // Activation carries the first ceiling, release the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_on_q    <= 1'b0;
      event_code_q  <= '0;
    end else if (en_event) begin
      event_valid_q <= activate_now || release_now;
      event_on_q    <= activate_now;
      event_code_q  <= activate_now ? fall_code : ceiling_q;
    end
  end

  always_comb begin
    event_out       = '0;
    event_out.valid = event_valid_q;
    event_out.code  = event_on_q ? EV_CEIL_ON : EV_CEIL_OFF;
    event_out.data  = 16'(event_code_q);
  end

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
      .price_valid (climb.price_valid),
      .asks        (climb.asks),
      .room        (climb.room),
      .lambda_shift(cfg.limit_cfg.lambda_shift),
      .lambda_min  (cfg.limit_cfg.lambda_min),
      .lambda_max  (cfg.limit_cfg.lambda_max),
      .lambda      (lambda),
      .lambda_valid(lambda_valid)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign limit.ceiling      = ceiling_q;
  assign limit.ceil_active  = ceil_active_q;
  assign limit.headroom     = headroom_q;
  assign limit.i_headroom   = i_headroom_q;
  assign limit.lambda       = lambda;
  assign limit.lambda_valid = lambda_valid;
  assign limit.total_pwr    = total_q;
  assign limit.window       = window_q;
  assign limit.i_filt       = i_filt_q;
  assign stat.irq_limit     = '0;
  assign events.ev_limit    = event_out;

endmodule
