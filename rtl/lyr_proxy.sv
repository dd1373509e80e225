// ============================================================================
// lyr_proxy.sv : activity-based power estimate and calibration
// ============================================================================

module lyr_proxy
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_CLUSTERS-1:0]                       act_valid,
    input logic [NUM_CLUSTERS-1:0][NUM_ACT-1:0][ACT_W-1:0] act_count,

    lyr_cfg_if.proxy   cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.proxy telem,
    lyr_dvfs_if.proxy  dvfs,
    lyr_therm_if.proxy therm,
    lyr_proxy_if.proxy proxy,
    lyr_stat_if.proxy  stat,
    lyr_event_if.proxy events
);

  // ==========================================================================
  // Round schedule
  // ==========================================================================
  localparam int unsigned STEP_W     = 8;
  localparam int unsigned MUL_W      = 16;
  localparam int unsigned PROD_W     = 2 * MUL_W;
  localparam int unsigned ACC_W      = PROD_W + 4;
  localparam int unsigned RACC_W     = PWR_W + 4;
  localparam int unsigned FRAC_W     = 8;
  localparam int unsigned POINT_W    = 3;
  localparam int unsigned ACT_IDX_W  = $clog2(NUM_ACT);
  localparam int unsigned ACT_SPAN   = NUM_CLUSTERS * NUM_ACT;
  localparam int unsigned SLOT       = 8;
  localparam int unsigned SLOT_SPAN  = NUM_CLUSTERS * SLOT;

  typedef logic [STEP_W-1:0] step_t;
  typedef logic [MUL_W-1:0] operand_t;
  typedef logic [PROD_W-1:0] product_t;
  typedef logic [POINT_W-1:0] point_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [LEAK_W-1:0] leak_t;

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

  // Grid point and 8-bit fraction of a value, held at both ends
  function automatic void grid_point(input logic [SAMPLE_W-1:0] value,
                                     input logic [SAMPLE_W-1:0] base, input logic [3:0] shift,
                                     output point_t point, output frac_t frac);
    logic [SAMPLE_W-1:0] delta;
    logic [SAMPLE_W-1:0] whole;
    frac_t               below;
    delta = value - base;
    whole = delta >> shift;
    below = FRAC_W'({delta, FRAC_W'(0)} >> shift);
    if (value < base) begin
      point = '0;
      frac  = '0;
    end else if (whole >= SAMPLE_W'(7)) begin
      point = 3'd7;
      frac  = '0;
    end else begin
      point = whole[POINT_W-1:0];
      frac  = below;
    end
  endfunction

  function automatic operand_t abs_diff(input leak_t a, input leak_t b);
    return (b >= a) ? (b - a) : (a - b);
  endfunction

  // One interpolation, truncated toward its first point. The direction is
  // registered with the product, so that no compare sits in front of the add.
  function automatic leak_t lerp(input leak_t a, input logic up, input leak_t part);
    return up ? (a + part) : (a - part);
  endfunction

  // ==========================================================================
  // Round sequencer
  // ==========================================================================
  step_t  step_q;
  logic   start;
  logic   en_step;
  logic   round_last;
  logic   pass_last;
  logic   est_pending;
  logic   est_running;
  logic   est_pass;
  vcode_t est_pass_vcode;

  // A tick that finds a round running is skipped
  assign start      = tick.us_tick && (step_q == '0);
  assign en_step    = start || (step_q != '0);
  assign round_last = (step_q == ST_LAST);
  assign pass_last  = est_running && (step_q == ST_PASS_LAST);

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
  logic                              en_snap;
  logic                              stale_q;
  sample_t                           vmed_q;
  vcode_t                            vcode_q;
  temp_t   [NUM_CLUSTERS-1:0]        temp_q;

  assign en_snap = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b1;
      vmed_q  <= '0;
      vcode_q <= '0;
      temp_q  <= '0;
    end else if (en_snap) begin
      stale_q <= telem.stale[RAIL_COMPUTE];
      vmed_q  <= telem.v_med[RAIL_COMPUTE];
      vcode_q <= (dvfs.vcode_out[RAIL_COMPUTE] > dvfs.vcode_ack[RAIL_COMPUTE])
                 ? dvfs.vcode_out[RAIL_COMPUTE] : dvfs.vcode_ack[RAIL_COMPUTE];
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        temp_q[c] <= therm.zone_temp[c];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Step decode
  // --------------------------------------------------------------------------
  logic                     take;
  logic                     act_issue;
  logic                     dyn_hit;
  logic [CLUSTER_IDX_W-1:0] take_cluster;
  logic [CLUSTER_IDX_W-1:0] issue_cluster;
  logic [    ACT_IDX_W-1:0] issue_count;
  logic [CLUSTER_IDX_W-1:0] dyn_cluster;
  logic [NUM_CLUSTERS-1:0]  taken_q;

  // The take is decoded a step ahead and registered, because the overrun
  // count behind it needs the whole cycle. A round's step after ST_TAKE - 1
  // is always the next one.
  logic                     take_q;
  logic [CLUSTER_IDX_W-1:0] take_cluster_q;
  logic                     take_next;
  step_t                    rel_before;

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

  logic [CLUSTER_IDX_W-1:0] tpoint_cluster;
  logic [CLUSTER_IDX_W-1:0] p_mul_cluster;
  logic [CLUSTER_IDX_W-1:0] est_cluster;
  logic                     tpoint_hit;
  logic                     corner_hit;
  logic                     la_mul_hit;
  logic                     lb_mul_hit;
  logic                     la_hit;
  logic                     lb_hit;
  logic                     p_mul_hit;
  logic                     lv_mul_hit;
  logic                     p_hit;
  logic                     leak_hit;
  logic                     est_mul_hit;
  logic                     est_hit;

  assign tpoint_hit      = slot_hit(step_q, OFF_TPOINT);
  assign corner_hit      = slot_hit(step_q, OFF_CORNER);
  assign la_mul_hit      = slot_hit(step_q, OFF_LA_MUL);
  assign lb_mul_hit      = slot_hit(step_q, OFF_LB_MUL);
  assign la_hit          = slot_hit(step_q, OFF_LA);
  assign lb_hit          = slot_hit(step_q, OFF_LB);
  assign p_mul_hit       = slot_hit(step_q, OFF_P_MUL);
  assign lv_mul_hit      = slot_hit(step_q, OFF_LV_MUL);
  assign p_hit           = slot_hit(step_q, OFF_P);
  assign leak_hit        = slot_hit(step_q, OFF_LEAK);
  assign est_mul_hit     = slot_hit(step_q, OFF_EST_MUL);
  assign est_hit         = slot_hit(step_q, OFF_EST);
  assign tpoint_cluster  = slot_cluster(step_q, OFF_TPOINT);
  assign p_mul_cluster   = slot_cluster(step_q, OFF_P_MUL);
  assign est_cluster     = slot_cluster(step_q, OFF_EST);

  // ==========================================================================
  // Capture
  // ==========================================================================
  logic                                taken;
  logic [     NUM_ACT-1:0][ACT_W-1:0]  batch;
  logic [NUM_CLUSTERS-1:0]             overrun;

  lyr_proxy_capture u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .act_valid   (act_valid),
      .act_count   (act_count),
      .take        (take),
      .take_cluster(take_cluster),
      .taken       (taken),
      .batch       (batch),
      .overrun     (overrun)
  );

  // Clusters whose batch this round took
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

  // ==========================================================================
  // Shared multiplier
  // ==========================================================================
  logic     issue;
  operand_t operand_a;
  operand_t operand_b;
  product_t product_q;
  logic     product_activity;
  logic     product_first;

  // Operands of later stages, declared ahead of the mux
  sample_t                           volt_q;
  frac_t                             vfrac_q;
  point_t                            vpoint_q;
  operand_t                          q_q;
  operand_t [NUM_CLUSTERS-1:0]       dyn_q;
  frac_t                             tfrac_q;
  point_t                            tpoint_q;
  leak_t    [3:0]                    corner_q;
  leak_t                             la_q;
  leak_t                             lb_q;
  leak_t                             p_q;
  leak_t                             leak_q;
  logic     [LEAK_W:0]               est_sum;
  scale_t                            scale;

  assign est_sum = {1'b0, p_q} + {1'b0, leak_q};

  // The schedule gives each cycle at most one product, so the operands are
  // merged by AND-OR rather than through a priority chain
  localparam int unsigned NUM_SOURCES = 8;

  logic     [NUM_SOURCES-1:0] source_hit;
  operand_t [NUM_SOURCES-1:0] source_a;
  operand_t [NUM_SOURCES-1:0] source_b;

  assign source_hit = {
    est_mul_hit,
    lv_mul_hit,
    p_mul_hit,
    lb_mul_hit,
    la_mul_hit,
    act_issue,
    (step_q == ST_SQUARE),
    (step_q == ST_VMAP)
  };

  assign source_a[0] = est_running ? MUL_W'(est_pass_vcode) : MUL_W'(vcode_q);
  assign source_b[0] = cfg.proxy_cfg.vmap_slope;
  assign source_a[1] = {volt_q, 4'd0};
  assign source_b[1] = {volt_q, 4'd0};
  assign source_a[2] = batch[issue_count];
  assign source_b[2] = cfg.act_weight[issue_count];
  assign source_a[3] = abs_diff(corner_q[0], corner_q[1]);
  assign source_b[3] = MUL_W'(tfrac_q);
  assign source_a[4] = abs_diff(corner_q[2], corner_q[3]);
  assign source_b[4] = MUL_W'(tfrac_q);
  assign source_a[5] = dyn_q[p_mul_cluster];
  assign source_b[5] = q_q;
  assign source_a[6] = abs_diff(la_q, lb_q);
  assign source_b[6] = MUL_W'(vfrac_q);
  assign source_a[7] = est_sum[MUL_W-1:0];
  assign source_b[7] = scale;

  always_comb begin
    issue     = |source_hit;
    operand_a = '0;
    operand_b = '0;
    for (int n = 0; n < NUM_SOURCES; n++) begin
      operand_a = operand_a | (source_hit[n] ? source_a[n] : '0);
      operand_b = operand_b | (source_hit[n] ? source_b[n] : '0);
    end
  end

  lyr_proxy_mul u_mul (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue           (issue),
      .activity        (act_issue),
      .first           (act_issue && (issue_count == '0)),
      .operand_a       (operand_a),
      .operand_b       (operand_b),
      .product         (product_q),
      .product_activity(product_activity),
      .product_first   (product_first)
  );

  // ==========================================================================
  // Voltage
  // ==========================================================================
  logic               en_volt;
  logic               en_vpoint;
  logic               en_q;
  logic [MUL_W:0]     vmap_sum;
  point_t             vpoint_next;
  frac_t              vfrac_next;

  assign en_volt   = (step_q == ST_VOLT);
  assign en_vpoint = (step_q == ST_VPOINT);
  assign en_q      = (step_q == ST_Q);
  assign vmap_sum  = (MUL_W + 1)'(cfg.proxy_cfg.vmap_offset) + (MUL_W + 1)'(product_q[FRAC_W+:MUL_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      volt_q <= '0;
    end else if (en_volt) begin
      if (!stale_q && !est_running) begin
        volt_q <= vmed_q;
      end else if (vmap_sum[MUL_W:SAMPLE_W] != '0) begin
        volt_q <= '1;
      end else begin
        volt_q <= vmap_sum[SAMPLE_W-1:0];
      end
    end
  end

  always_comb begin
    grid_point(volt_q, cfg.proxy_cfg.leak_v_base, cfg.proxy_cfg.leak_v_shift, vpoint_next,
               vfrac_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vpoint_q <= '0;
      vfrac_q  <= '0;
    end else if (en_vpoint) begin
      vpoint_q <= vpoint_next;
      vfrac_q  <= vfrac_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_q <= '0;
    end else if (en_q) begin
      q_q <= product_q[MUL_W+:MUL_W];
    end
  end

  // ==========================================================================
  // Dynamic term
  // ==========================================================================
  // The sum is kept in two halves, and the carry out of the low half joins
  // the high half one cycle later, so that no adder spans all 36 bits. The
  // last carry is added where the sum is read.
  localparam int unsigned LOW_W  = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic              en_acc;
  logic [ LOW_W-1:0] acc_low_q;
  logic [HIGH_W-1:0] acc_high_q;
  logic              acc_carry_q;
  logic [   LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_sum;
  logic [ ACC_W-1:0] acc_total;
  logic [ ACC_W-1:0] acc_shifted;
  operand_t          dyn_next;

  assign en_acc   = product_activity;
  assign low_sum  = (product_first ? (LOW_W + 1)'(0) : (LOW_W + 1)'(acc_low_q)) +
                    (LOW_W + 1)'(product_q[LOW_W-1:0]);
  assign high_sum = (product_first ? HIGH_W'(0) : acc_high_q) +
                    HIGH_W'(product_q[PROD_W-1:LOW_W]) +
                    HIGH_W'(acc_carry_q && !product_first);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_low_q   <= '0;
      acc_high_q  <= '0;
      acc_carry_q <= 1'b0;
    end else if (en_acc) begin
      acc_low_q   <= low_sum[LOW_W-1:0];
      acc_high_q  <= high_sum;
      acc_carry_q <= low_sum[LOW_W];
    end
  end

  assign acc_total   = {acc_high_q + HIGH_W'(acc_carry_q), acc_low_q};
  assign acc_shifted = acc_total >> cfg.proxy_cfg.dyn_shift;
  assign dyn_next    = (acc_shifted[ACC_W-1:MUL_W] != '0) ? '1 : acc_shifted[MUL_W-1:0];

  logic [NUM_CLUSTERS-1:0] en_dyn;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_dyn
    assign en_dyn[c] = dyn_hit && (dyn_cluster == CLUSTER_IDX_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        dyn_q[c] <= '0;
      end else if (en_dyn[c]) begin
        dyn_q[c] <= dyn_next;
      end
    end
  end : g_dyn

  // ==========================================================================
  // Leakage
  // ==========================================================================
  logic   en_tpoint;
  logic   en_corner;
  point_t tpoint_next;
  frac_t  tfrac_next;
  point_t vpoint_up;
  point_t tpoint_up;

  assign en_tpoint = tpoint_hit;
  assign en_corner = corner_hit;

  always_comb begin
    grid_point(SAMPLE_W'(temp_q[tpoint_cluster]), SAMPLE_W'(cfg.proxy_cfg.leak_t_base),
               cfg.proxy_cfg.leak_t_shift, tpoint_next, tfrac_next);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tpoint_q <= '0;
      tfrac_q  <= '0;
    end else if (en_tpoint) begin
      tpoint_q <= tpoint_next;
      tfrac_q  <= tfrac_next;
    end
  end

  // Neighbours, held at the last point
  assign vpoint_up = (vpoint_q == 3'd7) ? 3'd7 : (vpoint_q + 3'd1);
  assign tpoint_up = (tpoint_q == 3'd7) ? 3'd7 : (tpoint_q + 3'd1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corner_q <= '0;
    end else if (en_corner) begin
      corner_q[0] <= cfg.leak[{vpoint_q, tpoint_q}];
      corner_q[1] <= cfg.leak[{vpoint_q, tpoint_up}];
      corner_q[2] <= cfg.leak[{vpoint_up, tpoint_q}];
      corner_q[3] <= cfg.leak[{vpoint_up, tpoint_up}];
    end
  end

  // --------------------------------------------------------------------------
  // Interpolation and dynamic power
  // --------------------------------------------------------------------------
  logic en_la;
  logic en_lb;
  logic en_p;
  logic en_leak;
  logic en_carry;
  logic en_dir;
  logic carry_q;
  logic la_up_q;
  logic lb_up_q;
  logic leak_up_q;

  assign en_la    = la_hit;
  assign en_lb    = lb_hit;
  assign en_p     = p_hit;
  assign en_leak  = leak_hit;
  assign en_carry = est_mul_hit;
  assign en_dir   = la_mul_hit || lb_mul_hit || lv_mul_hit;

  // Direction of each interpolation, taken as its product is issued
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_up_q   <= 1'b0;
      lb_up_q   <= 1'b0;
      leak_up_q <= 1'b0;
    end else if (en_dir) begin
      if (la_mul_hit) begin
        la_up_q <= (corner_q[1] >= corner_q[0]);
      end
      if (lb_mul_hit) begin
        lb_up_q <= (corner_q[3] >= corner_q[2]);
      end
      if (lv_mul_hit) begin
        leak_up_q <= (lb_q >= la_q);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      la_q <= '0;
    end else if (en_la) begin
      la_q <= lerp(corner_q[0], la_up_q, product_q[FRAC_W+:LEAK_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lb_q <= '0;
    end else if (en_lb) begin
      lb_q <= lerp(corner_q[2], lb_up_q, product_q[FRAC_W+:LEAK_W]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_q <= '0;
    end else if (en_p) begin
      p_q <= product_q[MUL_W+:MUL_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      leak_q <= '0;
    end else if (en_leak) begin
      leak_q <= lerp(la_q, leak_up_q, product_q[FRAC_W+:LEAK_W]);
    end
  end

  // Bit 16 of P + L multiplies the scale by a shift instead of a product
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else if (en_carry) begin
      carry_q <= est_sum[LEAK_W];
    end
  end

  // ==========================================================================
  // Cluster and rail estimates
  // ==========================================================================
  logic [PROD_W:0]                 scaled;
  pwr_t                            est_next;
  pwr_t    [NUM_CLUSTERS-1:0]      est_q;
  logic    [NUM_CLUSTERS-1:0]      en_est;
  logic    [NUM_CLUSTERS-1:0]      cluster_valid_q;
  logic                            en_cluster_valid;

  assign scaled   = (PROD_W + 1)'(product_q) +
                    (carry_q ? {1'b0, scale, MUL_W'(0)} : (PROD_W + 1)'(0));
  assign est_next = scaled[PROD_W] ? PWR_MAX : scaled[14+:PWR_W];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_est
    assign en_est[c] = est_hit && !est_running && (est_cluster == CLUSTER_IDX_W'(c));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        est_q[c] <= '0;
      end else if (en_est[c]) begin
        est_q[c] <= est_next;
      end
    end
  end : g_est

  assign en_cluster_valid = (en_est != '0) || (cluster_valid_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cluster_valid_q <= '0;
    end else if (en_cluster_valid) begin
      cluster_valid_q <= en_est;
    end
  end

  // --------------------------------------------------------------------------
  // Rail sum
  // --------------------------------------------------------------------------
  // Each estimate is added in the cycle after it is written, selected by its
  // valid bit
  logic              en_racc;
  logic              en_rail;
  logic              en_rail_valid;
  logic [RACC_W-1:0] racc_q;
  pwr_t              rail_q;
  logic              rail_valid_q;
  pwr_t              est_written;

  always_comb begin
    est_written = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      est_written = est_written | (cluster_valid_q[c] ? est_q[c] : '0);
    end
  end

  assign en_racc       = (cluster_valid_q != '0);
  assign en_rail       = (step_q == ST_RAIL);
  assign en_rail_valid = en_rail || rail_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      racc_q <= '0;
    end else if (en_racc) begin
      racc_q <= (cluster_valid_q[0] ? RACC_W'(cfg.proxy_cfg.base_power) : racc_q) +
                RACC_W'(est_written);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_q <= '0;
    end else if (en_rail) begin
      rail_q <= (racc_q[RACC_W-1:PWR_W] != '0) ? PWR_MAX : racc_q[PWR_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_valid_q <= 1'b0;
    end else if (en_rail_valid) begin
      rail_valid_q <= en_rail;
    end
  end

  // --------------------------------------------------------------------------
  // Rail estimates at requested codes
  // --------------------------------------------------------------------------
  logic         est_valid;
  pwr_t [1:0]   est_rail;

  lyr_proxy_est u_est (
      .clk        (clk),
      .rst_n      (rst_n),
      .est_req    (proxy.est_req),
      .est_vcode  (proxy.est_vcode),
      .est_valid  (est_valid),
      .est_rail   (est_rail),
      .round_last (round_last),
      .pass_last  (pass_last),
      .pending    (est_pending),
      .running    (est_running),
      .pass       (est_pass),
      .pass_vcode (est_pass_vcode),
      .est_hit    (est_hit),
      .est_cluster(est_cluster),
      .est_value  (est_next),
      .base_power (cfg.proxy_cfg.base_power)
  );

  // ==========================================================================
  // Calibration
  // ==========================================================================
  logic   scale_at_min;
  logic   scale_at_max;
  logic   bound_event;
  logic   [1:0] bound_index;
  scale_t bound_scale;

  lyr_proxy_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .clamp      ((step_q == ST_CLAMP) && !est_running),
      .sample     (step_q == ST_SAMPLE),
      .compare    (step_q == ST_COMPARE),
      .form       (step_q == ST_FORM),
      .write      (step_q == ST_WRITE),
      .stale      (stale_q),
      .rail_est   (rail_q),
      .rail_pwr   (telem.rail_pwr[RAIL_COMPUTE]),
      .cal_us     (cfg.proxy_cfg.cal_us),
      .cal_step   (cfg.proxy_cfg.cal_step),
      .cal_dead   (cfg.proxy_cfg.cal_dead),
      .scale_min  (cfg.proxy_cfg.scale_min),
      .scale_max  (cfg.proxy_cfg.scale_max),
      .scale      (scale),
      .at_min     (scale_at_min),
      .at_max     (scale_at_max),
      .bound_event(bound_event),
      .bound_index(bound_index),
      .bound_scale(bound_scale)
  );

  // ==========================================================================
  // Overrun count, interrupt and events
  // ==========================================================================
  count_t overrun_count;
  logic   overrun_irq;
  event_t proxy_event;

  lyr_proxy_event u_event (
      .clk          (clk),
      .rst_n        (rst_n),
      .overrun      (overrun),
      .bound_event  (bound_event),
      .bound_index  (bound_index),
      .bound_scale  (bound_scale),
      .overrun_count(overrun_count),
      .irq          (overrun_irq),
      .proxy_event  (proxy_event)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  always_comb begin
    stat.irq_proxy                  = '0;
    stat.irq_proxy[IRQ_ACT_OVERRUN] = overrun_irq;
  end

  assign stat.overrun_count   = overrun_count;
  assign events.ev_proxy      = proxy_event;
  assign proxy.rail_est_valid = rail_valid_q;
  assign proxy.rail_est       = rail_q;
  assign proxy.cluster_valid  = cluster_valid_q;
  assign proxy.cluster_pwr    = est_q;
  assign proxy.scale          = scale;
  assign proxy.cal_frozen     = stale_q;
  assign proxy.scale_at_min   = scale_at_min;
  assign proxy.scale_at_max   = scale_at_max;
  assign proxy.est_valid      = est_valid;
  assign proxy.est_rail       = est_rail;

  // The unit runs whether or not the controller is enabled. The outstanding
  // code is taken whether or not its command is still in flight, and the
  // measured power is read at its fixed step rather than at its valid.
  logic unused_inputs;
  assign unused_inputs = ^{cfg.enable, telem.pwr_valid, telem.v_med[RAIL_UNCORE],
                           telem.stale[RAIL_UNCORE], telem.rail_pwr[RAIL_UNCORE],
                           dvfs.vcode_ack[RAIL_UNCORE], dvfs.vcode_out[RAIL_UNCORE], dvfs.rail_busy,
                           therm.zone_temp[ZONE_UNCORE], tick.epoch_tick, tick.pair_phase,
                           tick.timestamp};

endmodule
