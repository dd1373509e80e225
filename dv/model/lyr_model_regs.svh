// ============================================================================
// lyr_model_regs.svh : register file reference model
// ============================================================================

// ----------------------------------------------------------------------------
// Register descriptions
// ----------------------------------------------------------------------------
typedef enum int {
  ACC_RO,
  ACC_RW,
  ACC_SH,
  ACC_ACTIVE,
  ACC_TBL,
  ACC_W1C,
  ACC_W1S,
  ACC_WO,
  ACC_LOG
} reg_access_e;

// How far a read can be predicted by this model alone
typedef enum int {
  READ_EXACT,
  READ_QUIET,
  READ_VOLATILE
} read_kind_e;

typedef struct {
  string               name;
  int unsigned         offset;
  reg_access_e access;
  logic [31:0]         reset;
  logic [31:0]         mask;
  read_kind_e          kind;
} reg_desc_t;

function automatic string access_name(input reg_access_e access);
  case (access)
    ACC_RO:     return "RO";
    ACC_RW:     return "RW";
    ACC_SH:     return "SH";
    ACC_ACTIVE: return "RO (active)";
    ACC_TBL:    return "TBL";
    ACC_W1C:    return "W1C";
    ACC_W1S:    return "W1S";
    ACC_WO:     return "WO";
    default:    return "LOG";
  endcase
endfunction

// A word of a unit that is not built holds its tied value after reset
function automatic read_kind_e unit_kind(input int unsigned unit);
  return unit_present(unit) ? READ_VOLATILE : READ_QUIET;
endfunction

// The droop and thermal units raise interrupts from the plant at rest
// (margins before the rails settle, stale sensors)
function automatic read_kind_e irq_kind();
  return (unit_present(UNITS_DROOP) || unit_present(UNITS_THERM)) ? READ_VOLATILE : READ_QUIET;
endfunction

// Bits those units set, left out where a test predicts the pin
function automatic logic [31:0] unit_irq_bits();
  logic [31:0] bits;
  bits = '0;
  if (unit_present(UNITS_DROOP)) bits[IRQ_BIT_DROOP] = 1'b1;
  if (unit_present(UNITS_THERM)) begin
    bits[IRQ_BIT_THERM_TRIP]  = 1'b1;
    bits[IRQ_BIT_THERM_THROT] = 1'b1;
  end
  return bits;
endfunction

function automatic logic [31:0] strobe_mask(input logic [3:0] strb);
  return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
endfunction

// ----------------------------------------------------------------------------
// Register file model
// ----------------------------------------------------------------------------
// Events of the register file (source 0)
localparam int unsigned REG_EVENT_SOURCE = 0;
localparam logic [7:0] REG_EV_COMMIT = 8'h01;
localparam logic [7:0] REG_EV_ENABLE = 8'h02;
localparam logic [7:0] REG_EV_DISABLE = 8'h03;
localparam logic [7:0] REG_EV_TABLE_ERR = 8'h04;

