// ============================================================================
// lyr_plant_cluster.sv : compute cluster power, work and activity model
// ============================================================================

module lyr_plant_cluster
  import lyr_pkg::*;
  import lyr_plant_pkg::*;
(
    input logic clk,
    input logic us_tick,

    // Supply, clock and temperature
    input real v_die,
    input real f_ghz,
    input real temp_c,
    input real v_needed,

    // Workload
    input real ceff_nf,
    input real ops_per_cycle,
    input real mem_ceiling,
    input real leak_w,
    input real leak_kv,
    input real leak_kt,

    // Controller responses
    input logic                  stretch_req,
    input logic [THROTTLE_W-1:0] throttle_level,

    // Sensors and counters
    output logic [TMARGIN_W-1:0]            tmargin,
    output logic                            act_valid,
    output logic [  NUM_ACT-1:0][ACT_W-1:0] act_count,
    output logic [   WORK_W-1:0]            work_count,

    // Load
    output real power_w,
    output real current_a,
    output real f_eff_ghz,
    output real throughput
);

  localparam real WORK_WRAP = 4294967296.0;
  localparam real ACT_SAT = 65535.0;
  localparam real MARGIN_LSB = 0.005;
  localparam real V_FLOOR = 0.1;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  real act_profile   [NUM_ACT];
  real stretch_ratio;
  real margin_drop_v;
  bit  margin_force;
  int  margin_code;
  bit  act_mute;
  real act_noise;

  initial begin
    for (int k = 0; k < NUM_ACT; k++) begin
      act_profile[k] = 0.02 * real'(k + 1);
    end
    stretch_ratio = 0.5;
    margin_drop_v = 0.0;
    margin_force  = 1'b0;
    margin_code   = 32;
    act_mute      = 1'b0;
    act_noise     = 0.0;
  end

  // --------------------------------------------------------------------------
  // Power and throughput
  // --------------------------------------------------------------------------
  real issue_ratio;
  real v_rail;
  real leakage_w;

  always_comb begin
    issue_ratio = 1.0 - real'(throttle_level) / 8.0;
    f_eff_ghz = stretch_req ? f_ghz * stretch_ratio : f_ghz;
    v_rail = (v_die > V_FLOOR) ? v_die : V_FLOOR;
    leakage_w = leak_w * v_rail * $exp(leak_kv * (v_rail - 0.7)) * $exp(leak_kt * (temp_c - 60.0));
    power_w = ceff_nf * v_rail * v_rail * f_eff_ghz * issue_ratio + leakage_w;
    current_a = power_w / v_rail;
    throughput = f_eff_ghz * ops_per_cycle * issue_ratio;
    if (throughput > mem_ceiling) begin
      throughput = mem_ceiling;
    end
  end

  // --------------------------------------------------------------------------
  // Work counter
  // --------------------------------------------------------------------------
  real work_total;

  initial work_total = 0.0;

  always @(posedge clk) begin
    work_total = work_total + throughput * CLK_PERIOD_NS;
    if (work_total >= WORK_WRAP) begin
      work_total = work_total - WORK_WRAP;
    end
    work_count <= WORK_W'($rtoi(work_total));
  end

  // --------------------------------------------------------------------------
  // Activity counts
  // --------------------------------------------------------------------------
  real cycles_in_us;
  real count_value;

  initial cycles_in_us = 0.0;

  function automatic real uniform_noise();
    return real'($urandom_range(2000)) / 1000.0 - 1.0;
  endfunction

  always @(posedge clk) begin
    act_valid <= 1'b0;
    if (us_tick) begin
      if (!act_mute) begin
        for (int k = 0; k < NUM_ACT; k++) begin
          count_value = act_profile[k] * ceff_nf * cycles_in_us * (1.0 + act_noise * uniform_noise());
          if (count_value < 0.0) begin
            count_value = 0.0;
          end
          if (count_value > ACT_SAT) begin
            count_value = ACT_SAT;
          end
          act_count[k] <= ACT_W'($rtoi(count_value + 0.5));
        end
        act_valid <= 1'b1;
      end
      cycles_in_us = 0.0;
    end
    cycles_in_us = cycles_in_us + f_eff_ghz * issue_ratio * CLK_PERIOD_NS;
  end

  // --------------------------------------------------------------------------
  // Timing margin sensor
  // --------------------------------------------------------------------------
  real margin_value;

  always @(posedge clk) begin
    margin_value = 32.0 + $floor((v_die - margin_drop_v - v_needed) / MARGIN_LSB);
    if (margin_value < 0.0) begin
      margin_value = 0.0;
    end
    if (margin_value > 63.0) begin
      margin_value = 63.0;
    end
    if (margin_force) begin
      tmargin <= TMARGIN_W'(margin_code);
    end else begin
      tmargin <= TMARGIN_W'($rtoi(margin_value));
    end
  end

endmodule
