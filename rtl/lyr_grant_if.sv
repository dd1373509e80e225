// ============================================================================
// lyr_grant_if.sv : arbiter grants and rail targets
// ============================================================================

interface lyr_grant_if;
  import lyr_pkg::*;

  fcode_t [NUM_CLUSTERS-1:0] grant;
  cut_t   [NUM_CLUSTERS-1:0] cut;
  fcode_t                    grant_max;
  vcode_t [NUM_RAILS-1:0]    rail_target;

  modport arb   (output grant, cut, grant_max, rail_target);
  modport dvfs  (input grant, cut, rail_target);
  modport limit (input grant_max);
  modport climb (input grant);
  modport regs  (input grant, rail_target);

endinterface
