// ============================================================================
// lyr_regs_shadow.sv : shadow and active register banks
// ============================================================================

module lyr_regs_shadow
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  SH_WORDS-1:0] write_en,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,
    input logic                  commit,

    output logic [SH_WORDS-1:0][APB_DATA_W-1:0] shadow,
    output logic [SH_WORDS-1:0][APB_DATA_W-1:0] active,

    output cfg_time_t  time_cfg,
    output cfg_telem_t telem_cfg,
    output cfg_limit_t limit_cfg,
    output cfg_arb_t   arb_cfg,
    output cfg_dvfs_t  dvfs_cfg,
    output cfg_droop_t droop_cfg,
    output cfg_climb_t climb_cfg,
    output cfg_therm_t therm_cfg,
    output cfg_proxy_t proxy_cfg,
    output cfg_log_t   log_cfg
);

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------
  for (genvar w = 0; w < SH_WORDS; w++) begin : g_word
    localparam logic [APB_DATA_W-1:0] RESET = sh_reset(w);
    localparam logic [APB_DATA_W-1:0] MASK  = sh_mask(w);

    logic [APB_DATA_W-1:0] merged;

    assign merged = ((shadow[w] & ~write_mask) | (write_data & write_mask)) & MASK;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow[w] <= RESET;
      end else if (write_en[w]) begin
        shadow[w] <= merged;
      end
    end

    // The copy reads the shadow before any write ending in the same cycle
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        active[w] <= RESET;
      end else if (commit) begin
        active[w] <= shadow[w];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Active fields to the units
  // --------------------------------------------------------------------------
  always_comb begin
    time_cfg.cycles_per_us = active[SH_TIMEBASE][9:0];
    time_cfg.epoch_len_us  = active[SH_TIMEBASE][29:16];
  end

  always_comb begin
    telem_cfg.gain[RAIL_COMPUTE] = active[SH_TELEM_GAIN][15:0];
    telem_cfg.gain[RAIL_UNCORE]  = active[SH_TELEM_GAIN][31:16];
    telem_cfg.stale_us           = active[SH_TELEM_CFG][7:0];
    telem_cfg.oc_fcode           = active[SH_TELEM_CFG][15:8];
    telem_cfg.oc_hold_us         = active[SH_TELEM_CFG][23:16];
  end

  always_comb begin
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      limit_cfg.limit[i] = active[SH_LIMIT0+i][PWR_W-1:0];
      limit_cfg.shift[i] = active[SH_WSHIFT][4*i+:WSHIFT_W];
    end
    limit_cfg.guard[WIN_FAST] = active[SH_GUARD01][15:0];
    limit_cfg.guard[WIN_MID]  = active[SH_GUARD01][31:16];
    limit_cfg.guard[WIN_SLOW] = active[SH_GUARD2][15:0];
    limit_cfg.alpha[WIN_FAST] = active[SH_ALPHA01][15:0];
    limit_cfg.alpha[WIN_MID]  = active[SH_ALPHA01][31:16];
    limit_cfg.alpha[WIN_SLOW] = active[SH_ALPHA2][15:0];
    limit_cfg.ilimit          = active[SH_ILIMIT][11:0];
    limit_cfg.iguard          = active[SH_ILIMIT][27:16];
    limit_cfg.lambda_shift    = active[SH_LAMBDA_CFG][3:0];
    limit_cfg.lambda_min      = active[SH_LAMBDA_RANGE][15:0];
    limit_cfg.lambda_max      = active[SH_LAMBDA_RANGE][31:16];
    limit_cfg.lambda_span     = active[SH_LAMBDA_ADAPT][3:0];
    limit_cfg.lambda_move     = active[SH_LAMBDA_ADAPT][31:16];
    limit_cfg.ceil_step_shift = active[SH_CEIL_CFG][3:0];
    limit_cfg.ceil_step_max   = active[SH_CEIL_CFG][7:4];
    limit_cfg.ceil_rise_us    = active[SH_CEIL_CFG][15:8];
    limit_cfg.ceil_floor      = active[SH_CEIL_CFG][23:16];
    limit_cfg.ceil_fall_us    = active[SH_CEIL_CFG][31:24];
  end

  always_comb begin
    arb_cfg.mode = mode_e'(active[SH_MODE][1:0]);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      arb_cfg.fmax[c]  = active[SH_FMAX0+(c>>2)][8*(c&3)+:FCODE_W];
      arb_cfg.fixed[c] = active[SH_FIXED0+(c>>2)][8*(c&3)+:FCODE_W];
    end
    arb_cfg.ll_guard[RAIL_COMPUTE] = active[SH_RAIL_CFG][7:0];
    arb_cfg.ll_guard[RAIL_UNCORE]  = active[SH_RAIL_CFG][15:8];
    arb_cfg.uncore_sel             = active[SH_RAIL_CFG][20:16];
  end

  always_comb begin
    dvfs_cfg.reg_slew[RAIL_COMPUTE]     = active[SH_RAIL_CFG][27:24];
    dvfs_cfg.reg_slew[RAIL_UNCORE]      = active[SH_RAIL_CFG][31:28];
    dvfs_cfg.reg_tmo_base[RAIL_COMPUTE] = active[SH_REG_TMO][15:0];
    dvfs_cfg.reg_tmo_base[RAIL_UNCORE]  = active[SH_REG_TMO][31:16];
    dvfs_cfg.reg_tmo_code[RAIL_COMPUTE] = active[SH_REG_TMO_CODE][7:0];
    dvfs_cfg.reg_tmo_code[RAIL_UNCORE]  = active[SH_REG_TMO_CODE][15:8];
    dvfs_cfg.reg_retries                = active[SH_REG_TMO_CODE][18:16];
    dvfs_cfg.reg_drain                  = active[SH_REG_DRAIN][15:0];
    dvfs_cfg.hop_tmo                    = active[SH_CLK_TMO][7:0];
    dvfs_cfg.relock_tmo                 = active[SH_CLK_TMO][31:16];
    dvfs_cfg.quiet                      = active[SH_QUIET][15:0];
    dvfs_cfg.bridge_level               = active[SH_QUIET][18:16];
  end

  always_comb begin
    droop_cfg.resp.stretch  = active[SH_MODE][4];
    droop_cfg.resp.throttle = active[SH_MODE][5];
    droop_cfg.thresh        = active[SH_DROOP_CFG][5:0];
    droop_cfg.hyst          = active[SH_DROOP_CFG][13:8];
    droop_cfg.level         = active[SH_DROOP_CFG][18:16];
    droop_cfg.oc_level      = active[SH_DROOP_CFG][22:20];
    droop_cfg.hold          = active[SH_DROOP_TIME][15:0];
    droop_cfg.ramp          = active[SH_DROOP_TIME][31:16];
  end

  always_comb begin
    climb_cfg.delta      = active[SH_CLIMB_CFG0][3:0];
    climb_cfg.step_min   = active[SH_CLIMB_CFG0][7:4];
    climb_cfg.step_max   = active[SH_CLIMB_CFG0][11:8];
    climb_cfg.filt_k     = active[SH_CLIMB_CFG0][14:12];
    climb_cfg.rail_shift = active[SH_CLIMB_CFG0][19:16];
    climb_cfg.kappa      = active[SH_CLIMB_CFG0][31:24];
    climb_cfg.seed       = active[SH_CLIMB_CFG1][15:0];
    climb_cfg.settle_us  = active[SH_CLIMB_CFG1][25:16];
    climb_cfg.t_shift    = active[SH_CLIMB_CFG2][5:0];
    climb_cfg.p_shift    = active[SH_CLIMB_CFG2][13:8];
    climb_cfg.phase_thr  = active[SH_CLIMB_CFG2][23:16];
    climb_cfg.dead_band  = active[SH_CLIMB_DEAD][15:0];
    climb_cfg.lambda_shift = active[SH_CLIMB_CFG3][3:0];
  end

  always_comb begin
    for (int z = 0; z < NUM_ZONES; z++) begin
      therm_cfg.thresh[z] = active[SH_THERM_THRESH0+z][TEMP_W-1:0];
    end
    therm_cfg.hyst       = active[SH_THERM_CFG][9:0];
    therm_cfg.trip       = active[SH_THERM_CFG][25:16];
    therm_cfg.trip_count = active[SH_THERM_CFG][31:28];
    therm_cfg.step_us    = active[SH_THERM_TIME][15:0];
    therm_cfg.stale_us   = active[SH_THERM_TIME][23:16];
    therm_cfg.floor      = active[SH_THERM_FLOOR][7:0];
    therm_cfg.step_codes = active[SH_THERM_CFG][15:12];
  end

  always_comb begin
    proxy_cfg.vmap_slope  = active[SH_PROXY_VMAP][15:0];
    proxy_cfg.vmap_offset = active[SH_PROXY_VMAP][27:16];
    proxy_cfg.cal_us      = active[SH_PROXY_CAL][15:0];
    proxy_cfg.cal_step    = active[SH_PROXY_CAL][23:16];
    proxy_cfg.scale_min   = active[SH_PROXY_SCALE_RANGE][15:0];
    proxy_cfg.scale_max   = active[SH_PROXY_SCALE_RANGE][31:16];
    proxy_cfg.base_power  = active[SH_PROXY_BASE][PWR_W-1:0];
    proxy_cfg.leak_v_base  = active[SH_PROXY_LEAK][11:0];
    proxy_cfg.leak_v_shift = active[SH_PROXY_LEAK][15:12];
    proxy_cfg.leak_t_base  = active[SH_PROXY_LEAK][25:16];
    proxy_cfg.leak_t_shift = active[SH_PROXY_LEAK][31:28];
    proxy_cfg.dyn_shift    = active[SH_PROXY_DYN][4:0];
    proxy_cfg.cal_dead     = active[SH_PROXY_DYN][31:16];
  end

  assign log_cfg.event_mask = active[SH_LOG_CFG][15:0];

endmodule
