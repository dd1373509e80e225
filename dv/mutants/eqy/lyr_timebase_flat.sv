// ============================================================================
// lyr_timebase_flat.sv : timebase with flat ports for equivalence
// ============================================================================

module lyr_timebase_flat
  import lyr_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  cfg_time_t  time_cfg,
    output logic       us_tick,
    output logic       epoch_tick,
    output logic       pair_phase,
    output timestamp_t timestamp
);

  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();

  assign cfg_bus.time_cfg = time_cfg;

  lyr_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.timebase),
      .tick (tick_bus.timebase)
  );

  assign us_tick    = tick_bus.us_tick;
  assign epoch_tick = tick_bus.epoch_tick;
  assign pair_phase = tick_bus.pair_phase;
  assign timestamp  = tick_bus.timestamp;

endmodule
