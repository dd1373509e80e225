// ============================================================================
// lyr_arb_flat.sv : arbiter with flat ports for equivalence
// ============================================================================

module lyr_arb_flat
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                      enable,
    input cfg_arb_t                  arb_cfg,
    input vf_table_t [NUM_RAILS-1:0] vf,
    input cfg_safe_t                 safe,

    // Requests and ceilings
    input fcode_t [NUM_CLUSTERS-1:0] request,
    input fcode_t                    limit_ceiling,
    input logic                      ceil_active,
    input fcode_t [NUM_CLUSTERS-1:0] therm_ceiling,
    input logic                      trip,
    input logic                      oc_active,
    input fcode_t                    oc_ceiling,

    // Sequencer state
    input fcode_t [NUM_CLUSTERS-1:0] fcode_held,
    input fcode_t [NUM_CLUSTERS-1:0] fcode_want,
    input logic                      safe_active,
    input logic                      running,

    // Grants
    output fcode_t [NUM_CLUSTERS-1:0] grant,
    output cut_t   [NUM_CLUSTERS-1:0] cut,
    output fcode_t                    grant_max,
    output vcode_t [   NUM_RAILS-1:0] rail_target
);

  lyr_cfg_if cfg_bus ();
  lyr_climb_if climb_bus ();
  lyr_limit_if limit_bus ();
  lyr_therm_if therm_bus ();
  lyr_telem_if telem_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_grant_if grant_bus ();

  // Inputs
  assign cfg_bus.enable        = enable;
  assign cfg_bus.arb_cfg       = arb_cfg;
  assign cfg_bus.vf            = vf;
  assign cfg_bus.safe          = safe;
  assign climb_bus.request     = request;
  assign limit_bus.ceiling     = limit_ceiling;
  assign limit_bus.ceil_active = ceil_active;
  assign therm_bus.ceiling     = therm_ceiling;
  assign therm_bus.trip        = trip;
  assign telem_bus.oc_active   = oc_active;
  assign telem_bus.oc_ceiling  = oc_ceiling;
  assign dvfs_bus.fcode_held   = fcode_held;
  assign dvfs_bus.fcode_want   = fcode_want;
  assign dvfs_bus.safe_active  = safe_active;
  assign dvfs_bus.running      = running;

  lyr_arb u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.arb),
      .climb(climb_bus.arb),
      .limit(limit_bus.arb),
      .therm(therm_bus.arb),
      .telem(telem_bus.arb),
      .dvfs (dvfs_bus.arb),
      .grant(grant_bus.arb)
  );

  // Outputs
  assign grant       = grant_bus.grant;
  assign cut         = grant_bus.cut;
  assign grant_max   = grant_bus.grant_max;
  assign rail_target = grant_bus.rail_target;

endmodule
