// ============================================================================
// lyr_limit_window.sv : power windows and current filter
// ============================================================================

module lyr_limit_window
  import lyr_pkg::*;
  import lyr_limit_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequence
    input phase_t phase,
    input logic   en_phase,
    input logic   acc_step,
    input logic   commit,

    // Samples of the microsecond
    input pwr_t    total,
    input sample_t i_snap,

    // Settings
    input logic   [NUM_WINDOWS-1:0][WSHIFT_W-1:0] window_shift,
    input alpha_t [NUM_WINDOWS-1:0]               window_alpha,

    output pwr_t    [NUM_WINDOWS-1:0] window,
    output sample_t                   i_filt
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned SHIFT_MAX    = 10;
  localparam int unsigned ACC_W        = PWR_W + SHIFT_MAX;
  localparam int unsigned IACC_W       = SAMPLE_W + SHIFT_MAX;
  localparam int unsigned SCOUNT_W     = SHIFT_MAX;
  localparam int unsigned DIFF_W       = WVALUE_W;
  localparam int unsigned ROUND_SHIFT  = ALPHA_W;
  localparam int unsigned MPROD_W      = DIFF_W + ALPHA_W;
  localparam int unsigned RPROD_W      = MPROD_W - ROUND_SHIFT;
  localparam int unsigned NUM_ROWS     = ALPHA_W;
  // verilog_format: on

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  logic [NUM_WINDOWS-1:0][WSHIFT_W-1:0] shift;
  logic [NUM_WINDOWS-1:0][SCOUNT_W-1:0] count_last;
  logic [NUM_WINDOWS-1:0]               window_due;

  always_comb begin
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      shift[k] = (window_shift[k] > WSHIFT_W'(SHIFT_MAX)) ? WSHIFT_W'(SHIFT_MAX) : window_shift[k];
      count_last[k] = ~(SCOUNT_W'('1) << shift[k]);
    end
  end

  logic                                 en_acc;
  logic                                 en_restart;
  logic                                 en_count;
  logic                                 restart_q;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_q;
  logic [     IACC_W-1:0]               iacc_q;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_base;
  logic [     IACC_W-1:0]               iacc_base;
  logic [NUM_WINDOWS-1:0][   ACC_W-1:0] acc_next;
  logic [     IACC_W-1:0]               iacc_next;
  logic [NUM_WINDOWS-1:0][SCOUNT_W-1:0] sample_count_q;
  logic [NUM_WINDOWS-1:0]               due_q;
  logic [   NUM_CHAN-1:0]               chan_due;

  assign en_acc     = acc_step;
  assign en_restart = commit;
  assign en_count   = en_acc || en_restart;

  // A sum restarts at the first sample after its mean or after a commit. The
  // old sum is dropped there rather than cleared, so that only flops gate the
  // adder inputs.
  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_due
    assign window_due[k] = (sample_count_q[k] >= count_last[k]);
    assign acc_base[k]   = (chan_due[k] || restart_q) ? '0 : acc_q[k];
    assign acc_next[k]   = acc_base[k] + ACC_W'(total);
  end : g_due

  assign iacc_base = (chan_due[CHAN_CURRENT] || restart_q) ? '0 : iacc_q;
  assign iacc_next = iacc_base + IACC_W'(i_snap);

  // A commit starts a new interval in every window, so that no mean mixes
  // samples taken under two settings of SHIFTi
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_count_q <= '0;
      restart_q      <= 1'b0;
    end else if (en_count) begin
      restart_q <= en_restart;
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        if (en_restart || window_due[k]) begin
          sample_count_q[k] <= '0;
        end else begin
          sample_count_q[k] <= sample_count_q[k] + SCOUNT_W'(1);
        end
      end
    end
  end

  // The current filter runs on the schedule of window 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      due_q <= '0;
    end else if (en_acc) begin
      due_q <= window_due;
    end
  end

  assign chan_due = {due_q[WIN_FAST], due_q};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      acc_q  <= '0;
      iacc_q <= '0;
    end else if (en_acc) begin
      acc_q  <= acc_next;
      iacc_q <= iacc_next;
    end
  end

  // --------------------------------------------------------------------------
  // Means
  // --------------------------------------------------------------------------
  // Every channel's mean is formed beside its sum, so that the difference
  // stage only selects one. An interval never holds more than 2^SHIFTi
  // samples, so the mean fits its channel and is cut to width.
  pwr_t    [NUM_WINDOWS-1:0] mean_q;
  sample_t                   imean_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mean_q  <= '0;
      imean_q <= '0;
    end else if (en_acc) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        mean_q[k] <= PWR_W'(acc_next[k] >> shift[k]);
      end
      imean_q <= SAMPLE_W'(iacc_next >> shift[WIN_FAST]);
    end
  end

  // ==========================================================================
  // Window and filter updates on the shared multiplier
  // ==========================================================================
  // Channel c enters the difference stage at PH_DIFF + c and leaves the
  // update stage at PH_UPDATE + c, one channel per cycle.
  logic [NUM_WINDOWS-1:0][WVALUE_W-1:0] window_q;
  logic [   IVALUE_W-1:0]               i_filt_q;

  logic    [     CHAN_W-1:0] diff_chan;
  logic    [     CHAN_W-1:0] mul_chan;
  logic    [     CHAN_W-1:0] round_chan;
  logic    [     CHAN_W-1:0] update_chan;
  logic                      diff_slot;
  logic                      mul_slot;
  logic                      round_slot;
  logic                      update_slot;

  assign diff_chan   = CHAN_W'(phase - PH_DIFF);
  assign mul_chan    = CHAN_W'(phase - PH_MUL);
  assign round_chan  = CHAN_W'(phase - PH_ROUND);
  assign update_chan = CHAN_W'(phase - PH_UPDATE);
  assign diff_slot   = (phase >= PH_DIFF) && (phase < PH_DIFF + PHASE_W'(NUM_CHAN));
  assign mul_slot    = (phase >= PH_MUL) && (phase < PH_MUL + PHASE_W'(NUM_CHAN));
  assign round_slot  = (phase >= PH_ROUND) && (phase < PH_ROUND + PHASE_W'(NUM_CHAN));
  assign update_slot = (phase >= PH_UPDATE) && (phase < PH_UPDATE + PHASE_W'(NUM_CHAN));

  // --------------------------------------------------------------------------
  // Difference to the mean
  // --------------------------------------------------------------------------
  logic                en_diff;
  logic   [DIFF_W-1:0] mean;
  logic   [DIFF_W-1:0] value;
  logic   [  DIFF_W:0] diff_up;
  logic   [DIFF_W-1:0] diff_down;
  logic   [DIFF_W-1:0] diff_q;
  logic                diff_neg_q;
  alpha_t              alpha_q;

  assign en_diff = diff_slot && chan_due[diff_chan];

  // One-hot channel of the difference stage, shifted along with the phase,
  // so that the selects in front of the subtracters come straight from flops
  logic [NUM_CHAN-1:0] diff_pick_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_pick_q <= '0;
    end else if (en_phase) begin
      diff_pick_q <= {diff_pick_q[NUM_CHAN-2:0], (phase == PH_DIFF - PHASE_W'(1))};
    end
  end

  // Four channels fill the two-bit select, so no read passes the end. The
  // means are aligned to the fraction bits of the values.
  logic   [NUM_CHAN-1:0][DIFF_W-1:0] chan_mean;
  logic   [NUM_CHAN-1:0][DIFF_W-1:0] chan_value;
  alpha_t [NUM_CHAN-1:0]             chan_alpha;

  always_comb begin
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      chan_mean[k] = {mean_q[k], FRAC_W'(0)};
    end
    chan_mean[CHAN_CURRENT] = DIFF_W'({imean_q, FRAC_W'(0)});
  end

  assign chan_value = {DIFF_W'(i_filt_q), window_q};
  assign chan_alpha = {window_alpha[WIN_FAST], window_alpha};

  always_comb begin
    mean  = '0;
    value = '0;
    for (int c = 0; c < NUM_CHAN; c++) begin
      mean  = mean | (diff_pick_q[c] ? chan_mean[c] : '0);
      value = value | (diff_pick_q[c] ? chan_value[c] : '0);
    end
  end

  assign diff_up   = {1'b0, mean} - {1'b0, value};
  assign diff_down = value - mean;

  // Alpha is registered with the difference, so that no select sits in
  // front of the multiplier
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      diff_q     <= '0;
      diff_neg_q <= 1'b0;
      alpha_q    <= '0;
    end else if (en_diff) begin
      diff_neg_q <= diff_up[DIFF_W];
      diff_q     <= diff_up[DIFF_W] ? diff_down : diff_up[DIFF_W-1:0];
      alpha_q    <= chan_alpha[diff_chan];
    end
  end

  // --------------------------------------------------------------------------
  // Product with alpha
  // --------------------------------------------------------------------------
  // A carry network over the whole product misses the cycle at the slow
  // corner, so the product stage reduces the rows of alpha to a sum and a
  // carry word in full adders and the rounding stage adds the two. Both
  // words are loaded before each use and carry no reset, which keeps the
  // reset out of the multiplier cone. Bit 0 of the carry word is always 0.
  typedef logic [MPROD_W-1:0] prod_t;

  function automatic prod_t [1:0] reduce_rows(input prod_t [NUM_ROWS-1:0] rows);
    prod_t [NUM_ROWS-1:0] now;
    prod_t [NUM_ROWS-1:0] next;
    int unsigned          count;
    int unsigned          kept;
    now   = rows;
    count = NUM_ROWS;
    while (count > 2) begin
      next = '0;
      kept = 0;
      for (int unsigned i = 0; i + 2 < count; i += 3) begin
        next[kept]     = now[i] ^ now[i+1] ^ now[i+2];
        next[kept+1]   = ((now[i] & now[i+1]) | (now[i] & now[i+2]) | (now[i+1] & now[i+2])) << 1;
        kept += 2;
      end
      for (int unsigned i = count - count % 3; i < count; i++) begin
        next[kept] = now[i];
        kept += 1;
      end
      now   = next;
      count = kept;
    end
    return {now[1], now[0]};
  endfunction

  logic                          en_mul;
  prod_t [NUM_ROWS-1:0]          alpha_rows;
  prod_t [1:0]                   reduced;
  prod_t                         sum_q;
  logic  [MPROD_W-1:1]           carry_q;
  logic                          product_neg_q;

  assign en_mul = mul_slot && chan_due[mul_chan];

  always_comb begin
    for (int unsigned i = 0; i < NUM_ROWS; i++) begin
      alpha_rows[i] = alpha_q[i] ? (MPROD_W'(diff_q) << i) : '0;
    end
  end

  assign reduced = reduce_rows(alpha_rows);

  always_ff @(posedge clk) begin
    if (en_mul) begin
      sum_q         <= reduced[0];
      carry_q       <= reduced[1][MPROD_W-1:1];
      product_neg_q <= diff_neg_q;
    end
  end

  // --------------------------------------------------------------------------
  // Round up
  // --------------------------------------------------------------------------
  // The step is rounded away from zero, so that a window always moves while
  // it differs from its mean and never stalls short of it. The step is kept
  // with a flag for any product bit below it, and the update adds the flag
  // as the carry in, so that the rounding increment needs no adder of its own.
  logic               en_round;
  prod_t              product_sum;
  logic [RPROD_W-1:0] step_q;
  logic               step_inexact_q;
  logic               step_neg_q;

  assign en_round    = round_slot && chan_due[round_chan];
  assign product_sum = sum_q + {carry_q, 1'b0};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q         <= '0;
      step_inexact_q <= 1'b0;
      step_neg_q     <= 1'b0;
    end else if (en_round) begin
      step_q         <= RPROD_W'(product_sum >> ROUND_SHIFT);
      step_inexact_q <= (product_sum[ROUND_SHIFT-1:0] != '0);
      step_neg_q     <= product_neg_q;
    end
  end

  // --------------------------------------------------------------------------
  // Window and filter values
  // --------------------------------------------------------------------------
  // With the truncated step t and the inexact flag b, the step is t + b. A
  // negative step is subtracted by adding ~t with the carry !b.
  logic [NUM_CHAN-1:0] en_value;
  logic [  DIFF_W-1:0] value_now;
  logic [  DIFF_W-1:0] step_addend;
  logic                step_carry;
  logic [  DIFF_W-1:0] value_next;

  always_comb begin
    for (int c = 0; c < NUM_CHAN; c++) begin
      en_value[c] = update_slot && (update_chan == CHAN_W'(c)) && chan_due[c];
    end
  end

  assign value_now   = chan_value[update_chan];
  assign step_addend = step_neg_q ? ~step_q : step_q;
  assign step_carry  = step_neg_q ^ step_inexact_q;
  assign value_next  = value_now + step_addend + DIFF_W'(step_carry);

  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_window
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        window_q[k] <= '0;
      end else if (en_value[k]) begin
        window_q[k] <= value_next;
      end
    end
  end : g_window

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      i_filt_q <= '0;
    end else if (en_value[CHAN_CURRENT]) begin
      i_filt_q <= value_next[IVALUE_W-1:0];
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Every reader takes the integer part
  for (genvar k = 0; k < NUM_WINDOWS; k++) begin : g_window_out
    assign window[k] = window_q[k][WVALUE_W-1:FRAC_W];
  end : g_window_out

  assign i_filt = i_filt_q[IVALUE_W-1:FRAC_W];

endmodule
