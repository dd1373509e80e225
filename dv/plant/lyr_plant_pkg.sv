// ============================================================================
// lyr_plant_pkg.sv : physical scales shared by the plant models
// ============================================================================

package lyr_plant_pkg;

  // --------------------------------------------------------------------------
  // Clock and codes
  // --------------------------------------------------------------------------
  localparam real CLK_PERIOD_NS   = 2.5;
  localparam real VCODE_BASE_V    = 0.40;
  localparam real VCODE_STEP_V    = 0.004;
  localparam real FCODE_STEP_GHZ  = 0.010;

  // --------------------------------------------------------------------------
  // Rail sensors
  // --------------------------------------------------------------------------
  localparam real SAMPLE_V_LSB    = 0.0005;
  localparam real SAMPLE_I_LSB_COMPUTE = 0.1;
  localparam real SAMPLE_I_LSB_UNCORE  = 0.02;
  localparam int  SAMPLE_PERIOD_CYCLES = 400;

  // Common power unit of the controller, in watts
  localparam real POWER_UNIT_W    = 0.020;

  // --------------------------------------------------------------------------
  // Regulators
  // --------------------------------------------------------------------------
  localparam real LOAD_LINE_OHM_COMPUTE = 0.0002;
  localparam real LOAD_LINE_OHM_UNCORE  = 0.0005;
  localparam real SLEW_V_PER_US_UNIT    = 0.005;

  // --------------------------------------------------------------------------
  // Conversions
  // --------------------------------------------------------------------------
  function automatic real vcode_to_volts(input int code);
    return VCODE_BASE_V + VCODE_STEP_V * code;
  endfunction

  function automatic real volts_to_vcode(input real volts);
    return (volts - VCODE_BASE_V) / VCODE_STEP_V;
  endfunction

  function automatic real fcode_to_ghz(input real code);
    return FCODE_STEP_GHZ * code;
  endfunction

  // Gain register value that maps a rail's sample LSBs into the power unit
  function automatic int rail_gain(input real i_lsb);
    return int'(SAMPLE_V_LSB * i_lsb * 256.0 * 65536.0 / POWER_UNIT_W);
  endfunction

endpackage
