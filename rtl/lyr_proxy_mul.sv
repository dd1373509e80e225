// ============================================================================
// lyr_proxy_mul.sv : proxy's pipelined 16 x 16 multiplier
// ============================================================================

module lyr_proxy_mul (
    input logic clk,
    input logic rst_n,

    // Issue
    input logic        issue,
    input logic        activity,
    input logic        first,
    input logic [15:0] operand_a,
    input logic [15:0] operand_b,

    // Product, three cycles after its issue
    output logic [31:0] product,
    output logic        product_activity,
    output logic        product_first
);

  localparam int unsigned MUL_W     = 16;
  localparam int unsigned PROD_W    = 2 * MUL_W;
  localparam int unsigned DIGIT_W   = 4;
  localparam int unsigned NUM_PARTS = MUL_W / DIGIT_W;
  localparam int unsigned PART_W    = MUL_W + DIGIT_W;

  typedef logic [MUL_W-1:0] operand_t;
  typedef logic [PROD_W-1:0] product_t;
  typedef logic [PART_W-1:0] part_t;

  // ==========================================================================
  // Pipeline tags
  // ==========================================================================
  // Each product carries its valid flag and, for activity products, the
  // accumulate flags, so that no step decode sits in front of the adders
  typedef struct packed {
    logic valid;
    logic activity;
    logic first;
  } tag_t;

  logic en_tag;
  tag_t issue_tag;
  tag_t op_tag_q;
  tag_t part_tag_q;
  tag_t product_tag_q;

  assign issue_tag = '{valid: issue, activity: activity, first: first};
  assign en_tag    = issue || op_tag_q.valid || part_tag_q.valid || product_tag_q.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_tag_q      <= '0;
      part_tag_q    <= '0;
      product_tag_q <= '0;
    end else if (en_tag) begin
      op_tag_q      <= issue_tag;
      part_tag_q    <= op_tag_q;
      product_tag_q <= part_tag_q;
    end
  end

  // ==========================================================================
  // Operands, partial products, product
  // ==========================================================================
  // A full 16 x 16 product misses the cycle at the slow corner, so operand b
  // is split into 4-bit digits and the partial products are added in the
  // next step
  logic                     en_op;
  logic                     en_part;
  logic                     en_product;
  operand_t                 op_a_q;
  operand_t                 op_b_q;
  part_t    [NUM_PARTS-1:0] part_q;
  product_t                 product_sum;
  product_t                 product_q;

  assign en_op      = issue;
  assign en_part    = op_tag_q.valid;
  assign en_product = part_tag_q.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op_a_q <= '0;
      op_b_q <= '0;
    end else if (en_op) begin
      op_a_q <= operand_a;
      op_b_q <= operand_b;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_q <= '0;
    end else if (en_part) begin
      for (int n = 0; n < NUM_PARTS; n++) begin
        part_q[n] <= part_t'(op_a_q) * part_t'(op_b_q[n*DIGIT_W+:DIGIT_W]);
      end
    end
  end

  always_comb begin
    product_sum = '0;
    for (int n = 0; n < NUM_PARTS; n++) begin
      product_sum = product_sum + (PROD_W'(part_q[n]) << (n * DIGIT_W));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_q <= '0;
    end else if (en_product) begin
      product_q <= product_sum;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign product          = product_q;
  assign product_activity = product_tag_q.activity;
  assign product_first    = product_tag_q.first;

endmodule
