// ============================================================================
// lyr_plant_rail_sensor.sv : rail voltage and current sampler
// ============================================================================

module lyr_plant_rail_sensor
  import lyr_pkg::*;
  import lyr_plant_pkg::*;
#(
    parameter real I_LSB        = SAMPLE_I_LSB_COMPUTE,
    parameter int  PHASE_CYCLES = 0
) (
    input  logic                clk,
    input  logic                us_tick,
    input  real                 v_true,
    input  real                 i_true,
    output logic [SAMPLE_W-1:0] v_code,
    output logic [SAMPLE_W-1:0] i_code,
    output logic                valid,
    output logic                oc_alert
);

  localparam real CODE_MAX = real'((1 << SAMPLE_W) - 1);

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  real v_scale;
  real i_scale;
  real noise_lsb;
  real oc_threshold_a;
  bit  oc_force;
  int  glitch_count;
  int  glitch_v_code;
  int  glitch_i_code;
  int  dropout_us;
  bit  muted;
  int  phase_cycles;

  // Samples taken from the codes instead of the rail
  bit  code_mode;
  int  code_v;
  int  code_i;

  initial begin
    v_scale        = 1.0;
    i_scale        = 1.0;
    noise_lsb      = 0.0;
    oc_threshold_a = 1.0e9;
    oc_force       = 1'b0;
    glitch_count   = 0;
    glitch_v_code  = -1;
    glitch_i_code  = -1;
    dropout_us     = 0;
    muted          = 1'b0;
    phase_cycles   = PHASE_CYCLES;
    code_mode      = 1'b0;
    code_v         = 0;
    code_i         = 0;
  end

  // Next sample or samples replaced by a wild value; -1 keeps the true value
  task automatic inject_glitch(input int v_value, input int i_value, input int count = 1);
    glitch_v_code = v_value;
    glitch_i_code = i_value;
    glitch_count  = count;
  endtask

  task automatic start_dropout(input int us);
    dropout_us = us;
  endtask

  // --------------------------------------------------------------------------
  // Conversion
  // --------------------------------------------------------------------------
  function automatic real gaussian();
    real sum;
    sum = 0.0;
    for (int n = 0; n < 4; n++) begin
      sum += real'($urandom_range(10000)) / 10000.0;
    end
    return (sum - 2.0) * 1.7320508;
  endfunction

  function automatic logic [SAMPLE_W-1:0] to_code(input real value);
    real code;
    code = value + 0.5;
    if (code < 0.0) begin
      code = 0.0;
    end
    if (code > CODE_MAX) begin
      code = CODE_MAX;
    end
    return SAMPLE_W'($rtoi(code));
  endfunction

  // --------------------------------------------------------------------------
  // Sampling
  // --------------------------------------------------------------------------
  int  phase;
  real v_lsb_value;
  real i_lsb_value;

  initial phase = 0;

  always @(posedge clk) begin
    if (us_tick) begin
      phase = 0;
      if (dropout_us > 0) begin
        dropout_us = dropout_us - 1;
      end
    end else begin
      phase = phase + 1;
    end

    valid <= 1'b0;
    if (phase == phase_cycles && dropout_us == 0 && !muted) begin
      v_lsb_value = v_true * v_scale / SAMPLE_V_LSB + noise_lsb * gaussian();
      i_lsb_value = i_true * i_scale / I_LSB + noise_lsb * gaussian();
      if (code_mode) begin
        v_lsb_value = real'(code_v);
        i_lsb_value = real'(code_i);
      end
      v_code <= to_code(v_lsb_value);
      i_code <= to_code(i_lsb_value);
      if (glitch_count > 0) begin
        if (glitch_v_code >= 0) begin
          v_code <= SAMPLE_W'(glitch_v_code);
        end
        if (glitch_i_code >= 0) begin
          i_code <= SAMPLE_W'(glitch_i_code);
        end
        glitch_count = glitch_count - 1;
      end
      valid <= 1'b1;
    end

    oc_alert <= oc_force || (i_true > oc_threshold_a);
  end

endmodule
