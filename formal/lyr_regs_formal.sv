// ============================================================================
// lyr_regs_formal.sv : shadow commit proof harness
// ============================================================================

module lyr_regs_formal
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [           2:0] pprot,
    input logic                  epoch_tick
);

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
  // Unit under proof
  // ==========================================================================
  // Inputs from the other units are left undriven and made free by the
  // proof script.
  lyr_tick_if    tick_bus ();
  lyr_cfg_if     cfg_bus ();
  lyr_telem_if   telem_bus ();
  lyr_limit_if   limit_bus ();
  lyr_proxy_if   proxy_bus ();
  lyr_climb_if   climb_bus ();
  lyr_therm_if   therm_bus ();
  lyr_droop_if   droop_bus ();
  lyr_grant_if   grant_bus ();
  lyr_dvfs_if    dvfs_bus ();
  lyr_stat_if    stat_bus ();
  lyr_event_if   event_bus ();
  lyr_log_bus_if log_bus ();

  logic [APB_DATA_W-1:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic                  irq;

  assign tick_bus.epoch_tick = epoch_tick;

  lyr_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .paddr  (paddr),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr),
      .irq    (irq),
      .tick   (tick_bus.unit),
      .cfg    (cfg_bus.regs),
      .telem  (telem_bus.regs),
      .limit  (limit_bus.regs),
      .proxy  (proxy_bus.regs),
      .climb  (climb_bus.regs),
      .therm  (therm_bus.regs),
      .droop  (droop_bus.regs),
      .grant  (grant_bus.regs),
      .dvfs   (dvfs_bus.regs),
      .stat   (stat_bus.regs),
      .events (event_bus.regs),
      .log_bus(log_bus.regs)
  );

  // ==========================================================================
  // Commit history
  // ==========================================================================
  // The commit cycle is an epoch tick with COMMIT.PENDING set
  logic                                 commit_cycle;
  logic                                 commit_prev_q;
  logic                                 history_valid_q;
  logic [SH_WORDS-1:0][APB_DATA_W-1:0]  active_prev_q;
  logic [SH_WORDS-1:0][APB_DATA_W-1:0]  shadow_prev_q;

  assign commit_cycle = epoch_tick && u_regs.commit_pending_q;

  always_ff @(posedge clk) begin
    history_valid_q <= rst_n;
    commit_prev_q   <= commit_cycle;
    active_prev_q   <= u_regs.sh_active;
    shadow_prev_q   <= u_regs.sh_shadow;
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef CHECK_COMMIT_ONLY
  for (genvar w = 0; w < SH_WORDS; w++) begin : g_word
    p_commit_only :
    assert property (@(posedge clk)
        !rst_n || !history_valid_q || commit_prev_q ||
        (u_regs.sh_active[w] == active_prev_q[w]));
  end
`endif

`ifdef TABLE_RULES
  // ==========================================================================
  // Compute table while enabled
  // ==========================================================================
  vf_table_t compute;
  vf_table_t compute_q;
  cfg_safe_t safe_q;
  logic      enable_q;
  logic      ordered;
  logic      safe_ok;
  logic      table_access;

  assign compute = cfg_bus.vf[RAIL_COMPUTE];

  always_ff @(posedge clk) begin
    compute_q <= compute;
    safe_q    <= cfg_bus.safe;
    enable_q  <= cfg_bus.enable;
  end

  // Non-decreasing codes, and SAFE.FCODE not 0 and at most entry 0
  always_comb begin
    ordered = 1'b1;
    for (int i = 0; i + 1 < VF_ENTRIES; i++) begin
      if ((compute[i+1].fcode < compute[i].fcode) || (compute[i+1].vcode < compute[i].vcode)) begin
        ordered = 1'b0;
      end
    end
    safe_ok = (cfg_bus.safe.safe_fcode != '0) && (cfg_bus.safe.safe_fcode <= compute[0].fcode);
  end

  // A table write accepted at its setup cycle
  assign table_access = u_regs.access_q && u_regs.write_q && !u_regs.err_q &&
                        (u_regs.word_q[9:6] > REGION_ACTIVE);

  h_enabled :
  assert property (@(posedge clk) !rst_n || !u_regs.ctrl_en_q || (ordered && safe_ok));

  h_pending :
  assert property (@(posedge clk)
      !rst_n || !u_regs.check_pending_q ||
      (!u_regs.access_q && (u_regs.check_fail_q[TERR_COMPUTE] == !ordered) &&
       (u_regs.check_fail_q[TERR_SAFE_FCODE] == !safe_ok)));

  h_table_access :
  assert property (@(posedge clk)
      !rst_n || !table_access || (!u_regs.ctrl_en_q && !u_regs.check_pending_q));
`endif

`ifdef CHECK_TABLE_LEGAL
  p_table_legal :
  assert property (@(posedge clk)
      !rst_n || !cfg_bus.enable || (ordered && (compute[0].fcode != '0)));
`endif

`ifdef CHECK_TABLE_HELD
  p_table_held :
  assert property (@(posedge clk)
      !rst_n || !history_valid_q || ((compute == compute_q) && (cfg_bus.safe == safe_q)) ||
      !enable_q);
`endif

`ifdef CHECK_COMMIT_TOGETHER
  p_commit_together :
  assert property (@(posedge clk)
      !rst_n || !history_valid_q || !commit_prev_q || (u_regs.sh_active == shadow_prev_q));

  p_commit_pulse :
  assert property (@(posedge clk)
      !rst_n || !history_valid_q || (cfg_bus.commit == commit_prev_q));
`endif

endmodule
