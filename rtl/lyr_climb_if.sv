// ============================================================================
// lyr_climb_if.sv : climber frequency requests
// ============================================================================

interface lyr_climb_if;
  import lyr_pkg::*;

  fcode_t [NUM_CLUSTERS-1:0] request;
  fcode_t [NUM_CLUSTERS-1:0] base;

  modport climb (output request, base);
  modport arb   (input request);
  modport regs  (input request, base);

endinterface
