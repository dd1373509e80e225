// ============================================================================
// lyr_therm_flat.sv : thermal unit with flat ports for equivalence
// ============================================================================

module lyr_therm_flat
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sensors
    input  logic [NUM_SENSORS-1:0][TEMP_W-1:0] therm_code,
    input  logic [NUM_SENSORS-1:0]             therm_valid,
    output logic                               emergency_shutdown,

    // Configuration
    input logic       enable,
    input cfg_therm_t therm_cfg,
    input zone_map_t  zone_map,

    // Timebase
    input logic       us_tick,
    input logic       epoch_tick,
    input logic       pair_phase,
    input timestamp_t timestamp,

    // Sequencer and log
    input fcode_t [NUM_CLUSTERS-1:0] fcode_ack,
    input logic                      ready_therm,

    // Thermal outputs
    output fcode_t [NUM_CLUSTERS-1:0] ceiling,
    output temp_t  [   NUM_ZONES-1:0] zone_temp,
    output logic   [   NUM_ZONES-1:0] zone_stale,
    output logic   [   NUM_ZONES-1:0] throttling,
    output logic   [ NUM_SENSORS-1:0] sensor_stale,
    output logic                      trip,
    output irq_vec_t                  irq_therm,
    output event_t                    ev_therm
);

  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_therm_if therm_bus ();
  lyr_stat_if stat_bus ();
  lyr_event_if event_bus ();

  // Inputs
  assign cfg_bus.enable        = enable;
  assign cfg_bus.therm_cfg     = therm_cfg;
  assign cfg_bus.zone_map      = zone_map;
  assign tick_bus.us_tick      = us_tick;
  assign tick_bus.epoch_tick   = epoch_tick;
  assign tick_bus.pair_phase   = pair_phase;
  assign tick_bus.timestamp    = timestamp;
  assign dvfs_bus.fcode_ack    = fcode_ack;
  assign event_bus.ready_therm = ready_therm;

  lyr_therm u_therm (
      .clk               (clk),
      .rst_n             (rst_n),
      .therm_code        (therm_code),
      .therm_valid       (therm_valid),
      .emergency_shutdown(emergency_shutdown),
      .cfg               (cfg_bus.therm),
      .tick              (tick_bus.unit),
      .dvfs              (dvfs_bus.therm),
      .therm             (therm_bus.therm),
      .stat              (stat_bus.therm),
      .events            (event_bus.therm)
  );

  // Outputs
  assign ceiling      = therm_bus.ceiling;
  assign zone_temp    = therm_bus.zone_temp;
  assign zone_stale   = therm_bus.zone_stale;
  assign throttling   = therm_bus.throttling;
  assign sensor_stale = therm_bus.sensor_stale;
  assign trip         = therm_bus.trip;
  assign irq_therm    = stat_bus.irq_therm;
  assign ev_therm     = event_bus.ev_therm;

endmodule
