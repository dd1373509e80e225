// ============================================================================
// lyr_dvfs_clk.sv : clock channel of one cluster
// ============================================================================

module lyr_dvfs_clk
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer control
    input logic          init,
    input logic          issue_en,
    input logic          ack_en,
    input logic          raise_en,
    input logic          dip_en,
    input fcode_t        fmax_floor,
    input fcode_t        top_fcode,
    input logic          fault_clear,
    input logic          prescale_tick,
    input logic   [ 7:0] hop_tmo,
    input logic   [15:0] relock_tmo,

    // Grant
    input fcode_t grant,
    input cut_t   cut,
    input logic   droop_active,

    // Clock generator
    output fcode_t freq_code,
    output logic   freq_req,
    input  logic   freq_ack,

    // State
    output fcode_t fcode_ack,
    output fcode_t fcode_eff,
    output fcode_t fcode_held,
    output fcode_t fcode_want,
    output fcode_t req_eff,
    output logic   at_goal,
    output logic   below_goal,
    output logic   busy,
    output logic   fault,
    output logic   bridge_req,

    // Pulses
    output logic done_pulse,
    output logic fault_pulse,
    output logic unexp_pulse
);

  localparam int unsigned TIMER_W = 17;

  // A code from here up is never a hop of an unknown VCO code
  localparam logic [FCODE_W:0] HOP_LIMIT = 9'd128;

  typedef logic [TIMER_W-1:0] timer_t;

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------
  logic   req_q;
  fcode_t code_q;
  fcode_t qe_q;
  logic   hop_tmo_q;
  logic   set_vco_q;
  fcode_t f_q;
  fcode_t e_q;
  fcode_t vco_q;
  logic   vco_known_q;
  logic   pinned_q;
  logic   fault_q;
  logic   clear_armed_q;
  logic   relock_pending_q;
  logic   bridge_q;
  logic   ack_prev_q;
  logic   ack_armed_q;
  timer_t timer_q;

  // --------------------------------------------------------------------------
  // Divided VCO codes
  // --------------------------------------------------------------------------
  typedef fcode_t [MAX_HOP_SHIFT:0] divided_t;
  typedef logic [FCODE_W:0] wide_t;

  divided_t                   vco_floor;
  divided_t                   vco_ceil;
  wide_t    [MAX_HOP_SHIFT:0] vco_floor_next;
  logic     [MAX_HOP_SHIFT:0] ceil_above_top;
  logic     [MAX_HOP_SHIFT:0] ceil_fits_floor;

  // The rounded-up codes are compared through the truncated code and its
  // remainder, which keeps the incrementer out of the compare.
  logic     [MAX_HOP_SHIFT:0] remainder;

  always_comb begin
    for (int k = 0; k <= MAX_HOP_SHIFT; k++) begin
      vco_floor[k] = vco_q >> k;
      remainder[k] = (vco_q & ((8'd1 << k) - 8'd1)) != '0;
      vco_ceil[k] = vco_floor[k] + fcode_t'(remainder[k]);
      vco_floor_next[k] = {1'b0, vco_floor[k]} + wide_t'(1);
      ceil_above_top[k]  = (vco_floor[k] > top_fcode) ||
                           ((vco_floor[k] == top_fcode) && remainder[k]);
      ceil_fits_floor[k] = (vco_floor[k] < fmax_floor) ||
                           ((vco_floor[k] == fmax_floor) && !remainder[k]);
    end
  end

  // --------------------------------------------------------------------------
  // Effective codes of the grant and the code below it
  // --------------------------------------------------------------------------
  // The grant is compared only with values formed from registers (divided
  // VCO codes, table top, table value at the floor, and some of these plus
  // one), so no decision waits for an effective code.
  fcode_t                   grant_below;
  wide_t                    grant_wide;
  wide_t                    floor_next;
  wide_t                    f_next;
  logic   [MAX_HOP_SHIFT:0] grant_match;
  logic   [MAX_HOP_SHIFT:0] below_match;
  logic   [MAX_HOP_SHIFT:0] grant_pick;
  logic   [MAX_HOP_SHIFT:0] below_pick;
  logic   [MAX_HOP_SHIFT:0] grant_near_pin;
  logic   [MAX_HOP_SHIFT:0] below_near_pin;
  logic                     grant_pinned;
  logic                     below_pinned;
  logic                     grant_above_top;
  logic                     grant_fits;
  logic                     below_fits;

  assign grant_below = grant - fcode_t'(1);
  assign grant_wide  = {1'b0, grant};
  assign floor_next  = {1'b0, fmax_floor} + wide_t'(1);
  assign f_next      = {1'b0, f_q} + wide_t'(1);

  // A VCO code pinned at F relocks exactly to any code other than F, a shift
  // of F, or a code whose shift is F. The code below the grant is matched
  // through the grant and registered values plus one, which keeps the
  // decrement off these compares.
  wide_t [MAX_HOP_SHIFT:0] pin_floor_next;
  logic  [MAX_HOP_SHIFT:0] grant_low_zero;

  always_comb begin
    for (int k = 0; k <= MAX_HOP_SHIFT; k++) begin
      pin_floor_next[k] = {1'b0, f_q >> k} + wide_t'(1);
      grant_low_zero[k] = (grant & ((8'd1 << k) - 8'd1)) == '0;
    end
    grant_near_pin[0] = grant == f_q;
    below_near_pin[0] = grant_wide == f_next;
    for (int k = 1; k <= MAX_HOP_SHIFT; k++) begin
      grant_near_pin[k] = (grant == (f_q >> k)) || ((grant >> k) == f_q);
      below_near_pin[k] = (grant_wide == pin_floor_next[k]) ||
                          (((grant >> k) == f_q) && !grant_low_zero[k]) ||
                          (((grant_wide >> k) == f_next) && grant_low_zero[k]);
    end
  end

  assign grant_pinned = pinned_q && (grant_near_pin == '0);
  assign below_pinned = pinned_q && (below_near_pin == '0);

  always_comb begin
    for (int k = 0; k <= MAX_HOP_SHIFT; k++) begin
      grant_match[k] = vco_known_q && (grant == vco_floor[k]);
      below_match[k] = vco_known_q && (grant_wide == vco_floor_next[k]);
    end
    for (int k = 0; k <= MAX_HOP_SHIFT; k++) begin
      grant_pick[k] = grant_match[k] && ((grant_match & ((4'd1 << k) - 4'd1)) == '0);
      below_pick[k] = below_match[k] && ((below_match & ((4'd1 << k) - 4'd1)) == '0);
    end
  end

  always_comb begin
    if (grant_match != '0) begin
      grant_above_top = |(grant_pick & ceil_above_top);
      grant_fits      = |(grant_pick & ceil_fits_floor);
    end else if (vco_known_q || grant[FCODE_W-1] || grant_pinned) begin
      grant_above_top = grant > top_fcode;
      grant_fits      = grant <= fmax_floor;
    end else begin
      grant_above_top = grant >= top_fcode;
      grant_fits      = grant < fmax_floor;
    end

    // Unknown VCO: a code below 128 counts one higher, so G - 1 counts as G
    if (below_match != '0) begin
      below_fits = |(below_pick & ceil_fits_floor);
    end else if (vco_known_q || (grant_wide > HOP_LIMIT) || below_pinned) begin
      below_fits = grant_wide <= floor_next;
    end else begin
      below_fits = grant <= fmax_floor;
    end
  end

  // Effective codes
  fcode_t grant_eff;
  fcode_t below_eff;

  always_comb begin
    grant_eff = '0;
    below_eff = '0;
    for (int k = 0; k <= MAX_HOP_SHIFT; k++) begin
      grant_eff = grant_eff | (grant_pick[k] ? vco_ceil[k] : '0);
      below_eff = below_eff | (below_pick[k] ? vco_ceil[k] : '0);
    end
    if (grant_match == '0) begin
      grant_eff = (vco_known_q || grant[FCODE_W-1] || grant_pinned) ? grant :
                                                                      grant + fcode_t'(1);
    end
    if (below_match == '0) begin
      below_eff = (vco_known_q || (grant_wide > HOP_LIMIT) || below_pinned) ? grant_below : grant;
    end
  end

  // --------------------------------------------------------------------------
  // Goal
  // --------------------------------------------------------------------------
  logic   step_down;
  fcode_t goal;
  fcode_t goal_eff;
  logic   goal_hop;
  logic   goal_pinned;

  assign step_down = (grant != '0) && grant_above_top;
  assign goal      = step_down ? grant_below : grant;
  assign goal_eff  = step_down ? below_eff : grant_eff;
  assign goal_hop  = step_down ? (below_match != '0) : (grant_match != '0);
  assign goal_pinned = step_down ? below_pinned : grant_pinned;

  // --------------------------------------------------------------------------
  // Divider hop for a cut
  // --------------------------------------------------------------------------
  // The smallest shift from 1 to 3 whose rounded-up result fits the goal,
  // or 3 when none does.
  logic   [MAX_HOP_SHIFT:1] hop_fits;
  fcode_t                   hop_code;
  fcode_t                   hop_eff;

  always_comb begin
    for (int k = 1; k <= MAX_HOP_SHIFT; k++) begin
      hop_fits[k] = step_down ? (vco_ceil[k] < grant) : (vco_ceil[k] <= grant);
    end
  end

  always_comb begin
    hop_code = vco_floor[MAX_HOP_SHIFT];
    hop_eff  = vco_ceil[MAX_HOP_SHIFT];
    for (int k = MAX_HOP_SHIFT - 1; k >= 1; k--) begin
      if (hop_fits[k]) begin
        hop_code = vco_floor[k];
        hop_eff  = vco_ceil[k];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request decision
  // --------------------------------------------------------------------------
  logic   idle;
  logic   lower;
  logic   raise;
  logic   halve_fits;
  logic   use_hop;
  logic   raise_fits;
  logic   dip_want;
  logic   dip;
  logic   issue;
  fcode_t issue_code;
  fcode_t issue_eff;
  logic   issue_hop_tmo;
  logic   issue_set_vco;
  logic   issue_bridge;

  assign idle = !req_q && !freq_ack && !fault_q;
  assign lower = step_down ? (grant <= f_q) : (grant < f_q);
  assign raise = step_down ? (grant_wide > f_next) : (grant > f_q);
  assign halve_fits = step_down ? (grant_wide <= vco_floor_next[1]) : (grant <= vco_floor[1]);
  assign use_hop = vco_known_q && !relock_pending_q && (cut.hop_ok || (cut.urgent && halve_fits));
  assign raise_fits = raise_en && !droop_active && (step_down ? below_fits : grant_fits);

  // A pinned channel at rest at its goal steps one code down and back, which
  // are both relocks, so that its VCO code becomes known. It goes only when
  // the return would be allowed now.
  assign dip_want = dip_en && pinned_q && (f_q >= fcode_t'(3)) && !lower && !raise;
  assign dip = dip_want && raise_en && !droop_active && (f_q <= fmax_floor);

  assign issue = issue_en && idle && (lower || (raise && raise_fits) || dip);

  always_comb begin
    if (lower && use_hop) begin
      issue_code    = hop_code;
      issue_eff     = hop_eff;
      issue_hop_tmo = 1'b1;
      issue_set_vco = 1'b0;
      issue_bridge  = 1'b0;
    end else if (dip_want) begin
      issue_code    = f_q - fcode_t'(1);
      issue_eff     = f_q - fcode_t'(1);
      issue_hop_tmo = 1'b0;
      issue_set_vco = 1'b1;
      issue_bridge  = 1'b0;
    end else begin
      issue_code    = goal;
      issue_eff     = goal_eff;
      issue_hop_tmo = goal_hop;
      issue_set_vco = (vco_known_q && !goal_hop) || goal[FCODE_W-1] || goal_pinned;
      issue_bridge  = lower && cut.urgent;
    end
  end

  // --------------------------------------------------------------------------
  // Acknowledge and timeout
  // --------------------------------------------------------------------------
  logic take_ack;
  logic expire;
  logic unexpected;

  // A faulted channel keeps its codes through a re-enable
  logic init_load;

  assign init_load  = init && !req_q && !fault_q;
  assign take_ack   = req_q && ack_armed_q && freq_ack;
  assign expire     = req_q && !freq_ack && !fault_q && (timer_q == '0);
  assign unexpected = ack_en && freq_ack && !ack_prev_q && !(req_q && ack_armed_q);

  // An acknowledge counts only once freq_ack has been low during the request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_armed_q <= 1'b0;
    end else begin
      ack_armed_q <= req_q && (ack_armed_q || !freq_ack);
    end
  end

  // --------------------------------------------------------------------------
  // Handshake registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q     <= 1'b0;
      code_q    <= SAFE_FCODE_RESET;
      qe_q      <= '0;
      hop_tmo_q <= 1'b0;
      set_vco_q <= 1'b0;
      bridge_q  <= 1'b0;
    end else if (take_ack) begin
      req_q    <= 1'b0;
      bridge_q <= 1'b0;
    end else if (issue) begin
      req_q     <= 1'b1;
      code_q    <= issue_code;
      qe_q      <= issue_eff;
      hop_tmo_q <= issue_hop_tmo;
      set_vco_q <= issue_set_vco;
      bridge_q  <= issue_bridge;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f_q         <= SAFE_FCODE_RESET;
      e_q         <= SAFE_FCODE_RESET;
      vco_q       <= '0;
      vco_known_q <= 1'b0;
      pinned_q    <= 1'b0;
    end else if (take_ack) begin
      f_q      <= code_q;
      e_q      <= qe_q;
      pinned_q <= !set_vco_q && !vco_known_q;
      if (set_vco_q) begin
        vco_q       <= code_q;
        vco_known_q <= 1'b1;
      end
    end else if (init_load) begin
      f_q         <= top_fcode;
      e_q         <= top_fcode;
      vco_known_q <= 1'b0;
      pinned_q    <= 1'b0;
    end
  end

  // Held code from the registered E and Qe, which keeps the max compare
  // off the issue path
  fcode_t held;

  assign held = req_q ? max_fcode(e_q, qe_q) : e_q;

  // Hop then relock
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      relock_pending_q <= 1'b0;
    end else if (init) begin
      relock_pending_q <= 1'b0;
    end else if (issue) begin
      relock_pending_q <= lower && use_hop;
    end else if (issue_en && idle && !raise) begin
      relock_pending_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Timeout counter
  // --------------------------------------------------------------------------
  // Hop timeouts count cycles. Relock timeouts count prescaler ticks from
  // RELOCK_TMO + 1, so the partial first interval never shortens them. The
  // timer is read only while a request is open, so an idle channel that wants
  // to move loads it before it knows whether the move may issue, which keeps
  // the table checks of an increase off the timer's enable.
  logic timer_load;

  assign timer_load = issue_en && idle && (lower || raise || dip_want);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (timer_load) begin
      timer_q <= issue_hop_tmo ? timer_t'(hop_tmo) : timer_t'(relock_tmo) + timer_t'(1);
    end else if (req_q && !fault_q && (timer_q != '0) && (hop_tmo_q || prescale_tick)) begin
      timer_q <= timer_q - timer_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Clock fault
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q       <= 1'b0;
      clear_armed_q <= 1'b0;
    end else if (expire) begin
      fault_q       <= 1'b1;
      clear_armed_q <= 1'b0;
    end else if (fault_q && (clear_armed_q || fault_clear) && !req_q && !freq_ack) begin
      fault_q       <= 1'b0;
      clear_armed_q <= 1'b0;
    end else if (fault_q && fault_clear) begin
      clear_armed_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Pulses
  // --------------------------------------------------------------------------
  logic done_q;
  logic fault_pulse_q;
  logic unexp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_prev_q    <= 1'b0;
      done_q        <= 1'b0;
      fault_pulse_q <= 1'b0;
      unexp_q       <= 1'b0;
    end else begin
      ack_prev_q    <= freq_ack;
      done_q        <= take_ack;
      fault_pulse_q <= expire;
      unexp_q       <= unexpected;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign freq_code   = code_q;
  assign freq_req    = req_q;
  assign fcode_ack   = f_q;
  assign fcode_eff   = e_q;
  assign fcode_held  = held;
  assign fcode_want  = goal_eff;
  assign req_eff     = qe_q;
  assign at_goal     = !req_q && (f_q == goal);
  assign below_goal  = !req_q && (f_q < goal);
  assign busy        = req_q;
  assign fault       = fault_q;
  assign bridge_req  = bridge_q;
  assign done_pulse  = done_q;
  assign fault_pulse = fault_pulse_q;
  assign unexp_pulse = unexp_q;

endmodule