class lyr_reg_model;

  reg_desc_t        regs                   [$];
  int               index_of[int unsigned];
  logic      [31:0] value[int unsigned];

  // Register file state outside the stored words
  bit               enabled;
  bit               commit_pending;
  logic      [31:0] irq_status;
  logic      [ 5:0] table_err_info;

  // Events of source 0 in the order they are presented, as {code, index,
  // data}. The events of a commit that meets a control event wait for it.
  logic      [27:0] events                 [$];
  logic      [27:0] commit_held            [$];

  function new();
    build_map();
    reset();
  endfunction

  // ==========================================================================
  // Map
  // ==========================================================================
  function void add(input string name, input addr_t offset, input reg_access_e access,
                    input logic [31:0] reset_value, input logic [31:0] mask,
                    input read_kind_e kind = READ_EXACT);
    reg_desc_t entry;
    entry.name = name;
    entry.offset = 32'(offset);
    entry.access = access;
    entry.reset = reset_value & mask;
    entry.mask = mask;
    entry.kind = kind;
    index_of[entry.offset] = regs.size();
    regs.push_back(entry);
  endfunction

  function void add_array(input string name, input addr_t offset, input int count,
                          input reg_access_e access, input logic [31:0] reset_value,
                          input logic [31:0] mask, input read_kind_e kind = READ_EXACT);
    for (int i = 0; i < count; i++) begin
      add($sformatf("%s%0d", name, i), word(offset, i), access, reset_value, mask, kind);
    end
  endfunction

  function void add_sh(input string name, input addr_t offset, input logic [31:0] reset_value,
                       input logic [31:0] mask);
    add(name, offset, ACC_SH, reset_value, mask);
    add({name, "_ACTIVE"}, offset + ACTIVE_OFFSET, ACC_ACTIVE, reset_value, mask);
  endfunction

  function void build_map();
    // Direct registers
    add("ID", ADDR_ID, ACC_RO, ID_VALUE, '1);
    add("UNITS", ADDR_UNITS, ACC_RO, UNITS_VALUE, '1);
    add("CTRL", ADDR_CTRL, ACC_RW, 32'h0, 32'h3);
    add("STATUS", ADDR_STATUS, ACC_RO, 32'h0000_0C00, 32'h7FFF, unit_kind(UNITS_THERM));
    add("COMMIT", ADDR_COMMIT, ACC_W1S, 32'h0, 32'h1);
    add("FAULT_CLEAR", ADDR_FAULT_CLEAR, ACC_WO, 32'h0, 32'h1);
    add("IRQ_STATUS", ADDR_IRQ_STATUS, ACC_W1C, 32'h0, IRQ_MASK, irq_kind());
    add("IRQ_ENABLE", ADDR_IRQ_ENABLE, ACC_RW, 32'h0, IRQ_MASK);
    add("TIMESTAMP", ADDR_TIMESTAMP, ACC_RO, 32'h0, '1, READ_VOLATILE);
    add("EPOCH_COUNT", ADDR_EPOCH_COUNT, ACC_RO, 32'h0, '1, READ_VOLATILE);
    add("TABLE_ERR_INFO", ADDR_TABLE_ERR_INFO, ACC_RO, 32'h0, 32'h3F);

    // Unit status words: values below hold while disabled with no rail
    // samples. A word of a unit that is not built holds its tied value. With
    // the proxy built the limiter's words follow its estimate of the stale
    // compute rail.
    add_array("FCODE_ACK", ADDR_FCODE_ACK0, 2, ACC_RO, 32'h0, '1, READ_VOLATILE);
    add_array("GRANT", ADDR_GRANT0, 2, ACC_RO, 32'h0, '1, READ_VOLATILE);
    add("CLK_STATUS", ADDR_CLK_STATUS, ACC_RO, 32'h0, 32'hFFFF, READ_QUIET);
    add("RAIL_STATUS", ADDR_RAIL_STATUS, ACC_RO, 32'h0, '1, READ_VOLATILE);
    add("RAIL_PWR", ADDR_RAIL_PWR, ACC_RO, 32'h0, '1, READ_QUIET);
    add("TOTAL_PWR", ADDR_TOTAL_PWR, ACC_RO, 32'h0, 32'h3FFFF, unit_kind(UNITS_PROXY));
    add_array("WINDOW", ADDR_WINDOW0, 3, ACC_RO, 32'h0, 32'h3FFFF, unit_kind(UNITS_PROXY));
    add("HEADROOM", ADDR_HEADROOM, ACC_RO, 32'h0003_FFFF, '1, unit_kind(UNITS_PROXY));
    add("LAMBDA", ADDR_LAMBDA, ACC_RO, 32'h0, 32'hFFFF, unit_kind(UNITS_PROXY));
    add("CEILING", ADDR_CEILING, ACC_RO, 32'h00FF_00FF, 32'h01FF_01FF, unit_kind(UNITS_PROXY));
    add("I_FILT", ADDR_I_FILT, ACC_RO, 32'h0, 32'hFFF, READ_QUIET);
    add("RAIL_VMED", ADDR_RAIL_VMED, ACC_RO, 32'h0, 32'h0FFF_0FFF, READ_QUIET);
    add("RAIL_IMED", ADDR_RAIL_IMED, ACC_RO, 32'h0, 32'h0FFF_0FFF, READ_QUIET);
    add("PROXY_RAIL", ADDR_PROXY_RAIL, ACC_RO, 32'h0, 32'h3FFFF, unit_kind(UNITS_PROXY));
    add("PROXY_SCALE", ADDR_PROXY_SCALE, ACC_RO, 32'h0, 32'hFFFF, unit_kind(UNITS_PROXY));
    add_array("CLIMB_BASE", ADDR_CLIMB_BASE0, 2, ACC_RO, 32'h0, '1, unit_kind(UNITS_CLIMB));
    add_array("ZONE_TEMP", ADDR_ZONE_TEMP0, 9, ACC_RO, 32'h0, 32'h0001_03FF,
              unit_kind(UNITS_THERM));
    add_array("DROOP_COUNT", ADDR_DROOP_COUNT0, 4, ACC_RO, 32'h0, '1, unit_kind(UNITS_DROOP));
    add("REG_RETRY", ADDR_REG_RETRY, ACC_RO, 32'h0, '1, READ_QUIET);
    add("REG_UNEXP", ADDR_REG_UNEXP, ACC_RO, 32'h0, '1, READ_QUIET);
    add("CLK_UNEXP", ADDR_CLK_UNEXP, ACC_RO, 32'h0, 32'hFFFF, READ_QUIET);
    add("OVERRUN", ADDR_OVERRUN, ACC_RO, 32'h0, 32'hFFFF, unit_kind(UNITS_PROXY));
    add("PAIR_DISCARD", ADDR_PAIR_DISCARD, ACC_RO, 32'h0, 32'hFFFF, unit_kind(UNITS_CLIMB));
    add("LOG_DROP", ADDR_LOG_DROP, ACC_RO, 32'h0, 32'hFFFF, unit_kind(UNITS_LOG));

    // Words of the droop, thermal, climber and proxy units
    add("DROOP_STATUS", ADDR_DROOP_STATUS, ACC_RO, 32'h0, DROOP_STATUS_MASK,
        unit_kind(UNITS_DROOP));
    add("THROTTLE", ADDR_THROTTLE, ACC_RO, 32'h0, THROTTLE_MASK, unit_kind(UNITS_DROOP));
    add("THERM_STATUS", ADDR_THERM_STATUS, ACC_RO, 32'h0, THERM_STATUS_MASK,
        unit_kind(UNITS_THERM));
    add_array("THERM_CEIL", ADDR_THERM_CEIL0, THERM_CEIL_WORDS, ACC_RO, THERM_CEIL_RESET, '1,
              unit_kind(UNITS_THERM));
    add("CLIMB_STATUS", ADDR_CLIMB_STATUS, ACC_RO, 32'h0, CLIMB_STATUS_MASK,
        unit_kind(UNITS_CLIMB));
    add("CLIMB_PAIRS", ADDR_CLIMB_PAIRS, ACC_RO, 32'h0, CLIMB_PAIRS_MASK, unit_kind(UNITS_CLIMB));
    add("CLIMB_STEP", ADDR_CLIMB_STEP, ACC_RO, 32'h0, '1, unit_kind(UNITS_CLIMB));
    add("PROXY_STATUS", ADDR_PROXY_STATUS, ACC_RO, 32'h0, PROXY_STATUS_MASK,
        unit_kind(UNITS_PROXY));
    add("LOG_CLEAR", ADDR_LOG_CLEAR, ACC_WO, 32'h0, LOG_CLEAR_MASK);
    add_array("PROXY_CLUSTER", ADDR_PROXY_CLUSTER0, PROXY_CLUSTER_WORDS, ACC_RO, 32'h0,
              PROXY_CLUSTER_MASK, unit_kind(UNITS_PROXY));
    add_array("CLIMB_GT", ADDR_CLIMB_GT0, CLIMB_GRADIENT_WORDS, ACC_RO, 32'h0, '1,
              unit_kind(UNITS_CLIMB));
    add_array("CLIMB_GP", ADDR_CLIMB_GP0, CLIMB_GRADIENT_WORDS, ACC_RO, 32'h0, '1,
              unit_kind(UNITS_CLIMB));

    // Shadowed registers
    add_sh("MODE", ADDR_MODE, 32'h0000_0030, 32'h0000_0033);
    add_sh("TIMEBASE", ADDR_TIMEBASE, 32'h0064_0190, 32'h3FFF_03FF);
    add_sh("FMAX0", ADDR_FMAX0, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    add_sh("FMAX1", ADDR_FMAX1, 32'hFFFF_FFFF, 32'hFFFF_FFFF);
    add_sh("FIXED0", ADDR_FIXED0, 32'h2020_2020, 32'hFFFF_FFFF);
    add_sh("FIXED1", ADDR_FIXED1, 32'h2020_2020, 32'hFFFF_FFFF);
    add_sh("RAIL_CFG", ADDR_RAIL_CFG, 32'h0000_0000, 32'hFF1F_FFFF);
    add_sh("TELEM_GAIN", ADDR_TELEM_GAIN, 32'h4000_4000, 32'hFFFF_FFFF);
    add_sh("TELEM_CFG", ADDR_TELEM_CFG, 32'h0008_2004, 32'h00FF_FFFF);
    add_sh("LIMIT0", ADDR_LIMIT0, 32'h0003_FFFF, 32'h0003_FFFF);
    add_sh("LIMIT1", word(ADDR_LIMIT0, 1), 32'h0003_FFFF, 32'h0003_FFFF);
    add_sh("LIMIT2", word(ADDR_LIMIT0, 2), 32'h0003_FFFF, 32'h0003_FFFF);
    add_sh("GUARD01", ADDR_GUARD01, 32'h0000_0000, 32'hFFFF_FFFF);
    add_sh("GUARD2", ADDR_GUARD2, 32'h0000_0000, 32'h0000_FFFF);
    add_sh("ALPHA01", ADDR_ALPHA01, 32'h028F_051F, 32'hFFFF_FFFF);
    add_sh("ALPHA2", ADDR_ALPHA2, 32'h0000_0106, 32'h0000_FFFF);
    add_sh("WSHIFT", ADDR_WSHIFT, 32'h0000_0820, 32'h0000_0FFF);
    add_sh("ILIMIT", ADDR_ILIMIT, 32'h0000_0FFF, 32'h0FFF_0FFF);
    add_sh("LAMBDA_CFG", ADDR_LAMBDA_CFG, 32'h0000_0003, 32'h0000_000F);
    add_sh("LAMBDA_RANGE", ADDR_LAMBDA_RANGE, 32'hFFFF_0000, 32'hFFFF_FFFF);
    add_sh("CEIL_CFG", ADDR_CEIL_CFG, 32'h0410_0484, 32'hFFFF_FFFF);
    add_sh("REG_TMO", ADDR_REG_TMO, 32'h0100_0100, 32'hFFFF_FFFF);
    add_sh("REG_TMO_CODE", ADDR_REG_TMO_CODE, 32'h0002_1010, 32'h0007_FFFF);
    add_sh("REG_DRAIN", ADDR_REG_DRAIN, 32'h0000_1000, 32'h0000_FFFF);
    add_sh("CLK_TMO", ADDR_CLK_TMO, 32'h0400_0040, 32'hFFFF_00FF);
    add_sh("QUIET", ADDR_QUIET, 32'h0004_1100, 32'h0007_FFFF);
    add_sh("DROOP_CFG", ADDR_DROOP_CFG, 32'h0064_0410, 32'h0077_3F3F);
    add_sh("DROOP_TIME", ADDR_DROOP_TIME, 32'h0020_0040, 32'hFFFF_FFFF);
    add_sh("CLIMB_CFG0", ADDR_CLIMB_CFG0, 32'h0800_2814, 32'hFF00_7FFF);
    add_sh("CLIMB_CFG1", ADDR_CLIMB_CFG1, 32'h0007_ACE1, 32'h03FF_FFFF);
    add_sh("CLIMB_CFG2", ADDR_CLIMB_CFG2, 32'h0010_0005, 32'h00FF_3F3F);
    add_sh("CLIMB_DEAD", ADDR_CLIMB_DEAD, 32'h0000_00A0, 32'h0000_FFFF);
    for (int zone = 0; zone < 9; zone++) begin
      add_sh($sformatf("THERM_THRESH%0d", zone), word(ADDR_THERM_THRESH0, zone), 32'h0000_03FF,
             32'h0000_03FF);
    end
    add_sh("THERM_CFG", ADDR_THERM_CFG, THERM_CFG_RESET, THERM_CFG_MASK);
    add_sh("THERM_TIME", ADDR_THERM_TIME, 32'h0010_0064, 32'h00FF_FFFF);
    add_sh("THERM_FLOOR", ADDR_THERM_FLOOR, 32'h0000_0010, 32'h0000_00FF);
    add_sh("PROXY_VMAP", ADDR_PROXY_VMAP, 32'h0000_0100, 32'h0FFF_FFFF);
    add_sh("PROXY_CAL", ADDR_PROXY_CAL, 32'h0001_0064, 32'h00FF_FFFF);
    add_sh("PROXY_SCALE_RANGE", ADDR_PROXY_SCALE_RANGE, 32'hFFFF_0000, 32'hFFFF_FFFF);
    add_sh("PROXY_BASE", ADDR_PROXY_BASE, 32'h0000_0000, 32'h0003_FFFF);
    add_sh("LOG_CFG", ADDR_LOG_CFG, 32'h0000_FFFF, 32'h0000_FFFF);
    add_sh("PROXY_LEAK", ADDR_PROXY_LEAK, PROXY_LEAK_RESET, PROXY_LEAK_MASK);
    add_sh("PROXY_DYN", ADDR_PROXY_DYN, PROXY_DYN_RESET, PROXY_DYN_MASK);
    add_sh("CLIMB_CFG3", ADDR_CLIMB_CFG3, CLIMB_CFG3_RESET, CLIMB_CFG3_MASK);
    add_sh("LAMBDA_ADAPT", ADDR_LAMBDA_ADAPT, LAMBDA_ADAPT_RESET, LAMBDA_ADAPT_MASK);

    // Tables
    add("SAFE", ADDR_SAFE, ACC_TBL, 32'h0020_2010, 32'h00FF_FFFF);
    add_array("VF_COMPUTE", ADDR_VF_COMPUTE0, VF_WORDS, ACC_TBL, 32'h0, 32'hFFFF);
    add_array("VF_UNCORE", ADDR_VF_UNCORE0, VF_WORDS, ACC_TBL, 32'h0, 32'hFFFF);
    add_array("LEAK", ADDR_LEAK0, LEAK_WORDS, ACC_TBL, 32'h0, 32'hFFFF);
    add_array("ACT_WEIGHT", ADDR_ACT_WEIGHT0, ACT_WEIGHT_WORDS, ACC_TBL, 32'h0, 32'hFFFF);
    for (int sensor = 0; sensor < ZONE_MAP_WORDS; sensor++) begin
      add($sformatf("ZONE_MAP%0d", sensor), word(ADDR_ZONE_MAP0, sensor), ACC_TBL, sensor / 2,
          32'hF);
    end
  endfunction

  // ==========================================================================
  // Lookup
  // ==========================================================================
  static function int unsigned word_of(input int unsigned addr);
    return addr & 32'hFFFC;
  endfunction

  function bit is_mapped(input int unsigned addr);
    return index_of.exists(word_of(addr));
  endfunction

  // Log-window words are looked up as one read-only entry whose reads the
  // log answers or refuses (read below), so they are not in regs
  function bit lookup(input int unsigned addr, output reg_desc_t entry);
    if (in_log_window(addr)) begin
      entry.name   = $sformatf("LOG_WINDOW 0x%03h", word_of(addr));
      entry.offset = word_of(addr);
      entry.access = ACC_LOG;
      entry.reset  = 32'h0;
      entry.mask   = 32'h0;
      entry.kind   = READ_VOLATILE;
      return 1'b1;
    end
    if (!index_of.exists(word_of(addr))) begin
      return 1'b0;
    end
    entry = regs[index_of[word_of(addr)]];
    return 1'b1;
  endfunction

  function bit find(input string name, output reg_desc_t entry);
    foreach (regs[i]) begin
      if (regs[i].name == name) begin
        entry = regs[i];
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // State
  // ==========================================================================
  function void reset();
    foreach (regs[i]) begin
      value[regs[i].offset] = regs[i].reset;
    end
    enabled            = 1'b0;
    commit_pending     = 1'b0;
    irq_status         = '0;
    table_err_info     = '0;
    value[ADDR_STATUS] = status_value();
    events.delete();
    commit_held.delete();
  endfunction

  function logic [31:0] status_value();
    logic [31:0] status;
    status                        = 32'h0;
    status[STATUS_ENABLED]        = enabled;
    status[STATUS_COMMIT_PENDING] = commit_pending;
    status[STATUS_STALE+:2]       = 2'b11;
    return status;
  endfunction

  // The enable check resolves in the cycle after the CTRL write, which is
  // the setup phase of the next transfer. Seen from the bus the check is
  // therefore never pending.
  function bit tables_locked();
    return enabled;
  endfunction

  function logic [15:0] vf_entry(input int rail, input int index);
    int unsigned base;
    base = (rail == 0) ? ADDR_VF_COMPUTE0 : ADDR_VF_UNCORE0;
    return value[base+4*index][15:0];
  endfunction

  // Compute entry 0 past the code range under the active LL_GUARD_C
  function bit first_unusable();
    return int'(vf_entry(0, 0) [15:8]) + int'(value[active_of(ADDR_RAIL_CFG)][7:0]) > 255;
  endfunction

  // Causes a refused enable would report, as in TABLE_ERR_INFO
  function logic [5:0] enable_errors();
    logic [ 5:0] errors;
    logic [31:0] safe;
    errors = '0;
    for (int rail = 0; rail < 2; rail++) begin
      for (int i = 1; i < VF_WORDS; i++) begin
        if (vf_entry(
                rail, i
            ) [15:8] < vf_entry(
                rail, i - 1
            ) [15:8] || vf_entry(
                rail, i
            ) [7:0] < vf_entry(
                rail, i - 1
            ) [7:0]) begin
          errors[rail] = 1'b1;
        end
      end
    end
    safe = value[ADDR_SAFE];
    if (safe[7:0] == 8'h0 || safe[7:0] > vf_entry(0, 0) [7:0]) begin
      errors[TERR_SAFE_FCODE] = 1'b1;
    end
    if (safe[15:8] < vf_entry(0, 0) [15:8]) begin
      errors[TERR_SAFE_VCODE_C] = 1'b1;
    end
    if (safe[23:16] < vf_entry(1, 0) [15:8]) begin
      errors[TERR_SAFE_VCODE_U] = 1'b1;
    end
    errors[TERR_NO_USABLE] = first_unusable();
    return errors;
  endfunction

  // ==========================================================================
  // Commit at an epoch boundary
  // ==========================================================================
  // A commit in the same cycle as a control event (the check cycle of an
  // enable, or the access cycle of a disable) takes meets_control. Its events
  // are then presented after that control event, which the next CTRL write
  // supplies.
  function void commit(input bit meets_control = 1'b0);
    logic [27:0] made[$];
    if (!commit_pending) begin
      return;
    end
    foreach (regs[i]) begin
      if (regs[i].access == ACC_SH) begin
        value[regs[i].offset+ACTIVE_OFFSET] = value[regs[i].offset];
      end
    end
    commit_pending = 1'b0;
    irq_status[IRQ_BIT_COMMIT_DONE] = 1'b1;

    // A commit made while enabled tests the new guard as an enable would
    made.push_back({REG_EV_COMMIT, 4'h0, 16'h0});
    if (enabled) begin
      table_err_info[TERR_NO_USABLE] = first_unusable();
      if (first_unusable()) begin
        irq_status[IRQ_BIT_TABLE_ERR] = 1'b1;
        made.push_back({REG_EV_TABLE_ERR, 4'h0, 16'(table_err_info)});
      end
    end
    if (meets_control) begin
      commit_held = made;
    end else begin
      events = {events, made};
    end
  endfunction

  function void set_irq(input int bit_index);
    irq_status[bit_index] = 1'b1;
  endfunction

  // ==========================================================================
  // APB transfers
  // ==========================================================================
  // Returns the expected pslverr of a write and applies an accepted one
  function bit write(input int unsigned addr, input logic [31:0] data,
                     input logic [3:0] strb = 4'hF);
    reg_desc_t entry;
    logic [31:0] lanes;
    logic [31:0] bits;
    int unsigned offset;

    if (!lookup(addr, entry)) begin
      return 1'b1;
    end
    offset = entry.offset;
    lanes  = strobe_mask(strb);
    bits   = data & lanes & entry.mask;

    case (entry.access)
      ACC_RO, ACC_ACTIVE, ACC_LOG: return 1'b1;

      ACC_TBL: begin
        if (tables_locked()) begin
          return 1'b1;
        end
        value[offset] = (value[offset] & ~(lanes & entry.mask)) | bits;
      end

      ACC_SH: value[offset] = (value[offset] & ~(lanes & entry.mask)) | bits;

      ACC_W1C: irq_status = irq_status & ~bits;

      ACC_W1S: begin
        if (bits[COMMIT_PENDING]) begin
          commit_pending = 1'b1;
        end
      end

      ACC_WO: ;

      ACC_RW: begin
        if (offset == ADDR_CTRL) begin
          write_ctrl(data, lanes);
        end else begin
          value[offset] = (value[offset] & ~(lanes & entry.mask)) | bits;
        end
      end

      default: ;
    endcase
    return 1'b0;
  endfunction

  function void write_ctrl(input logic [31:0] data, input logic [31:0] lanes);
    logic [31:0] next;
    next = (value[ADDR_CTRL] & ~(lanes & 32'h3)) | (data & lanes & 32'h3);
    if (!lanes[CTRL_EN]) begin
      value[ADDR_CTRL] = next;
      return;
    end
    if (!next[CTRL_EN]) begin
      if (enabled) begin
        events.push_back({REG_EV_DISABLE, 4'h0, 16'h0});
      end
      enabled = 1'b0;
    end else if (!enabled) begin
      table_err_info = enable_errors();
      if (table_err_info == '0) begin
        enabled = 1'b1;
        events.push_back({REG_EV_ENABLE, 4'h0, 16'h0});
      end else begin
        next[CTRL_EN] = 1'b0;
        irq_status[IRQ_BIT_TABLE_ERR] = 1'b1;
        events.push_back({REG_EV_TABLE_ERR, 4'h0, 16'(table_err_info)});
      end
    end
    events = {events, commit_held};
    commit_held.delete();
    value[ADDR_CTRL] = next;
  endfunction

  // Expected pslverr of a read, and its data where the model knows it.
  // A READ_QUIET register is only known while the controller is disabled and
  // the rails get no samples.
  function bit read(input int unsigned addr, output logic [31:0] data, output read_kind_e kind);
    reg_desc_t entry;
    data = 32'h0;
    kind = READ_EXACT;
    if (!lookup(addr, entry)) begin
      return 1'b1;
    end
    kind = entry.kind;
    if (entry.access == ACC_LOG) begin
      return !(unit_present(UNITS_LOG) && log_word_valid(addr));
    end
    case (entry.offset)
      ADDR_STATUS:         data = status_value();
      ADDR_COMMIT:         data = {31'h0, commit_pending};
      ADDR_IRQ_STATUS:     data = irq_status;
      ADDR_TABLE_ERR_INFO: data = {26'h0, table_err_info};
      ADDR_FAULT_CLEAR:    data = 32'h0;
      ADDR_CTRL:           data = value[ADDR_CTRL];
      ADDR_HEADROOM:       data = quiet_headroom();
      ADDR_LAMBDA:         data = {16'h0, value[active_of(ADDR_LAMBDA_RANGE)][15:0]};
      default:             data = value[entry.offset];
    endcase
    return 1'b0;
  endfunction

  // With every window at 0 the headroom is the smallest active limit
  function logic [31:0] quiet_headroom();
    logic [17:0] lowest;
    lowest = value[active_of(ADDR_LIMIT0)][17:0];
    for (int i = 1; i < 3; i++) begin
      if (value[active_of(ADDR_LIMIT0)+4*i][17:0] < lowest) begin
        lowest = value[active_of(ADDR_LIMIT0)+4*i][17:0];
      end
    end
    return {14'h0, lowest};
  endfunction

  function logic [31:0] irq_expected(input logic [31:0] enable_mask);
    return {31'h0, |(irq_status & enable_mask)};
  endfunction

endclass
