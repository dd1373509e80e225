// ============================================================================
// lyr_proxy_sva.sv : power proxy checks and register enable census
// ============================================================================

module lyr_proxy_sva
  import lyr_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        us_tick,
    input logic    [              7:0] step,
    input logic                        stale,
    input scale_t                      scale_min,
    input scale_t                      scale_max,
    input logic                        rail_est_valid,
    input logic    [NUM_CLUSTERS-1:0]  cluster_valid,
    input scale_t                      scale,
    input logic                        at_min,
    input logic                        at_max,
    input count_t                      overrun_count,
    input logic    [NUM_CLUSTERS-1:0]  overrun,
    input logic                        irq,
    input logic    [              7:0] issue_sources,
    input logic                        est_req,
    input logic                        est_valid,
    input logic                        est_pending,
    input logic                        est_running,

    // Register group enables
    input logic [NUM_CLUSTERS-1:0] en_bank,
    input logic                    en_pending,
    input logic                    en_batch,
    input logic                    en_step,
    input logic                    en_snap,
    input logic                    en_taken,
    input logic                    en_op,
    input logic                    en_tag,
    input logic                    en_part,
    input logic                    en_product,
    input logic                    en_volt,
    input logic                    en_vpoint,
    input logic                    en_q,
    input logic                    en_acc,
    input logic [NUM_CLUSTERS-1:0] en_dyn,
    input logic                    en_tpoint,
    input logic                    en_corner,
    input logic                    en_la,
    input logic                    en_lb,
    input logic                    en_p,
    input logic                    en_leak,
    input logic                    en_carry,
    input logic [NUM_CLUSTERS-1:0] en_est,
    input logic                    en_cluster_valid,
    input logic                    en_racc,
    input logic                    en_rail,
    input logic                    en_rail_valid,
    input logic                    en_sample,
    input logic                    en_compare,
    input logic                    en_form,
    input logic                    en_count,
    input logic                    en_scale,
    input logic                    en_written,
    input logic                    en_flags,
    input logic                    en_rose,
    input logic                    en_overrun_count,
    input logic                    en_irq,
    input logic                    en_event,
    input logic                    en_held,
    input logic                    en_dir,
    input logic                    en_request,
    input logic                    en_run,
    input logic                    en_codes,
    input logic                    en_value_tag,
    input logic                    en_value,
    input logic                    en_sum_tag,
    input logic                    en_sum,
    input logic                    en_first,
    input logic                    en_answer,
    input logic                    en_valid
);

  // ==========================================================================
  // Register groups
  // ==========================================================================
  // The widths below add up to every flop of lyr_proxy and its submodules.
  // Synthesis compares its flop count with GROUP_TOTAL, so a register added
  // to the unit must be added here too.
  localparam int unsigned NUM_SCALAR = 47;

  // verilog_format: off
  localparam int unsigned W_BANK          = NUM_ACT * ACT_W;
  localparam int unsigned W_PENDING       = NUM_CLUSTERS;
  localparam int unsigned W_BATCH         = NUM_ACT * ACT_W;
  localparam int unsigned W_STEP          = 8 + 1 + CLUSTER_IDX_W;
  localparam int unsigned W_SNAP          = 1 + SAMPLE_W + VCODE_W + NUM_CLUSTERS * TEMP_W;
  localparam int unsigned W_TAKEN         = NUM_CLUSTERS;
  localparam int unsigned W_OP            = 2 * 16;
  localparam int unsigned W_TAG           = 3 * 3;
  localparam int unsigned W_PART          = 4 * 20;
  localparam int unsigned W_PRODUCT       = 32;
  localparam int unsigned W_VOLT          = SAMPLE_W;
  localparam int unsigned W_VPOINT        = 3 + 8;
  localparam int unsigned W_Q             = 16;
  localparam int unsigned W_ACC           = 36 + 1;
  localparam int unsigned W_DYN           = 16;
  localparam int unsigned W_TPOINT        = 3 + 8;
  localparam int unsigned W_CORNER        = 4 * LEAK_W;
  localparam int unsigned W_LA            = LEAK_W;
  localparam int unsigned W_LB            = LEAK_W;
  localparam int unsigned W_P             = 16;
  localparam int unsigned W_LEAK          = LEAK_W;
  localparam int unsigned W_CARRY         = 1;
  localparam int unsigned W_EST           = PWR_W;
  localparam int unsigned W_CLUSTER_VALID = NUM_CLUSTERS;
  localparam int unsigned W_RACC          = PWR_W + 4;
  localparam int unsigned W_RAIL          = PWR_W;
  localparam int unsigned W_RAIL_VALID    = 1;
  localparam int unsigned W_SAMPLE        = (PWR_W + 1) + (RAIL_PWR_W + 1) + RAIL_PWR_W;
  localparam int unsigned W_COMPARE       = 2;
  localparam int unsigned W_FORM          = SCALE_W + 2 + 1;
  localparam int unsigned W_COUNT         = 16;
  localparam int unsigned W_SCALE         = SCALE_W;
  localparam int unsigned W_WRITTEN       = 1;
  localparam int unsigned W_FLAGS         = 2;
  localparam int unsigned W_ROSE          = 2;
  localparam int unsigned W_OVERRUN_COUNT = COUNT_W;
  localparam int unsigned W_IRQ           = 1;
  localparam int unsigned W_EVENT         = 1 + 1 + CLUSTER_IDX_W + 16;
  localparam int unsigned W_HELD          = NUM_CLUSTERS;
  localparam int unsigned W_REQUEST       = 1 + 2 * VCODE_W;
  localparam int unsigned W_RUN           = 2;
  localparam int unsigned W_CODES         = 2 * VCODE_W;
  localparam int unsigned W_VALUE_TAG     = 4;
  localparam int unsigned W_VALUE         = PWR_W;
  localparam int unsigned W_SUM_TAG       = 3;
  localparam int unsigned W_SUM           = PWR_W + 4;
  localparam int unsigned W_FIRST         = PWR_W;
  localparam int unsigned W_ANSWER        = 2 * PWR_W;
  localparam int unsigned W_VALID         = 1;
  localparam int unsigned W_DIR           = 3;
  // verilog_format: on

  localparam int unsigned SCALAR_W[NUM_SCALAR] = '{
      W_PENDING,
      W_BATCH,
      W_STEP,
      W_SNAP,
      W_TAKEN,
      W_OP,
      W_TAG,
      W_PART,
      W_PRODUCT,
      W_VOLT,
      W_VPOINT,
      W_Q,
      W_ACC,
      W_TPOINT,
      W_CORNER,
      W_LA,
      W_LB,
      W_P,
      W_LEAK,
      W_CARRY,
      W_CLUSTER_VALID,
      W_RACC,
      W_RAIL,
      W_RAIL_VALID,
      W_SAMPLE,
      W_COMPARE,
      W_FORM,
      W_COUNT,
      W_SCALE,
      W_WRITTEN,
      W_FLAGS,
      W_ROSE,
      W_OVERRUN_COUNT,
      W_IRQ,
      W_EVENT,
      W_HELD,
      W_REQUEST,
      W_RUN,
      W_CODES,
      W_VALUE_TAG,
      W_VALUE,
      W_SUM_TAG,
      W_SUM,
      W_FIRST,
      W_ANSWER,
      W_VALID,
      W_DIR
  };

  logic [NUM_SCALAR-1:0] scalar_en;

  assign scalar_en = {
    en_dir,
    en_valid,
    en_answer,
    en_first,
    en_sum,
    en_sum_tag,
    en_value,
    en_value_tag,
    en_codes,
    en_run,
    en_request,
    en_held,
    en_event,
    en_irq,
    en_overrun_count,
    en_rose,
    en_flags,
    en_written,
    en_scale,
    en_count,
    en_form,
    en_compare,
    en_sample,
    en_rail_valid,
    en_rail,
    en_racc,
    en_cluster_valid,
    en_carry,
    en_leak,
    en_p,
    en_lb,
    en_la,
    en_corner,
    en_tpoint,
    en_acc,
    en_q,
    en_vpoint,
    en_volt,
    en_product,
    en_part,
    en_tag,
    en_op,
    en_taken,
    en_snap,
    en_step,
    en_batch,
    en_pending
  };

  function automatic int unsigned group_total();
    int unsigned sum = 0;
    for (int g = 0; g < NUM_SCALAR; g++) begin
      sum += SCALAR_W[g];
    end
    return sum + NUM_CLUSTERS * (W_BANK + W_DYN + W_EST);
  endfunction

  localparam int unsigned GROUP_TOTAL = group_total();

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
    for (int g = 0; g < NUM_SCALAR; g++) begin
      if (!scalar_en[g]) begin
        low_now += SCALAR_W[g];
      end
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      low_now += en_bank[c] ? 0 : W_BANK;
      low_now += en_dyn[c] ? 0 : W_DYN;
      low_now += en_est[c] ? 0 : W_EST;
    end
  end

  lyr_enable_census #(
      .UNIT ("proxy"),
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
  localparam logic [7:0] ST_CLAMP = 8'd1;
  localparam logic [7:0] ST_WRITE = 8'd209;

  // The attempt at the edge that releases reset is not disabled. Checks that
  // look back need as many edges out of reset as they reach back, and checks
  // that look ahead need rst_n in their first cycle, because a reset edge
  // clears what they would see.
  localparam int unsigned LOOK_BACK = 3;

  logic [1:0] cycles_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_out <= '0;
    end else if (cycles_out != 2'(LOOK_BACK)) begin
      cycles_out <= cycles_out + 1'b1;
    end
  end

  a_one_product :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(issue_sources))
  else $error("several products issued in one cycle: %b", issue_sources);

  a_cluster_valid_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(cluster_valid))
  else $error("several cluster estimates valid in one cycle: %b", cluster_valid);

  a_rail_after_round :
  assert property (@(posedge clk) disable iff (!rst_n) rail_est_valid |-> (step == 8'd206))
  else $error("rail estimate valid in round step %0d", step);

  a_rail_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rail_est_valid |=> !rail_est_valid)
  else $error("rail_est_valid high for more than one cycle");

  a_last_cluster_before_rail :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && cluster_valid[NUM_CLUSTERS-1] |-> ##2 rail_est_valid)
  else $error("rail estimate not two cycles after the last cluster estimate");

  a_round_starts :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && us_tick && (step == '0) |=> (step == 8'd1))
  else $error("tick with no round running started no round");

  // Bounds are checked after the clamp only, because a commit at a skipped
  // tick moves them in mid-round
  a_scale_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ((cycles_out != '0) && ($past(step) == ST_CLAMP) && $stable(scale_min) &&
     $stable(scale_max) && (scale_min <= scale_max))
    |-> ((scale >= scale_min) && (scale <= scale_max)))
  else $error("scale 0x%04h outside [0x%04h, 0x%04h]", scale, scale_min, scale_max);

  a_bound_flags :
  assert property (@(posedge clk) disable iff (!rst_n) (cycles_out != '0) && $past(
      en_flags
  ) && $stable(
      scale_min
  ) && $stable(
      scale_max
  ) |-> ((at_min == (scale == scale_min)) && (at_max == (scale == scale_max))))
  else $error("bound flags %b%b disagree with scale 0x%04h", at_max, at_min, scale);

  a_frozen_while_stale :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (step == ST_WRITE) && stale |=> $stable(scale))
  else $error("scale stepped in a stale round");

  a_scale_on_write :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$stable(
      scale
  ) |-> ($past(
      step
  ) == ST_CLAMP) || ($past(
      step
  ) == ST_WRITE))
  else $error("scale changed outside its two round steps");

  // Rail estimates
  localparam logic [7:0] ST_LAST = 8'd209;

  a_est_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && est_valid |=> !est_valid)
  else $error("est_valid high for more than one cycle");

  a_est_after_round :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (step == ST_LAST) && est_pending |-> ##163 est_valid)
  else $error("rail estimates not answered 163 cycles after the round's last step");

  a_est_answers_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    (cycles_out == 2'(LOOK_BACK)) && est_valid |-> $past(
      est_running, LOOK_BACK
  ))
  else $error("est_valid with no estimate passes");

  a_est_no_round_step :
  assert property (@(posedge clk) disable iff (!rst_n) est_running |-> (step <= 8'd203))
  else $error("estimate pass reached round step %0d", step);

  a_est_request_kept :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && est_req |=> est_pending)
  else $error("rail estimate request not pending");

  a_overrun_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n && (overrun != '0) && (overrun_count != '1) |=> (overrun_count > $past(overrun_count)))
  else $error("overrun not counted");

  a_overrun_irq :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && (overrun != '0) |=> irq)
  else $error("overrun raised no interrupt");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) overrun != '0);

  c_overrun_two :
  cover property (@(posedge clk) disable iff (!rst_n) !$onehot0(overrun));

  c_tick_skipped :
  cover property (@(posedge clk) disable iff (!rst_n) us_tick && (step != '0));

  c_stale_write :
  cover property (@(posedge clk) disable iff (!rst_n) (step == ST_WRITE) && stale);

  c_scale_at_min :
  cover property (@(posedge clk) disable iff (!rst_n) (cycles_out != '0) && $rose(at_min));

  c_scale_at_max :
  cover property (@(posedge clk) disable iff (!rst_n) (cycles_out != '0) && $rose(at_max));

  c_est_request_while_running :
  cover property (@(posedge clk) disable iff (!rst_n) est_req && est_running);

  c_est_request_replaced :
  cover property (@(posedge clk) disable iff (!rst_n) est_req && est_pending && !est_running);

  c_est_stale :
  cover property (@(posedge clk) disable iff (!rst_n) est_running && stale);

endmodule

bind lyr_proxy lyr_proxy_sva u_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .us_tick         (tick.us_tick),
    .step            (u_round.step_q),
    .stale           (u_round.stale_q),
    .scale_min       (cfg.proxy_cfg.scale_min),
    .scale_max       (cfg.proxy_cfg.scale_max),
    .rail_est_valid  (proxy.rail_est_valid),
    .cluster_valid   (proxy.cluster_valid),
    .scale           (proxy.scale),
    .at_min          (proxy.scale_at_min),
    .at_max          (proxy.scale_at_max),
    .overrun_count   (stat.overrun_count),
    .overrun         (overrun),
    .irq             (stat.irq_proxy[IRQ_ACT_OVERRUN]),
    .issue_sources   (u_power.source_hit),
    .en_bank         (u_capture.en_bank),
    .en_pending      (u_capture.en_pending),
    .en_batch        (u_capture.en_batch),
    .en_step         (u_round.en_step),
    .en_snap         (u_round.en_snap),
    .en_taken        (u_round.en_taken),
    .en_op           (u_power.u_mul.en_op),
    .en_tag          (u_power.u_mul.en_tag),
    .en_part         (u_power.u_mul.en_part),
    .en_product      (u_power.u_mul.en_product),
    .en_volt         (u_power.en_volt),
    .en_vpoint       (u_power.en_vpoint),
    .en_q            (u_power.en_q),
    .en_acc          (u_power.en_acc),
    .en_dyn          (u_power.en_dyn),
    .en_tpoint       (u_power.en_tpoint),
    .en_corner       (u_power.en_corner),
    .en_la           (u_power.en_la),
    .en_lb           (u_power.en_lb),
    .en_p            (u_power.en_p),
    .en_leak         (u_power.en_leak),
    .en_carry        (u_power.en_carry),
    .en_est          (u_power.en_est),
    .en_cluster_valid(u_power.en_cluster_valid),
    .en_racc         (u_power.en_racc),
    .en_rail         (u_power.en_rail),
    .en_rail_valid   (u_power.en_rail_valid),
    .en_sample       (u_cal.en_sample),
    .en_compare      (u_cal.en_compare),
    .en_form         (u_cal.en_form),
    .en_count        (u_cal.en_count),
    .en_scale        (u_cal.en_scale),
    .en_written      (u_cal.en_written),
    .en_flags        (u_cal.en_flags),
    .en_rose         (u_cal.en_rose),
    .en_overrun_count(u_event.en_overrun_count),
    .en_irq          (u_event.en_irq),
    .en_event        (u_event.en_event),
    .en_held         (u_event.en_held),
    .en_dir          (u_power.en_dir),
    .est_req         (proxy.est_req),
    .est_valid       (proxy.est_valid),
    .est_pending     (est_pending),
    .est_running     (est_running),
    .en_request      (u_est.en_request),
    .en_run          (u_est.en_run),
    .en_codes        (u_est.en_codes),
    .en_value_tag    (u_est.en_value_tag),
    .en_value        (u_est.en_value),
    .en_sum_tag      (u_est.en_sum_tag),
    .en_sum          (u_est.en_sum),
    .en_first        (u_est.en_first),
    .en_answer       (u_est.en_answer),
    .en_valid        (u_est.en_valid)
);
