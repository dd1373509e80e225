// ============================================================================
// lyr_climb_fit.sv : best member, poorer clusters and crossing fit
// ============================================================================

module lyr_climb_fit
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned PROD_W = 32,
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned HEAD_W = 34,
    parameter int unsigned PART_W = 23,
    parameter int unsigned MATCHES = NUM_CLUSTERS - 1
) (
    input logic clk,
    input logic rst_n,
    input logic abort,

    // Schedule and the product seen in this slot
    input logic                       post_on,
    input logic [         SLOT_W-1:0] slot,
    input logic                       seen_rank_first,
    input logic                       seen_rank,
    input logic                       seen_band,
    input logic                       seen_left,
    input logic                       seen_right,
    input logic                       seen_free,
    input logic [  CLUSTER_IDX_W-1:0] seen_index,
    input logic                       seen_neg,
    input logic [  CLUSTER_IDX_W-1:0] seen_low,
    input logic [  CLUSTER_IDX_W-1:0] seen_high,
    input logic                       seen_class_above,
    input logic                       seen_class_both,
    input logic                       seen_neg_low,
    input logic                       seen_neg_high,
    input logic [         PROD_W-1:0] product,

    // Cluster terms and the headroom
    input grad_t       [NUM_CLUSTERS-1:0] grad_p_filt,
    input logic        [NUM_CLUSTERS-1:0] elastic,
    input logic        [NUM_CLUSTERS-1:0] kept,
    input logic        [          15:0]   rail_cost,
    input logic signed [    HEAD_W-1:0]   headroom,
    input logic        [          15:0]   cross_room,
    input logic        [NUM_CLUSTERS-1:0] held,

    // Match winners, the last the best member, and the fit
    output logic [MATCHES-1:0][CLUSTER_IDX_W-1:0] winner,
    output logic [       NUM_CLUSTERS-1:0]        poorer,
    output logic                                  fits
);

  // verilog_format: off
  localparam int unsigned ACC_W     = HEAD_W + 1;
  localparam int unsigned ROOM_W    = PART_W + 5;
  localparam int unsigned LOW_W     = 17;
  localparam int unsigned WIDE_W    = PROD_W + 2;
  localparam int unsigned HIGH_W    = WIDE_W - LOW_W;
  localparam int unsigned ROOM_HIGH = 1 << PART_W;
  localparam int unsigned ROOM_LOW  = 1 << (PART_W + 3);
  localparam logic [SLOT_W-1:0] SLOT_LIMIT = SLOT_W'(58);
  localparam logic [SLOT_W-1:0] SLOT_SPARE = SLOT_W'(59);
  localparam logic [SLOT_W-1:0] SLOT_ROOM  = SLOT_W'(60);
  // verilog_format: on

  typedef logic [CLUSTER_IDX_W-1:0] idx_t;
  typedef logic signed [ACC_W-1:0] acc_t;
  typedef logic signed [ROOM_W-1:0] room_t;
  typedef logic [WIDE_W-1:0] wide_t;

  // Register enables
  logic en_rank_first;
  logic en_rank;
  logic en_band;
  logic en_left;
  logic en_low;
  logic en_high;
  logic en_limit;
  logic en_spare;
  logic en_room;
  logic en_room_sum;

  // ==========================================================================
  // Ranking: the first product of a match waits for the second
  // ==========================================================================
  logic [PROD_W-1:0]  rank_first_q;
  idx_t [MATCHES-1:0] winner_q;
  idx_t               best;
  logic               challenger_wins;
  logic               ratio_above;

  assign best          = winner_q[MATCHES-1];
  assign en_rank_first = seen_rank_first;
  assign en_rank       = seen_rank;

  // The first product is |y_high|·q_low and the second |y_low|·q_high, and
  // the higher index wins on a ratio when y_high·q_low > y_low·q_high
  always_comb begin
    case ({seen_neg_high, seen_neg_low})
      2'b00:   ratio_above = rank_first_q > product;
      2'b01:   ratio_above = (rank_first_q != '0) || (product != '0);
      2'b10:   ratio_above = 1'b0;
      default: ratio_above = rank_first_q < product;
    endcase
    challenger_wins = seen_class_above || (seen_class_both && ratio_above);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rank_first_q <= '0;
    end else if (en_rank_first) begin
      rank_first_q <= product;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      winner_q <= '0;
    end else if (en_rank) begin
      winner_q[seen_index] <= challenger_wins ? seen_high : seen_low;
    end
  end

  // ==========================================================================
  // Poorer clusters: D·C' + s·|G_T|·C' − G'·G_P below 0
  // ==========================================================================
  // The 34-bit sum is split at bit 17 over two slots: the low part and its
  // carry in the slot of G'·G_P, the sign of the high part in the next. A
  // single slot left no margin for the three-term carry chain.
  logic [  PROD_W-1:0]     band_q;
  logic [  PROD_W-1:0]     left_q;
  logic                    left_neg_q;
  logic [   HIGH_W-1:0]    left_high_q;
  logic [   HIGH_W-1:0]    right_high_q;
  logic [           1:0]   carry_q;
  idx_t                    low_index_q;
  logic                    high_due_q;
  logic [NUM_CLUSTERS-1:0] poorer_q;
  logic [NUM_CLUSTERS-1:0] eligible;
  wide_t                   left_wide;
  wide_t                   right_wide;
  wide_t                   band_wide;
  logic [           1:0]   low_carry;
  logic [    HIGH_W-1:0]   high_sum;

  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      eligible[c] = kept[c] && elastic[c] && !grad_p_filt[c][GRAD_W-1] && (grad_p_filt[c] != '0);
    end
  end

  assign en_band = seen_band;
  assign en_left = seen_left;
  assign en_low  = seen_right;
  assign en_high = seen_right || high_due_q;

  // s·T as its one's complement and a carry, −P likewise
  assign band_wide  = wide_t'(band_q);
  assign left_wide  = {{(WIDE_W - PROD_W) {left_neg_q}}, left_q};
  assign right_wide = ~wide_t'(product);
  assign low_carry  = 2'(((LOW_W + 2)'(band_wide[LOW_W-1:0]) +
                         (LOW_W + 2)'(left_wide[LOW_W-1:0]) +
                         (LOW_W + 2)'(right_wide[LOW_W-1:0]) + (LOW_W + 2)'(left_neg_q) +
                         (LOW_W + 2)'(1)) >> LOW_W);
  assign high_sum   = band_wide[WIDE_W-1:LOW_W] + left_high_q + right_high_q + HIGH_W'(carry_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_q <= '0;
    end else if (en_band) begin
      band_q <= product;
    end
  end

  // The left term is stored already complemented, because a sign flop that
  // fanned out to every bit in front of the adders missed the margin
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_q     <= '0;
      left_neg_q <= 1'b0;
    end else if (en_left) begin
      left_q     <= product ^ {PROD_W{seen_neg}};
      left_neg_q <= seen_neg;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_high_q  <= '0;
      right_high_q <= '0;
      carry_q      <= '0;
      low_index_q  <= '0;
    end else if (en_low) begin
      left_high_q  <= left_wide[WIDE_W-1:LOW_W];
      right_high_q <= right_wide[WIDE_W-1:LOW_W];
      carry_q      <= low_carry;
      low_index_q  <= seen_index;
    end
  end

  // A stop drops the high half still in flight, so that nothing is written
  // once the climber is idle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_due_q <= 1'b0;
      poorer_q   <= '0;
    end else if (en_high) begin
      high_due_q <= seen_right && !abort;
      if (high_due_q && !abort) begin
        poorer_q[low_index_q] <= eligible[low_index_q] && high_sum[HIGH_W-1];
      end
    end
  end

  // ==========================================================================
  // Fit: H − D_R, plus what the poorer clusters free, against the best
  // member's step
  // ==========================================================================
  // Both sides add the same F and meet the same C_min, so the lower of H and
  // H_X goes through one sum. H_X of 65535 leaves the current side out.
  // H − D_R is held to [−2^26, 2^23] before the sums: F is below 2^26 and
  // the best member's step below 2^23, so the verdict is the same and the
  // sums stay 28 bits wide.
  typedef logic signed [HEAD_W-1:0] head_t;

  head_t limit_room_q;
  logic  current_side;
  acc_t  spare_q;
  room_t room_q;
  room_t spare_held;
  logic  counted;

  assign current_side = (cross_room != 16'hFFFF) && (head_t'({1'b0, cross_room}) < headroom);
  assign en_limit     = post_on && (slot == SLOT_LIMIT);
  assign en_spare     = post_on && (slot == SLOT_SPARE);
  assign en_room     = post_on && (slot == SLOT_ROOM);
  assign counted     = seen_free && (seen_index != best) &&
                       (poorer_q[seen_index] || (held[seen_index] && eligible[seen_index]));
  assign en_room_sum = en_room || counted;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_room_q <= '0;
    end else if (en_limit) begin
      limit_room_q <= current_side ? head_t'({1'b0, cross_room}) : headroom;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_q <= '0;
    end else if (en_spare) begin
      spare_q <= acc_t'(limit_room_q) - acc_t'({1'b0, rail_cost});
    end
  end

  always_comb begin
    if (spare_q > acc_t'(ROOM_HIGH)) begin
      spare_held = room_t'(ROOM_HIGH);
    end else if (spare_q < -acc_t'(ROOM_LOW)) begin
      spare_held = -room_t'(ROOM_LOW);
    end else begin
      spare_held = room_t'(spare_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q <= '0;
    end else if (en_room_sum) begin
      room_q <= en_room ? spare_held : room_q + room_t'({1'b0, product[PART_W-1:0]});
    end
  end

  assign winner = winner_q;
  assign poorer = poorer_q;
  assign fits   = room_q >= room_t'({1'b0, product[PART_W-1:0]});

endmodule
