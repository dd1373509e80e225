// ============================================================================
// lyr_climb_sva.sv : climber checks and register enable census
// ============================================================================

module lyr_climb_sva
  import lyr_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                run_now,
    input logic                                run_q,
    input logic                                pair_tick,
    input logic                                epoch_tick,
    input logic                                seq_busy,
    input logic [8:0]                          seq_count,
    input logic                                last,
    input logic                                window,
    input logic                                settle_hit,
    input logic                                pair_open,
    input logic                                pair_active,
    input fcode_t [NUM_CLUSTERS-1:0]           request,
    input fcode_t [NUM_CLUSTERS-1:0]           grant,
    input fcode_t [NUM_CLUSTERS-1:0]           code_up,
    input fcode_t [NUM_CLUSTERS-1:0]           code_down,
    input fcode_t [NUM_CLUSTERS-1:0]           base,
    input step_t  [NUM_CLUSTERS-1:0]           step,
    input logic   [NUM_CLUSTERS-1:0][1:0]      dir,
    input logic   [NUM_CLUSTERS-1:0]           sign,
    input fcode_t                              f_lo,
    input fcode_t [NUM_CLUSTERS-1:0]           f_hi,
    input logic                                irq,
    input count_t                              discards,
    input count_t                              pairs,
    input logic                                ev_valid,
    input logic [7:0]                          ev_code,

    // Register group enables
    input logic                    en_run,
    input logic                    en_pair_open,
    input logic                    en_commit_flag,
    input logic                    en_skip,
    input logic                    en_us_count,
    input logic                    en_settle,
    input logic                    en_lfsr,
    input logic                    en_codes,
    input logic [NUM_CLUSTERS-1:0] en_request,
    input logic                    en_status,
    input logic                    en_pairs,
    input logic                    en_discards,
    input logic                    en_irq,
    input logic                    en_event,
    input logic                    en_take,
    input logic                    en_seen,
    input logic                    en_sample,
    input logic                    en_add_flag,
    input logic [1:0]              en_low,
    input logic [1:0]              en_high,
    input logic                    en_carry,
    input logic                    en_carry_flag,
    input logic                    en_pwr_flag,
    input logic                    en_pwr,
    input logic [1:0]              en_pwr_sum,
    input logic                    en_busy,
    input logic                    en_count,
    input logic                    en_latch,
    input logic                    en_operand,
    input logic                    en_operand_flag,
    input logic                    en_mul,
    input logic [4:0]              phase_state,
    input logic                    en_limits,
    input logic [5:0]              grad_state,
    input logic                    en_state
);

  // ==========================================================================
  // Register groups
  // ==========================================================================
  // The widths below add up to every flop of lyr_climb and its submodules.
  // Synthesis compares its flop count with GROUP_TOTAL, so a register added to
  // the unit must be added here too. The pair-end passes enable one group per
  // slot, decoded here from the same slot registers as in the unit.
  localparam int unsigned NUM_GROUPS = 77;

  // verilog_format: off
  localparam int unsigned PASS_GROUPS = 34;
  localparam int unsigned W_EVENT     = $bits(event_t);
  localparam int unsigned W_STATE     = NUM_CLUSTERS * (FCODE_W + 2 * GRAD_W + CLIMB_STEP_W + 2 +
                                                        (WORK_SUM_W + 1) + FCODE_W + 1);
  // verilog_format: on

  // Groups with their own enable: lyr_climb, lyr_climb_meas, lyr_climb_seq,
  // then the limits and state of lyr_climb_grad
  localparam int unsigned FIXED_W[NUM_GROUPS-PASS_GROUPS] = '{
      1, 1, 1, NUM_CLUSTERS, 11, 3, 16, NUM_CLUSTERS * (1 + 2 * FCODE_W),
      FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W,
      NUM_CLUSTERS + 1, COUNT_W, COUNT_W, 1, W_EVENT,
      NUM_CLUSTERS * WORK_W, 3, 2 * NUM_CLUSTERS * WORK_W, 2,
      NUM_CLUSTERS * WORK_W, NUM_CLUSTERS * WORK_W,
      NUM_CLUSTERS * (WORK_SUM_W - WORK_W), NUM_CLUSTERS * (WORK_SUM_W - WORK_W),
      NUM_CLUSTERS, 2, 2, (NUM_CLUSTERS + 1) * PWR_W, (NUM_CLUSTERS + 1) * 32,
      (NUM_CLUSTERS + 1) * 32,
      1, 9 + 8 + 9, 3 + NUM_CLUSTERS, 32, 1, 32,
      FCODE_W + 2 * NUM_CLUSTERS * FCODE_W + 1, W_STATE
  };

  // Slot groups: phase pass slot, gradient pass slot (or -1), and width
  localparam int PASS_SLOT[PASS_GROUPS] = '{
      // phase pass: 1, 2, 3, 4, 7, 8, 11, 12, 15, the test bits (6) and the staged sums (0)
      1, 2, 3, 4, 7, 8, 11, 12, 15, 6, 0,
      -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
      -1
  };

  localparam int GRAD_SLOT[PASS_GROUPS] = '{
      -1, -1, -1, -1, -1, -1, -1, -1, -1, -1, -1,
      1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 21, 22, 23, 26, 27, 0
  };

  localparam int unsigned PASS_W[PASS_GROUPS] = '{
      33, 17 + 6, 2 * 15 + 6, 2 * 15 + 2 * FCODE_W, 16, 32, 16, 32, 2 * NUM_CLUSTERS, 4,
      2 * WORK_SUM_W,
      5 * 33, 17 + 17 + 34 + 6, 34 + 49 + 33 + 15 + 15, 35 + 16 + 6 + 16 + 16,
      16 + 15 + 15 + 17 + 34, 16 + 17 + 34, 16 + 34, 33, 33 + 34, 34 + 1, 33, 33, 33 + 34, 33,
      34 + 34, 34 + 34 + 33, 13, 1, 4, CLIMB_STEP_W + 4, FCODE_W, FCODE_W + 1,
      2 * WORK_SUM_W + 4 * 32 + 1
  };

  function automatic int unsigned group_total();
    int unsigned sum = 0;
    for (int g = 0; g < NUM_GROUPS - PASS_GROUPS; g++) begin
      sum += FIXED_W[g];
    end
    for (int g = 0; g < PASS_GROUPS; g++) begin
      sum += PASS_W[g];
    end
    return sum;
  endfunction

  localparam int unsigned GROUP_TOTAL = group_total();

  logic [NUM_GROUPS-PASS_GROUPS-1:0] fixed_en;
  logic [PASS_GROUPS-1:0]            pass_en;

  assign fixed_en = {
    en_state, en_limits,
    en_mul, en_operand_flag, en_operand, en_latch, en_count, en_busy,
    en_pwr_sum, en_pwr, en_pwr_flag, en_carry_flag, en_carry, en_high, en_low, en_add_flag,
    en_sample, en_seen, en_take,
    en_event, en_irq, en_discards, en_pairs, en_status, en_request,
    en_codes, en_lfsr, en_settle, en_us_count, en_skip, en_commit_flag, en_pair_open, en_run
  };

  always_comb begin
    for (int g = 0; g < PASS_GROUPS; g++) begin
      pass_en[g] = ((PASS_SLOT[g] >= 0) && phase_state[4] &&
                    (int'(phase_state[3:0]) == PASS_SLOT[g])) ||
                   ((GRAD_SLOT[g] >= 0) && grad_state[5] &&
                    (int'(grad_state[4:0]) == GRAD_SLOT[g]));
    end
    // The test bits are written in four slots
    pass_en[9] = phase_state[4] && ((phase_state[3:0] == 4'd6) || (phase_state[3:0] == 4'd9) ||
                                    (phase_state[3:0] == 4'd10) || (phase_state[3:0] == 4'd14));
  end

  // --------------------------------------------------------------------------
  // Enable census
  // --------------------------------------------------------------------------
  bit              measure_en = 1'b0;

  longint unsigned flop_cycles;
  longint unsigned flop_cycles_low;
  longint unsigned measured_cycles;
  int unsigned     low_now;

  always_comb begin
    low_now = 0;
    for (int g = 0; g < NUM_GROUPS - PASS_GROUPS; g++) begin
      if (!fixed_en[g]) begin
        low_now += FIXED_W[g];
      end
    end
    for (int g = 0; g < PASS_GROUPS; g++) begin
      if (!pass_en[g]) begin
        low_now += PASS_W[g];
      end
    end
  end

  lyr_enable_census #(
      .UNIT ("climb"),
      .TOTAL(GROUP_TOTAL)
  ) u_census (
      .clk            (clk),
      .rst_n          (rst_n),
      .measure_en     (measure_en),
      .low_now        (low_now),
      .flop_cycles    (flop_cycles),
      .flop_cycles_low(flop_cycles_low),
      .measured_cycles(measured_cycles)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================
  localparam logic [8:0] COUNT_LAST = 9'd387;

  // Idle: the datapath holds its enables low
  a_idle_enables_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!run_now && !run_q && !seq_busy) |->
      !(en_take || en_sample || en_pwr || (en_low != '0) || (en_pwr_sum != '0) || en_mul ||
        en_state || en_limits || en_codes || en_lfsr))
  else $error("climber datapath enable high while idle");

  a_idle_request_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
    ($past(rst_n) && $past(!run_now)) |-> (request == $past(grant)))
  else $error("idle request does not follow the grant");

  a_schedule_bound :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy |-> (seq_count <= COUNT_LAST))
  else $error("pair-end schedule ran past its last cycle, count %0d", seq_count);

  a_schedule_ends :
  assert property (@(posedge clk) disable iff (!rst_n) last |=> !seq_busy)
  else $error("pair-end schedule still busy after its last cycle");

  // Epochs shorter than the schedule are outside the operating range
  a_epoch_covers_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) (run_q && epoch_tick) |-> !seq_busy)
  else $error("epoch tick during the pair-end computation, epoch shorter than 389 cycles");

  a_window_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) seq_busy |-> !window)
  else $error("measurement window open during the pair-end computation");

  a_settle_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) settle_hit |-> (!seq_busy && pair_open))
  else $error("settle point during the computation or outside a pair");

  a_mul_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) (en_operand || en_mul) |-> seq_busy)
  else $error("multiplier enabled outside the pair-end computation");

  a_operand_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    (grad_state == {1'b1, 5'd19}) || (grad_state == {1'b1, 5'd24}) |-> en_operand)
  else $error("multiplier operands not taken in an operand slot of the gradient pass");

  a_pair_open_active :
  assert property (@(posedge clk) disable iff (!rst_n) pair_open |-> pair_active)
  else $error("pair open without PAIR_ACTIVE");

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    a_request_pair_code :
    assert property (@(posedge clk) disable iff (!rst_n)
      (run_now && pair_open) |-> ((request[c] == code_up[c]) || (request[c] == code_down[c])))
    else $error("cluster %0d request %0d is neither pair code", c, request[c]);

    a_codes_ordered :
    assert property (@(posedge clk) disable iff (!rst_n)
      pair_active |-> (code_up[c] >= code_down[c]))
    else $error("cluster %0d up code %0d below down code %0d", c, code_up[c], code_down[c]);

    a_codes_in_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pair_open) |-> ((code_down[c] >= f_lo) && (code_up[c] <= max_fcode(f_hi[c], f_lo))))
    else $error("cluster %0d pair codes %0d/%0d outside [%0d, %0d]", c, code_down[c], code_up[c],
                f_lo, f_hi[c]);

    a_plus_request :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pair_open) |-> (request[c] == (sign[c] ? code_up[c] : code_down[c])))
    else $error("cluster %0d + epoch request does not follow its sign", c);

    a_step_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) pair_active |-> (step[c] != '0))
    else $error("cluster %0d step size 0 while climbing", c);

    a_dir_code :
    assert property (@(posedge clk) disable iff (!rst_n) dir[c] != 2'b10)
    else $error("cluster %0d direction code 10", c);

    a_base_in_limits :
    assert property (@(posedge clk) disable iff (!rst_n)
      $rose(pair_open) |-> ((base[c] >= f_lo) && (base[c] <= max_fcode(f_hi[c], f_lo))))
    else $error("cluster %0d base %0d outside [%0d, %0d]", c, base[c], f_lo, f_hi[c]);
  end : g_cluster

  a_discard_irq_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    irq |=> ((discards == $past(discards) + 16'd1) || (discards == 16'hFFFF)))
  else $error("PAIR_DISCARD interrupt without a count");

  a_discards_at_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    (discards != $past(discards)) |-> $past(last))
  else $error("PAIR_DISCARD counted outside a pair end");

  a_pairs_at_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n) (pairs != $past(pairs)) |-> $past(last))
  else $error("CLIMB_PAIRS counted outside a pair end");

  a_event_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) ev_valid |=> !ev_valid)
  else $error("climber event valid for two cycles");

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid |-> ((ev_code == EV_PAIR_DISCARD) || (ev_code == EV_PHASE_CHANGE) ||
                  (ev_code == EV_PAIR_SKIP) || (ev_code == EV_CLIMB_START)))
  else $error("climber event code 0x%02h", ev_code);

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_start :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(run_q));

  c_stop_in_schedule :
  cover property (@(posedge clk) disable iff (!rst_n) seq_busy && !run_now);

  c_discard :
  cover property (@(posedge clk) disable iff (!rst_n) irq);

  c_phase_event :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && (ev_code == EV_PHASE_CHANGE));

  c_commit_event :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && (ev_code == EV_PAIR_DISCARD));

  c_skip_event :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && (ev_code == EV_PAIR_SKIP));

  c_pair_tick :
  cover property (@(posedge clk) disable iff (!rst_n) run_q && pair_tick);

