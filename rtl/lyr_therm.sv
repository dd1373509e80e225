// ============================================================================
// lyr_therm.sv : thermal zones, throttling and trip
// ============================================================================

module lyr_therm
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [NUM_SENSORS-1:0][TEMP_W-1:0] therm_code,
    input  logic [NUM_SENSORS-1:0]             therm_valid,
    output logic                               emergency_shutdown,

    lyr_cfg_if.therm   cfg,
    lyr_tick_if.unit   tick,
    lyr_dvfs_if.therm  dvfs,
    lyr_therm_if.therm therm,
    lyr_stat_if.therm  stat,
    lyr_event_if.therm events
);

  // Not built yet: no ceiling, no trip
  assign emergency_shutdown = 1'b0;
  assign therm.ceiling      = {NUM_CLUSTERS{FCODE_NONE}};
  assign therm.zone_temp    = '0;
  assign therm.zone_stale   = '0;
  assign therm.throttling   = '0;
  assign therm.sensor_stale = '0;
  assign therm.trip         = 1'b0;
  assign stat.irq_therm     = '0;
  assign events.ev_therm    = '0;

  logic unused_inputs;
  assign unused_inputs = ^{clk, rst_n, therm_code, therm_valid, cfg.enable, cfg.therm_cfg,
                           cfg.zone_map, tick.us_tick, dvfs.fcode_ack};

endmodule
