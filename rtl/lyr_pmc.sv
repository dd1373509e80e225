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

  // Unit outputs ahead of the reset gate
  logic [NUM_CLUSTERS-1:0]                  stretch_q;
  logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0]  throttle_q;
  logic [NUM_CLUSTERS-1:0][FCODE_W-1:0]     freq_code_q;
  logic [NUM_CLUSTERS-1:0]                  freq_req_q;
  logic [NUM_RAILS-1:0]                     reg_cmd_valid_q;
  logic                                     irq_q;
  logic                                     shutdown_q;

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
    .irq      (irq_q),
    .tick     (tick_bus.unit),
    .cfg      (cfg_bus.regs),
    .telem    (telem_bus.regs),
    .limit    (limit_bus.regs),
    .proxy    (proxy_bus.regs),
    .climb    (climb_bus.regs),
    .therm    (therm_bus.regs),
    .droop    (droop_bus.regs),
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
    .dvfs   (dvfs_bus.limit),
    .climb  (climb_bus.limit),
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
    .freq_code     (freq_code_q),
    .freq_req      (freq_req_q),
    .freq_ack      (freq_ack),
    .reg_cmd_valid (reg_cmd_valid_q),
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
  // Power proxy
  // --------------------------------------------------------------------------
  lyr_proxy u_proxy (
    .clk       (clk),
    .rst_n     (rst_n),
    .act_valid (act_valid),
    .act_count (act_count),
    .cfg       (cfg_bus.proxy),
    .tick      (tick_bus.unit),
    .telem     (telem_bus.proxy),
    .dvfs      (dvfs_bus.proxy),
    .therm     (therm_bus.proxy),
    .proxy     (proxy_bus.proxy),
    .stat      (stat_bus.proxy),
    .events    (event_bus.proxy)
  );

  // --------------------------------------------------------------------------
  // Climber
  // --------------------------------------------------------------------------
  lyr_climb u_climb (
    .clk        (clk),
    .rst_n      (rst_n),
    .work_count (work_count),
    .cfg        (cfg_bus.climb),
    .tick       (tick_bus.unit),
    .limit      (limit_bus.climb),
    .telem      (telem_bus.climb),
    .therm      (therm_bus.climb),
    .grant      (grant_bus.climb),
    .dvfs       (dvfs_bus.climb),
    .proxy      (proxy_bus.climb),
    .climb      (climb_bus.climb),
    .stat       (stat_bus.climb),
    .events     (event_bus.climb)
  );

  // --------------------------------------------------------------------------
  // Thermal
  // --------------------------------------------------------------------------
  lyr_therm u_therm (
    .clk                (clk),
    .rst_n              (rst_n),
    .therm_code         (therm_code),
    .therm_valid        (therm_valid),
    .emergency_shutdown (shutdown_q),
    .cfg                (cfg_bus.therm),
    .tick               (tick_bus.unit),
    .dvfs               (dvfs_bus.therm),
    .therm              (therm_bus.therm),
    .stat               (stat_bus.therm),
    .events             (event_bus.therm)
  );

  // --------------------------------------------------------------------------
  // Droop response
  // --------------------------------------------------------------------------
  lyr_droop u_droop (
    .clk            (clk),
    .rst_n          (rst_n),
    .tmargin        (tmargin),
    .stretch_req    (stretch_q),
    .throttle_level (throttle_q),
    .cfg            (cfg_bus.droop),
    .tick           (tick_bus.unit),
    .telem          (telem_bus.droop),
    .droop          (droop_bus.droop),
    .stat           (stat_bus.droop),
    .events         (event_bus.droop)
  );

  // --------------------------------------------------------------------------
  // Log
  // --------------------------------------------------------------------------
  lyr_log u_log (
    .clk     (clk),
    .rst_n   (rst_n),
    .cfg     (cfg_bus.log),
    .tick    (tick_bus.unit),
    .telem   (telem_bus.log),
    .proxy   (proxy_bus.log),
    .dvfs    (dvfs_bus.log),
    .events  (event_bus.log),
    .log_bus (log_bus.log),
    .stat    (stat_bus.log)
  );

  // --------------------------------------------------------------------------
  // Outputs idle in reset
  // --------------------------------------------------------------------------
  // The flops still hold their power-up values in the first reset cycle,
  // because reset is synchronous. Each output is gated by rst_n after its flop
  // to keep that state from reaching a peer.
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      stretch_req[c]    = rst_n && stretch_q[c];
      throttle_level[c] = rst_n ? throttle_q[c] : '0;
      freq_code[c]      = rst_n ? freq_code_q[c] : SAFE_FCODE_RESET;
      freq_req[c]       = rst_n && freq_req_q[c];
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      reg_cmd_valid[r] = rst_n && reg_cmd_valid_q[r];
    end
    irq                = rst_n && irq_q;
    emergency_shutdown = rst_n && shutdown_q;
  end

endmodule
