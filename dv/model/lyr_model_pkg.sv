// ============================================================================
// lyr_model_pkg.sv : reference model of the controller
// ============================================================================

package lyr_model_pkg;
  import lyr_regmap_pkg::*;

  `include "lyr_model_regs.svh"
  `include "lyr_model_seq.svh"
  `include "lyr_model_power.svh"
  `include "lyr_model_droop.svh"
  `include "lyr_model_therm.svh"
  `include "lyr_model_proxy.svh"
  `include "lyr_model_climb.svh"
  `include "lyr_model_log.svh"

endpackage
