// ============================================================================
// lyr_droop.sv : droop detection, stretch and throttle merge
// ============================================================================

module lyr_droop
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0] tmargin,
    output logic [NUM_CLUSTERS-1:0]                 stretch_req,
    output logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level,

    lyr_cfg_if.droop   cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.droop telem,
    lyr_droop_if.droop droop,
    lyr_stat_if.droop  stat,
    lyr_event_if.droop events
);

  // Not built yet: no droop, no throttle
  assign stretch_req        = '0;
  assign throttle_level     = '0;
  assign droop.droop_active = '0;
  assign droop.stretch      = '0;
  assign droop.throttle     = '0;
  assign stat.irq_droop     = '0;
  assign stat.droop_count   = '0;
  assign events.ev_droop    = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, tmargin, cfg.enable, cfg.droop_cfg, tick.us_tick,
                           telem.oc_alert, droop.bridge_req, droop.bridge_level};

endmodule
