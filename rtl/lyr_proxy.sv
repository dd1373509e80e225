// ============================================================================
// lyr_proxy.sv : activity-based power estimate and calibration
// ============================================================================

module lyr_proxy
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]                       act_valid,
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

  // Not built yet: no estimate
  assign proxy.rail_est_valid = 1'b0;
  assign proxy.rail_est       = '0;
  assign proxy.cluster_valid  = '0;
  assign proxy.cluster_pwr    = '0;
  assign proxy.scale          = '0;
  assign proxy.cal_frozen     = 1'b0;
  assign proxy.scale_at_min   = 1'b0;
  assign proxy.scale_at_max   = 1'b0;
  assign stat.irq_proxy       = '0;
  assign stat.overrun_count   = '0;
  assign events.ev_proxy      = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, act_valid, act_count, cfg.enable, cfg.proxy_cfg, cfg.leak,
                           cfg.act_weight, tick.us_tick, telem.pwr_valid, telem.rail_pwr,
                           telem.v_med, telem.stale, dvfs.vcode_ack, dvfs.vcode_out,
                           dvfs.rail_busy, therm.zone_temp};

endmodule
