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
    quiet      = 'h1200;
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

  // --------------------------------------------------------------------------
  // Compute table rules
  // --------------------------------------------------------------------------
  function bit usable(int index);
    return vf_vcode[0][index] + ll_guard[0] <= 255;
  endfunction

  // Highest usable frequency code
  function int table_top();
    int top = 0;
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

  // Guarded code of the lowest entry covering a frequency code
  function int compute_code_for(int fcode);
    int last = -1;
    for (int i = 0; i < 32; i++) begin
      if (usable(i)) begin
        if (vf_fcode[0][i] >= fcode) return vf_vcode[0][i] + ll_guard[0];
        last = i;
      end
    end
    return (last >= 0) ? vf_vcode[0][last] + ll_guard[0] : 0;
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
  int target[2];
} arb_result_t;

class arb_model;
  seq_config cfg;

  function new(seq_config cfg);
    this.cfg = cfg;
  endfunction

  // Grants for the present requests and ceilings; held codes come from the
  // sequencer and only move the compute target
  function arb_result_t evaluate(int request[8], int limit_ceiling, int therm_ceiling[8],
                                 int oc_ceiling, bit oc_active, bit trip, bit safe_active,
                                 int held[8]);
    arb_result_t result;
    int top;
    int highest;
    top     = cfg.table_top();
    highest = 0;
    for (int c = 0; c < 8; c++) begin
      int mode_request;
      int unprotected;
      int protective;
      int grant;
      case (cfg.mode)
        0:       mode_request = cfg.fixed[c];
        3:       mode_request = cfg.fmax[c];
        default: mode_request = request[c];
      endcase
      unprotected = (mode_request < cfg.fmax[c]) ? mode_request : cfg.fmax[c];
      protective  = (therm_ceiling[c] < oc_ceiling) ? therm_ceiling[c] : oc_ceiling;
      if (cfg.mode != 3 && limit_ceiling < protective) protective = limit_ceiling;
      grant = (unprotected < protective) ? unprotected : protective;
      if (grant > top) grant = top;
      if (grant < cfg.safe_fcode) grant = cfg.safe_fcode;
      if (safe_active) grant = cfg.safe_fcode;
      result.grant[c]  = grant;
      result.urgent[c] = protective < unprotected;
      result.hop_ok[c] = oc_active || trip;
      if (grant > highest) highest = grant;
      if (held[c] > highest) highest = held[c];
    end
    result.target[0] = cfg.compute_code_for(highest);
    if (safe_active && cfg.safe_vcode[0] > result.target[0]) result.target[0] = cfg.safe_vcode[0];
    result.target[1] = safe_active ? cfg.safe_vcode[1] : cfg.uncore_target();
    return result;
  endfunction

  // Fixed mode with no ceiling active
  function arb_result_t fixed_point(int held[8], bit safe_active);
    int none[8];
    int open_ceiling[8];
    for (int c = 0; c < 8; c++) begin
      none[c]         = 255;
      open_ceiling[c] = 255;
    end
    return evaluate(none, 255, open_ceiling, 255, 1'b0, 1'b0, safe_active, held);
  endfunction
endclass

// ----------------------------------------------------------------------------
// Sequencer: follows the pins and checks every transition against the rules
// ----------------------------------------------------------------------------
typedef enum int {
  SEQ_REG_ISSUE,
  SEQ_REG_RETRY,
  SEQ_REG_ACK,
  SEQ_CLK_REQ,
  SEQ_CLK_ACK
} seq_kind_e;

typedef struct {
  seq_kind_e kind;
  longint    cycle;
  int        index;
  int        code;
} seq_transition_t;

