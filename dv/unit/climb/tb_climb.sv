// ============================================================================
// tb_climb.sv : climber unit testbench on synthetic clusters
// ============================================================================

`timescale 1ns / 1ps

module tb_climb;
  import lyr_pkg::*;
  import lyr_model_pkg::*;

  localparam real HALF_PERIOD_NS = 1.25;
  localparam int CYCLES_PER_US = 100;
  localparam int UNIT_SAFE_FCODE = 16;

  // --------------------------------------------------------------------------
  // Clock, reset and status
  // --------------------------------------------------------------------------
  logic   clk;
  logic   rst_n;
  longint cycle;
  int     error_count;
  string  test_name;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  task automatic error(input string msg);
    error_count++;
    if (error_count <= 60) begin
      $display("ERROR: %0t %s", $time, msg);
    end
  endtask

  function automatic void note(input string msg);
    $display("NOTE: %0t %s", $time, msg);
  endfunction

  task automatic wait_cycles(input longint count);
    repeat (count) @(posedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Links and design under test
  // --------------------------------------------------------------------------
  lyr_cfg_if cfg_bus ();
  lyr_tick_if tick_bus ();
  lyr_limit_if limit_bus ();
  lyr_telem_if telem_bus ();
  lyr_therm_if therm_bus ();
  lyr_grant_if grant_bus ();
  lyr_dvfs_if dvfs_bus ();
  lyr_proxy_if proxy_bus ();
  lyr_climb_if climb_bus ();
  lyr_stat_if stat_bus ();
  lyr_event_if event_bus ();

  logic [NUM_CLUSTERS-1:0][WORK_W-1:0] work_count;

  lyr_climb u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .work_count(work_count),
      .cfg       (cfg_bus.climb),
      .tick      (tick_bus.unit),
      .limit     (limit_bus.climb),
      .telem     (telem_bus.climb),
      .therm     (therm_bus.climb),
      .grant     (grant_bus.climb),
      .dvfs      (dvfs_bus.climb),
      .proxy     (proxy_bus.climb),
      .climb     (climb_bus.climb),
      .stat      (stat_bus.climb),
      .events    (event_bus.climb)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int          opc          [NUM_CLUSTERS];
  int          mem          [NUM_CLUSTERS];
  int          weight       [NUM_CLUSTERS];
  bit          power_linear [NUM_CLUSTERS];
  int          lock_min;
  int          lock_max;
  bit          fault_next   [NUM_CLUSTERS];
  int          ceiling_value;
  int          therm_value  [NUM_CLUSTERS];
  bit          oc_value;
  int          oc_code;
  int          lambda_value;
  int          headroom_value;
  int          voltage_value;
  int          current_value;
  bit          stale_value;
  bit          running_value;
  bit          safe_value;
  cfg_climb_t  staged_climb;
  cfg_arb_t    staged_arb;
  cfg_limit_t  staged_limit;
  bit          commit_request;
  int          epoch_us;
  int          proxy_offset;
  bit          proxy_drops;
  int          power_noise;
  bit          est_silent;
  bit          est_spurious;
  int          est_latency_min;
  int          est_latency_max;
  int          uncore_power;
  int          rail_lag;

  // --------------------------------------------------------------------------
  // Timebase and commit
  // --------------------------------------------------------------------------
  int cycle_in_us;
  int us_in_epoch;

  always @(posedge clk) begin
    int  next_cycle;
    bit  tick_next;
    bit  epoch_next;
    if (!rst_n) begin
      cycle_in_us          <= 0;
      us_in_epoch          <= 0;
      tick_bus.us_tick     <= 1'b0;
      tick_bus.epoch_tick  <= 1'b0;
      tick_bus.pair_phase  <= 1'b0;
      tick_bus.timestamp   <= '0;
      cfg_bus.commit       <= 1'b0;
    end else begin
      next_cycle = (cycle_in_us == CYCLES_PER_US - 1) ? 0 : cycle_in_us + 1;
      tick_next  = (next_cycle == CYCLES_PER_US - 1);
      epoch_next = tick_next && (us_in_epoch + 1 >= epoch_us);
      cycle_in_us         <= next_cycle;
      tick_bus.us_tick    <= tick_next;
      tick_bus.epoch_tick <= epoch_next;
      if (tick_next) begin
        us_in_epoch        <= epoch_next ? 0 : us_in_epoch + 1;
        tick_bus.timestamp <= tick_bus.timestamp + 1;
      end
      if (epoch_next) begin
        tick_bus.pair_phase <= !tick_bus.pair_phase;
      end
      cfg_bus.commit <= epoch_next && commit_request;
      if (cfg_bus.commit) begin
        cfg_bus.climb_cfg <= staged_climb;
        cfg_bus.arb_cfg   <= staged_arb;
        cfg_bus.limit_cfg <= staged_limit;
        commit_request = 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Arbiter, clock channels, work counters and proxy
  // --------------------------------------------------------------------------
  int busy_left [NUM_CLUSTERS];
  int target    [NUM_CLUSTERS];

  function automatic int work_rate(input int c, input int code);
    int rate;
    rate = code * opc[c];
    return (rate > mem[c]) ? mem[c] : rate;
  endfunction

  function automatic int grant_of(input int c);
    int code;
    code = int'(climb_bus.request[c]);
    if (code > ceiling_value) code = ceiling_value;
    if (code > therm_value[c]) code = therm_value[c];
    if (oc_value && code > oc_code) code = oc_code;
    if (code > int'(cfg_bus.arb_cfg.fmax[c])) code = int'(cfg_bus.arb_cfg.fmax[c]);
    if (code < UNIT_SAFE_FCODE) code = UNIT_SAFE_FCODE;
    return code;
  endfunction

  always @(posedge clk) begin
    longint sum;
    longint code;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      grant_bus.grant[c] <= fcode_t'(grant_of(c));
      work_count[c]      <= work_count[c] + WORK_W'(work_rate(c, int'(dvfs_bus.fcode_ack[c])));
      if (dvfs_bus.clk_fault[c]) begin
        // held
      end else if (busy_left[c] > 0) begin
        busy_left[c]--;
        if (busy_left[c] == 0) begin
          dvfs_bus.fcode_ack[c] <= fcode_t'(target[c]);
          dvfs_bus.clk_busy[c]  <= 1'b0;
        end
      end else if (grant_bus.grant[c] != dvfs_bus.fcode_ack[c] && dvfs_bus.running) begin
        target[c]            = int'(grant_bus.grant[c]);
        busy_left[c]         = lock_min + $urandom_range(lock_max - lock_min);
        dvfs_bus.clk_busy[c] <= 1'b1;
        if (fault_next[c]) begin
          dvfs_bus.clk_fault[c] <= 1'b1;
          fault_next[c] = 1'b0;
        end
      end
    end

    proxy_bus.rail_est_valid <= 1'b0;
    proxy_bus.cluster_valid  <= '0;
    if (cycle_in_us == proxy_offset && !(proxy_drops && $urandom_range(15) == 0)) begin
      sum = 500;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        code = longint'(dvfs_bus.fcode_ack[c]);
        code = (power_linear[c] ? code : (code * code * code) >> 12) * weight[c] / 16 +
               $urandom_range(power_noise);
        if (code > PWR_MAX) code = PWR_MAX;
        proxy_bus.cluster_pwr[c] <= pwr_t'(code);
        sum += code;
      end
      proxy_bus.rail_est       <= pwr_t'((sum > PWR_MAX) ? PWR_MAX : sum);
      proxy_bus.rail_est_valid <= 1'b1;
      proxy_bus.cluster_valid  <= '1;
    end

    limit_bus.total_pwr  <= pwr_t'(((int'(proxy_bus.rail_est) + uncore_power) > PWR_MAX) ?
                                   PWR_MAX : int'(proxy_bus.rail_est) + uncore_power);
    limit_bus.ceiling    <= fcode_t'(ceiling_value);
    limit_bus.ceil_active <= (ceiling_value != 255);
    limit_bus.lambda     <= lambda_t'(lambda_value);
    limit_bus.headroom   <= headroom_t'(headroom_value);
    telem_bus.oc_active  <= oc_value;
    telem_bus.oc_ceiling <= fcode_t'(oc_code);
    telem_bus.v_med[RAIL_COMPUTE] <= sample_t'(voltage_value);
    telem_bus.i_med[RAIL_COMPUTE] <= sample_t'(current_value);
    telem_bus.stale[RAIL_COMPUTE] <= stale_value;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      therm_bus.ceiling[c] <= fcode_t'(therm_value[c]);
    end
    dvfs_bus.running     <= running_value;
    dvfs_bus.safe_active <= safe_value;
  end


  // --------------------------------------------------------------------------
  // Held codes, compute rail and rail estimates
  // --------------------------------------------------------------------------
  // A cluster in transition counts at the higher of its two codes.
  int rail_target;
  int rail_wait;
  int est_wait;
  int est_codes [2];

  function automatic int table_entry(input int code);
    int top;
    top = -1;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (int'(cfg_bus.vf[RAIL_COMPUTE][i].vcode) + int'(cfg_bus.arb_cfg.ll_guard[RAIL_COMPUTE]) <= 255)
      begin
        top = i;
        if (int'(cfg_bus.vf[RAIL_COMPUTE][i].fcode) >= code) return i;
      end
    end
    return top;
  endfunction

  // Rail power at a compute voltage code, from the present acknowledged codes
  function automatic int rail_estimate(input int vcode);
    longint sum;
    longint volts;
    volts = longint'(vcode);
    sum   = 500 + (volts * volts) / 64;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      sum += (longint'(dvfs_bus.fcode_ack[c]) * weight[c] * volts * volts) >> 16;
    end
    return (sum > PWR_MAX) ? PWR_MAX : int'(sum);
  endfunction

  // Estimates are skewed on request, the higher code answered low, as a
  // stale proxy may
  bit est_inverted;
  bit est_on_edge;
  int est_stretch;
  int edge_answers [2][2];

  task automatic answer_estimates();
    int     first;
    int     second;
    longint gain;
    longint weight;
    bit     up;
    int     side;
    first  = rail_estimate(est_codes[0]);
    second = rail_estimate(est_codes[1]);
    second = first + (second - first) * est_stretch;
    if (second < 0) second = 0;

    // On the edge the rail weight T_R equals the crossing's gain less or plus
    // the dead band, or misses it by one. This needs λ = 2^L, one sample per
    // window and P_SHIFT 0, so that T_R is the estimates' difference.
    if (est_on_edge && model.crossing_gain(gain, up)) begin
      side   = (edge_answers[up][0] + edge_answers[up][1]) % 2;
      weight = up ? gain - longint'(cfg_bus.climb_cfg.dead_band) - side :
                    gain + longint'(cfg_bus.climb_cfg.dead_band) + side;
      if (weight >= 0 && weight <= 20000) begin
        first  = 30000;
        second = up ? 30000 + int'(weight) : 30000 - int'(weight);
        edge_answers[up][side]++;
      end
    end
    if (est_inverted) begin
      first  = first + (($urandom_range(3) == 0) ? $urandom_range(60000) : $urandom_range(3000));
      second = (second > 2000) ? second - $urandom_range(2000) : second;
    end
    proxy_bus.est_valid   <= 1'b1;
    proxy_bus.est_rail[0] <= pwr_t'(first);
    proxy_bus.est_rail[1] <= pwr_t'(second);
  endtask

  always @(posedge clk) begin
    int high;
    int entry;
    if (!rst_n) begin
      dvfs_bus.vcode_ack      <= '0;
      proxy_bus.est_valid     <= 1'b0;
      proxy_bus.est_rail      <= '0;
      est_wait                = 0;
      rail_wait               = 0;
      rail_target             = 0;
    end else begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        high = int'(dvfs_bus.fcode_ack[c]);
        if (dvfs_bus.clk_busy[c] && target[c] > high) high = target[c];
        dvfs_bus.fcode_held[c] <= fcode_t'(high);
      end

      // The rail follows the highest grant or held code after a lag
      high = 0;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (int'(grant_bus.grant[c]) > high) high = int'(grant_bus.grant[c]);
        if (int'(dvfs_bus.fcode_held[c]) > high) high = int'(dvfs_bus.fcode_held[c]);
      end
      entry = table_entry(high);
      high  = (entry < 0) ? 255 :
              int'(cfg_bus.vf[RAIL_COMPUTE][entry].vcode) + int'(cfg_bus.arb_cfg.ll_guard[RAIL_COMPUTE]);
      if (high != rail_target) begin
        rail_target = high;
        rail_wait   = rail_lag;
      end
      if (rail_wait > 0) begin
        rail_wait--;
      end else begin
        dvfs_bus.vcode_ack[RAIL_COMPUTE] <= vcode_t'(rail_target);
      end

      // Estimates some cycles after the request, none while silent, and
      // stray answers outside any wait while spurious
      proxy_bus.est_valid <= 1'b0;
      if (est_wait > 0) begin
        est_wait--;
        if (est_wait == 0) answer_estimates();
      end
      if (proxy_bus.est_req && !est_silent) begin
        est_codes[0] = int'(proxy_bus.est_vcode[0]);
        est_codes[1] = int'(proxy_bus.est_vcode[1]);
        est_wait     = est_latency_min + $urandom_range(est_latency_max - est_latency_min);
        if (est_wait == 0) answer_estimates();
      end
      if (est_spurious && est_wait == 0 && !proxy_bus.est_req && $urandom_range(300) == 0) begin
        proxy_bus.est_valid   <= 1'b1;
        proxy_bus.est_rail[0] <= pwr_t'($urandom_range(40000));
        proxy_bus.est_rail[1] <= pwr_t'($urandom_range(40000));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model and scoreboard
  // --------------------------------------------------------------------------
  climb_model  model;
  climb_inputs inputs;
  bit          check_on;
  int          mismatches;
  int          kind_count [string];
  int          pairs_seen;
  int          irq_seen;
  event        pair_done;
  bit       entry_due;
  bit       after_pair_tick;
  int       entry_floor;
  bit       entry_armed;
  bit [7:0] entry_fault;
  int       entry_held [NUM_CLUSTERS];
  int       entry_index;
  int       entry_top;
  int       entry_low;
  bit [7:0] entry_inside;
  int       entry_checks;
  int       entry_failures;

  task automatic mismatch(input string what, input longint seen, input longint expected);
    mismatches++;
    if (!kind_count.exists(what)) kind_count[what] = 0;
    kind_count[what]++;
    if (kind_count[what] <= 3) begin
      error($sformatf("%s is %0d, model %0d", what, seen, expected));
    end else begin
      error_count++;
    end
  endtask

  task automatic compare(input string what, input longint seen, input longint expected);
    if (seen != expected) mismatch(what, seen, expected);
  endtask

  function automatic void sample_inputs();
    int vcode [32];
    int fcode [32];
    int limit [3];
    int guard [3];
    inputs.us_tick     = tick_bus.us_tick;
    inputs.epoch_tick  = tick_bus.epoch_tick;
    inputs.pair_phase  = tick_bus.pair_phase;
    inputs.enable      = cfg_bus.enable;
    inputs.running     = dvfs_bus.running;
    inputs.safe_active = dvfs_bus.safe_active;
    inputs.commit      = cfg_bus.commit;
    inputs.cfg.mode         = int'(cfg_bus.arb_cfg.mode);
    inputs.cfg.delta        = int'(cfg_bus.climb_cfg.delta);
    inputs.cfg.step_min     = int'(cfg_bus.climb_cfg.step_min);
    inputs.cfg.step_max     = int'(cfg_bus.climb_cfg.step_max);
    inputs.cfg.filt_k       = int'(cfg_bus.climb_cfg.filt_k);
    inputs.cfg.rail_shift   = int'(cfg_bus.climb_cfg.rail_shift);
    inputs.cfg.kappa        = int'(cfg_bus.climb_cfg.kappa);
    inputs.cfg.seed         = int'(cfg_bus.climb_cfg.seed);
    inputs.cfg.settle_us    = int'(cfg_bus.climb_cfg.settle_us);
    inputs.cfg.t_shift      = int'(cfg_bus.climb_cfg.t_shift);
    inputs.cfg.p_shift      = int'(cfg_bus.climb_cfg.p_shift);
    inputs.cfg.phase_thr    = int'(cfg_bus.climb_cfg.phase_thr);
    inputs.cfg.dead_band    = int'(cfg_bus.climb_cfg.dead_band);
    inputs.cfg.lambda_shift = int'(cfg_bus.climb_cfg.lambda_shift);
    for (int i = 0; i < VF_ENTRIES; i++) begin
      vcode[i] = int'(cfg_bus.vf[RAIL_COMPUTE][i].vcode);
      fcode[i] = int'(cfg_bus.vf[RAIL_COMPUTE][i].fcode);
    end
    inputs.cfg.set_limits(vcode, fcode, int'(cfg_bus.arb_cfg.ll_guard[RAIL_COMPUTE]));
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      limit[w] = int'(cfg_bus.limit_cfg.limit[w]);
      guard[w] = int'(cfg_bus.limit_cfg.guard[w]);
    end
    inputs.cfg.set_window_limits(limit, guard);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      inputs.cfg.fmax[c]      = int'(cfg_bus.arb_cfg.fmax[c]);
      inputs.work[c]          = work_count[c];
      inputs.cluster_pwr[c]   = int'(proxy_bus.cluster_pwr[c]);
      inputs.grant[c]         = int'(grant_bus.grant[c]);
      inputs.fcode_ack[c]     = int'(dvfs_bus.fcode_ack[c]);
      inputs.therm_ceiling[c] = int'(therm_bus.ceiling[c]);
    end
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      inputs.fcode_held[c] = int'(dvfs_bus.fcode_held[c]);
    end
    inputs.vcode_ack     = int'(dvfs_bus.vcode_ack[RAIL_COMPUTE]);
    inputs.total_pwr     = int'(limit_bus.total_pwr);
    inputs.est_valid     = proxy_bus.est_valid;
    inputs.est_rail[0]   = int'(proxy_bus.est_rail[0]);
    inputs.est_rail[1]   = int'(proxy_bus.est_rail[1]);
    inputs.rail_valid    = proxy_bus.rail_est_valid;
    inputs.rail_est      = int'(proxy_bus.rail_est);
    inputs.clk_busy      = dvfs_bus.clk_busy;
    inputs.clk_fault     = dvfs_bus.clk_fault;
    inputs.limit_ceiling = int'(limit_bus.ceiling);
    inputs.ceil_active   = limit_bus.ceil_active;
    inputs.headroom      = int'($signed(limit_bus.headroom));
    inputs.oc_active     = telem_bus.oc_active;
    inputs.oc_ceiling    = int'(telem_bus.oc_ceiling);
    inputs.lambda        = int'(limit_bus.lambda);
    inputs.lambda_min    = int'(cfg_bus.limit_cfg.lambda_min);
    inputs.v_med         = int'(telem_bus.v_med[RAIL_COMPUTE]);
    inputs.i_med         = int'(telem_bus.i_med[RAIL_COMPUTE]);
    inputs.stale         = telem_bus.stale[RAIL_COMPUTE];
    inputs.ilimit        = int'(cfg_bus.limit_cfg.ilimit);
    inputs.iguard        = int'(cfg_bus.limit_cfg.iguard);
    inputs.vmap_slope    = int'(cfg_bus.proxy_cfg.vmap_slope);
    inputs.gain          = int'(cfg_bus.telem_cfg.gain[RAIL_COMPUTE]);
  endfunction

  task automatic check_outputs();
    event_t ev;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      compare($sformatf("cluster %0d request", c), climb_bus.request[c], model.request[c]);
      compare($sformatf("cluster %0d base", c), climb_bus.base[c], model.base[c]);
      compare($sformatf("cluster %0d step", c), climb_bus.step[c], model.step[c]);
      compare($sformatf("cluster %0d G_T", c), $signed(climb_bus.grad_t_filt[c]), model.gt[c]);
      compare($sformatf("cluster %0d G_P", c), $signed(climb_bus.grad_p_filt[c]), model.gp[c]);
    end
    compare("sign pattern", climb_bus.sign_pattern, model.sign);
    compare("discard mask", climb_bus.discard_mask, model.discarded);
    compare("skip mask", climb_bus.skip_mask, model.skipped);
    compare("pair active", climb_bus.pair_active, model.pair_active);
    compare("parked mask", climb_bus.parked, model.parked);
    compare("budget cut", climb_bus.budget_cut, model.budget_cut);
    compare("running", climb_bus.running, model.running);
    compare("price valid", climb_bus.price_valid, model.price_valid);
    if (model.price_formed) begin
      compare("asks", climb_bus.asks, model.asks);
      compare("largest ask", climb_bus.ask_max, model.ask_max);
      compare("headroom to λ", $signed(climb_bus.room), model.room);
    end
    compare("estimate request", proxy_bus.est_req, model.est_req);
    if (model.est_req && proxy_bus.est_req) begin
      compare("estimate code 0", proxy_bus.est_vcode[0], model.est_vcode[0]);
      compare("estimate code 1", proxy_bus.est_vcode[1], model.est_vcode[1]);
    end
    compare("pair count", climb_bus.pair_count, model.pairs);
    compare("half delta", climb_bus.half_delta, model.half_delta);
    compare("pair entry", climb_bus.entry, model.entry);
    compare("discard count", stat_bus.pair_discard_count, model.discard_count);
    ev = event_bus.ev_climb;
    compare("event valid", ev.valid, model.ev_valid);
    if (model.ev_valid) begin
      compare("event code", ev.code, model.ev_code);
      compare("event index", ev.index, model.ev_index);
      compare("event data", ev.data, model.ev_data);
    end
    if (stat_bus.irq_climb[IRQ_PAIR_DISCARD]) irq_seen++;
  endtask


  // While the climber is idle only the requests may be written, so every
  // other group of the checker's enable census must be low. The requests are
  // top-level groups 10 to 17. The check runs in the scoreboard's own block,
  // so that it adds no process to the testbench.
  int idle_cycles;

  task automatic idle_check();
    bit run_now;
    int others;
    run_now = cfg_bus.enable && dvfs_bus.running && !dvfs_bus.safe_active &&
              ((cfg_bus.arb_cfg.mode == MODE_CLIMB) || (cfg_bus.arb_cfg.mode == MODE_EFFIC));
    if (run_now || climb_bus.running) return;
    idle_cycles++;
    others = int'(u_dut.u_sva.GROUP_TOTAL) - int'(u_dut.u_sva.low_now) -
             FCODE_W * $countones(u_dut.u_sva.top_en[17:10]);
    if (others != 0) begin
      mismatch("flops enabled while idle", others, 0);
      if ($test$plusargs("TRACE_IDLE")) begin
        $display("  top %h meas %h seq %h grad %h budget %h pair %h", u_dut.u_sva.top_en,
                 u_dut.u_sva.meas_en, u_dut.u_sva.seq_en, u_dut.u_sva.grad_en,
                 u_dut.u_sva.budget_en, u_dut.u_sva.pair_en);
      end
    end
  endtask

  always @(posedge clk) begin
    int pairs_before;
    int starts_before;
    if (!rst_n) begin
      entry_due   = 1'b0;
      entry_armed = 1'b0;
      model.reset();
      irq_seen  = 0;
    end else begin
      sample_inputs();
      if (check_on) begin
        check_outputs();
        idle_check();
      end
      pairs_before    = model.pairs;
      entry_check();
      starts_before = model.pair_starts;
      model.clock(inputs);
      if (model.pair_starts != starts_before) begin
        entry_due   = 1'b1;
        entry_armed = 1'b0;
      end

      // Faulted held codes as the pair tick's next cycle shows them
      if (after_pair_tick) begin
        entry_floor = entry_low_of(0) + ((cfg_bus.climb_cfg.delta == 0) ? 1 : int'(cfg_bus.climb_cfg.delta));
        if (entry_floor > 255) entry_floor = 255;
        entry_fault = dvfs_bus.clk_fault;
        for (int c = 0; c < NUM_CLUSTERS; c++) entry_held[c] = int'(dvfs_bus.fcode_held[c]);
      end
      after_pair_tick = tick_bus.epoch_tick && !tick_bus.pair_phase;
      if (!model.running) entry_armed = 1'b0;
      if (model.pairs != pairs_before) begin
        pairs_seen++;
        if ($test$plusargs("TRACE_PAIRS")) begin
          climb_pair_record record;
          record = model.records[$];
          $display("PAIR %0d flags %02h/%02h skip %02h commit %0b mode %0d lambda %0d",
                   record.number, record.flagged_halves, record.flagged_pair, record.skipped,
                   record.commit_inside, record.mode, record.lambda);
          $display("  entry %0d>%0d>%0d held %0d est %0b %0d/%0d crossed %0b parked %02h level %0d headroom %0d cost %0d half %0b rail %0b",
                   record.entry, record.target_entry, record.final_entry, record.hi_fault,
                   record.estimates, record.est_rail[0], record.est_rail[1], record.crossed,
                   record.parked, record.level, record.headroom, record.cost, record.half_delta,
                   record.rail_out);
          if (record.fit_tested) begin
            $display("  fit best %0d poorer %02h smallest %0d freed %0d fits %0b room at the target %0d",
                     record.best_member, record.poorer, record.smallest_cost, record.freed,
                     record.fits, record.target_room);
          end
          for (int c = 0; c < NUM_CLUSTERS; c++) begin
            $display("  cluster %0d base %0d>%0d dir %0d/%0d k %0d gt %0d gp %0d t %0d/%0d",
                     c, record.base_before[c], record.base_after[c], record.dir_filt[c],
                     record.dir_raw[c], record.step[c], record.gt[c], record.gp[c],
                     record.t_up[c], record.t_down[c]);
          end
        end
        ->pair_done;
      end
    end
  end


  // --------------------------------------------------------------------------
  // Pair entry check
  // --------------------------------------------------------------------------
  // Every request of a pair's halves must stay inside the entry of the highest
  // base and faulted held code, which the check takes from the design's own
  // base codes at the pair start.

  function automatic int entry_low_of(input int e);
    int low;
    low = int'(cfg_bus.vf[RAIL_COMPUTE][0].fcode);
    if (low == 0) low = 1;
    for (int i = 0; i < e; i++) begin
      if (int'(cfg_bus.vf[RAIL_COMPUTE][i].fcode) + 1 > low) begin
        low = int'(cfg_bus.vf[RAIL_COMPUTE][i].fcode) + 1;
      end
    end
    return low;
  endfunction

  task automatic entry_check();
    int high;
    if (entry_due) begin
      entry_due   = 1'b0;
      entry_armed = 1'b1;
      high = entry_floor;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (int'(climb_bus.base[c]) > high) high = int'(climb_bus.base[c]);
        if (entry_fault[c] && entry_held[c] > high) high = entry_held[c];
      end
      entry_index = table_entry(high);
      entry_top   = (entry_index < 0) ? 255 : int'(cfg_bus.vf[RAIL_COMPUTE][entry_index].fcode);
      entry_low   = entry_low_of(entry_index);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        entry_inside[c] = (table_entry(int'(climb_bus.base[c])) == entry_index);
      end
    end
    if (!entry_armed || !check_on) return;
    entry_checks++;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (int'(climb_bus.request[c]) > entry_top ||
          (entry_inside[c] && int'(climb_bus.request[c]) < entry_low)) begin
        entry_failures++;
        mismatch($sformatf("cluster %0d request outside entry %0d (%0d to %0d)", c, entry_index,
                           entry_low, entry_top), climb_bus.request[c], entry_top);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus helpers
  // --------------------------------------------------------------------------
  function automatic cfg_climb_t default_climb();
    cfg_climb_t value;
    value.delta        = 4'd4;
    value.seed         = 16'hACE1;
    value.settle_us    = 10'd10;
    value.t_shift      = 6'd4;
    value.p_shift      = 6'd0;
    value.rail_shift   = 4'd0;
    value.filt_k       = 3'd2;
    value.dead_band    = 16'd0;
    value.kappa        = 8'h04;
    value.phase_thr    = 8'h10;
    value.step_min     = 4'd1;
    value.step_max     = 4'd8;
    value.lambda_shift = 4'd8;
    return value;
  endfunction

  function automatic cfg_limit_t default_limit();
    cfg_limit_t value;
    value       = '0;
    value.limit = {NUM_WINDOWS{pwr_t'(60000)}};
    value.guard = {NUM_WINDOWS{16'(600)}};
    value.ilimit = '1;
    return value;
  endfunction

  function automatic cfg_arb_t default_arb(input mode_e mode);
    cfg_arb_t value;
    value.mode       = mode;
    value.fmax       = '1;
    value.fixed      = '0;
    value.ll_guard   = '0;
    value.uncore_sel = '0;
    value.ll_guard[RAIL_COMPUTE] = 8'd20;
    return value;
  endfunction

  // Lands at the next epoch tick
  task automatic commit(input cfg_climb_t climb, input cfg_arb_t arb);
    staged_climb   = climb;
    staged_arb     = arb;
    commit_request = 1'b1;
    do @(posedge clk); while (commit_request);
    if ($test$plusargs("TRACE_PAIRS")) begin
      note($sformatf("commit at a %s tick: mode %0d kappa %0d rail_shift %0d phase_thr %0d",
                     tick_bus.pair_phase ? "mid" : "pair", arb.mode, climb.kappa,
                     climb.rail_shift, climb.phase_thr));
    end
  endtask

  task automatic wait_epoch_kind(input bit mid);
    do @(posedge clk); while (!(tick_bus.epoch_tick && tick_bus.pair_phase == mid));
  endtask

  task automatic wait_pairs(input int count);
    repeat (count) @(pair_done);
  endtask

  task automatic set_cluster(input int c, input int ops, input int ceiling, input int power);
    opc[c]    = ops;
    mem[c]    = ceiling;
    weight[c] = power;
  endtask

  task automatic reset_unit();
    rst_n <= 1'b0;
    wait_cycles(4);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // Tables change only while the controller is disabled
  task automatic load_table(input bit wide);
    vf_table_t table_value;
    int        wide_codes [4] = '{64, 120, 180, 250};
    for (int i = 0; i < VF_ENTRIES; i++) begin
      table_value[i].vcode = VCODE_W'(40 + 6 * i);
      table_value[i].fcode = FCODE_W'(wide ? wide_codes[(i < 4) ? i : 3] : 64 + 6 * i);
    end
    cfg_bus.vf[RAIL_COMPUTE] <= table_value;
    cfg_bus.vf[RAIL_UNCORE]  <= table_value;
  endtask

  task automatic start(input mode_e mode);
    load_table(1'b0);
    cfg_bus.enable           <= 1'b1;
    running_value            = 1'b1;
    check_on                 = 1'b1;
    commit(default_climb(), default_arb(mode));
  endtask

  task automatic check_after_reset();
    compare("request after reset", climb_bus.request[0], model.request[0]);
    compare("base after reset", climb_bus.base[0], 0);
    compare("pair count after reset", climb_bus.pair_count, 0);
    compare("pair active after reset", climb_bus.pair_active, 0);
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  task automatic test_cap();
    start(MODE_CLIMB);
    lambda_value = 3000;
    wait_pairs(20);
    ceiling_value = 150;
    wait_pairs(4);
    ceiling_value = 255;
    therm_value[2] = 120;
    oc_value = 1'b1;
    oc_code  = 180;
    wait_pairs(6);
    oc_value = 1'b0;
    therm_value[2] = 255;
    wait_pairs(10);

    // A ceiling below the table's lowest code
    ceiling_value = 40;
    wait_pairs(4);
    ceiling_value = 255;
    wait_pairs(4);
  endtask

  task automatic test_effic();
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1200 + 60 * c, 16 + c);
    start(MODE_EFFIC);
    lambda_value = 0;
    wait_pairs(24);
    lambda_value = 60000;
    wait_pairs(8);

    // Clusters whose power is noise alone and whose throughput is flat are
    // inelastic, yet step up whenever their power term comes out negative.
    // Their crossings must be refused.
    lambda_value = 0;
    power_noise  = 60;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 100, 0);
    wait_pairs(16);

    // Compute-bound clusters of the same noise power are elastic, and the
    // rule itself gives them +1 whenever the power term is negative, which
    // is no forced step up
    for (int c = 4; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 0);
    wait_pairs(12);
    power_noise = 3;
    expect_count("crossings refused for an inelastic cluster", model.inelastic_refusals, 1);
  endtask

  task automatic test_commits();
    cfg_climb_t climb;
    cfg_arb_t   arb;
    start(MODE_CLIMB);
    lambda_value = 2000;
    wait_pairs(4);
    climb = default_climb();
    arb   = default_arb(MODE_CLIMB);
    for (int n = 0; n < 14; n++) begin
      climb.seed      = 16'($urandom);
      climb.dead_band = 16'($urandom_range(40));
      climb.filt_k    = 3'($urandom_range(3));
      climb.delta     = 4'($urandom_range(6));
      climb.step_min  = 4'($urandom_range(2));
      climb.step_max  = 4'($urandom_range(8));
      climb.settle_us = 10'($urandom_range(0, 4));
      arb.mode        = mode_e'($urandom_range(3));
      if (n == 3) climb.seed = 16'h0000;
      arb.fmax[$urandom_range(7)] = fcode_t'(100 + $urandom_range(155));
      if ($urandom_range(1)) wait_epoch_kind($urandom_range(1));
      commit(climb, arb);

      // Fixed and thermal-only modes end no pairs
      if (arb.mode == MODE_CLIMB || arb.mode == MODE_EFFIC) begin
        wait_pairs(1 + $urandom_range(2));
      end else begin
        repeat (2 + $urandom_range(2)) wait_epoch_kind(1'b0);
      end
    end
    arb.mode = MODE_CLIMB;
    commit(climb, arb);
    wait_pairs(4);
  endtask

  task automatic test_left_out();
    start(MODE_CLIMB);
    lambda_value = 2500;
    lock_max = 500;
    wait_pairs(10);
    fault_next[5] = 1'b1;
    wait_pairs(6);
    dvfs_bus.clk_fault[5] <= 1'b0;
    busy_left[5] = 0;
    dvfs_bus.clk_busy[5] <= 1'b0;
    lock_min = 350;
    lock_max = 1200;
    wait_pairs(10);
  endtask

  task automatic test_phase();
    start(MODE_CLIMB);
    lambda_value = 2500;
    wait_pairs(6);
    for (int n = 0; n < 12; n++) begin
      int c;
      wait_epoch_kind(1'b0);
      wait_cycles(($urandom_range(2 * epoch_us - 1)) * CYCLES_PER_US + $urandom_range(99));
      c = $urandom_range(7);
      set_cluster(c, 2 + $urandom_range(8), 300 + $urandom_range(2500), weight[c]);
      wait_pairs(1 + $urandom_range(1));
    end
  endtask

  // Gradients past 16 bits, work counters that wrap within a half
  task automatic test_saturate();
    cfg_climb_t climb;
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      set_cluster(c, 60 + 8 * c, 1_000_000, 400);
      work_count[c] = 32'hFFFF_0000 - 32'(c * 4000);
    end
    start(MODE_CLIMB);
    climb         = default_climb();
    climb.t_shift = 6'd0;
    climb.p_shift = 6'd0;
    commit(climb, default_arb(MODE_CLIMB));
    lambda_value = 65535;
    wait_pairs(12);
    climb.phase_thr = 8'hFF;
    commit(climb, default_arb(MODE_EFFIC));
    wait_pairs(10);
  endtask

  // Flat memory-bound clusters give a throughput term of exactly 0, so with
  // λ and the dead band at 0 the cap rule's value sits on the band edge,
  // where the direction is 0 and no base moves (section 14.5.3). KAPPA 0
  // makes every cluster elastic, so the elasticity verdict does not send the
  // flat clusters down. A ceiling first pulls the bases into the range, so
  // no clamp hides a step.
  task automatic test_dead_band_edge();
    cfg_climb_t climb;
    int         moved;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 100, 16 + c);
    start(MODE_CLIMB);
    climb           = default_climb();
    climb.dead_band = 16'd0;
    climb.kappa     = 8'd0;
    commit(climb, default_arb(MODE_CLIMB));
    lambda_value  = 0;
    ceiling_value = 150;
    wait_pairs(3);
    ceiling_value = 255;
    wait_pairs(8);
    moved = 0;
    foreach (model.records[n]) begin
      if (n < 4) continue;
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (model.records[n].base_after[c] != model.records[n].base_before[c]) moved++;
      end
    end
    if (moved != 0) error($sformatf("%0d base moves on the dead-band edge", moved));
  endtask

  // Commits that land on the pair tick ending a pair, one field at a time
  task automatic test_commit_at_end();
    cfg_climb_t climb;
    cfg_arb_t   arb;
    string      field;
    if (!$value$plusargs("FIELD=%s", field)) field = "all";
    start(MODE_EFFIC);
    lambda_value = 47675;
    climb = default_climb();
    arb   = default_arb(MODE_EFFIC);
    wait_pairs(4);
    for (int n = 0; n < 6; n++) begin
      if (field == "kappa" || field == "all") climb.kappa = 8'(20 + 9 * n);
      if (field == "rail" || field == "all") climb.rail_shift = 4'(n % 4);
      if (field == "phase" || field == "all") climb.phase_thr = 8'(16 + 7 * n);
      if (field == "seed" || field == "all") climb.seed = 16'(16'h1234 + n);
      if (field == "mode") arb.mode = (n % 2) ? MODE_CLIMB : MODE_EFFIC;
      wait_epoch_kind(1'b1);
      commit(climb, arb);
      wait_pairs(2);
    end
  endtask


  // --------------------------------------------------------------------------
  // Meetings of the rail entry, the estimates and the budget
  // --------------------------------------------------------------------------
  task automatic set_limits(input int limit, input int guard);
    cfg_climb_t climb;
    climb = cfg_bus.climb_cfg;
    staged_limit       = default_limit();
    staged_limit.limit = {NUM_WINDOWS{pwr_t'(limit)}};
    staged_limit.guard = {NUM_WINDOWS{16'(guard)}};
    commit(climb, cfg_bus.arb_cfg);
  endtask

  task automatic set_settle(input int epoch, input int settle);
    cfg_climb_t climb;
    epoch_us        = epoch;
    climb           = cfg_bus.climb_cfg;
    climb.settle_us = 10'(settle);
    commit(climb, cfg_bus.arb_cfg);
  endtask

  task automatic expect_count(input string what, input int seen, input int least);
    if (seen < least) begin
      error($sformatf("stimulus missed its case: %0d %s, at least %0d wanted", seen, what, least));
    end
  endtask

  function automatic int most_parked();
    int most;
    most = 0;
    foreach (model.records[n]) begin
      if ($countones(model.records[n].parked) > most) most = $countones(model.records[n].parked);
    end
    return most;
  endfunction

  // The climb starts under a ceiling of 90, which is lifted after the given
  // number of pairs. A nonzero limit is committed before the lift.
  task automatic climb_from_ceiling(input int lambda, input int pairs, input int limit = 0,
                                    input int guard = 0);
    ceiling_value = 90;
    start(MODE_CLIMB);
    lambda_value = lambda;
    if (limit != 0) set_limits(limit, guard);
    wait_pairs(pairs);
    ceiling_value = 255;
  endtask

  // Identical compute clusters climb in step, park together at an entry top
  // when λ refuses the crossing, and move down together on a crossing down
  task automatic test_tied_top();
    cfg_climb_t climb;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 12);
    climb_from_ceiling(20, 1);
    wait_pairs(5);
    climb          = cfg_bus.climb_cfg;
    climb.step_max = 4'd1;
    commit(climb, cfg_bus.arb_cfg);
    lambda_value = 600;
    est_stretch  = 3;
    wait_pairs(10);
    est_stretch  = 1;
    lambda_value = 2500;
    wait_pairs(8);
    lambda_value = 20;
    wait_pairs(6);
    expect_count("crossings up", model.crossings_up, 1);
    expect_count("refused crossings", model.refusals, 1);
    expect_count("clusters parked in one pair", most_parked(), 2);
  endtask

  // Clusters 0 to 3 climb cheaply and clusters 4 to 7 are poorer
  task automatic start_cheap_and_poorer(input int limit = 0, input int guard = 0);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (c < 4) set_cluster(c, 10, 1_000_000, 6 + c);
      else set_cluster(c, 3, 1_000_000, 36 + 4 * c);
    end
    climb_from_ceiling(12, 2, limit, guard);
  endtask

  // Limits close above the present power: step-ups halved by the budget,
  // and crossings that the rule takes but the budget does not. Clusters 0 to
  // 3 climb cheaply and clusters 4 to 7 are poorer, so a crossing fits on the
  // power the poorer clusters could free while the headroom left after each
  // level stays below a stretched rail change.
  task automatic test_budget_refuse();
    cfg_climb_t climb;
    start_cheap_and_poorer(9000, 600);
    wait_pairs(14);
    uncore_power = 1500;
    wait_pairs(6);
    uncore_power = 300;
    set_limits(11000, 300);
    wait_pairs(10);

    // Rail changes stretched past the headroom
    for (int n = 0; n < 16; n++) begin
      est_stretch = $urandom_range(4, 30);
      set_limits(limit_near(int'($urandom_range(900)) - 100), 100);
      wait_pairs(2 + $urandom_range(1));
    end
    est_stretch = 1;

    // Climbs from low codes toward limits at random distances, so that the
    // first cut of each climb falls at different levels. Four wide entries
    // keep the steps inside one entry, so no crossing bounds the level.
    cfg_bus.enable <= 1'b0;
    wait_cycles(20);
    load_table(1'b1);
    cfg_bus.enable <= 1'b1;
    climb          = cfg_bus.climb_cfg;
    climb.delta    = 4'd3;
    commit(climb, cfg_bus.arb_cfg);
    for (int n = 0; n < 8; n++) begin
      ceiling_value = 80;
      wait_pairs(2);
      set_limits(5000 + $urandom_range(9000), 300);
      ceiling_value = 255;
      wait_pairs(7);
    end
    for (int j = 1; j < 8; j++) begin
      if (model.level_hits[j] == 0) note($sformatf("budget level %0d never chosen", j));
    end
    expect_count("budget cuts", model.budget_cuts, 2);
    expect_count("cuts of one level", model.level_hits[1], 1);
    expect_count("crossings refused for the budget", model.budget_refusals, 1);
  endtask

  // A cluster held high by a clock fault sets the pair's entry, so the
  // others climb inside it with no crossing, then it clears
  task automatic test_fault_entry();
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 12);
    start(MODE_CLIMB);
    lambda_value = 20;
    wait_pairs(10);
    fault_next[5] = 1'b1;
    ceiling_value = 110;
    wait_pairs(3);
    ceiling_value = 255;
    lambda_value  = 250;
    wait_pairs(8);
    lambda_value = 1500;
    wait_pairs(4);
    dvfs_bus.clk_fault[5] <= 1'b0;
    dvfs_bus.clk_busy[5]  <= 1'b0;
    busy_left[5] = 0;
    wait_pairs(6);
    expect_count("pairs whose entry a faulted cluster set", model.fault_entries, 1);
  endtask

  // Ceiling changes a few cycles around pair ticks, at and below the entry
  // top, and cuts inside halves that move the rail
  task automatic test_cross_ceiling();
    int top;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    start(MODE_CLIMB);
    lambda_value = 20;
    wait_pairs(6);
    for (int n = 0; n < 16; n++) begin
      wait_epoch_kind(1'b1);
      if (n % 4 == 3) begin
        wait_cycles($urandom_range(epoch_us * CYCLES_PER_US / 2));
        top = 0;
        for (int c = 0; c < NUM_CLUSTERS; c++) begin
          if (int'(grant_bus.grant[c]) > top) top = int'(grant_bus.grant[c]);
        end
        ceiling_value = top - 8;
      end else begin
        wait_cycles(epoch_us * CYCLES_PER_US - 4 + $urandom_range(6));
        top = int'(cfg_bus.vf[RAIL_COMPUTE][int'(climb_bus.entry)].fcode);
        case ($urandom_range(3))
          0: ceiling_value = top;
          1: ceiling_value = top - $urandom_range(1, 5);
          2: ceiling_value = top + $urandom_range(1, 8);
          default: ceiling_value = 255;
        endcase
      end
      wait_pairs(1);
      if ($urandom_range(1)) ceiling_value = 255;
    end
    ceiling_value = 255;
    wait_pairs(4);
    expect_count("crossings up", model.crossings_up, 1);
    expect_count("pairs left out for the rail", model.rail_outs, 1);
  endtask

  // Commits inside pairs and at pair ticks, between the two climbing modes
  task automatic test_mode_in_pair();
    cfg_climb_t climb;
    cfg_arb_t   arb;
    start(MODE_CLIMB);
    lambda_value = 250;
    climb = cfg_bus.climb_cfg;
    arb   = cfg_bus.arb_cfg;
    wait_pairs(3);
    for (int n = 0; n < 10; n++) begin
      arb.mode    = (arb.mode == MODE_CLIMB) ? MODE_EFFIC : MODE_CLIMB;
      climb.kappa = 8'($urandom_range(2, 12));
      if (n % 3 == 2) climb.dead_band = 16'($urandom_range(100));
      wait_epoch_kind(n % 2 == 0);
      commit(climb, arb);
      wait_pairs(1 + $urandom_range(1));
    end
    expect_count("pairs discarded for a commit inside", model.discard_events, 3);
  endtask

  // Estimates as a stale proxy may give them: late, skewed or inverted, and
  // stray answers outside the wait
  task automatic test_stale_estimates();
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    ceiling_value = 90;
    start(MODE_CLIMB);
    set_settle(30, 22);
    est_latency_min = 0;
    est_latency_max = 1500;
    est_inverted    = 1'b1;
    est_spurious    = 1'b1;
    lambda_value    = 20;
    wait_pairs(1);
    ceiling_value = 255;
    wait_pairs(8);
    set_limits(9000, 300);
    lambda_value = 200;
    wait_pairs(6);
    lambda_value = 900;
    wait_pairs(6);
    expect_count("crossings up", model.crossings_up, 1);
    expect_count("rail changes at the 16-bit bound", model.saturated_changes, 1);
  endtask

  // No answer, an answer in the last cycle of the wait and one just after it
  task automatic test_no_estimates();
    int choice;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    start(MODE_CLIMB);
    set_settle(40, 28);
    lambda_value = 20;
    for (int n = 0; n < 16; n++) begin
      choice = $urandom_range(3);
      est_silent      = (choice == 0);
      est_latency_min = (choice == 1) ? 2047 : (choice == 2) ? 2048 : 0;
      est_latency_max = (choice == 1) ? 2047 : (choice == 2) ? 2048 : 300;
      wait_pairs(1);
      if (n == 8) lambda_value = 700;
    end
    est_silent = 1'b0;
    expect_count("pairs without estimates", model.absent_estimates, 2);
  endtask


  // A limit some power units above the present total power
  function automatic int limit_near(input int margin);
    return int'(limit_bus.total_pwr) + margin;
  endfunction

  // Rail weights on the edge of every crossing decision, with the tie
  // refused up and kept down
  task automatic test_cross_edge();
    cfg_climb_t climb;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    ceiling_value = 90;
    start(MODE_CLIMB);
    climb              = cfg_bus.climb_cfg;
    climb.lambda_shift = 4'd8;
    climb.p_shift      = 6'd0;
    climb.dead_band    = 16'd3;
    commit(climb, cfg_bus.arb_cfg);
    set_settle(20, 19);
    lambda_value = 256;
    est_on_edge  = 1'b1;
    wait_pairs(1);
    ceiling_value = 255;
    for (int n = 0; n < 6; n++) begin
      wait_pairs(5);
      ceiling_value = 100 + $urandom_range(60);
      wait_pairs(2);
      ceiling_value = 255;
    end

    // Clusters 0 to 3 held at the top of an entry by FMAX, clusters 4 to 7
    // in the entry below. The top four then turn memory-bound, so each steps
    // down by its own verdict and the crossing down of the top entry is tested.
    for (int n = 0; n < 3; n++) begin
      cfg_arb_t   arb;
      cfg_climb_t climb;
      int         top_entry;
      top_entry = 14 + 4 * n;
      climb     = cfg_bus.climb_cfg;
      arb       = cfg_bus.arb_cfg;
      arb.mode  = MODE_FIXED;
      commit(climb, arb);
      reset_unit();
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        arb.fmax[c] = fcode_t'(64 + 6 * ((c < 4) ? top_entry : top_entry - 2));
        set_cluster(c, 8, 1_000_000, 10 + c);
      end
      staged_limit = default_limit();
      commit(climb, arb);
      wait_cycles(20);
      arb.mode    = MODE_CLIMB;
      est_on_edge = 1'b0;
      commit(climb, arb);
      wait_pairs(8);
      for (int c = 0; c < 4; c++) set_cluster(c, 8, 200, 10 + c);
      est_on_edge = 1'b1;
      wait_pairs(6);
      est_on_edge = 1'b0;
    end
    note($sformatf("edge answers: up %0d tied %0d one short, down %0d tied %0d one past",
                   edge_answers[1][0], edge_answers[1][1], edge_answers[0][0],
                   edge_answers[0][1]));
    expect_count("crossings up on the edge", edge_answers[1][1], 1);
    expect_count("crossings up tied", edge_answers[1][0], 1);
    expect_count("crossings down one past the edge", edge_answers[0][1], 1);
    expect_count("crossings down tied", edge_answers[0][0], 1);
  endtask


  // Proxy samples in the cycle of the µs tick, so in the settle-point and
  // epoch-tick cycles, and in the cycles just before and after them
  task automatic test_sample_edges();
    int offsets [4] = '{98, 97, 99, 0};
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    climb_from_ceiling(300, 1);
    for (int n = 0; n < 8; n++) begin
      proxy_offset = offsets[n % 4];
      proxy_drops  = (n % 2 == 1);
      wait_pairs(3);
      if (n == 4) begin
        cfg_climb_t climb;
        cfg_arb_t   arb;
        climb    = cfg_bus.climb_cfg;
        arb      = cfg_bus.arb_cfg;
        arb.mode = MODE_EFFIC;
        commit(climb, arb);
      end
    end
    proxy_drops = 1'b0;
    expect_count("pairs left out for unequal sample counts", model.sample_outs, 1);
  endtask


  // LL_GUARD_C raised by a commit while the pair runs at an entry that the
  // new guard leaves unusable, and lowered again
  task automatic test_guard_commit();
    cfg_climb_t climb;
    cfg_arb_t   arb;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    start(MODE_CLIMB);
    lambda_value = 20;
    climb = cfg_bus.climb_cfg;
    arb   = cfg_bus.arb_cfg;
    wait_pairs(3);
    for (int n = 0; n < 6; n++) begin
      arb.ll_guard[RAIL_COMPUTE] = 8'((n % 2 == 0) ? 140 : 20);
      wait_epoch_kind(n % 3 == 0);
      commit(climb, arb);
      wait_pairs(3);
    end
  endtask

  task automatic test_random();
    cfg_climb_t climb;
    cfg_arb_t   arb;
    int         steps;
    @(negedge clk);
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      set_cluster(c, 2 + $urandom_range(8), 300 + $urandom_range(2500), 4 + $urandom_range(30));
      work_count[c] = $urandom;
    end
    ceiling_value = 64 + $urandom_range(150);
    start($urandom_range(1) ? MODE_CLIMB : MODE_EFFIC);
    lambda_value = $urandom_range(1500);
    climb = default_climb();
    arb   = default_arb(MODE_CLIMB);
    steps = 16 + $urandom_range(8);
    wait_pairs(1);
    ceiling_value = 255;
    for (int n = 0; n < steps; n++) begin
      int choice;
      choice = $urandom_range(12);
      if ($test$plusargs("TRACE_PAIRS")) note($sformatf("random step %0d: choice %0d", n, choice));
      case (choice)
        0: begin
          case ($urandom_range(2))
            0: lambda_value = $urandom_range(200);
            1: lambda_value = $urandom_range(1500);
            default: lambda_value = $urandom_range(65535);
          endcase
          headroom_value   = int'($urandom_range(4000)) - 1000;
        end
        1: ceiling_value = $urandom_range(3) == 0 ? 255 : 64 + $urandom_range(190);
        2: therm_value[$urandom_range(7)] = $urandom_range(1) ? 255 : 64 + $urandom_range(190);
        3: begin
          oc_value = !oc_value;
          oc_code  = 64 + $urandom_range(190);
        end
        4: fault_next[$urandom_range(7)] = 1'b1;
        5: begin
          climb.seed      = 16'($urandom);
          climb.rail_shift = 4'($urandom_range(4));
          climb.phase_thr = 8'($urandom_range(64));
          climb.kappa     = 8'($urandom_range(80));
          climb.delta     = 4'($urandom_range(1, 8));
          climb.step_max  = 4'($urandom_range(1, 8));
          if ($urandom_range(3) == 0) arb.ll_guard[RAIL_COMPUTE] = 8'(20 + 40 * $urandom_range(3));
          arb.mode        = mode_e'($urandom_range(1, 2));
          if ($urandom_range(1)) wait_epoch_kind($urandom_range(1));
          commit(climb, arb);
        end
        6: begin
          wait_cycles($urandom_range(3000));
          if ($urandom_range(1)) running_value = 1'b0;
          else safe_value = 1'b1;
          wait_cycles($urandom_range(2500));
          running_value = 1'b1;
          safe_value    = 1'b0;
        end
        7: begin
          wait_cycles($urandom_range(3000));
          cfg_bus.enable <= 1'b0;
          wait_cycles($urandom_range(300));
          cfg_bus.enable <= 1'b1;
        end
        8: begin
          wait_epoch_kind(1'b0);
          wait_cycles($urandom_range(400));
          reset_unit();
          check_after_reset();
        end
        9: begin
          int c;
          c = $urandom_range(7);
          set_cluster(c, 2 + $urandom_range(8), 300 + $urandom_range(2500), weight[c]);
        end
        10: begin
          staged_limit       = default_limit();
          staged_limit.limit = {NUM_WINDOWS{pwr_t'(3000 + $urandom_range(30000))}};
          staged_limit.limit[$urandom_range(2)] = pwr_t'(3000 + $urandom_range(30000));
          staged_limit.guard = {NUM_WINDOWS{16'($urandom_range(1200))}};
          commit(climb, arb);
        end
        11: begin
          uncore_power = $urandom_range(4000);
          proxy_offset = $urandom_range(1) ? 98 : $urandom_range(99);
          proxy_drops  = $urandom_range(1);
        end
        default: begin
          est_latency_min = $urandom_range(100);
          est_latency_max = est_latency_min + $urandom_range(300);
          est_inverted    = $urandom_range(1);
          est_spurious    = $urandom_range(1);
        end
      endcase
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (dvfs_bus.clk_fault[c] && $urandom_range(2) == 0) begin
          dvfs_bus.clk_fault[c] <= 1'b0;
          dvfs_bus.clk_busy[c]  <= 1'b0;
          busy_left[c] = 0;
        end
      end
      wait_pairs(1 + $urandom_range(1));
    end
  endtask

  // λ alternates between pairs, so every pass takes a new λ at its first
  // slot and holds it for all eight clusters
  task automatic test_lambda_per_pair();
    start(MODE_CLIMB);
    wait_pairs(4);
    for (int n = 0; n < 16; n++) begin
      lambda_value = (n % 2 == 0) ? 60000 : 0;
      wait_pairs(1);
    end
  endtask

  // The current term of the headroom. Telemetry turns fresh with the present
  // current at random distances below ILIMIT, so that the term binds in some
  // pairs and not in others, turns stale again for a few pairs, and the
  // current then rises past ILIMIT, where the term is 0 and no step goes up.
  task automatic test_current_term();
    cfg_limit_t limit;
    for (int c = 0; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 1_000_000, 10 + c);
    climb_from_ceiling(20, 2);
    stale_value = 1'b0;
    for (int n = 0; n < 24; n++) begin
      current_value = 3000 + $urandom_range(1000);
      voltage_value = 2000 + $urandom_range(1000);
      if (n == 10) stale_value = 1'b1;
      if (n == 13) stale_value = 1'b0;
      wait_pairs(1);
    end
    limit        = cfg_bus.limit_cfg;
    limit.ilimit = sample_t'(2000);
    staged_limit = limit;
    commit(cfg_bus.climb_cfg, cfg_bus.arb_cfg);
    current_value = 2500;
    wait_pairs(4);
    note($sformatf("current term bound in %0d computations", model.current_limited));
    expect_count("computations with the current term binding", model.current_limited, 4);
    if (model.last_record.cost != 0) error("a step went up with the current over ILIMIT");
  endtask

  // The fit of a crossing up. Clusters 0 to 3 climb cheaply and cross, and
  // clusters 4 to 7 are poorer, so the fit turns on the headroom plus what the
  // poorer clusters could free. The limit moves about the present power, and
  // members change between free, priced and losing gains so that the best
  // member is taken from each rank class.
  task automatic test_cross_fit();
    cfg_climb_t climb;
    start_cheap_and_poorer();
    for (int n = 0; n < 40; n++) begin
      case ($urandom_range(5))
        0: set_limits(limit_near(int'($urandom_range(1200)) - 200), 100);
        1: set_limits(limit_near(-int'($urandom_range(600, 3000))), 50);
        2: begin
          int c;
          c = $urandom_range(3);
          set_cluster(c, ($urandom_range(1) == 0) ? 10 : 1, ($urandom_range(1) == 0) ? 1_000_000 : 300,
                      ($urandom_range(2) == 0) ? 0 : 6 + c);
        end
        3: lambda_value = $urandom_range(60);
        4: begin
          climb           = cfg_bus.climb_cfg;
          climb.dead_band = 16'($urandom_range(40));
          commit(climb, cfg_bus.arb_cfg);
        end
        default: ceiling_value = ($urandom_range(2) == 0) ? 64 + $urandom_range(60) : 255;
      endcase
      wait_pairs(2 + $urandom_range(2));
    end
    note($sformatf("fit: %0d refused, %0d fitting only with the freed power, %0d poorer counted, best by class %0d/%0d/%0d",
                   model.fit_refusals, model.fits_by_freed, model.poorer_counted,
                   model.best_class_hits[0], model.best_class_hits[1], model.best_class_hits[2]));
    expect_count("crossings refused for want of a fit", model.fit_refusals, 1);
    expect_count("crossings that fit only with the freed power", model.fits_by_freed, 1);
    expect_count("poorer clusters counted", model.poorer_counted, 1);
    expect_count("best members with a priced gain", model.best_class_hits[1], 1);
  endtask

  // Refused fits, from record first on, in which cluster c was kept with
  // G_P > 0 and the given elasticity, left out of the poorer set, and was or
  // was not the best member
  function automatic int refused_fits_with(input int first, input int c, input bit elastic,
                                           input bit best);
    climb_pair_record record;
    int               count;
    count = 0;
    for (int n = first; n < model.records.size(); n++) begin
      record = model.records[n];
      if (!record.fit_tested || record.fits || record.poorer[c]) continue;
      if (!record.measured[c] || record.flagged_halves[c] || record.flagged_pair[c]) continue;
      if (record.elastic[c] != elastic || record.gp[c] <= 0) continue;
      if ((record.best_member == c) == best) count++;
    end
    return count;
  endfunction

  // Moves the uncore power so that the next headroom comes near the target
  function automatic void hold_room(input int room);
    uncore_power += (int'($signed(climb_bus.room)) - room) / 10;
    if (uncore_power < 0) uncore_power = 0;
  endfunction

  // The poorer set of the fit, one condition at a time. The limit sits just
  // above the present power, so that crossings wait refused at an entry edge
  // and the power that one cluster could free decides each fit.
  task automatic test_cross_fit_elastic();
    cfg_climb_t climb;
    int         knee;
    int         first;
    int         count;

    // Memory-bound cluster above its knee
    start_cheap_and_poorer();
    for (int c = 5; c < NUM_CLUSTERS; c++) set_cluster(c, 1, 40, 10);
    wait_pairs(4);

    // The first limit lands while the last step up still raises the power
    set_limits(limit_near(200), 100);
    wait_pairs(1);
    set_limits(limit_near(200), 100);
    first = model.records.size();

    // Every other pair runs with cluster 4's knee 4 codes below its base, so
    // both halves lie above it and the pair is inelastic. The change lands
    // before the window of the pair in progress opens. Each step down of
    // cluster 4 adds to the headroom, which the uncore power takes back.
    for (int n = 0; n < 10; n++) begin
      wait_cycles(2);
      knee = int'(climb_bus.base[4]) - 4;
      set_cluster(4, 3, 3 * knee, 60);
      wait_pairs(1);
      set_cluster(4, 3, 1_000_000, 60);
      hold_room(1000);
      wait_pairs(1);
      hold_room(1000);
    end
    uncore_power = 300;
    count = refused_fits_with(first, 4, 1'b0, 1'b0);
    note($sformatf("fit: %0d refused with cluster 4 inelastic", count));
    expect_count("refused fits with an inelastic cluster", count, 4);

    // Elastic cluster inside the dead band. Equal estimates leave no rail
    // change and the filter is off, so the crossing is priced by the credited
    // clusters alone and the heavier cluster 4 lies just below it. A δ of one
    // entry makes every full step of the top cluster a crossing.
    climb        = cfg_bus.climb_cfg;
    climb.delta  = 4'd6;
    climb.filt_k = 3'd0;
    est_stretch  = 0;
    for (int c = 0; c < 4; c++) set_cluster(c, 10, 1_000_000, 6);
    set_cluster(4, 10, 1_000_000, 8);
    ceiling_value = 110;
    commit(climb, cfg_bus.arb_cfg);
    wait_pairs(3);
    set_limits(limit_near(200), 100);
    ceiling_value = 255;
    first = model.records.size();
    for (int n = 0; n < 12; n++) begin
      climb.dead_band = 16'($urandom_range(300, 1500));
      commit(climb, cfg_bus.arb_cfg);
      wait_pairs(2);
    end
    commit(default_climb(), cfg_bus.arb_cfg);
    count = refused_fits_with(first, 4, 1'b1, 1'b0);
    note($sformatf("fit: %0d refused with an elastic cluster left out", count));
    expect_count("refused fits with an elastic cluster left out", count, 3);

    // Best member with a lagging throughput gradient. Cluster 1 climbs alone
    // and the estimates stay equal, so the crossing is priced at cluster 1's
    // own raw gradients. Each rise of its throughput leaves the filtered
    // gradient below them for a few pairs.
    for (int c = 0; c < NUM_CLUSTERS; c++) if (c != 1) set_cluster(c, 1, 40, 8);
    set_cluster(1, 6, 1_000_000, 24);
    ceiling_value = 130;
    wait_pairs(3);
    set_limits(limit_near(200), 100);
    ceiling_value = 255;
    first = model.records.size();
    for (int n = 0; n < 6; n++) begin
      set_cluster(1, 12, 1_000_000, 24);
      wait_pairs(4);
      set_cluster(1, 6, 1_000_000, 24);
      wait_pairs(2);
    end
    est_stretch = 1;
    count = refused_fits_with(first, 1, 1'b1, 1'b1);
    note($sformatf("fit: %0d refused with an elastic best member", count));
    expect_count("refused fits with an elastic best member", count, 4);
  endtask

  // Crossings up under the current limit. The current sits near ILIMIT less
  // a random IGUARD, and poorer clusters let the crossings fit, so the room
  // at the target voltage passes some crossings and refuses others. The
  // voltage map's slope, the telemetry's staleness and the size of the
  // predicted rail change vary between pairs.
  task automatic test_cross_current();
    cfg_limit_t limit;
    start_cheap_and_poorer();
    stale_value = 1'b0;
    for (int n = 0; n < 30; n++) begin
      case ($urandom_range(5))
        0: begin
          limit        = cfg_bus.limit_cfg;
          limit.ilimit = sample_t'(2000 + $urandom_range(1500));
          limit.iguard = sample_t'(($urandom_range(3) == 0) ? 0 : $urandom_range(600));
          staged_limit = limit;
          commit(cfg_bus.climb_cfg, cfg_bus.arb_cfg);
        end
        1: cfg_bus.proxy_cfg.vmap_slope <= 16'(($urandom_range(3) == 0) ? 'h100 : $urandom_range(40, 900));
        2: stale_value = ($urandom_range(4) == 0);
        3: voltage_value = 1500 + $urandom_range(1500);
        4: est_stretch = ($urandom_range(3) == 0) ? 1 : $urandom_range(2, 40);
        default: ceiling_value = ($urandom_range(2) == 0) ? 64 + $urandom_range(60) : 255;
      endcase
      current_value = int'(cfg_bus.limit_cfg.ilimit) - int'(cfg_bus.limit_cfg.iguard) -
                      $urandom_range(40) + 10;
      if (current_value < 0) current_value = 0;
      wait_pairs(2 + $urandom_range(1));
    end
    stale_value = 1'b1;
    est_stretch = 1;
    note($sformatf("current check: %0d crossings checked, %0d refused", model.current_checks,
                   model.current_refusals));
    expect_count("crossings checked against the current limit", model.current_checks, 2);
    expect_count("crossings refused by the current limit", model.current_refusals, 1);
  endtask

  // A stop in every cycle of the pair-end computation, and the start after
  // it. The stop comes from CTRL.EN, the safe point or the sequencer in turn,
  // and the climber stays idle for 1 to 40 cycles. The estimates answer at a
  // fixed latency, so that the offsets cover the schedule from the pair tick
  // to its last cycle.
  task automatic test_stop_phases();
    int last_offset;
    int stride;
    int in_computation;
    if (!$value$plusargs("STRIDE=%d", stride)) stride = 1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (c < 4) set_cluster(c, 10, 1_000_000, 6 + c);
      else set_cluster(c, 3, 1_000_000, 36 + 4 * c);
    end
    est_latency_min = 40;
    est_latency_max = 40;
    climb_from_ceiling(12, 2);
    set_settle(10, 4);
    wait_pairs(4);
    set_limits(limit_near(300), 100);
    wait_pairs(2);
    last_offset    = 392 + est_latency_max + 220;
    in_computation = 0;
    for (int offset = 0; offset <= last_offset; offset += stride) begin
      wait_epoch_kind(1'b0);
      wait_epoch_kind(1'b0);
      wait_cycles(offset);
      if (model.computing) in_computation++;
      if ($test$plusargs("TRACE_STOPS")) note($sformatf("stop at offset %0d", offset));
      case (offset % 3)
        0: cfg_bus.enable <= 1'b0;
        1: safe_value = 1'b1;
        default: running_value = 1'b0;
      endcase
      wait_cycles(1 + (offset * 7) % 40);
      cfg_bus.enable <= 1'b1;
      safe_value    = 1'b0;
      running_value = 1'b1;
    end
    wait_pairs(3);
    note($sformatf("%0d stops, %0d inside the computation, %0d idle cycles", last_offset / stride + 1,
                   in_computation, idle_cycles));
    expect_count("stops inside the computation", in_computation, 600 / stride);
  endtask

  // --------------------------------------------------------------------------
  // Limited steps down
  // --------------------------------------------------------------------------
  // Cluster 0 lies below every λ used here. Its power is linear in its code,
  // so that its cost per code is n·WEIGHT/16 at any gap and the room can be
  // placed against one step of it. Cluster 1 is cheaper and asks while λ lies
  // below its ratio. Clusters 2 to 7 are memory-bound below F_LO and sit there.
  localparam int LIM_SUBJECT = 0;
  localparam int LIM_ASKER   = 1;

  int lim_step;
  int lim_dir;
  int lim_cases [string];

  // The room is the current term with ILIMIT 16 and no current, so that
  // H = 16·n·(VOLTS/512)·(GAIN/32768), or the power term while telemetry
  // is stale
  task automatic limited_room(input int volts, input int gain, input bit stale);
    voltage_value = volts;
    stale_value   = stale;
    cfg_bus.telem_cfg.gain[RAIL_COMPUTE] <= 16'(gain);
  endtask

  // Both clusters climb to a ceiling of 160, cluster 1 held at 90 by its
  // thermal ceiling. The ceiling leaves cluster 0 with k_min and no direction.
  task automatic limited_start(input int lambda);
    set_cluster(LIM_SUBJECT, 2, 1_000_000, 64);
    power_linear[LIM_SUBJECT] = 1'b1;
    set_cluster(LIM_ASKER, 10, 1_000_000, 16);
    for (int c = 2; c < NUM_CLUSTERS; c++) set_cluster(c, 8, 300, 10);
    power_noise   = 0;
    current_value = 0;
    staged_limit  = default_limit();
    staged_limit.ilimit = sample_t'(16);
    limited_room(512, 'h8000, 1'b1);
    ceiling_value          = 160;
    therm_value[LIM_ASKER] = 90;
    start(MODE_CLIMB);
    lambda_value = 20;
    wait_pairs(10);
    ceiling_value = 255;
    lambda_value  = lambda;
    lim_step      = model.step[LIM_SUBJECT];
    lim_dir       = model.last_dir[LIM_SUBJECT];
    lim_cases.delete();
  endtask

  task automatic limited_expect(input string what, input longint seen, input longint expected);
    if (seen != expected) error($sformatf("%s is %0d, section 14.7.7 gives %0d", what, seen, expected));
  endtask

  function automatic void limited_count(input string what);
    if (!lim_cases.exists(what)) lim_cases[what] = 0;
    lim_cases[what]++;
  endfunction

  // One pair of cluster 0 against section 14.7.7. The step of a price step
  // down follows section 14.5.4 from the step and direction after the last
  // pair, and the limit halves it again.
  task automatic limited_pair();
    climb_pair_record record;
    int     c;
    int     delta;
    int     k_min;
    int     k_max;
    int     k;
    int     expected_base;
    int     expected_step;
    bit     flip;
    bit     price_down;
    bit     expected_limited;
    longint slack;
    longint one_step;

    wait_pairs(1);
    record   = model.records[$];
    c        = LIM_SUBJECT;
    delta    = (model.job_cfg.delta == 0) ? 1 : model.job_cfg.delta;
    k_min    = (model.job_cfg.step_min < 1) ? 1 : model.job_cfg.step_min;
    k_max    = (model.job_cfg.step_max < k_min) ? k_min : model.job_cfg.step_max;
    slack    = longint'(model.room) - longint'(model.asks);
    one_step = longint'(model.next_cost[c]) * longint'(delta);
    price_down       = model.job_cfg.mode == 1 && record.elastic[c] && model.move[c] < 0;
    expected_limited = price_down && !model.up_priced && slack >= one_step;
    if ($test$plusargs("TRACE_PAIRS")) begin
      note($sformatf("limit: pair %0d base %0d>%0d k %0d>%0d room %0d asks %0d step cost %0d priced up %0b limited %0b",
                     record.number, record.base_before[c], record.base_after[c], lim_step,
                     record.step[c], model.room, model.asks, one_step, model.up_priced,
                     record.limited[c]));
    end
    if (record.limited[c] != expected_limited) begin
      error($sformatf("pair %0d: cluster 0 limited %0b, section 14.7.7 gives %0b", record.number,
                      record.limited[c], expected_limited));
    end

    if (price_down) begin
      flip = lim_dir != -1 && lim_dir != climb_model::DIR_NONE;
      k    = (lim_dir == -1) ? 2 * lim_step : flip ? lim_step >> 1 : lim_step;
      k = (k < k_min) ? k_min : (k > k_max) ? k_max : k;
      if (expected_limited) begin
        expected_base = record.base_before[c];
        expected_step = (k >> 1 < k_min) ? k_min : k >> 1;
      end else begin
        expected_base = record.base_before[c] - k * delta;
        expected_step = k;
      end
      if (expected_base > model.cross_limit[c]) expected_base = model.cross_limit[c];
      if (expected_base < model.job_cfg.f_lo) expected_base = model.job_cfg.f_lo;
      wait_cycles(2);
      limited_expect($sformatf("pair %0d cluster 0 base after a price step down", record.number),
                     climb_bus.base[c], expected_base);
      limited_expect($sformatf("pair %0d cluster 0 CLIMB_STEP after a price step down", record.number),
                     climb_bus.step[c], expected_step);
      limited_expect($sformatf("pair %0d cluster 0 direction after a price step down", record.number),
                     model.last_dir[c], flip ? climb_model::DIR_NONE : -1);

      if (expected_limited && lim_step >= 2) limited_count("limited");
      if (expected_limited && slack == one_step) limited_count("edge");
      if (!model.up_priced && slack == one_step - 1) limited_count("below edge");
      if (!expected_limited && !model.up_priced && lim_dir == -1 && model.room >= one_step &&
          slack < one_step) begin
        limited_count("asks");
      end
      if (!expected_limited && model.up_priced && slack >= one_step && k >= 2) begin
        limited_count("crossing");
      end
    end
    lim_step = model.step[c];
    lim_dir  = model.last_dir[c];
  endtask

  task automatic limited_pairs(input int count);
    repeat (count) limited_pair();
  endtask

  function automatic int limited_seen(input string what);
    return lim_cases.exists(what) ? lim_cases[what] : 0;
  endfunction

  // Grown by full steps with no room, then limited once the power term
  // leaves far more than one step unused and nothing asks
  task automatic test_limited_step();
    limited_start(3000);
    limited_room(0, 'h8000, 1'b0);
    limited_pairs(3);
    limited_room(512, 'h8000, 1'b1);
    limited_pairs(5);
    expect_count("limited steps after a step of 2 or more", limited_seen("limited"), 3);
  endtask

  // Room of 1.5 steps of cluster 0, which cluster 1's asks exceed, so the
  // step doubles in full. Cluster 1 is then held at its base and asks
  // nothing, and the same room limits the step.
  task automatic test_limited_step_asks();
    limited_start(1100);
    therm_value[LIM_ASKER] = 255;
    limited_room(768, 'h8000, 1'b0);
    limited_pairs(3);
    therm_value[LIM_ASKER] = model.base[LIM_ASKER];
    limited_pairs(4);
    expect_count("doubled steps with the asks over the room", limited_seen("asks"), 2);
    expect_count("limited steps after a step of 2 or more", limited_seen("limited"), 1);
  endtask

  // Limited while cluster 1 is held, then cluster 1 climbs past the entry
  // with equal estimates, so its crossing passes the λ test and cluster 0
  // takes its full step
  task automatic test_limited_step_crossing();
    limited_start(1100);
    limited_room(0, 'h8000, 1'b0);
    limited_pairs(2);
    limited_room(512, 'h8000, 1'b1);
    limited_pairs(2);
    therm_value[LIM_ASKER] = 255;
    est_stretch = 0;
    for (int n = 0; n < 8 && limited_seen("crossing") == 0; n++) limited_pair();
    est_stretch = 1;
    expect_count("limited steps after a step of 2 or more", limited_seen("limited"), 1);
    expect_count("full steps beside a crossing up that passed its λ test", limited_seen("crossing"), 1);
  endtask

  // R − A on one step of cluster 0 and one below it. Nothing asks, and a
  // GAIN_C of 0x7FFF takes exactly one unit off the room.
  task automatic test_limited_step_edge();
    limited_start(3000);
    limited_room(0, 'h8000, 1'b0);
    limited_pairs(2);
    for (int n = 0; n < 4; n++) begin
      limited_room(512, (n % 2 == 0) ? 'h7FFF : 'h8000, 1'b0);
      limited_pair();
    end
    expect_count("limited steps with R - A on one step", limited_seen("edge"), 2);
    expect_count("full steps with R - A one below it", limited_seen("below edge"), 2);
  endtask

  task automatic run_test(input string name);
    case (name)
      "climb_unit_cap":      test_cap();
      "climb_unit_effic":    test_effic();
      "climb_unit_commits":  test_commits();
      "climb_unit_left_out": test_left_out();
      "climb_unit_phase":    test_phase();
      "climb_unit_saturate": test_saturate();
      "climb_unit_random":   test_random();
      "climb_unit_commit_at_end": test_commit_at_end();
      "climb_unit_dead_band_edge": test_dead_band_edge();
      "climb_unit_tied_top":       test_tied_top();
      "climb_unit_budget_refuse":  test_budget_refuse();
      "climb_unit_fault_entry":    test_fault_entry();
      "climb_unit_cross_ceiling":  test_cross_ceiling();
      "climb_unit_mode_in_pair":   test_mode_in_pair();
      "climb_unit_stale_estimates": test_stale_estimates();
      "climb_unit_no_estimates":   test_no_estimates();
      "climb_unit_cross_edge":     test_cross_edge();
      "climb_unit_sample_edges":   test_sample_edges();
      "climb_unit_guard_commit":   test_guard_commit();
      "climb_unit_lambda_per_pair": test_lambda_per_pair();
      "climb_unit_current_term":   test_current_term();
      "climb_unit_cross_fit":      test_cross_fit();
      "climb_unit_cross_fit_elastic": test_cross_fit_elastic();
      "climb_unit_cross_current":  test_cross_current();
      "climb_unit_stop_phases":    test_stop_phases();
      "climb_unit_limited_step":   test_limited_step();
      "climb_unit_limited_step_asks": test_limited_step_asks();
      "climb_unit_limited_step_crossing": test_limited_step_crossing();
      "climb_unit_limited_step_edge": test_limited_step_edge();
      default: error($sformatf("unknown test '%s'", name));
    endcase
  endtask

  task automatic finish_test(input int min_pairs);
    if (pairs_seen < min_pairs) begin
      error($sformatf("only %0d pairs ended", pairs_seen));
    end
    if (irq_seen != model.irq_count) begin
      error($sformatf("%0d discard interrupts, model %0d", irq_seen, model.irq_count));
    end
    if (entry_checks == 0) begin
      error("the pair entry check never ran");
    end
    note($sformatf("%0d pairs, %0d discards, %0d settle points, %0d mismatches", pairs_seen,
                   model.discard_count, model.settle_points, mismatches));
    note($sformatf("%0d entry checks, %0d outside the entry", entry_checks, entry_failures));
    note($sformatf("%0d crossings up, %0d down, %0d refused, %0d budget cuts, %0d pairs without estimates",
                   model.crossings_up, model.crossings_down, model.refusals, model.budget_cuts,
                   model.absent_estimates));
    note($sformatf("%0d pairs left out for the rail, %0d for unequal sample counts", model.rail_outs,
                   model.sample_outs));
    note($sformatf("%0d crossings up refused for want of a fit, %0d pairs with no kept cluster",
                   model.fit_refusals, model.silent_pairs));
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", error_count);
    end
    $finish;
  endtask

  // --------------------------------------------------------------------------
  // Start
  // --------------------------------------------------------------------------
  initial begin
    int max_cycles;
    model          = new();
    inputs         = new();
    cycle          = 0;
    error_count    = 0;
    mismatches     = 0;
    pairs_seen     = 0;
    irq_seen       = 0;
    check_on       = 1'b0;
    commit_request = 1'b0;
    rst_n          = 1'b0;
    lock_min       = 20;
    epoch_us       = 20;
    proxy_offset   = 30;
    proxy_drops    = 1'b0;
    power_noise    = 3;
    est_silent     = 1'b0;
    est_spurious   = 1'b0;
    est_inverted   = 1'b0;
    est_on_edge    = 1'b0;
    est_stretch    = 1;
    edge_answers   = '{default: 0};
    est_latency_min = 0;
    est_latency_max = 240;
    uncore_power   = 300;
    rail_lag       = 30;
    lock_max       = 200;
    ceiling_value  = 255;
    oc_value       = 1'b0;
    oc_code        = 255;
    lambda_value   = 0;
    headroom_value = 1000;
    voltage_value  = 2400;
    current_value  = 1500;
    stale_value    = 1'b1;
    running_value  = 1'b0;
    safe_value     = 1'b0;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      set_cluster(c, 4 + c % 4, (c % 3 == 0) ? 700 : 1_000_000, 10 + 2 * c);
      therm_value[c] = 255;
      power_linear[c] = 1'b0;
      fault_next[c]  = 1'b0;
      busy_left[c]   = 0;
      target[c]      = UNIT_SAFE_FCODE;
      work_count[c]  = '0;
    end
    cfg_bus.enable      = 1'b0;
    cfg_bus.safe_req    = 1'b0;
    cfg_bus.fault_clear = 1'b0;
    cfg_bus.climb_cfg   = default_climb();
    cfg_bus.arb_cfg     = default_arb(MODE_FIXED);
    cfg_bus.limit_cfg   = default_limit();
    cfg_bus.telem_cfg   = '0;
    cfg_bus.telem_cfg.gain = {NUM_RAILS{16'h4000}};
    cfg_bus.proxy_cfg   = '0;
    cfg_bus.proxy_cfg.vmap_slope = 16'h0100;
    staged_limit        = default_limit();
    dvfs_bus.fcode_ack  = {NUM_CLUSTERS{fcode_t'(UNIT_SAFE_FCODE)}};
    dvfs_bus.clk_busy   = '0;
    dvfs_bus.clk_fault  = '0;
    grant_bus.grant     = {NUM_CLUSTERS{fcode_t'(UNIT_SAFE_FCODE)}};

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "climb_unit_cap";
    if (!$value$plusargs("MAX_CYCLES=%d", max_cycles)) max_cycles = 3_000_000;
    wait_cycles(5);
    rst_n <= 1'b1;
    @(posedge clk);
    fork
      begin
        run_test(test_name);
        finish_test(8);
      end
      begin
        wait_cycles(max_cycles);
        $display("TEST FAILED (watchdog)");
        $finish;
      end
    join_any
  end

endmodule
