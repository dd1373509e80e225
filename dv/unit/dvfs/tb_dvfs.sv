// ============================================================================
// tb_dvfs.sv : sequencer unit testbench on regulator and clock models
// ============================================================================

`timescale 1ns / 1ps

module tb_dvfs;
  import lyr_pkg::*;
  import lyr_plant_pkg::*;
  import lyr_model_pkg::*;

  localparam real HALF_PERIOD_NS = CLK_PERIOD_NS / 2.0;

  // --------------------------------------------------------------------------
  // Clock, reset and pins
  // --------------------------------------------------------------------------
  logic                                   clk;
  logic                                   rst_n;

  logic   [NUM_CLUSTERS-1:0][FCODE_W-1:0] freq_code;
  logic   [NUM_CLUSTERS-1:0]              freq_req;
  logic   [NUM_CLUSTERS-1:0]              freq_ack;
  logic   [   NUM_RAILS-1:0]              reg_cmd_valid;
  logic   [   NUM_RAILS-1:0][VCODE_W-1:0] reg_vcode;
  logic   [   NUM_RAILS-1:0][ SLEW_W-1:0] reg_slew;
  logic   [   NUM_RAILS-1:0]              reg_ack;

  real                                    cluster_ghz   [NUM_CLUSTERS];
  int                                     vco_code      [NUM_CLUSTERS];
  real                                    rail_v_set    [   NUM_RAILS];
  real                                    rail_v_out    [   NUM_RAILS];
  real                                    rail_load     [   NUM_RAILS];

  longint                                 cycle;
  int                                     error_count;
  string                                  test_name;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Links
  // --------------------------------------------------------------------------
  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();
  lyr_grant_if grant_bus ();
  lyr_therm_if therm_bus ();
  lyr_droop_if droop_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_stat_if stat_bus ();
  lyr_event_if event_bus ();

  // The log always takes the unit's events
  assign event_bus.ready_dvfs = 1'b1;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  lyr_dvfs u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .freq_code    (freq_code),
      .freq_req     (freq_req),
      .freq_ack     (freq_ack),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_vcode    (reg_vcode),
      .reg_slew     (reg_slew),
      .reg_ack      (reg_ack),
      .cfg          (cfg_bus.dvfs),
      .tick         (tick_bus.unit),
      .grant        (grant_bus.dvfs),
      .therm        (therm_bus.dvfs),
      .droop        (droop_bus.dvfs),
      .dvfs         (dvfs_bus.dvfs),
      .stat         (stat_bus.dvfs),
      .events       (event_bus.dvfs)
  );

  // --------------------------------------------------------------------------
  // Regulators and clock generators
  // --------------------------------------------------------------------------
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
      .v_set    (rail_v_set[RAIL_COMPUTE]),
      .v_out    (rail_v_out[RAIL_COMPUTE])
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
      .v_set    (rail_v_set[RAIL_UNCORE]),
      .v_out    (rail_v_out[RAIL_UNCORE])
  );

  // Clock knobs by cluster index, since generate blocks take constant indices
  int clock_lock  [NUM_CLUSTERS];
  int clock_hop   [NUM_CLUSTERS];
  int clock_late  [NUM_CLUSTERS];
  bit clock_silent[NUM_CLUSTERS];
  int clock_errors[NUM_CLUSTERS];
  int clock_hops  [NUM_CLUSTERS];
  bit clock_idle  [NUM_CLUSTERS];
  event clocks_home;

  for (genvar c = 0; c < NUM_CLUSTERS; c++) begin : g_cluster
    always @* begin
      u_clkgen.lock_cycles     = clock_lock[c];
      u_clkgen.hop_cycles      = clock_hop[c];
      u_clkgen.ack_late_cycles = clock_late[c];
      u_clkgen.no_ack          = clock_silent[c];
    end

    always @(posedge clk) begin
      clock_errors[c] <= u_clkgen.error_count;
      clock_hops[c]   <= u_clkgen.hop_count;
      clock_idle[c]   <= u_clkgen.idle();
    end

    always @(clocks_home) u_clkgen.set_point(u_clkgen.start_vco_code, 0);

    lyr_plant_clkgen #(
        .CLUSTER(c)
    ) u_clkgen (
        .clk      (clk),
        .freq_code(freq_code[c]),
        .freq_req (freq_req[c]),
        .freq_ack (freq_ack[c]),
        .f_ghz    (cluster_ghz[c]),
        .vco_code (vco_code[c])
    );
  end

  lyr_plant_invariants u_invariants (
      .clk          (clk),
      .cluster_ghz  (cluster_ghz),
      .rail_v_out   (rail_v_out),
      .reg_cmd_valid(reg_cmd_valid),
      .reg_vcode    (reg_vcode),
      .reg_ack      (reg_ack)
  );

  // --------------------------------------------------------------------------
  // Timebase
  // --------------------------------------------------------------------------
  int us_count;

  always @(posedge clk) begin
    if (!rst_n) begin
      us_count <= 0;
      tick_bus.us_tick <= 1'b0;
      tick_bus.timestamp <= '0;
    end else begin
      us_count <= (us_count == 399) ? 0 : us_count + 1;
      tick_bus.us_tick <= (us_count == 398);
      if (us_count == 398) tick_bus.timestamp <= tick_bus.timestamp + 1;
    end
  end

  assign tick_bus.epoch_tick = 1'b0;
  assign tick_bus.pair_phase = 1'b0;

  // --------------------------------------------------------------------------
  // Reference model and grant driver
  // --------------------------------------------------------------------------
  seq_config   cfg;
  arb_model    arb;
  seq_model    seq;

  // Stimulus seen by the grant driver
  int          request       [NUM_CLUSTERS];
  int          ceiling       [NUM_CLUSTERS];
  int          oc_ceiling;
  bit          oc_active;
  bit          trip;
  int          forced_target;

  arb_result_t grant_now;
  arb_result_t grant_pipe    [           3];

  function automatic void push_config();
    for (int r = 0; r < NUM_RAILS; r++) begin
      for (int i = 0; i < VF_ENTRIES; i++) begin
        cfg_bus.vf[r][i].vcode = vcode_t'(cfg.vf_vcode[r][i]);
        cfg_bus.vf[r][i].fcode = fcode_t'(cfg.vf_fcode[r][i]);
      end
      cfg_bus.dvfs_cfg.reg_slew[r]     = slew_t'(cfg.slew[r]);
      cfg_bus.dvfs_cfg.reg_tmo_base[r] = 16'(cfg.tmo_base[r]);
      cfg_bus.dvfs_cfg.reg_tmo_code[r] = 8'(cfg.tmo_code[r]);
      cfg_bus.arb_cfg.ll_guard[r]      = vcode_t'(cfg.ll_guard[r]);
      cfg_bus.safe.safe_vcode[r]       = vcode_t'(cfg.safe_vcode[r]);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      cfg_bus.arb_cfg.fixed[c] = fcode_t'(cfg.fixed[c]);
      cfg_bus.arb_cfg.fmax[c]  = fcode_t'(cfg.fmax[c]);
    end
    cfg_bus.arb_cfg.mode          = mode_e'(cfg.mode);
    cfg_bus.arb_cfg.uncore_sel    = VF_IDX_W'(cfg.uncore_sel);
    cfg_bus.safe.safe_fcode       = fcode_t'(cfg.safe_fcode);
    cfg_bus.dvfs_cfg.reg_retries  = RETRY_W'(cfg.retries);
    cfg_bus.dvfs_cfg.reg_drain    = 16'(cfg.drain);
    cfg_bus.dvfs_cfg.hop_tmo      = 8'(cfg.hop_tmo);
    cfg_bus.dvfs_cfg.relock_tmo   = 16'(cfg.relock_tmo);
    cfg_bus.dvfs_cfg.quiet        = 16'(cfg.quiet);
    cfg_bus.dvfs_cfg.bridge_level = throttle_t'(4);
    u_invariants.drain_cycles     = cfg.drain_cycles();
  endfunction

  // Grants follow the model's own safe state, never the design's
  function automatic void evaluate_grants();
    int held[NUM_CLUSTERS];
    int want[NUM_CLUSTERS];
    int limit_free[NUM_CLUSTERS];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      held[c]       = int'(dvfs_bus.fcode_held[c]);
      want[c]       = int'(dvfs_bus.fcode_want[c]);
      limit_free[c] = request[c];
    end
    grant_now = arb.evaluate_wanted(
        limit_free,
        255,
        ceiling,
        oc_active ? oc_ceiling : 255,
        oc_active,
        trip,
        seq.safe_now,
        held,
        want
    );
    if (forced_target >= 0) grant_now.target[RAIL_COMPUTE] = forced_target;
  endfunction

  // Three-stage delay, as the arbiter has
  always @(posedge clk) begin
    evaluate_grants();
    grant_pipe[2] = grant_pipe[1];
    grant_pipe[1] = grant_pipe[0];
    grant_pipe[0] = grant_now;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      grant_bus.grant[c]      <= fcode_t'(grant_pipe[2].grant[c]);
      grant_bus.cut[c].urgent <= grant_pipe[2].urgent[c];
      grant_bus.cut[c].hop_ok <= grant_pipe[2].hop_ok[c];
    end
    grant_bus.rail_target[RAIL_COMPUTE] <= vcode_t'(grant_pipe[2].target[RAIL_COMPUTE]);
    grant_bus.rail_target[RAIL_UNCORE] <= vcode_t'(grant_pipe[2].target[RAIL_UNCORE]);
    grant_bus.grant_max <= fcode_t'(grant_pipe[2].grant_max);
    therm_bus.trip <= trip;
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------
  localparam int GRANT_HISTORY = 6;

  logic   [NUM_CLUSTERS-1:0] req_seen;
  fcode_t [NUM_CLUSTERS-1:0] grant_seen    [GRANT_HISTORY];
  cut_t   [NUM_CLUSTERS-1:0] cut_seen      [GRANT_HISTORY];
  int                        fault_mismatch[ NUM_CLUSTERS];
  int                        decrease_wait [ NUM_CLUSTERS];
  int                        want_mismatch [ NUM_CLUSTERS];
  int                        raise_wait    [    NUM_RAILS];

  // A request must be the one its grant asks for, for a grant of the last
  // few cycles, because an increase also waits for the table lookup
  task automatic check_request(input int c, input int code);
    int    grant_value;
    int    goal_value;
    int    expected;
    bit    urgent;
    bit    hop_ok;
    bit    matched = 1'b0;
    bit    hop = 1'b0;
    string seen = "";
    for (int i = 0; i < GRANT_HISTORY && !matched; i++) begin
      grant_value = int'(grant_seen[i][c]);
      urgent      = cut_seen[i][c].urgent;
      hop_ok      = cut_seen[i][c].hop_ok;
      // The sequencer may apply the safe code ahead of the arbiter
      if (seq.phase != CTRL_RUN || seq.safe_now) grant_value = cfg.safe_fcode;
      goal_value = seq.goal(c, grant_value);
      expected   = seq.expected_request(c, grant_value, urgent, hop_ok);
      if (expected == code) begin
        matched = 1'b1;
        hop = (goal_value < seq.freq_acked[c]) && seq.will_hop(c, goal_value, urgent, hop_ok);
      end else if (seq.after_hop_loose[c] && goal_value == code) begin
        matched = 1'b1;
      end
      seen = {seen, $sformatf(" %0d", grant_value)};
    end
    if (!matched) begin
      error($sformatf(
            "cluster %0d requested %0d from %0d (VCO %0d%s), grants seen%s",
            c,
            code,
            seq.freq_acked[c],
            seq.vco[c],
            seq.vco_known[c] ? "" : " unknown",
            seen
            ));
    end
    seq.on_freq_req(c, code, cycle);
    seq.hop_chosen[c] = hop;
    seq.hop_grant[c]  = hop ? goal_value : 0;
  endtask

  // A decrease is requested, and a raise issued, one cycle after the
  // sequencer sees it; two more cycles are allowed for the input registers
  localparam int ISSUE_SLACK = 3;
  localparam int PHASE_SETTLE = 16;
  localparam int WANT_SLACK = 6;

  task automatic check_latency();
    if (cycle < seq.phase_cycle + PHASE_SETTLE) return;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      int grant_value = (seq.phase == CTRL_RUN && !seq.safe_now) ? int'(grant_seen[0][c])
                                                                 : cfg.safe_fcode;

      // Wanted code reported to the arbiter
      if (!seq.fault[c] && int'(dvfs_bus.fcode_want[c]) != seq.wanted(c, grant_value)) begin
        want_mismatch[c]++;
      end else begin
        want_mismatch[c] = 0;
      end
      if (want_mismatch[c] == WANT_SLACK + 1) begin
        error($sformatf(
              "cluster %0d wanted code %0d, expected %0d for grant %0d",
              c,
              dvfs_bus.fcode_want[c],
              seq.wanted(
                  c, grant_value
              ),
              grant_value
              ));
      end

      if (seq.phase inside {CTRL_START, CTRL_RUN, CTRL_STOP} && !seq.requesting[c] &&
          !seq.fault[c] && !freq_req[c] && !freq_ack[c] &&
          seq.goal(
              c, grant_value
          ) < seq.freq_acked[c]) begin
        decrease_wait[c]++;
      end else begin
        decrease_wait[c] = 0;
      end
      if (decrease_wait[c] == ISSUE_SLACK + 1) begin
        error(
            $sformatf(
            "cluster %0d decrease to %0d from %0d not requested", c, grant_value, seq.freq_acked[c]
            ));
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (seq.phase inside {CTRL_START, CTRL_RUN, CTRL_STOP} && !seq.in_flight[r] &&
          seq.outstanding[r] == 0 && !seq.final_fault[r] &&
          int'(grant_bus.rail_target[r]) > seq.acked[r]) begin
        raise_wait[r]++;
      end else begin
        raise_wait[r] = 0;
      end
      if (raise_wait[r] == ISSUE_SLACK + 1) begin
        error($sformatf(
              "rail %0d raise to %0d from %0d not issued", r, grant_bus.rail_target[r], seq.acked[r]
              ));
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      req_seen <= '0;
      foreach (fault_mismatch[c]) fault_mismatch[c] = 0;
      foreach (decrease_wait[c]) decrease_wait[c] = 0;
      foreach (want_mismatch[c]) want_mismatch[c] = 0;
      foreach (raise_wait[r]) raise_wait[r] = 0;
    end else begin
      seq.on_controller_cycle(cycle, cfg_bus.enable, cfg_bus.safe_req, grant_now.target,
                              dvfs_bus.quiet, dvfs_bus.safe_active, dvfs_bus.running,
                              dvfs_bus.partial_safe, dvfs_bus.clk_fault != '0);
      if (cfg_bus.fault_clear === 1'b1) seq.on_fault_clear(cycle);
      seq.on_clock_cycle(cycle, freq_req, freq_ack);
      for (int r = 0; r < NUM_RAILS; r++) begin
        seq.on_abandon_check(r, cycle);
        if (reg_ack[r]) seq.on_reg_ack(r, cycle);
        if (reg_cmd_valid[r]) seq.on_reg_cmd(r, int'(reg_vcode[r]), cycle);
      end
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        int expected_fault;
        if (freq_req[c] && freq_ack[c]) seq.on_freq_ack(c, cycle);
        if (freq_req[c] && !req_seen[c]) check_request(c, int'(freq_code[c]));
        expected_fault = seq.fault_expected(c, cycle);
        if (expected_fault >= 0 && dvfs_bus.clk_fault[c] !== expected_fault[0]) begin
          fault_mismatch[c]++;
        end else begin
          fault_mismatch[c] = 0;
        end
        if (fault_mismatch[c] == seq.timing_slack + 1) begin
          error($sformatf(
                "clock fault of cluster %0d is %0b, expected %0b",
                c,
                dvfs_bus.clk_fault[c],
                expected_fault[0]
                ));
        end
      end
      check_latency();
      req_seen <= freq_req;
      while (seq.errors.size() > 0) error(seq.errors.pop_front());
    end
    for (int i = GRANT_HISTORY - 1; i > 0; i--) begin
      grant_seen[i] = grant_seen[i-1];
      cut_seen[i]   = cut_seen[i-1];
    end
    grant_seen[0] = grant_bus.grant;
    cut_seen[0]   = grant_bus.cut;
  end

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  task automatic error(input string msg);
    error_count++;
    $display("ERROR: %0t %s", $time, msg);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic finish_test();
    error_count += u_invariants.error_count;
    for (int c = 0; c < NUM_CLUSTERS; c++) error_count += clock_errors[c];
    $display("%0d cycles, %0d transitions, %0d compute issues, %0d clock requests", cycle,
             seq.history.size(), seq.count(SEQ_REG_ISSUE, RAIL_COMPUTE), seq.count(SEQ_CLK_REQ, 0));
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", error_count);
    $finish;
  endtask

  // A table that rises by 4 codes of voltage and 6 of frequency per entry
  function automatic void default_tables();
    for (int i = 0; i < VF_ENTRIES; i++) begin
      cfg.set_entry(RAIL_COMPUTE, i, 40 + 4 * i, 40 + 6 * i);
      cfg.set_entry(RAIL_UNCORE, i, 30 + 2 * i, 40 + 6 * i);
    end
    cfg.safe_fcode    = 40;
    cfg.safe_vcode[0] = 48;
    cfg.safe_vcode[1] = 40;
    cfg.slew[0]       = 7;
    cfg.slew[1]       = 7;
    cfg.quiet         = 'h100;
    cfg.uncore_sel    = 10;
  endfunction

  function automatic void table_to_invariants();
    logic [15:0] compute[VF_ENTRIES];
    logic [15:0] uncore [VF_ENTRIES];
    for (int i = 0; i < VF_ENTRIES; i++) begin
      compute[i] = {8'(cfg.vf_vcode[0][i]), 8'(cfg.vf_fcode[0][i])};
      uncore[i]  = {8'(cfg.vf_vcode[1][i]), 8'(cfg.vf_fcode[1][i])};
    end
    u_invariants.set_tables(compute, uncore);
  endfunction

  function automatic bit plant_idle();
    bit idle = u_reg_compute.idle() && u_reg_uncore.idle();
    for (int c = 0; c < NUM_CLUSTERS; c++) idle &= clock_idle[c];
    return idle;
  endfunction

  // From a random start state the sequencer can send the plant a regulator
  // command or a clock request in the cycle before the first reset edge.
  // Reset is held until the plant has finished it, and the plant is then put
  // back at its start point, because the start-up takes every rail to be at
  // code 0 and no cluster to be above the table top.
  localparam int PLANT_IDLE_LIMIT = 200_000;

  task automatic reset_dut(input int cycles);
    int waited = 0;
    rst_n <= 1'b0;
    wait_cycles(cycles);

    while (!plant_idle() && waited < PLANT_IDLE_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!plant_idle()) error($sformatf("plant still busy %0d cycles into reset", waited));
    if (waited > 0) begin
      $display("%0t plant busy from before reset for %0d cycles, put back at its start point",
               $time, waited);
      u_reg_compute.set_volts(u_reg_compute.start_volts);
      u_reg_uncore.set_volts(u_reg_uncore.start_volts);
      -> clocks_home;
      wait_cycles(cycles);
    end

    seq.reset();
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic pulse_fault_clear();
    cfg_bus.fault_clear <= 1'b1;
    @(posedge clk);
    cfg_bus.fault_clear <= 1'b0;
  endtask

  task automatic enable_and_wait_running(input int limit_cycles);
    int waited = 0;
    cfg_bus.enable <= 1'b1;
    while (dvfs_bus.running !== 1'b1 && waited < limit_cycles) begin
      @(posedge clk);
      waited++;
    end
    if (dvfs_bus.running !== 1'b1) error("controller never reached its running state");
    u_invariants.arm();
  endtask

  // Wait until the model reaches the expected codes and nothing moves for a while
  task automatic wait_settled(input int limit_cycles);
    logic [NUM_CLUSTERS-1:0] faulted;
    int                      calm = 0;
    int                      waited = 0;
    while (calm < 64 && waited < limit_cycles) begin
      @(posedge clk);
      waited++;
      for (int c = 0; c < NUM_CLUSTERS; c++) faulted[c] = seq.fault[c];
      evaluate_grants();
      if (seq.converged(grant_now, seq.fault) && (freq_req & ~faulted) == '0) calm++;
      else calm = 0;
    end
    if (calm < 64) error($sformatf("no settled state within %0d cycles", limit_cycles));
  endtask

  // Model against the grants, then the status the unit reports against both
  task automatic check_settled(input string where);
    int errors_before = seq.errors.size();
    evaluate_grants();
    seq.check_settled(grant_now, seq.fault);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (dvfs_bus.clk_fault[c] !== seq.fault[c]) begin
        error($sformatf(
              "%s: clock fault of cluster %0d is %0b, expected %0b",
              where,
              c,
              dvfs_bus.clk_fault[c],
              seq.fault[c]
              ));
      end
      if (!seq.fault[c] &&
          int'(dvfs_bus.fcode_ack[c]) != seq.settled_code(c, grant_now.grant[c])) begin
        error($sformatf(
              "%s: FCODE_ACK of cluster %0d is %0d, expected %0d for grant %0d",
              where,
              c,
              dvfs_bus.fcode_ack[c],
              seq.settled_code(
                  c, grant_now.grant[c]
              ),
              grant_now.grant[c]
              ));
      end
    end
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (dvfs_bus.reg_fault[r] !== seq.final_fault[r]) begin
        error($sformatf(
              "%s: final fault of rail %0d is %0b, expected %0b",
              where,
              r,
              dvfs_bus.reg_fault[r],
              seq.final_fault[r]
              ));
      end
      if (!seq.final_fault[r] && int'(dvfs_bus.vcode_ack[r]) != grant_now.target[r]) begin
        error($sformatf(
              "%s: rail %0d acknowledged %0d, target %0d",
              where,
              r,
              dvfs_bus.vcode_ack[r],
              grant_now.target[r]
              ));
      end
    end
    if (seq.errors.size() > errors_before) begin
      $display("%0t settled check at %s: phase %s safe %0b, rails acked %0d %0d target %0d %0d",
               $time, where, seq.phase.name(), seq.safe_now, seq.acked[0], seq.acked[1],
               grant_now.target[0], grant_now.target[1]);
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "tb_dvfs_tests.svh"

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  initial begin
    int max_cycles;
    cycle         = 0;
    error_count   = 0;
    rst_n         = 1'b0;
    oc_ceiling    = 255;
    oc_active     = 1'b0;
    trip          = 1'b0;
    forced_target = -1;
    cfg           = new();
    arb           = new(cfg);
    seq           = new(cfg);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      request[c]      = 255;
      ceiling[c]      = 255;
      clock_lock[c]   = 800;
      clock_hop[c]    = 4;
      clock_late[c]   = 0;
      clock_silent[c] = 1'b0;
    end
    for (int r = 0; r < NUM_RAILS; r++) rail_load[r] = 0.0;
    cfg_bus.enable      = 1'b0;
    cfg_bus.safe_req    = 1'b0;
    cfg_bus.fault_clear = 1'b0;
    cfg_bus.commit      = 1'b0;
    cfg_bus.table_write = 1'b0;
    default_tables();
    push_config();
    droop_bus.droop_active = '0;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "dvfs_basic";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 4_000_000;
    fork
      begin
        run_test(test_name);
        finish_test();
      end
      begin
        wait_cycles(max_cycles);
        $display("TEST FAILED (watchdog)");
        $finish;
      end
    join_any
  end

endmodule
