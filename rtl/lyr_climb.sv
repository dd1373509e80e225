// ============================================================================
// lyr_climb.sv : simultaneous-perturbation frequency climber
// ============================================================================

module lyr_climb
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0][WORK_W-1:0] work_count,

    lyr_cfg_if.climb   cfg,
    lyr_tick_if.unit   tick,
    lyr_limit_if.climb limit,
    lyr_telem_if.climb telem,
    lyr_therm_if.climb therm,
    lyr_grant_if.climb grant,
    lyr_dvfs_if.climb  dvfs,
    lyr_proxy_if.climb proxy,
    lyr_climb_if.climb climb,
    lyr_stat_if.climb  stat,
    lyr_event_if.climb events
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned CNT_W     = 9;
  localparam int unsigned SLOT_W    = 8;
  localparam int unsigned SUM_W     = 28;
  localparam int unsigned HEAD_W    = 34;
  localparam int unsigned MUL_W     = 16;
  localparam int unsigned PROD_W    = 32;
  localparam int unsigned PSUM_W    = 32;
  localparam int unsigned REF_W     = WORK_SUM_W + 1;
  localparam int unsigned US_W      = 11;
  localparam int unsigned LFSR_W    = 16;
  localparam logic [SLOT_W-1:0] SLOT_IRQ = SLOT_W'(207);
  localparam int unsigned      SLOT_NEW = 200;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  // verilog_format: on

  // ==========================================================================
  // Run state
  // ==========================================================================
  logic run_now;
  logic run_q;
  logic start;
  logic stop;
  logic en_run;

  assign run_now = cfg.enable && dvfs.running && !dvfs.safe_active &&
                   ((cfg.arb_cfg.mode == MODE_CLIMB) || (cfg.arb_cfg.mode == MODE_EFFIC));
  assign start = run_now && !run_q;
  assign stop = !run_now && run_q;
  assign en_run = start || stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= 1'b0;
    end else if (en_run) begin
      run_q <= run_now;
    end
  end

  // ==========================================================================
  // Ticks and schedule
  // ==========================================================================
  logic              pair_tick;
  logic              mid_tick;
  logic              go;
  logic              seq_busy;
  logic              seq_done;
  logic              budget_busy;
  logic              busy;
  logic              last;
  logic              irq_due;
  logic              post_on;
  logic [SLOT_W-1:0] slot;

  assign pair_tick = tick.epoch_tick && !tick.pair_phase;
  assign mid_tick  = tick.epoch_tick && tick.pair_phase;
  assign busy      = seq_busy || budget_busy;
  assign go        = run_now && run_q && pair_tick && !busy;
  assign irq_due   = post_on && (slot == SLOT_IRQ);

  // ==========================================================================
  // Pair and settle state
  // ==========================================================================
  logic                      pair_open_q;
  logic                      commit_in_pair_q;
  logic   [NUM_CLUSTERS-1:0] skip_q;
  logic                      window_q;
  logic                      half_q;
  logic                      settle_hit;
  logic                      no_settle;
  logic                      rail_off_q;
  logic   [NUM_CLUSTERS-1:0] left_now;
  logic   [NUM_CLUSTERS-1:0] fault_now;
  fcode_t [NUM_CLUSTERS-1:0] request_q;

  lyr_climb_settle #(
      .US_W(US_W)
  ) u_settle (
      .clk           (clk),
      .rst_n         (rst_n),
      .run_now       (run_now),
      .run_q         (run_q),
      .start         (start),
      .stop          (stop),
      .busy          (busy),
      .last          (last),
      .pair_tick     (pair_tick),
      .us_tick       (tick.us_tick),
      .epoch_tick    (tick.epoch_tick),
      .pair_phase    (tick.pair_phase),
      .commit        (cfg.commit),
      .cfg_settle_us (cfg.climb_cfg.settle_us),
      .clk_busy      (dvfs.clk_busy),
      .clk_fault     (dvfs.clk_fault),
      .fcode_ack     (dvfs.fcode_ack),
      .vcode_ack     (dvfs.vcode_ack[RAIL_COMPUTE]),
      .grant         (grant.grant),
      .request       (request_q),
      .pair_open     (pair_open_q),
      .commit_in_pair(commit_in_pair_q),
      .skip          (skip_q),
      .window        (window_q),
      .half          (half_q),
      .settle_hit    (settle_hit),
      .no_settle     (no_settle),
      .rail_off      (rail_off_q),
      .left_now      (left_now),
      .fault_now     (fault_now)
  );

  // ==========================================================================
  // Measurement
  // ==========================================================================
  work_sum_t [1:0][NUM_CLUSTERS-1:0]             work_sum;
  logic      [1:0][NUM_CLUSTERS-1:0][PSUM_W-1:0] pwr_sum;
  logic      [1:0][      PSUM_W-1:0]             total_sum;
  logic      [1:0][ CLIMB_ISUM_W-1:0]             current_sum;
  count_t    [1:0]                               samples;
  logic                                          pair_ok;

  lyr_climb_meas #(
      .PSUM_W(PSUM_W)
  ) u_meas (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run_now),
      .us_tick       (tick.us_tick),
      .window        (window_q),
      .half          (half_q),
      .open          (settle_hit),
      .open_half     (tick.pair_phase),
      .work_count    (work_count),
      .rail_est_valid(proxy.rail_est_valid),
      .total_pwr     (limit.total_pwr),
      .current       (telem.i_med[RAIL_COMPUTE]),
      .cluster_pwr   (proxy.cluster_pwr),
      .work_sum      (work_sum),
      .pwr_sum       (pwr_sum),
      .total_sum     (total_sum),
      .current_sum   (current_sum),
      .samples       (samples)
  );

  // Equal sample counts in the two windows, and the rail at the pair's entry
  assign pair_ok = !rail_off_q && (samples[0] == samples[1]) && (samples[1] != '0);

  // ==========================================================================
  // Pair-end schedule and phase tests
  // ==========================================================================
  logic   [ NUM_CLUSTERS-1:0]            sign_q;
  fcode_t [ NUM_CLUSTERS-1:0]            code_up_q;
  fcode_t [ NUM_CLUSTERS-1:0]            code_down_q;
  fcode_t [ NUM_CLUSTERS-1:0]            base;
  logic   [ NUM_CLUSTERS-1:0][REF_W-1:0] ref_sum;
  fcode_t [ NUM_CLUSTERS-1:0]            ref_base;
  logic   [ NUM_CLUSTERS-1:0]            ref_valid;
  logic                                  grad_mul_en;
  logic   [        MUL_W-1:0]            grad_mul_x;
  logic   [        MUL_W-1:0]            grad_mul_y;
  logic                                  budget_mul_en;
  logic   [        MUL_W-1:0]            budget_mul_x;
  logic   [        MUL_W-1:0]            budget_mul_y;
  logic   [       PROD_W-1:0]            product;
  logic                                  pair_valid;
  logic                                  pair_commit;
  logic                                  end_commit;
  logic   [ NUM_CLUSTERS-1:0]            measured;
  logic   [ NUM_CLUSTERS-1:0]            flag_halves;
  logic   [ NUM_CLUSTERS-1:0]            flag_pairs;
  logic   [ NUM_CLUSTERS-1:0]            flagged;
  logic                                  seq_first;
  logic                                  grad_on;
  logic   [              4:0]            grad_slot;
  logic   [CLUSTER_IDX_W-1:0]            grad_cluster;

  lyr_climb_seq #(
      .CNT_W (CNT_W),
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .REF_W (REF_W)
  ) u_seq (
      .clk           (clk),
      .rst_n         (rst_n),
      .go            (go),
      .abort         (stop),
      .commit        (cfg.commit),
      .pair_open     (pair_open_q),
      .commit_in_pair(commit_in_pair_q),
      .pair_ok       (pair_ok),
      .skip          (skip_q),
      .work_sum      (work_sum),
      .sign          (sign_q),
      .code_up       (code_up_q),
      .code_down     (code_down_q),
      .base          (base),
      .ref_sum       (ref_sum),
      .ref_base      (ref_base),
      .ref_valid     (ref_valid),
      .phase_thr     (cfg.climb_cfg.phase_thr),
      .grad_mul_en   (grad_mul_en),
      .grad_mul_x    (grad_mul_x),
      .grad_mul_y    (grad_mul_y),
      .budget_mul_en (budget_mul_en),
      .budget_mul_x  (budget_mul_x),
      .budget_mul_y  (budget_mul_y),
      .busy          (seq_busy),
      .done          (seq_done),
      .first         (seq_first),
      .grad_on       (grad_on),
      .grad_slot     (grad_slot),
      .grad_cluster  (grad_cluster),
      .product       (product),
      .pair_valid    (pair_valid),
      .pair_commit   (pair_commit),
      .end_commit    (end_commit),
      .measured      (measured),
      .flag_halves   (flag_halves),
      .flag_pairs    (flag_pairs)
  );

  assign flagged = flag_halves | flag_pairs;

  // ==========================================================================
  // Gradients, step rule and cluster state
  // ==========================================================================
  grad_t   [NUM_CLUSTERS-1:0] grad_t_filt;
  grad_t   [NUM_CLUSTERS-1:0] grad_p_filt;
  step_t   [NUM_CLUSTERS-1:0] step;
  fcode_t                     f_lo;
  fcode_t  [NUM_CLUSTERS-1:0] f_hi;
  fcode_t  [NUM_CLUSTERS-1:0] top;
  move_t   [NUM_CLUSTERS-1:0] move;
  cost_t   [NUM_CLUSTERS-1:0] cost;
  grad_t   [NUM_CLUSTERS-1:0] gain;
  logic    [NUM_CLUSTERS-1:0] elastic;
  lambda_t                    lambda_held;
  logic    [NUM_CLUSTERS-1:0] parked_now;
  logic    [NUM_CLUSTERS-1:0] limited;
  logic    [             3:0] chosen;

  lyr_climb_grad #(
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .PSUM_W(PSUM_W),
      .REF_W (REF_W),
      .MOVE_W(CLIMB_MOVE_W),
      .COST_W(CLIMB_COST_W)
  ) u_grad (
      .clk             (clk),
      .rst_n           (rst_n),
      .first           (seq_first),
      .grad_on         (grad_on),
      .grad_slot       (grad_slot),
      .grad_cluster    (grad_cluster),
      .product         (product),
      .start           (start),
      .work_sum        (work_sum),
      .pwr_sum         (pwr_sum),
      .sign            (sign_q),
      .code_up         (code_up_q),
      .code_down       (code_down_q),
      .measured        (measured),
      .flagged         (flagged),
      .end_commit      (end_commit),
      .cfg_delta       (cfg.climb_cfg.delta),
      .cfg_step_min    (cfg.climb_cfg.step_min),
      .cfg_step_max    (cfg.climb_cfg.step_max),
      .cfg_filt_k      (cfg.climb_cfg.filt_k),
      .cfg_kappa       (cfg.climb_cfg.kappa),
      .cfg_t_shift     (cfg.climb_cfg.t_shift),
      .cfg_p_shift     (cfg.climb_cfg.p_shift),
      .cfg_dead_band   (cfg.climb_cfg.dead_band),
      .cfg_lambda_shift(cfg.climb_cfg.lambda_shift),
      .mode            (cfg.arb_cfg.mode),
      .fmax            (cfg.arb_cfg.fmax),
      .ll_guard        (cfg.arb_cfg.ll_guard[RAIL_COMPUTE]),
      .vf              (cfg.vf[RAIL_COMPUTE]),
      .limit_ceiling   (limit.ceiling),
      .limit_active    (limit.ceil_active),
      .therm_ceiling   (therm.ceiling),
      .oc_active       (telem.oc_active),
      .oc_ceiling      (telem.oc_ceiling),
      .lambda          (limit.lambda),
      .lambda_min      (cfg.limit_cfg.lambda_min),
      .base            (base),
      .park_write      (last),
      .parked          (parked_now),
      .limited       (limited),
      .chosen          (chosen),
      .mul_en          (grad_mul_en),
      .mul_x           (grad_mul_x),
      .mul_y           (grad_mul_y),
      .grad_t_filt     (grad_t_filt),
      .grad_p_filt     (grad_p_filt),
      .step            (step),
      .ref_sum         (ref_sum),
      .ref_base        (ref_base),
      .ref_valid       (ref_valid),
      .move            (move),
      .cost            (cost),
      .gain            (gain),
      .elastic         (elastic),
      .lambda_held     (lambda_held),
      .f_lo            (f_lo),
      .f_hi            (f_hi),
      .top             (top)
  );

  // ==========================================================================
  // Crossings, step budget and the next pair
  // ==========================================================================
  logic        [       SUM_W-1:0] chosen_sum;
  logic signed [      HEAD_W-1:0] headroom;
  logic        [       PWR_W+1:0] asks;
  logic                           pass_up;
  logic        [       PWR_W+1:0] ask_max;
  logic signed [       PWR_W+2:0] room;
  logic        [NUM_CLUSTERS-1:0] kept;
  logic                           any_rise;
  logic        [            19:0] spread_delta;
  fcode_t      [NUM_CLUSTERS-1:0] clamp;
  fcode_t                         held_top;
  logic        [  VF_ENTRIES-1:0] usable;
  logic        [    VF_IDX_W-1:0] top_entry;
  logic        [             3:0] delta_code;
  logic        [    VF_IDX_W-1:0] entry;
  fcode_t      [NUM_CLUSTERS-1:0] up_next;
  fcode_t      [NUM_CLUSTERS-1:0] down_next;
  logic        [NUM_CLUSTERS-1:0] parked;
  logic                           budget_cut;
  logic                           half_delta;
  logic        [      LFSR_W-1:0] lfsr_q;
  logic        [      LFSR_W-1:0] lfsr_next;

  lyr_climb_budget #(
      .MUL_W (MUL_W),
      .PROD_W(PROD_W),
      .PSUM_W(PSUM_W),
      .SLOT_W(SLOT_W),
      .SUM_W (SUM_W),
      .HEAD_W(HEAD_W)
  ) u_budget (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (stop),
      .first           (seq_first),
      .go              (seq_done),
      .pair_valid      (pair_valid),
      .grad_on         (grad_on),
      .grad_slot       (grad_slot),
      .grad_cluster    (grad_cluster),
      .effic           (cfg.arb_cfg.mode == MODE_EFFIC),
      .cfg_delta       (cfg.climb_cfg.delta),
      .cfg_p_shift     (cfg.climb_cfg.p_shift),
      .cfg_lambda_shift(cfg.climb_cfg.lambda_shift),
      .cfg_dead_band   (cfg.climb_cfg.dead_band),
      .vf              (cfg.vf[RAIL_COMPUTE]),
      .ll_guard        (cfg.arb_cfg.ll_guard[RAIL_COMPUTE]),
      .limit           (cfg.limit_cfg.limit),
      .limit_guard_band(cfg.limit_cfg.guard),
      .total_pwr       (limit.total_pwr),
      .clk_fault       (dvfs.clk_fault),
      .fcode_held      (dvfs.fcode_held),
      .f_lo            (f_lo),
      .top             (top),
      .move            (move),
      .cost            (cost),
      .gain            (gain),
      .grad_t_filt     (grad_t_filt),
      .grad_p_filt     (grad_p_filt),
      .elastic         (elastic),
      .kept            (kept),
      .lambda          (lambda_held),
      .samples         (samples[1]),
      .total_sum       (total_sum),
      .current_sum     (current_sum),
      .voltage_now     (telem.v_med[RAIL_COMPUTE]),
      .current_now     (telem.i_med[RAIL_COMPUTE]),
      .current_stale   (telem.stale[RAIL_COMPUTE]),
      .current_limit   (cfg.limit_cfg.ilimit),
      .current_guard   (cfg.limit_cfg.iguard),
      .compute_gain    (cfg.telem_cfg.gain[RAIL_COMPUTE]),
      .vmap_slope      (cfg.proxy_cfg.vmap_slope),
      .sign_next       (lfsr_next[NUM_CLUSTERS-1:0]),
      .est_req         (proxy.est_req),
      .est_vcode       (proxy.est_vcode),
      .est_valid       (proxy.est_valid),
      .est_rail        (proxy.est_rail),
      .mul_en          (budget_mul_en),
      .mul_x           (budget_mul_x),
      .mul_y           (budget_mul_y),
      .product         (product),
      .base            (base),
      .entry           (entry),
      .busy            (budget_busy),
      .done            (last),
      .post_on         (post_on),
      .slot            (slot),
      .chosen          (chosen),
      .chosen_sum      (chosen_sum),
      .headroom        (headroom),
      .asks            (asks),
      .pass_up         (pass_up),
      .ask_max         (ask_max),
      .room            (room),
      .any_rise        (any_rise),
      .spread_delta    (spread_delta),
      .parked_now      (parked_now),
      .clamp           (clamp),
      .held_top        (held_top),
      .usable          (usable),
      .top_entry       (top_entry),
      .delta_code      (delta_code)
  );

  assign kept = measured & ~flagged;

  lyr_climb_pair #(
      .SLOT_W  (SLOT_W),
      .SLOT_NEW(SLOT_NEW),
      .SUM_W   (SUM_W),
      .HEAD_W  (HEAD_W)
  ) u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .abort       (stop),
      .last        (last),
      .post_on     (post_on),
      .slot        (slot),
      .chosen      (chosen),
      .chosen_sum  (chosen_sum),
      .headroom    (headroom),
      .any_rise    (any_rise),
      .spread_delta(spread_delta),
      .parked_now  (parked_now),
      .clamp       (clamp),
      .effic       (cfg.arb_cfg.mode == MODE_EFFIC),
      .elastic     (elastic),
      .cost        (cost),
      .asks        (asks),
      .pass_up     (pass_up),
      .room        (room),
      .limited   (limited),
      .move        (move),
      .top         (top),
      .f_hi        (f_hi),
      .f_lo        (f_lo),
      .held_top    (held_top),
      .usable      (usable),
      .top_entry   (top_entry),
      .vf          (cfg.vf[RAIL_COMPUTE]),
      .delta_code  (delta_code),
      .grant       (grant.grant),
      .base        (base),
      .up_next     (up_next),
      .down_next   (down_next),
      .entry       (entry),
      .parked      (parked),
      .budget_cut  (budget_cut),
      .half_delta  (half_delta)
  );

  // ==========================================================================
  // Price strobe to the limiter
  // ==========================================================================
  // A pair that kept no cluster has nothing to price, so λ holds
  logic price_valid_q;
  logic price_due;
  logic en_price_valid;

  assign price_due      = last && pair_valid && (kept != '0);
  assign en_price_valid = price_due || price_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      price_valid_q <= 1'b0;
    end else if (en_price_valid) begin
      price_valid_q <= price_due;
    end
  end

  // ==========================================================================
  // Sign pattern
  // ==========================================================================
  logic en_lfsr;

  always_comb begin
    lfsr_next = lfsr_q;
    for (int i = 0; i < NUM_CLUSTERS; i++) begin
      lfsr_next = (lfsr_next >> 1) ^ (lfsr_next[0] ? LFSR_TAPS : '0);
    end
  end

  assign en_lfsr = start || last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lfsr_q <= '0;
    end else if (en_lfsr) begin
      if (start) begin
        lfsr_q <= (cfg.climb_cfg.seed == '0) ? LFSR_W'(1) : cfg.climb_cfg.seed;
      end else begin
        lfsr_q <= lfsr_next;
      end
    end
  end

  // ==========================================================================
  // Pair codes and requests
  // ==========================================================================
  logic en_codes;

  assign en_codes = last || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sign_q      <= '0;
      code_up_q   <= '0;
      code_down_q <= '0;
    end else if (en_codes) begin
      sign_q      <= start ? '0 : lfsr_next[NUM_CLUSTERS-1:0];
      code_up_q   <= up_next;
      code_down_q <= down_next;
    end
  end

  // Idle requests follow the grant, so a mode entry moves nothing
  logic [NUM_CLUSTERS-1:0] en_request;
  logic                    take_minus;

  assign take_minus = mid_tick && run_q && run_now && pair_open_q;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_request
    assign en_request[c] = (!run_now && (request_q[c] != grant.grant[c])) || start || last ||
                           take_minus;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        request_q[c] <= FCODE_NONE;
      end else if (en_request[c]) begin
        if (!run_now || start) begin
          request_q[c] <= grant.grant[c];
        end else if (last) begin
          request_q[c] <= lfsr_next[c] ? up_next[c] : down_next[c];
        end else begin
          request_q[c] <= sign_q[c] ? code_down_q[c] : code_up_q[c];
        end
      end
    end
  end

  // ==========================================================================
  // Status, counters and events
  // ==========================================================================
  logic   [NUM_CLUSTERS-1:0] discard_q;
  logic                      pair_active_q;
  count_t                    pairs_q;
  count_t                    discards_q;
  logic                      irq_q;
  event_t                    ev_q;

  lyr_climb_status u_status (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .stop       (stop),
      .last       (last),
      .run_now    (run_now),
      .irq_due    (irq_due),
      .pair_phase (tick.pair_phase),
      .pair_valid (pair_valid),
      .pair_commit(pair_commit),
      .flagged    (flagged),
      .flag_pairs (flag_pairs),
      .flag_halves(flag_halves),
      .sign       (sign_q),
      .settle_hit (settle_hit),
      .no_settle  (no_settle),
      .left_now   (left_now),
      .fault_now  (fault_now),
      .mode       (cfg.arb_cfg.mode),
      .seed       (cfg.climb_cfg.seed),
      .discard    (discard_q),
      .pair_active(pair_active_q),
      .pairs      (pairs_q),
      .discards   (discards_q),
      .irq        (irq_q),
      .climb_event(ev_q)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    stat.irq_climb                   = '0;
    stat.irq_climb[IRQ_PAIR_DISCARD] = irq_q;
  end

  assign stat.pair_discard_count = discards_q;
  assign events.ev_climb         = ev_q;

  assign climb.request           = request_q;
  assign climb.base              = base;
  assign climb.step              = step;
  assign climb.grad_t_filt       = grad_t_filt;
  assign climb.grad_p_filt       = grad_p_filt;
  assign climb.sign_pattern      = sign_q;
  assign climb.discard_mask      = discard_q;
  assign climb.skip_mask         = skip_q;
  assign climb.pair_active       = pair_active_q;
  assign climb.pair_count        = pairs_q;
  assign climb.parked            = parked;
  assign climb.budget_cut        = budget_cut;
  assign climb.half_delta        = half_delta;
  assign climb.entry             = entry;
  assign climb.running           = run_q;
  assign climb.price_valid       = price_valid_q;
  assign climb.asks              = asks;
  assign climb.ask_max           = ask_max;
  assign climb.room              = room;

  // CLIMB_CFG0 bits 19:16 are reserved
  logic unused_inputs;
  assign unused_inputs = ^cfg.climb_cfg.rail_shift;

endmodule
