// ============================================================================
// lyr_dvfs_sva.sv : sequencer handshake and ordering checks
// ============================================================================

module lyr_dvfs_sva
  import lyr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input fcode_t    [NUM_CLUSTERS-1:0] freq_code,
    input logic      [NUM_CLUSTERS-1:0] freq_req,
    input logic      [NUM_CLUSTERS-1:0] freq_ack,
    input logic      [   NUM_RAILS-1:0] reg_cmd_valid,
    input vcode_t    [   NUM_RAILS-1:0] reg_vcode,
    input logic      [   NUM_RAILS-1:0] reg_ack,
    input fcode_t    [NUM_CLUSTERS-1:0] fcode_ack,
    input fcode_t    [NUM_CLUSTERS-1:0] fcode_held,
    input fcode_t    [NUM_CLUSTERS-1:0] req_eff,
    input logic      [NUM_CLUSTERS-1:0] clk_fault,
    input logic      [NUM_CLUSTERS-1:0] bridge_req,
    input vcode_t    [   NUM_RAILS-1:0] vcode_ack,
    input vcode_t    [   NUM_RAILS-1:0] vcode_out,
    input logic      [   NUM_RAILS-1:0] rail_busy,
    input logic                         quiet,
    input logic                         init,
    input logic                         safe_reached,
    input logic                         running,
    input logic      [            15:0] drain,
    input vcode_t                       guard,
    input vf_table_t                    vf
);

  // --------------------------------------------------------------------------
  // Reference table lookups
  // --------------------------------------------------------------------------
  function automatic fcode_t fmax_at(input vcode_t code);
    fcode_t result;
    result = '0;
    for (int j = 0; j < VF_ENTRIES; j++) begin
      if (({1'b0, vf[j].vcode} + {1'b0, guard}) <= {1'b0, code}) begin
        result = vf[j].fcode;
      end
    end
    return result;
  endfunction

  vcode_t compute_floor;
  fcode_t fmax_floor_ref;
  fcode_t fmax_command_ref;
  logic   held_fit_command;

  always_comb begin
    compute_floor = vcode_ack[RAIL_COMPUTE];
    if (rail_busy[RAIL_COMPUTE] && (vcode_out[RAIL_COMPUTE] < vcode_ack[RAIL_COMPUTE])) begin
      compute_floor = vcode_out[RAIL_COMPUTE];
    end
    fmax_floor_ref   = fmax_at(compute_floor);
    fmax_command_ref = fmax_at(reg_vcode[RAIL_COMPUTE]);
    held_fit_command = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (fcode_held[c] > fmax_command_ref) begin
        held_fit_command = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Edges out of reset
  // --------------------------------------------------------------------------
  // The attempt at the edge that releases reset is not disabled. Checks that
  // look back need past_valid, and checks that look ahead need rst_n in their
  // first cycle, because a reset edge clears what they would see.
  logic past_valid;

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(past_valid)
  );

  // --------------------------------------------------------------------------
  // Clock handshakes
  // --------------------------------------------------------------------------
  // An acknowledge counts once freq_ack has been low during the request
  logic [NUM_CLUSTERS-1:0] ack_armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_armed_q <= '0;
    end else begin
      ack_armed_q <= freq_req & (ack_armed_q | ~freq_ack);
    end
  end

  // --------------------------------------------------------------------------
  // VCO code seen from the pins
  // --------------------------------------------------------------------------
  // The VCO code is known, pinned or unknown as the pins have moved it since
  // the last enable, and every new request's effective code must be the one
  // that state gives.
  typedef enum logic [1:0] {
    VCO_UNKNOWN = 2'd0,
    VCO_PINNED  = 2'd1,
    VCO_KNOWN   = 2'd2
  } vco_state_e;

  vco_state_e [NUM_CLUSTERS-1:0] vco_state_q;
  fcode_t     [NUM_CLUSTERS-1:0] vco_code_q;
  vco_state_e [NUM_CLUSTERS-1:0] request_sets_q;
  logic       [NUM_CLUSTERS-1:0] request_hop_q;
  logic       [NUM_CLUSTERS-1:0] req_prev_q;

  function automatic logic near_pin(input fcode_t code, input fcode_t pin);
    logic near;
    near = code == pin;
    for (int k = 1; k <= MAX_HOP_SHIFT; k++) begin
      near |= (code == (pin >> k)) || ((code >> k) == pin);
    end
    return near;
  endfunction

  // Effective code of a request, whether it hops, and the VCO state its
  // acknowledge leaves when it does not
  function automatic fcode_t effective(input vco_state_e state, input fcode_t vco,
                                       input fcode_t code, output vco_state_e next,
                                       output logic hop);
    fcode_t result;
    next   = VCO_KNOWN;
    hop    = 1'b0;
    result = code;
    if (state == VCO_KNOWN) begin
      for (int k = MAX_HOP_SHIFT; k >= 0; k--) begin
        if ((vco >> k) == code) begin
          hop    = 1'b1;
          result = fcode_t'((9'(vco) + 9'((1 << k) - 1)) >> k);
        end
      end
    end else if (code < 8'd128 && !(state == VCO_PINNED && !near_pin(code, vco))) begin
      next   = VCO_PINNED;
      result = code + 8'd1;
    end
    return result;
  endfunction

  fcode_t     [NUM_CLUSTERS-1:0] expected_eff;
  vco_state_e [NUM_CLUSTERS-1:0] expected_sets;
  logic       [NUM_CLUSTERS-1:0] expected_hop;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      expected_eff[c] = effective(vco_state_q[c], vco_code_q[c], freq_code[c], expected_sets[c],
                                  expected_hop[c]);
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (!rst_n) begin
        vco_state_q[c]    <= VCO_UNKNOWN;
        vco_code_q[c]     <= '0;
        request_sets_q[c] <= VCO_UNKNOWN;
        request_hop_q[c]  <= 1'b0;
        req_prev_q[c]     <= 1'b0;
      end else begin
        req_prev_q[c] <= freq_req[c];
        if (freq_req[c] && !req_prev_q[c]) begin
          request_sets_q[c] <= expected_sets[c];
          request_hop_q[c]  <= expected_hop[c];
        end
        if (freq_req[c] && freq_ack[c] && ack_armed_q[c]) begin
          if (!request_hop_q[c]) begin
            vco_state_q[c] <= request_sets_q[c];
            vco_code_q[c]  <= freq_code[c];
          end
        end else if (init && !freq_req[c] && !clk_fault[c]) begin
          vco_state_q[c] <= VCO_UNKNOWN;
        end
      end
    end
  end

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    a_code_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && freq_req[c] |=> (!freq_req[c] || $stable(
        freq_code[c]
    )))
    else $error("cluster %0d: freq_code changed while freq_req high", c);

    a_req_holds_for_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (freq_req[c] && !freq_ack[c]) |=> freq_req[c])
    else $error("cluster %0d: freq_req fell without freq_ack", c);

    a_no_req_while_ack :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (!freq_req[c] && freq_ack[c]) |=> !freq_req[c])
    else $error("cluster %0d: freq_req rose while freq_ack high", c);

    a_raise_fits_floor :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && ($rose(
        freq_req[c]
    ) && (freq_code[c] > fcode_ack[c])) |-> (req_eff[c] <= $past(
        fmax_floor_ref
    )))
    else
      $error(
          "cluster %0d: increase to %0d above the table at the compute floor",
          c,
          $sampled(
              req_eff[c]
          )
      );

    a_request_effective :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && freq_req[c] && !req_prev_q[c] |-> (req_eff[c] == expected_eff[c]))
    else
      $error(
          "cluster %0d: request for %0d has effective code %0d, expected %0d",
          c,
          $sampled(
              freq_code[c]
          ),
          $sampled(
              req_eff[c]
          ),
          $sampled(
              expected_eff[c]
          )
      );

    c_pinned_relock :
    cover property (@(posedge clk) disable iff (!rst_n)
      freq_req[c] && !req_prev_q[c] && (vco_state_q[c] == VCO_PINNED) &&
        (expected_sets[c] == VCO_KNOWN) && (freq_code[c] != vco_code_q[c] - 8'd1));

    a_fault_no_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (clk_fault[c] && !freq_req[c]) |=> !freq_req[c])
    else $error("cluster %0d: request issued with a clock fault", c);

    a_ack_completes :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (freq_req[c] && freq_ack[c] && ack_armed_q[c]) |=> (!freq_req[c] && (fcode_ack[c] == $past(
        freq_code[c]
    ))))
    else $error("cluster %0d: acknowledge of %0d not taken", c, $sampled($past(freq_code[c])));

    a_first_cycle_ack_ignored :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && $rose(freq_req[c]) && freq_ack[c] |=> freq_req[c] && $stable(fcode_ack[c]))
    else $error("cluster %0d: acknowledge taken in the first cycle of a request", c);

    // Only a faulted channel's own transfer completes during the quiet period
    a_quiet_codes_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (quiet && !(freq_req[c] && clk_fault[c])) |=> $stable(
        fcode_ack[c]
    ))
    else $error("cluster %0d: FCODE_ACK moved during the quiet period", c);

    a_init_keeps_faulted :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && (init && clk_fault[c] && !freq_req[c]) |=> $stable(
        fcode_ack[c]
    ))
    else $error("cluster %0d: faulted cluster reset by the enable", c);

    c_quiet_fault_ack :
    cover property (@(posedge clk) disable iff (!rst_n) quiet && freq_req[c] && freq_ack[c]);

    a_quiet_no_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && quiet && !freq_req[c] |=> !freq_req[c])
    else $error("cluster %0d: request issued during the quiet period", c);

    c_hop_request :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        freq_req[c]
    ) && (req_eff[c] != freq_code[c]) && (freq_code[c] < fcode_ack[c]));

    c_clock_fault :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(clk_fault[c]));

    c_bridge :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(bridge_req[c]));
  end

  // --------------------------------------------------------------------------
  // Regulator commands
  // --------------------------------------------------------------------------
  // Unanswered commands and the cycles since the last command or answer are
  // counted here from the pins, independently of the rail controller. The
  // count is dropped once the drain time has passed, as the rail does. The
  // drain time is the DRAIN in force at the last command or answer, and a
  // later commit leaves it unchanged.
  localparam int unsigned SINCE_W = 22;

  logic   [NUM_RAILS-1:0][ISSUE_CNT_W-1:0] shadow_issued_q;
  logic   [NUM_RAILS-1:0][    SINCE_W-1:0] since_q;
  logic   [NUM_RAILS-1:0][    SINCE_W-1:0] drain_cycles_q;
  vcode_t [NUM_RAILS-1:0]                  last_code_q;
  logic   [         15:0]                  drain_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else begin
      drain_q <= drain;
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (!rst_n || quiet) begin
        shadow_issued_q[r] <= '0;
      end else if (reg_cmd_valid[r] && !(reg_ack[r] && (shadow_issued_q[r] != '0))) begin
        shadow_issued_q[r] <= shadow_issued_q[r] + 1'b1;
      end else if (!reg_cmd_valid[r] && reg_ack[r] && (shadow_issued_q[r] != '0)) begin
        shadow_issued_q[r] <= shadow_issued_q[r] - 1'b1;
      end else if (since_q[r] >= drain_cycles_q[r]) begin
        shadow_issued_q[r] <= '0;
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

        // A command was decided in the cycle before, under that DRAIN
        if (reg_cmd_valid[r]) begin
          drain_cycles_q[r] <= SINCE_W'(drain_q) << 4;
          last_code_q[r]    <= reg_vcode[r];
        end else if (reg_ack[r]) begin
          drain_cycles_q[r] <= SINCE_W'(drain) << 4;
        end
      end
    end
  end

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    a_cmd_one_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && reg_cmd_valid[r] |=> !reg_cmd_valid[r])
    else $error("rail %0d: reg_cmd_valid high for two cycles", r);

    a_one_code_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
      (reg_cmd_valid[r] && (reg_vcode[r] != last_code_q[r]))
        |-> ((shadow_issued_q[r] == '0) || (since_q[r] >= drain_cycles_q[r])))
    else
      $error(
          "rail %0d: new code %0d with %0d commands unanswered",
          r,
          $sampled(
              reg_vcode[r]
          ),
          $sampled(
              shadow_issued_q[r]
          )
      );

    a_quiet_no_command :
    assert property (@(posedge clk) disable iff (!rst_n) rst_n && quiet |=> !reg_cmd_valid[r])
    else $error("rail %0d: command issued during the quiet period", r);

    // A fresh command has nothing else outstanding, so an acknowledge in its
    // own cycle is no answer
    a_cmd_cycle_ack_ignored :
    assert property (@(posedge clk) disable iff (!rst_n)
      past_valid && reg_cmd_valid[r] && !$past(rail_busy[r]) && reg_ack[r] && !quiet && !init
        |=> rail_busy[r] && $stable(vcode_ack[r]))
    else $error("rail %0d: acknowledge taken in the command's own cycle", r);

    c_retry :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && reg_cmd_valid[r] && $past(
        rail_busy[r]
    ));
  end

  // --------------------------------------------------------------------------
  // Start-up
  // --------------------------------------------------------------------------
  // RUNNING follows eight consecutive cycles at the safe point
  localparam int unsigned SETTLE_CYCLES = 8;

  logic [SETTLE_CYCLES-1:0] reached_history_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_history_q <= '0;
    end else begin
      reached_history_q <= {reached_history_q[SETTLE_CYCLES-2:0], safe_reached};
    end
  end

  a_running_settled :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
      running
  ) |-> (&reached_history_q))
  else $error("RUNNING set without %0d cycles at the safe point", SETTLE_CYCLES);

  // --------------------------------------------------------------------------
  // Compute lowering
  // --------------------------------------------------------------------------
  a_lower_fits_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (reg_cmd_valid[RAIL_COMPUTE] && (reg_vcode[RAIL_COMPUTE] < vcode_ack[RAIL_COMPUTE]))
      |-> held_fit_command)
  else
    $error(
        "compute rail lowered to %0d above a held cluster code", $sampled(reg_vcode[RAIL_COMPUTE])
    );

  c_compute_lowering :
  cover property (@(posedge clk) disable iff (!rst_n)
    reg_cmd_valid[RAIL_COMPUTE] && (reg_vcode[RAIL_COMPUTE] < vcode_ack[RAIL_COMPUTE]));

endmodule

bind lyr_dvfs lyr_dvfs_sva u_dvfs_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .freq_code    (freq_code),
    .freq_req     (freq_req),
    .freq_ack     (freq_ack),
    .reg_cmd_valid(reg_cmd_valid),
    .reg_vcode    (reg_vcode),
    .reg_ack      (reg_ack),
    .fcode_ack    (fcode_ack),
    .fcode_held   (fcode_held),
    .req_eff      (req_eff),
    .clk_fault    (clk_fault),
    .bridge_req   (bridge_req),
    .vcode_ack    (vcode_ack),
    .vcode_out    (vcode_out),
    .rail_busy    (rail_busy),
    .quiet        (quiet),
    .init         (init_active),
    .safe_reached (safe_reached),
    .running      (running),
    .drain        (cfg.dvfs_cfg.reg_drain),
    .guard        (guard_c),
    .vf           (cfg.vf[RAIL_COMPUTE])
);
