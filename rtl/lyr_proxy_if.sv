// ============================================================================
// lyr_proxy_if.sv : power proxy estimates
// ============================================================================

interface lyr_proxy_if;
  import lyr_pkg::*;

  logic                        rail_est_valid;
  pwr_t                        rail_est;
  logic [NUM_CLUSTERS-1:0]     cluster_valid;
  pwr_t [NUM_CLUSTERS-1:0]     cluster_pwr;
  scale_t                      scale;
  logic                        cal_frozen;
  logic                        scale_at_min;
  logic                        scale_at_max;

  // Rail estimates at two compute voltage codes, on the climber's request
  logic                        est_req;
  vcode_t [1:0]                est_vcode;
  logic                        est_valid;
  pwr_t   [1:0]                est_rail;

  modport proxy (
    output rail_est_valid, rail_est, cluster_valid, cluster_pwr, scale,
    output cal_frozen, scale_at_min, scale_at_max,
    input  est_req, est_vcode,
    output est_valid, est_rail
  );
  modport limit (input rail_est_valid, rail_est);
  modport climb (
    input  rail_est_valid, rail_est, cluster_valid, cluster_pwr,
    output est_req, est_vcode,
    input  est_valid, est_rail
  );
  modport log   (input cluster_valid, cluster_pwr);
  modport regs  (input rail_est, cluster_pwr, scale, cal_frozen, scale_at_min, scale_at_max);

endinterface
