// ============================================================================
// lyr_proxy.sv : activity-based power estimate and calibration
// ============================================================================

module lyr_proxy
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]                         act_valid,
    input logic [NUM_CLUSTERS-1:0][NUM_ACT-1:0][ACT_W-1:0] act_count,

    lyr_cfg_if.proxy   cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.proxy telem,
    lyr_dvfs_if.proxy  dvfs,
    lyr_therm_if.proxy therm,
    lyr_proxy_if.proxy proxy,
    lyr_stat_if.proxy  stat,
    lyr_event_if.proxy events
);

  // ==========================================================================
  // Round schedule
  // ==========================================================================
  logic                          taken;
  logic                          est_pending;
  logic                          est_running;
  logic                          est_pass;
  vcode_t                        est_pass_vcode;

  logic                          round_last;
  logic                          pass_last;
  logic                          take;
  logic    [  CLUSTER_IDX_W-1:0] take_cluster;
  logic                          snap_stale;
  sample_t                       snap_vmed;
  vcode_t                        snap_vcode;
  temp_t   [   NUM_CLUSTERS-1:0] snap_temp;
  logic                          vmap_hit;
  logic                          volt_hit;
  logic                          vpoint_hit;
  logic                          square_hit;
  logic                          q_hit;
  logic                          rail_hit;
  logic                          act_issue;
  logic    [$clog2(NUM_ACT)-1:0] issue_count;
  logic                          dyn_hit;
  logic    [  CLUSTER_IDX_W-1:0] dyn_cluster;
  logic                          tpoint_hit;
  logic                          corner_hit;
  logic                          la_mul_hit;
  logic                          lb_mul_hit;
  logic                          la_hit;
  logic                          lb_hit;
  logic                          p_mul_hit;
  logic                          lv_mul_hit;
  logic                          p_hit;
  logic                          leak_hit;
  logic                          est_mul_hit;
  logic                          est_hit;
  logic    [  CLUSTER_IDX_W-1:0] tpoint_cluster;
  logic    [  CLUSTER_IDX_W-1:0] p_mul_cluster;
  logic    [  CLUSTER_IDX_W-1:0] est_cluster;
  logic                          clamp_hit;
  logic                          sample_hit;
  logic                          compare_hit;
  logic                          form_hit;
  logic                          write_hit;

  lyr_proxy_round u_round (
      .clk           (clk),
      .rst_n         (rst_n),
      .us_tick       (tick.us_tick),
      .stale         (telem.stale[RAIL_COMPUTE]),
      .v_med         (telem.v_med[RAIL_COMPUTE]),
      .vcode_out     (dvfs.vcode_out[RAIL_COMPUTE]),
      .vcode_ack     (dvfs.vcode_ack[RAIL_COMPUTE]),
      .zone_temp     (therm.zone_temp[NUM_CLUSTERS-1:0]),
      .est_pending   (est_pending),
      .est_running   (est_running),
      .est_pass      (est_pass),
      .round_last    (round_last),
      .pass_last     (pass_last),
      .take          (take),
      .take_cluster  (take_cluster),
      .taken         (taken),
      .snap_stale    (snap_stale),
      .snap_vmed     (snap_vmed),
      .snap_vcode    (snap_vcode),
      .snap_temp     (snap_temp),
      .vmap_hit      (vmap_hit),
      .volt_hit      (volt_hit),
      .vpoint_hit    (vpoint_hit),
      .square_hit    (square_hit),
      .q_hit         (q_hit),
      .rail_hit      (rail_hit),
      .act_issue     (act_issue),
      .issue_count   (issue_count),
      .dyn_hit       (dyn_hit),
      .dyn_cluster   (dyn_cluster),
      .tpoint_hit    (tpoint_hit),
      .corner_hit    (corner_hit),
      .la_mul_hit    (la_mul_hit),
      .lb_mul_hit    (lb_mul_hit),
      .la_hit        (la_hit),
      .lb_hit        (lb_hit),
      .p_mul_hit     (p_mul_hit),
      .lv_mul_hit    (lv_mul_hit),
      .p_hit         (p_hit),
      .leak_hit      (leak_hit),
      .est_mul_hit   (est_mul_hit),
      .est_hit       (est_hit),
      .tpoint_cluster(tpoint_cluster),
      .p_mul_cluster (p_mul_cluster),
      .est_cluster   (est_cluster),
      .clamp_hit     (clamp_hit),
      .sample_hit    (sample_hit),
      .compare_hit   (compare_hit),
      .form_hit      (form_hit),
      .write_hit     (write_hit)
  );

  // ==========================================================================
  // Capture
  // ==========================================================================
  logic [     NUM_ACT-1:0][ACT_W-1:0] batch;
  logic [NUM_CLUSTERS-1:0]            overrun;

  lyr_proxy_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .act_valid   (act_valid),
      .act_count   (act_count),
      .take        (take),
      .take_cluster(take_cluster),
      .taken       (taken),
      .batch       (batch),
      .overrun     (overrun)
  );

  // ==========================================================================
  // Cluster and rail estimates
  // ==========================================================================
  pwr_t                      est_value;
  logic   [NUM_CLUSTERS-1:0] cluster_valid;
  pwr_t   [NUM_CLUSTERS-1:0] cluster_pwr;
  logic                      rail_valid;
  pwr_t                      rail_est;
  scale_t                    scale;

  lyr_proxy_power u_power (
      .clk           (clk),
      .rst_n         (rst_n),
      .vmap_hit      (vmap_hit),
      .volt_hit      (volt_hit),
      .vpoint_hit    (vpoint_hit),
      .square_hit    (square_hit),
      .q_hit         (q_hit),
      .rail_hit      (rail_hit),
      .act_issue     (act_issue),
      .issue_count   (issue_count),
      .dyn_hit       (dyn_hit),
      .dyn_cluster   (dyn_cluster),
      .tpoint_hit    (tpoint_hit),
      .corner_hit    (corner_hit),
      .la_mul_hit    (la_mul_hit),
      .lb_mul_hit    (lb_mul_hit),
      .la_hit        (la_hit),
      .lb_hit        (lb_hit),
      .p_mul_hit     (p_mul_hit),
      .lv_mul_hit    (lv_mul_hit),
      .p_hit         (p_hit),
      .leak_hit      (leak_hit),
      .est_mul_hit   (est_mul_hit),
      .est_hit       (est_hit),
      .tpoint_cluster(tpoint_cluster),
      .p_mul_cluster (p_mul_cluster),
      .est_cluster   (est_cluster),
      .est_running   (est_running),
      .est_pass_vcode(est_pass_vcode),
      .snap_stale    (snap_stale),
      .snap_vmed     (snap_vmed),
      .snap_vcode    (snap_vcode),
      .snap_temp     (snap_temp),
      .batch         (batch),
      .scale         (scale),
      .vmap_slope    (cfg.proxy_cfg.vmap_slope),
      .vmap_offset   (cfg.proxy_cfg.vmap_offset),
      .dyn_shift     (cfg.proxy_cfg.dyn_shift),
      .leak_v_base   (cfg.proxy_cfg.leak_v_base),
      .leak_v_shift  (cfg.proxy_cfg.leak_v_shift),
      .leak_t_base   (cfg.proxy_cfg.leak_t_base),
      .leak_t_shift  (cfg.proxy_cfg.leak_t_shift),
      .base_power    (cfg.proxy_cfg.base_power),
      .leak          (cfg.leak),
      .act_weight    (cfg.act_weight),
      .est_value     (est_value),
      .cluster_valid (cluster_valid),
      .cluster_pwr   (cluster_pwr),
      .rail_valid    (rail_valid),
      .rail_est      (rail_est)
  );

  // --------------------------------------------------------------------------
  // Rail estimates at requested codes
  // --------------------------------------------------------------------------
  logic       est_valid;
  pwr_t [1:0] est_rail;

  lyr_proxy_est u_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .est_req    (proxy.est_req),
      .est_vcode  (proxy.est_vcode),
      .est_valid  (est_valid),
      .est_rail   (est_rail),
      .round_last (round_last),
      .pass_last  (pass_last),
      .pending    (est_pending),
      .running    (est_running),
      .pass       (est_pass),
      .pass_vcode (est_pass_vcode),
      .est_hit    (est_hit),
      .est_cluster(est_cluster),
      .est_value  (est_value),
      .base_power (cfg.proxy_cfg.base_power)
  );

  // ==========================================================================
  // Calibration
  // ==========================================================================
  logic scale_at_min;
  logic scale_at_max;
  logic bound_event;
  logic [1:0] bound_index;
  scale_t bound_scale;

  lyr_proxy_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .clamp      (clamp_hit),
      .sample     (sample_hit),
      .compare    (compare_hit),
      .form       (form_hit),
      .write      (write_hit),
      .stale      (snap_stale),
      .rail_est   (rail_est),
      .rail_pwr   (telem.rail_pwr[RAIL_COMPUTE]),
      .cal_us     (cfg.proxy_cfg.cal_us),
      .cal_step   (cfg.proxy_cfg.cal_step),
      .cal_dead   (cfg.proxy_cfg.cal_dead),
      .scale_min  (cfg.proxy_cfg.scale_min),
      .scale_max  (cfg.proxy_cfg.scale_max),
      .scale      (scale),
      .at_min     (scale_at_min),
      .at_max     (scale_at_max),
      .bound_event(bound_event),
      .bound_index(bound_index),
      .bound_scale(bound_scale)
  );

  // ==========================================================================
  // Overrun count, interrupt and events
  // ==========================================================================
  count_t overrun_count;
  logic   overrun_irq;
  event_t proxy_event;

  lyr_proxy_event u_event (
      .clk          (clk),
      .rst_n        (rst_n),
      .overrun      (overrun),
      .bound_event  (bound_event),
      .bound_index  (bound_index),
      .bound_scale  (bound_scale),
      .overrun_count(overrun_count),
      .irq          (overrun_irq),
      .proxy_event  (proxy_event)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    stat.irq_proxy                  = '0;
    stat.irq_proxy[IRQ_ACT_OVERRUN] = overrun_irq;
  end

  assign stat.overrun_count   = overrun_count;
  assign events.ev_proxy      = proxy_event;
  assign proxy.rail_est_valid = rail_valid;
  assign proxy.rail_est       = rail_est;
  assign proxy.cluster_valid  = cluster_valid;
  assign proxy.cluster_pwr    = cluster_pwr;
  assign proxy.scale          = scale;
  assign proxy.cal_frozen     = snap_stale;
  assign proxy.scale_at_min   = scale_at_min;
  assign proxy.scale_at_max   = scale_at_max;
  assign proxy.est_valid      = est_valid;
  assign proxy.est_rail       = est_rail;

  // The unit runs whether or not the controller is enabled. The outstanding
  // code is taken whether or not its command is still in flight, and the
  // measured power is read at its fixed step rather than at its valid.
  logic unused_inputs;
  assign unused_inputs = ^{cfg.enable, telem.pwr_valid, telem.v_med[RAIL_UNCORE],
                           telem.stale[RAIL_UNCORE], telem.rail_pwr[RAIL_UNCORE],
                           dvfs.vcode_ack[RAIL_UNCORE], dvfs.vcode_out[RAIL_UNCORE], dvfs.rail_busy,
                           therm.zone_temp[ZONE_UNCORE], tick.epoch_tick, tick.pair_phase,
                           tick.timestamp};

endmodule
