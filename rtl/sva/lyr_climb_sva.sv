// ============================================================================
// lyr_climb_sva.sv : climber checks and register enable census
// ============================================================================

module lyr_climb_sva
  import lyr_pkg::*;
#(
    parameter int unsigned TOP_GROUPS    = 24,
    parameter int unsigned MEAS_GROUPS   = 14,
    parameter int unsigned SEQ_GROUPS    = 6,
    parameter int unsigned GRAD_GROUPS   = 5,
    parameter int unsigned BUDGET_GROUPS = 69,
    parameter int unsigned PAIR_GROUPS   = 7,
    parameter int unsigned MUL_W         = 16
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic                           run_now,
    input logic                           run_q,
    input logic                           pair_tick,
    input logic                           epoch_tick,
    input logic                           busy,
    input logic                           last,
    input logic                           window,
    input logic                           settle_hit,
    input logic                           pair_open,
    input logic                           pair_active,
    input fcode_t [NUM_CLUSTERS-1:0]      request,
    input fcode_t [NUM_CLUSTERS-1:0]      grant,
    input fcode_t [NUM_CLUSTERS-1:0]      code_up,
    input fcode_t [NUM_CLUSTERS-1:0]      code_down,
    input fcode_t [NUM_CLUSTERS-1:0]      base,
    input step_t  [NUM_CLUSTERS-1:0]      step,
    input logic   [NUM_CLUSTERS-1:0][1:0] dir,
    input logic   [NUM_CLUSTERS-1:0]      sign,
    input fcode_t                         f_lo,
    input fcode_t [NUM_CLUSTERS-1:0]      f_hi,
    input logic                           irq,
    input count_t                         discards,
    input count_t                         pairs,
    input logic                           ev_valid,
    input logic   [             7:0]      ev_code,
    input logic                           est_req,
    input logic                           est_wait,
    input logic   [             3:0]      chosen,
    input logic                           price_valid,
    input logic   [NUM_CLUSTERS-1:0]      kept,
    input logic                           take_up,
    input logic   [            15:0]      rail_ask,

    // Shared multiplier requests
    input logic             phase_on,
    input logic             grad_mul_en,
    input logic             budget_mul_en,
    input logic [MUL_W-1:0] budget_mul_x,
    input logic [MUL_W-1:0] budget_mul_y,

    // Register group enables
    input logic [   TOP_GROUPS-1:0] top_en,
    input logic [  MEAS_GROUPS-1:0] meas_en,
    input logic [   SEQ_GROUPS-1:0] seq_en,
    input logic [  GRAD_GROUPS-1:0] grad_en,
    input logic [BUDGET_GROUPS-1:0] budget_en,
    input logic [  PAIR_GROUPS-1:0] pair_en,
    input logic [              4:0] phase_state,
    input logic [              5:0] grad_state
);

  // ==========================================================================
  // Register groups
  // ==========================================================================
  // The widths below add up to every flop of lyr_climb and its submodules.
  // Synthesis compares its flop count with GROUP_TOTAL, so a register added to
  // the unit must be added here too. Each list follows the bit order of its
  // enable vector, least significant first. The pair-end passes enable one
  // group per slot, decoded here from the same slot registers as in the unit.
  localparam int unsigned W_EVENT = $bits(event_t);

  // verilog_format: off
  // run, pair open, commit, skipped, µs count, settle, rail flag, rail code,
  // LFSR, codes, requests 0 to 7, status, pairs, discards, interrupt, event,
  // price strobe
  localparam int unsigned TOP_W[TOP_GROUPS] = '{
      1, 1, 1, NUM_CLUSTERS, 11, 3, 1, VCODE_W, 16, NUM_CLUSTERS * (1 + 2 * FCODE_W),
      FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W, FCODE_W,
      NUM_CLUSTERS + 1, COUNT_W, COUNT_W, 1, W_EVENT, 1
  };

  // take, seen, sample, add flag, low sums, high sums, carry, carry flag,
  // power flag, power samples, power sums of the two halves
  localparam int unsigned MEAS_W[MEAS_GROUPS] = '{
      NUM_CLUSTERS * WORK_W, 3, 2 * NUM_CLUSTERS * WORK_W, 2,
      NUM_CLUSTERS * WORK_W, NUM_CLUSTERS * WORK_W,
      NUM_CLUSTERS * (WORK_SUM_W - WORK_W), NUM_CLUSTERS * (WORK_SUM_W - WORK_W),
      NUM_CLUSTERS, 2, 2, (NUM_CLUSTERS + 1) * PWR_W + SAMPLE_W,
      NUM_CLUSTERS * 32 + 32 + COUNT_W + SAMPLE_W + COUNT_W,
      NUM_CLUSTERS * 32 + 32 + COUNT_W + SAMPLE_W + COUNT_W
  };

  // busy, count and pass decode, pair flags, multiplier digit words (four
  // digits, a 19-bit sum and carry each), their flag, product
  localparam int unsigned SEQ_W[SEQ_GROUPS] = '{1, 26, 3 + NUM_CLUSTERS, 4 * 2 * 19, 1, 32};

  // low limit, entry top and ceilings, λ, cluster state with the knee floors,
  // their throughputs and valid bits, top flag and cluster limits, cluster tops
  localparam int unsigned GRAD_W_LIST[GRAD_GROUPS] = '{
      2 * FCODE_W + NUM_CLUSTERS * FCODE_W, LAMBDA_W,
      1096 + NUM_CLUSTERS * FCODE_W + NUM_CLUSTERS * (WORK_SUM_W + 2),
      1 + NUM_CLUSTERS * FCODE_W, NUM_CLUSTERS * FCODE_W
  };

  // room of the windows, held codes and other values of the pair tick,
  // second-cycle flag, smallest room and pair floor, set-up, wait, slots,
  // full-step targets, their top,
  // entry needed, request, members, estimates, rail difference, mean, rail
  // cost, allowed, latest, weight, headroom, gain, compare, λ tests, crossing
  // decision, clamp and held poorer set, level target, rise flag, level top,
  // level sum, level entry, level left, level rest, rest product, chosen
  // level, spread sums,
  // spread, spread times δ, level decode, crossing product decode, level
  // select, full-step cost, asks, largest ask and headroom for λ, current
  // limit and latest current times n, current room, room times voltage,
  // current term, pair's mean current and present current times n, then the
  // crossing's operands and tag, the tag's two later stages, positive and
  // negative gain sums, cost, scale, scaled gain and cost, first ranking
  // product, match winners, band product, G_T product, low part of the
  // poorer test, headroom less the rail step, fit room, the running largest
  // ask, poorer flags and the crossing members
  localparam int unsigned BUDGET_W[BUDGET_GROUPS] = '{
      117 + 8 * FCODE_W + 3 * SAMPLE_W + GAIN_W + 1, 1, 16 + FCODE_W, 4, 12, 9, NUM_CLUSTERS * FCODE_W, FCODE_W, VF_IDX_W, 17, 27, 37, 49, 32,
      16, 32, 32, 64, 67, 28, 30, 2, 73 + NUM_CLUSTERS, 31, 1, FCODE_W, 28, 9 + VCODE_W, 34, 16, 32, 33, 36, 16, 20,
      8, 7, 43, 28, 3 * PWR_W + 7, SAMPLE_W + COUNT_W, SAMPLE_W + COUNT_W, 16, 16, 16,
      SAMPLE_W + COUNT_W, SAMPLE_W + COUNT_W,
      2 * MUL_W + 18, 2 * 18, 26, 26, 27, 4, 2 * MUL_W, 32, 7 * 3, 32, 33, 39, 35,
      28, 24, 1 + NUM_CLUSTERS, NUM_CLUSTERS * (1 + FCODE_W), 16, 16, 16, 7, 34
  };

  // steps at the chosen level, new bases, new top, new entry, entry edges,
  // pair codes, pair start
  localparam int unsigned PAIR_W[PAIR_GROUPS] = '{
      131, NUM_CLUSTERS * FCODE_W, 9, 5, 20, 2 * NUM_CLUSTERS * FCODE_W, 79
  };

  localparam int unsigned PHASE_GROUPS = 11;
  localparam int unsigned SLOT_GROUPS  = 27;

  // Phase pass: staged sums (0), 1, 2, 3, 4, 7, 8, 11, 12, the test bits and
  // the flags (15)
  localparam int PHASE_SLOT[PHASE_GROUPS] = '{0, 1, 2, 3, 4, 7, 8, 11, 12, -1, 15};
  localparam int unsigned PHASE_W[PHASE_GROUPS] = '{
      2 * WORK_SUM_W, 33, 17 + 6, 2 * 15 + 6, 2 * 15 + 2 * FCODE_W, 16, 32, 16, 32, 4,
      2 * NUM_CLUSTERS
  };

  // Gradient pass, one group per slot that writes. Slots 18, 19, 20 and 23
  // also hold the knee floor operands, half products, chunk differences
  // and verdict. The group after them is the knee carry, and the last one
  // the floor terms of slot 26.
  localparam int GRAD_SLOT[SLOT_GROUPS] = '{
      0, 1, 2, 3, 4, 5, 6, 7, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 21, 22, 23, 26, 27, 19, 20,
      -1, 26
  };
  localparam int unsigned SLOT_W_LIST[SLOT_GROUPS] = '{
      160, 116, 73, 112, 54, 97, 67, 50, 33, 67, 35, 33, 33, 67, 33, 68, 101,
      13 + 2 * FCODE_W + 1 + WORK_SUM_W + 1, 1, 18, 24 + 1, FCODE_W, 1,
      4 * (FCODE_W / 2 + 13) * 3 + 4 * (FCODE_W / 2 + 10), 2 * 22 + 19, 10, 1 + 2 * FCODE_W
  };
  // verilog_format: on

  function automatic int unsigned group_total();
    int unsigned sum = 0;
    for (int g = 0; g < TOP_GROUPS; g++) sum += TOP_W[g];
    for (int g = 0; g < MEAS_GROUPS; g++) sum += MEAS_W[g];
    for (int g = 0; g < SEQ_GROUPS; g++) sum += SEQ_W[g];
    for (int g = 0; g < GRAD_GROUPS; g++) sum += GRAD_W_LIST[g];
    for (int g = 0; g < BUDGET_GROUPS; g++) sum += BUDGET_W[g];
    for (int g = 0; g < PAIR_GROUPS; g++) sum += PAIR_W[g];
    for (int g = 0; g < PHASE_GROUPS; g++) sum += PHASE_W[g];
    for (int g = 0; g < SLOT_GROUPS; g++) sum += SLOT_W_LIST[g];
    return sum;
  endfunction

  localparam int unsigned GROUP_TOTAL = group_total();

  logic [PHASE_GROUPS-1:0] phase_en;
  logic [ SLOT_GROUPS-1:0] slot_en;

  always_comb begin
    for (int g = 0; g < PHASE_GROUPS; g++) begin
      phase_en[g] = phase_state[4] && (int'(phase_state[3:0]) == PHASE_SLOT[g]);
    end
    // The test bits are written in four slots
    phase_en[9] = phase_state[4] && ((phase_state[3:0] == 4'd6) || (phase_state[3:0] == 4'd9) ||
                                     (phase_state[3:0] == 4'd10) || (phase_state[3:0] == 4'd14));
    for (int g = 0; g < SLOT_GROUPS; g++) begin
      slot_en[g] = grad_state[5] && (int'(grad_state[4:0]) == GRAD_SLOT[g]);
    end
    // The move is written in two slots, the second for the knee floor
    slot_en[21] = grad_state[5] && ((grad_state[4:0] == 5'd26) || (grad_state[4:0] == 5'd27));
    // The knee carry is written in slots 20 to 22
    slot_en[25] = grad_state[5] && (grad_state[4:0] >= 5'd20) && (grad_state[4:0] <= 5'd22);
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
    for (int g = 0; g < TOP_GROUPS; g++) if (!top_en[g]) low_now += TOP_W[g];
    for (int g = 0; g < MEAS_GROUPS; g++) if (!meas_en[g]) low_now += MEAS_W[g];
    for (int g = 0; g < SEQ_GROUPS; g++) if (!seq_en[g]) low_now += SEQ_W[g];
    for (int g = 0; g < GRAD_GROUPS; g++) if (!grad_en[g]) low_now += GRAD_W_LIST[g];
    for (int g = 0; g < BUDGET_GROUPS; g++) if (!budget_en[g]) low_now += BUDGET_W[g];
    for (int g = 0; g < PAIR_GROUPS; g++) if (!pair_en[g]) low_now += PAIR_W[g];
    for (int g = 0; g < PHASE_GROUPS; g++) if (!phase_en[g]) low_now += PHASE_W[g];
    for (int g = 0; g < SLOT_GROUPS; g++) if (!slot_en[g]) low_now += SLOT_W_LIST[g];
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
  logic en_mul;
  logic en_operand;
  logic en_state;
  logic en_codes;
  logic en_lfsr;

  assign en_mul     = seq_en[5];
  assign en_operand = seq_en[3];
  assign en_state   = grad_en[2];
  assign en_codes   = top_en[9];
  assign en_lfsr    = top_en[8];

  // The attempt at the edge that releases reset is not disabled. Checks that
  // look back need past_valid, and checks that look ahead need rst_n in their
  // first cycle, because a reset edge clears what they would see.
  logic past_valid;

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(past_valid)
  );

  // Idle: the datapath holds its enables low
  a_idle_enables_low :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!run_now && !run_q && !busy) |->
      !(meas_en[0] || meas_en[2] || meas_en[11] || (meas_en[5:4] != '0) ||
        (meas_en[13:12] != '0) || en_mul || en_state || grad_en[0] || en_codes || en_lfsr ||
        (budget_en[34:6] != '0) || (budget_en[BUDGET_GROUPS-1:47] != '0) ||
        (pair_en[5:0] != '0)))
  else $error("climber datapath enable high while idle");

  a_idle_request_follows :
  assert property (@(posedge clk) disable iff (!rst_n) ($past(
      rst_n
  ) && $past(
      !run_now
  )) |-> (request == $past(
      grant
  )))
  else $error("idle request does not follow the grant");

  a_schedule_ends :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && last |=> !busy)
  else $error("pair-end computation still busy after its last cycle");

  // Epochs shorter than the computation are outside the operating range
  a_epoch_covers_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) (run_q && epoch_tick) |-> !busy)
  else $error("epoch tick during the pair-end computation, epoch too short");

  a_window_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> !window)
  else $error("measurement window open during the pair-end computation");

  a_settle_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) settle_hit |-> (!busy && pair_open))
  else $error("settle point during the computation or outside a pair");

  a_mul_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) (en_operand || en_mul) |-> busy)
  else $error("multiplier enabled outside the pair-end computation");

  // A stop gates the operands, so its cycle is left out
  a_operand_slots :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((grad_state == {1'b1, 5'd19}) || (grad_state == {1'b1, 5'd24})) && !(run_q && !run_now)
      |-> en_operand)
  else $error("multiplier operands not taken in an operand slot of the gradient pass");

  // The multiplier ORs the budget operands into the gradient ones, which
  // holds only while the budget drives zeros outside its own slots
  a_budget_operands_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    !budget_mul_en |-> ((budget_mul_x == '0) && (budget_mul_y == '0)))
  else $error("budget multiplier operands not zero outside its slots");

  a_budget_slots_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    budget_mul_en |-> (!grad_mul_en && !phase_on))
  else $error("budget multiplier slot meets the gradient or phase pass");

  a_estimate_request_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && est_req |=> (!est_req && (est_wait || !busy)))
  else $error("estimate request not a single pulse followed by the wait");

  a_estimate_request_in_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) est_req |-> busy)
  else $error("estimate request outside the pair-end computation");

  a_level_range :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> (chosen <= 4'd8))
  else $error("budget level %0d out of range", chosen);

  // λ moves only on a pair that updated some cluster's gradients
  a_price_needs_kept :
  assert property (@(posedge clk) disable iff (!rst_n) price_valid |-> (kept != '0))
  else $error("price strobe after a pair that kept no cluster");

  // A refused crossing, for its λ test or its fit, asks no rail change
  a_refused_asks_no_rail :
  assert property (@(posedge clk) disable iff (!rst_n) !take_up |-> (rail_ask == '0))
  else $error("rail change asked for a crossing that was not taken");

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
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        pair_open
    ) |-> ((code_down[c] >= f_lo) && (code_up[c] <= max_fcode(
        f_hi[c], f_lo
    ))))
    else
      $error(
          "cluster %0d pair codes %0d/%0d outside [%0d, %0d]",
          c,
          code_down[c],
          code_up[c],
          f_lo,
          f_hi[c]
      );

    a_plus_request :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        pair_open
    ) |-> (request[c] == (sign[c] ? code_up[c] : code_down[c])))
    else $error("cluster %0d + epoch request does not follow its sign", c);

    a_step_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n) pair_active |-> (step[c] != '0))
    else $error("cluster %0d step size 0 while climbing", c);

    a_dir_code :
    assert property (@(posedge clk) disable iff (!rst_n) dir[c] != 2'b10)
    else $error("cluster %0d direction code 10", c);

    a_base_in_limits :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        pair_open
    ) |-> ((base[c] >= f_lo) && (base[c] <= max_fcode(
        f_hi[c], f_lo
    ))))
    else $error("cluster %0d base %0d outside [%0d, %0d]", c, base[c], f_lo, f_hi[c]);
  end : g_cluster

  a_discard_irq_counts :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && irq |=> ((discards == $past(
      discards
  ) + 16'd1) || (discards == 16'hFFFF)))
  else $error("PAIR_DISCARD interrupt without a count");

  a_discards_at_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (discards != $past(
      discards
  )) |-> $past(
      last
  ))
  else $error("PAIR_DISCARD counted outside a pair end");

  a_pairs_at_pair_end :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (pairs != $past(
      pairs
  )) |-> $past(
      last
  ))
  else $error("CLIMB_PAIRS counted outside a pair end");

  a_event_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && ev_valid |=> !ev_valid)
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
  cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(run_q));

  c_stop_in_schedule :
  cover property (@(posedge clk) disable iff (!rst_n) busy && !run_now);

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
    .clk(clk),
    .rst_n(rst_n),
    .run_now(run_now),
    .run_q(run_q),
    .pair_tick(pair_tick),
    .epoch_tick(tick.epoch_tick),
    .busy(busy),
    .last(last),
    .window(window_q),
    .settle_hit(settle_hit),
    .pair_open(pair_open_q),
    .pair_active(pair_active_q),
    .request(request_q),
    .grant(grant.grant),
    .code_up(code_up_q),
    .code_down(code_down_q),
    .base(base),
    .step(step),
    .dir(u_grad.u_step.dir_q),
    .sign(sign_q),
    .f_lo(f_lo),
    .f_hi(f_hi),
    .irq(irq_q),
    .discards(discards_q),
    .pairs(pairs_q),
    .ev_valid(ev_q.valid),
    .ev_code(ev_q.code),
    .est_req(u_budget.u_cross.u_target.est_req_q),
    .est_wait(u_budget.wait_q),
    .chosen(chosen),
    .price_valid(price_valid_q),
    .kept(kept),
    .take_up(u_budget.take_up_q),
    .rail_ask(u_budget.rail_ask),
    .phase_on(u_seq.phase_on),
    .grad_mul_en(grad_mul_en),
    .budget_mul_en(budget_mul_en),
    .budget_mul_x(budget_mul_x),
    .budget_mul_y(budget_mul_y),
    .top_en({
      en_price_valid,
      u_status.en_event,
      u_status.en_irq,
      u_status.en_discards,
      u_status.en_pairs,
      u_status.en_status,
      en_request,
      en_codes,
      en_lfsr,
      u_settle.en_rail_code,
      u_settle.en_rail_off,
      u_settle.en_settle,
      u_settle.en_us_count,
      u_settle.en_skip,
      u_settle.en_commit_flag,
      u_settle.en_pair_open,
      en_run
    }),
    .meas_en({
      u_meas.en_pwr_sum,
      u_meas.en_pwr,
      u_meas.en_pwr_flag,
      u_meas.en_carry_flag,
      u_meas.en_carry,
      u_meas.en_high,
      u_meas.en_low,
      u_meas.en_add_flag,
      u_meas.en_sample,
      u_meas.en_seen,
      u_meas.en_take
    }),
    .seq_en({
      u_seq.en_mul,
      u_seq.en_operand_flag,
      u_seq.en_operand,
      u_seq.en_latch,
      u_seq.en_count,
      u_seq.en_busy
    }),
    .grad_en({
      u_grad.en_cap, u_grad.en_cap_flag, u_grad.u_step.en_state, u_grad.en_lambda, u_grad.en_limits
    }),
    .budget_en({
      u_budget.u_cross.u_fit.en_limit,
      u_budget.u_headroom.en_exponent,
      u_budget.u_headroom.en_scale,
      u_budget.u_headroom.en_cross_room,
      u_budget.u_headroom.en_allowance,
      u_budget.u_cross.u_target.en_over,
      u_budget.u_cross.u_fit.en_high,
      u_budget.en_ask_top,
      u_budget.u_cross.u_fit.en_room_sum,
      u_budget.u_cross.u_fit.en_spare,
      u_budget.u_cross.u_fit.en_low,
      u_budget.u_cross.u_fit.en_left,
      u_budget.u_cross.u_fit.en_band,
      u_budget.u_cross.u_fit.en_rank,
      u_budget.u_cross.u_fit.en_rank_first,
      u_budget.u_cross.en_scale,
      u_budget.u_cross.en_norm,
      u_budget.u_cross.en_cost,
      u_budget.u_cross.en_gain_neg,
      u_budget.u_cross.en_gain_pos,
      u_budget.u_cross.en_tag,
      u_budget.u_cross.en_operand,
      u_budget.u_headroom.en_current_present,
      u_budget.u_headroom.en_current_pair,
      u_budget.u_headroom.en_current_term,
      u_budget.u_headroom.en_volt_room,
      u_budget.u_headroom.en_current_room,
      u_budget.u_headroom.en_latest_n,
      u_budget.u_headroom.en_limit_n,
      u_budget.en_price,
      u_budget.u_level.en_full_sum,
      u_budget.u_level.en_level_select,
      u_budget.u_cross.en_decode,
      u_budget.u_level.en_decode,
      u_budget.u_delta.en_spread_delta,
      u_budget.u_delta.en_spread,
      u_budget.u_delta.en_spread_sum,
      u_budget.u_level.en_found,
      u_budget.u_level.en_rest_product,
      u_budget.u_level.en_level_rest,
      u_budget.u_level.en_level_left,
      u_budget.u_level.en_level_entry,
      u_budget.u_level.en_level_sum,
      u_budget.u_level.en_level_top,
      u_budget.u_level.en_any_rise,
      u_budget.u_level.en_level_target,
      u_budget.u_cross.en_clamp,
      u_budget.u_cross.en_decide,
      u_budget.u_cross.en_compare,
      u_budget.u_cross.en_gain,
      u_budget.u_headroom.en_head,
      u_budget.u_headroom.en_weight,
      u_budget.u_headroom.en_latest,
      u_budget.u_headroom.en_allowed,
      u_budget.u_headroom.en_rail_cost,
      u_budget.u_headroom.en_mean,
      u_budget.u_headroom.en_diff,
      u_budget.u_headroom.en_rail,
      u_budget.u_cross.u_target.en_members,
      u_budget.u_cross.u_target.en_est,
      u_budget.u_cross.u_target.en_cand,
      u_budget.u_cross.u_target.en_top0,
      u_budget.u_cross.u_target.en_target0,
      u_budget.en_post,
      u_budget.en_wait,
      u_budget.en_prep,
      u_budget.u_tick.en_room,
      u_budget.u_tick.en_first,
      u_budget.u_tick.en_limits
    }),
    .pair_en({
      u_pair.en_pair,
      u_pair.en_codes_next,
      u_pair.en_edges_next,
      u_pair.en_entry_next,
      u_pair.en_top_next,
      u_pair.en_base_next,
      u_pair.en_step_next
    }),
    .phase_state(u_seq.phase_state),
    .grad_state(u_grad.grad_state)
);
