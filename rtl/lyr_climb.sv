// ============================================================================
// lyr_climb.sv : simultaneous-perturbation frequency climber
// ============================================================================

module lyr_climb
  import lyr_pkg::*;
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

  // Not built yet: no request below FMAX
  assign climb.request         = {NUM_CLUSTERS{FCODE_NONE}};
  assign climb.base            = '0;
  assign climb.step            = '0;
  assign climb.grad_t_filt     = '0;
  assign climb.grad_p_filt     = '0;
  assign climb.sign_pattern    = '0;
  assign climb.discard_mask    = '0;
  assign climb.skip_mask       = '0;
  assign climb.pair_active     = 1'b0;
  assign climb.pair_count      = '0;
  assign stat.irq_climb        = '0;
  assign stat.pair_discard_count = '0;
  assign events.ev_climb       = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, work_count, cfg.enable, cfg.commit, cfg.climb_cfg,
                           cfg.arb_cfg, cfg.vf, tick.us_tick, limit.ceiling, limit.lambda,
                           telem.oc_ceiling, therm.ceiling, grant.grant, dvfs.fcode_ack,
                           proxy.cluster_pwr, proxy.rail_est};

endmodule
