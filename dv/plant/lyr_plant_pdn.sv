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

  initial begin
    period_cycles = 30.0;
    z0_ohm        = 0.0004;
    zeta          = 0.3;
    extra_droop_v = 0.0;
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
  bit  started;

  initial begin
    i_inductor = 0.0;
    v_cap      = 0.0;
    started    = 1'b0;
  end

  always @(posedge clk) begin
    omega       = TWO_PI / (period_cycles * CLK_PERIOD_NS * 1.0e-9);
    inductance  = z0_ohm / omega;
    capacitance = 1.0 / (z0_ohm * omega);
    resistance  = 2.0 * zeta * z0_ohm;
    step_s      = CLK_PERIOD_NS * 1.0e-9 / real'(SUBSTEPS);

    if (!started) begin
      i_inductor = i_load;
      v_cap      = 0.0;
      started    = 1'b1;
    end

    // Semi-implicit Euler on the deviation from the regulator output
    for (int step = 0; step < SUBSTEPS; step++) begin
      v_node     = v_cap + resistance * (i_inductor - i_load);
      i_inductor = i_inductor - v_node * step_s / inductance;
      v_cap      = v_cap + (i_inductor - i_load) * step_s / capacitance;
    end
    v_node = v_cap + resistance * (i_inductor - i_load);

    droop_v <= extra_droop_v - v_node;
    v_die   <= v_reg + v_node - extra_droop_v;
  end

endmodule
