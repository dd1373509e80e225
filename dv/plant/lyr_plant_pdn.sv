// ============================================================================
// lyr_plant_pdn.sv : second-order compute rail delivery network
// ============================================================================

module lyr_plant_pdn
  import lyr_plant_pkg::*;
(
    input  logic clk,
    input  real  v_reg,
    input  real  i_load,
    output real  v_die,
    output real  droop_v
);

  localparam real TWO_PI = 6.283185307179586;
  localparam int SUBSTEPS = 8;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  real period_cycles;
  real z0_ohm;
  real zeta;
  real extra_droop_v;

  // Random current bursts on the rail, off unless burst_rate is set
  real burst_rate;
  real burst_min_a;
  real burst_max_a;
  int  burst_min_cycles;
  int  burst_max_cycles;

  initial begin
    period_cycles    = 30.0;
    z0_ohm           = 0.0004;
    zeta             = 0.3;
    extra_droop_v    = 0.0;
    burst_rate       = 0.0;
    burst_min_a      = 20.0;
    burst_max_a      = 200.0;
    burst_min_cycles = 4;
    burst_max_cycles = 60;
  end

  // --------------------------------------------------------------------------
  // Load steps
  // --------------------------------------------------------------------------
  // A step adds current on top of the clusters' own load for a number of
  // cycles (0 holds it until the next step). It is seen by the network only,
  // because it is far shorter than a rail sample.
  real step_a;
  int  step_left;
  bit  step_held;
  int  step_count;

  initial begin
    step_a     = 0.0;
    step_left  = 0;
    step_held  = 1'b0;
    step_count = 0;
  end

  task automatic current_step(input real amps, input int cycles);
    step_a    = amps;
    step_left = cycles;
    step_held = (cycles == 0);
    step_count++;
  endtask

  task automatic current_release();
    step_a    = 0.0;
    step_left = 0;
    step_held = 1'b0;
  endtask

  function automatic real uniform(input real low, input real high);
    return low + (high - low) * real'($urandom_range(100000)) / 100000.0;
  endfunction

  // Draws the next random burst once the last has ended
  always @(posedge clk) begin
    if (burst_rate > 0.0 && step_left == 0 && !step_held) begin
      if (real'($urandom_range(1000000)) / 1000000.0 < burst_rate) begin
        current_step(uniform(burst_min_a, burst_max_a),
                     $urandom_range(burst_max_cycles, burst_min_cycles));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Network state
  // --------------------------------------------------------------------------
  // The regulator is an ideal source behind the package inductance, and the
  // die capacitance carries the damping resistance in series. The inductor
  // has no resistance, so a steady load leaves no droop and the only DC drop
  // is the regulator's own load line.
  real i_inductor;
  real v_cap;
  real omega;
  real inductance;
  real capacitance;
  real resistance;
  real step_s;
  real v_node;
  real i_total;
  real worst_droop_v;
  bit  started;

  initial begin
    i_inductor    = 0.0;
    v_cap         = 0.0;
    worst_droop_v = 0.0;
    started       = 1'b0;
  end

  always @(posedge clk) begin
    omega       = TWO_PI / (period_cycles * CLK_PERIOD_NS * 1.0e-9);
    inductance  = z0_ohm / omega;
    capacitance = 1.0 / (z0_ohm * omega);
    resistance  = 2.0 * zeta * z0_ohm;
    step_s      = CLK_PERIOD_NS * 1.0e-9 / real'(SUBSTEPS);

    i_total = i_load + step_a;
    if (step_left > 0) begin
      step_left--;
      if (step_left == 0) begin
        step_a = 0.0;
      end
    end

    if (!started) begin
      i_inductor = i_total;
      v_cap      = 0.0;
      started    = 1'b1;
    end

    // Semi-implicit Euler on the deviation from the regulator output
    for (int step = 0; step < SUBSTEPS; step++) begin
      v_node     = v_cap + resistance * (i_inductor - i_total);
      i_inductor = i_inductor - v_node * step_s / inductance;
      v_cap      = v_cap + (i_inductor - i_total) * step_s / capacitance;
    end
    v_node = v_cap + resistance * (i_inductor - i_total);

    if (extra_droop_v - v_node > worst_droop_v) begin
      worst_droop_v = extra_droop_v - v_node;
    end
    droop_v <= extra_droop_v - v_node;
    v_die   <= v_reg + v_node - extra_droop_v;
  end

endmodule
