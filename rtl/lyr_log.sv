// ============================================================================
// lyr_log.sv : residency, energy and event log
// ============================================================================

module lyr_log
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lyr_cfg_if.log     cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.log   telem,
    lyr_proxy_if.log   proxy,
    lyr_dvfs_if.log    dvfs,
    lyr_event_if.log   events,
    lyr_log_bus_if.log log_bus,
    lyr_stat_if.log    stat
);

  // Not built yet: every window access is refused
  assign log_bus.ready       = 1'b1;
  assign log_bus.err         = 1'b1;
  assign log_bus.rdata       = '0;
  assign stat.irq_log        = '0;
  assign stat.log_drop_count = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, cfg.enable, cfg.log_cfg, cfg.arb_cfg, cfg.vf, tick.us_tick,
                           tick.timestamp, telem.pwr_valid, telem.rail_pwr, proxy.cluster_valid,
                           proxy.cluster_pwr, dvfs.fcode_ack, dvfs.vcode_ack, dvfs.running,
                           events.ev_regs, events.ev_telem, events.ev_proxy, events.ev_limit,
                           events.ev_climb, events.ev_therm, events.ev_droop, events.ev_dvfs,
                           log_bus.req, log_bus.addr, log_bus.clear,
                           lyr_regs_pkg::LOG_CLEAR_RESIDENCY[0], lyr_regs_pkg::LOG_CLEAR_ENERGY[0],
                           lyr_regs_pkg::LOG_CLEAR_EVENTS[0]};

endmodule
