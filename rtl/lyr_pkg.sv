// ============================================================================
// lyr_pkg.sv : shared widths, formats and configuration types
// ============================================================================

package lyr_pkg;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_CLUSTERS   = 8;
  localparam int unsigned NUM_RAILS      = 2;
  localparam int unsigned NUM_ACT        = 16;
  localparam int unsigned NUM_SENSORS    = 16;
  localparam int unsigned NUM_ZONES      = NUM_CLUSTERS + 1;
  localparam int unsigned NUM_WINDOWS    = 3;
  localparam int unsigned VF_ENTRIES     = 32;
  localparam int unsigned LEAK_V_POINTS  = 8;
  localparam int unsigned LEAK_T_POINTS  = 8;
  localparam int unsigned LEAK_ENTRIES   = LEAK_V_POINTS * LEAK_T_POINTS;
  localparam int unsigned MAX_HOP_SHIFT  = 3;

  localparam int unsigned RAIL_COMPUTE   = 0;
  localparam int unsigned RAIL_UNCORE    = 1;
  localparam int unsigned ZONE_UNCORE    = NUM_CLUSTERS;

  localparam int unsigned WIN_FAST       = 0;
  localparam int unsigned WIN_MID        = 1;
  localparam int unsigned WIN_SLOW       = 2;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned APB_ADDR_W     = 16;
  localparam int unsigned APB_DATA_W     = 32;
  localparam int unsigned APB_STRB_W     = APB_DATA_W / 8;

  localparam int unsigned FCODE_W        = 8;
  localparam int unsigned VCODE_W        = 8;
  localparam int unsigned SLEW_W         = 4;
  localparam int unsigned VF_IDX_W       = $clog2(VF_ENTRIES);
  localparam int unsigned SAMPLE_W       = 12;
  localparam int unsigned RAIL_PWR_W     = 16;
  localparam int unsigned PWR_W          = 18;
  localparam int unsigned HEADROOM_W     = PWR_W + 1;
  localparam int unsigned TEMP_W         = 10;
  localparam int unsigned TMARGIN_W      = 6;
  localparam int unsigned THROTTLE_W     = 3;
  localparam int unsigned ACT_W          = 16;
  localparam int unsigned WORK_W         = 32;
  localparam int unsigned WORK_SUM_W     = 48;
  localparam int unsigned ENERGY_W       = 48;
  localparam int unsigned TIMESTAMP_W    = 32;
  localparam int unsigned EPOCH_W        = 14;
  localparam int unsigned CPU_W          = 10;
  localparam int unsigned ALPHA_W        = 16;
  localparam int unsigned WSHIFT_W       = 4;
  localparam int unsigned LAMBDA_W       = 16;
  localparam int unsigned GAIN_W         = 16;
  localparam int unsigned ZONE_W         = 4;
  localparam int unsigned SENSOR_IDX_W   = $clog2(NUM_SENSORS);
  localparam int unsigned CLUSTER_IDX_W  = $clog2(NUM_CLUSTERS);
  localparam int unsigned COUNT_W        = 16;
  localparam int unsigned RETRY_W        = 3;
  localparam int unsigned ISSUE_CNT_W    = 4;
  localparam int unsigned SCALE_W        = 16;
  localparam int unsigned GRAD_W         = 16;
  localparam int unsigned CLIMB_STEP_W   = 4;
  localparam int unsigned LEAK_W         = 16;
  localparam int unsigned WEIGHT_W       = 16;
  localparam int unsigned EVENT_W        = 64;
  localparam int unsigned LOG_CLEAR_W    = 3;

  // --------------------------------------------------------------------------
  // Scalar formats
  // --------------------------------------------------------------------------
  typedef logic [FCODE_W-1:0]     fcode_t;
  typedef logic [VCODE_W-1:0]     vcode_t;
  typedef logic [SLEW_W-1:0]      slew_t;
  typedef logic [SAMPLE_W-1:0]    sample_t;
  typedef logic [RAIL_PWR_W-1:0]  rail_pwr_t;
  typedef logic [PWR_W-1:0]       pwr_t;
  typedef logic signed [HEADROOM_W-1:0] headroom_t;
  typedef logic [TEMP_W-1:0]      temp_t;
  typedef logic [TMARGIN_W-1:0]   tmargin_t;
  typedef logic [THROTTLE_W-1:0]  throttle_t;
  typedef logic [ACT_W-1:0]       act_t;
  typedef logic [WORK_W-1:0]      work_t;
  typedef logic [WORK_SUM_W-1:0]  work_sum_t;
  typedef logic [TIMESTAMP_W-1:0] timestamp_t;
  typedef logic [LAMBDA_W-1:0]    lambda_t;
  typedef logic [ALPHA_W-1:0]     alpha_t;
  typedef logic [COUNT_W-1:0]     count_t;
  typedef logic [SCALE_W-1:0]     scale_t;
  typedef logic signed [GRAD_W-1:0] grad_t;
  typedef logic [CLIMB_STEP_W-1:0] step_t;

  localparam fcode_t FCODE_NONE  = '1;
  localparam fcode_t FCODE_MAX   = '1;
  localparam vcode_t VCODE_MAX   = '1;
  localparam pwr_t   PWR_MAX     = '1;

  // Reset value of SAFE.FCODE, also the reset value of freq_code
  localparam fcode_t SAFE_FCODE_RESET = 8'h10;

  // Proxy calibration scale of 1.0, and its reset value
  localparam scale_t SCALE_ONE = 16'h4000;

  typedef struct packed {
    vcode_t vcode;
    fcode_t fcode;
  } vf_entry_t;

  typedef vf_entry_t [VF_ENTRIES-1:0] vf_table_t;

  // --------------------------------------------------------------------------
  // Modes
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    MODE_FIXED   = 2'd0,
    MODE_CLIMB   = 2'd1,
    MODE_EFFIC   = 2'd2,
    MODE_THERMAL = 2'd3
  } mode_e;

  typedef struct packed {
    logic throttle;
    logic stretch;
  } droop_resp_t;

  // Why a grant was cut; the sequencer picks hop or relock from it
  typedef struct packed {
    logic urgent;
    logic hop_ok;
  } cut_t;

  // --------------------------------------------------------------------------
  // Active configuration, one struct per consumer
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [CPU_W-1:0]   cycles_per_us;
    logic [EPOCH_W-1:0] epoch_len_us;
  } cfg_time_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0][GAIN_W-1:0] gain;
    logic [7:0]                       stale_us;
    fcode_t                           oc_fcode;
    logic [7:0]                       oc_hold_us;
  } cfg_telem_t;

  typedef struct packed {
    logic [NUM_WINDOWS-1:0][PWR_W-1:0]    limit;
    logic [NUM_WINDOWS-1:0][15:0]         guard;
    logic [NUM_WINDOWS-1:0][ALPHA_W-1:0]  alpha;
    logic [NUM_WINDOWS-1:0][WSHIFT_W-1:0] shift;
    sample_t                              ilimit;
    sample_t                              iguard;
    logic [3:0]                           lambda_shift;
    lambda_t                              lambda_min;
    lambda_t                              lambda_max;
    logic [3:0]                           lambda_span;
    lambda_t                              lambda_move;
    logic [3:0]                           ceil_step_shift;
    logic [3:0]                           ceil_step_max;
    logic [7:0]                           ceil_rise_us;
    logic [7:0]                           ceil_fall_us;
    fcode_t                               ceil_floor;
  } cfg_limit_t;

  typedef struct packed {
    mode_e                                  mode;
    logic [NUM_CLUSTERS-1:0][FCODE_W-1:0]   fmax;
    logic [NUM_CLUSTERS-1:0][FCODE_W-1:0]   fixed;
    logic [NUM_RAILS-1:0][VCODE_W-1:0]      ll_guard;
    logic [VF_IDX_W-1:0]                    uncore_sel;
  } cfg_arb_t;

  typedef struct packed {
    logic [NUM_RAILS-1:0][SLEW_W-1:0] reg_slew;
    logic [NUM_RAILS-1:0][15:0]       reg_tmo_base;
    logic [NUM_RAILS-1:0][7:0]        reg_tmo_code;
    logic [RETRY_W-1:0]               reg_retries;
    logic [15:0]                      reg_drain;
    logic [7:0]                       hop_tmo;
    logic [15:0]                      relock_tmo;
    logic [15:0]                      quiet;
    throttle_t                        bridge_level;
  } cfg_dvfs_t;

  typedef struct packed {
    droop_resp_t resp;
    tmargin_t    thresh;
    tmargin_t    hyst;
    throttle_t   level;
    logic [15:0] hold;
    logic [15:0] ramp;
    throttle_t   oc_level;
  } cfg_droop_t;

  typedef struct packed {
    logic [3:0]  delta;
    logic [15:0] seed;
    logic [9:0]  settle_us;
    logic [5:0]  t_shift;
    logic [5:0]  p_shift;
    logic [3:0]  rail_shift;
    logic [2:0]  filt_k;
    logic [15:0] dead_band;
    logic [7:0]  kappa;
    logic [7:0]  phase_thr;
    logic [3:0]  step_min;
    logic [3:0]  step_max;
    logic [3:0]  lambda_shift;
  } cfg_climb_t;

  typedef struct packed {
    logic [NUM_ZONES-1:0][TEMP_W-1:0] thresh;
    temp_t                            hyst;
    temp_t                            trip;
    logic [3:0]                       trip_count;
    logic [15:0]                      step_us;
    logic [7:0]                       stale_us;
    fcode_t                           floor;
    logic [3:0]                       step_codes;
  } cfg_therm_t;

  typedef struct packed {
    logic [15:0] vmap_slope;
    sample_t     vmap_offset;
    logic [15:0] cal_us;
    logic [7:0]  cal_step;
    logic [15:0] scale_min;
    logic [15:0] scale_max;
    pwr_t        base_power;
    sample_t     leak_v_base;
    logic [3:0]  leak_v_shift;
    temp_t       leak_t_base;
    logic [3:0]  leak_t_shift;
    logic [4:0]  dyn_shift;
    logic [15:0] cal_dead;
  } cfg_proxy_t;

  typedef struct packed {
    logic [15:0] event_mask;
  } cfg_log_t;

  // Tables, written only while disabled
  typedef struct packed {
    fcode_t                                 safe_fcode;
    logic [NUM_RAILS-1:0][VCODE_W-1:0]      safe_vcode;
  } cfg_safe_t;

  typedef logic [LEAK_ENTRIES-1:0][15:0]          leak_table_t;
  typedef logic [NUM_ACT-1:0][15:0]               act_weight_t;
  typedef logic [NUM_SENSORS-1:0][ZONE_W-1:0]     zone_map_t;

  // --------------------------------------------------------------------------
  // Units present in this build, as read from UNITS
  // --------------------------------------------------------------------------
  localparam int unsigned UNIT_REGS     = 0;
  localparam int unsigned UNIT_TIMEBASE = 1;
  localparam int unsigned UNIT_TELEM    = 2;
  localparam int unsigned UNIT_PROXY    = 3;
  localparam int unsigned UNIT_LIMIT    = 4;
  localparam int unsigned UNIT_CLIMB    = 5;
  localparam int unsigned UNIT_THERM    = 6;
  localparam int unsigned UNIT_DROOP    = 7;
  localparam int unsigned UNIT_ARB      = 8;
  localparam int unsigned UNIT_DVFS     = 9;
  localparam int unsigned UNIT_LOG      = 10;

  localparam logic [31:0] UNITS_PRESENT = (32'd1 << UNIT_REGS) | (32'd1 << UNIT_TIMEBASE) |
                                          (32'd1 << UNIT_TELEM) | (32'd1 << UNIT_PROXY) |
                                          (32'd1 << UNIT_LIMIT) | (32'd1 << UNIT_CLIMB) |
                                          (32'd1 << UNIT_THERM) | (32'd1 << UNIT_DROOP) |
                                          (32'd1 << UNIT_ARB) | (32'd1 << UNIT_DVFS) |
                                          (32'd1 << UNIT_LOG);

  localparam logic [31:0] BLOCK_ID      = 32'h4C59_0100;

  // --------------------------------------------------------------------------
  // Interrupt status bits
  // --------------------------------------------------------------------------
  localparam int unsigned IRQ_W             = 16;
  localparam int unsigned IRQ_TABLE_ERR     = 0;
  localparam int unsigned IRQ_COMMIT_DONE   = 1;
  localparam int unsigned IRQ_REG_RETRY     = 2;
  localparam int unsigned IRQ_REG_FAULT     = 3;
  localparam int unsigned IRQ_SAFE          = 4;
  localparam int unsigned IRQ_CLK_FAULT     = 5;
  localparam int unsigned IRQ_STALE         = 6;
  localparam int unsigned IRQ_OC_COMPUTE    = 7;
  localparam int unsigned IRQ_OC_UNCORE     = 8;
  localparam int unsigned IRQ_THERM_TRIP    = 9;
  localparam int unsigned IRQ_THERM_THROT   = 10;
  localparam int unsigned IRQ_DROOP         = 11;
  localparam int unsigned IRQ_PAIR_DISCARD  = 12;
  localparam int unsigned IRQ_LOG_OVERFLOW  = 13;
  localparam int unsigned IRQ_UNEXP_ACK     = 14;
  localparam int unsigned IRQ_ACT_OVERRUN   = 15;

  typedef logic [IRQ_W-1:0] irq_vec_t;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  typedef enum logic [3:0] {
    EVS_REGS   = 4'd0,
    EVS_TELEM  = 4'd1,
    EVS_PROXY  = 4'd2,
    EVS_LIMIT  = 4'd3,
    EVS_CLIMB  = 4'd4,
    EVS_THERM  = 4'd5,
    EVS_DROOP  = 4'd6,
    EVS_DVFS   = 4'd7
  } event_src_e;

  localparam int unsigned NUM_EVENT_SRC = 8;

  typedef struct packed {
    logic        valid;
    logic [7:0]  code;
    logic [3:0]  index;
    logic [15:0] data;
  } event_t;

  // Event codes, per source
  localparam logic [7:0] EV_COMMIT         = 8'h01;
  localparam logic [7:0] EV_ENABLE         = 8'h02;
  localparam logic [7:0] EV_DISABLE        = 8'h03;
  localparam logic [7:0] EV_TABLE_ERR      = 8'h04;
  localparam logic [7:0] EV_STALE          = 8'h10;
  localparam logic [7:0] EV_FRESH          = 8'h11;
  localparam logic [7:0] EV_OC             = 8'h12;
  localparam logic [7:0] EV_OVERRUN        = 8'h20;
  localparam logic [7:0] EV_CAL_BOUND      = 8'h21;
  localparam logic [7:0] EV_CEIL_ON        = 8'h30;
  localparam logic [7:0] EV_CEIL_OFF       = 8'h31;
  localparam logic [7:0] EV_PAIR_DISCARD   = 8'h40;
  localparam logic [7:0] EV_PHASE_CHANGE   = 8'h41;
  localparam logic [7:0] EV_PAIR_SKIP      = 8'h42;
  localparam logic [7:0] EV_CLIMB_START    = 8'h43;
  localparam logic [7:0] EV_THERM_THROTTLE = 8'h50;
  localparam logic [7:0] EV_THERM_TRIP     = 8'h51;
  localparam logic [7:0] EV_THERM_RELEASE  = 8'h52;
  localparam logic [7:0] EV_THERM_STALE    = 8'h53;
  localparam logic [7:0] EV_DROOP          = 8'h60;
  localparam logic [7:0] EV_REG_RETRY      = 8'h70;
  localparam logic [7:0] EV_REG_FAULT      = 8'h71;
  localparam logic [7:0] EV_SAFE_ENTER     = 8'h72;
  localparam logic [7:0] EV_SAFE_EXIT      = 8'h73;
  localparam logic [7:0] EV_CLK_FAULT      = 8'h74;
  localparam logic [7:0] EV_UNEXP_ACK      = 8'h75;
  localparam logic [7:0] EV_CLK_TRANS      = 8'h76;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  function automatic pwr_t sat_add_pwr(input pwr_t a, input pwr_t b);
    logic [PWR_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[PWR_W] ? PWR_MAX : sum[PWR_W-1:0];
  endfunction

  function automatic fcode_t min_fcode(input fcode_t a, input fcode_t b);
    return (a < b) ? a : b;
  endfunction

  function automatic fcode_t max_fcode(input fcode_t a, input fcode_t b);
    return (a > b) ? a : b;
  endfunction

endpackage
