// ============================================================================
// lyr_regs_tables.sv : table registers and enable check
// ============================================================================

module lyr_regs_tables
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  write_en,
    input logic [    WORD_W-1:0] write_word,
    input logic [APB_DATA_W-1:0] write_data,
    input logic [APB_DATA_W-1:0] write_mask,

    input  logic [           WORD_W-1:0]                 read_word,
    output logic                                         read_hit,
    output logic [TABLE_BANKS-1:0]                       bank_hit,
    output logic [TABLE_BANKS-1:0][      APB_DATA_W-1:0] bank_data,

    output vf_table_t   [NUM_RAILS-1:0] vf,
    output cfg_safe_t                   safe,
    output leak_table_t                 leak,
    output act_weight_t                 act_weight,
    output zone_map_t                   zone_map,

    input  vcode_t              guard_c,
    output logic   [TERR_W-1:0] check_fail
);

  // --------------------------------------------------------------------------
  // Word decode
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_SAFE,
    KIND_VF,
    KIND_LEAK,
    KIND_ACT,
    KIND_ZONE
  } kind_e;

  function automatic kind_e kind_of(input logic [WORD_W-1:0] word);
    if (word == TBL_SAFE_WORD) begin
      return KIND_SAFE;
    end else if (word[9:6] == TBL_VF_BASE[9:6]) begin
      return KIND_VF;
    end else if (word[9:6] == TBL_LEAK_BASE[9:6]) begin
      return KIND_LEAK;
    end else if (word[9:4] == TBL_ACT_BASE[9:4]) begin
      return KIND_ACT;
    end else if (word[9:4] == TBL_ZONE_BASE[9:4]) begin
      return KIND_ZONE;
    end
    return KIND_NONE;
  endfunction

  kind_e write_kind;
  kind_e read_kind;

  assign write_kind = write_en ? kind_of(write_word) : KIND_NONE;
  assign read_kind  = kind_of(read_word);
  assign read_hit   = (read_kind != KIND_NONE);

  function automatic logic [15:0] merge16(input logic [15:0] old, input logic [15:0] data,
                                          input logic [15:0] mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // --------------------------------------------------------------------------
  // Safe point
  // --------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] safe_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safe_word <= SAFE_RESET;
    end else if (write_kind == KIND_SAFE) begin
      safe_word <= ((safe_word & ~write_mask) | (write_data & write_mask)) & SAFE_MASK;
    end
  end

  assign safe.safe_fcode               = safe_word[7:0];
  assign safe.safe_vcode[RAIL_COMPUTE] = safe_word[15:8];
  assign safe.safe_vcode[RAIL_UNCORE]  = safe_word[23:16];

  // --------------------------------------------------------------------------
  // V/F tables, rail in word bit 5
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_vf_rail
    for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_vf_entry
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          vf[r][i] <= '0;
        end else if ((write_kind == KIND_VF) && (write_word[5:0] == 6'(r * VF_ENTRIES + i))) begin
          vf[r][i] <= merge16(vf[r][i], write_data[15:0], write_mask[15:0]);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Leakage, activity weights and zone map
  // --------------------------------------------------------------------------
  for (genvar i = 0; i < LEAK_ENTRIES; i++) begin : g_leak
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        leak[i] <= '0;
      end else if ((write_kind == KIND_LEAK) && (write_word[5:0] == 6'(i))) begin
        leak[i] <= merge16(leak[i], write_data[15:0], write_mask[15:0]);
      end
    end
  end

  for (genvar i = 0; i < NUM_ACT; i++) begin : g_act
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        act_weight[i] <= '0;
      end else if ((write_kind == KIND_ACT) && (write_word[3:0] == 4'(i))) begin
        act_weight[i] <= merge16(act_weight[i], write_data[15:0], write_mask[15:0]);
      end
    end
  end

  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_zone
    localparam logic [ZONE_W-1:0] ZONE_RESET = ZONE_W'(s >> 1);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        zone_map[s] <= ZONE_RESET;
      end else if ((write_kind == KIND_ZONE) && (write_word[3:0] == 4'(s))) begin
        zone_map[s] <= (zone_map[s] & ~write_mask[ZONE_W-1:0]) |
                       (write_data[ZONE_W-1:0] & write_mask[ZONE_W-1:0]);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read banks
  // --------------------------------------------------------------------------
  // Each bank of at most 32 words is read by the low address bits alone, and
  // its hit comes from the upper bits, so the two run side by side.
  always_comb begin
    bank_hit  = '0;
    bank_data = '0;

    bank_hit[TBANK_VF_COMPUTE]  = (read_kind == KIND_VF) && !read_word[5];
    bank_hit[TBANK_VF_UNCORE]   = (read_kind == KIND_VF) && read_word[5];
    bank_hit[TBANK_LEAK_LOW]    = (read_kind == KIND_LEAK) && !read_word[5];
    bank_hit[TBANK_LEAK_HIGH]   = (read_kind == KIND_LEAK) && read_word[5];
    bank_hit[TBANK_SMALL]       = (read_kind == KIND_SAFE) || (read_kind == KIND_ACT) ||
                                  (read_kind == KIND_ZONE);

    bank_data[TBANK_VF_COMPUTE][15:0] = vf[RAIL_COMPUTE][read_word[4:0]];
    bank_data[TBANK_VF_UNCORE][15:0]  = vf[RAIL_UNCORE][read_word[4:0]];
    bank_data[TBANK_LEAK_LOW][15:0]   = leak[{1'b0, read_word[4:0]}];
    bank_data[TBANK_LEAK_HIGH][15:0]  = leak[{1'b1, read_word[4:0]}];
    case (read_kind)
      KIND_SAFE: bank_data[TBANK_SMALL] = safe_word;
      KIND_ACT:  bank_data[TBANK_SMALL][15:0] = act_weight[read_word[3:0]];
      default:   bank_data[TBANK_SMALL][ZONE_W-1:0] = zone_map[read_word[3:0]];
    endcase
  end

  // --------------------------------------------------------------------------
  // Enable check, all entry pairs in parallel
  // --------------------------------------------------------------------------
  logic [NUM_RAILS-1:0][VF_ENTRIES-2:0] step_down;
  logic [NUM_RAILS-1:0]                 not_monotone;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_check_rail
    for (genvar i = 0; i < VF_ENTRIES - 1; i++) begin : g_check_pair
      assign step_down[r][i] = (vf[r][i+1].fcode < vf[r][i].fcode) ||
                               (vf[r][i+1].vcode < vf[r][i].vcode);
    end
    assign not_monotone[r] = |step_down[r];
  end

  // A legal table is non-decreasing, so some compute entry is usable exactly
  // when entry 0 is
  logic [VCODE_W:0] first_guarded;

  assign first_guarded = {1'b0, vf[RAIL_COMPUTE][0].vcode} + {1'b0, guard_c};

  always_comb begin
    check_fail = '0;
    check_fail[TERR_COMPUTE] = not_monotone[RAIL_COMPUTE];
    check_fail[TERR_UNCORE] = not_monotone[RAIL_UNCORE];
    check_fail[TERR_SAFE_FCODE]   = (safe.safe_fcode == '0) ||
                                    (safe.safe_fcode > vf[RAIL_COMPUTE][0].fcode);
    check_fail[TERR_SAFE_VCODE_C] = safe.safe_vcode[RAIL_COMPUTE] < vf[RAIL_COMPUTE][0].vcode;
    check_fail[TERR_SAFE_VCODE_U] = safe.safe_vcode[RAIL_UNCORE] < vf[RAIL_UNCORE][0].vcode;
    check_fail[TERR_NO_USABLE]    = first_guarded[VCODE_W];
  end

endmodule
