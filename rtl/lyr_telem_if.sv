// ============================================================================
// lyr_telem_if.sv : rail telemetry and overcurrent fast path
// ============================================================================

interface lyr_telem_if;
  import lyr_pkg::*;

  // Per microsecond
  logic                      pwr_valid;
  rail_pwr_t [NUM_RAILS-1:0] rail_pwr;
  sample_t   [NUM_RAILS-1:0] v_med;
  sample_t   [NUM_RAILS-1:0] i_med;
  logic      [NUM_RAILS-1:0] stale;

  // Overcurrent fast path
  logic      [NUM_RAILS-1:0] oc_alert;
  logic                      oc_active;
  fcode_t                    oc_ceiling;

  modport telem (
    output pwr_valid, rail_pwr, v_med, i_med, stale,
    output oc_alert, oc_active, oc_ceiling
  );

  modport limit (input pwr_valid, rail_pwr, i_med, stale);
  modport arb   (input oc_active, oc_ceiling);
  modport proxy (input pwr_valid, rail_pwr, v_med, stale);
  modport droop (input oc_alert);
  modport climb (input v_med, i_med, stale, oc_active, oc_ceiling);
  modport log   (input pwr_valid, rail_pwr);
  modport regs  (input rail_pwr, v_med, i_med, stale, oc_alert, oc_active, oc_ceiling);

endinterface
