// ============================================================================
// lyr_pmc.sv : power management controller top level
// ============================================================================

module lyr_pmc
  import lyr_pkg::*;
(
  input  logic                                          clk,
  input  logic                                          rst_n,

  // APB4
  input  logic                                          psel,
  input  logic                                          penable,
  input  logic                                          pwrite,
  input  logic [APB_ADDR_W-1:0]                         paddr,
  input  logic [APB_DATA_W-1:0]                         pwdata,
  input  logic [APB_STRB_W-1:0]                         pstrb,
  input  logic [2:0]                                    pprot,
  output logic [APB_DATA_W-1:0]                         prdata,
  output logic                                          pready,
  output logic                                          pslverr,

  // Clusters
  input  logic [NUM_CLUSTERS-1:0][TMARGIN_W-1:0]        tmargin,
  input  logic [NUM_CLUSTERS-1:0]                       act_valid,
  input  logic [NUM_CLUSTERS-1:0][NUM_ACT-1:0][ACT_W-1:0] act_count,
  input  logic [NUM_CLUSTERS-1:0][WORK_W-1:0]           work_count,
  output logic [NUM_CLUSTERS-1:0]                       stretch_req,
  output logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0]       throttle_level,
  output logic [NUM_CLUSTERS-1:0][FCODE_W-1:0]          freq_code,
  output logic [NUM_CLUSTERS-1:0]                       freq_req,
  input  logic [NUM_CLUSTERS-1:0]                       freq_ack,

  // Rails
  input  logic [NUM_RAILS-1:0][SAMPLE_W-1:0]            rail_v,
  input  logic [NUM_RAILS-1:0][SAMPLE_W-1:0]            rail_i,
  input  logic [NUM_RAILS-1:0]                          rail_valid,
  input  logic [NUM_RAILS-1:0]                          oc_alert,
  output logic [NUM_RAILS-1:0]                          reg_cmd_valid,
  output logic [NUM_RAILS-1:0][VCODE_W-1:0]             reg_vcode,
  output logic [NUM_RAILS-1:0][SLEW_W-1:0]              reg_slew,
  input  logic [NUM_RAILS-1:0]                          reg_ack,

  // Thermal sensors
  input  logic [NUM_SENSORS-1:0][TEMP_W-1:0]            therm_code,
  input  logic [NUM_SENSORS-1:0]                        therm_valid,

  // Interrupt and shutdown
  output logic                                          irq,
  output logic                                          emergency_shutdown
);

  // --------------------------------------------------------------------------
  // Links between units
  // --------------------------------------------------------------------------
  lyr_cfg_if     cfg_bus ();
  lyr_tick_if    tick_bus ();
  lyr_telem_if   telem_bus ();
  lyr_limit_if   limit_bus ();
  lyr_proxy_if   proxy_bus ();
  lyr_climb_if   climb_bus ();
  lyr_therm_if   therm_bus ();
  lyr_grant_if   grant_bus ();
  lyr_dvfs_if    dvfs_bus ();
  lyr_droop_if   droop_bus ();
  lyr_event_if   event_bus ();
  lyr_stat_if    stat_bus ();
  lyr_log_bus_if log_bus ();

  // --------------------------------------------------------------------------
  // Register file
  // --------------------------------------------------------------------------
  lyr_regs u_regs (
    .clk      (clk),
    .rst_n    (rst_n),
    .psel     (psel),
    .penable  (penable),
    .pwrite   (pwrite),
    .paddr    (paddr),
    .pwdata   (pwdata),
    .pstrb    (pstrb),
    .pprot    (pprot),
    .prdata   (prdata),
    .pready   (pready),
    .pslverr  (pslverr),
    .irq      (irq),
    .tick     (tick_bus.unit),
    .cfg      (cfg_bus.regs),
    .telem    (telem_bus.regs),
    .limit    (limit_bus.regs),
    .proxy    (proxy_bus.regs),
    .climb    (climb_bus.regs),
    .therm    (therm_bus.regs),
    .grant    (grant_bus.regs),
    .dvfs     (dvfs_bus.regs),
    .stat     (stat_bus.regs),
    .events   (event_bus.regs),
    .log_bus  (log_bus.regs)
  );

  // --------------------------------------------------------------------------
  // Timebase
  // --------------------------------------------------------------------------
  lyr_timebase u_timebase (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg_bus.timebase),
    .tick  (tick_bus.timebase)
  );

  // --------------------------------------------------------------------------
  // Telemetry
  // --------------------------------------------------------------------------
  lyr_telem u_telem (
    .clk        (clk),
    .rst_n      (rst_n),
    .rail_v     (rail_v),
    .rail_i     (rail_i),
    .rail_valid (rail_valid),
    .oc_alert   (oc_alert),
    .cfg        (cfg_bus.telem),
    .tick       (tick_bus.unit),
    .telem      (telem_bus.telem),
    .stat       (stat_bus.telem),
    .events     (event_bus.telem)
  );

  // --------------------------------------------------------------------------
  // Limiter
  // --------------------------------------------------------------------------
  lyr_limit u_limit (
    .clk    (clk),
    .rst_n  (rst_n),
    .cfg    (cfg_bus.limit),
    .tick   (tick_bus.unit),
    .telem  (telem_bus.limit),
    .proxy  (proxy_bus.limit),
    .grant  (grant_bus.limit),
    .limit  (limit_bus.limit),
    .stat   (stat_bus.limit),
    .events (event_bus.limit)
  );

  // --------------------------------------------------------------------------
  // Arbiter
  // --------------------------------------------------------------------------
  lyr_arb u_arb (
    .clk   (clk),
    .rst_n (rst_n),
    .cfg   (cfg_bus.arb),
    .climb (climb_bus.arb),
    .limit (limit_bus.arb),
    .therm (therm_bus.arb),
    .telem (telem_bus.arb),
    .dvfs  (dvfs_bus.arb),
    .grant (grant_bus.arb)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------
  lyr_dvfs u_dvfs (
    .clk           (clk),
    .rst_n         (rst_n),
    .freq_code     (freq_code),
    .freq_req      (freq_req),
    .freq_ack      (freq_ack),
    .reg_cmd_valid (reg_cmd_valid),
    .reg_vcode     (reg_vcode),
    .reg_slew      (reg_slew),
    .reg_ack       (reg_ack),
    .cfg           (cfg_bus.dvfs),
    .tick          (tick_bus.unit),
    .grant         (grant_bus.dvfs),
    .therm         (therm_bus.dvfs),
    .droop         (droop_bus.dvfs),
    .dvfs          (dvfs_bus.dvfs),
    .stat          (stat_bus.dvfs),
    .events        (event_bus.dvfs)
  );

  // --------------------------------------------------------------------------
  // Units not built yet: no limit, no event
  // --------------------------------------------------------------------------

  // Power proxy
  assign proxy_bus.rail_est_valid   = 1'b0;
  assign proxy_bus.rail_est         = '0;
  assign proxy_bus.cluster_valid    = '0;
  assign proxy_bus.cluster_pwr      = '0;
  assign proxy_bus.scale            = '0;
  assign stat_bus.irq_proxy         = '0;
  assign stat_bus.overrun_count     = '0;
  assign event_bus.ev_proxy         = '0;

  // Climber
  assign climb_bus.request          = {NUM_CLUSTERS{FCODE_NONE}};
  assign climb_bus.base             = '0;
  assign stat_bus.irq_climb         = '0;
  assign stat_bus.pair_discard_count = '0;
  assign event_bus.ev_climb         = '0;

  // Thermal
  assign therm_bus.ceiling          = {NUM_CLUSTERS{FCODE_NONE}};
  assign therm_bus.zone_temp        = '0;
  assign therm_bus.zone_stale       = '0;
  assign therm_bus.trip             = 1'b0;
  assign stat_bus.irq_therm         = '0;
  assign event_bus.ev_therm         = '0;
  assign emergency_shutdown         = 1'b0;

  // Droop response
  assign droop_bus.droop_active     = '0;
  assign stat_bus.irq_droop         = '0;
  assign stat_bus.droop_count       = '0;
  assign event_bus.ev_droop         = '0;
  assign stretch_req                = '0;
  assign throttle_level             = '0;

  // Log
  assign log_bus.ready              = 1'b1;
  assign log_bus.err                = 1'b1;
  assign log_bus.rdata              = '0;
  assign stat_bus.irq_log           = '0;
  assign stat_bus.log_drop_count    = '0;

  // Inputs of the units above
  logic unused_inputs;
  assign unused_inputs = ^{tmargin, act_valid, act_count, work_count, therm_code, therm_valid,
                           droop_bus.bridge_req, droop_bus.bridge_level,
                           event_bus.ev_regs, event_bus.ev_telem, event_bus.ev_limit,
                           event_bus.ev_dvfs};

endmodule
