// ============================================================================
// lyr_telem_sva.sv : telemetry handshake and fast path checks
// ============================================================================

module lyr_telem_sva
  import lyr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       us_tick,
    input logic     [            2:0] pwr_step,
    input logic     [           15:0] mul_a,
    input logic     [           15:0] mul_b,
    input logic     [  NUM_RAILS-1:0] rail_valid,
    input logic     [  NUM_RAILS-1:0] oc_alert_in,
    input logic                       pwr_valid,
    input sample_t  [  NUM_RAILS-1:0] v_med,
    input sample_t  [  NUM_RAILS-1:0] i_med,
    input logic     [  NUM_RAILS-1:0] stale,
    input logic     [  NUM_RAILS-1:0] oc_alert_out,
    input logic                       oc_active,
    input fcode_t                     oc_ceiling,
    input logic     [NUM_RAILS*2-1:0] ev_pending,
    input logic                       ev_valid,
    input logic     [            7:0] ev_code,
    input irq_vec_t                   irq
);

  // verilog_format: off
  localparam logic [2:0]  STEP_IDLE     = 3'd0;
  localparam logic [2:0]  STEP_PRESENT  = 3'd4;
  localparam int unsigned TICK_TO_VALID = 5;
  // verilog_format: on

  // Low in the cycle after every reset edge. The disable condition reads
  // rst_n after the edge that releases reset, so the attempts at that edge
  // and the next one run, and their look back reaches into reset. The checks
  // that compare with the cycle before therefore also need this flag.
  logic past_valid;

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(past_valid)
  );

  // --------------------------------------------------------------------------
  // Power valid
  // --------------------------------------------------------------------------
  a_pwr_valid_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && pwr_valid |=> !pwr_valid)
  else $error("pwr_valid high for more than one cycle");

  // A tick seen in a reset cycle starts no attempt, because the reset clears
  // the sequence it would have started
  a_pwr_after_tick :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rst_n && us_tick && (pwr_step == STEP_IDLE)) |-> ##TICK_TO_VALID pwr_valid)
  else $error("pwr_valid missing %0d cycles after us_tick", TICK_TO_VALID);

  // Ticks are at least 20 cycles apart, so none finds the sequence busy
  a_tick_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) us_tick |-> (pwr_step == STEP_IDLE))
  else $error("us_tick while the power sequence is at step %0d", pwr_step);

  a_pwr_valid_from_tick :
  assert property (@(posedge clk) disable iff (!rst_n) pwr_valid |-> $past(us_tick, TICK_TO_VALID))
  else $error("pwr_valid without a us_tick %0d cycles before", TICK_TO_VALID);

  // The compute product of a tick reads the operand flops, not the medians
  a_operands_track_medians :
  assert property (@(posedge clk) disable iff (!rst_n)
    (pwr_step inside {STEP_IDLE, STEP_PRESENT}) |->
      ((mul_a == 16'(v_med[RAIL_COMPUTE])) && (mul_b == 16'(i_med[RAIL_COMPUTE]))))
  else $error("multiplier operands differ from the compute medians outside the sequence");

  // --------------------------------------------------------------------------
  // Medians and staleness
  // --------------------------------------------------------------------------
  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail
    a_median_on_sample :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && ((v_med[r] != $past(
        v_med[r]
    )) || (i_med[r] != $past(
        i_med[r]
    ))) |-> $past(
        rail_valid[r]
    ))
    else $error("rail %0d median moved without a sample", r);

    a_fresh_on_sample :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $fell(
        stale[r]
    ) |-> $past(
        rail_valid[r]
    ))
    else $error("rail %0d became fresh without a sample", r);

    a_stale_on_tick :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(
        stale[r]
    ) |-> ($past(
        us_tick
    ) && !$past(
        rail_valid[r]
    )))
    else $error("rail %0d became stale outside a tick", r);

    c_stale :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $rose(stale[r]));

    c_fresh :
    cover property (@(posedge clk) disable iff (!rst_n) past_valid && $fell(stale[r]));
  end : g_rail

  // --------------------------------------------------------------------------
  // Overcurrent
  // --------------------------------------------------------------------------
  a_oc_one_flop :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (oc_alert_out == $past(
      oc_alert_in
  )))
  else $error("oc_alert output is not the input registered once");

  a_oc_active_with_alert :
  assert property (@(posedge clk) disable iff (!rst_n) oc_alert_out[RAIL_COMPUTE] |-> oc_active)
  else $error("compute alert high with the overcurrent ceiling inactive");

  a_oc_idle_ceiling :
  assert property (@(posedge clk) disable iff (!rst_n) !oc_active |-> (oc_ceiling == FCODE_NONE))
  else $error("inactive overcurrent ceiling is not 255");

  // In the first cycle out of reset the alert of the cycle before counts as
  // low, its reset value
  a_oc_irq_on_rise :
  assert property (@(posedge clk) disable iff (!rst_n)
    (irq[IRQ_OC_COMPUTE] == (oc_alert_out[RAIL_COMPUTE] &&
                             (!past_valid || !$past(oc_alert_out[RAIL_COMPUTE])))) &&
    (irq[IRQ_OC_UNCORE] == (oc_alert_out[RAIL_UNCORE] &&
                            (!past_valid || !$past(oc_alert_out[RAIL_UNCORE])))))
  else $error("overcurrent interrupt not in the cycle the registered alert rises");

  c_oc_hold :
  cover property (@(posedge clk) disable iff (!rst_n) oc_active && !oc_alert_out[RAIL_COMPUTE]);

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n)
    ev_valid |-> (ev_code inside {EV_STALE, EV_FRESH, EV_OC}))
  else $error("telemetry event with code %0h", ev_code);

  c_event_pending :
  cover property (@(posedge clk) disable iff (!rst_n) ev_valid && (ev_pending != '0));

endmodule

bind lyr_telem lyr_telem_sva u_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .us_tick     (tick.us_tick),
    .pwr_step    (pwr_step),
    .mul_a       (mul_a_q),
    .mul_b       (mul_b_q),
    .rail_valid  (rail_valid),
    .oc_alert_in (oc_alert),
    .pwr_valid   (telem.pwr_valid),
    .v_med       (telem.v_med),
    .i_med       (telem.i_med),
    .stale       (telem.stale),
    .oc_alert_out(telem.oc_alert),
    .oc_active   (telem.oc_active),
    .oc_ceiling  (telem.oc_ceiling),
    .ev_pending  (ev_pending),
    .ev_valid    (events.ev_telem.valid),
    .ev_code     (events.ev_telem.code),
    .irq         (stat.irq_telem)
);
