// ============================================================================
// lyr_droop_checker.sv : droop and overcurrent response bound at the pins
// ============================================================================

module lyr_droop_checker
  import lyr_pkg::*;
#(
    parameter int BOUND_CYCLES = 4
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0] tmargin,
    input logic [NUM_CLUSTERS-1:0]                 stretch_req,
    input logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level,
    input logic [   NUM_RAILS-1:0]                 oc_alert,

    // Active droop configuration
    input logic [ TMARGIN_W-1:0] thresh,
    input logic                  stretch_en,
    input logic                  throttle_en,
    input logic [THROTTLE_W-1:0] droop_level,
    input logic [THROTTLE_W-1:0] oc_level
);

  localparam int MAX_REPORTS = 20;

  // --------------------------------------------------------------------------
  // Figures
  // --------------------------------------------------------------------------
  int     error_count;
  int     crossings;
  int     crossing_count   [NUM_CLUSTERS];
  int     worst_latency;
  int     throttle_answers;
  int     worst_throttle_latency;
  longint oc_cycles;
  int     oc_worst_latency;

  // --------------------------------------------------------------------------
  // Pending answers
  // --------------------------------------------------------------------------
  // A pending entry holds the cycle of the crossing, or -1. A crossing that
  // comes while an older one still waits keeps the older deadline.
  longint cycle;
  bit     below_last        [NUM_CLUSTERS];
  longint stretch_due       [NUM_CLUSTERS];
  longint throttle_due      [NUM_CLUSTERS];
  longint oc_pending        [$];

  initial begin
    error_count            = 0;
    crossings              = 0;
    worst_latency          = 0;
    throttle_answers       = 0;
    worst_throttle_latency = 0;
    oc_cycles              = 0;
    oc_worst_latency       = 0;
    cycle                  = 0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      crossing_count[c] = 0;
      below_last[c]     = 1'b0;
      stretch_due[c]    = -1;
      throttle_due[c]   = -1;
    end
  end

  function automatic void fail(input string msg);
    error_count++;
    if (error_count <= MAX_REPORTS) begin
      $display("ERROR: %0t droop checker: %s", $time, msg);
    end
  endfunction

  function automatic void clear_pending();
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      below_last[c]   = 1'b0;
      stretch_due[c]  = -1;
      throttle_due[c] = -1;
    end
    oc_pending.delete();
  endfunction

  function automatic bit all_throttled(input logic [THROTTLE_W-1:0] level);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if ($isunknown(throttle_level[c]) || throttle_level[c] < level) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle check
  // --------------------------------------------------------------------------
  // Pins are read at the rising edge that ends their cycle, before any flop
  // moves, because tests drive overrides at the falling edge.
  always @(posedge clk) begin
    bit below;
    int latency;

    if (rst_n !== 1'b1) begin
      clear_pending();
    end else begin
      cycle++;

      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        below = !$isunknown(tmargin[c]) && !$isunknown(thresh) && tmargin[c] < thresh;

        // Stretch
        if (stretch_en !== 1'b1) begin
          stretch_due[c] = -1;
        end else if (below && !below_last[c]) begin
          crossings++;
          crossing_count[c]++;
          if (stretch_due[c] < 0) begin
            stretch_due[c] = cycle;
          end
        end
        if (stretch_due[c] >= 0 && stretch_req[c] === 1'b1) begin
          latency = int'(cycle - stretch_due[c]);
          if (latency > worst_latency) begin
            worst_latency = latency;
          end
          stretch_due[c] = -1;
        end else if (stretch_due[c] >= 0 && cycle - stretch_due[c] >= BOUND_CYCLES) begin
          fail($sformatf("cluster %0d: no stretch within %0d cycles of the crossing in cycle %0d",
                         c, BOUND_CYCLES, stretch_due[c]));
          stretch_due[c] = -1;
        end

        // Throttle at the droop level
        if (throttle_en !== 1'b1) begin
          throttle_due[c] = -1;
        end else if (below && !below_last[c] && throttle_due[c] < 0) begin
          throttle_due[c] = cycle;
        end
        if (throttle_due[c] >= 0 && !$isunknown(throttle_level[c]) &&
            throttle_level[c] >= droop_level) begin
          latency = int'(cycle - throttle_due[c]);
          if (latency > worst_throttle_latency) begin
            worst_throttle_latency = latency;
          end
          throttle_answers++;
          throttle_due[c] = -1;
        end else if (throttle_due[c] >= 0 && cycle - throttle_due[c] >= BOUND_CYCLES) begin
          fail($sformatf("cluster %0d: throttle below %0d for %0d cycles after the crossing",
                         c, droop_level, BOUND_CYCLES));
          throttle_due[c] = -1;
        end

        below_last[c] = below;
      end

      // Compute overcurrent alert: every alert cycle needs all eight clusters
      // at OC_LEVEL or above in one of the next BOUND_CYCLES cycles
      if (oc_pending.size() > 0 && all_throttled(oc_level)) begin
        latency = int'(cycle - oc_pending[0]);
        if (latency > oc_worst_latency) begin
          oc_worst_latency = latency;
        end
        oc_pending.delete();
      end
      while (oc_pending.size() > 0 && cycle - oc_pending[0] >= BOUND_CYCLES) begin
        fail($sformatf("throttle pins below OC_LEVEL %0d for %0d cycles after the alert in cycle %0d",
                       oc_level, BOUND_CYCLES, oc_pending[0]));
        void'(oc_pending.pop_front());
      end
      if (oc_alert[RAIL_COMPUTE] === 1'b1) begin
        oc_cycles++;
        oc_pending.push_back(cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------
  // Called once at the end of a test; returns the errors for the verdict
  function automatic int finish();
    $display("METRIC droop_crossings %0d crossings target none", crossings);
    $display("METRIC droop_worst_latency_cycles %0d cycles target %0d", worst_latency,
             BOUND_CYCLES);
    if (oc_cycles > 0) begin
      $display("METRIC oc_throttle_worst_latency_cycles %0d cycles target %0d", oc_worst_latency,
               BOUND_CYCLES);
    end
    if (error_count > MAX_REPORTS) begin
      $display("ERROR: droop checker: %0d errors in all, %0d shown", error_count, MAX_REPORTS);
    end
    return error_count;
  endfunction

endmodule
