// ============================================================================
// lyr_proxy_round.sv : proxy round schedule, snapshot and step decode
// ============================================================================

module lyr_proxy_round
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic us_tick,

    // Snapshot sources
    input logic                       stale,
    input sample_t                    v_med,
    input vcode_t                     vcode_out,
    input vcode_t                     vcode_ack,
    input temp_t   [NUM_CLUSTERS-1:0] zone_temp,

    // Rail estimate passes
    input  logic est_pending,
    input  logic est_running,
    input  logic est_pass,
    output logic round_last,
    output logic pass_last,

    // Capture
    output logic                     take,
    output logic [CLUSTER_IDX_W-1:0] take_cluster,
    input  logic                     taken,

    // Snapshot
    output logic                       snap_stale,
    output sample_t                    snap_vmed,
    output vcode_t                     snap_vcode,
    output temp_t   [NUM_CLUSTERS-1:0] snap_temp,

    // Voltage and rail steps
    output logic vmap_hit,
    output logic volt_hit,
    output logic vpoint_hit,
    output logic square_hit,
    output logic q_hit,
    output logic rail_hit,

    // Activity products and dynamic terms
    output logic                       act_issue,
    output logic [$clog2(NUM_ACT)-1:0] issue_count,
    output logic                       dyn_hit,
    output logic [  CLUSTER_IDX_W-1:0] dyn_cluster,

    // Cluster slot offsets
    output logic                     tpoint_hit,
    output logic                     corner_hit,
    output logic                     la_mul_hit,
    output logic                     lb_mul_hit,
    output logic                     la_hit,
    output logic                     lb_hit,
    output logic                     p_mul_hit,
    output logic                     lv_mul_hit,
    output logic                     p_hit,
    output logic                     leak_hit,
    output logic                     est_mul_hit,
    output logic                     est_hit,
    output logic [CLUSTER_IDX_W-1:0] tpoint_cluster,
    output logic [CLUSTER_IDX_W-1:0] p_mul_cluster,
    output logic [CLUSTER_IDX_W-1:0] est_cluster,

    // Calibration steps
    output logic clamp_hit,
    output logic sample_hit,
    output logic compare_hit,
    output logic form_hit,
    output logic write_hit
);

  // ==========================================================================
  // Round schedule
  // ==========================================================================
  // verilog_format: off
  localparam int unsigned STEP_W     = 8;
  localparam int unsigned ACT_IDX_W  = $clog2(NUM_ACT);
  localparam int unsigned ACT_SPAN   = NUM_CLUSTERS * NUM_ACT;
  localparam int unsigned SLOT       = 8;
  localparam int unsigned SLOT_SPAN  = NUM_CLUSTERS * SLOT;
  // verilog_format: on

  typedef logic [STEP_W-1:0] step_t;

  // Steps, in cycles after the tick
  // verilog_format: off
  localparam step_t ST_CLAMP    = 8'd1;
  localparam step_t ST_VMAP     = 8'd1;
  localparam step_t ST_VOLT     = 8'd4;
  localparam step_t ST_VPOINT   = 8'd5;
  localparam step_t ST_SQUARE   = 8'd5;
  localparam step_t ST_Q        = 8'd8;
  localparam step_t ST_TAKE     = 8'd5;
  localparam step_t ST_ISSUE    = 8'd6;
  localparam step_t ST_DYN      = 8'd25;
  localparam step_t ST_CLUSTER  = 8'd132;
  localparam step_t ST_RAIL     = 8'd205;
  localparam step_t ST_SAMPLE   = 8'd206;
  localparam step_t ST_COMPARE  = 8'd207;
  localparam step_t ST_FORM     = 8'd208;
  localparam step_t ST_WRITE    = 8'd209;
  localparam step_t ST_LAST     = 8'd209;

  // A rail estimate pass replays steps 1 to 8 and the cluster slots
  localparam step_t ST_PASS_LAST = 8'd203;

  // Offsets within the eight-cycle slot of a cluster. A product issued at
  // offset n is read at n + 3.
  localparam step_t OFF_TPOINT  = 8'd0;
  localparam step_t OFF_CORNER  = 8'd1;
  localparam step_t OFF_LA_MUL  = 8'd2;
  localparam step_t OFF_LB_MUL  = 8'd3;
  localparam step_t OFF_LA      = 8'd5;
  localparam step_t OFF_P_MUL   = 8'd5;
  localparam step_t OFF_LB      = 8'd6;
  localparam step_t OFF_LV_MUL  = 8'd7;
  localparam step_t OFF_P       = 8'd8;
  localparam step_t OFF_LEAK    = 8'd10;
  localparam step_t OFF_EST_MUL = 8'd12;
  localparam step_t OFF_EST     = 8'd15;
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Power phase steps at one offset of a cluster slot, and their cluster
  function automatic logic slot_hit(input step_t step, input step_t offset);
    step_t rel;
    rel = step - (ST_CLUSTER + offset);
    return (step >= (ST_CLUSTER + offset)) && (rel < step_t'(SLOT_SPAN)) && (rel[2:0] == 3'd0);
  endfunction

  function automatic logic [CLUSTER_IDX_W-1:0] slot_cluster(input step_t step, input step_t offset);
    return CLUSTER_IDX_W'((step - (ST_CLUSTER + offset)) >> 3);
  endfunction

  // ==========================================================================
  // Round sequencer
  // ==========================================================================
  step_t step_q;
  logic  start;
  logic  en_step;

  // A tick that finds a round running is skipped
  assign start      = us_tick && (step_q == '0);
  assign en_step    = start || (step_q != '0);
  assign round_last = (step_q == ST_LAST);
  assign pass_last  = est_running && (step_q == ST_PASS_LAST);

  // Rail estimate passes start after the round's last step, jump from ST_Q
  // to the cluster slots and end at ST_PASS_LAST
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
    end else if (en_step) begin
      if (start) begin
        step_q <= 8'd1;
      end else if (round_last) begin
        step_q <= est_pending ? 8'd1 : 8'd0;
      end else if (est_running && (step_q == ST_Q)) begin
        step_q <= ST_CLUSTER;
      end else if (pass_last) begin
        step_q <= est_pass ? 8'd0 : 8'd1;
      end else begin
        step_q <= step_q + 8'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Snapshot at the tick
  // --------------------------------------------------------------------------
  logic                       en_snap;
  logic                       stale_q;
  sample_t                    vmed_q;
  vcode_t                     vcode_q;
  temp_t   [NUM_CLUSTERS-1:0] temp_q;

  assign en_snap = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b1;
      vmed_q  <= '0;
      vcode_q <= '0;
      temp_q  <= '0;
    end else if (en_snap) begin
      stale_q <= stale;
      vmed_q  <= v_med;
      vcode_q <= (vcode_out > vcode_ack) ? vcode_out : vcode_ack;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        temp_q[c] <= zone_temp[c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Step decode
  // --------------------------------------------------------------------------
  logic  [CLUSTER_IDX_W-1:0] issue_cluster;
  logic  [ NUM_CLUSTERS-1:0] taken_q;

  // The take is decoded a step ahead and registered, because the overrun
  // count behind it needs the whole cycle. A round's step after ST_TAKE - 1
  // is always the next one.
  logic                      take_q;
  logic  [CLUSTER_IDX_W-1:0] take_cluster_q;
  logic                      take_next;
  step_t                     rel_before;

  assign rel_before = step_q - (ST_TAKE - 8'd1);
  assign take_next  = !est_running && (step_q >= ST_TAKE - 8'd1) &&
                      (rel_before < step_t'(ACT_SPAN)) && (rel_before[ACT_IDX_W-1:0] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q         <= 1'b0;
      take_cluster_q <= '0;
    end else if (en_step) begin
      take_q         <= take_next;
      take_cluster_q <= rel_before[ACT_IDX_W+:CLUSTER_IDX_W];
    end
  end

  assign take         = take_q;
  assign take_cluster = take_cluster_q;

  always_comb begin
    step_t rel_issue;
    step_t rel_dyn;
    rel_issue     = step_q - ST_ISSUE;
    rel_dyn       = step_q - ST_DYN;
    issue_cluster = rel_issue[ACT_IDX_W+:CLUSTER_IDX_W];
    issue_count   = rel_issue[ACT_IDX_W-1:0];
    dyn_cluster   = rel_dyn[ACT_IDX_W+:CLUSTER_IDX_W];
    act_issue     = !est_running && (step_q >= ST_ISSUE) && (rel_issue < step_t'(ACT_SPAN)) &&
                    taken_q[issue_cluster];
    dyn_hit       = !est_running && (step_q >= ST_DYN) && (rel_dyn < step_t'(ACT_SPAN)) &&
                    (rel_dyn[ACT_IDX_W-1:0] == '0) && taken_q[dyn_cluster];
  end

  assign tpoint_hit     = slot_hit(step_q, OFF_TPOINT);
  assign corner_hit     = slot_hit(step_q, OFF_CORNER);
  assign la_mul_hit     = slot_hit(step_q, OFF_LA_MUL);
  assign lb_mul_hit     = slot_hit(step_q, OFF_LB_MUL);
  assign la_hit         = slot_hit(step_q, OFF_LA);
  assign lb_hit         = slot_hit(step_q, OFF_LB);
  assign p_mul_hit      = slot_hit(step_q, OFF_P_MUL);
  assign lv_mul_hit     = slot_hit(step_q, OFF_LV_MUL);
  assign p_hit          = slot_hit(step_q, OFF_P);
  assign leak_hit       = slot_hit(step_q, OFF_LEAK);
  assign est_mul_hit    = slot_hit(step_q, OFF_EST_MUL);
  assign est_hit        = slot_hit(step_q, OFF_EST);
  assign tpoint_cluster = slot_cluster(step_q, OFF_TPOINT);
  assign p_mul_cluster  = slot_cluster(step_q, OFF_P_MUL);
  assign est_cluster    = slot_cluster(step_q, OFF_EST);

  // --------------------------------------------------------------------------
  // Taken clusters
  // --------------------------------------------------------------------------
  logic en_taken;

  assign en_taken = start || taken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      taken_q <= '0;
    end else if (en_taken) begin
      if (start) begin
        taken_q <= '0;
      end else begin
        taken_q[take_cluster] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Voltage, rail and calibration steps
  // --------------------------------------------------------------------------
  assign vmap_hit    = (step_q == ST_VMAP);
  assign volt_hit    = (step_q == ST_VOLT);
  assign vpoint_hit  = (step_q == ST_VPOINT);
  assign square_hit  = (step_q == ST_SQUARE);
  assign q_hit       = (step_q == ST_Q);
  assign rail_hit    = (step_q == ST_RAIL);
  assign clamp_hit   = (step_q == ST_CLAMP) && !est_running;
  assign sample_hit  = (step_q == ST_SAMPLE);
  assign compare_hit = (step_q == ST_COMPARE);
  assign form_hit    = (step_q == ST_FORM);
  assign write_hit   = (step_q == ST_WRITE);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign snap_stale = stale_q;
  assign snap_vmed  = vmed_q;
  assign snap_vcode = vcode_q;
  assign snap_temp  = temp_q;

endmodule
