// ============================================================================
// lyr_plant.sv : closed-loop plant around the controller
// ============================================================================

module lyr_plant
  import lyr_pkg::*;
  import lyr_plant_pkg::*;
(
    input logic clk,

    // Clusters
    output logic [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0]            tmargin,
    output logic [NUM_CLUSTERS-1:0]                            act_valid,
    output logic [NUM_CLUSTERS-1:0][   NUM_ACT-1:0][ACT_W-1:0] act_count,
    output logic [NUM_CLUSTERS-1:0][    WORK_W-1:0]            work_count,
    input  logic [NUM_CLUSTERS-1:0]                            stretch_req,
    input  logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0]            throttle_level,
    input  logic [NUM_CLUSTERS-1:0][   FCODE_W-1:0]            freq_code,
    input  logic [NUM_CLUSTERS-1:0]                            freq_req,
    output logic [NUM_CLUSTERS-1:0]                            freq_ack,

    // Rails
    output logic [NUM_RAILS-1:0][SAMPLE_W-1:0] rail_v,
    output logic [NUM_RAILS-1:0][SAMPLE_W-1:0] rail_i,
    output logic [NUM_RAILS-1:0]               rail_valid,
    output logic [NUM_RAILS-1:0]               oc_alert,
    input  logic [NUM_RAILS-1:0]               reg_cmd_valid,
    input  logic [NUM_RAILS-1:0][ VCODE_W-1:0] reg_vcode,
    input  logic [NUM_RAILS-1:0][  SLEW_W-1:0] reg_slew,
    output logic [NUM_RAILS-1:0]               reg_ack,

    // Thermal sensors
    output logic [NUM_SENSORS-1:0][TEMP_W-1:0] therm_code,
    output logic [NUM_SENSORS-1:0]             therm_valid,

    // Shutdown
    input logic emergency_shutdown
);

  localparam int MAX_PHASES = 64;

  // --------------------------------------------------------------------------
  // Microsecond timebase
  // --------------------------------------------------------------------------
  int   cycle_in_us;
  int   us_now;
  int   phase_origin_us;
  logic us_tick;

  initial begin
    cycle_in_us     = 0;
    us_now          = 0;
    phase_origin_us = 0;
  end

  // Nonblocking, because the plant's other processes read us_tick at the same
  // edge and must see the tick of the cycle that ends there
  always @(posedge clk) begin
    if (cycle_in_us == SAMPLE_PERIOD_CYCLES - 1) begin
      cycle_in_us <= 0;
      us_now      <= us_now + 1;
    end else begin
      cycle_in_us <= cycle_in_us + 1;
    end
  end

  assign us_tick = (cycle_in_us == 0);

  // --------------------------------------------------------------------------
  // Workload state
  // --------------------------------------------------------------------------
  typedef struct {
    int    cluster;
    int    at_us;
    string kind;
    real   ceff_nf;
    real   ops_per_cycle;
    real   mem_ceiling;
    real   leak_w;
    real   leak_kv;
    real   leak_kt;
  } phase_t;

  string  workload_kind  [NUM_CLUSTERS];
  real    ceff_nf        [NUM_CLUSTERS];
  real    ops_per_cycle  [NUM_CLUSTERS];
  real    mem_ceiling    [NUM_CLUSTERS];
  real    leak_w         [NUM_CLUSTERS];
  real    leak_kv        [NUM_CLUSTERS];
  real    leak_kt        [NUM_CLUSTERS];
  phase_t phases         [           $];
  int     phases_applied;

  real    uncore_power_w;
  real    compute_base_w;

  string  scenario_name;
  real    scenario_value [string];

  initial begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      set_workload(c, "compute", 10.0, 1024.0, 1.0e6, 1.0, 3.0, 0.02);
    end
    phases_applied = 0;
    uncore_power_w = 5.0;
    compute_base_w = 0.0;
    scenario_name  = "default";
  end

  task automatic set_workload(input int cluster, input string kind, input real ceff, input real opc,
                              input real mem, input real leak, input real kv, input real kt);
    workload_kind[cluster] = kind;
    ceff_nf[cluster]       = ceff;
    ops_per_cycle[cluster] = opc;
    mem_ceiling[cluster]   = mem;
    leak_w[cluster]        = leak;
    leak_kv[cluster]       = kv;
    leak_kt[cluster]       = kt;
  endtask

  // Phase times count from here
  task automatic start_phases();
    phase_origin_us = us_now;
    phases_applied  = 0;
  endtask

  task automatic apply_phase(input int n);
    set_workload(phases[n].cluster, phases[n].kind, phases[n].ceff_nf, phases[n].ops_per_cycle,
                 phases[n].mem_ceiling, phases[n].leak_w, phases[n].leak_kv, phases[n].leak_kt);
    phases_applied = phases_applied + 1;
  endtask

  // Phases at a given time, or every phase at once on demand. A test that
  // places a change on a controller tick holds the timed ones and calls
  // apply_phases_at() itself.
  bit phases_held;

  initial phases_held = 1'b0;

  task automatic apply_phases_at(input int at_us);
    foreach (phases[n]) begin
      if (phases[n].at_us == at_us) begin
        apply_phase(n);
      end
    end
  endtask

  always @(posedge clk) begin
    if (us_tick && !phases_held) begin
      apply_phases_at(us_now - phase_origin_us);
    end
  end

  // --------------------------------------------------------------------------
  // V/F tables
  // --------------------------------------------------------------------------
  vf_table_t vf_table   [NUM_RAILS];

  initial begin
    for (int rail = 0; rail < NUM_RAILS; rail++) begin
      for (int i = 0; i < VF_ENTRIES; i++) begin
        vf_table[rail][i].vcode = VCODE_W'(40 + 6 * i);
        vf_table[rail][i].fcode = FCODE_W'(64 + 6 * i);
      end
    end
  end

  task automatic store_vf_table(input int rail, input vf_table_t entries);
    logic [15:0] compute_entries[VF_ENTRIES];
    logic [15:0] uncore_entries [VF_ENTRIES];
    vf_table[rail] = entries;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      compute_entries[i] = vf_table[RAIL_COMPUTE][i];
      uncore_entries[i]  = vf_table[RAIL_UNCORE][i];
    end
    u_invariants.set_tables(compute_entries, uncore_entries);
  endtask

  // Voltage code map of both regulators
  real volts_base;
  real volts_per_code;

  initial begin
    volts_base     = VCODE_BASE_V;
    volts_per_code = VCODE_STEP_V;
  end

  function automatic real code_volts(input int code);
    return volts_base + volts_per_code * real'(code);
  endfunction

  // Voltage the compute table asks for at a frequency; past the top entry the
  // top voltage is kept
  function automatic real table_volts(input real ghz);
    real code;
    code = ghz / FCODE_STEP_GHZ;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (real'(vf_table[RAIL_COMPUTE][i].fcode) >= code - 1.0e-6) begin
        return code_volts(int'(vf_table[RAIL_COMPUTE][i].vcode));
      end
    end
    return code_volts(int'(vf_table[RAIL_COMPUTE][VF_ENTRIES-1].vcode));
  endfunction

  // --------------------------------------------------------------------------
  // Regulators
  // --------------------------------------------------------------------------
  real v_set    [NUM_RAILS];
  real v_out    [NUM_RAILS];
  real rail_load[NUM_RAILS];

  lyr_plant_regulator #(
      .LOAD_LINE_OHM(LOAD_LINE_OHM_COMPUTE),
      .RAIL         (RAIL_COMPUTE)
  ) u_reg_compute (
      .clk      (clk),
      .cmd_valid(reg_cmd_valid[RAIL_COMPUTE]),
      .vcode    (reg_vcode[RAIL_COMPUTE]),
      .slew     (reg_slew[RAIL_COMPUTE]),
      .ack      (reg_ack[RAIL_COMPUTE]),
      .i_load   (rail_load[RAIL_COMPUTE]),
      .v_set    (v_set[RAIL_COMPUTE]),
      .v_out    (v_out[RAIL_COMPUTE])
  );

  lyr_plant_regulator #(
      .LOAD_LINE_OHM(LOAD_LINE_OHM_UNCORE),
      .RAIL         (RAIL_UNCORE)
  ) u_reg_uncore (
      .clk      (clk),
      .cmd_valid(reg_cmd_valid[RAIL_UNCORE]),
      .vcode    (reg_vcode[RAIL_UNCORE]),
      .slew     (reg_slew[RAIL_UNCORE]),
      .ack      (reg_ack[RAIL_UNCORE]),
      .i_load   (rail_load[RAIL_UNCORE]),
      .v_set    (v_set[RAIL_UNCORE]),
      .v_out    (v_out[RAIL_UNCORE])
  );

  // --------------------------------------------------------------------------
  // Delivery network
  // --------------------------------------------------------------------------
  real v_die;
  real droop_v;

  lyr_plant_pdn u_pdn (
      .clk    (clk),
      .v_reg  (v_out[RAIL_COMPUTE]),
      .i_load (rail_load[RAIL_COMPUTE]),
      .v_die  (v_die),
      .droop_v(droop_v)
  );

  // --------------------------------------------------------------------------
  // Clock generators and clusters
  // --------------------------------------------------------------------------
  real f_ghz       [NUM_CLUSTERS];
  real f_eff_ghz   [NUM_CLUSTERS];
  real v_needed    [NUM_CLUSTERS];
  real power_w     [NUM_CLUSTERS];
  real current_a   [NUM_CLUSTERS];
  real throughput  [NUM_CLUSTERS];
  int  vco_code    [NUM_CLUSTERS];
  real zone_power_w[   NUM_ZONES];
  real zone_temp_c [   NUM_ZONES];

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    lyr_plant_clkgen #(
        .CLUSTER(c)
    ) u_clkgen (
        .clk      (clk),
        .freq_code(freq_code[c]),
        .freq_req (freq_req[c]),
        .freq_ack (freq_ack[c]),
        .f_ghz    (f_ghz[c]),
        .vco_code (vco_code[c])
    );

    always @(posedge clk) begin
      v_needed[c] <= table_volts(f_eff_ghz[c]);
    end

    lyr_plant_cluster u_cluster (
        .clk           (clk),
        .us_tick       (us_tick),
        .v_die         (v_die),
        .f_ghz         (f_ghz[c]),
        .temp_c        (zone_temp_c[c]),
        .v_needed      (v_needed[c]),
        .ceff_nf       (ceff_nf[c]),
        .ops_per_cycle (ops_per_cycle[c]),
        .mem_ceiling   (mem_ceiling[c]),
        .leak_w        (leak_w[c]),
        .leak_kv       (leak_kv[c]),
        .leak_kt       (leak_kt[c]),
        .stretch_req   (stretch_req[c]),
        .throttle_level(throttle_level[c]),
        .tmargin       (tmargin[c]),
        .act_valid     (act_valid[c]),
        .act_count     (act_count[c]),
        .work_count    (work_count[c]),
        .power_w       (power_w[c]),
        .current_a     (current_a[c]),
        .f_eff_ghz     (f_eff_ghz[c]),
        .throughput    (throughput[c])
    );
  end

  // --------------------------------------------------------------------------
  // Rail loads
  // --------------------------------------------------------------------------
  real compute_power_w;
  real total_power_w;
  real total_throughput;
  real uncore_current_a;

  always_comb begin
    rail_load[RAIL_COMPUTE] = compute_base_w / ((v_die > 0.1) ? v_die : 0.1);
    compute_power_w         = compute_base_w;
    total_throughput        = 0.0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      rail_load[RAIL_COMPUTE] += current_a[c];
      compute_power_w += power_w[c];
      total_throughput += throughput[c];
    end
    rail_load[RAIL_UNCORE] = uncore_current_a;
    total_power_w          = compute_power_w + uncore_power_w;
  end

  // The uncore current follows the loaded output one cycle late to avoid a
  // loop through the load line
  initial uncore_current_a = 0.0;

  always @(posedge clk) begin
    uncore_current_a <= uncore_power_w / ((v_out[RAIL_UNCORE] > 0.1) ? v_out[RAIL_UNCORE] : 0.1);
  end

  // --------------------------------------------------------------------------
  // Rail sensors
  // --------------------------------------------------------------------------
  lyr_plant_rail_sensor #(
      .I_LSB       (SAMPLE_I_LSB_COMPUTE),
      .PHASE_CYCLES(0)
  ) u_sense_compute (
      .clk     (clk),
      .us_tick (us_tick),
      .v_true  (v_die),
      .i_true  (rail_load[RAIL_COMPUTE]),
      .v_code  (rail_v[RAIL_COMPUTE]),
      .i_code  (rail_i[RAIL_COMPUTE]),
      .valid   (rail_valid[RAIL_COMPUTE]),
      .oc_alert(oc_alert[RAIL_COMPUTE])
  );

  lyr_plant_rail_sensor #(
      .I_LSB       (SAMPLE_I_LSB_UNCORE),
      .PHASE_CYCLES(7)
  ) u_sense_uncore (
      .clk     (clk),
      .us_tick (us_tick),
      .v_true  (v_out[RAIL_UNCORE]),
      .i_true  (rail_load[RAIL_UNCORE]),
      .v_code  (rail_v[RAIL_UNCORE]),
      .i_code  (rail_i[RAIL_UNCORE]),
      .valid   (rail_valid[RAIL_UNCORE]),
      .oc_alert(oc_alert[RAIL_UNCORE])
  );

  // --------------------------------------------------------------------------
  // Compute samples from the codes
  // --------------------------------------------------------------------------
  // With code_sense set, the compute voltage sample is 16 times the settled
  // regulator code and the current sample is 100 plus the sum over clusters
  // of weight x running fcode x settled vcode / 128, with no noise.
  bit  code_sense;
  real code_weight[NUM_CLUSTERS];

  initial begin
    code_sense = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      code_weight[c] = 0.0;
    end
  end

  function automatic int running_fcode(input int cluster);
    return int'(f_ghz[cluster] / FCODE_STEP_GHZ);
  endfunction

  function automatic int code_sense_current();
    int  vcode;
    real current;
    vcode   = (u_reg_compute.settled_code < 0) ? 0 : u_reg_compute.settled_code;
    current = 0.0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      current += code_weight[c] * real'(running_fcode(c)) * real'(vcode);
    end
    return 100 + int'($floor(current / 128.0));
  endfunction

  always @(posedge clk) begin
    u_sense_compute.code_mode <= code_sense;
    u_sense_compute.code_v    <= 16 * ((u_reg_compute.settled_code < 0) ? 0 :
                                       u_reg_compute.settled_code);
    u_sense_compute.code_i    <= code_sense_current();
  end

  // --------------------------------------------------------------------------
  // Thermal network
  // --------------------------------------------------------------------------
  always_comb begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      zone_power_w[c] = power_w[c];
    end
    zone_power_w[ZONE_UNCORE] = uncore_power_w;
  end

  lyr_plant_thermal u_thermal (
      .clk         (clk),
      .us_tick     (us_tick),
      .zone_power_w(zone_power_w),
      .therm_code  (therm_code),
      .therm_valid (therm_valid),
      .zone_temp_c (zone_temp_c)
  );

  // --------------------------------------------------------------------------
  // Invariant checkers
  // --------------------------------------------------------------------------
  lyr_plant_invariants u_invariants (
      .clk          (clk),
      .cluster_ghz  (f_ghz),
      .rail_v_out   (v_out),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_vcode    (reg_vcode),
      .reg_ack      (reg_ack)
  );

  // --------------------------------------------------------------------------
  // Shutdown monitor
  // --------------------------------------------------------------------------
  longint shutdown_cycle;

  initial shutdown_cycle = -1;

  always @(posedge clk) begin
    if (emergency_shutdown === 1'b1 && shutdown_cycle < 0) begin
      shutdown_cycle = longint'(us_now) * SAMPLE_PERIOD_CYCLES + longint'(cycle_in_us);
    end
  end

  // --------------------------------------------------------------------------
  // Scenario files
  // --------------------------------------------------------------------------
  // Split a line on blanks and '=', dropping everything after '#'
  function automatic void split_line(input string line, output string tokens[$]);
    string word;
    byte   ch;
    tokens.delete();
    word = "";
    for (int n = 0; n < line.len(); n++) begin
      ch = line.getc(n);
      if (ch == "#") begin
        break;
      end
      if (ch == " " || ch == "\t" || ch == "=" || ch == "\n" || ch == 8'd13 || ch == ",") begin
        if (word.len() > 0) begin
          tokens.push_back(word);
        end
        word = "";
      end else begin
        word = {word, string'(ch)};
      end
    end
    if (word.len() > 0) begin
      tokens.push_back(word);
    end
  endfunction

  function automatic void apply_kind(input string kind, inout phase_t entry);
    entry.kind = kind;
    case (kind)
      "compute": entry.mem_ceiling = 1.0e6;
      "memory":  entry.mem_ceiling = 1.2 * entry.ops_per_cycle;
      default:   ;
    endcase
  endfunction

  // Returns 0 on an unknown key
  function automatic bit apply_field(input string key, input string value, inout phase_t entry);
    case (key)
      "kind":  apply_kind(value, entry);
      "ceff":  entry.ceff_nf = value.atoreal();
      "opc":   entry.ops_per_cycle = value.atoreal();
      "mem":   entry.mem_ceiling = value.atoreal();
      "leak":  entry.leak_w = value.atoreal();
      "kv":    entry.leak_kv = value.atoreal();
      "kt":    entry.leak_kt = value.atoreal();
      "at":    entry.at_us = value.atoi();
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  function automatic phase_t current_entry(input int cluster);
    phase_t entry;
    entry.cluster       = cluster;
    entry.at_us         = 0;
    entry.kind          = workload_kind[cluster];
    entry.ceff_nf       = ceff_nf[cluster];
    entry.ops_per_cycle = ops_per_cycle[cluster];
    entry.mem_ceiling   = mem_ceiling[cluster];
    entry.leak_w        = leak_w[cluster];
    entry.leak_kv       = leak_kv[cluster];
    entry.leak_kt       = leak_kt[cluster];
    return entry;
  endfunction

  function automatic phase_t last_entry(input int cluster);
    phase_t entry;
    entry = current_entry(cluster);
    foreach (phases[n]) begin
      if (phases[n].cluster == cluster) begin
        entry = phases[n];
      end
    end
    return entry;
  endfunction

  function automatic void apply_global(input string key, input real value);
    case (key)
      "uncore_w":          uncore_power_w = value;
      "compute_base_w":    compute_base_w = value;
      "ambient_c":         u_thermal.ambient_c = value;
      "noise_lsb": begin
        u_sense_compute.noise_lsb = value;
        u_sense_uncore.noise_lsb  = value;
      end
      "act_noise": begin
        g_cluster[0].u_cluster.act_noise = value;
        g_cluster[1].u_cluster.act_noise = value;
        g_cluster[2].u_cluster.act_noise = value;
        g_cluster[3].u_cluster.act_noise = value;
        g_cluster[4].u_cluster.act_noise = value;
        g_cluster[5].u_cluster.act_noise = value;
        g_cluster[6].u_cluster.act_noise = value;
        g_cluster[7].u_cluster.act_noise = value;
      end
      "pdn_period_cycles": u_pdn.period_cycles = value;
      "pdn_z0_ohm":        u_pdn.z0_ohm = value;
      "pdn_zeta":          u_pdn.zeta = value;
      "vmap_low_code", "vmap_low_v", "vmap_high_code", "vmap_high_v": apply_voltage_map();
      "load_line_ohm": begin
        u_reg_compute.load_line_ohm = value;
        u_reg_uncore.load_line_ohm  = value;
      end
      "reg_settle_cycles": begin
        u_reg_compute.settle_cycles = int'(value);
        u_reg_uncore.settle_cycles  = int'(value);
      end
      "reg_settle_per_code": begin
        u_reg_compute.settle_per_code = int'(value);
        u_reg_uncore.settle_per_code  = int'(value);
      end
      "reg_settle_jitter": begin
        u_reg_compute.settle_jitter = int'(value);
        u_reg_uncore.settle_jitter  = int'(value);
      end
      "clk_hop_min":    set_clock_timing(int'(value), -1, -1, -1);
      "clk_hop_max":    set_clock_timing(-1, int'(value), -1, -1);
      "clk_lock_min":   set_clock_timing(-1, -1, int'(value), -1);
      "clk_lock_max":   set_clock_timing(-1, -1, -1, int'(value));
      "act_fcode_lane": set_fcode_lane(value != 0.0);
      "sense_v_full", "sense_i_full": apply_sense_scale();
      default:             ;
    endcase
  endfunction

  // Two points of the voltage map, each defaulting to the package's codes
  function automatic void apply_voltage_map();
    real low_code;
    real high_code;
    real low_v;
    real high_v;
    low_code       = scenario_real("vmap_low_code", 0.0);
    high_code      = scenario_real("vmap_high_code", 100.0);
    low_v          = scenario_real("vmap_low_v", vcode_to_volts(int'(low_code)));
    high_v         = scenario_real("vmap_high_v", vcode_to_volts(int'(high_code)));
    volts_per_code = (high_v - low_v) / (high_code - low_code);
    volts_base     = low_v - volts_per_code * low_code;
    u_reg_compute.volts_base     = volts_base;
    u_reg_compute.volts_per_code = volts_per_code;
    u_reg_uncore.volts_base      = volts_base;
    u_reg_uncore.volts_per_code  = volts_per_code;
  endfunction

  // Full-scale volts and amps of the 12-bit samples on both rails
  function automatic void apply_sense_scale();
    real code_max;
    code_max = real'((1 << SAMPLE_W) - 1);
    u_sense_compute.v_scale = SAMPLE_V_LSB * code_max / scenario_real("sense_v_full",
                                                                     SAMPLE_V_LSB * code_max);
    u_sense_uncore.v_scale  = u_sense_compute.v_scale;
    u_sense_compute.i_scale = SAMPLE_I_LSB_COMPUTE * code_max /
                              scenario_real("sense_i_full", SAMPLE_I_LSB_COMPUTE * code_max);
    u_sense_uncore.i_scale  = SAMPLE_I_LSB_UNCORE * code_max /
                              scenario_real("sense_i_full", SAMPLE_I_LSB_UNCORE * code_max);
  endfunction

  // A negative value leaves a setting as it is
  function automatic void set_clock_timing(input int hop_min, input int hop_max, input int lock_min,
                                           input int lock_max);
    if (hop_min >= 0) begin
      g_cluster[0].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[1].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[2].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[3].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[4].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[5].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[6].u_clkgen.hop_cycles_min = hop_min;
      g_cluster[7].u_clkgen.hop_cycles_min = hop_min;
    end
    if (hop_max >= 0) begin
      g_cluster[0].u_clkgen.hop_cycles = hop_max;
      g_cluster[1].u_clkgen.hop_cycles = hop_max;
      g_cluster[2].u_clkgen.hop_cycles = hop_max;
      g_cluster[3].u_clkgen.hop_cycles = hop_max;
      g_cluster[4].u_clkgen.hop_cycles = hop_max;
      g_cluster[5].u_clkgen.hop_cycles = hop_max;
      g_cluster[6].u_clkgen.hop_cycles = hop_max;
      g_cluster[7].u_clkgen.hop_cycles = hop_max;
    end
    if (lock_min >= 0) begin
      g_cluster[0].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[1].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[2].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[3].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[4].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[5].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[6].u_clkgen.lock_cycles_min = lock_min;
      g_cluster[7].u_clkgen.lock_cycles_min = lock_min;
    end
    if (lock_max >= 0) begin
      g_cluster[0].u_clkgen.lock_cycles = lock_max;
      g_cluster[1].u_clkgen.lock_cycles = lock_max;
      g_cluster[2].u_clkgen.lock_cycles = lock_max;
      g_cluster[3].u_clkgen.lock_cycles = lock_max;
      g_cluster[4].u_clkgen.lock_cycles = lock_max;
      g_cluster[5].u_clkgen.lock_cycles = lock_max;
      g_cluster[6].u_clkgen.lock_cycles = lock_max;
      g_cluster[7].u_clkgen.lock_cycles = lock_max;
    end
  endfunction

  function automatic void set_fcode_lane(input bit on);
    g_cluster[0].u_cluster.act_fcode_lane = on;
    g_cluster[1].u_cluster.act_fcode_lane = on;
    g_cluster[2].u_cluster.act_fcode_lane = on;
    g_cluster[3].u_cluster.act_fcode_lane = on;
    g_cluster[4].u_cluster.act_fcode_lane = on;
    g_cluster[5].u_cluster.act_fcode_lane = on;
    g_cluster[6].u_cluster.act_fcode_lane = on;
    g_cluster[7].u_cluster.act_fcode_lane = on;
  endfunction

  function automatic real scenario_real(input string key, input real fallback);
    return scenario_value.exists(key) ? scenario_value[key] : fallback;
  endfunction

  // Returns the number of lines in error; every error is printed
  task automatic load_scenario(input string path, output int errors);
    int     fd;
    int     line_number;
    string  line;
    string  tokens      [$];
    string  first;
    int     low;
    int     high;
    phase_t entry;

    errors = 0;
    fd     = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR: scenario %s cannot be opened", path);
      errors = 1;
      return;
    end

    phases.delete();
    scenario_value.delete();
    scenario_name = path;
    line_number   = 0;

    while ($fgets(
        line, fd
    ) > 0) begin
      line_number++;
      split_line(line, tokens);
      if (tokens.size() == 0) begin
        continue;
      end
      first = tokens.pop_front();

      if (first == "cluster" || first == "phase") begin
        if (tokens.size() < 1 || tokens.size() % 2 != 1) begin
          $display("ERROR: %s:%0d malformed %s line", path, line_number, first);
          errors++;
          continue;
        end
        if (tokens[0] == "all") begin
          low  = 0;
          high = NUM_CLUSTERS - 1;
        end else begin
          low  = tokens[0].atoi();
          high = low;
        end
        void'(tokens.pop_front());
        if (low < 0 || high >= NUM_CLUSTERS) begin
          $display("ERROR: %s:%0d cluster index out of range", path, line_number);
          errors++;
          continue;
        end
        for (int c = low; c <= high; c++) begin
          entry = (first == "cluster") ? current_entry(c) : last_entry(c);
          entry.at_us = -1;
          for (int n = 0; n + 1 < tokens.size(); n += 2) begin
            if (!apply_field(tokens[n], tokens[n+1], entry)) begin
              $display("ERROR: %s:%0d unknown field %s", path, line_number, tokens[n]);
              errors++;
            end
          end
          if (first == "cluster") begin
            set_workload(c, entry.kind, entry.ceff_nf, entry.ops_per_cycle, entry.mem_ceiling,
                         entry.leak_w, entry.leak_kv, entry.leak_kt);
          end else if (entry.at_us < 0 || phases.size() >= MAX_PHASES) begin
            $display("ERROR: %s:%0d phase needs at= and at most %0d phases", path, line_number,
                     MAX_PHASES);
            errors++;
          end else begin
            phases.push_back(entry);
          end
        end
      end else if (first == "name" && tokens.size() == 1) begin
        scenario_name = tokens[0];
      end else if (tokens.size() == 1) begin
        scenario_value[first] = tokens[0].atoreal();
        apply_global(first, scenario_value[first]);
      end else begin
        $display("ERROR: %s:%0d cannot read '%s'", path, line_number, first);
        errors++;
      end
    end
    $fclose(fd);
    start_phases();
  endtask

endmodule
