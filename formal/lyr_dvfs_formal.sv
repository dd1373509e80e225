// ============================================================================
// lyr_dvfs_formal.sv : sequencer ordering and handshake proof harness
// ============================================================================

module lyr_dvfs_formal
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Peers
    input logic [NUM_CLUSTERS-1:0] freq_ack,
    input logic [   NUM_RAILS-1:0] reg_ack,

    // Control and configuration
    input logic                           enable,
    input logic                           safe_req,
    input logic                           fault_clear,
    input logic                           table_write,
    input cfg_dvfs_t                      dvfs_cfg,
    input cfg_arb_t                       arb_cfg,
    input vf_table_t [     NUM_RAILS-1:0] vf,
    input cfg_safe_t                      safe,

    // Other units
    input fcode_t    [  NUM_CLUSTERS-1:0] grant,
    input cut_t      [  NUM_CLUSTERS-1:0] cut,
    input vcode_t    [     NUM_RAILS-1:0] rail_target,
    input logic                           trip,
    input logic      [  NUM_CLUSTERS-1:0] droop_active,
    input logic                           us_tick,
    input logic                           epoch_tick,
    input logic                           pair_phase,
    input timestamp_t                     timestamp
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
  // Environment
  // ==========================================================================
  // Configuration and tables start free. The active configuration changes
  // at a commit, which may fall in any cycle, so it is free in every cycle.
  // A table changes only at the end of a table write's access cycle. The
  // write is the APB transfer after the one that disabled the controller at
  // the earliest, so the unit sees the controller disabled in its setup and
  // access cycles and in the cycle after. One write changes one table, two
  // writes are at least two cycles apart, and the unit sees an enable three
  // cycles after a table change at the earliest.
  logic                      table_write_q;
  logic                      vf_changed;
  logic                      safe_changed;
  logic                      changed_q;
  logic                      changed_qq;
  logic                      enable_q;
  vf_table_t [NUM_RAILS-1:0] vf_q;
  cfg_safe_t                 safe_q;

  assign vf_changed   = started_q && (vf != vf_q);
  assign safe_changed = started_q && (safe != safe_q);

  always_ff @(posedge clk) begin
    table_write_q <= table_write;
    enable_q      <= enable;
    vf_q          <= vf;
    safe_q        <= safe;
    changed_q     <= vf_changed || safe_changed;
    changed_qq    <= changed_q;
  end

  always_comb begin
    if (started_q) begin
      if (vf_changed || safe_changed) begin
        assume (table_write_q);
      end
      assume (!(vf_changed && safe_changed));
      if (table_write) begin
        assume (!enable && !enable_q && !table_write_q);
      end
      if (table_write_q || changed_q || changed_qq) begin
        assume (!enable);
      end
    end
  end

  // A regulator answers no earlier than the cycle after its command
  logic [NUM_RAILS-1:0] reg_cmd_valid;

  always_comb begin
    assume ((reg_ack & reg_cmd_valid) == '0);
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  lyr_cfg_if   cfg_bus ();
  lyr_tick_if  tick_bus ();
  lyr_grant_if grant_bus ();
  lyr_therm_if therm_bus ();
  lyr_droop_if droop_bus ();
  lyr_dvfs_if  dvfs_bus ();
  lyr_stat_if  stat_bus ();
  lyr_event_if event_bus ();

  // The log always takes the unit's events
  assign event_bus.ready_dvfs = 1'b1;

  fcode_t [NUM_CLUSTERS-1:0] freq_code;
  logic   [NUM_CLUSTERS-1:0] freq_req;
  vcode_t [   NUM_RAILS-1:0] reg_vcode;
  slew_t  [   NUM_RAILS-1:0] reg_slew;

  assign cfg_bus.enable         = enable;
  assign cfg_bus.safe_req       = safe_req;
  assign cfg_bus.fault_clear    = fault_clear;
  assign cfg_bus.table_write    = table_write;
  assign cfg_bus.dvfs_cfg       = dvfs_cfg;
  assign cfg_bus.arb_cfg        = arb_cfg;
  assign cfg_bus.vf             = vf;
  assign cfg_bus.safe           = safe;
  assign tick_bus.us_tick       = us_tick;
  assign tick_bus.epoch_tick    = epoch_tick;
  assign tick_bus.pair_phase    = pair_phase;
  assign tick_bus.timestamp     = timestamp;
  assign grant_bus.grant        = grant;
  assign grant_bus.cut          = cut;
  assign grant_bus.rail_target  = rail_target;
  assign therm_bus.trip         = trip;
  assign droop_bus.droop_active = droop_active;

  lyr_dvfs u_dvfs (
      .clk          (clk),
      .rst_n        (rst_n),
      .freq_code    (freq_code),
      .freq_req     (freq_req),
      .freq_ack     (freq_ack),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_vcode    (reg_vcode),
      .reg_slew     (reg_slew),
      .reg_ack      (reg_ack),
      .cfg          (cfg_bus.dvfs),
      .tick         (tick_bus.unit),
      .grant        (grant_bus.dvfs),
      .therm        (therm_bus.dvfs),
      .droop        (droop_bus.dvfs),
      .dvfs         (dvfs_bus.dvfs),
      .stat         (stat_bus.dvfs),
      .events       (event_bus.dvfs)
  );

  // ==========================================================================
  // Reference table lookup
  // ==========================================================================
  // Highest compute fcode whose guarded voltage code fits under a code
  function automatic fcode_t fmax_at(input vcode_t code);
    fcode_t result;
    result = '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      if (({1'b0, vf[RAIL_COMPUTE][j].vcode} + {1'b0, arb_cfg.ll_guard[RAIL_COMPUTE]}) <=
          {1'b0, code}) begin
        result = vf[RAIL_COMPUTE][j].fcode;
      end
    end
    return result;
  endfunction

  vcode_t compute_floor;
  fcode_t floor_fmax_q;

  assign compute_floor = (dvfs_bus.rail_busy[RAIL_COMPUTE] &&
                          (dvfs_bus.vcode_out[RAIL_COMPUTE] < dvfs_bus.vcode_ack[RAIL_COMPUTE])) ?
                         dvfs_bus.vcode_out[RAIL_COMPUTE] : dvfs_bus.vcode_ack[RAIL_COMPUTE];

  always_ff @(posedge clk) begin
    floor_fmax_q <= fmax_at(compute_floor);
  end

  // ==========================================================================
  // Pin history
  // ==========================================================================
  logic   [NUM_CLUSTERS-1:0] req_q;
  logic   [NUM_CLUSTERS-1:0] ack_q;
  fcode_t [NUM_CLUSTERS-1:0] code_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q <= '0;
      ack_q <= '0;
    end else begin
      req_q <= freq_req;
      ack_q <= freq_ack;
    end
    code_q <= freq_code;
  end

  // Proofs of one channel take the cluster from the task
`ifndef PROVED_CLUSTER
`define PROVED_CLUSTER 0
`endif

`ifdef CHECK_REQUEST_EFFECTIVE
  // ==========================================================================
  // VCO state of the proved cluster from its pins
  // ==========================================================================
  // Known, pinned or unknown as the requests and acknowledges since the last
  // enable leave it, following the effective code rules of the clock channel.
  typedef enum logic [1:0] {
    VCO_UNKNOWN = 2'd0,
    VCO_PINNED  = 2'd1,
    VCO_KNOWN   = 2'd2
  } vco_state_e;

  localparam int unsigned PROVED = `PROVED_CLUSTER;

  vco_state_e vco_state_q;
  fcode_t     vco_code_q;
  logic       request_pins_q;
  logic       request_hop_q;
  logic       armed_q;

  fcode_t     expected_eff;
  vco_state_e expected_sets;
  logic       expected_hop;
  logic       near_pin;

  always_comb begin
    near_pin = freq_code[PROVED] == vco_code_q;
    for (int k = 1; k <= MAX_HOP_SHIFT; k++) begin
      near_pin |= (freq_code[PROVED] == (vco_code_q >> k)) ||
                  ((freq_code[PROVED] >> k) == vco_code_q);
    end

    expected_sets = VCO_KNOWN;
    expected_hop  = 1'b0;
    expected_eff  = freq_code[PROVED];
    if (vco_state_q == VCO_KNOWN) begin
      for (int k = MAX_HOP_SHIFT; k >= 0; k--) begin
        if ((vco_code_q >> k) == freq_code[PROVED]) begin
          expected_hop = 1'b1;
          expected_eff = fcode_t'((9'(vco_code_q) + 9'((1 << k) - 1)) >> k);
        end
      end
    end else if ((freq_code[PROVED] < 8'd128) && ((vco_state_q == VCO_UNKNOWN) || near_pin)) begin
      expected_sets = VCO_PINNED;
      expected_eff  = freq_code[PROVED] + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vco_state_q    <= VCO_UNKNOWN;
      vco_code_q     <= '0;
      request_pins_q <= 1'b0;
      request_hop_q  <= 1'b0;
      armed_q        <= 1'b0;
    end else begin
      armed_q <= freq_req[PROVED] && (armed_q || !freq_ack[PROVED]);
      if (freq_req[PROVED] && !req_q[PROVED]) begin
        request_pins_q <= expected_sets == VCO_PINNED;
        request_hop_q  <= expected_hop;
      end
      if (freq_req[PROVED] && freq_ack[PROVED] && armed_q) begin
        if (!request_hop_q) begin
          vco_state_q <= request_pins_q ? VCO_PINNED : VCO_KNOWN;
          vco_code_q  <= freq_code[PROVED];
        end
      end else if (u_dvfs.init_active && !freq_req[PROVED] && !dvfs_bus.clk_fault[PROVED]) begin
        vco_state_q <= VCO_UNKNOWN;
      end
    end
  end
`endif

  // ==========================================================================
  // Regulator commands in flight
  // ==========================================================================
  // Unanswered commands and cycles since the last command or answer, counted
  // at the pins. The count restarts after the quiet period, whose answers the
  // sequencer ignores. The drain time is the DRAIN in force at the last
  // command or answer, whatever is committed after it. A command leaves the
  // sequencer one cycle after it is decided, so it takes the DRAIN of the
  // cycle before.
  localparam int unsigned SINCE_W = 22;

  logic   [NUM_RAILS-1:0][ISSUE_CNT_W-1:0] unanswered_q;
  logic   [NUM_RAILS-1:0][    SINCE_W-1:0] since_q;
  logic   [NUM_RAILS-1:0][    SINCE_W-1:0] drain_cycles_q;
  vcode_t [NUM_RAILS-1:0]                  last_code_q;
  logic   [         15:0]                  drain_q;

  always_ff @(posedge clk) begin
    drain_q <= dvfs_cfg.reg_drain;
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rst_n || dvfs_bus.quiet) begin
        unanswered_q[r] <= '0;
      end else if (reg_cmd_valid[r] || (reg_ack[r] && (unanswered_q[r] != '0))) begin
        unanswered_q[r] <= unanswered_q[r] + ISSUE_CNT_W'(reg_cmd_valid[r]) -
                           ISSUE_CNT_W'(reg_ack[r] && (unanswered_q[r] != '0));
      end else if (since_q[r] >= drain_cycles_q[r]) begin
        unanswered_q[r] <= '0;
      end

      if (!rst_n) begin
        since_q[r]        <= '0;
        drain_cycles_q[r] <= '0;
        last_code_q[r]    <= '0;
      end else begin
        if (reg_cmd_valid[r] || reg_ack[r]) begin
          since_q[r] <= '0;
        end else if (since_q[r] != '1) begin
          since_q[r] <= since_q[r] + 1'b1;
        end
        if (reg_cmd_valid[r]) begin
          drain_cycles_q[r] <= SINCE_W'(drain_q) << 4;
          last_code_q[r]    <= reg_vcode[r];
        end else if (reg_ack[r]) begin
          drain_cycles_q[r] <= SINCE_W'(dvfs_cfg.reg_drain) << 4;
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef CHECK_ONE_IN_FLIGHT
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    p_one_in_flight :
    assert property (@(posedge clk)
        !rst_n || !(reg_cmd_valid[r] && (reg_vcode[r] != last_code_q[r])) ||
        (unanswered_q[r] == '0) || (since_q[r] >= drain_cycles_q[r]));

    // Induction helpers: the pin count never exceeds the rail's own count of
    // unanswered issues, and the rail's drain timer never ends before the
    // drain time seen at the pins. The timer falls by one every 16 cycles
    // while no command is in flight, so 16 x timer - prescaler phase then
    // falls by one every cycle, and it holds in flight.
    h_count_within :
    assert property (@(posedge clk)
        !rst_n || (unanswered_q[r] <= u_dvfs.g_rail[r].u_rail.issued_q));

    h_issues_bounded :
    assert property (@(posedge clk)
        !rst_n || ({1'b0, u_dvfs.g_rail[r].u_rail.issued_q} <=
                   ((ISSUE_CNT_W + 1)'(u_dvfs.g_rail[r].u_rail.retry_q) + 1'b1)));

    h_command_timer :
    assert property (@(posedge clk)
        !rst_n || !u_dvfs.g_rail[r].u_rail.cmd_q ||
        (u_dvfs.g_rail[r].u_rail.drain_q == (17'(drain_q) + 17'd1)));

    h_drain_running :
    assert property (@(posedge clk)
        !rst_n || (unanswered_q[r] == '0) || u_dvfs.g_rail[r].u_rail.cmd_q ||
        (u_dvfs.g_rail[r].u_rail.drain_q == '0) ||
        ((24'(since_q[r]) + (24'(u_dvfs.g_rail[r].u_rail.drain_q) << 4)) >=
         (24'(drain_cycles_q[r]) + 24'(u_dvfs.prescale_q))));

    h_drain_ended :
    assert property (@(posedge clk)
        !rst_n || (unanswered_q[r] == '0) || (u_dvfs.g_rail[r].u_rail.drain_q != '0) ||
        (since_q[r] >= drain_cycles_q[r]));

    h_last_code :
    assert property (@(posedge clk)
        !rst_n || !u_dvfs.g_rail[r].u_rail.in_flight_q || u_dvfs.g_rail[r].u_rail.cmd_q ||
        (last_code_q[r] == u_dvfs.g_rail[r].u_rail.out_code_q));

    h_idle_off :
    assert property (@(posedge clk)
        !rst_n || (u_dvfs.u_ctrl.state_q > 3'd2) ||
        (!u_dvfs.g_rail[r].u_rail.in_flight_q && !u_dvfs.g_rail[r].u_rail.cmd_q));

    h_idle_fault :
    assert property (@(posedge clk)
        !rst_n || !u_dvfs.g_rail[r].u_rail.fault_q || !u_dvfs.g_rail[r].u_rail.in_flight_q);

    h_init_clear :
    assert property (@(posedge clk) !rst_n || !u_dvfs.init || (unanswered_q[r] == '0));
  end

  h_state_legal :
  assert property (@(posedge clk) !rst_n || (u_dvfs.u_ctrl.state_q <= 3'd5));

`endif

`ifdef COVER_SECOND_CODE
  // A second code must be reached well inside the depth of one_in_flight
  logic [NUM_RAILS-1:0] commanded_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commanded_q <= '0;
    end else begin
      commanded_q <= commanded_q | reg_cmd_valid;
    end
  end

  // Inside the drain time, so that only the answer can allow the new code
  c_second_code :
  cover property (@(posedge clk)
      rst_n && commanded_q[RAIL_COMPUTE] && reg_cmd_valid[RAIL_COMPUTE] &&
      (reg_vcode[RAIL_COMPUTE] != last_code_q[RAIL_COMPUTE]) &&
      (since_q[RAIL_COMPUTE] < drain_cycles_q[RAIL_COMPUTE]));
`endif

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
`ifdef CHECK_VOLTAGE_FIRST
    if (c == `PROVED_CLUSTER) begin : g_proved
    p_voltage_first :
    assert property (@(posedge clk)
        !rst_n || !(freq_req[c] && !req_q[c] && (freq_code[c] > dvfs_bus.fcode_ack[c])) ||
        (u_dvfs.req_eff[c] <= floor_fmax_q));

    // Induction helpers: with a known VCO code, the acknowledged code and a
    // request that keeps the VCO are the VCO code shifted by 0 to 3
    h_ack_on_vco :
    assert property (@(posedge clk)
        !rst_n || !u_dvfs.g_clk[c].u_clk.vco_known_q ||
        (u_dvfs.g_clk[c].u_clk.f_q == u_dvfs.g_clk[c].u_clk.vco_q) ||
        (u_dvfs.g_clk[c].u_clk.f_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 1)) ||
        (u_dvfs.g_clk[c].u_clk.f_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 2)) ||
        (u_dvfs.g_clk[c].u_clk.f_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 3)));

    h_request_on_vco :
    assert property (@(posedge clk)
        !rst_n || !u_dvfs.g_clk[c].u_clk.req_q || !u_dvfs.g_clk[c].u_clk.vco_known_q ||
        u_dvfs.g_clk[c].u_clk.set_vco_q ||
        (u_dvfs.g_clk[c].u_clk.code_q == u_dvfs.g_clk[c].u_clk.vco_q) ||
        (u_dvfs.g_clk[c].u_clk.code_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 1)) ||
        (u_dvfs.g_clk[c].u_clk.code_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 2)) ||
        (u_dvfs.g_clk[c].u_clk.code_q == (u_dvfs.g_clk[c].u_clk.vco_q >> 3)));
    end
`endif

`ifdef CHECK_REQUEST_EFFECTIVE
    if (c == `PROVED_CLUSTER) begin : g_effective
    p_request_effective :
    assert property (@(posedge clk)
        !rst_n || !(freq_req[c] && !req_q[c]) || (u_dvfs.req_eff[c] == expected_eff));

    // Induction helpers: the pin history and the channel agree on the VCO
    // state and on the request in flight. A request for the VCO code itself
    // may also set it, which leaves it unchanged.
    h_states_legal :
    assert property (@(posedge clk)
        !rst_n || (vco_state_q != 2'd3));

    h_armed :
    assert property (@(posedge clk)
        !rst_n || (armed_q == u_dvfs.g_clk[c].u_clk.ack_armed_q));

    h_known :
    assert property (@(posedge clk)
        !rst_n || ((vco_state_q == VCO_KNOWN) == u_dvfs.g_clk[c].u_clk.vco_known_q));

    h_pinned :
    assert property (@(posedge clk)
        !rst_n || ((vco_state_q == VCO_PINNED) == u_dvfs.g_clk[c].u_clk.pinned_q));

    h_known_code :
    assert property (@(posedge clk)
        !rst_n || (vco_state_q != VCO_KNOWN) || (vco_code_q == u_dvfs.g_clk[c].u_clk.vco_q));

    h_pinned_code :
    assert property (@(posedge clk)
        !rst_n || (vco_state_q != VCO_PINNED) || (vco_code_q == u_dvfs.g_clk[c].u_clk.f_q));

    h_request_kind :
    assert property (@(posedge clk)
        !rst_n || !freq_req[c] || !req_q[c] ||
        ((request_hop_q ? (!u_dvfs.g_clk[c].u_clk.set_vco_q ||
                           (u_dvfs.g_clk[c].u_clk.code_q == vco_code_q)) :
                          (u_dvfs.g_clk[c].u_clk.set_vco_q == !request_pins_q)) &&
         (!request_hop_q || (vco_state_q == VCO_KNOWN)) &&
         (!request_pins_q || (vco_state_q != VCO_KNOWN))));
    end
`endif

`ifdef CHECK_CODE_STABLE
    p_code_stable :
    assert property (@(posedge clk)
        !rst_n || !(freq_req[c] && req_q[c]) || (freq_code[c] == code_q[c]));
`endif

`ifdef CHECK_REQUEST_AFTER_ACK
    p_request_after_ack :
    assert property (@(posedge clk) !rst_n || !(freq_req[c] && !req_q[c]) || !ack_q[c]);
`endif
  end

`ifdef CHECK_VOLTAGE_FIRST
  // Induction helpers: stage 1 of the floor lookup holds the compares of the
  // table of the cycle before, and stage 2 the fcodes of the table of the
  // cycle before over the compares of the table two cycles before. A table
  // write empties both stages, and the tables change only after one, so an
  // older result was formed from the same table.
  vf_table_t [NUM_RAILS-1:0] vf_qq;

  always_ff @(posedge clk) begin
    vf_qq <= vf_q;
  end

  function automatic fcode_t fmax_split(input vf_table_t compares, input vf_table_t fcodes,
                                        input vcode_t code, input vcode_t guard);
    fcode_t result;
    result = '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      if (({1'b0, compares[j].vcode} + {1'b0, guard}) <= {1'b0, code}) begin
        result = fcodes[j].fcode;
      end
    end
    return result;
  endfunction

  logic [VF_ENTRIES-1:0] stage1_fits;

  always_comb begin
    for (int j = 0; j < VF_ENTRIES; j++) begin
      stage1_fits[j] = ({1'b0, vf_q[RAIL_COMPUTE][j].vcode} +
                        {1'b0, u_dvfs.u_fmax_floor.guard_q}) <= {1'b0, u_dvfs.u_fmax_floor.code_q};
    end
  end

  h_floor_restart :
  assert property (@(posedge clk)
      !started_q || !rst_n || !table_write_q ||
      (!u_dvfs.u_fmax_floor.stage1_valid_q && !u_dvfs.u_fmax_floor.stage1_new_q &&
       !u_dvfs.u_fmax_floor.stage2_valid_q));

  h_floor_stage1 :
  assert property (@(posedge clk)
      !started_q || !rst_n || !u_dvfs.u_fmax_floor.stage1_valid_q ||
      (u_dvfs.u_fmax_floor.fits_q == stage1_fits));

  h_floor_stage2 :
  assert property (@(posedge clk)
      !started_q || !rst_n || !u_dvfs.u_fmax_floor.stage2_valid_q ||
      (u_dvfs.u_fmax_floor.fmax_q ==
       fmax_split(vf_qq[RAIL_COMPUTE], vf_q[RAIL_COMPUTE], u_dvfs.u_fmax_floor.code2_q,
                  u_dvfs.u_fmax_floor.guard2_q)));
`endif

endmodule
