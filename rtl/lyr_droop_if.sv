// ============================================================================
// lyr_droop_if.sv : droop state and throttle bridge requests
// ============================================================================

interface lyr_droop_if;
  import lyr_pkg::*;

  logic      [NUM_CLUSTERS-1:0] droop_active;
  logic      [NUM_CLUSTERS-1:0] stretch;
  throttle_t [NUM_CLUSTERS-1:0] throttle;
  logic      [NUM_CLUSTERS-1:0] bridge_req;
  throttle_t                    bridge_level;

  modport droop (output droop_active, stretch, throttle, input bridge_req, bridge_level);
  modport dvfs  (input droop_active, output bridge_req, bridge_level);
  modport regs  (input droop_active, stretch, throttle);

endinterface
