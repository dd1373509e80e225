// ============================================================================
// tests_climb_draws.svh : climber targets on the reference plant draws
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
// Firmware of the reference plant. The climber's own fields stay at the
// settings of the specification, and of the limiter only LIMIT, GUARD and
// LAMBDA_MAX are written. A draw may name its own compute table and hot
// zones in its scenario (vf_* keys, hot_zone_mask and therm_floor), and the
// base table below serves every draw that does not.
localparam int unsigned DRAW_TOP_ENTRY      = 25;
localparam int unsigned DRAW_F_STEP         = 5;
localparam int unsigned DRAW_V_LO           = 40;
localparam int unsigned DRAW_V_STEP         = 7;
localparam int unsigned DRAW_START_CODE     = 140;
localparam int unsigned DRAW_START_WAIT_US  = 30;
localparam int unsigned DRAW_F_LO           = 128;
localparam int unsigned DRAW_ACT_WEIGHT     = 40279;
localparam int unsigned DRAW_HOP_TMO        = 64;
localparam int unsigned DRAW_RELOCK_TMO     = 400;
localparam int unsigned DRAW_OTHER_EPOCHS   = 30;
localparam int unsigned DRAW_SAFE_EPOCHS    = 3;
localparam string       DRAW_OPTIMUM_TABLE  = "dv/tests/cases/climb_draw_optimum.tsv";

// Zone threshold and forced sensor code of the hot-zone rows
localparam int unsigned DRAW_THERM_THRESH   = 1000;
localparam int unsigned DRAW_THERM_HOT      = 1020;

