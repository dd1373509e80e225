// ============================================================================
// lyr_dvfs.sv : rail and clock transition sequencer
// ============================================================================

module lyr_dvfs
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Clock generators
    output logic [NUM_CLUSTERS-1:0][FCODE_W-1:0] freq_code,
    output logic [NUM_CLUSTERS-1:0]              freq_req,
    input  logic [NUM_CLUSTERS-1:0]              freq_ack,

    // Regulators
    output logic [NUM_RAILS-1:0]              reg_cmd_valid,
    output logic [NUM_RAILS-1:0][VCODE_W-1:0] reg_vcode,
    output logic [NUM_RAILS-1:0][ SLEW_W-1:0] reg_slew,
    input  logic [NUM_RAILS-1:0]              reg_ack,

    // Units
    lyr_cfg_if.dvfs   cfg,
    lyr_tick_if.unit  tick,
    lyr_grant_if.dvfs grant,
    lyr_therm_if.dvfs therm,
    lyr_droop_if.dvfs droop,
    lyr_dvfs_if.dvfs  dvfs,
    lyr_stat_if.dvfs  stat,
    lyr_event_if.dvfs events
);

  // --------------------------------------------------------------------------
  // Prescaler
  // --------------------------------------------------------------------------
  logic [3:0] prescale_q;
  logic       prescale_tick;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 4'd1;
    end
  end

  assign prescale_tick = &prescale_q;

  // --------------------------------------------------------------------------
  // Sequencer control
  // --------------------------------------------------------------------------
  logic                      init;
  logic                      init_active;
  logic                      off;
  logic                      issue_en;
  logic                      ack_en;
  logic                      running;
  logic                      safe_active;
  logic   [NUM_CLUSTERS-1:0] safe_select;
  logic                      partial_safe;
  logic                      quiet;
  logic                      safe_enter;
  logic                      safe_irq;
  logic                      safe_exit;
  logic   [             4:0] safe_cause;
  logic                      safe_reached;
  fcode_t                    top_fcode;
  logic                      top_current;

  fcode_t [NUM_CLUSTERS-1:0] fcode_ack;
  fcode_t [NUM_CLUSTERS-1:0] fcode_eff;
  fcode_t [NUM_CLUSTERS-1:0] fcode_held;
  fcode_t [NUM_CLUSTERS-1:0] fcode_want;
  fcode_t [NUM_CLUSTERS-1:0] req_eff;
  logic   [NUM_CLUSTERS-1:0] at_goal;
  logic   [NUM_CLUSTERS-1:0] below_goal;
  logic   [NUM_CLUSTERS-1:0] clk_busy;
  logic   [NUM_CLUSTERS-1:0] clk_fault;
  logic   [NUM_CLUSTERS-1:0] bridge_req;
  logic   [NUM_CLUSTERS-1:0] clk_done;
  logic   [NUM_CLUSTERS-1:0] clk_fault_pulse;
  logic   [NUM_CLUSTERS-1:0] clk_unexp_pulse;

  vcode_t [   NUM_RAILS-1:0] vcode_ack;
  vcode_t [   NUM_RAILS-1:0] vcode_out;
  vcode_t [   NUM_RAILS-1:0] floor_code;
  logic   [   NUM_RAILS-1:0] rail_busy;
  logic   [   NUM_RAILS-1:0] rail_fault;
  logic   [   NUM_RAILS-1:0] lower_pending;
  logic   [   NUM_RAILS-1:0] lower_ok;
  logic   [   NUM_RAILS-1:0] retry_pulse;
  logic   [   NUM_RAILS-1:0] rail_fault_pulse;
  logic   [   NUM_RAILS-1:0] abandon_pulse;
  logic   [   NUM_RAILS-1:0] reg_unexp_pulse;

  lyr_dvfs_ctrl u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n),
      .enable       (cfg.enable),
      .safe_req     (cfg.safe_req),
      .trip         (therm.trip),
      .fault_clear  (cfg.fault_clear),
      .abandon      (|abandon_pulse),
      .quiet_cfg    (cfg.dvfs_cfg.quiet),
      .prescale_tick(prescale_tick),
      .ack_any      (|freq_ack),
      .any_clk_fault(|clk_fault),
      .safe_reached (safe_reached),
      .table_write  (cfg.table_write),
      .top_current  (top_current),
      .init         (init),
      .init_active  (init_active),
      .off          (off),
      .issue_en     (issue_en),
      .ack_en       (ack_en),
      .running      (running),
      .safe_active  (safe_active),
      .safe_select  (safe_select),
      .partial_safe (partial_safe),
      .quiet        (quiet),
      .safe_enter   (safe_enter),
      .safe_irq     (safe_irq),
      .safe_exit    (safe_exit),
      .safe_cause   (safe_cause)
  );

  // --------------------------------------------------------------------------
  // Table lookups
  // --------------------------------------------------------------------------
  vcode_t guard_c;
  fcode_t fmax_floor;
  logic   fmax_floor_current;
  fcode_t fmax_target;
  logic   fmax_target_current;

  assign guard_c = cfg.arb_cfg.ll_guard[RAIL_COMPUTE];

  lyr_dvfs_fmax u_fmax_floor (
      .clk    (clk),
      .rst_n  (rst_n),
      .code   (floor_code[RAIL_COMPUTE]),
      .guard  (guard_c),
      .vf     (cfg.vf[RAIL_COMPUTE]),
      .refresh(!cfg.enable),
      .restart(cfg.table_write),
      .hold   (off),
      .fmax   (fmax_floor),
      .current(fmax_floor_current)
  );

  lyr_dvfs_fmax u_fmax_target (
      .clk    (clk),
      .rst_n  (rst_n),
      .code   (grant.rail_target[RAIL_COMPUTE]),
      .guard  (guard_c),
      .vf     (cfg.vf[RAIL_COMPUTE]),
      .refresh(!cfg.enable),
      .restart(cfg.table_write),
      .hold   (off),
      .fmax   (fmax_target),
      .current(fmax_target_current)
  );

  // With no usable entry the top is the fcode of entry 0. A guard committed
  // during the quiet period can leave none, and the start-up must still
  // reach the safe goals from where it counts the clusters.
  lyr_dvfs_fmax #(
      .FIRST_IF_NONE(1'b1)
  ) u_fmax_top (
      .clk    (clk),
      .rst_n  (rst_n),
      .code   (VCODE_MAX),
      .guard  (guard_c),
      .vf     (cfg.vf[RAIL_COMPUTE]),
      .refresh(!cfg.enable),
      .restart(cfg.table_write),
      .hold   (off),
      .fmax   (top_fcode),
      .current(top_current)
  );

  // --------------------------------------------------------------------------
  // Compute lowering permission
  // --------------------------------------------------------------------------
  logic [NUM_CLUSTERS-1:0] held_fits;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      held_fits[c] = fcode_held[c] <= fmax_target;
    end
  end

  // A commit after an epoch tick can raise the guard for the cycle in which a
  // command decided in the tick reaches the pins, so the tick decides none.
  assign lower_ok[RAIL_COMPUTE] = fmax_target_current && (&held_fits) && !tick.epoch_tick;
  assign lower_ok[RAIL_UNCORE]  = 1'b1;

  // --------------------------------------------------------------------------
  // Rail controllers
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    lyr_dvfs_rail u_rail (
        .clk          (clk),
        .rst_n        (rst_n),
        .init         (init),
        .issue_en     (issue_en),
        .ack_en       (ack_en),
        .safe_active  (safe_active),
        .fault_clear  (cfg.fault_clear),
        .prescale_tick(prescale_tick),
        .target       (grant.rail_target[r]),
        .lower_ok     (lower_ok[r]),
        .slew         (cfg.dvfs_cfg.reg_slew[r]),
        .tmo_base     (cfg.dvfs_cfg.reg_tmo_base[r]),
        .tmo_code     (cfg.dvfs_cfg.reg_tmo_code[r]),
        .retries      (cfg.dvfs_cfg.reg_retries),
        .drain        (cfg.dvfs_cfg.reg_drain),
        .reg_cmd_valid(reg_cmd_valid[r]),
        .reg_vcode    (reg_vcode[r]),
        .reg_slew     (reg_slew[r]),
        .reg_ack      (reg_ack[r]),
        .vcode_ack    (vcode_ack[r]),
        .vcode_out    (vcode_out[r]),
        .floor_code   (floor_code[r]),
        .busy         (rail_busy[r]),
        .fault        (rail_fault[r]),
        .lower_pending(lower_pending[r]),
        .retry_pulse  (retry_pulse[r]),
        .fault_pulse  (rail_fault_pulse[r]),
        .abandon_pulse(abandon_pulse[r]),
        .unexp_pulse  (reg_unexp_pulse[r])
    );
  end

  // --------------------------------------------------------------------------
  // Clock channels
  // --------------------------------------------------------------------------
  // Increases wait for a current table value at the compute floor and for
  // any compute lowering that is ready to go or waiting for the clusters,
  // and none is decided in an epoch tick.
  logic raise_en;
  logic dip_mode;

  assign raise_en = fmax_floor_current && !lower_pending[RAIL_COMPUTE] && !tick.epoch_tick;

  // A dip would move a cluster inside a climber pair, so only the modes
  // without the climber dip
  assign dip_mode = (cfg.arb_cfg.mode == MODE_FIXED) || (cfg.arb_cfg.mode == MODE_THERMAL);

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_clk
    fcode_t channel_grant;
    cut_t   channel_cut;

    // The safe grant is applied here at once, ahead of the arbiter's own
    assign channel_grant = safe_select[c] ? cfg.safe.safe_fcode : grant.grant[c];

    // A trip's safe point may hop from its first request. The arbiter's flag
    // for the trip comes three cycles later, so the trip is taken directly.
    always_comb begin
      channel_cut        = grant.cut[c];
      channel_cut.hop_ok = grant.cut[c].hop_ok || therm.trip;
    end

    lyr_dvfs_clk u_clk (
        .clk          (clk),
        .rst_n        (rst_n),
        .init         (init_active),
        .issue_en     (issue_en),
        .ack_en       (ack_en),
        .raise_en     (raise_en),
        .dip_en       (dip_mode && !safe_select[c]),
        .fmax_floor   (fmax_floor),
        .top_fcode    (top_fcode),
        .fault_clear  (cfg.fault_clear),
        .prescale_tick(prescale_tick),
        .hop_tmo      (cfg.dvfs_cfg.hop_tmo),
        .relock_tmo   (cfg.dvfs_cfg.relock_tmo),
        .grant        (channel_grant),
        .cut          (channel_cut),
        .droop_active (droop.droop_active[c]),
        .freq_code    (freq_code[c]),
        .freq_req     (freq_req[c]),
        .freq_ack     (freq_ack[c]),
        .fcode_ack    (fcode_ack[c]),
        .fcode_eff    (fcode_eff[c]),
        .fcode_held   (fcode_held[c]),
        .fcode_want   (fcode_want[c]),
        .req_eff      (req_eff[c]),
        .at_goal      (at_goal[c]),
        .below_goal   (below_goal[c]),
        .busy         (clk_busy[c]),
        .fault        (clk_fault[c]),
        .bridge_req   (bridge_req[c]),
        .done_pulse   (clk_done[c]),
        .fault_pulse  (clk_fault_pulse[c]),
        .unexp_pulse  (clk_unexp_pulse[c])
    );
  end

  // --------------------------------------------------------------------------
  // Safe point reached
  // --------------------------------------------------------------------------
  // A cluster counts once it rests at its goal for SAFE.FCODE, which is one
  // code lower when SAFE.FCODE itself would pass the table top. With no
  // usable entry no increase can be requested, so a cluster resting below its
  // goal counts too.
  logic [NUM_CLUSTERS-1:0] cluster_safe;
  logic [NUM_RAILS-1:0]    rail_safe;
  logic                    none_usable;

  assign none_usable = ({1'b0, cfg.vf[RAIL_COMPUTE][0].vcode} + {1'b0, guard_c}) > {1'b0, VCODE_MAX};

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cluster_safe[c] = clk_fault[c] || at_goal[c] || (none_usable && below_goal[c]);
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      rail_safe[r] = rail_fault[r] || (!rail_busy[r] && (vcode_ack[r] == grant.rail_target[r]));
    end
  end

  assign safe_reached = (&cluster_safe) && (&rail_safe);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  count_t [NUM_RAILS-1:0] retry_count_q;
  count_t [NUM_RAILS-1:0] reg_unexp_count_q;
  count_t                 clk_unexp_count_q;
  logic   [          3:0] clk_unexp_sum;

  always_comb begin
    clk_unexp_sum = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      clk_unexp_sum = clk_unexp_sum + 4'(clk_unexp_pulse[c]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_count_q     <= '0;
      reg_unexp_count_q <= '0;
    end else begin
      for (int r = 0; r < NUM_RAILS; r++) begin
        if (retry_pulse[r] && (retry_count_q[r] != '1)) begin
          retry_count_q[r] <= retry_count_q[r] + 1'b1;
        end
        if (reg_unexp_pulse[r] && (reg_unexp_count_q[r] != '1)) begin
          reg_unexp_count_q[r] <= reg_unexp_count_q[r] + 1'b1;
        end
      end
    end
  end

  logic [COUNT_W:0] clk_unexp_next;

  assign clk_unexp_next = {1'b0, clk_unexp_count_q} + (COUNT_W + 1)'(clk_unexp_sum);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clk_unexp_count_q <= '0;
    end else if (|clk_unexp_pulse) begin
      clk_unexp_count_q <= clk_unexp_next[COUNT_W] ? '1 : clk_unexp_next[COUNT_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Interrupts
  // --------------------------------------------------------------------------
  irq_vec_t irq_set;

  always_comb begin
    irq_set                = '0;
    irq_set[IRQ_REG_RETRY] = |retry_pulse;
    irq_set[IRQ_REG_FAULT] = |rail_fault_pulse;
    irq_set[IRQ_SAFE]      = safe_irq;
    irq_set[IRQ_CLK_FAULT] = |clk_fault_pulse;
    irq_set[IRQ_UNEXP_ACK] = (|clk_unexp_pulse) || (|reg_unexp_pulse);
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  // Slots in priority order: safe entry, safe exit, final faults, retries,
  // clock faults, unexpected acknowledges, clock transitions.
  localparam int unsigned SLOT_SAFE_ENTER = 0;
  localparam int unsigned SLOT_SAFE_EXIT = 1;
  localparam int unsigned SLOT_REG_FAULT = 2;
  localparam int unsigned SLOT_REG_RETRY = SLOT_REG_FAULT + NUM_RAILS;
  localparam int unsigned SLOT_CLK_FAULT = SLOT_REG_RETRY + NUM_RAILS;
  localparam int unsigned SLOT_CLK_UNEXP = SLOT_CLK_FAULT + NUM_CLUSTERS;
  localparam int unsigned SLOT_REG_UNEXP = SLOT_CLK_UNEXP + NUM_CLUSTERS;
  localparam int unsigned SLOT_CLK_TRANS = SLOT_REG_UNEXP + NUM_RAILS;
  localparam int unsigned NUM_SLOTS = SLOT_CLK_TRANS + NUM_CLUSTERS;

  logic [NUM_SLOTS-1:0]       ev_push;
  logic [NUM_SLOTS-1:0][ 7:0] ev_code;
  logic [NUM_SLOTS-1:0][ 3:0] ev_index;
  logic [NUM_SLOTS-1:0][15:0] ev_data;

  always_comb begin
    ev_push = '0;
    ev_code = '0;
    ev_index = '0;
    ev_data = '0;

    ev_push[SLOT_SAFE_ENTER] = safe_enter;
    ev_code[SLOT_SAFE_ENTER] = EV_SAFE_ENTER;
    ev_data[SLOT_SAFE_ENTER] = 16'(safe_cause);

    ev_push[SLOT_SAFE_EXIT] = safe_exit;
    ev_code[SLOT_SAFE_EXIT] = EV_SAFE_EXIT;

    for (int r = 0; r < NUM_RAILS; r++) begin
      ev_push[SLOT_REG_FAULT+r]  = rail_fault_pulse[r];
      ev_code[SLOT_REG_FAULT+r]  = EV_REG_FAULT;
      ev_index[SLOT_REG_FAULT+r] = 4'(r);
      ev_data[SLOT_REG_FAULT+r]  = {vcode_ack[r], vcode_out[r]};

      ev_push[SLOT_REG_RETRY+r]  = retry_pulse[r];
      ev_code[SLOT_REG_RETRY+r]  = EV_REG_RETRY;
      ev_index[SLOT_REG_RETRY+r] = 4'(r);
      ev_data[SLOT_REG_RETRY+r]  = {vcode_ack[r], vcode_out[r]};

      ev_push[SLOT_REG_UNEXP+r]  = reg_unexp_pulse[r];
      ev_code[SLOT_REG_UNEXP+r]  = EV_UNEXP_ACK;
      ev_index[SLOT_REG_UNEXP+r] = 4'(NUM_CLUSTERS + r);
    end

    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      ev_push[SLOT_CLK_FAULT+c]  = clk_fault_pulse[c];
      ev_code[SLOT_CLK_FAULT+c]  = EV_CLK_FAULT;
      ev_index[SLOT_CLK_FAULT+c] = 4'(c);
      ev_data[SLOT_CLK_FAULT+c]  = {fcode_ack[c], freq_code[c]};

      ev_push[SLOT_CLK_UNEXP+c]  = clk_unexp_pulse[c];
      ev_code[SLOT_CLK_UNEXP+c]  = EV_UNEXP_ACK;
      ev_index[SLOT_CLK_UNEXP+c] = 4'(c);

      ev_push[SLOT_CLK_TRANS+c]  = clk_done[c];
      ev_code[SLOT_CLK_TRANS+c]  = EV_CLK_TRANS;
      ev_index[SLOT_CLK_TRANS+c] = 4'(c);
      ev_data[SLOT_CLK_TRANS+c]  = {fcode_eff[c], fcode_ack[c]};
    end
  end

  lyr_dvfs_event #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_event (
      .clk       (clk),
      .rst_n     (rst_n),
      .push      (ev_push),
      .slot_code (ev_code),
      .slot_index(ev_index),
      .push_data (ev_data),
      .ready     (events.ready_dvfs),
      .ev        (events.ev_dvfs)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign dvfs.fcode_ack       = fcode_ack;
  assign dvfs.fcode_held      = fcode_held;
  assign dvfs.fcode_want      = fcode_want;
  assign dvfs.clk_busy        = clk_busy;
  assign dvfs.clk_fault       = clk_fault;
  assign dvfs.trans_done      = clk_done;
  assign dvfs.vcode_ack       = vcode_ack;
  assign dvfs.vcode_out       = vcode_out;
  assign dvfs.rail_busy       = rail_busy;
  assign dvfs.reg_fault       = rail_fault;
  assign dvfs.running         = running;
  assign dvfs.safe_active     = safe_active;
  assign dvfs.partial_safe    = partial_safe;
  assign dvfs.quiet           = quiet;

  assign droop.bridge_req     = bridge_req;
  assign droop.bridge_level   = cfg.dvfs_cfg.bridge_level;

  assign stat.irq_dvfs        = irq_set;
  assign stat.reg_retry_count = retry_count_q;
  assign stat.reg_unexp_count = reg_unexp_count_q;
  assign stat.clk_unexp_count = clk_unexp_count_q;

  // Inputs not used by the sequencer, and request codes for the bound checker
  logic unused_inputs;
  assign unused_inputs = ^{tick.us_tick, tick.pair_phase, tick.timestamp,
                           cfg.arb_cfg, cfg.safe.safe_vcode, req_eff};

endmodule
