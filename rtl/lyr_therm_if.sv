// ============================================================================
// lyr_therm_if.sv : thermal ceilings and trip
// ============================================================================

interface lyr_therm_if;
  import lyr_pkg::*;

  fcode_t [NUM_CLUSTERS-1:0]       ceiling;
  temp_t  [NUM_ZONES-1:0]          zone_temp;
  logic   [NUM_ZONES-1:0]          zone_stale;
  logic                            trip;

  modport therm (output ceiling, zone_temp, zone_stale, trip);
  modport arb   (input ceiling, trip);
  modport dvfs  (input trip);
  modport proxy (input zone_temp);
  modport regs  (input zone_temp, zone_stale, trip);

endinterface
