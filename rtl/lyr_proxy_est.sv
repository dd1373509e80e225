// ============================================================================
// lyr_proxy_est.sv : rail estimates at requested voltage codes
// ============================================================================

module lyr_proxy_est
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Request and answer
    input  logic         est_req,
    input  vcode_t [1:0] est_vcode,
    output logic         est_valid,
    output pwr_t   [1:0] est_rail,

    // Round steps
    input  logic   round_last,
    input  logic   pass_last,
    output logic   pending,
    output logic   running,
    output logic   pass,
    output vcode_t pass_vcode,

    // Cluster estimates of a pass
    input logic                     est_hit,
    input logic [CLUSTER_IDX_W-1:0] est_cluster,
    input pwr_t                     est_value,
    input pwr_t                     base_power
);

  localparam int unsigned SUM_W = PWR_W + 4;

  // ==========================================================================
  // Request
  // ==========================================================================
  // A request in the cycle that starts the passes waits for the next round,
  // because the passes have already taken the codes
  logic         start;
  logic         en_request;
  logic         pending_q;
  vcode_t [1:0] request_vcode_q;

  assign start      = round_last && pending_q;
  assign en_request = est_req || start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q       <= 1'b0;
      request_vcode_q <= '0;
    end else if (en_request) begin
      pending_q <= est_req;
      if (est_req) begin
        request_vcode_q <= est_vcode;
      end
    end
  end

  // ==========================================================================
  // Passes
  // ==========================================================================
  logic         en_run;
  logic         en_codes;
  logic         running_q;
  logic         pass_q;
  vcode_t [1:0] run_vcode_q;

  assign en_run   = start || (running_q && pass_last);
  assign en_codes = start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q <= 1'b0;
      pass_q    <= 1'b0;
    end else if (en_run) begin
      running_q <= start || !pass_q;
      pass_q    <= !start && !pass_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_vcode_q <= '0;
    end else if (en_codes) begin
      run_vcode_q <= request_vcode_q;
    end
  end

  // ==========================================================================
  // Estimate sums
  // ==========================================================================
  // Each cluster estimate is registered before the add, so that the
  // saturation of the scaled product and the sum sit in separate stages
  typedef struct packed {
    logic valid;
    logic first;
    logic last;
    logic pass;
  } tag_t;

  logic             en_value_tag;
  logic             en_value;
  logic             en_sum_tag;
  logic             en_sum;
  logic             en_first;
  logic             en_answer;
  logic             en_valid;
  tag_t             value_tag_q;
  pwr_t             value_q;
  logic             sum_valid_q;
  logic             sum_last_q;
  logic             sum_pass_q;
  logic [SUM_W-1:0] sum_q;
  pwr_t             sum_sat;
  pwr_t             first_q;
  pwr_t [      1:0] rail_q;
  logic             valid_q;

  assign en_value     = est_hit && running_q;
  assign en_value_tag = en_value || value_tag_q.valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_tag_q <= '0;
    end else if (en_value_tag) begin
      value_tag_q <= '{
          valid: en_value,
          first: (est_cluster == '0),
          last: (est_cluster == CLUSTER_IDX_W'(NUM_CLUSTERS - 1)),
          pass: pass_q
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q <= '0;
    end else if (en_value) begin
      value_q <= est_value;
    end
  end

  assign en_sum     = value_tag_q.valid;
  assign en_sum_tag = en_sum || sum_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_valid_q <= 1'b0;
      sum_last_q  <= 1'b0;
      sum_pass_q  <= 1'b0;
    end else if (en_sum_tag) begin
      sum_valid_q <= value_tag_q.valid;
      sum_last_q  <= value_tag_q.last;
      sum_pass_q  <= value_tag_q.pass;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else if (en_sum) begin
      sum_q <= (value_tag_q.first ? SUM_W'(base_power) : sum_q) + SUM_W'(value_q);
    end
  end

  // --------------------------------------------------------------------------
  // Answer
  // --------------------------------------------------------------------------
  assign sum_sat   = (sum_q[SUM_W-1:PWR_W] != '0) ? PWR_MAX : sum_q[PWR_W-1:0];
  assign en_first  = sum_valid_q && sum_last_q && !sum_pass_q;
  assign en_answer = sum_valid_q && sum_last_q && sum_pass_q;
  assign en_valid  = en_answer || valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= '0;
    end else if (en_first) begin
      first_q <= sum_sat;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_q <= '0;
    end else if (en_answer) begin
      rail_q <= {sum_sat, first_q};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (en_valid) begin
      valid_q <= en_answer;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign pending    = pending_q;
  assign running    = running_q;
  assign pass       = pass_q;
  assign pass_vcode = run_vcode_q[pass_q];
  assign est_valid  = valid_q;
  assign est_rail   = rail_q;

endmodule
