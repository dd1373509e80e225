// ============================================================================
// tests_climb_review.svh : climber tests of poorer clusters and λ's settling
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam real         REVIEW_RAISE_RATIO   = 1.2;
localparam int unsigned REVIEW_RAISE_EPOCH   = 80;
localparam int unsigned REVIEW_SETTLED_PAIRS = 15;

// ============================================================================
// Monitor
// ============================================================================
// Limiter ceiling and filtered compute current, per µs, while armed
bit  review_watch_on;
int  review_ceiling_us;
real review_worst_current_pct;

initial begin
  review_watch_on          = 1'b0;
  review_ceiling_us        = 0;
  review_worst_current_pct = -100.0;
end

always @(pwr_us_done) begin
  real pct;
  if (review_watch_on) begin
    if (pwr_model.ceil_active) review_ceiling_us++;
    pct = 100.0 * real'(pwr_model.i_filt - pwr_model.cfg.ilimit) / real'(pwr_model.cfg.ilimit);
    if (pct > review_worst_current_pct) review_worst_current_pct = pct;
  end
end

task automatic review_watch_start();
  review_watch_on          = 1'b1;
  review_ceiling_us        = 0;
  review_worst_current_pct = -100.0;
endtask

// ============================================================================
// Helpers
// ============================================================================
// First pair end from first on at which the climb has met the cap: the budget
// cut a step-up, or the asks lifted λ off its floor
function automatic int review_first_contact(input int first);
  for (int n = first; n < price_log.size(); n++) begin
    if (price_log[n].budget_cut || price_log[n].lambda > int'(CLB_LAMBDA_MIN)) return n;
  end
  return -1;
endfunction

// Pair ends from first on whose entry lies above the given one
function automatic int review_entries_above(input int first, input int entry);
  int above;
  above = 0;
  for (int n = first; n < price_log.size(); n++) begin
    if (price_log[n].entry > entry) begin
      above++;
      if (above <= 4) begin
        $display("ERROR: %0t pair %0d: entry %0d above the optimum's entry %0d", $time,
                 n - first, price_log[n].entry, entry);
      end
    end
  end
  return above;
endfunction

// Pair ends from first on with λ at its floor
function automatic int review_pairs_at_floor(input int first);
  int count;
  count = 0;
  for (int n = first; n < price_log.size(); n++) begin
    if (price_log[n].lambda <= int'(CLB_LAMBDA_MIN)) begin
      count++;
      if (count <= 4) begin
        $display("ERROR: %0t pair %0d: lambda %0d at its floor", $time, n - first,
                 price_log[n].lambda);
      end
    end
  end
  return count;
endfunction

// Pair-clusters from first on with a base more than one step (δ) above the
// optimum
function automatic int review_bases_above(input int first, input clb_optimum_t optimum);
  int count;
  count = 0;
  for (int n = first; n < price_log.size(); n++) begin
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (real'(price_log[n].base[c]) > optimum.fcode[c] + real'(CLB_DELTA)) begin
        count++;
        if (count <= 4) begin
          $display("ERROR: %0t pair %0d: cluster %0d base %0d, optimum %0.1f", $time,
                   n - first, c, price_log[n].base[c], optimum.fcode[c]);
        end
      end
    end
  end
  return count;
endfunction

// Clusters whose base sits at the top of the pair's entry
function automatic bit [7:0] review_at_entry_top(input int pair);
  bit [7:0] top;
  top = '0;
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    top[c] = (price_log[pair].base[c] == clb_entry_top(price_log[pair].entry));
  end
  return top;
endfunction

// λ against its settled value after a cap step: the pairs from the fifth
// after the step that lie outside the band, and a failure when λ had not
// settled for the required pairs before the step
task automatic review_judge_lambda(input string name, input int step_pair, input int settled_late);
  int  late;
  int  settled;
  real band;
  late = price_lambda_late(step_pair + PRICE_LAMBDA_PAIRS, settled, band);
  $display("METRIC %s_lambda_late_pairs %0d pairs target 0", name, late);
  note($sformatf("%s: lambda settles at %0d, band %0.1f", name, settled, band));
  if (settled_late != 0) begin
    error($sformatf("%s: lambda outside its band in %0d of the %0d pairs before the step", name,
                    settled_late, REVIEW_SETTLED_PAIRS));
  end
  if (late != 0) begin
    error($sformatf("%s: lambda outside %0.1f of its settled %0d in %0d pairs from pair %0d",
                    name, band, settled, late, PRICE_LAMBDA_PAIRS));
  end
endtask

// ============================================================================
// R26: grown steps meet the cap
// ============================================================================
// The climb starts at the lowest code with the largest step bound the field
// holds, so the steps have grown when the cap is first met. From then on no
// base may be sent more than one step below its optimum.
task automatic test_climb_r26_grown_steps();
  clb_optimum_t optimum;
  int           contact;
  int           below;

  load_scenario("dv/tests/cases/climb_r26.scn");
  clb_read_optimum(optimum);
  if (!optimum.found) return;
  clb_setup("dv/tests/cases/climb_r26.scn", MODE_CLIMB, PWR_SAFE_FCODE, 1'b1, CLB_STEP_BOUND);
  price_log.delete();
  price_watch_start();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  contact = review_first_contact(0);
  if (contact < 0) begin
    error("the climb never met the cap");
    return;
  end
  // The bases before the contact pair are the reference, because the contact
  // pair's own computation may already run at a raised λ
  below = price_bases_below(contact > 0 ? contact - 1 : 0, optimum, 8'hFF);
  error_count += below;
  $display("METRIC climb_r26_grown_bases_below %0d pair-clusters target 0", below);
  note($sformatf("cap met at pair %0d, lambda %0d, %0.2f%% of the optimum at epoch %0d",
                 contact, price_log[contact].lambda, price_percent(clb_last_pair_tput, optimum),
                 PRICE_TARGET_EPOCHS));
  price_judge_window("climb_r26_grown");
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// R26: cap raised by 20 % at a binding cap
// ============================================================================
// The R19 clusters at three times the capacitance and operations per cycle
// keep their ratios, so λ settles about where it does for R19, while the
// raise frees three times the headroom. The climb meets the lower cap with
// the better clusters waiting at the top of their entry, and the raise then
// lands in one pair. From then on λ must stay off its floor, and no base may
// be sent more than one step above its optimum or into an entry above the
// optimum's.
task automatic test_climb_r26_cap_raise();
  clb_optimum_t optimum;
  real          lambda;
  real          current_a;
  int           entry;
  int           raise_pair;
  bit [7:0]     waiting;
  int           floor_pairs;
  int           above;
  int           high;

  load_scenario("dv/tests/cases/climb_r26_low.scn");
  price_read_row("climb_r26_raise", optimum, lambda, current_a);
  if (!optimum.found) return;
  entry = price_optimum_entry(optimum);
  price_setup("dv/tests/cases/climb_r26_low.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_allow_epochs(REVIEW_RAISE_EPOCH + CLB_OPT_HOLD_EPOCHS);
  price_run_to_epoch(REVIEW_RAISE_EPOCH);

  // Stimulus at the raise
  waiting = review_at_entry_top(price_log.size() - 1);
  if (review_pairs_at_floor(price_log.size() - REVIEW_SETTLED_PAIRS) != 0) begin
    error($sformatf("lambda reached its floor in the last %0d pairs before the raise",
                    REVIEW_SETTLED_PAIRS));
  end
  if (waiting == 0) error("no cluster waits at the top of its entry at the raise");
  note($sformatf("raise at lambda %0d, clusters %02h at the top of entry %0d", price_log[$].lambda,
                 waiting, price_log[$].entry));

  price_step_cap(REVIEW_RAISE_RATIO * u_plant.scenario_real("cap_w", 336.0));
  raise_pair = price_log.size();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);

  // λ and bases after the raise
  floor_pairs = review_pairs_at_floor(raise_pair);
  $display("METRIC climb_r26_raise_floor_pairs %0d pairs target 0", floor_pairs);
  error_count += floor_pairs;
  high = review_bases_above(raise_pair, optimum);
  $display("METRIC climb_r26_raise_bases_above %0d pair-clusters target 0", high);
  error_count += high;
  above = review_entries_above(raise_pair, entry);
  error_count += above;
  $display("METRIC climb_r26_raise_entries_above %0d pairs target 0", above);
  note($sformatf("optimum entry %0d, last pair entry %0d, optimum multiplier %0.2f", entry,
                 price_log[$].entry, lambda));
  price_judge("climb_r26_raise", optimum);
  price_judge_window("climb_r26_raise");
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 + REVIEW_RAISE_EPOCH / 2 - 4);
endtask

// ============================================================================
// R27: cap cut and raise after settled pairs
// ============================================================================
// The climb settles at the R19 cap, the cap is cut by 20 % and later raised
// back. Each step comes after at least 15 settled pairs, and λ must lie
// within its band from the fifth pair after each.
task automatic test_climb_r27_settled_steps();
  clb_optimum_t high_optimum;
  clb_optimum_t low_optimum;
  real          lambda;
  real          current_a;
  real          high_cap;
  int           step_pair;
  int           settled;
  int           settled_late;
  real          band;

  load_scenario("dv/tests/cases/climb_r19.scn");
  price_read_row("climb_r19", high_optimum, lambda, current_a);
  price_read_row("climb_r19_cut", low_optimum, lambda, current_a);
  if (!high_optimum.found || !low_optimum.found) return;
  high_cap = u_plant.scenario_real("cap_w", 140.0);
  price_setup("dv/tests/cases/climb_r19.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_allow_epochs(4 * PRICE_TARGET_EPOCHS);
  price_run_to_epoch(PRICE_TARGET_EPOCHS + 2 * REVIEW_SETTLED_PAIRS);
  settled_late = price_lambda_late(price_log.size() - REVIEW_SETTLED_PAIRS, settled, band);
  note($sformatf("%0.2f%% of the optimum before the cut",
                 price_percent(clb_last_pair_tput, high_optimum)));

  // Cut
  price_step_cap(PRICE_CUT_RATIO * high_cap);
  step_pair = price_log.size();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  review_judge_lambda("climb_r27_cut", step_pair, settled_late);
  note($sformatf("%0.2f%% of the optimum after the cut",
                 price_percent(clb_last_pair_tput, low_optimum)));
  settled_late = price_lambda_late(price_log.size() - REVIEW_SETTLED_PAIRS, settled, band);

  // Raise
  price_step_cap(high_cap);
  step_pair = price_log.size();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  review_judge_lambda("climb_r27_raise", step_pair, settled_late);
  note($sformatf("%0.2f%% of the optimum after the raise",
                 price_percent(clb_last_pair_tput, high_optimum)));

  price_judge_window("climb_r27");
  clb_finish_checks(3 * (PRICE_TARGET_EPOCHS / 2) + REVIEW_SETTLED_PAIRS - 6);
endtask

// ============================================================================
// R28: crossing under the current limit
// ============================================================================
// The R18 clusters with the optimum one entry above R18's. Over the last 15
// pairs the filtered compute current must stay at or under its limit and the
// limiter ceiling must never be active.
task automatic test_climb_r28_current_entry();
  clb_optimum_t optimum;
  real          lambda;
  real          current_a;
  int           entry;

  load_scenario("dv/tests/cases/climb_r28.scn");
  price_read_row("climb_r28", optimum, lambda, current_a);
  if (!optimum.found) return;
  entry = price_optimum_entry(optimum);
  price_setup("dv/tests/cases/climb_r28.scn", MODE_CLIMB, PWR_SAFE_FCODE + 16);
  price_run_to_epoch(PRICE_TARGET_EPOCHS - 2 * PRICE_STEADY_PAIRS);
  review_watch_start();
  price_run_to_epoch(PRICE_TARGET_EPOCHS);
  review_watch_on = 1'b0;

  $display("METRIC climb_r28_current_excess_pct %0.2f %% target 0", review_worst_current_pct);
  $display("METRIC climb_r28_ceiling_us %0d us target 0", review_ceiling_us);
  note($sformatf("optimum entry %0d at %0.1f A, last pair entry %0d, current limit code %0d",
                 entry, current_a, price_log[$].entry, pwr_cfg.ilimit));
  if (review_worst_current_pct > 0.0) begin
    error($sformatf("filtered compute current %0.2f%% over its limit in the last %0d pairs",
                    review_worst_current_pct, PRICE_STEADY_PAIRS));
  end
  if (review_ceiling_us != 0) begin
    error($sformatf("limiter ceiling active for %0d us in the last %0d pairs", review_ceiling_us,
                    PRICE_STEADY_PAIRS));
  end
  price_judge("climb_r28", optimum);
  clb_finish_checks(PRICE_TARGET_EPOCHS / 2 - 2);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_review_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "climb_r25_knee_member":    test_climb_poorer("r25");
    "climb_r26_grown_steps":    test_climb_r26_grown_steps();
    "climb_r26_cap_raise":      test_climb_r26_cap_raise();
    "climb_r27_settled_steps":  test_climb_r27_settled_steps();
    "climb_r28_current_entry":  test_climb_r28_current_entry();
    default:                    found = 1'b0;
  endcase
endtask
