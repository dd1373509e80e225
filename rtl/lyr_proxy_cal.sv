// ============================================================================
// lyr_proxy_cal.sv : calibration scale of the power proxy
// ============================================================================

module lyr_proxy_cal
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Round steps
    input logic clamp,
    input logic sample,
    input logic compare,
    input logic form,
    input logic write,

    input logic      stale,
    input pwr_t      rail_est,
    input rail_pwr_t rail_pwr,

    // Active configuration
    input logic   [15:0] cal_us,
    input logic   [ 7:0] cal_step,
    input logic   [15:0] cal_dead,
    input scale_t        scale_min,
    input scale_t        scale_max,

    output scale_t       scale,
    output logic         at_min,
    output logic         at_max,
    output logic         bound_event,
    output logic   [1:0] bound_index,
    output scale_t       bound_scale
);

  localparam int unsigned SUM_W  = PWR_W + 1;
  localparam int unsigned STEP_W = SCALE_W + 2;

  typedef logic signed [STEP_W-1:0] step_t;

  // min(max(value, low), high), with the three compares side by side
  function automatic scale_t clamp_scale(input step_t value, input scale_t low, input scale_t high);
    logic below;
    logic above;
    logic empty;
    below = (value < step_t'({2'b00, low}));
    above = (value > step_t'({2'b00, high}));
    empty = (low > high);
    if (empty || (above && !below)) begin
      return high;
    end else if (below) begin
      return low;
    end else begin
      return value[SCALE_W-1:0];
    end
  endfunction

  // ==========================================================================
  // Error against the measured power
  // ==========================================================================
  logic      [     SUM_W-1:0] high_q;
  logic      [RAIL_PWR_W:0] low_q;
  rail_pwr_t             measured_q;
  logic                  raise_q;
  logic                  lower_q;
  logic                  en_sample;
  logic                  en_compare;

  assign en_sample  = sample;
  assign en_compare = compare;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      high_q     <= '0;
      low_q      <= '0;
      measured_q <= '0;
    end else if (en_sample) begin
      high_q     <= SUM_W'(rail_est) + SUM_W'(cal_dead);
      low_q      <= (RAIL_PWR_W + 1)'(rail_pwr) + (RAIL_PWR_W + 1)'(cal_dead);
      measured_q <= rail_pwr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raise_q <= 1'b0;
      lower_q <= 1'b0;
    end else if (en_compare) begin
      raise_q <= (SUM_W'(measured_q) > high_q);
      lower_q <= (SUM_W'(low_q) < SUM_W'(rail_est));
    end
  end

  // ==========================================================================
  // Interval count
  // ==========================================================================
  logic [15:0] count_q;
  logic [16:0] count_inc;
  logic [16:0] interval;
  logic        due;
  logic        due_q;
  logic        en_count;

  assign count_inc = {1'b0, count_q} + 17'd1;
  assign interval  = (cal_us == '0) ? 17'd1 : {1'b0, cal_us};
  assign due       = !stale && (count_inc >= interval);
  assign en_count  = write;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (en_count) begin
      if (stale || due_q) begin
        count_q <= '0;
      end else begin
        count_q <= count_inc[15:0];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Step
  // --------------------------------------------------------------------------
  step_t  stepped_q;
  scale_t scale_q;
  logic   en_form;

  assign en_form = form;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped_q <= '0;
      due_q     <= 1'b0;
    end else if (en_form) begin
      due_q <= due;
      if (raise_q) begin
        stepped_q <= step_t'({2'b00, scale_q}) + step_t'({10'd0, cal_step});
      end else if (lower_q) begin
        stepped_q <= step_t'({2'b00, scale_q}) - step_t'({10'd0, cal_step});
      end else begin
        stepped_q <= step_t'({2'b00, scale_q});
      end
    end
  end

  // ==========================================================================
  // Scale
  // ==========================================================================
  scale_t scale_next;
  logic   en_scale;

  assign en_scale = clamp || write;

  always_comb begin
    if (clamp) begin
      scale_next = clamp_scale(step_t'({2'b00, scale_q}), scale_min, scale_max);
    end else if (write && due_q) begin
      scale_next = clamp_scale(stepped_q, scale_min, scale_max);
    end else begin
      scale_next = scale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= SCALE_ONE;
    end else if (en_scale) begin
      scale_q <= scale_next;
    end
  end

  // --------------------------------------------------------------------------
  // Bound flags and event
  // --------------------------------------------------------------------------
  // The flags are compared from the written scale one cycle later, so that
  // no clamp and compare share a cycle
  logic       written_q;
  logic       at_min_q;
  logic       at_max_q;
  logic       at_min_next;
  logic       at_max_next;
  logic [1:0] rose_q;
  logic       en_written;
  logic       en_flags;
  logic       en_rose;

  assign en_written  = en_scale || written_q;
  assign en_flags    = written_q;
  assign en_rose     = written_q || (rose_q != '0);
  assign at_min_next = (scale_q == scale_min);
  assign at_max_next = (scale_q == scale_max);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      written_q <= 1'b0;
    end else if (en_written) begin
      written_q <= en_scale;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      at_min_q <= 1'b0;
      at_max_q <= 1'b0;
    end else if (en_flags) begin
      at_min_q <= at_min_next;
      at_max_q <= at_max_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rose_q <= '0;
    end else if (en_rose) begin
      rose_q <= written_q ? {at_max_next && !at_max_q, at_min_next && !at_min_q} : 2'b00;
    end
  end

  assign bound_event = (rose_q != '0);
  assign bound_index = rose_q;
  assign bound_scale = scale_q;

  assign scale  = scale_q;
  assign at_min = at_min_q;
  assign at_max = at_max_q;

endmodule
