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
    input logic                        price_valid,
    input logic        [  PWR_W+1:0]   asks,
    input logic signed [  PWR_W+2:0]   room,
    input logic        [        3:0]   lambda_shift,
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
  // Three stages from the climber's price strobe: error, sum, clamp
  logic                       hold;
  logic                       en_lambda_pipe;
  logic        [         1:0] lambda_stage_q;
  logic                       en_term;
  logic                       en_sum;
  logic                       en_lambda;
  logic                       en_lambda_valid;
  logic                       lambda_load;
  logic signed [  TERM_W-1:0] term_q;
  logic        [LSHIFT_W-1:0] lambda_shift_q;
  lambda_t                    lambda_low_q;
  lambda_t                    lambda_high_q;
  logic signed [  LSUM_W-1:0] sum_q;
  lambda_t                    lambda_q;
  logic                       lambda_valid_q;

  assign hold            = !enabled || !climbing;
  assign en_term         = price_valid && !hold;
  assign en_sum          = lambda_stage_q[0];
  assign lambda_load     = lambda_stage_q[1] && !hold;
  assign en_lambda       = lambda_load || (hold && (lambda_q != lambda_min));
  assign en_lambda_valid = lambda_load || lambda_valid_q;
  assign en_lambda_pipe  = en_term || (lambda_stage_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_stage_q <= '0;
    end else if (en_lambda_pipe) begin
      lambda_stage_q <= {lambda_stage_q[0], en_term};
    end
  end

  // --------------------------------------------------------------------------
  // Error: asks less headroom
  // --------------------------------------------------------------------------
  // The settings are taken with the error, and an empty range collapses onto
  // LAMBDA_MAX, which makes the clamp below independent of its order
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      term_q         <= '0;
      lambda_shift_q <= '0;
      lambda_low_q   <= '0;
      lambda_high_q  <= '0;
    end else if (en_term) begin
      term_q         <= $signed({{(TERM_W - ASK_W) {1'b0}}, asks}) - TERM_W'(room);
      lambda_shift_q <= lambda_shift;
      lambda_low_q   <= (lambda_min > lambda_max) ? lambda_max : lambda_min;
      lambda_high_q  <= lambda_max;
    end
  end

  // --------------------------------------------------------------------------
  // Sum and clamp
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (en_sum) begin
      sum_q <= $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_q}) +
               LSUM_W'(term_q >>> lambda_shift_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lambda_q <= '0;
    end else if (en_lambda) begin
      if (hold) begin
        lambda_q <= lambda_min;
      end else if (sum_q < $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_low_q})) begin
        lambda_q <= lambda_low_q;
      end else if (sum_q > $signed({{(LSUM_W - LAMBDA_W) {1'b0}}, lambda_high_q})) begin
        lambda_q <= lambda_high_q;
      end else begin
        lambda_q <= sum_q[LAMBDA_W-1:0];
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
