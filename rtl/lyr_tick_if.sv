// ============================================================================
// lyr_tick_if.sv : microsecond and epoch timebase
// ============================================================================

interface lyr_tick_if;
  import lyr_pkg::*;

  logic       us_tick;
  logic       epoch_tick;
  logic       pair_phase;
  timestamp_t timestamp;

  modport timebase (output us_tick, epoch_tick, pair_phase, timestamp);
  modport unit     (input us_tick, epoch_tick, pair_phase, timestamp);

endinterface
