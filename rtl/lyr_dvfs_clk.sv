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
    output fcode_t req_eff,
    output logic   busy,
    output logic   fault,
    output logic   bridge_req,

    // Pulses
    output logic done_pulse,
    output logic fault_pulse,
    output logic unexp_pulse
);

  localparam int unsigned TIMER_W = 17;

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
  fcode_t held_q;
  fcode_t vco_q;
  logic   vco_known_q;
  logic   fault_q;
  logic   clear_armed_q;
  logic   relock_pending_q;
  logic   bridge_q;
  logic   ack_prev_q;
  timer_t timer_q;

  // --------------------------------------------------------------------------
  // Effective code of a request for the grant
  // --------------------------------------------------------------------------
  fcode_t grant_eff;
  logic   grant_is_hop;

  always_comb begin
    grant_eff    = grant;
    grant_is_hop = 1'b0;
    if (vco_known_q) begin
      for (int k = MAX_HOP_SHIFT; k >= 0; k--) begin
        if (grant == (vco_q >> k)) begin
          grant_eff    = fcode_t'(({1'b0, vco_q} + ((9'd1 << k) - 9'd1)) >> k);
          grant_is_hop = 1'b1;
        end
      end
    end else if (!grant[FCODE_W-1]) begin
      grant_eff = grant + fcode_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Divider hop for a cut
  // --------------------------------------------------------------------------
  // The smallest shift from 1 to 3 whose rounded-up result fits the grant,
  // or 3 when none does.
  fcode_t hop_code;
  fcode_t hop_eff;

  always_comb begin
    hop_code = vco_q >> MAX_HOP_SHIFT;
    hop_eff  = fcode_t'(({1'b0, vco_q} + 9'd7) >> MAX_HOP_SHIFT);
    for (int k = MAX_HOP_SHIFT - 1; k >= 1; k--) begin
      if (fcode_t'(({1'b0, vco_q} + ((9'd1 << k) - 9'd1)) >> k) <= grant) begin
        hop_code = vco_q >> k;
        hop_eff  = fcode_t'(({1'b0, vco_q} + ((9'd1 << k) - 9'd1)) >> k);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Request decision
  // --------------------------------------------------------------------------
  logic   idle;
  logic   lower;
  logic   raise;
  logic   use_hop;
  logic   raise_fits;
  logic   issue;
  fcode_t issue_code;
  fcode_t issue_eff;
  logic   issue_hop_tmo;
  logic   issue_set_vco;
  logic   issue_bridge;

  assign idle = !req_q && !freq_ack && !fault_q;
  assign lower = grant < f_q;
  assign raise = grant > f_q;
  assign use_hop    = vco_known_q && !relock_pending_q &&
                      (cut.hop_ok || (cut.urgent && ({grant, 1'b0} <= {1'b0, vco_q})));
  assign raise_fits = raise_en && !droop_active && (grant_eff <= fmax_floor);
  assign issue = issue_en && idle && (lower || (raise && raise_fits));

  always_comb begin
    if (lower && use_hop) begin
      issue_code    = hop_code;
      issue_eff     = hop_eff;
      issue_hop_tmo = 1'b1;
      issue_set_vco = 1'b0;
      issue_bridge  = 1'b0;
    end else begin
      issue_code    = grant;
      issue_eff     = grant_eff;
      issue_hop_tmo = grant_is_hop;
      issue_set_vco = (vco_known_q && !grant_is_hop) || grant[FCODE_W-1];
      issue_bridge  = lower && cut.urgent;
    end
  end

  // --------------------------------------------------------------------------
  // Acknowledge and timeout
  // --------------------------------------------------------------------------
  logic take_ack;
  logic expire;
  logic unexpected;

  assign take_ack   = req_q && freq_ack;
  assign expire     = req_q && !freq_ack && !fault_q && (timer_q == '0);
  assign unexpected = ack_en && freq_ack && !ack_prev_q && !req_q;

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
    end else if (take_ack) begin
      f_q <= code_q;
      e_q <= qe_q;
      if (set_vco_q) begin
        vco_q       <= code_q;
        vco_known_q <= 1'b1;
      end
    end else if (init && !req_q) begin
      f_q         <= top_fcode;
      e_q         <= top_fcode;
      vco_known_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= SAFE_FCODE_RESET;
    end else if (take_ack) begin
      held_q <= qe_q;
    end else if (issue) begin
      held_q <= max_fcode(e_q, issue_eff);
    end else if (init && !req_q) begin
      held_q <= top_fcode;
    end
  end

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
  // RELOCK_TMO + 1, so the partial first interval never shortens them.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (issue) begin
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
  assign fcode_held  = held_q;
  assign req_eff     = qe_q;
  assign busy        = req_q;
  assign fault       = fault_q;
  assign bridge_req  = bridge_q;
  assign done_pulse  = done_q;
  assign fault_pulse = fault_pulse_q;
  assign unexp_pulse = unexp_q;

endmodule