// ============================================================================
// Tables and optimum rows
// ============================================================================
// Table of the loaded scenario. A fractional voltage step is rounded down,
// and the small offset keeps a whole product from falling below itself.
function automatic vf_table_t draw_compute_table();
  vf_table_t entries;
  int        i;
  int        top;
  real       f_lo;
  real       f_step;
  real       v_lo;
  real       v_step;
  top    = int'(u_plant.scenario_real("vf_top_entry", real'(DRAW_TOP_ENTRY)));
  f_lo   = u_plant.scenario_real("vf_fcode_base", real'(DRAW_F_LO));
  f_step = u_plant.scenario_real("vf_fcode_step", real'(DRAW_F_STEP));
  v_lo   = u_plant.scenario_real("vf_vcode_base", real'(DRAW_V_LO));
  v_step = u_plant.scenario_real("vf_vcode_step", real'(DRAW_V_STEP));
  for (int n = 0; n < VF_ENTRIES; n++) begin
    i = (n < top) ? n : top;
    entries[n].vcode = VCODE_W'(longint'($floor(v_lo + v_step * i + 1.0e-6)));
    entries[n].fcode = FCODE_W'(longint'($floor(f_lo + f_step * i + 1.0e-6)));
  end
  return entries;
endfunction

function automatic vf_table_t draw_uncore_table();
  vf_table_t entries;
  for (int n = 0; n < VF_ENTRIES; n++) begin
    entries[n].vcode = VCODE_W'(40 + n);
    entries[n].fcode = FCODE_W'(20 + n);
  end
  return entries;
endfunction

typedef struct {
  bit  found;
  real tput;
  int  entry;
  real power_w;
  int  fcode [NUM_CLUSTERS];
} draw_optimum_t;

// Row of a draw; every plant column must match the plant as loaded
task automatic draw_read_optimum(input string name, output draw_optimum_t result);
  int    fd;
  string line;
  string header [$];
  string fields [$];
  string column;
  real   value;
  real   plant_value;
  int    c;
  result.found = 1'b0;
  fd = $fopen(DRAW_OPTIMUM_TABLE, "r");
  if (fd == 0) begin
    error($sformatf("optimum table %s cannot be opened", DRAW_OPTIMUM_TABLE));
    return;
  end
  while ($fgets(line, fd) > 0) begin
    if (line.len() == 0 || line.getc(0) == "#") continue;
    u_plant.split_line(line, fields);
    if (fields.size() == 0) continue;
    if (header.size() == 0) begin
      header = fields;
      continue;
    end
    if (fields[0] != name) continue;
    if (fields.size() != header.size()) begin
      error($sformatf("optimum row %s has %0d fields, header %0d", name, fields.size(),
                      header.size()));
      break;
    end
    result.found = 1'b1;
    for (int n = 1; n < header.size(); n++) begin
      column = header[n];
      value  = fields[n].atoreal();
      c      = column.getc(column.len() - 1) - "0";
      if (column == "opt_tput") result.tput = value;
      else if (column == "opt_entry") result.entry = int'(value);
      else if (column == "opt_power_w") result.power_w = value;
      else if (column.len() == 10 && column.substr(0, 8) == "opt_fcode") result.fcode[c] = int'(value);
      else if (column.substr(0, 3) == "opt_" || column == "unit_w") continue;
      else begin
        case (column.substr(0, column.len() - 2))
          "ceff": plant_value = u_plant.ceff_nf[c];
          "opc":  plant_value = u_plant.ops_per_cycle[c];
          "mem":  plant_value = u_plant.mem_ceiling[c];
          default: plant_value = u_plant.scenario_real(column, -1.0);
        endcase
        if (column == "uncore_w") plant_value = u_plant.uncore_power_w;
        if (!clb_close(plant_value, value)) begin
          error($sformatf("draw %s: %s is %0g, optimum table row has %0g", name, column,
                          plant_value, value));
        end
      end
    end
    break;
  end
  $fclose(fd);
  if (!result.found) begin
    error($sformatf("optimum table has no row for draw %s", name));
  end
endtask

// ============================================================================
// Setup
// ============================================================================
function automatic void draw_arb_config(input int fixed_code);
  vf_table_t compute;
  vf_table_t uncore;
  compute     = draw_compute_table();
  uncore      = draw_uncore_table();
  pwr_arb_cfg = new();
  for (int i = 0; i < VF_ENTRIES; i++) begin
    pwr_arb_cfg.set_entry(RAIL_COMPUTE, i, int'(compute[i].vcode), int'(compute[i].fcode));
    pwr_arb_cfg.set_entry(RAIL_UNCORE, i, int'(uncore[i].vcode), int'(uncore[i].fcode));
  end
  pwr_arb_cfg.ll_guard[RAIL_COMPUTE] = 0;
  pwr_arb_cfg.ll_guard[RAIL_UNCORE]  = 0;
  pwr_arb_cfg.uncore_sel             = PWR_UNCORE_SEL;
  pwr_arb_cfg.safe_fcode             = int'(compute[0].fcode);
  pwr_arb_cfg.safe_vcode[0]          = int'(compute[0].vcode);
  pwr_arb_cfg.safe_vcode[1]          = int'(uncore[0].vcode);
  pwr_arb_cfg.mode                   = MODE_FIXED;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    pwr_arb_cfg.fixed[c] = fixed_code;
  end
  pwr_arb = new(pwr_arb_cfg);
endfunction

// Proxy voltage map from the plant's own map and sample scale
function automatic void draw_proxy_config();
  real v_lsb;
  prx_default_config();
  v_lsb = u_plant.scenario_real("sense_v_full", lyr_plant_pkg::SAMPLE_V_LSB * 4095.0) / 4095.0;
  prx_cfg.vmap_slope  = int'(u_plant.volts_per_code / v_lsb * 256.0 + 0.5);
  prx_cfg.vmap_offset = int'(u_plant.volts_base / v_lsb + 0.5);
  prx_cfg.base_power  = 0;
endfunction

function automatic void draw_limit_config(input int cap_units);
  pwr_cfg = new();
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    pwr_cfg.limit[w] = cap_units;
    pwr_cfg.guard[w] = cap_units / CLB_GUARD_DIV;
  end
  pwr_cfg.lambda_max = CLB_LAMBDA_MAX;
endfunction

// Hot zones of the scenario
function automatic int draw_hot_mask();
  return int'(u_plant.scenario_real("hot_zone_mask", 0.0));
endfunction

task automatic draw_hot_config();
  therm_config thermal;
  if (draw_hot_mask() == 0) return;
  thermal = thm_settings(DRAW_THERM_THRESH, 16, 15, 1, 10,
                         int'(u_plant.scenario_real("therm_floor", 255.0)), 1023, 4);
  thm_write(thermal);
endtask

// Both sensors of each hot cluster, placed in its zone by the reset map
task automatic draw_hot_force();
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (draw_hot_mask() >> c & 1) begin
      u_plant.u_thermal.force_sensor(2 * c, DRAW_THERM_HOT);
      u_plant.u_thermal.force_sensor(2 * c + 1, DRAW_THERM_HOT);
    end
  end
  note($sformatf("zones of mask 0x%02h held hot", draw_hot_mask()));
endtask

// Enable in fixed mode at the start code, wait for RUNNING and 30 µs, then
// commit the first mode
task automatic draw_setup(input string name, input int first_mode, input int start_code =
                          DRAW_START_CODE);
  vf_table_t compute;
  load_scenario({"dv/tests/cases/", name, ".scn"});
  set_max_cycles(longint'(u_plant.scenario_real("run_us", 4000.0)) * CYCLES_PER_US);
  pwr_align_samples();

  compute = draw_compute_table();
  program_vf_tables(compute, draw_uncore_table());
  draw_arb_config(start_code);
  set_safe(compute[0].fcode, compute[0].vcode, VCODE_W'(40));

  clb_write_mode(MODE_FIXED);
  apb_write_ok(ADDR_TIMEBASE, (32'(CLB_EPOCH_US) << TIMEBASE_EPOCH_LSB) |
                              (32'(CYCLES_PER_US) << TIMEBASE_CPU_LSB));
  apb_write_ok(ADDR_FIXED0, {4{8'(start_code)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(start_code)}});
  apb_write_ok(ADDR_RAIL_CFG, {4'(PWR_SLEW), 4'(PWR_SLEW), 3'b0, 5'(PWR_UNCORE_SEL), 8'h0, 8'h0});
  apb_write_ok(ADDR_QUIET, 32'(PWR_QUIET));
  apb_write_ok(ADDR_CLK_TMO, 32'(DRAW_HOP_TMO) | (32'(DRAW_RELOCK_TMO) << 16));
  clb_cfg      = clb_default_config();
  clb_cfg.mode = first_mode;
  clb_write_config(clb_cfg);

  // Activity lane 0 only, and no leakage
  draw_proxy_config();
  for (int k = 0; k < NUM_ACT; k++) begin
    apb_write_ok(word(ADDR_ACT_WEIGHT0, k), (k == 0) ? 32'(DRAW_ACT_WEIGHT) : 32'h0);
  end
  for (int i = 0; i < LEAK_V_POINTS * LEAK_T_POINTS; i++) begin
    apb_write_ok(word(ADDR_LEAK0, i), 32'h0);
  end
  prx_write_config(prx_cfg);

  draw_limit_config(int'(u_plant.scenario_real("cap_units", 262143.0)));
  draw_hot_config();
  pwr_commit(pwr_cfg);
  draw_hot_force();

  pwr_monitor_on = 1'b1;
  pwr_enable();
  clb_wait_ticks(DRAW_START_WAIT_US);
  u_plant.u_invariants.arm();
  u_plant.start_phases();
  clb_check_on = 1'b1;
  clb_enter_mode(first_mode);
endtask

// ============================================================================
// Judgement
// ============================================================================
// Throughput of the pair that ends by the target epoch and the lowest of the
// pairs after it up to the hold epoch, as percentages of the optimum. Both
// must meet the target.
task automatic draw_judge(input string name, input draw_optimum_t optimum, input string tag = "");
  real at_tput;
  real low_tput;
  int  pairs;
  clb_worst_pct = -100.0;
  clb_pair_hold(CLB_OPT_EPOCHS, CLB_HOLD_EPOCHS, at_tput, low_tput, pairs);
  note($sformatf("optimum %0.1f ops/ns at entry %0d, %0.1f W; %0d pairs after epoch %0d",
                 optimum.tput, optimum.entry, optimum.power_w, pairs, CLB_OPT_EPOCHS));
  clb_judge_hold({name, tag, clb_seed_tag}, optimum.tput, at_tput, low_tput, pairs);
  clb_print_bases(name);
endtask

// Bases and λ as a trace for a failing row
task automatic clb_print_bases(input string name);
  logic [31:0] data;
  string       line;
  clb_read_bases();
  apb_read_ok(ADDR_LAMBDA, data);
  line = $sformatf("%s: lambda %0d, bases", name, data[15:0]);
  for (int c = 0; c < NUM_CLUSTERS; c++) line = {line, $sformatf(" %0d", clb_base[c])};
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  note($sformatf("%s, entry %0d", line, data[CLB_PAIRS_ENTRY_LSB+:5]));
endtask

// ============================================================================
// Steady draws
// ============================================================================
// The row's figures carry the draw's name and the tag
task automatic test_draw_steady(input string name, input int start_code = DRAW_START_CODE,
                                input string tag = "");
  draw_optimum_t optimum;
  load_scenario({"dv/tests/cases/", name, ".scn"});
  draw_read_optimum(name, optimum);
  if (!optimum.found) return;
  draw_setup(name, MODE_CLIMB, start_code);
  draw_judge(name, optimum, tag);
  clb_finish_checks(CLB_HOLD_EPOCHS / 2 - 2);
endtask

// Some epochs of another mode, thirty unless given, then cap-and-climb
task automatic test_draw_from_mode(input string name, input int first_mode, input string tag,
                                   input int epochs = DRAW_OTHER_EPOCHS);
  draw_optimum_t optimum;
  load_scenario({"dv/tests/cases/", name, ".scn"});
  draw_read_optimum(name, optimum);
  if (!optimum.found) return;
  draw_setup(name, first_mode);
  clb_wait_epochs(epochs);
  clb_enter_mode(MODE_CLIMB);
  draw_judge(name, optimum, tag);
  clb_finish_checks(CLB_HOLD_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Changes on a steady workload
// ============================================================================
// The cap steps from 45 % to 75 % of the top power at epoch 60, and the
// epoch count restarts there
task automatic test_draw_cap_raise(input string workload);
  draw_optimum_t low_optimum;
  draw_optimum_t high_optimum;
  string         low_name;
  string         high_name;
  power_config   raised;
  low_name  = {"climb_draw_", workload, "_45"};
  high_name = {"climb_draw_", workload, "_75"};
  load_scenario({"dv/tests/cases/", high_name, ".scn"});
  draw_read_optimum(high_name, high_optimum);
  load_scenario({"dv/tests/cases/", low_name, ".scn"});
  draw_read_optimum(low_name, low_optimum);
  if (!low_optimum.found || !high_optimum.found) return;
  draw_setup(low_name, MODE_CLIMB);
  draw_judge(low_name, low_optimum);

  raised = pwr_cfg.copy();
  load_scenario({"dv/tests/cases/", high_name, ".scn"});
  for (int w = 0; w < NUM_WINDOWS; w++) begin
    raised.limit[w] = int'(u_plant.scenario_real("cap_units", 0.0));
    raised.guard[w] = raised.limit[w] / CLB_GUARD_DIV;
  end
  pwr_write_limits(raised);
  pwr_cfg = raised;
  clb_commit();
  clb_epoch_index = 0;
  note($sformatf("cap raised to %0d units", raised.limit[WIN_FAST]));
  draw_judge({"climb_draw_", workload, "_cap_raise"}, high_optimum);
  clb_finish_checks(CLB_HOLD_EPOCHS - 4);
endtask

// An overcurrent alert, hot zones or a safe request of a given length at
// the hold epoch, on the steady draw. The epoch count restarts at its end.
typedef enum int {
  DRAW_ALERT,
  DRAW_HOT,
  DRAW_SAFE
} draw_event_e;

task automatic test_draw_event(input string name, input draw_event_e kind, input int length_us,
                               input string tag);
  draw_optimum_t optimum;
  therm_config   thermal;
  logic [31:0]   data;
  load_scenario({"dv/tests/cases/", name, ".scn"});
  draw_read_optimum(name, optimum);
  if (!optimum.found) return;
  draw_setup(name, MODE_CLIMB);
  if (kind == DRAW_HOT) begin
    thermal = thm_settings(DRAW_THERM_THRESH, 16, 15, 1, 10, DRAW_F_LO, 1023, 4);
    thm_write(thermal);
    clb_commit();
    clb_epoch_index = 0;
  end
  draw_judge(name, optimum, "_before");

  case (kind)
    DRAW_ALERT: begin
      u_plant.u_sense_compute.oc_force = 1'b1;
      clb_wait_ticks(length_us);
      u_plant.u_sense_compute.oc_force = 1'b0;
    end
    DRAW_HOT: begin
      apb_read_ok(ADDR_THERM_STATUS, data);
      note($sformatf("THERM_STATUS 0x%08h before the hot zones", data));
      thm_force_all(DRAW_THERM_HOT);
      clb_wait_ticks(length_us);
      for (int s = 0; s < NUM_SENSORS; s++) u_plant.u_thermal.release_sensor(s);
    end
    default: begin
      apb_read_ok(ADDR_CTRL, data);
      apb_write_ok(ADDR_CTRL, data | (32'h1 << CTRL_SAFE_REQ));
      clb_wait_ticks(length_us);
      apb_write_ok(ADDR_CTRL, data & ~(32'h1 << CTRL_SAFE_REQ));
    end
  endcase
  clb_epoch_index = 0;
  note($sformatf("%s of %0d us ended", kind.name(), length_us));
  draw_judge(name, optimum, tag);
  clb_finish_checks(CLB_HOLD_EPOCHS - 4);
endtask

// ============================================================================
// Energy-efficiency target on the memory-bound draw
// ============================================================================
// Both runs have every limit at the field's top, far above the power of the
// fixed top point, because a binding cap would turn the reference into the
// optimum under that cap
localparam int unsigned DRAW_EFFIC_LIMIT = 'h3FFFF;

// The proxy's voltage map at the scenario's two map points, in sample codes
task automatic draw_check_vmap();
  logic [31:0] data;
  real         v_lsb;
  int          slope;
  int          offset;
  int          code;
  int          mapped;
  real         plant_lsb;
  apb_read_ok(active_of(ADDR_PROXY_VMAP), data);
  slope  = int'(data[15:0]);
  offset = int'(data[27:16]);
  v_lsb  = u_plant.scenario_real("sense_v_full", 0.0) / 4095.0;
  for (int n = 0; n < 2; n++) begin
    code      = int'(u_plant.scenario_real(n == 0 ? "vmap_low_code" : "vmap_high_code", 0.0));
    plant_lsb = u_plant.scenario_real(n == 0 ? "vmap_low_v" : "vmap_high_v", 0.0) / v_lsb;
    mapped    = offset + ((code * slope) >> 8);
    note($sformatf("PROXY_VMAP slope %0d offset %0d: code %0d maps to %0d, plant %0.1f", slope,
                   offset, code, mapped, plant_lsb));
    if (v_lsb <= 0.0 || real'(mapped) < plant_lsb - 1.0 || real'(mapped) > plant_lsb + 1.0) begin
      error($sformatf("PROXY_VMAP maps code %0d to %0d, the plant's voltage is %0.1f", code,
                      mapped, plant_lsb));
    end
  end
endtask

// The fixed top point is measured first, then every pair from the one that
// ends by epoch 60 up to the hold epoch must meet both figures
task automatic test_draw_effic(input string name);
  real         fixed_tput;
  real         fixed_energy;
  real         fixed_units;
  real         unit_w;
  real         saving_pct;
  real         loss_pct;
  real         worst_saving;
  real         worst_loss;
  int          top;
  int          pairs;
  longint      ceiling_cycles;
  longint      reference_cycles;
  int          off_top;
  logic [31:0] status;
  top = 128 + 5 * DRAW_TOP_ENTRY;
  draw_setup(name, MODE_FIXED);
  draw_check_vmap();

  // Reference run at the top with no cap
  draw_limit_config(DRAW_EFFIC_LIMIT);
  pwr_write_limits(pwr_cfg);
  apb_write_ok(ADDR_FIXED0, {4{8'(top)}});
  apb_write_ok(ADDR_FIXED1, {4{8'(top)}});
  clb_commit();
  ceiling_cycles   = 0;
  reference_cycles = 0;
  fork
    begin
      clb_wait_epochs(6);
      clb_measure(10, fixed_tput, fixed_energy);
    end
    forever begin
      @(posedge clk);
      reference_cycles++;
      if (u_dut.limit_bus.ceil_active !== 1'b0) ceiling_cycles++;
    end
  join_any
  disable fork;
  apb_read_ok(ADDR_STATUS, status);
  off_top = 0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (int'(u_dut.dvfs_bus.fcode_ack[c]) != top) off_top++;
  end
  unit_w      = u_plant.scenario_real("sense_v_full", 0.0) / 4095.0 *
                u_plant.scenario_real("sense_i_full", 0.0) / 4095.0 * 16777216.0 /
                real'(pwr_cfg.gain[0]);
  fixed_units = fixed_tput * fixed_energy / unit_w;
  note($sformatf("fixed top point %0.1f ops/ns at %0.4f W per op/ns, %0.0f units, limits %0d",
                 fixed_tput, fixed_energy, fixed_units, DRAW_EFFIC_LIMIT));
  note($sformatf("CEIL_ACTIVE high in %0d of %0d cycles of the reference run, STATUS 0x%08h",
                 ceiling_cycles, reference_cycles, status));
  if (ceiling_cycles != 0 || status[STATUS_CEIL_ACTIVE]) begin
    error("limiter ceiling active in the reference run");
  end
  if (off_top != 0) begin
    error($sformatf("%0d clusters off code %0d in the reference run", off_top, top));
  end

  clb_enter_mode(MODE_EFFIC);
  worst_saving = 100.0;
  worst_loss   = -100.0;
  pairs        = 0;
  clb_worst_pct = -100.0;
  fork
    begin
      while (clb_epoch_index + 2 <= CLB_HOLD_EPOCHS) begin
        @(clb_pair_tick);
        if (clb_last_pair_epoch + 2 > CLB_OPT_EPOCHS) begin
          saving_pct = 100.0 * (1.0 - (clb_last_pair_power / clb_last_pair_tput) / fixed_energy);
          loss_pct   = 100.0 * (1.0 - clb_last_pair_tput / fixed_tput);
          if (saving_pct < worst_saving) worst_saving = saving_pct;
          if (loss_pct > worst_loss) worst_loss = loss_pct;
          pairs++;
        end
      end
    end
    forever begin
      @(clb_pair_done);
      clb_check_registers();
    end
  join_any
  disable fork;
  $display("METRIC %s_effic_saving_pct%s %0.2f %% target %0.0f", name, clb_seed_tag,
           worst_saving, CLB_SAVING_TARGET);
  $display("METRIC %s_effic_loss_pct%s %0.2f %% target %0.0f", name, clb_seed_tag, worst_loss,
           CLB_LOSS_LIMIT);
  note($sformatf("%0d pairs measured from epoch %0d to %0d", pairs, CLB_OPT_EPOCHS,
                 CLB_HOLD_EPOCHS));
  if (pairs == 0) error("no pair measured");
  if (worst_saving < CLB_SAVING_TARGET) begin
    error($sformatf("energy per operation only %0.2f%% below the fixed top point in a pair",
                    worst_saving));
  end
  if (worst_loss > CLB_LOSS_LIMIT) begin
    error($sformatf("throughput %0.2f%% below the fixed top point in a pair", worst_loss));
  end
  clb_print_bases(name);
  clb_finish_checks(CLB_HOLD_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_draw_test(input string full_name, output bit found);
  string name;
  name  = clb_take_seed(full_name);
  found = 1'b1;
  if (name.len() > 17 && name.substr(0, 16) == "climb_draw_random") begin
    test_draw_steady(name);
    return;
  end
  case (name)
    "climb_draw_compute":              test_draw_steady(name);
    "climb_draw_hetero":               test_draw_steady(name);
    "climb_draw_memory":               test_draw_steady(name);
    "climb_draw_memory_effic":         test_draw_effic("climb_draw_memory");
    "climb_draw_compute_from_effic":   test_draw_from_mode("climb_draw_compute", MODE_EFFIC,
                                                           "_from_effic");
    "climb_draw_hetero_from_effic":    test_draw_from_mode("climb_draw_hetero", MODE_EFFIC,
                                                           "_from_effic");
    "climb_draw_memory_from_effic":    test_draw_from_mode("climb_draw_memory", MODE_EFFIC,
                                                           "_from_effic");
    "climb_draw_compute_from_thermal": test_draw_from_mode("climb_draw_compute", MODE_THERMAL,
                                                           "_from_thermal");
    "climb_draw_hetero_from_thermal":  test_draw_from_mode("climb_draw_hetero", MODE_THERMAL,
                                                           "_from_thermal");
    "climb_draw_compute_cap_raise":    test_draw_cap_raise("compute");
    "climb_draw_hetero_cap_raise":     test_draw_cap_raise("hetero");
    "climb_draw_compute_alert":        test_draw_event("climb_draw_compute", DRAW_ALERT, 20,
                                                       "_after_alert");
    "climb_draw_hetero_alert":         test_draw_event("climb_draw_hetero", DRAW_ALERT, 80,
                                                       "_after_alert");
    "climb_draw_compute_hot":          test_draw_event("climb_draw_compute", DRAW_HOT, 80,
                                                       "_after_hot");
    "climb_draw_hetero_hot":           test_draw_event("climb_draw_hetero", DRAW_HOT, 20,
                                                       "_after_hot");
    "climb_draw_compute_safe":         test_draw_event("climb_draw_compute", DRAW_SAFE,
                                                       DRAW_SAFE_EPOCHS * CLB_EPOCH_US,
                                                       "_after_safe");
    "climb_draw_hetero_safe":          test_draw_event("climb_draw_hetero", DRAW_SAFE,
                                                       DRAW_SAFE_EPOCHS * CLB_EPOCH_US,
                                                       "_after_safe");
    "climb_draw_compute_wide_fixed80": test_draw_steady("climb_draw_compute_wide", 80,
                                                        "_fixed80");
    "climb_draw_hetero_wide_from_effic":
                                       test_draw_from_mode("climb_draw_hetero_wide", MODE_EFFIC,
                                                           "_from_effic");
    "climb_draw_hetero_hot_from_thermal":
                                       test_draw_from_mode("climb_draw_hetero_hot", MODE_THERMAL,
                                                           "_from_thermal", 6);
    default:                           found = 1'b0;
  endcase
endtask
