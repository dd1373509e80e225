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
  bit  act_fcode_lane;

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
    act_fcode_lane = 1'b0;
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
    // Truncated through 64 bits, because $rtoi gives a 32-bit integer and a
    // count of 2^31 or more lies outside it (Verilator then returns 2^31)
    work_count <= WORK_W'(longint'($floor(work_total)));
  end

  // --------------------------------------------------------------------------
  // Activity counts
  // --------------------------------------------------------------------------
  // Count k records events that each switch act_cap_nf[k]. The profile sets
  // the mix of events, scaled so that the events of a cycle switch ceff in
  // all, which makes the counts follow the cluster's own dynamic power.
  real              act_cap_nf     [NUM_ACT];
  int               act_delay;
  int               act_extra_gap;
  int               act_extra_left;
  int               act_batches;

  real              cycles_in_us;
  real              batch_cycles;
  real              count_value;
  real              events_per_cycle;
  int               emit_wait;
  int               extra_wait;
  logic [ACT_W-1:0] batch          [NUM_ACT];

  initial begin
    for (int k = 0; k < NUM_ACT; k++) begin
      act_cap_nf[k] = 0.04 + 0.02 * real'(k);
    end
    act_delay      = 0;
    act_extra_gap  = 0;
    act_extra_left = 0;
    act_batches    = 0;
    cycles_in_us   = 0.0;
    batch_cycles   = 0.0;
    emit_wait      = -1;
    extra_wait     = -1;
  end

  function automatic real uniform_noise();
    return real'($urandom_range(2000)) / 1000.0 - 1.0;
  endfunction

  // Switched capacitance of one event of the profile's mix, in nF
  function automatic real mix_cap_nf();
    real total;
    total = 0.0;
    for (int k = 0; k < NUM_ACT; k++) begin
      total += act_profile[k] * act_cap_nf[k];
    end
    return (total > 0.0) ? total : 1.0;
  endfunction

  // With act_fcode_lane set, lane 0 carries ceff times the mean running
  // frequency code of the microsecond and the other lanes are zero
  function automatic void form_batch();
    if (act_fcode_lane) begin
      count_value = ceff_nf * batch_cycles / (FCODE_STEP_GHZ * CLK_PERIOD_NS *
                                              real'(SAMPLE_PERIOD_CYCLES));
      if (count_value > ACT_SAT) begin
        count_value = ACT_SAT;
      end
      for (int k = 0; k < NUM_ACT; k++) begin
        batch[k] = '0;
      end
      batch[0] = ACT_W'($rtoi(count_value + 0.5));
      return;
    end
    events_per_cycle = ceff_nf / mix_cap_nf();
    for (int k = 0; k < NUM_ACT; k++) begin
      count_value = act_profile[k] * events_per_cycle * batch_cycles *
                    (1.0 + act_noise * uniform_noise());
      if (count_value < 0.0) begin
        count_value = 0.0;
      end
      if (count_value > ACT_SAT) begin
        count_value = ACT_SAT;
      end
      batch[k] = ACT_W'($rtoi(count_value + 0.5));
    end
  endfunction

  // A batch goes out act_delay cycles after the microsecond it covers, and
  // a second one act_extra_gap cycles later while act_extra_left lasts
  always @(posedge clk) begin
    act_valid <= 1'b0;
    if (us_tick) begin
      if (!act_mute) begin
        batch_cycles = cycles_in_us;
        emit_wait    = act_delay;
        if (act_extra_left > 0) begin
          extra_wait = act_delay + act_extra_gap;
          act_extra_left--;
        end
      end
      cycles_in_us = 0.0;
    end
    if (emit_wait == 0 || extra_wait == 0) begin
      form_batch();
      for (int k = 0; k < NUM_ACT; k++) begin
        act_count[k] <= batch[k];
      end
      act_valid <= 1'b1;
      act_batches++;
    end
    if (emit_wait >= 0) begin
      emit_wait--;
    end
    if (extra_wait >= 0) begin
      extra_wait--;
    end
    cycles_in_us = cycles_in_us + f_eff_ghz * issue_ratio * CLK_PERIOD_NS;
  end

  // --------------------------------------------------------------------------
  // Timing margin sensor
  // --------------------------------------------------------------------------
  // The cluster sits behind its own local grid, a second-order network on top
  // of the rail's die voltage, driven by its own current and by local bursts.
  // The code is 32 at zero margin and moves one step per MARGIN_LSB.
  localparam real TWO_PI = 6.283185307179586;
  localparam int LOCAL_SUBSTEPS = 4;

  real local_period_cycles;
  real local_z_ohm;
  real local_zeta;
  real local_burst_a;
  int  local_burst_left;
  int  margin_offset;
  int  margin_noise_lsb;

  initial begin
    local_period_cycles = 12.0;
    local_z_ohm         = 0.0005;
    local_zeta          = 0.4;
    local_burst_a       = 0.0;
    local_burst_left    = 0;
    margin_offset       = 0;
    margin_noise_lsb    = 0;
  end

  // Adds current at the cluster for a number of cycles (0 holds it)
  task automatic local_burst(input real amps, input int cycles);
    local_burst_a    = amps;
    local_burst_left = cycles;
  endtask

  // Drives an exact code from the next rising edge on
  task automatic force_margin(input int code);
    margin_code  = code;
    margin_force = 1'b1;
  endtask

  task automatic release_margin();
    margin_force = 1'b0;
  endtask

  real local_i_ind;
  real local_v_cap;
  real local_v_node;
  real local_i_total;
  real local_omega;
  real local_step_s;
  bit  local_started;
  real margin_value;
  bit  powered;

  initial begin
    local_i_ind   = 0.0;
    local_v_cap   = 0.0;
    local_v_node  = 0.0;
    local_started = 1'b0;
    powered       = 1'b0;
  end

  always @(posedge clk) begin
    local_i_total = current_a + local_burst_a;
    if (local_burst_left > 0) begin
      local_burst_left--;
      if (local_burst_left == 0) begin
        local_burst_a = 0.0;
      end
    end

    if (!local_started) begin
      local_i_ind   = local_i_total;
      local_started = 1'b1;
    end
    local_omega  = TWO_PI / (local_period_cycles * CLK_PERIOD_NS * 1.0e-9);
    local_step_s = CLK_PERIOD_NS * 1.0e-9 / real'(LOCAL_SUBSTEPS);
    for (int step = 0; step < LOCAL_SUBSTEPS; step++) begin
      local_v_node = local_v_cap + 2.0 * local_zeta * local_z_ohm * (local_i_ind - local_i_total);
      local_i_ind  = local_i_ind - local_v_node * local_step_s * local_omega / local_z_ohm;
      local_v_cap  = local_v_cap + (local_i_ind - local_i_total) * local_step_s * local_omega *
                     local_z_ohm;
    end
    local_v_node = local_v_cap + 2.0 * local_zeta * local_z_ohm * (local_i_ind - local_i_total);

    margin_value = 32.0 + real'(margin_offset) +
                   $floor((v_die + local_v_node - margin_drop_v - v_needed) / MARGIN_LSB);
    if (margin_noise_lsb > 0) begin
      margin_value += real'($urandom_range(2 * margin_noise_lsb)) - real'(margin_noise_lsb);
    end
    if (margin_value < 0.0) begin
      margin_value = 0.0;
    end
    if (margin_value > 63.0) begin
      margin_value = 63.0;
    end
    // Power-on hold
    // The plant starts with the rail at code 0 and the clock at code 128, a
    // point no cluster can run at, so the cluster is taken as held in reset
    // until its supply first covers its clock. Its sensor reads full margin
    // until then.
    if (!powered && v_needed > 0.0 && v_die >= v_needed) begin
      powered = 1'b1;
    end

    if (margin_force) begin
      tmargin <= TMARGIN_W'(margin_code);
    end else if (!powered) begin
      tmargin <= TMARGIN_W'((1 << TMARGIN_W) - 1);
    end else begin
      tmargin <= TMARGIN_W'($rtoi(margin_value));
    end
  end

endmodule
