// ============================================================================
// lyr_limit_flat.sv : limiter with flat ports for equivalence
// ============================================================================

module lyr_limit_flat
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                       enable,
    input logic                       commit,
    input cfg_limit_t                 limit_cfg,
    input cfg_arb_t                   arb_cfg,
    input vf_table_t  [NUM_RAILS-1:0] vf,

    // Timebase
    input logic       us_tick,
    input logic       epoch_tick,
    input logic       pair_phase,
    input timestamp_t timestamp,

    // Telemetry, proxy and arbiter
    input logic                      pwr_valid,
    input rail_pwr_t [NUM_RAILS-1:0] rail_pwr,
    input sample_t   [NUM_RAILS-1:0] i_med,
    input logic      [NUM_RAILS-1:0] stale,
    input logic                      rail_est_valid,
    input pwr_t                      rail_est,
    input fcode_t                    grant_max,

    // Sequencer and climber
    input fcode_t [NUM_CLUSTERS-1:0] fcode_held,
    input logic                      climbing,
    input logic                      price_valid,
    input logic        [PWR_W+1:0]   asks,
    input logic        [PWR_W+1:0]   ask_max,
    input logic signed [PWR_W+2:0]   room,

    // Limiter outputs
    output fcode_t                        ceiling,
    output logic                          ceil_active,
    output headroom_t                     headroom,
    output lambda_t                       lambda,
    output logic                          lambda_valid,
    output pwr_t                          total_pwr,
    output pwr_t        [NUM_WINDOWS-1:0] window,
    output sample_t                       i_filt,
    output irq_vec_t                      irq_limit,
    output event_t                        ev_limit
);

  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();
  lyr_telem_if telem_bus ();
  lyr_proxy_if proxy_bus ();
  lyr_grant_if grant_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_climb_if climb_bus ();
  lyr_limit_if limit_bus ();
  lyr_stat_if stat_bus ();
  lyr_event_if event_bus ();

  // Inputs
  assign cfg_bus.enable           = enable;
  assign cfg_bus.commit           = commit;
  assign cfg_bus.limit_cfg        = limit_cfg;
  assign cfg_bus.arb_cfg          = arb_cfg;
  assign cfg_bus.vf               = vf;
  assign tick_bus.us_tick         = us_tick;
  assign tick_bus.epoch_tick      = epoch_tick;
  assign tick_bus.pair_phase      = pair_phase;
  assign tick_bus.timestamp       = timestamp;
  assign telem_bus.pwr_valid      = pwr_valid;
  assign telem_bus.rail_pwr       = rail_pwr;
  assign telem_bus.i_med          = i_med;
  assign telem_bus.stale          = stale;
  assign proxy_bus.rail_est_valid = rail_est_valid;
  assign proxy_bus.rail_est       = rail_est;
  assign grant_bus.grant_max      = grant_max;
  assign dvfs_bus.fcode_held      = fcode_held;
  assign climb_bus.running        = climbing;
  assign climb_bus.price_valid    = price_valid;
  assign climb_bus.asks           = asks;
  assign climb_bus.ask_max        = ask_max;
  assign climb_bus.room           = room;

  lyr_limit u_limit (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg_bus.limit),
      .tick  (tick_bus.unit),
      .telem (telem_bus.limit),
      .proxy (proxy_bus.limit),
      .grant (grant_bus.limit),
      .dvfs  (dvfs_bus.limit),
      .climb (climb_bus.limit),
      .limit (limit_bus.limit),
      .stat  (stat_bus.limit),
      .events(event_bus.limit)
  );

  // Outputs
  assign ceiling      = limit_bus.ceiling;
  assign ceil_active  = limit_bus.ceil_active;
  assign headroom     = limit_bus.headroom;
  assign lambda       = limit_bus.lambda;
  assign lambda_valid = limit_bus.lambda_valid;
  assign total_pwr    = limit_bus.total_pwr;
  assign window       = limit_bus.window;
  assign i_filt       = limit_bus.i_filt;
  assign irq_limit    = stat_bus.irq_limit;
  assign ev_limit     = event_bus.ev_limit;

endmodule