class seq_model;
  seq_config       cfg;

  // Rails
  int              acked         [2];
  int              outstanding   [2];
  int              in_flight_code[2];
  bit              in_flight     [2];
  int              retry_count   [2];
  longint          issue_cycle   [2];
  longint          drain_start   [2];
  longint          timeout_len   [2];

  // Clusters
  int              freq_acked    [8];
  int              effective     [8];
  int              vco           [8];
  bit              vco_known     [8];
  bit              requesting    [8];
  int              request_code  [8];
  int              request_eff   [8];
  bit              hop_request   [8];
  longint          request_cycle [8];

  seq_transition_t history       [$];
  string           errors        [$];
  int              timing_slack       = 4;

  function new(seq_config cfg);
    this.cfg = cfg;
    start_up();
  endfunction

  function void fail(string msg);
    errors.push_back(msg);
  endfunction

  // State at the end of the quiet period
  function void start_up();
    int top = cfg.table_top();
    for (int r = 0; r < 2; r++) begin
      acked[r]          = 0;
      outstanding[r]    = 0;
      in_flight[r]      = 0;
      in_flight_code[r] = 0;
      retry_count[r]    = 0;
      issue_cycle[r]    = 0;
      drain_start[r]    = 0;
      timeout_len[r]    = 0;
    end
    for (int c = 0; c < 8; c++) begin
      freq_acked[c]  = top;
      effective[c]   = top;
      vco[c]         = 0;
      vco_known[c]   = 0;
      requesting[c]  = 0;
      hop_request[c] = 0;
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
    return (code >= 128) ? code : code + 1;
  endfunction

  // First request of a decrease to grant, per the hop rule
  function int decrease_request(int c, int grant, bit urgent, bit hop_ok);
    if (vco_known[c] && (hop_ok || (urgent && 2 * grant <= vco[c]))) begin
      for (int k = 1; k <= 3; k++) begin
        if (((vco[c] + (1 << k) - 1) >> k) <= grant) return vco[c] >> k;
      end
      return vco[c] >> 3;
    end
    return grant;
  endfunction

  function bit will_hop(int c, int grant, bit urgent, bit hop_ok);
    return vco_known[c] && (hop_ok || (urgent && 2 * grant <= vco[c]));
  endfunction

  // --------------------------------------------------------------------------
  // Pin events
  // --------------------------------------------------------------------------
  function void drain_tick(int r, longint cycle);
    if (!in_flight[r] && outstanding[r] > 0 && cycle - drain_start[r] >= cfg.drain_cycles()) begin
      outstanding[r] = 0;
    end
  endfunction

  function void on_reg_cmd(int r, int code, longint cycle);
    drain_tick(r, cycle);
    if (in_flight[r] && code == in_flight_code[r]) begin
      longint due = issue_cycle[r] + timeout_len[r];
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
        longint abandon = issue_cycle[r] + timeout_len[r];
        if (retry_count[r] < cfg.retries || cycle + timing_slack < abandon) begin
          fail($sformatf(
               "rail %0d code %0d issued while code %0d is in flight", r, code, in_flight_code[r]));
        end
        if (in_flight_code[r] < acked[r]) acked[r] = in_flight_code[r];
        in_flight[r] = 0;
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
      timeout_len[r]    = cfg.reg_timeout(r, (code > acked[r]) ? code - acked[r] : acked[r] - code);
      history.push_back('{kind: SEQ_REG_ISSUE, cycle: cycle, index: r, code: code});
    end
    outstanding[r]++;
    issue_cycle[r] = cycle;
    drain_start[r] = cycle;
  endfunction

  function void on_reg_ack(int r, longint cycle);
    drain_tick(r, cycle);
    if (outstanding[r] == 0) return;
    outstanding[r]--;
    drain_start[r] = cycle;
    if (in_flight[r]) begin
      acked[r]     = in_flight_code[r];
      in_flight[r] = 0;
      history.push_back('{kind: SEQ_REG_ACK, cycle: cycle, index: r, code: acked[r]});
    end
  endfunction

  // Abandon a command after its last retry, as the controller does
  function void on_abandon_check(int r, longint cycle);
    if (in_flight[r] && retry_count[r] >= cfg.retries &&
        cycle >= issue_cycle[r] + timeout_len[r] + timing_slack) begin
      if (in_flight_code[r] < acked[r]) acked[r] = in_flight_code[r];
      in_flight[r] = 0;
    end
  endfunction

  function void on_freq_req(int c, int code, longint cycle);
    int eff;
    eff = effective_code(c, code);
    if (code == 0) fail($sformatf("cluster %0d requested code 0", c));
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
    request_code[c]  = code;
    request_eff[c]   = eff;
    hop_request[c]   = vco_known[c] && hop_shift(vco[c], code) >= 0;
    request_cycle[c] = cycle;
    history.push_back('{kind: SEQ_CLK_REQ, cycle: cycle, index: c, code: code});
  endfunction

  function void on_freq_ack(int c, longint cycle);
    if (!requesting[c]) return;
    freq_acked[c] = request_code[c];
    effective[c]  = request_eff[c];
    if ((vco_known[c] && !hop_request[c]) || request_code[c] >= 128) begin
      vco[c]       = request_code[c];
      vco_known[c] = 1;
    end
    requesting[c] = 0;
    history.push_back('{kind: SEQ_CLK_ACK, cycle: cycle, index: c, code: freq_acked[c]});
  endfunction

  // --------------------------------------------------------------------------
  // Settled state
  // --------------------------------------------------------------------------
  function void check_settled(arb_result_t expected, bit fault[8]);
    for (int c = 0; c < 8; c++) begin
      if (!fault[c] && (requesting[c] || freq_acked[c] != expected.grant[c])) begin
        fail($sformatf(
             "cluster %0d settled at %0d%s, grant %0d",
             c,
             freq_acked[c],
             requesting[c] ? " with a request open" : "",
             expected.grant[c]
             ));
      end
    end
    for (int r = 0; r < 2; r++) begin
      if (in_flight[r] || acked[r] != expected.target[r]) begin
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
  function bit converged(arb_result_t expected, bit fault[8]);
    for (int c = 0; c < 8; c++) begin
      if (!fault[c] && (requesting[c] || freq_acked[c] != expected.grant[c])) return 0;
    end
    for (int r = 0; r < 2; r++) begin
      if (in_flight[r] || acked[r] != expected.target[r]) return 0;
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
endclass
