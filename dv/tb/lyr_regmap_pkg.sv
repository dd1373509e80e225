// ============================================================================
// lyr_regmap_pkg.sv : register offsets and fields for the testbench
// ============================================================================

package lyr_regmap_pkg;

  typedef logic [15:0] addr_t;

  // --------------------------------------------------------------------------
  // Map limits
  // --------------------------------------------------------------------------
  localparam int unsigned REG_SPACE = 'h1000;
  localparam int unsigned APB_SPACE = 'h10000;
  localparam addr_t ACTIVE_OFFSET = 16'h0100;
  localparam addr_t LOG_BASE = 16'h0800;
  localparam addr_t LOG_LAST = 16'h0FFC;

  // --------------------------------------------------------------------------
  // Direct registers
  // --------------------------------------------------------------------------
  localparam addr_t ADDR_ID = 16'h000;
  localparam addr_t ADDR_UNITS = 16'h004;
  localparam addr_t ADDR_CTRL = 16'h008;
  localparam addr_t ADDR_STATUS = 16'h00C;
  localparam addr_t ADDR_COMMIT = 16'h010;
  localparam addr_t ADDR_FAULT_CLEAR = 16'h014;
  localparam addr_t ADDR_IRQ_STATUS = 16'h018;
  localparam addr_t ADDR_IRQ_ENABLE = 16'h01C;
  localparam addr_t ADDR_TIMESTAMP = 16'h020;
  localparam addr_t ADDR_EPOCH_COUNT = 16'h024;
  localparam addr_t ADDR_TABLE_ERR_INFO = 16'h028;
  localparam addr_t ADDR_DROOP_STATUS = 16'h02C;
  localparam addr_t ADDR_THROTTLE = 16'h030;
  localparam addr_t ADDR_THERM_STATUS = 16'h034;
  localparam addr_t ADDR_THERM_CEIL0 = 16'h038;
  localparam addr_t ADDR_FCODE_ACK0 = 16'h040;
  localparam addr_t ADDR_FCODE_ACK1 = 16'h044;
  localparam addr_t ADDR_GRANT0 = 16'h048;
  localparam addr_t ADDR_GRANT1 = 16'h04C;
  localparam addr_t ADDR_CLK_STATUS = 16'h050;
  localparam addr_t ADDR_RAIL_STATUS = 16'h054;
  localparam addr_t ADDR_RAIL_PWR = 16'h058;
  localparam addr_t ADDR_TOTAL_PWR = 16'h05C;
  localparam addr_t ADDR_WINDOW0 = 16'h060;
  localparam addr_t ADDR_HEADROOM = 16'h06C;
  localparam addr_t ADDR_LAMBDA = 16'h070;
  localparam addr_t ADDR_CEILING = 16'h074;
  localparam addr_t ADDR_I_FILT = 16'h078;
  localparam addr_t ADDR_RAIL_VMED = 16'h07C;
  localparam addr_t ADDR_RAIL_IMED = 16'h080;
  localparam addr_t ADDR_PROXY_RAIL = 16'h084;
  localparam addr_t ADDR_PROXY_SCALE = 16'h088;
  localparam addr_t ADDR_CLIMB_BASE0 = 16'h08C;
  localparam addr_t ADDR_CLIMB_STATUS = 16'h094;
  localparam addr_t ADDR_CLIMB_PAIRS = 16'h098;
  localparam addr_t ADDR_CLIMB_STEP = 16'h09C;
  localparam addr_t ADDR_ZONE_TEMP0 = 16'h0A0;
  localparam addr_t ADDR_DROOP_COUNT0 = 16'h0C4;
  localparam addr_t ADDR_REG_RETRY = 16'h0D4;
  localparam addr_t ADDR_REG_UNEXP = 16'h0D8;
  localparam addr_t ADDR_CLK_UNEXP = 16'h0DC;
  localparam addr_t ADDR_OVERRUN = 16'h0E0;
  localparam addr_t ADDR_PAIR_DISCARD = 16'h0E4;
  localparam addr_t ADDR_LOG_DROP = 16'h0E8;
  localparam addr_t ADDR_PROXY_STATUS = 16'h0EC;
  localparam addr_t ADDR_LOG_CLEAR = 16'h0F0;

  // Unit readback words
  localparam addr_t ADDR_PROXY_CLUSTER0 = 16'h700;
  localparam addr_t ADDR_CLIMB_GT0 = 16'h720;
  localparam addr_t ADDR_CLIMB_GP0 = 16'h730;

  // --------------------------------------------------------------------------
  // Shadowed registers (active copy at plus ACTIVE_OFFSET)
  // --------------------------------------------------------------------------
  localparam addr_t ADDR_MODE = 16'h100;
  localparam addr_t ADDR_TIMEBASE = 16'h104;
  localparam addr_t ADDR_FMAX0 = 16'h108;
  localparam addr_t ADDR_FMAX1 = 16'h10C;
  localparam addr_t ADDR_FIXED0 = 16'h110;
  localparam addr_t ADDR_FIXED1 = 16'h114;
  localparam addr_t ADDR_RAIL_CFG = 16'h118;
  localparam addr_t ADDR_TELEM_GAIN = 16'h11C;
  localparam addr_t ADDR_TELEM_CFG = 16'h120;
  localparam addr_t ADDR_LIMIT0 = 16'h124;
  localparam addr_t ADDR_GUARD01 = 16'h130;
  localparam addr_t ADDR_GUARD2 = 16'h134;
  localparam addr_t ADDR_ALPHA01 = 16'h138;
  localparam addr_t ADDR_ALPHA2 = 16'h13C;
  localparam addr_t ADDR_WSHIFT = 16'h140;
  localparam addr_t ADDR_ILIMIT = 16'h144;
  localparam addr_t ADDR_LAMBDA_CFG = 16'h148;
  localparam addr_t ADDR_LAMBDA_RANGE = 16'h14C;
  localparam addr_t ADDR_CEIL_CFG = 16'h150;
  localparam addr_t ADDR_REG_TMO = 16'h154;
  localparam addr_t ADDR_REG_TMO_CODE = 16'h158;
  localparam addr_t ADDR_REG_DRAIN = 16'h15C;
  localparam addr_t ADDR_CLK_TMO = 16'h160;
  localparam addr_t ADDR_QUIET = 16'h164;
  localparam addr_t ADDR_DROOP_CFG = 16'h168;
  localparam addr_t ADDR_DROOP_TIME = 16'h16C;
  localparam addr_t ADDR_CLIMB_CFG0 = 16'h170;
  localparam addr_t ADDR_CLIMB_CFG1 = 16'h174;
  localparam addr_t ADDR_CLIMB_CFG2 = 16'h178;
  localparam addr_t ADDR_CLIMB_DEAD = 16'h17C;
  localparam addr_t ADDR_THERM_THRESH0 = 16'h180;
  localparam addr_t ADDR_THERM_CFG = 16'h1A4;
  localparam addr_t ADDR_THERM_TIME = 16'h1A8;
  localparam addr_t ADDR_THERM_FLOOR = 16'h1AC;
  localparam addr_t ADDR_PROXY_VMAP = 16'h1B0;
  localparam addr_t ADDR_PROXY_CAL = 16'h1B4;
  localparam addr_t ADDR_PROXY_SCALE_RANGE = 16'h1B8;
  localparam addr_t ADDR_PROXY_BASE = 16'h1BC;
  localparam addr_t ADDR_LOG_CFG = 16'h1C0;
  localparam addr_t ADDR_PROXY_LEAK = 16'h1C4;
  localparam addr_t ADDR_PROXY_DYN = 16'h1C8;
  localparam addr_t ADDR_CLIMB_CFG3 = 16'h1CC;
  localparam addr_t ADDR_LAMBDA_ADAPT = 16'h1D0;

  localparam addr_t SH_FIRST = ADDR_MODE;
  localparam addr_t SH_LAST = ADDR_LAMBDA_ADAPT;

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  localparam addr_t ADDR_SAFE = 16'h300;
  localparam addr_t ADDR_VF_COMPUTE0 = 16'h400;
  localparam addr_t ADDR_VF_UNCORE0 = 16'h480;
  localparam addr_t ADDR_LEAK0 = 16'h500;
  localparam addr_t ADDR_ACT_WEIGHT0 = 16'h600;
  localparam addr_t ADDR_ZONE_MAP0 = 16'h640;

  localparam int unsigned VF_WORDS = 32;
  localparam int unsigned LEAK_WORDS = 64;
  localparam int unsigned ACT_WEIGHT_WORDS = 16;
  localparam int unsigned ZONE_MAP_WORDS = 16;

  // --------------------------------------------------------------------------
  // Log windows
  // --------------------------------------------------------------------------
  localparam addr_t ADDR_LOG_RESIDENCY = 16'h800;
  localparam addr_t ADDR_LOG_RAIL_RES = 16'hC00;
  localparam addr_t ADDR_LOG_ENERGY = 16'hD00;
  localparam addr_t ADDR_LOG_FIFO_LOW = 16'hE00;
  localparam addr_t ADDR_LOG_FIFO_HIGH = 16'hE04;
  localparam addr_t ADDR_LOG_FIFO_COUNT = 16'hE08;

  localparam int unsigned LOG_POINTS = 32;
  localparam int unsigned LOG_CLUSTERS = 8;
  localparam int unsigned LOG_RAILS = 2;
  localparam int unsigned LOG_ACCUMULATORS = 10;
  localparam int unsigned LOG_RESIDENCY_WORDS = LOG_CLUSTERS * LOG_POINTS;
  localparam int unsigned LOG_RAIL_RES_WORDS = LOG_RAILS * LOG_POINTS;
  localparam int unsigned LOG_ENERGY_WORDS = 2 * LOG_ACCUMULATORS;

  localparam int unsigned LOG_ENERGY_COMPUTE = 0;
  localparam int unsigned LOG_ENERGY_UNCORE = 1;
  localparam int unsigned LOG_ENERGY_CLUSTER0 = 2;

  localparam int unsigned LOG_CLEAR_RESIDENCY = 0;
  localparam int unsigned LOG_CLEAR_ENERGY = 1;
  localparam int unsigned LOG_CLEAR_EVENTS = 2;

  function automatic addr_t log_residency_addr(input int unsigned cluster,
                                               input int unsigned point);
    return ADDR_LOG_RESIDENCY + addr_t'(4 * (LOG_POINTS * cluster + point));
  endfunction

  function automatic addr_t log_rail_res_addr(input int unsigned rail, input int unsigned point);
    return ADDR_LOG_RAIL_RES + addr_t'(4 * (LOG_POINTS * rail + point));
  endfunction

  // Low word; the high word follows at plus 4
  function automatic addr_t log_energy_addr(input int unsigned accumulator);
    return ADDR_LOG_ENERGY + addr_t'(8 * accumulator);
  endfunction

  function automatic bit in_log_window(input int unsigned addr);
    return (addr & 32'hFFFC) >= LOG_BASE && (addr & 32'hFFFC) <= LOG_LAST;
  endfunction

  // Offsets the log answers; every other word of the windows is an error
  function automatic bit log_word_valid(input int unsigned addr);
    int unsigned offset;
    offset = addr & 32'hFFFC;
    if (offset >= ADDR_LOG_RESIDENCY && offset < ADDR_LOG_RESIDENCY + 4 * LOG_RESIDENCY_WORDS) begin
      return 1'b1;
    end
    if (offset >= ADDR_LOG_RAIL_RES && offset < ADDR_LOG_RAIL_RES + 4 * LOG_RAIL_RES_WORDS) begin
      return 1'b1;
    end
    if (offset >= ADDR_LOG_ENERGY && offset < ADDR_LOG_ENERGY + 4 * LOG_ENERGY_WORDS) begin
      return 1'b1;
    end
    return offset inside {ADDR_LOG_FIFO_LOW, ADDR_LOG_FIFO_HIGH, ADDR_LOG_FIFO_COUNT};
  endfunction

  // --------------------------------------------------------------------------
  // Fields
  // --------------------------------------------------------------------------
  localparam logic [31:0] ID_VALUE = 32'h4C59_0100;
  localparam logic [31:0] UNITS_VALUE = 32'h0000_07FF;

  // UNITS bits
  localparam int unsigned UNITS_PROXY = 3;
  localparam int unsigned UNITS_CLIMB = 5;
  localparam int unsigned UNITS_THERM = 6;
  localparam int unsigned UNITS_DROOP = 7;
  localparam int unsigned UNITS_LOG = 10;

  function automatic bit unit_present(input int unsigned unit);
    return UNITS_VALUE[unit];
  endfunction

  localparam int unsigned CTRL_EN = 0;
  localparam int unsigned CTRL_SAFE_REQ = 1;

  localparam int unsigned STATUS_ENABLED = 0;
  localparam int unsigned STATUS_COMMIT_PENDING = 1;
  localparam int unsigned STATUS_RUNNING = 2;
  localparam int unsigned STATUS_QUIET = 3;
  localparam int unsigned STATUS_SAFE = 4;
  localparam int unsigned STATUS_PARTIAL_SAFE = 5;
  localparam int unsigned STATUS_TRIP = 6;
  localparam int unsigned STATUS_CEIL_ACTIVE = 7;
  localparam int unsigned STATUS_REG_FAULT = 8;
  localparam int unsigned STATUS_STALE = 10;
  localparam int unsigned STATUS_OC = 12;
  localparam int unsigned STATUS_OC_ACTIVE = 14;

  localparam int unsigned COMMIT_PENDING = 0;
  localparam int unsigned FAULT_CLEAR_BIT = 0;

  localparam int unsigned IRQ_BIT_TABLE_ERR = 0;
  localparam int unsigned IRQ_BIT_COMMIT_DONE = 1;
  localparam int unsigned IRQ_BIT_REG_RETRY = 2;
  localparam int unsigned IRQ_BIT_REG_FAULT = 3;
  localparam int unsigned IRQ_BIT_SAFE = 4;
  localparam int unsigned IRQ_BIT_CLK_FAULT = 5;
  localparam int unsigned IRQ_BIT_STALE = 6;
  localparam int unsigned IRQ_BIT_OC_COMPUTE = 7;
  localparam int unsigned IRQ_BIT_OC_UNCORE = 8;
  localparam int unsigned IRQ_BIT_THERM_TRIP = 9;
  localparam int unsigned IRQ_BIT_THERM_THROT = 10;
  localparam int unsigned IRQ_BIT_DROOP = 11;
  localparam int unsigned IRQ_BIT_PAIR_DISCARD = 12;
  localparam int unsigned IRQ_BIT_LOG_OVERFLOW = 13;
  localparam int unsigned IRQ_BIT_UNEXP_ACK = 14;
  localparam int unsigned IRQ_BIT_ACT_OVERRUN = 15;
  localparam logic [31:0] IRQ_MASK = 32'h0000_FFFF;

  localparam int unsigned TERR_COMPUTE_ORDER = 0;
  localparam int unsigned TERR_UNCORE_ORDER = 1;
  localparam int unsigned TERR_SAFE_FCODE = 2;
  localparam int unsigned TERR_SAFE_VCODE_C = 3;
  localparam int unsigned TERR_SAFE_VCODE_U = 4;
  localparam int unsigned TERR_NO_USABLE = 5;

  // TIMEBASE fields
  localparam int unsigned TIMEBASE_CPU_LSB = 0;
  localparam int unsigned TIMEBASE_EPOCH_LSB = 16;

  // THERM_CFG, PROXY_LEAK, PROXY_DYN, CLIMB_CFG3 and LAMBDA_ADAPT
  localparam logic [31:0] THERM_CFG_RESET = 32'h43FF_4010;
  localparam logic [31:0] THERM_CFG_MASK = 32'hF3FF_F3FF;
  localparam int unsigned THERM_CFG_STEP_CODES_LSB = 12;

  localparam logic [31:0] PROXY_LEAK_RESET = 32'h7000_9000;
  localparam logic [31:0] PROXY_LEAK_MASK = 32'hF3FF_FFFF;
  localparam int unsigned PROXY_LEAK_V_BASE_LSB = 0;
  localparam int unsigned PROXY_LEAK_V_SHIFT_LSB = 12;
  localparam int unsigned PROXY_LEAK_T_BASE_LSB = 16;
  localparam int unsigned PROXY_LEAK_T_SHIFT_LSB = 28;

  localparam logic [31:0] PROXY_DYN_RESET = 32'h0000_0010;
  localparam logic [31:0] PROXY_DYN_MASK = 32'hFFFF_001F;
  localparam int unsigned PROXY_DYN_SHIFT_LSB = 0;
  localparam int unsigned PROXY_DYN_CAL_DEAD_LSB = 16;

  localparam logic [31:0] CLIMB_CFG3_RESET = 32'h0000_0004;
  localparam logic [31:0] CLIMB_CFG3_MASK = 32'h0000_000F;

  localparam logic [31:0] LAMBDA_ADAPT_RESET = 32'h0080_0003;
  localparam logic [31:0] LAMBDA_ADAPT_MASK = 32'hFFFF_000F;

  // Read-only words of the droop, thermal, climber and proxy units
  localparam logic [31:0] DROOP_STATUS_MASK = 32'h0000_FFFF;
  localparam logic [31:0] THROTTLE_MASK = 32'h00FF_FFFF;
  localparam logic [31:0] THERM_STATUS_MASK = 32'hFFFF_01FF;
  localparam logic [31:0] THERM_CEIL_RESET = 32'hFFFF_FFFF;
  localparam logic [31:0] CLIMB_STATUS_MASK = 32'hFFFF_FFFF;
  localparam logic [31:0] CLIMB_PAIRS_MASK = 32'h1F07_FFFF;
  localparam logic [31:0] PROXY_STATUS_MASK = 32'h0000_0007;
  localparam logic [31:0] PROXY_CLUSTER_MASK = 32'h0003_FFFF;
  localparam logic [31:0] LOG_CLEAR_MASK = 32'h0000_0007;

  localparam int unsigned THERM_CEIL_WORDS = 2;
  localparam int unsigned PROXY_CLUSTER_WORDS = 8;
  localparam int unsigned CLIMB_GRADIENT_WORDS = 4;

  // SAFE fields
  localparam int unsigned SAFE_FCODE_LSB = 0;
  localparam int unsigned SAFE_VCODE_C_LSB = 8;
  localparam int unsigned SAFE_VCODE_U_LSB = 16;

  // Address helpers
  function automatic addr_t active_of(input addr_t shadow);
    return shadow + ACTIVE_OFFSET;
  endfunction

  function automatic addr_t word(input addr_t base, input int unsigned index);
    return base + addr_t'(4 * index);
  endfunction

  // --------------------------------------------------------------------------
  // Event codes and sources
  // --------------------------------------------------------------------------
  typedef struct {
    string       name;
    logic [7:0]  code;
    int unsigned source;
  } event_desc_t;

  localparam int unsigned NUM_EVENT_CODES = 27;

  // Held in a const variable rather than a localparam, because Verilator
  // 5.052 faults on a select from a parameter array of unpacked structs
  const event_desc_t EVENT_CODES[NUM_EVENT_CODES] = '{
      '{"COMMIT",          8'h01, 0},
      '{"ENABLE",          8'h02, 0},
      '{"DISABLE",         8'h03, 0},
      '{"TABLE_ERR",       8'h04, 0},
      '{"STALE",           8'h10, 1},
      '{"FRESH",           8'h11, 1},
      '{"OC",              8'h12, 1},
      '{"OVERRUN",         8'h20, 2},
      '{"CAL_BOUND",       8'h21, 2},
      '{"CEIL_ON",         8'h30, 3},
      '{"CEIL_OFF",        8'h31, 3},
      '{"PAIR_DISCARD",    8'h40, 4},
      '{"PHASE_CHANGE",    8'h41, 4},
      '{"PAIR_SKIP",       8'h42, 4},
      '{"CLIMB_START",     8'h43, 4},
      '{"THERM_THROTTLE",  8'h50, 5},
      '{"THERM_TRIP",      8'h51, 5},
      '{"THERM_RELEASE",   8'h52, 5},
      '{"THERM_STALE",     8'h53, 5},
      '{"DROOP",           8'h60, 6},
      '{"REG_RETRY",       8'h70, 7},
      '{"REG_FAULT",       8'h71, 7},
      '{"SAFE_ENTER",      8'h72, 7},
      '{"SAFE_EXIT",       8'h73, 7},
      '{"CLK_FAULT",       8'h74, 7},
      '{"UNEXP_ACK",       8'h75, 7},
      '{"CLK_TRANS",       8'h76, 7}
  };

endpackage
