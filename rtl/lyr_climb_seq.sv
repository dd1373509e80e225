// ============================================================================
// lyr_climb_seq.sv : pair-end schedule, multiplier and phase tests
// ============================================================================

module lyr_climb_seq
  import lyr_pkg::*;
#(
    parameter int unsigned CNT_W  = 9,
    parameter int unsigned MUL_W  = 16,
    parameter int unsigned PROD_W = 32,
    parameter int unsigned REF_W  = WORK_SUM_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic go,
    input logic abort,
    input logic commit,
    input logic pair_open,
    input logic commit_in_pair,
    input logic pair_ok,
    input logic [NUM_CLUSTERS-1:0] skip,

    // Pair data
    input work_sum_t [             1:0][NUM_CLUSTERS-1:0] work_sum,
    input logic      [NUM_CLUSTERS-1:0]                   sign,
    input fcode_t    [NUM_CLUSTERS-1:0]                   code_up,
    input fcode_t    [NUM_CLUSTERS-1:0]                   code_down,
    input fcode_t    [NUM_CLUSTERS-1:0]                   base,
    input logic      [NUM_CLUSTERS-1:0][       REF_W-1:0] ref_sum,
    input fcode_t    [NUM_CLUSTERS-1:0]                   ref_base,
    input logic      [NUM_CLUSTERS-1:0]                   ref_valid,
    input logic      [             7:0]                   phase_thr,

    // Multiplier operands of the gradient and budget passes
    input logic             grad_mul_en,
    input logic [MUL_W-1:0] grad_mul_x,
    input logic [MUL_W-1:0] grad_mul_y,
    input logic             budget_mul_en,
    input logic [MUL_W-1:0] budget_mul_x,
    input logic [MUL_W-1:0] budget_mul_y,

    // Schedule
    output logic                     busy,
    output logic                     done,
    output logic                     first,
    output logic                     grad_on,
    output logic [              4:0] grad_slot,
    output logic [CLUSTER_IDX_W-1:0] grad_cluster,
    output logic [       PROD_W-1:0] product,

    // Pair outcome
    output logic                    pair_valid,
    output logic                    pair_commit,
    output logic                    end_commit,
    output logic [NUM_CLUSTERS-1:0] measured,
    output logic [NUM_CLUSTERS-1:0] flag_halves,
    output logic [NUM_CLUSTERS-1:0] flag_pairs
);

  // --------------------------------------------------------------------------
  // Schedule constants
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam logic [CNT_W-1:0] CNT_PHASE = CNT_W'(3);
  localparam logic [CNT_W-1:0] CNT_GRAD  = CNT_W'(131);
  localparam logic [CNT_W-1:0] CNT_CHECK = CNT_W'(2);
  localparam logic [CNT_W-1:0] CNT_LAST  = CNT_W'(386);
  localparam int unsigned      NORM_W    = 6;
  localparam int unsigned      MANT_W    = 15;
  localparam int unsigned      SUM_W     = WORK_SUM_W + 1;
  // verilog_format: on

  typedef logic [MANT_W-1:0] mant_t;
  typedef logic [NORM_W-1:0] norm_t;

  // Register enables
  logic                     en_busy;
  logic                     en_count;
  logic                     en_latch;
  logic                     en_mul;
  logic                     en_operand;
  logic                     en_operand_flag;

  // ==========================================================================
  // Schedule counter
  // ==========================================================================
  // Count 0 is the cycle after the pair tick. The slot and cluster of each
  // pass are decoded from the next count and registered, so that the wide
  // operand and data selects start from flops.
  logic                     busy_q;
  logic [        CNT_W-1:0] count_q;
  logic                     last;
  logic                     busy_next;
  logic [        CNT_W-1:0] count_next;
  logic [              6:0] phase_next;
  logic [              7:0] grad_next;
  logic                     phase_on_q;
  logic [              3:0] phase_slot_q;
  logic [CLUSTER_IDX_W-1:0] phase_cl_q;
  logic                     grad_on_q;
  logic [              4:0] grad_slot_q;
  logic [CLUSTER_IDX_W-1:0] grad_cl_q;

  assign last       = busy_q && (count_q == CNT_LAST);
  assign busy_next  = !abort && (go || (busy_q && !last));
  assign count_next = go ? '0 : count_q + CNT_W'(1);
  assign phase_next = 7'(count_next - CNT_PHASE);
  assign grad_next  = 8'(count_next - CNT_GRAD);
  assign en_busy    = go || abort || last;
  assign en_count   = busy_q || go;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= 1'b0;
    end else if (en_busy) begin
      busy_q <= busy_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q      <= '0;
      phase_on_q   <= 1'b0;
      phase_slot_q <= '0;
      phase_cl_q   <= '0;
      grad_on_q    <= 1'b0;
      grad_slot_q  <= '0;
      grad_cl_q    <= '0;
    end else if (en_count) begin
      count_q      <= count_next;
      phase_on_q   <= busy_next && (count_next >= CNT_PHASE) && (count_next < CNT_GRAD);
      phase_slot_q <= phase_next[3:0];
      phase_cl_q   <= phase_next[4+:CLUSTER_IDX_W];
      grad_on_q    <= busy_next && (count_next >= CNT_GRAD) && (count_next <= CNT_LAST);
      grad_slot_q  <= grad_next[4:0];
      grad_cl_q    <= grad_next[5+:CLUSTER_IDX_W];
    end
  end

  assign busy         = busy_q;
  assign done         = last;
  assign grad_on      = grad_on_q;
  assign grad_slot    = grad_slot_q;
  assign grad_cluster = grad_cl_q;

  // ==========================================================================
  // Pair outcome latched at the start
  // ==========================================================================
  logic                    pair_valid_q;
  logic                    pair_commit_q;
  logic                    end_commit_q;
  logic [NUM_CLUSTERS-1:0] measured_q;

  logic                    check;

  // The limits and tops are formed a cycle after the first, so a stop in the
  // first cycle takes no sample at all
  assign first    = busy_q && (count_q == '0) && !abort;
  assign check    = busy_q && (count_q == CNT_CHECK);
  assign en_latch = go || first || check;

  // The pair's own flags are taken at the tick. A commit at that tick is
  // normally seen one cycle later, and a pulse in the tick cycle counts too.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_valid_q  <= 1'b0;
      pair_commit_q <= 1'b0;
      end_commit_q  <= 1'b0;
      measured_q    <= '0;
    end else if (en_latch) begin
      if (go) begin
        pair_valid_q <= pair_open;
        end_commit_q <= commit;
      end
      if (first) begin
        pair_commit_q <= commit_in_pair;
        end_commit_q  <= end_commit_q || commit;
        measured_q    <= (pair_valid_q && !commit_in_pair) ? ~skip : '0;
      end

      // The sample counts are complete two cycles after the tick
      if (check) begin
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          measured_q[c] <= measured_q[c] && pair_ok && (code_up[c] != code_down[c]);
        end
      end
    end
  end

  assign pair_valid  = pair_valid_q;
  assign pair_commit = pair_commit_q;
  assign end_commit  = end_commit_q;
  assign measured    = measured_q;

  // ==========================================================================
  // Phase pass: slot and cluster
  // ==========================================================================
  logic                     phase_on;
  logic [              3:0] slot;
  logic [CLUSTER_IDX_W-1:0] cl;

  assign phase_on = phase_on_q;
  assign slot     = phase_slot_q;
  assign cl       = phase_cl_q;

  logic [4:0] phase_state;

  assign phase_state = {phase_on, slot};

  function automatic logic at(input logic [4:0] state, input logic [3:0] k);
    return state == {1'b1, k};
  endfunction

  // --------------------------------------------------------------------------
  // Cluster data, up half and down half
  // --------------------------------------------------------------------------
  work_sum_t sum_up;
  work_sum_t sum_down;
  fcode_t    f_up;
  fcode_t    f_down;
  fcode_t    b_now;
  fcode_t    b_ref;

  assign sum_up   = sign[cl] ? work_sum[0][cl] : work_sum[1][cl];
  assign sum_down = sign[cl] ? work_sum[1][cl] : work_sum[0][cl];
  assign f_up     = code_up[cl];
  assign f_down   = code_down[cl];
  assign b_now    = base[cl];
  assign b_ref    = ref_base[cl];

  // Shift that leaves the highest set bit at bit 14
  function automatic norm_t norm_shift(input logic [SUM_W-1:0] value);
    norm_t shift;
    shift = '0;
    for (int i = MANT_W; i < SUM_W; i++) begin
      if (value[i]) begin
        shift = NORM_W'(i - (MANT_W - 1));
      end
    end
    return shift;
  endfunction

  // --------------------------------------------------------------------------
  // Slot registers
  // --------------------------------------------------------------------------
  logic   [        WORK_W:0] mean_low_q;
  logic   [SUM_W-WORK_W-1:0] mean_high_q;
  logic   [       SUM_W-1:0] mean_sum;
  norm_t                     half_norm_q;
  norm_t                     pair_norm_q;
  mant_t                     up_q;
  mant_t                     down_q;
  mant_t                     high_mean_q;
  mant_t                     low_mean_q;
  fcode_t                    base_high_q;
  fcode_t                    base_low_q;
  logic   [       MUL_W-1:0] width_q;
  logic   [       MUL_W-1:0] width_pair_q;
  logic   [      PROD_W-1:0] cross_q;
  logic   [      PROD_W-1:0] cross_pair_q;
  logic   [             3:0] test_q;
  logic   [NUM_CLUSTERS-1:0] flag_halves_q;
  logic   [NUM_CLUSTERS-1:0] flag_pairs_q;
  logic   [      PROD_W-1:0] mul_q;
  logic   [       SUM_W-1:0] high_sum;
  logic   [       SUM_W-1:0] low_sum;
  logic                      present_high;

  assign mean_sum     = {mean_high_q, mean_low_q[WORK_W-1:0]};
  assign present_high = (b_now >= b_ref);
  assign high_sum     = present_high ? mean_sum : ref_sum[cl];
  assign low_sum      = present_high ? ref_sum[cl] : mean_sum;

  // Slot 0: the cluster's sums, so that no adder follows the wide selects
  work_sum_t sum_up_q;
  work_sum_t sum_down_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_up_q   <= '0;
      sum_down_q <= '0;
    end else if (at(phase_state, 0)) begin
      sum_up_q   <= sum_up;
      sum_down_q <= sum_down;
    end
  end

  // Slot 1: low word of the pair sum
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_low_q <= '0;
    end else if (at(phase_state, 1)) begin
      mean_low_q <= {1'b0, sum_up_q[WORK_W-1:0]} + {1'b0, sum_down_q[WORK_W-1:0]};
    end
  end

  // Slot 2: high part of the pair sum, shift of the halves
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_high_q <= '0;
      half_norm_q <= '0;
    end else if (at(phase_state, 2)) begin
      mean_high_q <= (SUM_W - WORK_W)'(sum_up_q[WORK_SUM_W-1:WORK_W]) +
                     (SUM_W - WORK_W)'(sum_down_q[WORK_SUM_W-1:WORK_W]) +
                     (SUM_W - WORK_W)'(mean_low_q[WORK_W]);
      half_norm_q <= norm_shift({1'b0, sum_up_q | sum_down_q});
    end
  end

  // Slot 3: halves to 15 bits, shift of the pair means
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q        <= '0;
      down_q      <= '0;
      pair_norm_q <= '0;
    end else if (at(phase_state, 3)) begin
      up_q        <= MANT_W'(sum_up_q >> half_norm_q);
      down_q      <= MANT_W'(sum_down_q >> half_norm_q);
      pair_norm_q <= norm_shift(mean_sum | ref_sum[cl]);
    end
  end

  // Slot 4: pair means to 15 bits, ordered by base code
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_mean_q <= '0;
      low_mean_q  <= '0;
      base_high_q <= '0;
      base_low_q  <= '0;
    end else if (at(phase_state, 4)) begin
      high_mean_q <= MANT_W'(high_sum >> pair_norm_q);
      low_mean_q  <= MANT_W'(low_sum >> pair_norm_q);
      base_high_q <= present_high ? b_now : b_ref;
      base_low_q  <= present_high ? b_ref : b_now;
    end
  end

  // Band widths, halved so that they fit the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_q <= '0;
    end else if (at(phase_state, 7)) begin
      width_q <= MUL_W'(mul_q >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      width_pair_q <= '0;
    end else if (at(phase_state, 11)) begin
      width_pair_q <= MUL_W'(mul_q >> 1);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_q <= '0;
    end else if (at(phase_state, 8)) begin
      cross_q <= mul_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cross_pair_q <= '0;
    end else if (at(phase_state, 12)) begin
      cross_pair_q <= mul_q;
    end
  end

  // Band tests: low edge of the halves, high edge, then the same pair to pair
  logic en_test;

  assign en_test = at(
      phase_state, 6
  ) || at(
      phase_state, 9
  ) || at(
      phase_state, 10
  ) || at(
      phase_state, 14
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_q <= '0;
    end else if (en_test) begin
      if (at(phase_state, 6)) begin
        test_q[0] <= (PROD_W'(up_q) << 8) < mul_q;
      end
      if (at(phase_state, 10)) begin
        test_q[1] <= (cross_q << 7) > mul_q;
      end
      if (at(phase_state, 9)) begin
        test_q[2] <= (PROD_W'(high_mean_q) << 8) < mul_q;
      end
      if (at(phase_state, 14)) begin
        test_q[3] <= (cross_pair_q << 7) > mul_q;
      end
    end
  end

  // Slot 15 writes the cluster's flags; a stale flag is never read, because
  // every cluster is written before the gradient pass.
  logic en_flags;

  assign en_flags = at(phase_state, 15);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flag_halves_q <= '0;
      flag_pairs_q  <= '0;
    end else if (en_flags) begin
      flag_halves_q[cl] <= measured_q[cl] && (test_q[0] || test_q[1]);
      flag_pairs_q[cl]  <= measured_q[cl] && ref_valid[cl] && (test_q[2] || test_q[3]);
    end
  end

  assign flag_halves = flag_halves_q;
  assign flag_pairs  = flag_pairs_q;

  // ==========================================================================
  // Multiplier
  // ==========================================================================
  // The operand selects of the budget and gradient units take most of the
  // slot, so operand y is split into 4-bit digits and the select slot only
  // reduces the four rows of each digit to a sum and a carry word. The next
  // slot compresses the digits and adds. A product is still seen two slots
  // after the slot that selects its operands.
  //
  // The rows of a digit reach bit 18, and so do both of its words, although
  // their sum can reach bit 19.
  // verilog_format: off
  localparam int unsigned DIGIT_W    = 4;
  localparam int unsigned NUM_DIGITS = MUL_W / DIGIT_W;
  localparam int unsigned PART_W     = MUL_W + DIGIT_W - 1;
  localparam int unsigned NUM_WORDS  = 2 * NUM_DIGITS;
  localparam int unsigned NUM_LEVELS = $clog2(NUM_WORDS) - 1;
  // verilog_format: on

  typedef logic [PROD_W-1:0] word_t;
  typedef logic [PART_W-1:0] part_t;

  typedef struct packed {
    word_t sum;
    word_t carry;
  } pair_t;

  typedef struct packed {
    part_t sum;
    part_t carry;
  } digit_t;

  logic   [     MUL_W-1:0] mul_x;
  logic   [     MUL_W-1:0] mul_y;
  logic                    phase_mul;
  logic   [           8:0] band_low;
  logic   [           8:0] band_high;
  digit_t [NUM_DIGITS-1:0] digit;
  digit_t [NUM_DIGITS-1:0] digit_q;
  word_t  [ NUM_WORDS-1:0] words;
  word_t                   product_sum;
  logic                    operand_valid_q;

  assign band_low  = 9'd256 - 9'(phase_thr);
  assign band_high = 9'd256 + 9'(phase_thr);

  always_comb begin
    phase_mul = 1'b1;
    mul_x     = '0;
    mul_y     = '0;
    case (slot)
      4'd4: begin
        mul_x = MUL_W'(band_low);
        mul_y = MUL_W'(down_q);
      end
      4'd5: begin
        mul_x = MUL_W'(band_high);
        mul_y = MUL_W'(f_up);
      end
      4'd6: begin
        mul_x = MUL_W'(up_q);
        mul_y = MUL_W'(f_down);
      end
      4'd7: begin
        mul_x = MUL_W'(band_low);
        mul_y = MUL_W'(low_mean_q);
      end
      4'd8: begin
        mul_x = MUL_W'(down_q);
        mul_y = width_q;
      end
      4'd9: begin
        mul_x = MUL_W'(band_high);
        mul_y = MUL_W'(base_high_q);
      end
      4'd10: begin
        mul_x = MUL_W'(high_mean_q);
        mul_y = MUL_W'(base_low_q);
      end
      4'd12: begin
        mul_x = MUL_W'(low_mean_q);
        mul_y = width_pair_q;
      end
      default: phase_mul = 1'b0;
    endcase
    // The budget unit drives zero operands outside its own slots, which never
    // meet the gradient pass. Its operands are therefore ORed in, so that its
    // late enable stays out of the select path.
    if (!phase_on) begin
      phase_mul = 1'b0;
      mul_x     = budget_mul_x | (grad_mul_en ? grad_mul_x : '0);
      mul_y     = budget_mul_y | (grad_mul_en ? grad_mul_y : '0);
    end
  end

  assign en_operand      = ((phase_on && phase_mul) || grad_mul_en || budget_mul_en) && !abort;
  assign en_operand_flag = en_operand || operand_valid_q;
  assign en_mul          = operand_valid_q;

  // Four words to two, as two carry-save adders in a row
  function automatic pair_t compress(input word_t a, input word_t b, input word_t c,
                                     input word_t d);
    word_t sum;
    word_t carry;
    pair_t result;
    sum          = a ^ b ^ c;
    carry        = ((a & b) | (a & c) | (b & c)) << 1;
    result.sum   = sum ^ carry ^ d;
    result.carry = ((sum & carry) | (sum & d) | (carry & d)) << 1;
    return result;
  endfunction

  // Digit rows to a sum and a carry word
  always_comb begin
    for (int n = 0; n < NUM_DIGITS; n++) begin
      pair_t pair;
      word_t [DIGIT_W-1:0] row;
      for (int j = 0; j < DIGIT_W; j++) begin
        row[j] = mul_y[n*DIGIT_W+j] ? (word_t'(mul_x) << j) : '0;
      end
      pair           = compress(row[0], row[1], row[2], row[3]);
      digit[n].sum   = PART_W'(pair.sum);
      digit[n].carry = PART_W'(pair.carry);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      digit_q <= '0;
    end else if (en_operand) begin
      digit_q <= digit;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operand_valid_q <= 1'b0;
    end else if (en_operand_flag) begin
      operand_valid_q <= en_operand;
    end
  end

  // Digit words halved at each level, then the final add
  always_comb begin
    for (int n = 0; n < NUM_DIGITS; n++) begin
      words[2*n]   = word_t'(digit_q[n].sum) << (n * DIGIT_W);
      words[2*n+1] = word_t'(digit_q[n].carry) << (n * DIGIT_W);
    end
    for (int level = 0; level < NUM_LEVELS; level++) begin
      for (int r = 0; r < (NUM_WORDS >> (level + 2)); r++) begin
        pair_t pair;
        pair         = compress(words[4*r], words[4*r+1], words[4*r+2], words[4*r+3]);
        words[2*r]   = pair.sum;
        words[2*r+1] = pair.carry;
      end
    end
    product_sum = words[0] + words[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_q <= '0;
    end else if (en_mul) begin
      mul_q <= product_sum;
    end
  end

  assign product = mul_q;

endmodule
