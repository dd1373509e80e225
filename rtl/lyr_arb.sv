// ============================================================================
// lyr_arb.sv : frequency grants and rail targets
// ============================================================================

module lyr_arb
  import lyr_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
          lyr_cfg_if.arb   cfg,
          lyr_climb_if.arb climb,
          lyr_limit_if.arb limit,
          lyr_therm_if.arb therm,
          lyr_telem_if.arb telem,
          lyr_dvfs_if.arb  dvfs,
          lyr_grant_if.arb grant
);

  // --------------------------------------------------------------------------
  // Pipeline registers
  // --------------------------------------------------------------------------
  typedef fcode_t [NUM_CLUSTERS-1:0] cluster_fcode_t;

  // Guarded compute table, shared by stages 2 and 3
  typedef struct packed {
    logic [VF_ENTRIES-1:0]   usable;
    fcode_t [VF_ENTRIES-1:0] fcode;
    vcode_t [VF_ENTRIES-1:0] guarded;
    vcode_t                  fallback;
    fcode_t                  top;
  } entries_t;

  typedef struct packed {
    cluster_fcode_t unprotected;
    cluster_fcode_t protective;
    cluster_fcode_t protective_free;
    logic           hop_ok;
    cluster_fcode_t held;
    cluster_fcode_t want;
    logic           safe_active;
    fcode_t         safe_fcode;
    vcode_t         safe_vcode_c;
    vcode_t         uncore_target;
  } stage1_t;

  typedef struct packed {
    cluster_fcode_t          grant;
    logic [NUM_CLUSTERS-1:0] urgent;
    logic                    hop_ok;
    fcode_t                  request_max;
    fcode_t                  free_max;
    fcode_t                  need_max;
    fcode_t                  top;
    fcode_t                  safe_fcode;
    logic [VF_ENTRIES-1:0]   above_safe;
    logic [VF_ENTRIES-1:0]   above_top;
    logic                    safe_active;
    vcode_t                  safe_vcode_c;
    vcode_t                  uncore_target;
  } stage2_t;

  stage1_t  s1_next;
  stage1_t  s1_q;
  stage2_t  s2_next;
  stage2_t  s2_q;
  entries_t entries_next;
  entries_t entries_q;

  // Balanced tree keeps the 8-way maximum at three compare levels
  function automatic fcode_t max_over_clusters(input cluster_fcode_t value);
    fcode_t [NUM_CLUSTERS/2-1:0] pair_max;
    fcode_t [NUM_CLUSTERS/4-1:0] quad_max;
    for (int i = 0; i < NUM_CLUSTERS / 2; i++) begin
      pair_max[i] = max_fcode(value[2*i], value[2*i+1]);
    end
    for (int i = 0; i < NUM_CLUSTERS / 4; i++) begin
      quad_max[i] = max_fcode(pair_max[2*i], pair_max[2*i+1]);
    end
    return max_fcode(quad_max[0], quad_max[1]);
  endfunction

  // ==========================================================================
  // Guarded compute table
  // ==========================================================================
  vcode_t                             guard_c;
  logic   [VF_ENTRIES-1:0][VCODE_W:0] guarded_sum;
  fcode_t                             top_fcode;
  vcode_t                             top_guarded;

  assign guard_c = cfg.arb_cfg.ll_guard[RAIL_COMPUTE];

  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      guarded_sum[j] = {1'b0, cfg.vf[RAIL_COMPUTE][j].vcode} + {1'b0, guard_c};
      entries_next.usable[j] = ~guarded_sum[j][VCODE_W];
      entries_next.fcode[j] = cfg.vf[RAIL_COMPUTE][j].fcode;
      entries_next.guarded[j] = guarded_sum[j][VCODE_W-1:0];
    end
  end

  // With no usable entry every grant falls to SAFE.FCODE and the compute
  // target saturates at the top voltage code.
  logic [VF_ENTRIES-1:0] top_select;

  always_comb begin
    top_fcode   = '0;
    top_guarded = (entries_next.usable == '0) ? VCODE_MAX : '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      top_select[j] = entries_next.usable[j] && ((entries_next.usable >> (j + 1)) == '0);
      top_fcode     = top_fcode | (top_select[j] ? entries_next.fcode[j] : '0);
      top_guarded   = top_guarded | (top_select[j] ? entries_next.guarded[j] : '0);
    end
  end

  assign entries_next.fallback = top_guarded;
  assign entries_next.top      = top_fcode;

  // The tables change only while disabled and LL_GUARD_C only at a commit,
  // so the copy is loaded while disabled and when the guard moves, and its
  // flops stay idle in steady operation.
  vcode_t entries_guard_q;
  logic   entries_valid_q;
  logic   entries_load;

  assign entries_load = !cfg.enable || !entries_valid_q || (guard_c != entries_guard_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entries_q       <= '0;
      entries_guard_q <= '0;
      entries_valid_q <= 1'b0;
    end else if (entries_load) begin
      entries_q       <= entries_next;
      entries_guard_q <= guard_c;
      entries_valid_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Stage 1: requests, ceilings and uncore target
  // ==========================================================================

  // --------------------------------------------------------------------------
  // Shared ceilings
  // --------------------------------------------------------------------------
  fcode_t limit_ceiling;
  fcode_t oc_ceiling;

  logic   limit_counts;

  assign limit_counts  = limit.ceil_active && (cfg.arb_cfg.mode != MODE_THERMAL);
  assign limit_ceiling = limit_counts ? limit.ceiling : FCODE_NONE;
  assign oc_ceiling    = telem.oc_active ? telem.oc_ceiling : FCODE_NONE;

  // --------------------------------------------------------------------------
  // Per-cluster minimum
  // --------------------------------------------------------------------------
  cluster_fcode_t mode_request;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      case (cfg.arb_cfg.mode)
        MODE_FIXED:   mode_request[c] = cfg.arb_cfg.fixed[c];
        MODE_THERMAL: mode_request[c] = cfg.arb_cfg.fmax[c];
        // Cap-and-climb and energy efficiency
        default:      mode_request[c] = climb.request[c];
      endcase

      s1_next.unprotected[c] = min_fcode(mode_request[c], cfg.arb_cfg.fmax[c]);
      s1_next.protective_free[c] = min_fcode(therm.ceiling[c], oc_ceiling);
      s1_next.protective[c] = min_fcode(s1_next.protective_free[c], limit_ceiling);
    end
  end

  // --------------------------------------------------------------------------
  // Uncore target
  // --------------------------------------------------------------------------
  logic   [VCODE_W:0] uncore_sum;
  vcode_t             uncore_code;
  vcode_t             uncore_target;

  assign uncore_sum    = {1'b0, cfg.vf[RAIL_UNCORE][cfg.arb_cfg.uncore_sel].vcode} +
                         {1'b0, cfg.arb_cfg.ll_guard[RAIL_UNCORE]};
  assign uncore_code = uncore_sum[VCODE_W] ? VCODE_MAX : uncore_sum[VCODE_W-1:0];
  assign uncore_target = dvfs.safe_active ? cfg.safe.safe_vcode[RAIL_UNCORE] : uncore_code;

  // --------------------------------------------------------------------------
  // Stage 1 register
  // --------------------------------------------------------------------------
  assign s1_next.hop_ok = telem.oc_active || therm.trip;
  assign s1_next.held = dvfs.fcode_held;
  assign s1_next.want = dvfs.fcode_want;
  assign s1_next.safe_active = dvfs.safe_active;
  assign s1_next.safe_fcode = cfg.safe.safe_fcode;
  assign s1_next.safe_vcode_c = cfg.safe.safe_vcode[RAIL_COMPUTE];
  assign s1_next.uncore_target = uncore_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q <= s1_next;
    end
  end

  // ==========================================================================
  // Stage 2: clip, safe point and maxima
  // ==========================================================================
  cluster_fcode_t request;
  cluster_fcode_t request_free;
  cluster_fcode_t clipped;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      request[c]        = min_fcode(s1_q.unprotected[c], s1_q.protective[c]);
      request_free[c]   = min_fcode(s1_q.unprotected[c], s1_q.protective_free[c]);
      s2_next.urgent[c] = (s1_q.protective[c] < s1_q.unprotected[c]);

      // The SAFE.FCODE floor wins over a table top below it
      clipped[c]        = max_fcode(min_fcode(request[c], entries_q.top), s1_q.safe_fcode);
      s2_next.grant[c]  = s1_q.safe_active ? s1_q.safe_fcode : clipped[c];
    end
  end

  // The highest max(grant, held, want) is not formed, because the clip and
  // the 8-way maximum in series miss the cycle. The clip commutes with the
  // maximum, so stage 3 tests each entry against the unclipped request
  // maximum, the clip bounds and the sequencer maximum in parallel.
  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      s2_next.above_safe[j] = (entries_q.fcode[j] >= s1_q.safe_fcode);
      s2_next.above_top[j]  = (entries_q.fcode[j] >= entries_q.top);
    end
  end

  cluster_fcode_t sequencer_need;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      sequencer_need[c] = max_fcode(s1_q.held[c], s1_q.want[c]);
    end
  end

  assign s2_next.hop_ok        = s1_q.hop_ok;
  assign s2_next.request_max   = max_over_clusters(request);
  assign s2_next.free_max      = max_over_clusters(request_free);
  assign s2_next.top           = entries_q.top;
  assign s2_next.safe_fcode    = s1_q.safe_fcode;
  assign s2_next.need_max      = max_over_clusters(sequencer_need);
  assign s2_next.safe_active   = s1_q.safe_active;
  assign s2_next.safe_vcode_c  = s1_q.safe_vcode_c;
  assign s2_next.uncore_target = s1_q.uncore_target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_q <= '0;
    end else begin
      s2_q <= s2_next;
    end
  end

  // ==========================================================================
  // Stage 3: compute entry select and outputs
  // ==========================================================================
  logic   [VF_ENTRIES-1:0] covers_grant;
  logic   [VF_ENTRIES-1:0] covers;
  vcode_t                  entry_code;

  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      covers_grant[j] = s2_q.above_safe[j] &&
                        (s2_q.safe_active || s2_q.above_top[j] ||
                         (entries_q.fcode[j] >= s2_q.request_max));
      covers[j] = entries_q.usable[j] && covers_grant[j] && (entries_q.fcode[j] >= s2_q.need_max);
    end
  end

  // The SAFE.VCODE_C floor is applied to every entry ahead of the select,
  // where it runs beside the cover compares instead of after them.
  vcode_t [VF_ENTRIES-1:0] floored;
  vcode_t                  floored_fallback;
  logic                    floor_fallback;

  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      floored[j] = (s2_q.safe_active && (s2_q.safe_vcode_c > entries_q.guarded[j])) ?
                   s2_q.safe_vcode_c : entries_q.guarded[j];
    end
  end

  assign floor_fallback   = s2_q.safe_active && (s2_q.safe_vcode_c > entries_q.fallback);
  assign floored_fallback = floor_fallback ? s2_q.safe_vcode_c : entries_q.fallback;

  // Lowest covering entry, else the highest usable one
  logic [VF_ENTRIES-1:0] entry_select;

  always_comb begin
    entry_code = (covers == '0) ? floored_fallback : '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      entry_select[j] = covers[j] && ((covers << (VF_ENTRIES - j)) == '0);
      entry_code      = entry_code | (entry_select[j] ? floored[j] : '0);
    end
  end

  // --------------------------------------------------------------------------
  // Highest grant without the limiter ceiling
  // --------------------------------------------------------------------------
  // The limiter starts and releases its ceiling against this value, so it
  // must not include the ceiling itself. The clip commutes with the maximum.
  fcode_t free_grant_max;

  assign free_grant_max = s2_q.safe_active ? s2_q.safe_fcode : max_fcode(
      min_fcode(s2_q.free_max, s2_q.top), s2_q.safe_fcode
  );

  // --------------------------------------------------------------------------
  // Output registers
  // --------------------------------------------------------------------------
  cluster_fcode_t                                 grant_q;
  cut_t           [NUM_CLUSTERS-1:0]              cut_q;
  fcode_t                                         grant_max_q;
  logic           [   NUM_RAILS-1:0][VCODE_W-1:0] rail_target_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grant_q       <= '0;
      cut_q         <= '0;
      grant_max_q   <= '0;
      rail_target_q <= '0;
    end else begin
      grant_q                     <= s2_q.grant;
      grant_max_q                 <= free_grant_max;
      rail_target_q[RAIL_COMPUTE] <= entry_code;
      rail_target_q[RAIL_UNCORE]  <= s2_q.uncore_target;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        cut_q[c].urgent <= s2_q.urgent[c];
        cut_q[c].hop_ok <= s2_q.hop_ok;
      end
    end
  end

  assign grant.grant       = grant_q;
  assign grant.cut         = cut_q;
  assign grant.grant_max   = grant_max_q;
  assign grant.rail_target = rail_target_q;

endmodule
