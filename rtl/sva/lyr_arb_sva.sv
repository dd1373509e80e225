// ============================================================================
// lyr_arb_sva.sv : arbiter grant and rail target checks
// ============================================================================

module lyr_arb_sva
  import lyr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input cfg_arb_t                     arb_cfg,
    input vf_table_t [   NUM_RAILS-1:0] vf,
    input cfg_safe_t                    safe,
    input fcode_t    [NUM_CLUSTERS-1:0] climb_request,
    input fcode_t                       limit_ceiling,
    input logic                         limit_active,
    input fcode_t    [NUM_CLUSTERS-1:0] therm_ceiling,
    input logic                         trip,
    input logic                         oc_active,
    input fcode_t                       oc_ceiling,
    input fcode_t    [NUM_CLUSTERS-1:0] held,
    input fcode_t    [NUM_CLUSTERS-1:0] want,
    input logic                         safe_active,
    input fcode_t    [NUM_CLUSTERS-1:0] grant,
    input cut_t      [NUM_CLUSTERS-1:0] cut,
    input fcode_t                       grant_max,
    input vcode_t    [   NUM_RAILS-1:0] rail_target
);

  localparam int unsigned LATENCY = 3;

  default clocking cb @(posedge clk);
  endclocking

  function automatic fcode_t highest(input fcode_t [NUM_CLUSTERS-1:0] value);
    fcode_t result = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (value[c] > result) result = value[c];
    end
    return result;
  endfunction

  typedef struct packed {
    fcode_t [NUM_CLUSTERS-1:0] grant;
    fcode_t [NUM_CLUSTERS-1:0] bound;
    fcode_t [NUM_CLUSTERS-1:0] fmax;
    logic [NUM_CLUSTERS-1:0]   urgent;
    logic                      hop_ok;
    logic                      safe_active;
    fcode_t                    safe_fcode;
    vcode_t                    safe_vcode_c;
    fcode_t                    top;
    logic                      any_usable;
    fcode_t                    need;
    fcode_t                    need_held;
    fcode_t                    free_max;
    vcode_t                    compute;
    vcode_t                    uncore;
  } model_t;

  model_t                    model;
  model_t                    model_past;

  fcode_t [NUM_CLUSTERS-1:0] expect_grant;
  fcode_t                    expect_free_max;
  fcode_t [NUM_CLUSTERS-1:0] expect_bound;
  logic   [NUM_CLUSTERS-1:0] expect_urgent;
  logic                      any_usable;
  int                        table_top;
  fcode_t                    need_max;
  fcode_t                    need_held_max;
  vcode_t                    expect_compute;
  vcode_t                    expect_uncore;

  // --------------------------------------------------------------------------
  // Table top
  // --------------------------------------------------------------------------
  always_comb begin
    table_top  = 0;
    any_usable = 1'b0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      if (int'(vf[RAIL_COMPUTE][j].vcode) + int'(arb_cfg.ll_guard[RAIL_COMPUTE]) <= 255) begin
        table_top  = int'(vf[RAIL_COMPUTE][j].fcode);
        any_usable = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Expected grants
  // --------------------------------------------------------------------------
  always_comb begin
    expect_free_max = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      int request;
      int ceiling;
      int code;
      case (arb_cfg.mode)
        MODE_FIXED:   request = int'(arb_cfg.fixed[c]);
        MODE_THERMAL: request = int'(arb_cfg.fmax[c]);
        default:      request = int'(climb_request[c]);
      endcase
      if (int'(arb_cfg.fmax[c]) < request) begin
        request = int'(arb_cfg.fmax[c]);
      end

      ceiling = int'(therm_ceiling[c]);
      if (oc_active && (int'(oc_ceiling) < ceiling)) begin
        ceiling = int'(oc_ceiling);
      end
      if (limit_active && (arb_cfg.mode != MODE_THERMAL) && (int'(limit_ceiling) < ceiling)) begin
        ceiling = int'(limit_ceiling);
      end

      // Highest grant without the limiter ceiling
      begin
        int free_code;
        free_code = int'(therm_ceiling[c]);
        if (oc_active && (int'(oc_ceiling) < free_code)) begin
          free_code = int'(oc_ceiling);
        end
        if (request < free_code) begin
          free_code = request;
        end
        if (free_code > table_top) begin
          free_code = table_top;
        end
        if (free_code < int'(safe.safe_fcode)) begin
          free_code = int'(safe.safe_fcode);
        end
        if (safe_active) begin
          free_code = int'(safe.safe_fcode);
        end
        if (fcode_t'(free_code) > expect_free_max) begin
          expect_free_max = fcode_t'(free_code);
        end
      end

      expect_urgent[c] = (ceiling < request);
      code             = (ceiling < request) ? ceiling : request;
      expect_bound[c]  = fcode_t'(code);
      if (code > table_top) begin
        code = table_top;
      end
      if (code < int'(safe.safe_fcode)) begin
        code = int'(safe.safe_fcode);
      end
      if (safe_active) begin
        code = int'(safe.safe_fcode);
      end
      expect_grant[c] = fcode_t'(code);
    end
  end

  // --------------------------------------------------------------------------
  // Expected rail targets
  // --------------------------------------------------------------------------
  always_comb begin
    int need;
    int found;
    int last_usable;
    int sum;

    need = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (int'(expect_grant[c]) > need) need = int'(expect_grant[c]);
      if (int'(held[c]) > need) need = int'(held[c]);
    end
    need_held_max = fcode_t'(need);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (int'(want[c]) > need) need = int'(want[c]);
    end
    need_max    = fcode_t'(need);

    found       = -1;
    last_usable = -1;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      sum = int'(vf[RAIL_COMPUTE][j].vcode) + int'(arb_cfg.ll_guard[RAIL_COMPUTE]);
      if (sum <= 255) begin
        last_usable = j;
        if ((found < 0) && (int'(vf[RAIL_COMPUTE][j].fcode) >= need)) begin
          found = j;
        end
      end
    end
    if (found < 0) begin
      found = last_usable;
    end

    if (found < 0) begin
      expect_compute = VCODE_MAX;
    end else begin
      expect_compute = vcode_t'(int'(vf[RAIL_COMPUTE][found].vcode) +
                               int'(arb_cfg.ll_guard[RAIL_COMPUTE]));
    end
    if (safe_active && (safe.safe_vcode[RAIL_COMPUTE] > expect_compute)) begin
      expect_compute = safe.safe_vcode[RAIL_COMPUTE];
    end

    sum = int'(vf[RAIL_UNCORE][arb_cfg.uncore_sel].vcode) + int'(arb_cfg.ll_guard[RAIL_UNCORE]);
    expect_uncore = (sum > 255) ? VCODE_MAX : vcode_t'(sum);
    if (safe_active) begin
      expect_uncore = safe.safe_vcode[RAIL_UNCORE];
    end
  end

  always_comb begin
    model.grant        = expect_grant;
    model.bound        = expect_bound;
    model.fmax         = arb_cfg.fmax;
    model.urgent       = expect_urgent;
    model.hop_ok       = oc_active || trip;
    model.safe_active  = safe_active;
    model.safe_fcode   = safe.safe_fcode;
    model.safe_vcode_c = safe.safe_vcode[RAIL_COMPUTE];
    model.top          = fcode_t'(table_top);
    model.any_usable   = any_usable;
    model.need         = need_max;
    model.need_held    = need_held_max;
    model.free_max     = expect_free_max;
    model.compute      = expect_compute;
    model.uncore       = expect_uncore;
  end

  // --------------------------------------------------------------------------
  // Model three cycles back
  // --------------------------------------------------------------------------
  logic [1:0] fill_count;
  logic       primed;
  logic       filled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_count <= '0;
    end else if (!primed) begin
      fill_count <= fill_count + 2'd1;
    end
  end

  assign model_past = $past(model, LATENCY);

  // --------------------------------------------------------------------------
  // Table settling
  // --------------------------------------------------------------------------
  // The arbiter reads the compute table and LL_GUARD_C through a copy, so for
  // a few cycles after either changes its outputs may mix old and new values.
  // Value checks pause for SETTLE cycles after such a change.
  localparam int unsigned SETTLE = 4;

  vf_table_t                        compute_table_q;
  vcode_t                           guard_q;
  logic                             table_changed;
  logic      [$clog2(SETTLE+1)-1:0] settle_count;

  always_ff @(posedge clk) begin
    compute_table_q <= vf[RAIL_COMPUTE];
    guard_q         <= arb_cfg.ll_guard[RAIL_COMPUTE];
  end

  assign table_changed = (vf[RAIL_COMPUTE] != compute_table_q) ||
                         (arb_cfg.ll_guard[RAIL_COMPUTE] != guard_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_count <= '0;
    end else if (table_changed) begin
      settle_count <= ($clog2(SETTLE + 1))'(SETTLE - 1);
    end else if (settle_count != '0) begin
      settle_count <= settle_count - 1'b1;
    end
  end

  assign primed = (fill_count == 2'(LATENCY));
  assign filled = primed && !table_changed && (settle_count == '0);

  // --------------------------------------------------------------------------
  // Grants
  // --------------------------------------------------------------------------
  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    a_grant_value :
    assert property (disable iff (!rst_n) filled |-> (grant[c] == model_past.grant[c]))
    else $error("cluster %0d grant %0d, expected %0d", c, $sampled(grant[c]), model_past.grant[c]);

    // Ceilings below SAFE.FCODE lose to the floor, so they are not checked
    a_grant_ceiling :
    assert property (disable iff (!rst_n)
      (filled && !model_past.safe_active && (model_past.bound[c] >= model_past.safe_fcode))
        |-> (grant[c] <= model_past.bound[c]))
    else $error("cluster %0d grant %0d above its ceiling", c, $sampled(grant[c]));

    a_grant_fmax :
    assert property (disable iff (!rst_n)
      (filled && !model_past.safe_active && (model_past.fmax[c] >= model_past.safe_fcode))
        |-> (grant[c] <= model_past.fmax[c]))
    else $error("cluster %0d grant %0d above FMAX", c, $sampled(grant[c]));

    a_grant_floor :
    assert property (disable iff (!rst_n) filled |-> (grant[c] >= model_past.safe_fcode))
    else $error("cluster %0d grant %0d below SAFE.FCODE", c, $sampled(grant[c]));

    a_safe_grant :
    assert property (disable iff (!rst_n)
      (filled && model_past.safe_active) |-> (grant[c] == model_past.safe_fcode))
    else $error("cluster %0d grant %0d in the safe point", c, $sampled(grant[c]));

    a_urgent :
    assert property (disable iff (!rst_n) filled |-> (cut[c].urgent == model_past.urgent[c]))
    else $error("cluster %0d urgent flag %0b", c, $sampled(cut[c].urgent));

    a_hop_ok :
    assert property (disable iff (!rst_n) filled |-> (cut[c].hop_ok == model_past.hop_ok))
    else $error("cluster %0d hop flag %0b", c, $sampled(cut[c].hop_ok));

    c_urgent :
    cover property (disable iff (!rst_n) filled && cut[c].urgent);

    c_clip_top :
    cover property (disable iff (!rst_n)
      filled && !model_past.safe_active && (model_past.bound[c] > model_past.top) &&
      (grant[c] > model_past.safe_fcode));

    c_clip_safe :
    cover property (disable iff (!rst_n)
      filled && !model_past.safe_active && (model_past.bound[c] < model_past.safe_fcode));
  end

  a_grant_max :
  assert property (disable iff (!rst_n) filled |-> (grant_max == model_past.free_max))
  else $error("grant_max %0d, expected %0d", $sampled(grant_max), model_past.free_max);

  a_grant_max_covers :
  assert property (disable iff (!rst_n) filled |-> (grant_max >= highest(grant)))
  else $error("grant_max %0d below the highest grant", $sampled(grant_max));

  // --------------------------------------------------------------------------
  // Rail targets
  // --------------------------------------------------------------------------
  a_compute_target :
  assert property (disable iff (!rst_n)
    filled |-> (rail_target[RAIL_COMPUTE] == model_past.compute))
  else $error("compute %0d, expected %0d", $sampled(rail_target[RAIL_COMPUTE]), model_past.compute);

  a_uncore_target :
  assert property (disable iff (!rst_n) filled |-> (rail_target[RAIL_UNCORE] == model_past.uncore))
  else $error("uncore %0d, expected %0d", $sampled(rail_target[RAIL_UNCORE]), model_past.uncore);

  a_safe_compute :
  assert property (disable iff (!rst_n)
    (filled && model_past.safe_active) |-> (rail_target[RAIL_COMPUTE] >= model_past.safe_vcode_c))
  else $error("compute target %0d below SAFE.VCODE_C", $sampled(rail_target[RAIL_COMPUTE]));

  c_safe :
  cover property (disable iff (!rst_n) filled && model_past.safe_active);

  c_hop :
  cover property (disable iff (!rst_n) filled && cut[0].hop_ok);

  c_held_raises_target :
  cover property (disable iff (!rst_n) filled && (model_past.need > highest(model_past.grant)));

  c_want_raises_target :
  cover property (disable iff (!rst_n) filled && (model_past.need > model_past.need_held));

  c_table_settling :
  cover property (disable iff (!rst_n) primed && table_changed);

  c_no_covering_entry :
  cover property (disable iff (!rst_n)
    filled && model_past.any_usable && (model_past.need > model_past.top));

  c_no_usable_entry :
  cover property (disable iff (!rst_n) filled && !model_past.any_usable);

  c_uncore_saturated :
  cover property (disable iff (!rst_n)
    filled && !model_past.safe_active && (rail_target[RAIL_UNCORE] == VCODE_MAX));

endmodule

bind lyr_arb lyr_arb_sva u_arb_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .arb_cfg      (cfg.arb_cfg),
    .vf           (cfg.vf),
    .safe         (cfg.safe),
    .climb_request(climb.request),
    .limit_ceiling(limit.ceiling),
    .limit_active (limit.ceil_active),
    .therm_ceiling(therm.ceiling),
    .trip         (therm.trip),
    .oc_active    (telem.oc_active),
    .oc_ceiling   (telem.oc_ceiling),
    .held         (dvfs.fcode_held),
    .want         (dvfs.fcode_want),
    .safe_active  (dvfs.safe_active),
    .grant        (grant.grant),
    .cut          (grant.cut),
    .grant_max    (grant.grant_max),
    .rail_target  (grant.rail_target)
);
