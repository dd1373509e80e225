// ============================================================================
// lyr_limit_pkg.sv : limiter sequence phases and channel sizes
// ============================================================================

package lyr_limit_pkg;

  import lyr_pkg::*;

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned NUM_CHAN     = NUM_WINDOWS + 1;
  localparam int unsigned CHAN_CURRENT = NUM_WINDOWS;
  localparam int unsigned CHAN_W       = $clog2(NUM_CHAN);
  localparam int unsigned GUARD_W      = 16;
  localparam int unsigned YL_W         = PWR_W + 1;
  localparam int unsigned IYL_W        = SAMPLE_W + 1;
  localparam int unsigned EXCESS_W     = PWR_W + 2;
  localparam int unsigned IEXCESS_W    = SAMPLE_W + 2;
  localparam int unsigned PHASE_W      = 4;
  localparam int unsigned FRAC_W       = 8;
  localparam int unsigned WVALUE_W     = PWR_W + FRAC_W;
  localparam int unsigned IVALUE_W     = SAMPLE_W + FRAC_W;
  // verilog_format: on

  typedef logic [PHASE_W-1:0] phase_t;
  typedef logic signed [YL_W-1:0] yl_t;
  typedef logic signed [EXCESS_W-1:0] excess_t;

  // --------------------------------------------------------------------------
  // Sequence phases
  // --------------------------------------------------------------------------
  // Counted from the cycle after pwr_valid
  // verilog_format: off
  localparam phase_t PH_IDLE   = 4'd0;
  localparam phase_t PH_DIFF   = 4'd2;
  localparam phase_t PH_MUL    = 4'd3;
  localparam phase_t PH_ROUND  = 4'd4;
  localparam phase_t PH_UPDATE = 4'd5;
  localparam phase_t PH_YL     = 4'd9;
  localparam phase_t PH_OVER   = 4'd10;
  localparam phase_t PH_MARGIN = 4'd11;
  localparam phase_t PH_EXCESS = 4'd12;
  localparam phase_t PH_STEP   = 4'd13;
  localparam phase_t PH_CEIL   = 4'd14;
  // verilog_format: on

endpackage
