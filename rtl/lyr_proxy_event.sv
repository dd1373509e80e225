// ============================================================================
// lyr_proxy_event.sv : overrun count, interrupt and event port
// ============================================================================

module lyr_proxy_event
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic   [NUM_CLUSTERS-1:0] overrun,
    input logic                      bound_event,
    input logic   [             1:0] bound_index,
    input scale_t                    bound_scale,

    output count_t overrun_count,
    output logic   irq,
    output event_t proxy_event
);

  // ==========================================================================
  // Overrun count and interrupt
  // ==========================================================================
  logic   en_overrun_count;
  logic   en_irq;
  count_t overrun_count_q;
  logic   irq_q;
  logic   [CLUSTER_IDX_W:0] overrun_num;
  logic   [COUNT_W:0] overrun_sum;

  always_comb begin
    overrun_num = '0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      overrun_num = overrun_num + (CLUSTER_IDX_W + 1)'(overrun[c]);
    end
  end

  assign overrun_sum      = (COUNT_W + 1)'(overrun_count_q) + (COUNT_W + 1)'(overrun_num);
  assign en_overrun_count = (overrun != '0);
  assign en_irq           = (overrun != '0) || irq_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overrun_count_q <= '0;
    end else if (en_overrun_count) begin
      overrun_count_q <= overrun_sum[COUNT_W] ? '1 : overrun_sum[COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else if (en_irq) begin
      irq_q <= (overrun != '0);
    end
  end

  // ==========================================================================
  // Event port
  // ==========================================================================
  // A bound event takes the port first. Overruns of that cycle wait one cycle
  // and leave merged with any of the next. Only the fields that vary are
  // kept in flops.
  logic                     en_event;
  logic                     en_held;
  logic [ NUM_CLUSTERS-1:0] held_q;
  logic [ NUM_CLUSTERS-1:0] overrun_all;
  logic                     event_valid;
  logic [CLUSTER_IDX_W-1:0] event_index;
  logic [             15:0] event_data;
  logic                     event_valid_q;
  logic                     event_bound_q;
  logic [CLUSTER_IDX_W-1:0] event_index_q;
  logic [             15:0] event_data_q;

  assign overrun_all = held_q | overrun;
  assign event_valid = bound_event || (overrun_all != '0);

  always_comb begin
    event_index = '0;
    event_data  = 16'(overrun_all);
    if (bound_event) begin
      event_index = CLUSTER_IDX_W'(bound_index);
      event_data  = bound_scale;
    end else begin
      for (int c = NUM_CLUSTERS - 1; c >= 0; c--) begin
        if (overrun_all[c]) begin
          event_index = CLUSTER_IDX_W'(c);
        end
      end
    end
  end

  assign en_event = event_valid || event_valid_q;
  assign en_held  = bound_event || (held_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_bound_q <= 1'b0;
      event_index_q <= '0;
      event_data_q  <= '0;
    end else if (en_event) begin
      event_valid_q <= event_valid;
      event_bound_q <= bound_event;
      event_index_q <= event_index;
      event_data_q  <= event_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (en_held) begin
      held_q <= bound_event ? overrun_all : '0;
    end
  end

  always_comb begin
    proxy_event = '0;
    if (event_valid_q) begin
      proxy_event.valid = 1'b1;
      proxy_event.code  = event_bound_q ? EV_CAL_BOUND : EV_OVERRUN;
      proxy_event.index = 4'(event_index_q);
      proxy_event.data  = event_data_q;
    end
  end

  assign overrun_count = overrun_count_q;
  assign irq           = irq_q;

endmodule
