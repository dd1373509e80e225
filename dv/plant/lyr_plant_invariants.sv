// ============================================================================
// lyr_plant_invariants.sv : rail and clock ordering checks on the plant
// ============================================================================

module lyr_plant_invariants
  import lyr_pkg::*;
(
    input     logic                              clk,
    input var real                               cluster_ghz  [NUM_CLUSTERS],
    input var real                               rail_v_out   [   NUM_RAILS],
    input     logic [NUM_RAILS-1:0]              reg_cmd_valid,
    input     logic [NUM_RAILS-1:0][VCODE_W-1:0] reg_vcode,
    input     logic [NUM_RAILS-1:0]              reg_ack
);
  import lyr_plant_pkg::*;

  // Codes are compared with a small margin so that rounding of the setpoint
  // arithmetic never reports a rail that sits exactly on its entry.
  localparam real CODE_EPSILON = 1.0e-6;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  bit            armed = 1'b0;
  bit            check_issue_order = 1'b1;
  bit            check_drain = 1'b1;
  longint        drain_cycles = 16 * 'h1000;

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  // Every store starts from its declaration, with no initial block, so that a
  // set_tables call from another module at time 0 is never overwritten.
  logic   [15:0] table_compute              [  VF_ENTRIES] = '{default: '0};
  bit            tables_set = 1'b0;

  longint        cycle = 0;
  real           last_ghz                   [NUM_CLUSTERS] = '{default: 0.0};
  bit            table_reported             [NUM_CLUSTERS] = '{default: 1'b0};
  bit            rise_reported              [NUM_CLUSTERS] = '{default: 1'b0};
  int            table_violations           [NUM_CLUSTERS] = '{default: 0};
  int            rise_violations            [NUM_CLUSTERS] = '{default: 0};
  int            order_violations = 0;
  int            drain_violations = 0;
  int            error_count = 0;

  int            outstanding                [   NUM_RAILS] = '{default: 0};
  int            last_issue_code            [   NUM_RAILS] = '{default: -1};
  longint        last_issue_cycle           [   NUM_RAILS] = '{default: 0};
  longint        last_ack_cycle             [   NUM_RAILS] = '{default: 0};
  int            issue_count                [   NUM_RAILS] = '{default: 0};
  int            ack_count                  [   NUM_RAILS] = '{default: 0};

  // --------------------------------------------------------------------------
  // Test controls
  // --------------------------------------------------------------------------
  // The uncore clock is outside the block, so its table bounds no frequency
  // here and is taken only to keep one call for both rails.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic void set_tables(input logic [15:0] vf_compute[VF_ENTRIES],
                                     input logic [15:0] vf_uncore[VF_ENTRIES]);
    /* verilator lint_on UNUSEDSIGNAL */
    table_compute = vf_compute;
    tables_set    = 1'b1;
  endfunction

  function automatic void arm();
    if (!tables_set) report("armed before the V/F tables were given");
    armed = 1'b1;
  endfunction

  function automatic void disarm();
    armed = 1'b0;
  endfunction

  // Forget unanswered issues, for a controller reset in mid-command
  function automatic void forget_outstanding();
    for (int r = 0; r < NUM_RAILS; r++) begin
      outstanding[r]     = 0;
      last_issue_code[r] = -1;
    end
  endfunction

  function automatic longint last_activity(input int rail);
    return (last_ack_cycle[rail] > last_issue_cycle[rail]) ? last_ack_cycle[rail]
                                                           : last_issue_cycle[rail];
  endfunction

  function automatic int total_violations();
    int sum = order_violations + drain_violations;
    for (int c = 0; c < NUM_CLUSTERS; c++) sum += table_violations[c] + rise_violations[c];
    return sum;
  endfunction

  function automatic void report(input string msg);
    error_count++;
    $error("invariant: %s", msg);
  endfunction

  // --------------------------------------------------------------------------
  // Table rule
  // --------------------------------------------------------------------------
  // Highest compute fcode allowed with the rail at a (fractional) code
  function automatic int allowed_fcode(input real rail_code);
    int best = 0;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (real'(table_compute[i][15:8]) <= rail_code + CODE_EPSILON) begin
        if (int'(table_compute[i][7:0]) > best) best = int'(table_compute[i][7:0]);
      end
    end
    return best;
  endfunction

  function automatic real ghz_to_code(input real ghz);
    return ghz / FCODE_STEP_GHZ;
  endfunction

  function automatic bit within_table(input real ghz, input real rail_code);
    return ghz_to_code(ghz) <= real'(allowed_fcode(rail_code)) + CODE_EPSILON;
  endfunction

  // --------------------------------------------------------------------------
  // Per-cycle checks
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    real rail_code;
    real now_ghz;

    cycle++;
    rail_code = volts_to_vcode(rail_v_out[RAIL_COMPUTE]);

    // Invariants 1 and 2: frequency within the table on the loaded output,
    // and every rise made while the rail already supports it
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      now_ghz = cluster_ghz[c];
      if (armed && !within_table(now_ghz, rail_code)) begin
        table_violations[c]++;
        if (!table_reported[c]) begin
          table_reported[c] = 1'b1;
          report($sformatf(
                 "cluster %0d at %0.3f GHz (code %0.2f) above table %0d for rail code %0.2f",
                 c,
                 now_ghz,
                 ghz_to_code(
                     now_ghz
                 ),
                 allowed_fcode(
                     rail_code
                 ),
                 rail_code
                 ));
        end
      end
      if (armed && now_ghz > last_ghz[c] + 1.0e-9 && !within_table(now_ghz, rail_code)) begin
        rise_violations[c]++;
        if (!rise_reported[c]) begin
          rise_reported[c] = 1'b1;
          report($sformatf(
                 "cluster %0d rose to %0.3f GHz before the rail (code %0.2f)", c, now_ghz, rail_code
                 ));
        end
      end
      last_ghz[c] = now_ghz;
    end

    // Invariant 2: a compute command never goes below what the clusters run at
    if (check_issue_order && tables_set && reg_cmd_valid[RAIL_COMPUTE] === 1'b1) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (!within_table(cluster_ghz[c], real'(reg_vcode[RAIL_COMPUTE]))) begin
          order_violations++;
          report($sformatf(
                 "compute rail commanded to code %0d with cluster %0d at %0.3f GHz",
                 reg_vcode[RAIL_COMPUTE],
                 c,
                 cluster_ghz[c]
                 ));
        end
      end
    end

    // Invariant 3: one distinct code in flight per rail
    for (int r = 0; r < NUM_RAILS; r++) begin
      if (reg_ack[r] === 1'b1) begin
        ack_count[r]++;
        last_ack_cycle[r] = cycle;
        if (outstanding[r] > 0) outstanding[r]--;
      end
      if (reg_cmd_valid[r] === 1'b1) begin
        // Issues left unanswered past the drain time are taken as lost
        if (outstanding[r] > 0 && cycle - last_activity(r) >= drain_cycles) outstanding[r] = 0;
        if (int'(reg_vcode[r]) != last_issue_code[r] && outstanding[r] > 0) begin
          if (check_drain && cycle - last_activity(r) < drain_cycles) begin
            drain_violations++;
            report($sformatf(
                   "rail %0d code %0d issued with %0d issue(s) of code %0d unanswered, %0d cycles after the last issue or ack",
                   r,
                   reg_vcode[r],
                   outstanding[r],
                   last_issue_code[r],
                   cycle - last_activity(
                       r
                   )
                   ));
          end
          outstanding[r] = 0;
        end
        outstanding[r]++;
        issue_count[r]++;
        last_issue_code[r]  = int'(reg_vcode[r]);
        last_issue_cycle[r] = cycle;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Droop bound
  // --------------------------------------------------------------------------
  // Invariant 4 belongs to the droop response and is added with that unit.

  final begin
    if (total_violations() > 0) begin
      $display("invariant summary: order %0d drain %0d", order_violations, drain_violations);
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        if (table_violations[c] + rise_violations[c] > 0) begin
          $display("invariant summary: cluster %0d table %0d cycles, rise %0d", c,
                   table_violations[c], rise_violations[c]);
        end
      end
    end
  end

endmodule
