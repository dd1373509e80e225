// ============================================================================
// lyr_model_seq.svh : arbiter and sequencer reference model
// ============================================================================

// ----------------------------------------------------------------------------
// Configuration seen by the arbiter and the sequencer
// ----------------------------------------------------------------------------
class seq_config;
  int vf_vcode   [2] [32];
  int vf_fcode   [2] [32];
  int ll_guard   [2];
  int uncore_sel;
  int slew       [2];
  int safe_fcode;
  int safe_vcode [2];
  int mode;
  int fixed      [8];
  int fmax       [8];
  int tmo_base   [2];
  int tmo_code   [2];
  int retries;
  int drain;
  int hop_tmo;
  int relock_tmo;
  int quiet;

  // Register reset values
  function new();
    for (int r = 0; r < 2; r++) begin
      for (int i = 0; i < 32; i++) begin
        vf_vcode[r][i] = 0;
        vf_fcode[r][i] = 0;
      end
      ll_guard[r]   = 0;
      slew[r]       = 0;
      safe_vcode[r] = 'h20;
      tmo_base[r]   = 'h100;
      tmo_code[r]   = 'h10;
    end
    for (int c = 0; c < 8; c++) begin
      fixed[c] = 'h20;
      fmax[c]  = 'hff;
    end
    uncore_sel = 0;
    safe_fcode = 'h10;
    mode       = 0;
    retries    = 2;
    drain      = 'h1000;
    hop_tmo    = 'h40;
    relock_tmo = 'h400;
    quiet      = 'h1100;
  endfunction

  function void set_entry(int rail, int index, int vcode, int fcode);
    vf_vcode[rail][index] = vcode;
    vf_fcode[rail][index] = fcode;
  endfunction

  // Cycles of the regulator timeout for a step of distance codes
  function longint reg_timeout(int rail, int distance);
    return 64'd16 * (tmo_base[rail] + distance * tmo_code[rail]);
  endfunction

  function longint drain_cycles();
    return 64'd16 * drain;
  endfunction

  function longint quiet_cycles();
    return 64'd16 * quiet;
  endfunction

  function longint relock_cycles();
    return 64'd16 * relock_tmo;
  endfunction

  // Clock timeout of a request, hop or relock
  function longint clock_timeout(bit hop);
    return hop ? longint'(hop_tmo) : relock_cycles();
  endfunction

  // --------------------------------------------------------------------------
  // Compute table rules
  // --------------------------------------------------------------------------
  function bit usable(int index);
    return vf_vcode[0][index] + ll_guard[0] <= 255;
  endfunction

  function bit any_usable();
    for (int i = 0; i < 32; i++) if (usable(i)) return 1'b1;
    return 1'b0;
  endfunction

  // Highest usable frequency code, or that of entry 0 with none usable
  function int table_top();
    int top = vf_fcode[0][0];
    for (int i = 0; i < 32; i++) if (usable(i)) top = vf_fcode[0][i];
    return top;
  endfunction

  // Highest fcode whose guarded code is at most the given rail code
  function int allowed_fcode(int rail_code);
    int best = 0;
    for (int i = 0; i < 32; i++) begin
      if (usable(i) && vf_vcode[0][i] + ll_guard[0] <= rail_code) best = vf_fcode[0][i];
    end
    return best;
  endfunction

  // Guarded code of the lowest entry covering a frequency code, 255 with no
  // usable entry at all
  function int compute_code_for(int fcode);
    int last = -1;
    for (int i = 0; i < 32; i++) begin
      if (usable(i)) begin
        if (vf_fcode[0][i] >= fcode) return vf_vcode[0][i] + ll_guard[0];
        last = i;
      end
    end
    return (last >= 0) ? vf_vcode[0][last] + ll_guard[0] : 255;
  endfunction

  function int uncore_target();
    int code = vf_vcode[1][uncore_sel] + ll_guard[1];
    return (code > 255) ? 255 : code;
  endfunction

  function bit tables_legal();
    for (int r = 0; r < 2; r++) begin
      for (int i = 1; i < 32; i++) begin
        if (vf_vcode[r][i] < vf_vcode[r][i-1] || vf_fcode[r][i] < vf_fcode[r][i-1]) return 0;
      end
    end
    return 1;
  endfunction
endclass

