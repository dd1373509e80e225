// ============================================================================
// lyr_regs.sv : APB4 register file and commit control
// ============================================================================

module lyr_regs
  import lyr_pkg::*;
  import lyr_regs_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [APB_STRB_W-1:0] pstrb,
    input  logic [           2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pready,
    output logic                  pslverr,

    output logic irq,

    lyr_tick_if.unit    tick,
    lyr_cfg_if.regs     cfg,
    lyr_telem_if.regs   telem,
    lyr_limit_if.regs   limit,
    lyr_proxy_if.regs   proxy,
    lyr_climb_if.regs   climb,
    lyr_therm_if.regs   therm,
    lyr_droop_if.regs   droop,
    lyr_grant_if.regs   grant,
    lyr_dvfs_if.regs    dvfs,
    lyr_stat_if.regs    stat,
    lyr_event_if.regs   events,
    lyr_log_bus_if.regs log_bus
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------
  localparam int unsigned LOG_WAIT_MAX = 8;
  localparam int unsigned LOG_WAIT_W   = $clog2(LOG_WAIT_MAX + 1);

  localparam int unsigned CTRL_EN       = 0;
  localparam int unsigned CTRL_SAFE_REQ = 1;

  // ==========================================================================
  // APB setup phase: decode, read data and error
  // ==========================================================================
  logic                                    access_q;
  logic                                    capture;
  logic                                    complete;
  logic                                    ready_int;

  logic [      WORD_W-1:0]                 setup_word;
  logic [             3:0]                 setup_region;
  logic                                    setup_in_range;
  logic                                    setup_direct;
  logic                                    setup_shadow;
  logic                                    setup_active;
  logic                                    setup_table;
  logic                                    setup_log;
  logic                                    setup_unit;
  logic                                    setup_writable;
  logic                                    setup_err;

  logic [DIRECT_WORDS-1:0][APB_DATA_W-1:0] direct_word;
  logic [    SH_WORDS-1:0][APB_DATA_W-1:0] sh_shadow;
  logic [    SH_WORDS-1:0][APB_DATA_W-1:0] sh_active;
  logic [  UNIT_WORDS-1:0][APB_DATA_W-1:0] unit_word;
  logic                                    table_hit;
  logic [ TABLE_BANKS-1:0][APB_DATA_W-1:0] table_bank_data;
  logic                                    table_locked;

  // A transfer that is already in its access phase when reset is released has
  // had no setup cycle, so it is captured there and completes one cycle later.
  assign capture = rst_n && psel && (!penable || !access_q);

  assign setup_word = paddr[11:2];
  assign setup_region = setup_word[9:6];
  assign setup_in_range = (paddr[APB_ADDR_W-1:12] == '0);

  assign setup_direct = setup_in_range && (setup_region == REGION_DIRECT) &&
                        DIRECT_MAPPED[setup_word[5:0]];
  assign setup_shadow = setup_in_range && (setup_region == REGION_SHADOW) &&
                        (setup_word[5:0] < 6'(SH_WORDS));
  assign setup_active = setup_in_range && (setup_region == REGION_ACTIVE) &&
                        (setup_word[5:0] < 6'(SH_WORDS));
  assign setup_unit = setup_in_range && (setup_region == REGION_UNIT) &&
                      (setup_word[5:0] < 6'(UNIT_WORDS));
  assign setup_table = setup_in_range && table_hit;
  assign setup_log = setup_in_range && setup_word[9];

  always_comb begin
    setup_writable = 1'b0;
    if (setup_shadow) begin
      setup_writable = 1'b1;
    end else if (setup_table) begin
      setup_writable = !table_locked;
    end else if (setup_direct) begin
      case (int'(setup_word[5:0]))
        DIR_CTRL, DIR_COMMIT, DIR_FAULT_CLEAR, DIR_IRQ_STATUS, DIR_IRQ_ENABLE, DIR_LOG_CLEAR:
        setup_writable = 1'b1;
        default: setup_writable = 1'b0;
      endcase
    end
  end

  // Log window reads are answered by the log, writes are refused here
  always_comb begin
    if (setup_log) begin
      setup_err = pwrite;
    end else if (pwrite) begin
      setup_err = !setup_writable;
    end else begin
      setup_err = !(setup_direct || setup_shadow || setup_active || setup_table || setup_unit);
    end
  end

  // --------------------------------------------------------------------------
  // Bank read words
  // --------------------------------------------------------------------------
  // Each bank of at most 32 words registers its own word, or 0 when it is not
  // read, and the access cycle ORs the banks. The late address then passes
  // only a 32-word multiplexer in the setup cycle, and the choice of the bank
  // from the upper address bits runs beside it.
  localparam int unsigned BANK_DIRECT_LOW  = 0;
  localparam int unsigned BANK_DIRECT_HIGH = 1;
  localparam int unsigned BANK_SHADOW_LOW  = 2;
  localparam int unsigned BANK_SHADOW_HIGH = 3;
  localparam int unsigned BANK_ACTIVE_LOW  = 4;
  localparam int unsigned BANK_ACTIVE_HIGH = 5;
  localparam int unsigned BANK_UNIT        = 6;
  localparam int unsigned BANK_TABLE       = 7;
  localparam int unsigned NUM_BANKS        = BANK_TABLE + TABLE_BANKS;
  localparam int unsigned HALF_WORDS       = 32;

  logic [NUM_BANKS-1:0]                 bank_read;
  logic [NUM_BANKS-1:0][APB_DATA_W-1:0] bank_word;
  logic [NUM_BANKS-1:0][APB_DATA_W-1:0] bank_rdata_q;
  logic [APB_DATA_W-1:0]                rdata;
  logic                                 setup_high;
  logic [TABLE_BANKS-1:0]               table_bank_hit;

  assign setup_high = setup_word[5];

  assign bank_read[BANK_DIRECT_LOW]  = setup_direct && !setup_high;
  assign bank_read[BANK_DIRECT_HIGH] = setup_direct && setup_high;
  assign bank_read[BANK_SHADOW_LOW]  = setup_shadow && !setup_high;
  assign bank_read[BANK_SHADOW_HIGH] = setup_shadow && setup_high;
  assign bank_read[BANK_ACTIVE_LOW]  = setup_active && !setup_high;
  assign bank_read[BANK_ACTIVE_HIGH] = setup_active && setup_high;
  assign bank_read[BANK_UNIT]        = setup_unit;

  for (genvar t = 0; t < TABLE_BANKS; t++) begin : g_table_bank
    assign bank_read[BANK_TABLE+t] = setup_in_range && table_bank_hit[t];
  end

  always_comb begin
    bank_word = '0;
    bank_word[BANK_DIRECT_LOW]  = direct_word[{1'b0, setup_word[4:0]}];
    bank_word[BANK_DIRECT_HIGH] = direct_word[{1'b1, setup_word[4:0]}];
    for (int w = 0; w < SH_WORDS; w++) begin
      if (setup_word[4:0] == 5'(w % HALF_WORDS)) begin
        bank_word[BANK_SHADOW_LOW+(w/HALF_WORDS)] = sh_shadow[w];
        bank_word[BANK_ACTIVE_LOW+(w/HALF_WORDS)] = sh_active[w];
      end
    end
    bank_word[BANK_UNIT] = unit_word[setup_word[3:0]];
    for (int t = 0; t < TABLE_BANKS; t++) begin
      bank_word[BANK_TABLE+t] = table_bank_data[t];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_rdata_q <= '0;
    end else if (capture) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        bank_rdata_q[b] <= (bank_read[b] && !pwrite) ? bank_word[b] : '0;
      end
    end
  end

  always_comb begin
    rdata = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      rdata |= bank_rdata_q[b];
    end
  end

  // --------------------------------------------------------------------------
  // Setup registers
  // --------------------------------------------------------------------------
  logic [    WORD_W-1:0] word_q;
  logic                  write_q;
  logic                  err_q;
  logic                  log_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      access_q <= 1'b0;
    end else if (capture) begin
      access_q <= 1'b1;
    end else if (complete) begin
      access_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_q  <= '0;
      write_q <= 1'b0;
      err_q   <= 1'b0;
      log_q   <= 1'b0;
    end else if (capture) begin
      word_q  <= setup_word;
      write_q <= pwrite;
      err_q   <= setup_err;
      log_q   <= setup_log && !pwrite;
    end
  end

  // ==========================================================================
  // APB access phase
  // ==========================================================================
  logic [LOG_WAIT_W-1:0] log_wait_q;
  logic                  log_abort;
  logic                  log_req_q;
  logic                  ctrl_hold;

  // A log that never answers is cut off after the longest allowed wait
  assign log_abort = !log_bus.ready && (log_wait_q == LOG_WAIT_W'(LOG_WAIT_MAX));

  assign ready_int = access_q && (!log_q || log_bus.ready || log_abort) && !ctrl_hold;
  assign complete = psel && penable && ready_int;

  assign pready = rst_n && ready_int;
  assign pslverr = rst_n && ready_int && (log_q ? (log_bus.err || !log_bus.ready) : err_q);
  assign prdata = log_q ? (log_bus.ready ? log_bus.rdata : '0) : rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_wait_q <= '0;
    end else if (capture || complete) begin
      log_wait_q <= '0;
    end else if (log_q && access_q && penable) begin
      log_wait_q <= log_wait_q + LOG_WAIT_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_req_q <= 1'b0;
    end else if (capture) begin
      log_req_q <= setup_log && !pwrite;
    end else if (complete) begin
      log_req_q <= 1'b0;
    end
  end

  assign log_bus.req  = log_req_q;
  assign log_bus.addr = {4'd0, word_q, 2'd0};

  // --------------------------------------------------------------------------
  // Write strobes
  // --------------------------------------------------------------------------
  logic                  write_fire;
  logic [APB_DATA_W-1:0] byte_mask;
  logic                  direct_write;
  logic [  SH_WORDS-1:0] shadow_write;
  logic                  table_write;

  logic                  ctrl_write;
  logic                  commit_write;
  logic                  fault_clear_write;
  logic                  irq_status_write;
  logic                  irq_enable_write;
  logic                  log_clear_write;

  assign write_fire = complete && write_q && !err_q && !log_q;

  for (genvar b = 0; b < APB_STRB_W; b++) begin : g_byte_mask
    assign byte_mask[8*b+:8] = {8{pstrb[b]}};
  end

  assign direct_write = write_fire && (word_q[9:6] == REGION_DIRECT);
  assign table_write  = write_fire && (word_q[9:6] > REGION_ACTIVE);

  for (genvar w = 0; w < SH_WORDS; w++) begin : g_shadow_write
    assign shadow_write[w] = write_fire && (word_q[9:6] == REGION_SHADOW) && (word_q[5:0] == 6'(w));
  end

  assign ctrl_write = direct_write && (word_q[5:0] == 6'(DIR_CTRL)) && pstrb[0];
  assign commit_write = direct_write && (word_q[5:0] == 6'(DIR_COMMIT)) && pstrb[0] && pwdata[0];
  assign fault_clear_write = direct_write && (word_q[5:0] == 6'(DIR_FAULT_CLEAR)) && pstrb[0] &&
                             pwdata[0];
  assign irq_status_write = direct_write && (word_q[5:0] == 6'(DIR_IRQ_STATUS));
  assign irq_enable_write = direct_write && (word_q[5:0] == 6'(DIR_IRQ_ENABLE));
  assign log_clear_write = direct_write && (word_q[5:0] == 6'(DIR_LOG_CLEAR)) && pstrb[0];

  // Log clears are pulses in the cycle after the write
  logic [LOG_CLEAR_W-1:0] log_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_clear_q <= '0;
    end else begin
      log_clear_q <= log_clear_write ? pwdata[LOG_CLEAR_W-1:0] : '0;
    end
  end

  assign log_bus.clear = log_clear_q;

  // ==========================================================================
  // Shadow, active and table banks
  // ==========================================================================
  logic epoch_tick;
  logic commit_pending_q;
  logic commit_now;

  assign epoch_tick = tick.epoch_tick;
  assign commit_now = epoch_tick && commit_pending_q;

  lyr_regs_shadow u_shadow (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (shadow_write),
      .write_data(pwdata),
      .write_mask(byte_mask),
      .commit    (commit_now),
      .shadow    (sh_shadow),
      .active    (sh_active),
      .time_cfg  (cfg.time_cfg),
      .telem_cfg (cfg.telem_cfg),
      .limit_cfg (cfg.limit_cfg),
      .arb_cfg   (cfg.arb_cfg),
      .dvfs_cfg  (cfg.dvfs_cfg),
      .droop_cfg (cfg.droop_cfg),
      .climb_cfg (cfg.climb_cfg),
      .therm_cfg (cfg.therm_cfg),
      .proxy_cfg (cfg.proxy_cfg),
      .log_cfg   (cfg.log_cfg)
  );

  logic   [TERR_W-1:0] table_fail;
  vcode_t              guard_next;

  // The enable check is registered at the CTRL write and the commit test in
  // the commit cycle. Both take the guard of the cycle after, which is the
  // one the units run with.
  assign guard_next = commit_now ? sh_shadow[SH_RAIL_CFG][VCODE_W-1:0] :
                                   sh_active[SH_RAIL_CFG][VCODE_W-1:0];

  lyr_regs_tables u_tables (
      .clk       (clk),
      .rst_n     (rst_n),
      .write_en  (table_write),
      .write_word(word_q),
      .write_data(pwdata),
      .write_mask(byte_mask),
      .read_word (setup_word),
      .read_hit  (table_hit),
      .bank_hit  (table_bank_hit),
      .bank_data (table_bank_data),
      .vf        (cfg.vf),
      .safe      (cfg.safe),
      .leak      (cfg.leak),
      .act_weight(cfg.act_weight),
      .zone_map  (cfg.zone_map),
      .guard_c   (guard_next),
      .check_fail(table_fail)
  );

  // ==========================================================================
  // Control
  // ==========================================================================
  logic              ctrl_en_q;
  logic              ctrl_safe_req_q;
  logic              check_start;
  logic              check_pending_q;
  logic [TERR_W-1:0] check_fail_q;
  logic              check_pass;
  logic              check_refuse;
  logic              disable_now;
  logic [TERR_W-1:0] table_err_info_q;

  // The table compares are registered at the CTRL write itself and applied in
  // the next cycle. No table write can land in between, so the outcome equals
  // a compare made in the check cycle.
  assign check_start  = ctrl_write && pwdata[CTRL_EN] && !ctrl_en_q && !check_pending_q;
  assign check_pass   = check_pending_q && (check_fail_q == '0);
  assign check_refuse = check_pending_q && (check_fail_q != '0);
  assign disable_now  = ctrl_write && !pwdata[CTRL_EN] && ctrl_en_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_pending_q <= 1'b0;
    end else begin
      check_pending_q <= check_start;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_fail_q <= '0;
    end else if (check_start) begin
      check_fail_q <= table_fail;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_en_q <= 1'b0;
    end else if (check_pass) begin
      ctrl_en_q <= 1'b1;
    end else if (disable_now) begin
      ctrl_en_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_safe_req_q <= 1'b0;
    end else if (ctrl_write) begin
      ctrl_safe_req_q <= pwdata[CTRL_SAFE_REQ];
    end
  end

  // The outcome of a check is shown to a transfer whose setup cycle is the
  // check cycle itself, so the next transfer always sees it
  logic              ctrl_en_view;
  logic [TERR_W-1:0] table_err_info_view;

  assign ctrl_en_view        = ctrl_en_q || check_pass;
  assign table_err_info_view = check_pending_q ? check_fail_q : table_err_info_q;
  assign table_locked        = ctrl_en_view;

  assign cfg.enable          = ctrl_en_q;
  assign cfg.safe_req        = ctrl_safe_req_q;
  // The clear reaches the units in the write's own access cycle, so it acts at
  // the edge that ends it. A fault raised at that same edge is newer than the
  // write and stays.
  assign cfg.fault_clear     = fault_clear_write;
  assign cfg.table_write     = table_write;

  // A commit made while enabled repeats the usable-entry test on the new
  // guard, so that a running controller reports a guard it cannot use
  logic commit_check;
  logic commit_unusable;

  assign commit_check    = commit_now && ctrl_en_view;
  assign commit_unusable = commit_check && table_fail[TERR_NO_USABLE];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_err_info_q <= '0;
    end else begin
      if (check_pending_q) begin
        table_err_info_q <= check_fail_q;
      end
      if (commit_check) begin
        table_err_info_q[TERR_NO_USABLE] <= table_fail[TERR_NO_USABLE];
      end
    end
  end

  // ==========================================================================
  // Commit
  // ==========================================================================
  logic commit_pulse_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else if (commit_write) begin
      commit_pending_q <= 1'b1;
    end else if (commit_now) begin
      commit_pending_q <= 1'b0;
    end
  end

  // High in the first cycle that shows the new active values
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pulse_q <= 1'b0;
    end else begin
      commit_pulse_q <= commit_now;
    end
  end

  assign cfg.commit = commit_pulse_q;

  // ==========================================================================
  // Interrupts
  // ==========================================================================
  irq_vec_t irq_status_q;
  irq_vec_t irq_enable_q;
  irq_vec_t irq_set;
  irq_vec_t irq_clear;
  irq_vec_t irq_status_view;
  logic     irq_q;

  always_comb begin
    irq_set = stat.irq_telem | stat.irq_proxy | stat.irq_limit | stat.irq_climb |
              stat.irq_therm | stat.irq_droop | stat.irq_dvfs | stat.irq_log;
    irq_set[IRQ_TABLE_ERR] = irq_set[IRQ_TABLE_ERR] || check_refuse || commit_unusable;
    irq_set[IRQ_COMMIT_DONE] = irq_set[IRQ_COMMIT_DONE] || commit_now;
  end

  assign irq_clear = irq_status_write ? (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]) : '0;

  // Set wins over a clear in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (irq_enable_write) begin
      irq_enable_q <= (irq_enable_q & ~byte_mask[IRQ_W-1:0]) |
                      (pwdata[IRQ_W-1:0] & byte_mask[IRQ_W-1:0]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(irq_status_q & irq_enable_q);
    end
  end

  assign irq = irq_q;

  always_comb begin
    irq_status_view                = irq_status_q;
    irq_status_view[IRQ_TABLE_ERR] = irq_status_q[IRQ_TABLE_ERR] || check_refuse;
  end

  // ==========================================================================
  // Events
  // ==========================================================================
  // An event the log has not taken stays at the port, and the events raised
  // meanwhile wait in one slot per kind. The choice takes a control event
  // first, then the commit event, then the table error of a commit, so a
  // commit's own events go out in that order.
  event_t ctrl_request;
  event_t ctrl_slot_q;
  event_t ctrl_event;
  logic   commit_slot_q;
  logic   table_slot_q;
  logic   commit_event;
  logic   table_event;
  logic   ev_advance;
  logic   send_ctrl;
  logic   send_commit;
  logic   send_table;
  event_t ev_q;

  always_comb begin
    ctrl_request = '0;
    if (check_pass) begin
      ctrl_request.valid = 1'b1;
      ctrl_request.code  = EV_ENABLE;
    end else if (check_refuse) begin
      ctrl_request.valid = 1'b1;
      ctrl_request.code  = EV_TABLE_ERR;
      ctrl_request.data  = 16'(check_fail_q);
    end else if (disable_now) begin
      ctrl_request.valid = 1'b1;
      ctrl_request.code  = EV_DISABLE;
    end
  end

  // A new control event never meets one in its slot, because a CTRL write
  // waits until every slot is empty
  assign ctrl_event   = ctrl_slot_q.valid ? ctrl_slot_q : ctrl_request;
  assign commit_event = commit_now || commit_slot_q;
  assign table_event  = commit_unusable || table_slot_q;

  assign ev_advance   = !ev_q.valid || events.ready_regs;
  assign send_ctrl    = ev_advance && ctrl_event.valid;
  assign send_commit  = ev_advance && !ctrl_event.valid && commit_event;
  assign send_table   = ev_advance && !ctrl_event.valid && !commit_event && table_event;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctrl_slot_q   <= '0;
      commit_slot_q <= 1'b0;
      table_slot_q  <= 1'b0;
    end else begin
      ctrl_slot_q   <= send_ctrl ? '0 : ctrl_event;
      commit_slot_q <= commit_event && !send_commit;
      table_slot_q  <= table_event && !send_table;
    end
  end

  // CTRL write wait
  assign ctrl_hold = write_q && (word_q == {REGION_DIRECT, 6'(DIR_CTRL)}) &&
                     (ctrl_slot_q.valid || commit_slot_q || table_slot_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else if (ev_advance) begin
      ev_q <= '0;
      if (send_ctrl) begin
        ev_q <= ctrl_event;
      end else if (send_commit) begin
        ev_q.valid <= 1'b1;
        ev_q.code  <= EV_COMMIT;
      end else if (send_table) begin
        ev_q.valid <= 1'b1;
        ev_q.code  <= EV_TABLE_ERR;
        ev_q.data  <= 16'(1) << TERR_NO_USABLE;
      end
    end
  end

  assign events.ev_regs = ev_q;

  // ==========================================================================
  // Direct register read values
  // ==========================================================================
  logic [31:0] epoch_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count_q <= '0;
    end else if (epoch_tick) begin
      epoch_count_q <= epoch_count_q + 32'd1;
    end
  end

  always_comb begin
    direct_word = '0;

    // Control
    direct_word[DIR_ID] = BLOCK_ID;
    direct_word[DIR_UNITS] = UNITS_PRESENT;
    direct_word[DIR_CTRL] = {30'd0, ctrl_safe_req_q, ctrl_en_view};
    direct_word[DIR_STATUS] = {
      17'd0,
      telem.oc_active,
      telem.oc_alert,
      telem.stale,
      dvfs.reg_fault,
      limit.ceil_active,
      therm.trip,
      dvfs.partial_safe,
      dvfs.safe_active,
      dvfs.quiet,
      dvfs.running,
      commit_pending_q,
      ctrl_en_view
    };
    direct_word[DIR_COMMIT] = {31'd0, commit_pending_q};
    direct_word[DIR_IRQ_STATUS] = 32'(irq_status_view);
    direct_word[DIR_IRQ_ENABLE] = 32'(irq_enable_q);
    direct_word[DIR_TIMESTAMP] = tick.timestamp;
    direct_word[DIR_EPOCH_COUNT] = epoch_count_q;
    direct_word[DIR_TABLE_ERR_INFO] = 32'(table_err_info_view);

    // Sequencer and arbiter
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      direct_word[DIR_FCODE_ACK0+(c>>2)][8*(c&3)+:FCODE_W]  = dvfs.fcode_ack[c];
      direct_word[DIR_GRANT0+(c>>2)][8*(c&3)+:FCODE_W]      = grant.grant[c];
      direct_word[DIR_CLIMB_BASE0+(c>>2)][8*(c&3)+:FCODE_W] = climb.base[c];
    end
    direct_word[DIR_CLK_STATUS] = {16'd0, dvfs.clk_fault, dvfs.clk_busy};
    direct_word[DIR_RAIL_STATUS] = {
      grant.rail_target[RAIL_UNCORE],
      grant.rail_target[RAIL_COMPUTE],
      dvfs.vcode_ack[RAIL_UNCORE],
      dvfs.vcode_ack[RAIL_COMPUTE]
    };

    // Telemetry and limiter
    direct_word[DIR_RAIL_PWR] = {telem.rail_pwr[RAIL_UNCORE], telem.rail_pwr[RAIL_COMPUTE]};
    direct_word[DIR_TOTAL_PWR] = 32'(limit.total_pwr);
    for (int i = 0; i < NUM_WINDOWS; i++) begin
      direct_word[DIR_WINDOW0+i] = 32'(limit.window[i]);
    end
    direct_word[DIR_HEADROOM] = {
      {(APB_DATA_W - HEADROOM_W) {limit.headroom[HEADROOM_W-1]}}, limit.headroom
    };
    direct_word[DIR_LAMBDA] = 32'(limit.lambda);
    direct_word[DIR_CEILING] = {
      7'd0, telem.oc_active, telem.oc_ceiling, 7'd0, limit.ceil_active, limit.ceiling
    };
    direct_word[DIR_I_FILT] = 32'(limit.i_filt);
    direct_word[DIR_RAIL_VMED] = {4'd0, telem.v_med[RAIL_UNCORE], 4'd0, telem.v_med[RAIL_COMPUTE]};
    direct_word[DIR_RAIL_IMED] = {4'd0, telem.i_med[RAIL_UNCORE], 4'd0, telem.i_med[RAIL_COMPUTE]};

    // Proxy
    direct_word[DIR_PROXY_RAIL] = 32'(proxy.rail_est);
    direct_word[DIR_PROXY_SCALE] = 32'(proxy.scale);
    direct_word[DIR_PROXY_STATUS] = {29'd0, proxy.scale_at_max, proxy.scale_at_min, proxy.cal_frozen};

    // Climber
    direct_word[DIR_CLIMB_STATUS] = {
      climb.parked, climb.skip_mask, climb.discard_mask, climb.sign_pattern
    };
    direct_word[DIR_CLIMB_PAIRS] = {
      3'd0, climb.entry, 5'd0, climb.half_delta, climb.budget_cut, climb.pair_active,
      climb.pair_count
    };
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      direct_word[DIR_CLIMB_STEP][CLIMB_STEP_W*c+:CLIMB_STEP_W] = climb.step[c];
    end

    // Thermal
    for (int z = 0; z < NUM_ZONES; z++) begin
      direct_word[DIR_ZONE_TEMP0+z] = {15'd0, therm.zone_stale[z], 6'd0, therm.zone_temp[z]};
    end
    direct_word[DIR_THERM_STATUS] = {therm.sensor_stale, 7'd0, therm.throttling};
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      direct_word[DIR_THERM_CEIL0+(c>>2)][8*(c&3)+:FCODE_W] = therm.ceiling[c];
    end

    // Droop response
    direct_word[DIR_DROOP_STATUS] = {16'd0, droop.stretch, droop.droop_active};
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      direct_word[DIR_THROTTLE][THROTTLE_W*c+:THROTTLE_W] = droop.throttle[c];
    end

    // Counters
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      direct_word[DIR_DROOP_COUNT0+(c>>1)][16*(c&1)+:COUNT_W] = stat.droop_count[c];
    end
    direct_word[DIR_REG_RETRY] = {
      stat.reg_retry_count[RAIL_UNCORE], stat.reg_retry_count[RAIL_COMPUTE]
    };
    direct_word[DIR_REG_UNEXP] = {
      stat.reg_unexp_count[RAIL_UNCORE], stat.reg_unexp_count[RAIL_COMPUTE]
    };
    direct_word[DIR_CLK_UNEXP] = 32'(stat.clk_unexp_count);
    direct_word[DIR_OVERRUN] = 32'(stat.overrun_count);
    direct_word[DIR_PAIR_DISCARD] = 32'(stat.pair_discard_count);
    direct_word[DIR_LOG_DROP] = 32'(stat.log_drop_count);
  end

  // --------------------------------------------------------------------------
  // Unit readback words
  // --------------------------------------------------------------------------
  always_comb begin
    unit_word = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      unit_word[UNIT_PROXY_CLUSTER0+c] = 32'(proxy.cluster_pwr[c]);
      unit_word[UNIT_CLIMB_GT0+(c>>1)][16*(c&1)+:GRAD_W] = climb.grad_t_filt[c];
      unit_word[UNIT_CLIMB_GP0+(c>>1)][16*(c&1)+:GRAD_W] = climb.grad_p_filt[c];
    end
  end

  // --------------------------------------------------------------------------
  // Inputs with no register
  // --------------------------------------------------------------------------
  logic unused_inputs;

  assign unused_inputs = ^{pprot, paddr[1:0], tick.us_tick, tick.pair_phase, climb.request,
                           proxy.cluster_pwr, dvfs.fcode_held, dvfs.vcode_out, dvfs.rail_busy};

endmodule
