// ============================================================================
// lyr_limit_lambda.sv : price of a watt, moved at each pair end
// ============================================================================

module lyr_limit_lambda
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                        enabled,
    input logic                        climbing,
    input logic                        commit,
    input logic                        price_valid,
    input logic                        ceil_active,
    input logic        [  PWR_W+1:0]   asks,
    input logic        [  PWR_W+1:0]   ask_max,
    input logic signed [  PWR_W+2:0]   room,
    input logic        [        3:0]   lambda_shift,
    input logic        [        3:0]   lambda_span,
    input lambda_t                     lambda_move,
    input lambda_t                     lambda_min,
    input lambda_t                     lambda_max,

    output lambda_t lambda,
    output logic    lambda_valid
);

  // verilog_format: off
  localparam int unsigned ASK_W    = PWR_W + 2;
  localparam int unsigned ROOM_W   = PWR_W + 3;
  localparam int unsigned TERM_W   = ROOM_W + 1;
  localparam int unsigned LSUM_W   = TERM_W + 1;
  localparam int unsigned LSHIFT_W = 4;
  // verilog_format: on

  // ==========================================================================
  // Stages
  // ==========================================================================
  // Strobe, move and load, each dropped by a hold
  logic                       hold;
  logic                       en_lambda_pipe;
  logic                       en_cut;
  logic        [         1:0] lambda_stage_q;
  logic                       en_term;
  logic                       en_move;
  logic                       en_history;
  logic                       en_sign;
  logic                       en_lambda;
  logic                       en_lambda_valid;
  logic                       lambda_load;
  logic                       history_clear;
  logic signed [  TERM_W-1:0] error;
  logic signed [  TERM_W-1:0] ask_max_wide;
  logic signed [  TERM_W-1:0] scaled_q;
  logic                       over_ask_q;
  logic                       cut_q;
  logic                       cut_taken_q;
  logic                       cut_next;
  logic                       keep_lambda;
  logic        [LSHIFT_W-1:0] lambda_span_q;
  lambda_t                    lambda_move_q;
  lambda_t                    lambda_low_q;
  lambda_t                    lambda_high_q;
  logic signed [  TERM_W-1:0] move_q;
  logic        [LSHIFT_W-1:0] extra_q;
  logic                       sign_q;
  logic                       sign_valid_q;
  lambda_t                    lambda_q;
  logic                       lambda_valid_q;

  assign hold            = !enabled || !climbing;
  assign history_clear   = hold || commit;
  assign en_term         = price_valid && !hold;
  assign en_move         = lambda_stage_q[0] && !hold;
  assign en_history      = (en_move && !keep_lambda)
                         || (history_clear && ((extra_q != '0) || sign_valid_q));
  assign en_sign         = en_move && !commit && !keep_lambda;
  assign lambda_load     = lambda_stage_q[1] && !hold;
  assign en_lambda       = lambda_load || (hold && (lambda_q != lambda_min));
  assign en_lambda_valid = lambda_load || lambda_valid_q;
  assign en_lambda_pipe  = en_term || (lambda_stage_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_stage_q <= '0;
    end else if (en_lambda_pipe) begin
      lambda_stage_q <= {en_move, en_term};
    end
  end

  // --------------------------------------------------------------------------
  // Ceiling cut since the last strobe
  // --------------------------------------------------------------------------
  // A strobe reads the ceiling of its own cycle as well as the flag, and the
  // flag then clears, so a cut is counted by exactly one strobe
  assign cut_next = !(hold || price_valid) && (cut_q || ceil_active);
  assign en_cut   = cut_next != cut_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cut_q <= 1'b0;
    end else if (en_cut) begin
      cut_q <= cut_next;
    end
  end

  // --------------------------------------------------------------------------
  // Error and settings at the strobe
  // --------------------------------------------------------------------------
  // The error is shifted by LAMBDA_SHIFT here and by the extra shift in the
  // next cycle, which keeps the shift chain out of the move cycle. Two floor
  // shifts in turn equal one by their sum, and keep the error's sign. An
  // empty range collapses onto LAMBDA_MAX, which makes the clamp below
  // independent of its order.
  assign error        = $signed({{(TERM_W - ASK_W) {1'b0}}, asks}) - TERM_W'(room);
  assign ask_max_wide = $signed({{(TERM_W - ASK_W) {1'b0}}, ask_max});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scaled_q      <= '0;
      over_ask_q    <= 1'b0;
      cut_taken_q   <= 1'b0;
      lambda_span_q <= '0;
      lambda_move_q <= '0;
      lambda_low_q  <= '0;
      lambda_high_q <= '0;
    end else if (en_term) begin
      scaled_q      <= error >>> lambda_shift;
      over_ask_q    <= (error > ask_max_wide) || (error < -ask_max_wide);
      cut_taken_q   <= cut_q || ceil_active;
      lambda_span_q <= lambda_span;
      lambda_move_q <= lambda_move;
      lambda_low_q  <= (lambda_min > lambda_max) ? lambda_max : lambda_min;
      lambda_high_q <= lambda_max;
    end
  end

  // --------------------------------------------------------------------------
  // Extra shift
  // --------------------------------------------------------------------------
  logic signed [  TERM_W-1:0] move_wide;
  logic                       error_neg;
  logic                       sign_flip;
  logic                       sign_same;
  logic        [LSHIFT_W-1:0] extra_next;
  logic signed [  TERM_W-1:0] shifted;
  logic signed [  TERM_W-1:0] bounded;

  assign error_neg   = scaled_q[TERM_W-1];
  assign keep_lambda = cut_taken_q && error_neg;
  assign sign_flip   = sign_valid_q && (error_neg != sign_q);
  assign sign_same   = sign_valid_q && (error_neg == sign_q);

  always_comb begin
    if (over_ask_q) begin
      extra_next = '0;
    end else if (sign_flip) begin
      extra_next = (extra_q >= lambda_span_q) ? lambda_span_q : extra_q + LSHIFT_W'(1);
    end else if (sign_same && (extra_q != '0)) begin
      extra_next = extra_q - LSHIFT_W'(1);
    end else begin
      extra_next = extra_q;
    end
  end

  // --------------------------------------------------------------------------
  // Move and its bound
  // --------------------------------------------------------------------------
  assign shifted   = scaled_q >>> extra_next;
  assign move_wide = $signed({{(TERM_W - LAMBDA_W) {1'b0}}, lambda_move_q});

  // After a ceiling cut the headroom measures the cut, so λ may rise but not
  // fall
  always_comb begin
    if (keep_lambda) begin
      bounded = '0;
    end else if ((lambda_move_q != '0) && (shifted > move_wide)) begin
      bounded = move_wide;
    end else if ((lambda_move_q != '0) && (shifted < -move_wide)) begin
      bounded = -move_wide;
    end else begin
      bounded = shifted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      move_q <= '0;
    end else if (en_move) begin
      move_q <= bounded;
    end
  end

  // --------------------------------------------------------------------------
  // Sign history
  // --------------------------------------------------------------------------
  // A commit or a hold in the move cycle wins over the strobe's update, but
  // the move itself still uses the history it read
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      extra_q      <= '0;
      sign_valid_q <= 1'b0;
    end else if (en_history) begin
      extra_q      <= history_clear ? '0 : extra_next;
      sign_valid_q <= !history_clear;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sign_q <= 1'b0;
    end else if (en_sign) begin
      sign_q <= error_neg;
    end
  end

  // --------------------------------------------------------------------------
  // Sum and clamp
  // --------------------------------------------------------------------------
  logic signed [LSUM_W-1:0] sum;

  assign sum = $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_q}) + LSUM_W'(move_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_q <= '0;
    end else if (en_lambda) begin
      if (hold) begin
        lambda_q <= lambda_min;
      end else if (sum < $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_low_q})) begin
        lambda_q <= lambda_low_q;
      end else if (sum > $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_high_q})) begin
        lambda_q <= lambda_high_q;
      end else begin
        lambda_q <= sum[LAMBDA_W-1:0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_valid_q <= 1'b0;
    end else if (en_lambda_valid) begin
      lambda_valid_q <= lambda_load;
    end
  end

  assign lambda       = lambda_q;
  assign lambda_valid = lambda_valid_q;

endmodule