// ----------------------------------------------------------------------------
// Arbiter
// ----------------------------------------------------------------------------
typedef struct {
  int grant[8];
  bit urgent[8];
  bit hop_ok[8];
  int grant_max;
  int target[2];
} arb_result_t;

class arb_model;
  seq_config cfg;

  function new(seq_config cfg);
    this.cfg = cfg;
  endfunction

  function int clip(int code, int top);
    int clipped = (code < top) ? code : top;
    return (clipped > cfg.safe_fcode) ? clipped : cfg.safe_fcode;
  endfunction

  // Grants for the present requests and ceilings; held and wanted codes come
  // from the sequencer and only move the compute target
  // Without wanted codes, for the grants alone
  function arb_result_t evaluate(int request[8], int limit_ceiling, int therm_ceiling[8],
                                 int oc_ceiling, bit oc_active, bit trip, bit safe_active,
                                 int held[8]);
    int none[8];
    foreach (none[c]) none[c] = 0;
    return evaluate_wanted(
        request, limit_ceiling, therm_ceiling, oc_ceiling, oc_active, trip, safe_active, held, none
    );
  endfunction

  function arb_result_t evaluate_wanted(int request[8], int limit_ceiling, int therm_ceiling[8],
                                        int oc_ceiling, bit oc_active, bit trip, bit safe_active,
                                        int held[8], int want[8]);
    arb_result_t result;
    int          top;
    int          highest;
    bit          usable;
    top              = cfg.table_top();
    usable           = cfg.any_usable();
    highest          = 0;
    result.grant_max = cfg.safe_fcode;
    for (int c = 0; c < 8; c++) begin
      int mode_request;
      int unprotected;
      int unlimited;
      int protective;
      int grant;
      case (cfg.mode)
        0:       mode_request = cfg.fixed[c];
        3:       mode_request = cfg.fmax[c];
        default: mode_request = request[c];
      endcase
      unprotected = (mode_request < cfg.fmax[c]) ? mode_request : cfg.fmax[c];
      protective  = (therm_ceiling[c] < oc_ceiling) ? therm_ceiling[c] : oc_ceiling;
      unlimited   = (unprotected < protective) ? unprotected : protective;
      if (cfg.mode != 3 && limit_ceiling < protective) protective = limit_ceiling;
      grant = clip((unprotected < protective) ? unprotected : protective, top);
      if (safe_active || !usable) grant = cfg.safe_fcode;
      result.grant[c]  = grant;
      result.urgent[c] = protective < unprotected;
      result.hop_ok[c] = oc_active || trip;
      if (!safe_active && usable && clip(unlimited, top) > result.grant_max) begin
        result.grant_max = clip(unlimited, top);
      end
      if (grant > highest) highest = grant;
      if (held[c] > highest) highest = held[c];
      if (want[c] > highest) highest = want[c];
    end
    result.target[0] = usable ? cfg.compute_code_for(highest) : 255;
    if (safe_active && cfg.safe_vcode[0] > result.target[0]) result.target[0] = cfg.safe_vcode[0];
    result.target[1] = safe_active ? cfg.safe_vcode[1] : cfg.uncore_target();
    return result;
  endfunction

  // Fixed mode with no ceiling active
  function arb_result_t fixed_point(int held[8], int want[8], bit safe_active);
    int none[8];
    int open_ceiling[8];
    for (int c = 0; c < 8; c++) begin
      none[c]         = 255;
      open_ceiling[c] = 255;
    end
    return evaluate_wanted(none, 255, open_ceiling, 255, 1'b0, 1'b0, safe_active, held, want);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Sequencer: follows the pins and checks every transition against the rules
// ----------------------------------------------------------------------------
typedef enum int {
  SEQ_REG_ISSUE,
  SEQ_REG_RETRY,
  SEQ_REG_ACK,
  SEQ_REG_ABANDON,
  SEQ_CLK_REQ,
  SEQ_CLK_ACK,
  SEQ_CLK_FAULT
} seq_kind_e;

typedef struct {
  seq_kind_e kind;
  longint    cycle;
  int        index;
  int        code;
} seq_transition_t;

// Controller phases as the enable sequence defines them
typedef enum int {
  CTRL_OFF,
  CTRL_QUIET,
  CTRL_START,
  CTRL_RUN,
  CTRL_STOP
} ctrl_phase_e;

