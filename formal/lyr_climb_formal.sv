// ============================================================================
// lyr_climb_formal.sv : climber pair inputs and request proof harness
// ============================================================================

module lyr_climb_formal
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic                      enable,
    input logic                      commit,
    input cfg_climb_t                climb_cfg,
    input cfg_arb_t                  arb_cfg,
    input cfg_limit_t                limit_cfg,
    input cfg_telem_t                telem_cfg,
    input cfg_proxy_t                proxy_cfg,
    input vf_table_t [NUM_RAILS-1:0] vf,

    // Ticks
    input logic       us_tick,
    input logic       epoch_tick,
    input logic       pair_phase,
    input timestamp_t timestamp,

    // Other units
    input logic      [NUM_CLUSTERS-1:0][WORK_W-1:0] work_count,
    input fcode_t                                   limit_ceiling,
    input logic                                     ceil_active,
    input headroom_t                                headroom,
    input lambda_t                                  lambda,
    input logic                                     lambda_valid,
    input pwr_t                                     total_pwr,
    input pwr_t      [ NUM_WINDOWS-1:0]             limit_window,
    input sample_t   [   NUM_RAILS-1:0]             v_med,
    input sample_t   [   NUM_RAILS-1:0]             i_med,
    input logic      [   NUM_RAILS-1:0]             stale,
    input logic                                     oc_active,
    input fcode_t                                   oc_ceiling,
    input fcode_t    [NUM_CLUSTERS-1:0]             therm_ceiling,
    input fcode_t    [NUM_CLUSTERS-1:0]             grant,
    input fcode_t    [NUM_CLUSTERS-1:0]             fcode_ack,
    input fcode_t    [NUM_CLUSTERS-1:0]             fcode_held,
    input logic      [NUM_CLUSTERS-1:0]             clk_busy,
    input logic      [NUM_CLUSTERS-1:0]             clk_fault,
    input logic      [NUM_CLUSTERS-1:0]             trans_done,
    input vcode_t    [   NUM_RAILS-1:0]             vcode_ack,
    input logic                                     running,
    input logic                                     safe_active,
    input logic                                     rail_est_valid,
    input pwr_t                                     rail_est,
    input logic      [NUM_CLUSTERS-1:0]             cluster_valid,
    input pwr_t      [NUM_CLUSTERS-1:0]             cluster_pwr,
    input logic                                     est_valid,
    input pwr_t      [             1:0]             est_rail,

    // Outputs of the abstract pair stage
    input fcode_t [NUM_CLUSTERS-1:0] pair_base,
    input fcode_t [NUM_CLUSTERS-1:0] pair_up,
    input fcode_t [NUM_CLUSTERS-1:0] pair_down,
    input logic   [    VF_IDX_W-1:0] pair_entry,
    input logic   [NUM_CLUSTERS-1:0] pair_parked,
    input logic   [NUM_CLUSTERS-1:0] pair_limited,
    input logic                      pair_cut,
    input logic                      pair_half
);

  // verilog_format: off
  localparam int unsigned      SLOT_W    = 8;
  localparam logic [SLOT_W-1:0] SLOT_BASE = SLOT_W'(201);
  localparam logic [SLOT_W-1:0] SLOT_LAST = SLOT_W'(208);
  localparam logic [8:0]        SEQ_LAST  = 9'd386;
  // verilog_format: on

  typedef logic [FCODE_W:0] wide_t;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Compute table
  // ==========================================================================
  vf_table_t compute;
  vf_table_t compute_q;
  logic      enable_q;

  assign compute = vf[RAIL_COMPUTE];

  always_ff @(posedge clk) begin
    compute_q <= compute;
    enable_q  <= enable;
  end

  // Non-decreasing codes and an entry 0 at or above SAFE.FCODE, which is
  // never 0
  function automatic logic legal(input vf_table_t table_in);
    logic ok;
    ok = (table_in[0].fcode != '0);
    for (int i = 0; i + 1 < VF_ENTRIES; i++) begin
      if ((table_in[i+1].fcode < table_in[i].fcode) ||
          (table_in[i+1].vcode < table_in[i].vcode)) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // The enable check admits only a legal table, and a table is written only
  // while the controller is disabled
  always_comb begin
    if (enable) begin
      assume (legal(compute));
    end
    if (started_q && (compute != compute_q)) begin
      assume (!enable_q);
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  // Every input is free in every cycle unless an assumption above limits
  // it. The pair stage is its abstract model.
  lyr_cfg_if   cfg_bus ();
  lyr_tick_if  tick_bus ();
  lyr_limit_if limit_bus ();
  lyr_telem_if telem_bus ();
  lyr_therm_if therm_bus ();
  lyr_grant_if grant_bus ();
  lyr_dvfs_if  dvfs_bus ();
  lyr_proxy_if proxy_bus ();
  lyr_climb_if climb_bus ();
  lyr_stat_if  stat_bus ();
  lyr_event_if event_bus ();

  // An undriven interface variable is elaborated as a constant, not as a
  // free input, so every input the climber reads is driven here.
  assign cfg_bus.enable           = enable;
  assign cfg_bus.commit           = commit;
  assign cfg_bus.climb_cfg        = climb_cfg;
  assign cfg_bus.arb_cfg          = arb_cfg;
  assign cfg_bus.limit_cfg        = limit_cfg;
  assign cfg_bus.telem_cfg        = telem_cfg;
  assign cfg_bus.proxy_cfg        = proxy_cfg;
  assign cfg_bus.vf               = vf;
  assign tick_bus.us_tick         = us_tick;
  assign tick_bus.epoch_tick      = epoch_tick;
  assign tick_bus.pair_phase      = pair_phase;
  assign tick_bus.timestamp       = timestamp;
  assign limit_bus.ceiling        = limit_ceiling;
  assign limit_bus.ceil_active    = ceil_active;
  assign limit_bus.headroom       = headroom;
  assign limit_bus.lambda         = lambda;
  assign limit_bus.lambda_valid   = lambda_valid;
  assign limit_bus.total_pwr      = total_pwr;
  assign limit_bus.window         = limit_window;
  assign telem_bus.v_med          = v_med;
  assign telem_bus.i_med          = i_med;
  assign telem_bus.stale          = stale;
  assign telem_bus.oc_active      = oc_active;
  assign telem_bus.oc_ceiling     = oc_ceiling;
  assign therm_bus.ceiling        = therm_ceiling;
  assign grant_bus.grant          = grant;
  assign dvfs_bus.fcode_ack       = fcode_ack;
  assign dvfs_bus.fcode_held      = fcode_held;
  assign dvfs_bus.clk_busy        = clk_busy;
  assign dvfs_bus.clk_fault       = clk_fault;
  assign dvfs_bus.trans_done      = trans_done;
  assign dvfs_bus.vcode_ack       = vcode_ack;
  assign dvfs_bus.running         = running;
  assign dvfs_bus.safe_active     = safe_active;
  assign proxy_bus.rail_est_valid = rail_est_valid;
  assign proxy_bus.rail_est       = rail_est;
  assign proxy_bus.cluster_valid  = cluster_valid;
  assign proxy_bus.cluster_pwr    = cluster_pwr;
  assign proxy_bus.est_valid      = est_valid;
  assign proxy_bus.est_rail       = est_rail;

  lyr_climb u_climb (
      .clk       (clk),
      .rst_n     (rst_n),
      .work_count(work_count),
      .cfg       (cfg_bus),
      .tick      (tick_bus),
      .limit     (limit_bus),
      .telem     (telem_bus),
      .therm     (therm_bus),
      .grant     (grant_bus),
      .dvfs      (dvfs_bus),
      .proxy     (proxy_bus),
      .climb     (climb_bus),
      .stat      (stat_bus),
      .events    (event_bus)
  );

  // ==========================================================================
  // Schedule
  // ==========================================================================
  logic              seq_busy;
  logic [       8:0] seq_count;
  logic              seq_first;
  logic              prep;
  logic              waiting;
  logic              post;
  logic [SLOT_W-1:0] slot;
  logic              budget_busy;
  logic              busy;
  logic              last;
  logic              check_q;
  logic              window;
  logic              hold;

  assign seq_busy    = u_climb.u_seq.busy_q;
  assign seq_count   = u_climb.u_seq.count_q;
  assign seq_first   = u_climb.u_seq.first;
  assign prep        = u_climb.u_budget.prep_q;
  assign waiting     = u_climb.u_budget.wait_q;
  assign post        = u_climb.u_budget.post_q;
  assign slot        = u_climb.u_budget.post_count_q;
  assign budget_busy = prep || waiting || post;
  assign busy        = seq_busy || budget_busy;
  assign last        = u_climb.last;

  // The cycle after a pair start, and the cycles that read the pair inputs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= last && !u_climb.start && !u_climb.stop;
    end
  end

  assign window = post || check_q;
  assign hold   = check_q || (post && (slot > SLOT_BASE) && (slot <= SLOT_LAST));

  // ==========================================================================
  // Table sampled at the pair tick
  // ==========================================================================
  vf_table_t sample_q;
  logic      sampled_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sampled_q <= 1'b0;
    end else if (seq_first) begin
      sampled_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (seq_first) begin
      sample_q <= compute;
    end
  end

  // ==========================================================================
  // Pair inputs
  // ==========================================================================
  fcode_t                    f_lo;
  fcode_t [NUM_CLUSTERS-1:0] top;
  logic   [  VF_ENTRIES-1:0] usable;
  logic   [    VF_IDX_W-1:0] top_entry;
  fcode_t                    held_top;

  assign f_lo      = u_climb.f_lo;
  assign top       = u_climb.top;
  assign usable    = u_climb.usable;
  assign top_entry = u_climb.top_entry;
  assign held_top  = u_climb.held_top;

  // Entries 0 to the top entry, or none with the top entry at 0
  function automatic logic usable_run(input logic [VF_ENTRIES-1:0] mask,
                                      input logic [VF_IDX_W-1:0] top_index);
    logic [VF_ENTRIES-1:0] run;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      run[i] = (i <= int'(top_index));
    end
    return (mask == run) || ((mask == '0) && (top_index == '0));
  endfunction

  function automatic logic tops_under(input fcode_t [NUM_CLUSTERS-1:0] codes,
                                      input fcode_t limit_code);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (codes[c] > limit_code) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic each_under(input fcode_t [NUM_CLUSTERS-1:0] codes,
                                      input fcode_t [NUM_CLUSTERS-1:0] limit_codes);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (codes[c] > limit_codes[c]) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // Values of the cycle before, for the hold fact
  fcode_t                  f_lo_q;
  logic   [VF_ENTRIES-1:0] usable_q;
  logic   [  VF_IDX_W-1:0] top_entry_q;
  fcode_t                  held_top_q;

  always_ff @(posedge clk) begin
    f_lo_q      <= f_lo;
    usable_q    <= usable;
    top_entry_q <= top_entry;
    held_top_q  <= held_top;
  end

  // ==========================================================================
  // Requests
  // ==========================================================================
  fcode_t [NUM_CLUSTERS-1:0] request;
  fcode_t [NUM_CLUSTERS-1:0] base;
  fcode_t [NUM_CLUSTERS-1:0] code_up;
  fcode_t [NUM_CLUSTERS-1:0] code_down;
  logic   [    VF_IDX_W-1:0] entry;
  logic                      pair_active;

  assign request     = climb_bus.request;
  assign base        = climb_bus.base;
  assign entry       = climb_bus.entry;
  assign pair_active = climb_bus.pair_active;
  assign code_up     = u_climb.code_up_q;
  assign code_down   = u_climb.code_down_q;

  // Every code at or below the entry top, and at or above the entry's lowest
  // code for a cluster whose base reaches it, with the edges of the checker
  function automatic logic in_entry(input fcode_t [NUM_CLUSTERS-1:0] codes,
                                    input fcode_t [NUM_CLUSTERS-1:0] bases,
                                    input logic [VF_IDX_W-1:0] index, input vf_table_t table_in);
    wide_t top_code;
    wide_t low_code;
    logic  ok;
    top_code = wide_t'(table_in[index].fcode);
    if (index != '0) begin
      low_code = wide_t'(table_in[index-VF_IDX_W'(1)].fcode) + wide_t'(1);
    end else if (table_in[0].fcode == '0) begin
      low_code = wide_t'(1);
    end else begin
      low_code = wide_t'(table_in[0].fcode);
    end
    ok = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if ((wide_t'(codes[c]) > top_code) ||
          ((wide_t'(bases[c]) >= low_code) && (wide_t'(codes[c]) < low_code))) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  function automatic logic one_of(input fcode_t [NUM_CLUSTERS-1:0] codes,
                                  input fcode_t [NUM_CLUSTERS-1:0] first_codes,
                                  input fcode_t [NUM_CLUSTERS-1:0] second_codes);
    logic ok;
    ok = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if ((codes[c] != first_codes[c]) && (codes[c] != second_codes[c])) begin
        ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // ==========================================================================
  // Schedule and sample helpers
  // ==========================================================================
  h_seq_count :
  assert property (@(posedge clk) !rst_n || !seq_busy || (seq_count <= SEQ_LAST));

  h_prep_count :
  assert property (@(posedge clk) !rst_n || !prep || (u_climb.u_budget.prep_count_q <= 3'd4));

  h_slot_range :
  assert property (@(posedge clk)
      !rst_n || !post || ((slot != '0) && (slot <= SLOT_LAST)));

  h_one_phase :
  assert property (@(posedge clk)
      !rst_n || ((3'(seq_busy) + 3'(prep) + 3'(waiting) + 3'(post)) <= 3'd1));

  // While the climber computes, the controller was enabled a cycle earlier
  h_busy_running :
  assert property (@(posedge clk)
      !rst_n || !busy || (u_climb.run_q && enable_q && legal(compute)));

  h_check :
  assert property (@(posedge clk)
      !rst_n || !check_q || (u_climb.run_q && enable_q && legal(compute) && !busy));

  // The cycle after the sample never falls in the budget unit's run
  h_sample_first :
  assert property (@(posedge clk)
      !rst_n || !(u_climb.u_grad.cap_next_q || u_climb.u_budget.u_tick.first_q) ||
      !(budget_busy || check_q));

  h_sample_table :
  assert property (@(posedge clk)
      !rst_n || !(busy || check_q) || (seq_busy && (seq_count == '0)) ||
      (sampled_q && (sample_q == compute)));

  h_sample_legal :
  assert property (@(posedge clk) !rst_n || !sampled_q || legal(sample_q));

  // The cluster limits are formed in the cycle after the sample, from the
  // entry top taken with it
  h_sample_limits :
  assert property (@(posedge clk)
      !rst_n || !sampled_q ||
      ((u_climb.u_grad.f_lo_q == sample_q[0].fcode) &&
       (u_climb.u_grad.entry_top_q <= sample_q[top_entry].fcode) &&
       (u_climb.u_grad.cap_next_q ||
        tops_under(u_climb.u_grad.f_hi_q, sample_q[top_entry].fcode))));

  h_tops_capped :
  assert property (@(posedge clk)
      !rst_n || u_climb.u_grad.cap_next_q || each_under(top, u_climb.u_grad.f_hi_q));

  // ==========================================================================
  // Facts the pair proofs assume
  // ==========================================================================
`ifdef CHECK_PAIR_SCHEDULE
  p_pair_schedule :
  assert property (@(posedge clk) !rst_n || !(u_climb.u_budget.taken && post));
`endif

`ifdef CHECK_PAIR_TABLE
  p_pair_table :
  assert property (@(posedge clk)
      !rst_n || !window || (legal(compute) && (f_lo == compute[0].fcode)));
`endif

`ifdef CHECK_PAIR_USABLE
  p_pair_usable :
  assert property (@(posedge clk) !rst_n || usable_run(usable, top_entry));
`endif

`ifdef CHECK_PAIR_TOPS
  p_pair_tops :
  assert property (@(posedge clk)
      !rst_n || !window || tops_under(top, compute[top_entry].fcode));
`endif

`ifdef CHECK_PAIR_HELD
  p_pair_held :
  assert property (@(posedge clk)
      !rst_n || !hold ||
      ((compute == compute_q) && (f_lo == f_lo_q) && (usable == usable_q) &&
       (top_entry == top_entry_q) && (held_top == held_top_q)));
`endif

  // ==========================================================================
  // Request selection
  // ==========================================================================
`ifdef CHECK_REQUEST_IN_ENTRY
  // A pair is active only while the controller runs, so the table holds
  h_active_running :
  assert property (@(posedge clk)
      !rst_n || !pair_active ||
      (u_climb.run_q && enable_q && legal(compute) && !u_climb.start));

  h_check_active :
  assert property (@(posedge clk) !rst_n || !check_q || pair_active);

  // The held pair codes are the codes of the pair start
  h_check_codes :
  assert property (@(posedge clk)
      !rst_n || !check_q || ((code_up == u_climb.up_next) && (code_down == u_climb.down_next)));

  // Every request is one of the two held codes, and both lie in the entry
  h_active_codes :
  assert property (@(posedge clk)
      !rst_n || !pair_active ||
      (one_of(request, code_up, code_down) && in_entry(code_up, base, entry, compute) &&
       in_entry(code_down, base, entry, compute)));

  p_request_in_entry :
  assert property (@(posedge clk)
      !rst_n || !pair_active || in_entry(request, base, entry, compute));
`endif

endmodule
