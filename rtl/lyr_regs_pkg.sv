// ============================================================================
// lyr_regs_pkg.sv : register map, reset values and write masks
// ============================================================================

package lyr_regs_pkg;

  // --------------------------------------------------------------------------
  // Address decode
  // --------------------------------------------------------------------------
  // Word index is paddr[11:2]; paddr[15:12] must be zero
  localparam int unsigned WORD_W       = 10;
  localparam int unsigned DIRECT_WORDS = 64;
  localparam int unsigned SH_WORDS     = 53;
  localparam int unsigned UNIT_WORDS   = 16;

  localparam logic [3:0] REGION_DIRECT = 4'h0;
  localparam logic [3:0] REGION_SHADOW = 4'h1;
  localparam logic [3:0] REGION_ACTIVE = 4'h2;
  localparam logic [3:0] REGION_UNIT   = 4'h7;

  // Table words
  localparam logic [WORD_W-1:0] TBL_SAFE_WORD = 10'h0C0;
  localparam logic [WORD_W-1:0] TBL_VF_BASE   = 10'h100;
  localparam logic [WORD_W-1:0] TBL_LEAK_BASE = 10'h140;
  localparam logic [WORD_W-1:0] TBL_ACT_BASE  = 10'h180;
  localparam logic [WORD_W-1:0] TBL_ZONE_BASE = 10'h190;

  // Table read banks
  localparam int unsigned TBANK_VF_COMPUTE = 0;
  localparam int unsigned TBANK_VF_UNCORE  = 1;
  localparam int unsigned TBANK_LEAK_LOW   = 2;
  localparam int unsigned TBANK_LEAK_HIGH  = 3;
  localparam int unsigned TBANK_SMALL      = 4;
  localparam int unsigned TABLE_BANKS      = 5;

  // --------------------------------------------------------------------------
  // Direct registers, word index within 0x000 to 0x0FC
  // --------------------------------------------------------------------------
  localparam int unsigned DIR_ID             = 0;
  localparam int unsigned DIR_UNITS          = 1;
  localparam int unsigned DIR_CTRL           = 2;
  localparam int unsigned DIR_STATUS         = 3;
  localparam int unsigned DIR_COMMIT         = 4;
  localparam int unsigned DIR_FAULT_CLEAR    = 5;
  localparam int unsigned DIR_IRQ_STATUS     = 6;
  localparam int unsigned DIR_IRQ_ENABLE     = 7;
  localparam int unsigned DIR_TIMESTAMP      = 8;
  localparam int unsigned DIR_EPOCH_COUNT    = 9;
  localparam int unsigned DIR_TABLE_ERR_INFO = 10;
  localparam int unsigned DIR_DROOP_STATUS   = 11;
  localparam int unsigned DIR_THROTTLE       = 12;
  localparam int unsigned DIR_THERM_STATUS   = 13;
  localparam int unsigned DIR_THERM_CEIL0    = 14;
  localparam int unsigned DIR_FCODE_ACK0     = 16;
  localparam int unsigned DIR_GRANT0         = 18;
  localparam int unsigned DIR_CLK_STATUS     = 20;
  localparam int unsigned DIR_RAIL_STATUS    = 21;
  localparam int unsigned DIR_RAIL_PWR       = 22;
  localparam int unsigned DIR_TOTAL_PWR      = 23;
  localparam int unsigned DIR_WINDOW0        = 24;
  localparam int unsigned DIR_HEADROOM       = 27;
  localparam int unsigned DIR_LAMBDA         = 28;
  localparam int unsigned DIR_CEILING        = 29;
  localparam int unsigned DIR_I_FILT         = 30;
  localparam int unsigned DIR_RAIL_VMED      = 31;
  localparam int unsigned DIR_RAIL_IMED      = 32;
  localparam int unsigned DIR_PROXY_RAIL     = 33;
  localparam int unsigned DIR_PROXY_SCALE    = 34;
  localparam int unsigned DIR_CLIMB_BASE0    = 35;
  localparam int unsigned DIR_CLIMB_STATUS   = 37;
  localparam int unsigned DIR_CLIMB_PAIRS    = 38;
  localparam int unsigned DIR_CLIMB_STEP     = 39;
  localparam int unsigned DIR_ZONE_TEMP0     = 40;
  localparam int unsigned DIR_DROOP_COUNT0   = 49;
  localparam int unsigned DIR_REG_RETRY      = 53;
  localparam int unsigned DIR_REG_UNEXP      = 54;
  localparam int unsigned DIR_CLK_UNEXP      = 55;
  localparam int unsigned DIR_OVERRUN        = 56;
  localparam int unsigned DIR_PAIR_DISCARD   = 57;
  localparam int unsigned DIR_LOG_DROP       = 58;
  localparam int unsigned DIR_PROXY_STATUS   = 59;
  localparam int unsigned DIR_LOG_CLEAR      = 60;

  // Words 61 to 63 are unmapped
  localparam logic [DIRECT_WORDS-1:0] DIRECT_MAPPED = 64'h1FFF_FFFF_FFFF_FFFF;

  // --------------------------------------------------------------------------
  // Unit readback words, word index within 0x700 to 0x73C
  // --------------------------------------------------------------------------
  localparam int unsigned UNIT_PROXY_CLUSTER0 = 0;
  localparam int unsigned UNIT_CLIMB_GT0      = 8;
  localparam int unsigned UNIT_CLIMB_GP0      = 12;

  // --------------------------------------------------------------------------
  // LOG_CLEAR bits
  // --------------------------------------------------------------------------
  localparam int unsigned LOG_CLEAR_RESIDENCY = 0;
  localparam int unsigned LOG_CLEAR_ENERGY    = 1;
  localparam int unsigned LOG_CLEAR_EVENTS    = 2;

  // --------------------------------------------------------------------------
  // Shadowed registers, word index within 0x100 to 0x1D0
  // --------------------------------------------------------------------------
  localparam int unsigned SH_MODE              = 0;
  localparam int unsigned SH_TIMEBASE          = 1;
  localparam int unsigned SH_FMAX0             = 2;
  localparam int unsigned SH_FIXED0            = 4;
  localparam int unsigned SH_RAIL_CFG          = 6;
  localparam int unsigned SH_TELEM_GAIN        = 7;
  localparam int unsigned SH_TELEM_CFG         = 8;
  localparam int unsigned SH_LIMIT0            = 9;
  localparam int unsigned SH_GUARD01           = 12;
  localparam int unsigned SH_GUARD2            = 13;
  localparam int unsigned SH_ALPHA01           = 14;
  localparam int unsigned SH_ALPHA2            = 15;
  localparam int unsigned SH_WSHIFT            = 16;
  localparam int unsigned SH_ILIMIT            = 17;
  localparam int unsigned SH_LAMBDA_CFG        = 18;
  localparam int unsigned SH_LAMBDA_RANGE      = 19;
  localparam int unsigned SH_CEIL_CFG          = 20;
  localparam int unsigned SH_REG_TMO           = 21;
  localparam int unsigned SH_REG_TMO_CODE      = 22;
  localparam int unsigned SH_REG_DRAIN         = 23;
  localparam int unsigned SH_CLK_TMO           = 24;
  localparam int unsigned SH_QUIET             = 25;
  localparam int unsigned SH_DROOP_CFG         = 26;
  localparam int unsigned SH_DROOP_TIME        = 27;
  localparam int unsigned SH_CLIMB_CFG0        = 28;
  localparam int unsigned SH_CLIMB_CFG1        = 29;
  localparam int unsigned SH_CLIMB_CFG2        = 30;
  localparam int unsigned SH_CLIMB_DEAD        = 31;
  localparam int unsigned SH_THERM_THRESH0     = 32;
  localparam int unsigned SH_THERM_CFG         = 41;
  localparam int unsigned SH_THERM_TIME        = 42;
  localparam int unsigned SH_THERM_FLOOR       = 43;
  localparam int unsigned SH_PROXY_VMAP        = 44;
  localparam int unsigned SH_PROXY_CAL         = 45;
  localparam int unsigned SH_PROXY_SCALE_RANGE = 46;
  localparam int unsigned SH_PROXY_BASE        = 47;
  localparam int unsigned SH_LOG_CFG           = 48;
  localparam int unsigned SH_PROXY_LEAK        = 49;
  localparam int unsigned SH_PROXY_DYN         = 50;
  localparam int unsigned SH_CLIMB_CFG3        = 51;
  localparam int unsigned SH_LAMBDA_ADAPT      = 52;

  function automatic logic [31:0] sh_reset(input int unsigned index);
    if ((index >= SH_THERM_THRESH0) && (index < SH_THERM_CFG)) begin
      return 32'h0000_03FF;
    end
    case (index)
      SH_MODE:              return 32'h0000_0030;
      SH_TIMEBASE:          return 32'h0064_0190;
      SH_FMAX0:             return 32'hFFFF_FFFF;
      SH_FMAX0 + 1:         return 32'hFFFF_FFFF;
      SH_FIXED0:            return 32'h2020_2020;
      SH_FIXED0 + 1:        return 32'h2020_2020;
      SH_TELEM_GAIN:        return 32'h4000_4000;
      SH_TELEM_CFG:         return 32'h0008_2004;
      SH_LIMIT0:            return 32'h0003_FFFF;
      SH_LIMIT0 + 1:        return 32'h0003_FFFF;
      SH_LIMIT0 + 2:        return 32'h0003_FFFF;
      SH_ALPHA01:           return 32'h028F_051F;
      SH_ALPHA2:            return 32'h0000_0106;
      SH_WSHIFT:            return 32'h0000_0820;
      SH_ILIMIT:            return 32'h0000_0FFF;
      SH_LAMBDA_CFG:        return 32'h0000_0003;
      SH_LAMBDA_RANGE:      return 32'hFFFF_0000;
      SH_CEIL_CFG:          return 32'h0410_0484;
      SH_REG_TMO:           return 32'h0100_0100;
      SH_REG_TMO_CODE:      return 32'h0002_1010;
      SH_REG_DRAIN:         return 32'h0000_1000;
      SH_CLK_TMO:           return 32'h0400_0040;
      SH_QUIET:             return 32'h0004_1100;
      SH_DROOP_CFG:         return 32'h0064_0410;
      SH_DROOP_TIME:        return 32'h0020_0040;
      SH_CLIMB_CFG0:        return 32'h0800_2814;
      SH_CLIMB_CFG1:        return 32'h0007_ACE1;
      SH_CLIMB_CFG2:        return 32'h0010_0005;
      SH_CLIMB_DEAD:        return 32'h0000_00A0;
      SH_THERM_CFG:         return 32'h43FF_4010;
      SH_THERM_TIME:        return 32'h0010_0064;
      SH_THERM_FLOOR:       return 32'h0000_0010;
      SH_PROXY_VMAP:        return 32'h0000_0100;
      SH_PROXY_CAL:         return 32'h0001_0064;
      SH_PROXY_SCALE_RANGE: return 32'hFFFF_0000;
      SH_LOG_CFG:           return 32'h0000_FFFF;
      SH_PROXY_LEAK:        return 32'h7000_9000;
      SH_PROXY_DYN:         return 32'h0000_0010;
      SH_CLIMB_CFG3:        return 32'h0000_0004;
      SH_LAMBDA_ADAPT:      return 32'h0080_0003;
      default:              return 32'h0000_0000;
    endcase
  endfunction

  function automatic logic [31:0] sh_mask(input int unsigned index);
    if ((index >= SH_THERM_THRESH0) && (index < SH_THERM_CFG)) begin
      return 32'h0000_03FF;
    end
    case (index)
      SH_MODE:         return 32'h0000_0033;
      SH_TIMEBASE:     return 32'h3FFF_03FF;
      SH_RAIL_CFG:     return 32'hFF1F_FFFF;
      SH_TELEM_CFG:    return 32'h00FF_FFFF;
      SH_LIMIT0:       return 32'h0003_FFFF;
      SH_LIMIT0 + 1:   return 32'h0003_FFFF;
      SH_LIMIT0 + 2:   return 32'h0003_FFFF;
      SH_GUARD2:       return 32'h0000_FFFF;
      SH_ALPHA2:       return 32'h0000_FFFF;
      SH_WSHIFT:       return 32'h0000_0FFF;
      SH_ILIMIT:       return 32'h0FFF_0FFF;
      SH_LAMBDA_CFG:   return 32'h0000_000F;
      SH_CEIL_CFG:     return 32'hFFFF_FFFF;
      SH_REG_TMO_CODE: return 32'h0007_FFFF;
      SH_REG_DRAIN:    return 32'h0000_FFFF;
      SH_CLK_TMO:      return 32'hFFFF_00FF;
      SH_QUIET:        return 32'h0007_FFFF;
      SH_DROOP_CFG:    return 32'h0077_3F3F;
      SH_CLIMB_CFG0:   return 32'hFF00_7FFF;
      SH_CLIMB_CFG1:   return 32'h03FF_FFFF;
      SH_CLIMB_CFG2:   return 32'h00FF_3F3F;
      SH_CLIMB_DEAD:   return 32'h0000_FFFF;
      SH_THERM_CFG:    return 32'hF3FF_F3FF;
      SH_THERM_TIME:   return 32'h00FF_FFFF;
      SH_THERM_FLOOR:  return 32'h0000_00FF;
      SH_PROXY_VMAP:   return 32'h0FFF_FFFF;
      SH_PROXY_CAL:    return 32'h00FF_FFFF;
      SH_PROXY_BASE:   return 32'h0003_FFFF;
      SH_LOG_CFG:      return 32'h0000_FFFF;
      SH_PROXY_LEAK:   return 32'hF3FF_FFFF;
      SH_PROXY_DYN:    return 32'hFFFF_001F;
      SH_CLIMB_CFG3:   return 32'h0000_000F;
      SH_LAMBDA_ADAPT: return 32'hFFFF_000F;
      default:         return 32'hFFFF_FFFF;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Tables
  // --------------------------------------------------------------------------
  localparam logic [31:0] SAFE_RESET = 32'h0020_2010;
  localparam logic [31:0] SAFE_MASK  = 32'h00FF_FFFF;

  // --------------------------------------------------------------------------
  // TABLE_ERR_INFO bits
  // --------------------------------------------------------------------------
  localparam int unsigned TERR_W            = 6;
  localparam int unsigned TERR_COMPUTE      = 0;
  localparam int unsigned TERR_UNCORE       = 1;
  localparam int unsigned TERR_SAFE_FCODE   = 2;
  localparam int unsigned TERR_SAFE_VCODE_C = 3;
  localparam int unsigned TERR_SAFE_VCODE_U = 4;
  localparam int unsigned TERR_NO_USABLE    = 5;

endpackage
