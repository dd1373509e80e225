// ============================================================================
// lyr_proxy_power.sv : cluster and rail power estimates on one multiplier
// ============================================================================

module lyr_proxy_power
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Voltage and rail steps
    input logic vmap_hit,
    input logic volt_hit,
    input logic vpoint_hit,
    input logic square_hit,
    input logic q_hit,
    input logic rail_hit,

    // Activity products and dynamic terms
    input logic                       act_issue,
    input logic [$clog2(NUM_ACT)-1:0] issue_count,
    input logic                       dyn_hit,
    input logic [  CLUSTER_IDX_W-1:0] dyn_cluster,

    // Cluster slot offsets
    input logic                     tpoint_hit,
    input logic                     corner_hit,
    input logic                     la_mul_hit,
    input logic                     lb_mul_hit,
    input logic                     la_hit,
    input logic                     lb_hit,
    input logic                     p_mul_hit,
    input logic                     lv_mul_hit,
    input logic                     p_hit,
    input logic                     leak_hit,
    input logic                     est_mul_hit,
    input logic                     est_hit,
    input logic [CLUSTER_IDX_W-1:0] tpoint_cluster,
    input logic [CLUSTER_IDX_W-1:0] p_mul_cluster,
    input logic [CLUSTER_IDX_W-1:0] est_cluster,

    // Rail estimate passes
    input logic   est_running,
    input vcode_t est_pass_vcode,

    // Snapshot, batch and scale
    input logic                                  snap_stale,
    input sample_t                               snap_vmed,
    input vcode_t                                snap_vcode,
    input temp_t   [NUM_CLUSTERS-1:0]            snap_temp,
    input logic    [     NUM_ACT-1:0][ACT_W-1:0] batch,
    input scale_t                                scale,

    // Settings and tables
    input logic        [15:0] vmap_slope,
    input sample_t            vmap_offset,
    input logic        [ 4:0] dyn_shift,
    input sample_t            leak_v_base,
    input logic        [ 3:0] leak_v_shift,
    input temp_t              leak_t_base,
    input logic        [ 3:0] leak_t_shift,
    input pwr_t               base_power,
    input leak_table_t        leak,
    input act_weight_t        act_weight,

    output pwr_t                    est_value,
    output logic [NUM_CLUSTERS-1:0] cluster_valid,
    output pwr_t [NUM_CLUSTERS-1:0] cluster_pwr,
    output logic                    rail_valid,
    output pwr_t                    rail_est
);

  // verilog_format: off
  localparam int unsigned MUL_W      = 16;
  localparam int unsigned PROD_W     = 2 * MUL_W;
  localparam int unsigned ACC_W      = PROD_W + 4;
  localparam int unsigned RACC_W     = PWR_W + 4;
  localparam int unsigned FRAC_W     = 8;
  localparam int unsigned POINT_W    = 3;
  // verilog_format: on

  typedef logic [MUL_W-1:0] operand_t;
  typedef logic [PROD_W-1:0] product_t;
  typedef logic [POINT_W-1:0] point_t;
  typedef logic [FRAC_W-1:0] frac_t;
  typedef logic [LEAK_W-1:0] leak_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Grid point and 8-bit fraction of a value, held at both ends
  function automatic void grid_point(input logic [SAMPLE_W-1:0] value,
                                     input logic [SAMPLE_W-1:0] base, input logic [3:0] shift,
                                     output point_t point, output frac_t frac);
    logic  [SAMPLE_W-1:0] delta;
    logic  [SAMPLE_W-1:0] whole;
    frac_t                below;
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
  // Shared multiplier
  // ==========================================================================
  logic                        issue;
  operand_t                    operand_a;
  operand_t                    operand_b;
  product_t                    product_q;
  logic                        product_activity;
  logic                        product_first;

  // Operands of later stages, declared ahead of the mux
  sample_t                     volt_q;
  frac_t                       vfrac_q;
  point_t                      vpoint_q;
  operand_t                    q_q;
  operand_t [NUM_CLUSTERS-1:0] dyn_q;
  frac_t                       tfrac_q;
  point_t                      tpoint_q;
  leak_t    [             3:0] corner_q;
  leak_t                       la_q;
  leak_t                       lb_q;
  leak_t                       p_q;
  leak_t                       leak_q;
  logic     [        LEAK_W:0] est_sum;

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
    square_hit,
    vmap_hit
  };

  assign source_a[0] = est_running ? MUL_W'(est_pass_vcode) : MUL_W'(snap_vcode);
  assign source_b[0] = vmap_slope;
  assign source_a[1] = {volt_q, 4'd0};
  assign source_b[1] = {volt_q, 4'd0};
  assign source_a[2] = batch[issue_count];
  assign source_b[2] = act_weight[issue_count];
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
  logic             en_volt;
  logic             en_vpoint;
  logic             en_q;
  logic   [MUL_W:0] vmap_sum;
  point_t           vpoint_next;
  frac_t            vfrac_next;

  assign en_volt   = volt_hit;
  assign en_vpoint = vpoint_hit;
  assign en_q      = q_hit;
  assign vmap_sum  = (MUL_W + 1)'(vmap_offset) + (MUL_W + 1)'(product_q[FRAC_W+:MUL_W]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      volt_q <= '0;
    end else if (en_volt) begin
      if (!snap_stale && !est_running) begin
        volt_q <= snap_vmed;
      end else if (vmap_sum[MUL_W:SAMPLE_W] != '0) begin
        volt_q <= '1;
      end else begin
        volt_q <= vmap_sum[SAMPLE_W-1:0];
      end
    end
  end

  always_comb begin
    grid_point(volt_q, leak_v_base, leak_v_shift, vpoint_next, vfrac_next);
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
  localparam int unsigned LOW_W = ACC_W / 2;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  logic                  en_acc;
  logic     [ LOW_W-1:0] acc_low_q;
  logic     [HIGH_W-1:0] acc_high_q;
  logic                  acc_carry_q;
  logic     [   LOW_W:0] low_sum;
  logic     [HIGH_W-1:0] high_sum;
  logic     [ ACC_W-1:0] acc_total;
  logic     [ ACC_W-1:0] acc_shifted;
  operand_t              dyn_next;

  assign en_acc = product_activity;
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
  assign acc_shifted = acc_total >> dyn_shift;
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
    grid_point(SAMPLE_W'(snap_temp[tpoint_cluster]), SAMPLE_W'(leak_t_base), leak_t_shift,
               tpoint_next, tfrac_next);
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
      corner_q[0] <= leak[{vpoint_q, tpoint_q}];
      corner_q[1] <= leak[{vpoint_q, tpoint_up}];
      corner_q[2] <= leak[{vpoint_up, tpoint_q}];
      corner_q[3] <= leak[{vpoint_up, tpoint_up}];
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
  logic [        PROD_W:0] scaled;
  pwr_t                    est_next;
  pwr_t [NUM_CLUSTERS-1:0] est_q;
  logic [NUM_CLUSTERS-1:0] en_est;
  logic [NUM_CLUSTERS-1:0] cluster_valid_q;
  logic                    en_cluster_valid;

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
  assign en_rail       = rail_hit;
  assign en_rail_valid = en_rail || rail_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      racc_q <= '0;
    end else if (en_racc) begin
      racc_q <= (cluster_valid_q[0] ? RACC_W'(base_power) : racc_q) + RACC_W'(est_written);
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

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign est_value     = est_next;
  assign cluster_valid = cluster_valid_q;
  assign cluster_pwr   = est_q;
  assign rail_valid    = rail_valid_q;
  assign rail_est      = rail_q;

endmodule
