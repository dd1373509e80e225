// ============================================================================
// lyr_proxy_flat.sv : power proxy with flat ports for equivalence
// ============================================================================

module lyr_proxy_flat
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Activity
    input logic [NUM_CLUSTERS-1:0]                         act_valid,
    input logic [NUM_CLUSTERS-1:0][NUM_ACT-1:0][ACT_W-1:0] act_count,

    // Configuration
    input logic        enable,
    input cfg_proxy_t  proxy_cfg,
    input leak_table_t leak,
    input act_weight_t act_weight,

    // Timebase
    input logic       us_tick,
    input logic       epoch_tick,
    input logic       pair_phase,
    input timestamp_t timestamp,

    // Telemetry, sequencer and thermal state
    input logic                      pwr_valid,
    input rail_pwr_t [NUM_RAILS-1:0] rail_pwr,
    input sample_t   [NUM_RAILS-1:0] v_med,
    input logic      [NUM_RAILS-1:0] stale,
    input vcode_t    [NUM_RAILS-1:0] vcode_ack,
    input vcode_t    [NUM_RAILS-1:0] vcode_out,
    input logic      [NUM_RAILS-1:0] rail_busy,
    input temp_t     [NUM_ZONES-1:0] zone_temp,

    // Climber's rail estimate request
    input logic         est_req,
    input vcode_t [1:0] est_vcode,

    // Proxy outputs
    output logic                    rail_est_valid,
    output pwr_t                    rail_est,
    output logic [NUM_CLUSTERS-1:0] cluster_valid,
    output pwr_t [NUM_CLUSTERS-1:0] cluster_pwr,
    output scale_t                  scale,
    output logic                    cal_frozen,
    output logic                    scale_at_min,
    output logic                    scale_at_max,
    output logic                    est_valid,
    output pwr_t   [1:0]            est_rail,
    output irq_vec_t                irq_proxy,
    output count_t                  overrun_count,
    output event_t                  ev_proxy
);

  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();
  lyr_telem_if telem_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_therm_if therm_bus ();
  lyr_proxy_if proxy_bus ();
  lyr_stat_if stat_bus ();
  lyr_event_if event_bus ();

  // Inputs
  assign cfg_bus.enable       = enable;
  assign cfg_bus.proxy_cfg    = proxy_cfg;
  assign cfg_bus.leak         = leak;
  assign cfg_bus.act_weight   = act_weight;
  assign tick_bus.us_tick     = us_tick;
  assign tick_bus.epoch_tick  = epoch_tick;
  assign tick_bus.pair_phase  = pair_phase;
  assign tick_bus.timestamp   = timestamp;
  assign telem_bus.pwr_valid  = pwr_valid;
  assign telem_bus.rail_pwr   = rail_pwr;
  assign telem_bus.v_med      = v_med;
  assign telem_bus.stale      = stale;
  assign dvfs_bus.vcode_ack   = vcode_ack;
  assign dvfs_bus.vcode_out   = vcode_out;
  assign dvfs_bus.rail_busy   = rail_busy;
  assign therm_bus.zone_temp  = zone_temp;
  assign proxy_bus.est_req    = est_req;
  assign proxy_bus.est_vcode  = est_vcode;

  lyr_proxy u_proxy (
      .clk      (clk),
      .rst_n    (rst_n),
      .act_valid(act_valid),
      .act_count(act_count),
      .cfg      (cfg_bus.proxy),
      .tick     (tick_bus.unit),
      .telem    (telem_bus.proxy),
      .dvfs     (dvfs_bus.proxy),
      .therm    (therm_bus.proxy),
      .proxy    (proxy_bus.proxy),
      .stat     (stat_bus.proxy),
      .events   (event_bus.proxy)
  );

  // Grid fractions and multiplier operand as they can reach a product. A
  // fraction at grid point 7 and an operand b against a zero operand a add
  // nothing, so they are compared only where they count.
  (* keep *) logic [7:0] vfrac_used;
  (* keep *) logic [7:0] tfrac_used;
  (* keep *) logic [15:0] op_b_used;

  assign vfrac_used = (u_proxy.u_power.vpoint_q == 3'd7) ? '0 : u_proxy.u_power.vfrac_q;
  assign tfrac_used = (u_proxy.u_power.tpoint_q == 3'd7) ? '0 : u_proxy.u_power.tfrac_q;
  assign op_b_used  = (u_proxy.u_power.u_mul.op_a_q == '0) ? '0 : u_proxy.u_power.u_mul.op_b_q;

  // Outputs
  assign rail_est_valid = proxy_bus.rail_est_valid;
  assign rail_est       = proxy_bus.rail_est;
  assign cluster_valid  = proxy_bus.cluster_valid;
  assign cluster_pwr    = proxy_bus.cluster_pwr;
  assign scale          = proxy_bus.scale;
  assign cal_frozen     = proxy_bus.cal_frozen;
  assign scale_at_min   = proxy_bus.scale_at_min;
  assign scale_at_max   = proxy_bus.scale_at_max;
  assign est_valid      = proxy_bus.est_valid;
  assign est_rail       = proxy_bus.est_rail;
  assign irq_proxy      = stat_bus.irq_proxy;
  assign overrun_count  = stat_bus.overrun_count;
  assign ev_proxy       = event_bus.ev_proxy;

endmodule
