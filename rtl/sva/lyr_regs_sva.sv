// ============================================================================
// lyr_regs_sva.sv : APB, commit and table lock checks
// ============================================================================

module lyr_regs_sva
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
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    input logic                  irq,

    input logic                                epoch_tick,
    input logic                                commit_pending_q,
    input logic                                commit_write,
    input logic                                cfg_commit,
    input logic [SH_WORDS-1:0][APB_DATA_W-1:0] sh_shadow,
    input logic [SH_WORDS-1:0][APB_DATA_W-1:0] sh_active,
    input logic [SH_WORDS-1:0]                 shadow_write,

    input logic                        ctrl_en_q,
    input logic                        check_pending_q,
    input logic        [   TERR_W-1:0] check_fail_q,
    input logic                        table_write,
    input vf_table_t   [NUM_RAILS-1:0] vf,
    input cfg_safe_t                   safe,
    input leak_table_t                 leak,
    input act_weight_t                 act_weight,
    input zone_map_t                   zone_map,

    input irq_vec_t irq_status_q,
    input irq_vec_t irq_enable_q,
    input irq_vec_t irq_set,
    input irq_vec_t irq_clear,
    input logic     log_q,

    input event_t ev,
    input logic   ev_ready,
    input logic   ctrl_request,
    input logic   ctrl_slot,
    input logic   commit_slot_q,
    input logic   table_slot_q,
    input logic   commit_unusable
);

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  localparam int unsigned LOG_WAIT_MAX = 8;

  logic                         started;
  logic                         setup;
  logic                         done;
  logic                         log_read_setup;
  logic                         ctrl_address;
  logic                         ev_waiting;
  logic                         commit_now;
  int unsigned                  access_cycles;
  logic        [APB_DATA_W-1:0] shadow_at_addr;
  logic        [APB_DATA_W-1:0] active_at_addr;

  assign setup          = psel && !penable;
  assign done           = psel && penable && pready;
  assign log_read_setup = setup && !pwrite && (paddr[APB_ADDR_W-1:11] == 5'b00001);
  assign ctrl_address   = (paddr[APB_ADDR_W-1:2] == (APB_ADDR_W - 2)'(DIR_CTRL));
  assign ev_waiting     = ctrl_slot || commit_slot_q || table_slot_q;
  assign commit_now     = epoch_tick && commit_pending_q;

  always_comb begin
    shadow_at_addr = '0;
    active_at_addr = '0;
    if (paddr[7:2] < 6'(SH_WORDS)) begin
      shadow_at_addr = sh_shadow[paddr[7:2]];
      active_at_addr = sh_active[paddr[7:2]];
    end
  end

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(started)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || setup || done) begin
      access_cycles <= 0;
    end else if (psel && penable) begin
      access_cycles <= access_cycles + 1;
    end
  end

  // --------------------------------------------------------------------------
  // Values of the previous cycle
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [APB_ADDR_W-1:0] paddr;
    logic                  pwrite;
    logic [APB_DATA_W-1:0] pwdata;
    logic [APB_STRB_W-1:0] pstrb;
  } request_t;

  typedef struct packed {
    vf_table_t [NUM_RAILS-1:0] vf;
    cfg_safe_t                 safe;
    leak_table_t               leak;
    act_weight_t               act_weight;
    zone_map_t                 zone_map;
  } tables_t;

  request_t                                  request;
  request_t                                  request_prev;
  tables_t                                   tables;
  tables_t                                   tables_prev;
  logic     [  SH_WORDS-1:0][APB_DATA_W-1:0] shadow_prev;
  logic     [  SH_WORDS-1:0][APB_DATA_W-1:0] active_prev;
  logic     [APB_DATA_W-1:0]                 shadow_at_addr_prev;
  logic     [APB_DATA_W-1:0]                 active_at_addr_prev;
  logic                                      commit_now_prev;
  logic                                      commit_pending_prev;
  logic                                      ctrl_en_prev;
  logic                                      check_ok_prev;
  irq_vec_t                                  irq_status_prev;
  irq_vec_t                                  irq_enable_prev;
  irq_vec_t                                  irq_set_prev;
  logic                                      irq_expect;

  assign request = '{paddr: paddr, pwrite: pwrite, pwdata: pwdata, pstrb: pstrb};
  assign tables  = '{vf: vf, safe: safe, leak: leak, act_weight: act_weight, zone_map: zone_map};

  always_ff @(posedge clk) begin
    request_prev        <= request;
    tables_prev         <= tables;
    shadow_prev         <= sh_shadow;
    active_prev         <= sh_active;
    shadow_at_addr_prev <= shadow_at_addr;
    active_at_addr_prev <= active_at_addr;
    commit_now_prev     <= commit_now;
    commit_pending_prev <= commit_pending_q;
    ctrl_en_prev        <= ctrl_en_q;
    check_ok_prev       <= check_pending_q && (check_fail_q == '0);
    irq_status_prev     <= irq_status_q;
    irq_enable_prev     <= irq_enable_q;
    irq_set_prev        <= irq_set;
    irq_expect          <= |(irq_status_q & irq_enable_q);
  end

  // --------------------------------------------------------------------------
  // APB master sequencing
  // --------------------------------------------------------------------------
  // A master may hold a transfer through reset, so the master checks start one
  // cycle after reset is released.
  a_apb_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
    rst_n && penable |-> psel)
  else $error("penable without psel");

  a_apb_setup_to_access :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
    rst_n && setup
      |=> psel && penable && (paddr == request_prev.paddr) && (pwrite == request_prev.pwrite))
  else $error("setup phase not followed by its access phase");

  a_apb_access_held :
  assert property (@(posedge clk) disable iff (!rst_n || !started)
    rst_n && psel && penable && !pready |=> psel && penable && (request == request_prev))
  else $error("transfer changed before pready");

  // --------------------------------------------------------------------------
  // APB slave response
  // --------------------------------------------------------------------------
  a_apb_reset_not_ready :
  assert property (@(posedge clk) !rst_n |-> !pready && !pslverr)
  else $error("pready or pslverr while in reset");

  a_apb_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else $error("pready outside an access phase");

  a_apb_error_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else $error("pslverr without pready");

  a_apb_no_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && setup && !log_read_setup && !(pwrite && ctrl_address) |=> pready)
  else $error("wait state on a flop register");

  // A CTRL write waits exactly while an event waits in a slot
  a_apb_ctrl_write_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (setup || (penable && !pready)) && psel && pwrite && ctrl_address
      |=> (pready == !ev_waiting))
  else $error("CTRL write wait state against the event slots");

  a_apb_log_wait_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(psel && pwrite && ctrl_address) |-> access_cycles <= LOG_WAIT_MAX)
  else $error("log window held more than %0d wait states", LOG_WAIT_MAX);

  a_apb_read_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && setup && !pwrite && (paddr[APB_ADDR_W-1:8] == 8'h01) && (paddr[7:2] < 6'(SH_WORDS))
      |=> (prdata == shadow_at_addr_prev) && !pslverr)
  else $error("shadow read does not return the setup-cycle value");

  a_apb_read_active :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && setup && !pwrite && (paddr[APB_ADDR_W-1:8] == 8'h02) && (paddr[7:2] < 6'(SH_WORDS))
      |=> (prdata == active_at_addr_prev) && !pslverr)
  else $error("active read does not return the setup-cycle value");

  a_apb_read_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && setup && !pwrite && (paddr[APB_ADDR_W-1:2] == 14'h0004)
      |=> prdata == {31'd0, commit_pending_prev})
  else $error("COMMIT read does not return the setup-cycle flag");

  // --------------------------------------------------------------------------
  // No state change on an error
  // --------------------------------------------------------------------------
  a_error_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && done && pwrite && pslverr
      |=> (sh_shadow == shadow_prev) && (tables == tables_prev) && (ctrl_en_q == ctrl_en_prev) &&
          (irq_enable_q == irq_enable_prev))
  else $error("write with pslverr changed state");

  a_error_no_commit_request :
  assert property (@(posedge clk) disable iff (!rst_n) (done && pslverr) |-> !commit_write)
  else $error("COMMIT request taken from a failed transfer");

  // --------------------------------------------------------------------------
  // Commit atomicity
  // --------------------------------------------------------------------------
  a_active_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && started && !commit_now |=> sh_active == active_prev)
  else $error("active copy changed outside a commit");

  a_active_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_now |=> sh_active == shadow_prev)
  else $error("active copies differ from the shadows of the commit cycle");

  a_commit_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> cfg_commit == commit_now_prev)
  else $error("cfg.commit not one cycle after the commit");

  a_commit_pending_clears :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_now && !commit_write |=> !commit_pending_q)
  else $error("COMMIT.PENDING still set after the commit");

  a_commit_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_write |=> commit_pending_q)
  else $error("COMMIT write lost");

  a_commit_done_irq :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && commit_now |=> irq_status_q[IRQ_COMMIT_DONE])
  else $error("IRQ_STATUS.COMMIT_DONE not set by the commit");

  // --------------------------------------------------------------------------
  // Tables and enable
  // --------------------------------------------------------------------------
  a_table_write_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    table_write |-> !ctrl_en_q && !check_pending_q)
  else $error("table written while enabled or during an enable check");

  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && started && !table_write |=> tables == tables_prev)
  else $error("table changed without a table write");

  a_enable_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && started && !ctrl_en_q |=> !ctrl_en_q || check_ok_prev)
  else $error("CTRL.EN set without a passed enable check");

  // Usable compute entry under the active guard
  logic first_usable;
  logic enabled_view;
  logic enabled_prev;

  assign first_usable = ({1'b0, vf[RAIL_COMPUTE][0].vcode} +
                         {1'b0, sh_active[SH_RAIL_CFG][VCODE_W-1:0]}) <= (VCODE_W + 1)'(VCODE_MAX);
  assign enabled_view = ctrl_en_q || (check_pending_q && (check_fail_q == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enabled_prev <= 1'b0;
    end else begin
      enabled_prev <= enabled_view;
    end
  end

  a_enable_usable :
  assert property (@(posedge clk) disable iff (!rst_n)
    (check_pending_q && (check_fail_q == '0)) |-> first_usable)
  else $error("enable accepted with compute entry 0 unusable under the active guard");

  a_commit_unusable_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cfg_commit && enabled_prev && !first_usable) |-> irq_status_q[IRQ_TABLE_ERR])
  else $error("commit left no usable compute entry while enabled and TABLE_ERR is not set");

  // --------------------------------------------------------------------------
  // Events to the log
  // --------------------------------------------------------------------------
  a_event_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ev.valid && !ev_ready |=> ev == $past(ev))
  else $error("event changed before the log took it");

  a_event_slots_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && ev.valid && !ev_ready |=> (ctrl_slot || !$past(ctrl_slot)) &&
      (commit_slot_q || !$past(commit_slot_q)) && (table_slot_q || !$past(table_slot_q)))
  else $error("event chosen while the presented one is held");

  a_event_ctrl_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_request |-> !ctrl_slot)
  else $error("control event raised with the control slot full");

  a_event_commit_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit_now |-> !commit_slot_q)
  else $error("commit with its event still waiting");

  a_event_table_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n) commit_unusable |-> !table_slot_q)
  else $error("commit table error raised with its slot full");

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  a_irq_registered :
  assert property (@(posedge clk) disable iff (!rst_n) started |-> irq == irq_expect)
  else $error("irq is not the registered OR of status and enable");

  a_irq_set_wins :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (irq_set != '0) |=> (irq_status_q & irq_set_prev) == irq_set_prev)
  else $error("interrupt set lost");

  a_irq_clear_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && started && (irq_clear == '0) |=> (irq_status_q & irq_status_prev) == irq_status_prev)
  else $error("interrupt status cleared without a write");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_shadow_write_at_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_now && (shadow_write != '0));

  c_commit_write_at_commit :
  cover property (@(posedge clk) disable iff (!rst_n) commit_now && commit_write);

  c_enable_refused :
  cover property (@(posedge clk) disable iff (!rst_n) check_pending_q && (check_fail_q != '0));

  c_commit_unusable :
  cover property (@(posedge clk) disable iff (!rst_n) cfg_commit && enabled_prev && !first_usable);

  c_enable_accepted :
  cover property (@(posedge clk) disable iff (!rst_n) check_pending_q && (check_fail_q == '0));

  c_table_write_refused :
  cover property (@(posedge clk) disable iff (!rst_n)
    done && pwrite && pslverr && ctrl_en_q && (paddr[11:8] >= 4'h3) && (paddr[11:8] < 4'h8));

  c_log_wait :
  cover property (@(posedge clk) disable iff (!rst_n) log_q && psel && penable && !pready);

  c_clear_meets_set :
  cover property (@(posedge clk) disable iff (!rst_n) (irq_set & irq_clear) != '0);

endmodule

bind lyr_regs lyr_regs_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .psel            (psel),
    .penable         (penable),
    .pwrite          (pwrite),
    .paddr           (paddr),
    .pwdata          (pwdata),
    .pstrb           (pstrb),
    .prdata          (prdata),
    .pready          (pready),
    .pslverr         (pslverr),
    .irq             (irq),
    .epoch_tick      (epoch_tick),
    .commit_pending_q(commit_pending_q),
    .commit_write    (commit_write),
    .cfg_commit      (cfg.commit),
    .sh_shadow       (sh_shadow),
    .sh_active       (sh_active),
    .shadow_write    (shadow_write),
    .ctrl_en_q       (ctrl_en_q),
    .check_pending_q (check_pending_q),
    .check_fail_q    (check_fail_q),
    .table_write     (table_write),
    .vf              (cfg.vf),
    .safe            (cfg.safe),
    .leak            (cfg.leak),
    .act_weight      (cfg.act_weight),
    .zone_map        (cfg.zone_map),
    .irq_status_q    (irq_status_q),
    .irq_enable_q    (irq_enable_q),
    .irq_set         (irq_set),
    .irq_clear       (irq_clear),
    .log_q           (log_q),
    .ev              (ev_q),
    .ev_ready        (events.ready_regs),
    .ctrl_request    (ctrl_request.valid),
    .ctrl_slot       (ctrl_slot_q.valid),
    .commit_slot_q   (commit_slot_q),
    .table_slot_q    (table_slot_q),
    .commit_unusable (commit_unusable)
);