class seq_model;
  seq_config       cfg;

  // Rails
  int              acked            [2];
  int              outstanding      [2];
  int              in_flight_code   [2];
  bit              in_flight        [2];
  int              retry_count      [2];
  longint          issue_cycle      [2];
  longint          drain_start      [2];
  longint          drain_len        [2];
  longint          timeout_len      [2];
  bit              issued_in_safe   [2];
  bit              final_fault      [2];
  bit              retry_late       [2];

  // Clusters
  int              freq_acked       [8];
  int              effective        [8];
  int              vco              [8];
  bit              vco_known        [8];
  bit              vco_pinned       [8];
  bit              requesting       [8];
  int              request_code     [8];
  int              request_eff      [8];
  bit              hop_request      [8];
  bit              hop_chosen       [8];
  int              hop_grant        [8];
  bit              after_hop        [8];
  bit              after_hop_loose  [8];
  longint          request_cycle    [8];
  bit              ack_open         [8];
  bit              ack_now          [8];
  bit              fault            [8];
  bit              fault_unsure     [8];
  bit              clear_armed      [8];
  longint          fault_settle     [8];

  // Controller, for testbenches that see the sequencer state
  ctrl_phase_e     phase;
  ctrl_phase_e     left_phase;
  longint          phase_cycle;
  bit              start_commanded;
  longint          reached_cycle;
  bit              reached;
  bit              retry_safe;
  longint          last_freq_ack;
  bit              safe_now;
  longint          last_abandon;
  bit              phase_known;
  bit              late_noted;
  int              safe_mismatch;
  int              partial_mismatch;

  seq_transition_t history          [$];
  string           errors           [$];
  int              timing_slack          = 4;

  function new(seq_config cfg);
    this.cfg = cfg;
    reset();
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
  endfunction

  // State after a controller reset
  function void reset();
    for (int r = 0; r < 2; r++) begin
      clear_rail(r);
      acked[r]       = 0;
      final_fault[r] = 0;
    end
    for (int c = 0; c < 8; c++) begin
      freq_acked[c]      = 'h10;
      effective[c]       = 'h10;
      vco[c]             = 0;
      vco_known[c]       = 0;
      vco_pinned[c]      = 0;
      requesting[c]      = 0;
      ack_open[c]        = 0;
      ack_now[c]         = 0;
      hop_request[c]     = 0;
      hop_chosen[c]      = 0;
      after_hop[c]       = 0;
      after_hop_loose[c] = 0;
      hop_grant[c]       = 0;
      fault[c]           = 0;
      fault_unsure[c]    = 0;
      clear_armed[c]     = 0;
      fault_settle[c]    = 0;
    end
    phase            = CTRL_OFF;
    left_phase       = CTRL_OFF;
    phase_cycle      = 0;
    start_commanded  = 0;
    reached          = 0;
    reached_cycle    = 0;
    retry_safe       = 0;
    last_freq_ack    = 0;
    safe_now         = 1;
    late_noted       = 0;
    phase_known      = 0;
    last_abandon     = -100;
    safe_mismatch    = 0;
    partial_mismatch = 0;
  endfunction

  function void clear_rail(int r);
    outstanding[r]    = 0;
    in_flight[r]      = 0;
    in_flight_code[r] = 0;
    retry_count[r]    = 0;
    issue_cycle[r]    = 0;
    drain_start[r]    = 0;
    drain_len[r]      = 0;
    timeout_len[r]    = 0;
    retry_late[r]     = 0;
  endfunction

  // State at the end of the quiet period
  function void start_up();
    int top = cfg.table_top();
    for (int r = 0; r < 2; r++) begin
      clear_rail(r);
      acked[r] = 0;
    end
    for (int c = 0; c < 8; c++) begin
      if (!fault[c]) begin
        freq_acked[c]      = top;
        effective[c]       = top;
        vco[c]             = 0;
        vco_known[c]       = 0;
        vco_pinned[c]      = 0;
        requesting[c]      = 0;
        hop_request[c]     = 0;
        hop_chosen[c]      = 0;
        after_hop[c]       = 0;
        after_hop_loose[c] = 0;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Derived values
  // --------------------------------------------------------------------------
  function int held(int c);
    if (requesting[c] && request_eff[c] > effective[c]) return request_eff[c];
    return effective[c];
  endfunction

  function int rail_floor(int r);
    if (in_flight[r] && in_flight_code[r] < acked[r]) return in_flight_code[r];
    return acked[r];
  endfunction

  // Smallest shift reaching a code from the VCO, or -1
  function int hop_shift(int vco_code, int code);
    for (int k = 0; k <= 3; k++) if ((vco_code >> k) == code) return k;
    return -1;
  endfunction

  function int effective_code(int c, int code);
    int k;
    if (vco_known[c]) begin
      k = hop_shift(vco[c], code);
      if (k >= 0) return (vco[c] + (1 << k) - 1) >> k;
      return code;
    end
    if (code >= 128 || pinned_neighbour(c, code)) return code;
    return code + 1;
  endfunction

  // A code that no divider hop from any VCO code pinned at p can reach: not
  // p itself, and no shift by 1 to 3 links it to p in either direction
  function bit pinned_neighbour(int c, int code);
    int p = vco[c];
    if (vco_known[c] || !vco_pinned[c] || code == p) return 0;
    for (int k = 1; k <= 3; k++) begin
      if (code == (p >> k) || (code >> k) == p) return 0;
    end
    return 1;
  endfunction

  // A channel resting at its goal with the VCO code pinned there dips one
  // code and comes back, so that the code becomes known. The climbing modes
  // never dip, because the dip would move a cluster inside a pair.
  function bit will_dip(int c, int target);
    return !vco_known[c] && vco_pinned[c] && vco[c] == freq_acked[c] && target == freq_acked[c] &&
           target >= 3 && target <= 127 && !safe_now && (cfg.mode == 0 || cfg.mode == 3);
  endfunction

  // Goal of a channel for a grant: one code lower when the grant itself would
  // run above the table top
  function int goal(int c, int grant);
    return (grant != 0 && effective_code(c, grant) > cfg.table_top()) ? grant - 1 : grant;
  endfunction

  // Effective code of a request for the goal, which the compute target covers
  function int wanted(int c, int grant);
    return effective_code(c, goal(c, grant));
  endfunction

  // A decrease to goal hops unless it follows a hop, which must relock
  function bit will_hop(int c, int target, bit urgent, bit hop_ok);
    return vco_known[c] && !after_hop[c] && (hop_ok || (urgent && 2 * target <= vco[c]));
  endfunction

  // Code requested for a grant, or -1 when the grant asks for no request
  function int expected_request(int c, int grant, bit urgent, bit hop_ok);
    int target = goal(c, grant);
    if (will_dip(c, target)) return target - 1;
    if (target == freq_acked[c]) return -1;
    if (target > freq_acked[c] || !will_hop(c, target, urgent, hop_ok)) return target;
    for (int k = 1; k <= 3; k++) begin
      if (((vco[c] + (1 << k) - 1) >> k) <= target) return vco[c] >> k;
    end
    return vco[c] >> 3;
  endfunction

  // Code at which a cluster rests for a grant. It is the goal, except that a
  // cluster below its goal stays there while no compute entry is usable,
  // because no increase can be requested then.
  function int settled_code(int c, int grant);
    int target = goal(c, grant);
    if (!requesting[c] && freq_acked[c] < target && !cfg.any_usable()) return freq_acked[c];
    return target;
  endfunction

  // Every cluster at its goal for the safe code and every rail at its target
  function bit at_safe_point(int target[2]);
    for (int c = 0; c < 8; c++) begin
      if (!fault[c] && (requesting[c] || freq_acked[c] != settled_code(c, cfg.safe_fcode))) begin
        return 0;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (!final_fault[r] && (in_flight[r] || acked[r] != target[r])) return 0;
    end
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Rail events
  // --------------------------------------------------------------------------
  // The drain time is the DRAIN in force at the last issue or acknowledge
  function void drain_tick(int r, longint cycle);
    if (!in_flight[r] && outstanding[r] > 0 && cycle - drain_start[r] >= drain_len[r]) begin
      outstanding[r] = 0;
    end
  endfunction

  // The command is given up after its last retry. The drain time, still the
  // one of the last issue, restarts at the earliest cycle the abandonment can
  // fall in, so that a late one is never reported.
  function void abandon(int r, longint cycle);
    if (in_flight_code[r] < acked[r]) acked[r] = in_flight_code[r];
    in_flight[r]   = 0;
    drain_start[r] = issue_cycle[r] + timeout_len[r] + 2;
    if (issued_in_safe[r]) final_fault[r] = 1;
    else retry_safe = 1;
    last_abandon = cycle;
    history.push_back('{kind: SEQ_REG_ABANDON, cycle: cycle, index: r, code: in_flight_code[r]
                      });
  endfunction

  function void on_reg_cmd(int r, int code, longint cycle);
    drain_tick(r, cycle);
    note_command(cycle);
    if (phase_known && (phase == CTRL_QUIET || phase == CTRL_OFF)) begin
      fail($sformatf("rail %0d issued code %0d while the controller is %s", r, code, phase.name()));
    end
    if (final_fault[r]) fail($sformatf("rail %0d issued code %0d after its final fault", r, code));
    if (in_flight[r] && code == in_flight_code[r]) begin
      longint due = issue_cycle[r] + timeout_len[r] + 2;
      if (cycle + timing_slack < due) begin
        fail($sformatf(
             "rail %0d retried code %0d after %0d cycles, timeout is %0d",
             r,
             code,
             cycle - issue_cycle[r],
             timeout_len[r]
             ));
      end
      retry_count[r]++;
      if (retry_count[r] > cfg.retries) begin
        fail($sformatf(
             "rail %0d issued code %0d %0d times, retries are %0d",
             r,
             code,
             retry_count[r] + 1,
             cfg.retries
             ));
      end
      history.push_back('{kind: SEQ_REG_RETRY, cycle: cycle, index: r, code: code});
    end else begin
      if (in_flight[r]) begin
        longint earliest = issue_cycle[r] + timeout_len[r] + 2;
        if (retry_count[r] < cfg.retries || cycle + timing_slack < earliest) begin
          fail($sformatf(
               "rail %0d code %0d issued while code %0d is in flight", r, code, in_flight_code[r]));
        end
        abandon(r, cycle);
        drain_tick(r, cycle);
      end
      if (outstanding[r] > 0) begin
        fail($sformatf(
             "rail %0d code %0d issued with %0d issue(s) unanswered before the drain time",
             r,
             code,
             outstanding[r]
             ));
        outstanding[r] = 0;
      end
      if (r == 0 && code < acked[r]) begin
        for (int c = 0; c < 8; c++) begin
          if (held(c) > cfg.allowed_fcode(code)) begin
            fail($sformatf("compute lowered to %0d with cluster %0d held at %0d", code, c, held(c)
                 ));
          end
        end
      end
      in_flight[r]      = 1;
      in_flight_code[r] = code;
      retry_count[r]    = 0;
      issued_in_safe[r] = safe_now;
      timeout_len[r]    = cfg.reg_timeout(r, (code > acked[r]) ? code - acked[r] : acked[r] - code);
      history.push_back('{kind: SEQ_REG_ISSUE, cycle: cycle, index: r, code: code});
    end
    retry_late[r] = 0;
    outstanding[r]++;
    issue_cycle[r] = cycle;
    drain_start[r] = cycle;
    drain_len[r]   = cfg.drain_cycles();
  endfunction

  function void on_reg_ack(int r, longint cycle);
    drain_tick(r, cycle);
    if (outstanding[r] == 0) return;
    outstanding[r]--;
    drain_start[r] = cycle;
    drain_len[r]   = cfg.drain_cycles();
    if (in_flight[r]) begin
      acked[r]     = in_flight_code[r];
      in_flight[r] = 0;
      history.push_back('{kind: SEQ_REG_ACK, cycle: cycle, index: r, code: acked[r]});
    end
  endfunction

  // Retry and abandonment deadlines, taken at the latest cycle allowed
  function void on_abandon_check(int r, longint cycle);
    longint latest;
    if (!in_flight[r]) return;
    latest = issue_cycle[r] + timeout_len[r] + 18 + timing_slack;
    if (cycle < latest) return;
    if (retry_count[r] >= cfg.retries) begin
      abandon(r, cycle);
    end else if (!retry_late[r]) begin
      retry_late[r] = 1;
      fail($sformatf(
           "rail %0d code %0d not retried %0d cycles after its issue, timeout is %0d",
           r,
           in_flight_code[r],
           cycle - issue_cycle[r],
           timeout_len[r]
           ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Clock events
  // --------------------------------------------------------------------------
  function void on_freq_req(int c, int code, longint cycle);
    int eff;
    eff = effective_code(c, code);
    note_command(cycle);
    if (code == 0) fail($sformatf("cluster %0d requested code 0", c));
    if (phase_known && (phase == CTRL_QUIET || phase == CTRL_OFF)) begin
      fail($sformatf(
           "cluster %0d requested code %0d while the controller is %s", c, code, phase.name()));
    end
    if (fault[c] && !fault_unsure[c]) begin
      fail($sformatf("cluster %0d requested code %0d while its clock fault is set", c, code));
    end
    if (code > freq_acked[c]) begin
      if (eff > cfg.allowed_fcode(rail_floor(0))) begin
        fail($sformatf(
             "cluster %0d raised to %0d (effective %0d) with compute floor %0d",
             c,
             code,
             eff,
             rail_floor(
                 0
             )
             ));
      end
    end
    requesting[c]    = 1;
    ack_open[c]      = !ack_now[c];
    request_code[c]  = code;
    request_eff[c]   = eff;
    hop_request[c]   = vco_known[c] && hop_shift(vco[c], code) >= 0;
    hop_chosen[c]    = 0;
    request_cycle[c] = cycle;
    history.push_back('{kind: SEQ_CLK_REQ, cycle: cycle, index: c, code: code});
  endfunction

  // An acknowledge counts only after freq_ack was low during the request
  function void on_freq_ack(int c, longint cycle);
    if (!requesting[c] || !ack_open[c]) return;
    freq_acked[c] = request_code[c];
    effective[c]  = request_eff[c];
    if (vco_known[c] ? !hop_request[c] : request_eff[c] == request_code[c]) begin
      vco[c]        = request_code[c];
      vco_known[c]  = 1;
      vco_pinned[c] = 0;
    end else if (!vco_known[c]) begin
      vco[c]        = request_code[c];
      vco_pinned[c] = 1;
    end
    // A hop that lands on its grant needs no relock, and whether a later
    // decrease still counts as following it is left open
    after_hop[c]       = hop_chosen[c] && request_code[c] != hop_grant[c];
    after_hop_loose[c] = hop_chosen[c] && request_code[c] == hop_grant[c];
    requesting[c]      = 0;
    history.push_back('{kind: SEQ_CLK_ACK, cycle: cycle, index: c, code: freq_acked[c]});
  endfunction

  // A FAULT_CLEAR write as the sequencer sees it
  function void on_fault_clear(longint cycle);
    for (int c = 0; c < 8; c++) begin
      if (fault[c]) clear_armed[c] = 1;
      else if (requesting[c] && cycle >= request_cycle[c] + fault_earliest(c)) fault_unsure[c] = 1;
    end
    for (int r = 0; r < 2; r++) final_fault[r] = 0;
    retry_safe = 0;
  endfunction

  function longint fault_earliest(int c);
    return hop_request[c] ? cfg.hop_tmo + 1 - timing_slack : cfg.relock_cycles() + 2 - timing_slack;
  endfunction

  function longint fault_latest(int c);
    return hop_request[c] ? cfg.hop_tmo + 1 + timing_slack : cfg.relock_cycles() + 17 + timing_slack;
  endfunction

  // Clock faults from the request times; an acknowledge inside the timeout
  // window leaves the fault unknown until the next FAULT_CLEAR
  function void on_clock_cycle(longint cycle, logic [7:0] req, logic [7:0] ack);
    for (int c = 0; c < 8; c++) begin
      ack_now[c] = (ack[c] === 1'b1);
      if (requesting[c] && !ack_now[c]) ack_open[c] = 1;
      if (ack[c] === 1'b1) last_freq_ack = cycle;
      if (requesting[c] && !fault[c] && cycle >= request_cycle[c] + fault_latest(c)) begin
        fault[c]        = 1;
        fault_settle[c] = cycle;
        history.push_back('{kind: SEQ_CLK_FAULT, cycle: cycle, index: c, code: request_code[c]
                          });
      end
      if (requesting[c] && !fault[c] && ack[c] === 1'b1 &&
          cycle >= request_cycle[c] + fault_earliest(
              c
          )) begin
        fault[c]        = 1;
        fault_unsure[c] = 1;
      end
      if (fault[c] && clear_armed[c] && req[c] !== 1'b1 && ack[c] !== 1'b1) begin
        fault[c]        = 0;
        fault_unsure[c] = 0;
        clear_armed[c]  = 0;
        fault_settle[c] = cycle + timing_slack;
      end
    end
  endfunction

  // Expected fault flag, or -1 where the specification leaves it open
  function int fault_expected(int c, longint cycle);
    if (fault_unsure[c] || cycle < fault_settle[c]) return -1;
    if (requesting[c] && !fault[c] && cycle >= request_cycle[c] + fault_earliest(c)) return -1;
    return fault[c];
  endfunction

  // --------------------------------------------------------------------------
  // Settled state
  // --------------------------------------------------------------------------
  function void check_settled(arb_result_t expected, bit fault_flags[8]);
    for (int c = 0; c < 8; c++) begin
      if (!fault_flags[c] && (requesting[c] ||
                              freq_acked[c] != settled_code(c, expected.grant[c]))) begin
        fail($sformatf(
             "cluster %0d settled at %0d%s, grant %0d, goal %0d",
             c,
             freq_acked[c],
             requesting[c] ? " with a request open" : "",
             expected.grant[c],
             goal(
                 c, expected.grant[c]
             )
             ));
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (!final_fault[r] && (in_flight[r] || acked[r] != expected.target[r])) begin
        fail($sformatf(
             "rail %0d settled at %0d%s, target %0d",
             r,
             acked[r],
             in_flight[r] ? " with a command in flight" : "",
             expected.target[r]
             ));
      end
    end
  endfunction

  // Every cluster and rail at its expected code with nothing open
  function bit converged(arb_result_t expected, bit fault_flags[8]);
    for (int c = 0; c < 8; c++) begin
      if (!fault_flags[c] && (requesting[c] ||
                              freq_acked[c] != settled_code(c, expected.grant[c]))) begin
        return 0;
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (!final_fault[r] && (in_flight[r] || acked[r] != expected.target[r])) return 0;
    end
    return 1;
  endfunction

  function int count_code(seq_kind_e kind, int index, int code);
    int n = 0;
    foreach (history[i]) begin
      if (history[i].kind == kind && history[i].index == index && history[i].code == code) n++;
    end
    return n;
  endfunction

  function int count(seq_kind_e kind, int index);
    int n = 0;
    foreach (history[i]) if (history[i].kind == kind && history[i].index == index) n++;
    return n;
  endfunction

  // --------------------------------------------------------------------------
  // Controller outputs
  // --------------------------------------------------------------------------
  // An abandonment may fall anywhere in the timeout window of the last retry
  function bit abandon_open(longint cycle);
    for (int r = 0; r < 2; r++) begin
      if (in_flight[r] && retry_count[r] >= cfg.retries &&
          cycle + timing_slack >= issue_cycle[r] + timeout_len[r] + 2) begin
        return 1;
      end
    end
    return 0;
  endfunction

  // A safe point already held when a disable arrives counts from the disable
  function void enter(ctrl_phase_e next, longint cycle);
    left_phase  = phase;
    phase       = next;
    phase_cycle = cycle;
    late_noted  = 0;
    if (next == CTRL_START) start_commanded = 0;
    if (reached && reached_cycle < cycle) reached_cycle = cycle;
  endfunction

  // The sequencer takes a disable one cycle after the link shows it, so a
  // command on the pins up to that cycle was decided before the disable,
  // which then takes the safe-point path instead
  function void note_command(longint cycle);
    if (phase == CTRL_START) begin
      start_commanded = 1;
    end else if (phase == CTRL_OFF && left_phase == CTRL_START && cycle <= phase_cycle + 1) begin
      phase           = CTRL_STOP;
      left_phase      = CTRL_START;
      start_commanded = 1;
    end
  endfunction

  // Called once a cycle with the unit inputs and outputs as sampled at the
  // clock edge. The phase follows the design's own edge where the rules leave
  // a window, after checking that the edge falls inside it. Level outputs are
  // compared through a filter of timing_slack cycles.
  function void on_controller_cycle(longint cycle, bit enable, bit safe_req, int target[2],
                                    bit quiet_out, bit safe_out, bit running_out, bit partial_out,
                                    bit any_fault);
    bit at_point;
    bit abandon_recent;
    int slack = timing_slack;
    int safe_expected;

    phase_known = 1;
    at_point    = at_safe_point(target);
    if (at_point && !reached) reached_cycle = cycle;
    reached = at_point;

    case (phase)
      CTRL_OFF: begin
        if (running_out) fail("RUNNING set while disabled");
        if (quiet_out && !enable && cycle > phase_cycle + slack) fail("QUIET set while disabled");
        if (enable) enter(CTRL_QUIET, cycle);
      end

      // Nothing has been commanded since the enable, so a disable returns
      // to the disabled state at once
      CTRL_QUIET: begin
        if (running_out) fail("RUNNING set during the quiet period");
        if (!enable) begin
          enter(CTRL_OFF, cycle);
        end else if (!quiet_out && cycle > phase_cycle + slack) begin
          if (cycle < phase_cycle + cfg.quiet_cycles() + 1) begin
            fail($sformatf(
                 "quiet period ended after %0d cycles, %0d expected",
                 cycle - phase_cycle,
                 cfg.quiet_cycles()
                 ));
          end
          enter(CTRL_START, cycle);
          start_up();
        end else if (!late_noted && cycle >= phase_cycle + cfg.quiet_cycles() + 16 + slack &&
                     last_freq_ack + slack < cycle) begin
          late_noted = 1;
          fail($sformatf(
               "quiet period still running %0d cycles after the enable", cycle - phase_cycle));
        end
      end

      CTRL_START: begin
        if (quiet_out) fail("QUIET set after the quiet period");
        if (!enable) begin
          enter(start_commanded ? CTRL_STOP : CTRL_OFF, cycle);
        end else if (running_out) begin
          // A final fault is taken by the model at the end of its window, so
          // the design may reach the safe point up to that window earlier
          abandon_recent = abandon_open(cycle) || cycle < last_abandon + 32;
          if (!abandon_recent && !reached) begin
            fail("RUNNING set before the start-up safe point was reached");
          end else if (!abandon_recent && cycle < reached_cycle + 8 - 2) begin
            fail($sformatf(
                 "RUNNING set %0d cycles after the start-up safe point was reached",
                 cycle - reached_cycle
                 ));
          end
          enter(CTRL_RUN, cycle);
        end else if (!late_noted && reached && cycle >= reached_cycle + 8 + 2 * slack) begin
          late_noted = 1;
          fail($sformatf(
               "RUNNING not set %0d cycles after the start-up safe point", cycle - reached_cycle));
        end
      end

      CTRL_RUN: begin
        if (quiet_out) fail("QUIET set while running");
        if (!enable) begin
          enter(CTRL_STOP, cycle);
        end else if (!running_out && !late_noted) begin
          late_noted = 1;
          fail("RUNNING cleared while enabled");
        end
      end

      CTRL_STOP: begin
        if (running_out && cycle > phase_cycle + slack && !late_noted) begin
          late_noted = 1;
          fail("RUNNING still set after the disable");
        end
        if (quiet_out && cycle > phase_cycle + slack) begin
          if (!enable || !reached || cycle < reached_cycle + 8 - 2) begin
            fail("enable taken before the disable reached its safe point");
          end
          enter(CTRL_QUIET, cycle);
        end else if (reached && cycle >= reached_cycle + 8 + 2 * slack) begin
          if (enable && !late_noted) begin
            late_noted = 1;
            fail("enable written during the disable not taken after it");
          end else if (!enable) begin
            enter(CTRL_OFF, cycle);
          end
        end
      end

      default: ;
    endcase

    // The safe point is active in every phase but the running one
    if (phase != CTRL_RUN || safe_req || retry_safe) safe_expected = 1;
    else if (abandon_open(cycle)) safe_expected = -1;
    else safe_expected = 0;
    safe_now = (safe_expected < 0) ? safe_out : safe_expected[0];

    if (safe_expected >= 0 && safe_out != safe_expected[0]) safe_mismatch++;
    else safe_mismatch = 0;
    if (safe_mismatch == slack + 1) begin
      fail($sformatf(
           "safe point %0s in phase %s (safe request %0b, retries exhausted %0b)",
           safe_out ? "active" : "inactive",
           phase.name(),
           safe_req,
           retry_safe
           ));
    end

    if (partial_out != (safe_out && any_fault)) partial_mismatch++;
    else partial_mismatch = 0;
    if (partial_mismatch == slack + 1) begin
      fail($sformatf(
           "PARTIAL_SAFE %0b with safe point %0b and clock faults %0b",
           partial_out,
           safe_out,
           any_fault
           ));
    end
  endfunction
endclass
