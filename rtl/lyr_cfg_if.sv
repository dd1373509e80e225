// ============================================================================
// lyr_cfg_if.sv : active configuration from the register file
// ============================================================================

interface lyr_cfg_if;
  import lyr_pkg::*;

  // Control
  logic        enable;
  logic        safe_req;
  logic        fault_clear;
  logic        commit;
  logic        table_write;

  // Active copies
  cfg_time_t   time_cfg;
  cfg_telem_t  telem_cfg;
  cfg_limit_t  limit_cfg;
  cfg_arb_t    arb_cfg;
  cfg_dvfs_t   dvfs_cfg;
  cfg_droop_t  droop_cfg;
  cfg_climb_t  climb_cfg;
  cfg_therm_t  therm_cfg;
  cfg_proxy_t  proxy_cfg;
  cfg_log_t    log_cfg;

  // Tables
  vf_table_t [NUM_RAILS-1:0] vf;
  cfg_safe_t   safe;
  leak_table_t leak;
  act_weight_t act_weight;
  zone_map_t   zone_map;

  modport regs (
    output enable, safe_req, fault_clear, commit, table_write,
    output time_cfg, telem_cfg, limit_cfg, arb_cfg, dvfs_cfg, droop_cfg, climb_cfg, therm_cfg,
    output proxy_cfg, log_cfg,
    output vf, safe, leak, act_weight, zone_map
  );

  modport timebase (input time_cfg);
  modport telem    (input enable, telem_cfg);
  modport limit    (input enable, commit, limit_cfg, arb_cfg, vf);
  modport arb      (input enable, arb_cfg, vf, safe);
  modport dvfs     (input enable, safe_req, fault_clear, table_write, dvfs_cfg, arb_cfg, vf, safe);
  modport droop    (input enable, droop_cfg);
  modport climb    (input enable, commit, climb_cfg, arb_cfg, limit_cfg, telem_cfg, proxy_cfg, vf);
  modport therm    (input enable, therm_cfg, zone_map);
  modport proxy    (input enable, proxy_cfg, leak, act_weight);
  modport log      (input enable, log_cfg, arb_cfg, vf);

endinterface
