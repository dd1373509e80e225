// ============================================================================
// lyr_therm_if.sv : thermal ceilings and trip
// ============================================================================

interface lyr_therm_if;
  import lyr_pkg::*;

  fcode_t [NUM_CLUSTERS-1:0]       ceiling;
  temp_t  [NUM_ZONES-1:0]          zone_temp;
  logic   [NUM_ZONES-1:0]          zone_stale;
  logic   [NUM_ZONES-1:0]          throttling;
  logic   [NUM_SENSORS-1:0]        sensor_stale;
  logic                            trip;

  modport therm (output ceiling, zone_temp, zone_stale, throttling, sensor_stale, trip);
  modport arb   (input ceiling, trip);
  modport dvfs  (input trip);
  modport proxy (input zone_temp);
  modport climb (input ceiling);
  modport regs  (input ceiling, zone_temp, zone_stale, throttling, sensor_stale, trip);

endinterface