endmodule

bind lyr_climb lyr_climb_sva u_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .run_now       (run_now),
    .run_q         (run_q),
    .pair_tick     (pair_tick),
    .epoch_tick    (tick.epoch_tick),
    .seq_busy      (seq_busy),
    .seq_count     (seq_count),
    .last          (last),
    .window        (window_q),
    .settle_hit    (settle_hit),
    .pair_open     (pair_open_q),
    .pair_active   (pair_active_q),
    .request       (request_q),
    .grant         (grant.grant),
    .code_up       (code_up_q),
    .code_down     (code_down_q),
    .base          (base),
    .step          (step),
    .dir           (u_grad.u_step.dir_q),
    .sign          (sign_q),
    .f_lo          (f_lo),
    .f_hi          (f_hi),
    .irq           (irq_q),
    .discards      (discards_q),
    .pairs         (pairs_q),
    .ev_valid      (ev_q.valid),
    .ev_code       (ev_q.code),
    .en_run        (en_run),
    .en_pair_open  (en_pair_open),
    .en_commit_flag(en_commit_flag),
    .en_skip       (en_skip),
    .en_us_count   (en_us_count),
    .en_settle     (en_settle),
    .en_lfsr       (en_lfsr),
    .en_codes      (en_codes),
    .en_request    (en_request),
    .en_status     (en_status),
    .en_pairs      (en_pairs),
    .en_discards   (en_discards),
    .en_irq        (en_irq),
    .en_event      (en_event),
    .en_take        (u_meas.en_take),
    .en_seen        (u_meas.en_seen),
    .en_sample      (u_meas.en_sample),
    .en_add_flag    (u_meas.en_add_flag),
    .en_low         (u_meas.en_low),
    .en_high        (u_meas.en_high),
    .en_carry       (u_meas.en_carry),
    .en_carry_flag  (u_meas.en_carry_flag),
    .en_pwr_flag    (u_meas.en_pwr_flag),
    .en_pwr         (u_meas.en_pwr),
    .en_pwr_sum     (u_meas.en_pwr_sum),
    .en_busy        (u_seq.en_busy),
    .en_count       (u_seq.en_count),
    .en_latch       (u_seq.en_latch),
    .en_operand     (u_seq.en_operand),
    .en_operand_flag(u_seq.en_operand_flag),
    .en_mul         (u_seq.en_mul),
    .phase_state    (u_seq.phase_state),
    .en_limits      (u_grad.en_limits),
    .grad_state     (u_grad.grad_state),
    .en_state       (u_grad.u_step.en_state)
);
