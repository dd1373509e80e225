// ============================================================================
// lyr_limit_if.sv : limiter outputs
// ============================================================================

interface lyr_limit_if;
  import lyr_pkg::*;

  fcode_t                      ceiling;
  logic                        ceil_active;
  headroom_t                   headroom;
  lambda_t                     lambda;
  logic                        lambda_valid;
  pwr_t                        total_pwr;
  pwr_t [NUM_WINDOWS-1:0]      window;
  sample_t                     i_filt;

  modport limit (
    output ceiling, ceil_active, headroom, lambda, lambda_valid,
    output total_pwr, window, i_filt
  );

  modport arb   (input ceiling, ceil_active);
  modport climb (
    input ceiling, ceil_active, headroom, lambda, lambda_valid, total_pwr, window
  );
  modport regs  (input ceiling, ceil_active, headroom, lambda, total_pwr, window, i_filt);

endinterface
