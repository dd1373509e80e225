// ============================================================================
// lyr_telem.sv : rail sample medians, rail power and overcurrent
// ============================================================================

module lyr_telem
  import lyr_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic              [NUM_RAILS-1:0][SAMPLE_W-1:0] rail_v,
    input logic              [NUM_RAILS-1:0][SAMPLE_W-1:0] rail_i,
    input logic              [NUM_RAILS-1:0]               rail_valid,
    input logic              [NUM_RAILS-1:0]               oc_alert,
          lyr_cfg_if.telem                                 cfg,
          lyr_tick_if.unit                                 tick,
          lyr_telem_if.telem                               telem,
          lyr_stat_if.telem                                stat,
          lyr_event_if.telem                               events
);

  // --------------------------------------------------------------------------
  // Local sizes
  // --------------------------------------------------------------------------
  // verilog_format: off
  localparam int unsigned US_COUNT_W = 8;
  localparam int unsigned MUL_W      = 16;
  localparam int unsigned PROD_W     = 2 * MUL_W;
  localparam int unsigned VI_SHIFT   = 8;
  localparam int unsigned DIGIT_W    = 4;
  localparam int unsigned NUM_PARTS  = MUL_W / DIGIT_W;
  localparam int unsigned PART_W     = MUL_W + DIGIT_W;
  localparam int unsigned GAIN_SHIFT = 16;
  localparam int unsigned NUM_EV_SRC = 2 * NUM_RAILS;
  // verilog_format: on

  // verilog_format: off
  localparam logic [1:0] SAMPLES_FRESH           = 2'd3;
  localparam logic [US_COUNT_W-1:0] US_COUNT_MAX = '1;
  // verilog_format: on

  typedef logic [MUL_W-1:0] operand_t;
  typedef logic [PROD_W-VI_SHIFT-1:0] kept_product_t;
  typedef logic [PART_W-1:0] part_t;

  // Named for the product the multiplier starts in that step
  typedef enum logic [2:0] {
    PWR_IDLE    = 3'd0,
    PWR_VI_U    = 3'd1,
    PWR_GAIN_C  = 3'd2,
    PWR_GAIN_U  = 3'd3,
    PWR_PRESENT = 3'd4
  } pwr_step_e;

  function automatic sample_t median3(input sample_t a, input sample_t b, input sample_t c);
    logic a_gt_b;
    logic b_gt_c;
    logic a_gt_c;
    a_gt_b = (a > b);
    b_gt_c = (b > c);
    a_gt_c = (a > c);
    if (a_gt_b == b_gt_c) begin
      return b;
    end else if (a_gt_b) begin
      return a_gt_c ? c : a;
    end else begin
      return a_gt_c ? a : c;
    end
  endfunction

  // ==========================================================================
  // Sample ingest and staleness
  // ==========================================================================
  logic [US_COUNT_W-1:0] stale_limit;

  assign stale_limit = (cfg.telem_cfg.stale_us == '0) ? US_COUNT_W'(1) : cfg.telem_cfg.stale_us;

  sample_t [NUM_RAILS-1:0]                 v_prev;
  sample_t [NUM_RAILS-1:0]                 v_prev2;
  sample_t [NUM_RAILS-1:0]                 i_prev;
  sample_t [NUM_RAILS-1:0]                 i_prev2;
  sample_t [NUM_RAILS-1:0]                 v_med_q;
  sample_t [NUM_RAILS-1:0]                 i_med_q;
  sample_t [NUM_RAILS-1:0]                 v_med_next;
  sample_t [NUM_RAILS-1:0]                 i_med_next;
  logic    [NUM_RAILS-1:0][           1:0] sample_count;
  logic    [NUM_RAILS-1:0][US_COUNT_W-1:0] us_count;
  logic    [NUM_RAILS-1:0]                 stale_q;
  logic    [NUM_RAILS-1:0]                 stale_set;
  logic    [NUM_RAILS-1:0]                 stale_clear;
  logic    [NUM_RAILS-1:0]                 median_en;

  for (genvar r = 0; r < NUM_RAILS; r++) begin : g_rail

    assign median_en[r] = rail_valid[r] && (sample_count[r] >= SAMPLES_FRESH - 2'd1);
    assign v_med_next[r] = median_en[r] ? median3(rail_v[r], v_prev[r], v_prev2[r]) : v_med_q[r];
    assign i_med_next[r] = median_en[r] ? median3(rail_i[r], i_prev[r], i_prev2[r]) : i_med_q[r];
    assign stale_clear[r] = stale_q[r] && median_en[r];
    assign stale_set[r]   = !stale_q[r] && tick.us_tick && !rail_valid[r] &&
                            (us_count[r] >= stale_limit - US_COUNT_W'(1));

    // Sample history, written before any median reads it
    always_ff @(posedge clk) begin
      if (rail_valid[r]) begin
        v_prev[r]  <= rail_v[r];
        v_prev2[r] <= v_prev[r];
        i_prev[r]  <= rail_i[r];
        i_prev2[r] <= i_prev[r];
      end
    end

    // Medians
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        v_med_q[r] <= '0;
        i_med_q[r] <= '0;
      end else if (median_en[r]) begin
        v_med_q[r] <= v_med_next[r];
        i_med_q[r] <= i_med_next[r];
      end
    end

    // Samples since the rail went stale
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sample_count[r] <= '0;
      end else if (stale_set[r]) begin
        sample_count[r] <= '0;
      end else if (rail_valid[r] && (sample_count[r] != SAMPLES_FRESH)) begin
        sample_count[r] <= sample_count[r] + 2'd1;
      end
    end

    // A sample in the tick cycle restarts the count
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        us_count[r] <= '0;
      end else if (rail_valid[r]) begin
        us_count[r] <= '0;
      end else if (tick.us_tick && (us_count[r] != US_COUNT_MAX)) begin
        us_count[r] <= us_count[r] + US_COUNT_W'(1);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stale_q[r] <= 1'b1;
      end else if (stale_set[r]) begin
        stale_q[r] <= 1'b1;
      end else if (stale_clear[r]) begin
        stale_q[r] <= 1'b0;
      end
    end

  end : g_rail

  // ==========================================================================
  // Rail power
  // ==========================================================================
  pwr_step_e                     pwr_step;
  logic                          pwr_start;
  logic                          operand_en;
  logic                          mul_en;
  operand_t                      operand_a;
  operand_t                      operand_b;
  operand_t                      mul_a_q;
  operand_t                      mul_b_q;
  part_t         [NUM_PARTS-1:0] part_q;
  logic          [   PROD_W-1:0] product_sum;
  kept_product_t                 product;
  rail_pwr_t                     compute_pwr_hold;
  rail_pwr_t     [NUM_RAILS-1:0] rail_pwr_q;
  logic                          pwr_valid_q;

  // A tick that finds the sequence busy is dropped
  assign pwr_start  = tick.us_tick && (pwr_step == PWR_IDLE);
  assign mul_en     = pwr_start || (pwr_step inside {PWR_VI_U, PWR_GAIN_C, PWR_GAIN_U});
  assign operand_en = mul_en || median_en[RAIL_COMPUTE];

  // --------------------------------------------------------------------------
  // Step sequencer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_step <= PWR_IDLE;
    end else if (pwr_start || (pwr_step != PWR_IDLE)) begin
      case (pwr_step)
        PWR_IDLE:   pwr_step <= PWR_VI_U;
        PWR_VI_U:   pwr_step <= PWR_GAIN_C;
        PWR_GAIN_C: pwr_step <= PWR_GAIN_U;
        PWR_GAIN_U: pwr_step <= PWR_PRESENT;
        default:    pwr_step <= PWR_IDLE;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Multiplier operands
  // --------------------------------------------------------------------------
  // Operands are registered one step ahead, so that the multiplier starts
  // from flops. Outside the sequence they track the compute medians, which
  // lets the compute product start in the tick cycle while the uncore medians
  // of that cycle are loaded.
  always_comb begin
    if (pwr_start) begin
      operand_a = MUL_W'(v_med_q[RAIL_UNCORE]);
      operand_b = MUL_W'(i_med_q[RAIL_UNCORE]);
    end else begin
      case (pwr_step)
        PWR_VI_U: begin
          operand_a = product[MUL_W-1:0];
          operand_b = cfg.telem_cfg.gain[RAIL_COMPUTE];
        end
        PWR_GAIN_C: begin
          operand_a = product[MUL_W-1:0];
          operand_b = cfg.telem_cfg.gain[RAIL_UNCORE];
        end
        default: begin
          operand_a = MUL_W'(v_med_next[RAIL_COMPUTE]);
          operand_b = MUL_W'(i_med_next[RAIL_COMPUTE]);
        end
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else if (operand_en) begin
      mul_a_q <= operand_a;
      mul_b_q <= operand_b;
    end
  end

  // --------------------------------------------------------------------------
  // Shared multiplier
  // --------------------------------------------------------------------------
  // A wide product misses the cycle at the slow corner, so operand b is split
  // into 4-bit digits and the partial products are added in the next step.
  // The partial products are loaded before each use.
  always_ff @(posedge clk) begin
    if (mul_en) begin
      for (int n = 0; n < NUM_PARTS; n++) begin
        part_q[n] <= part_t'(mul_a_q) * part_t'(mul_b_q[n*DIGIT_W+:DIGIT_W]);
      end
    end
  end

  // Product above bit 8, one step after its operands
  always_comb begin
    product_sum = '0;
    for (int n = 0; n < NUM_PARTS; n++) begin
      product_sum = product_sum + (PROD_W'(part_q[n]) << (n * DIGIT_W));
    end
  end

  assign product = kept_product_t'(product_sum >> VI_SHIFT);

  // Compute power waits here for the uncore result
  always_ff @(posedge clk) begin
    if (pwr_step == PWR_GAIN_U) begin
      compute_pwr_hold <= product[GAIN_SHIFT-VI_SHIFT+:RAIL_PWR_W];
    end
  end

  // --------------------------------------------------------------------------
  // Power outputs
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rail_pwr_q <= '0;
    end else if (pwr_step == PWR_PRESENT) begin
      rail_pwr_q[RAIL_COMPUTE] <= compute_pwr_hold;
      rail_pwr_q[RAIL_UNCORE]  <= product[GAIN_SHIFT-VI_SHIFT+:RAIL_PWR_W];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pwr_valid_q <= 1'b0;
    end else begin
      pwr_valid_q <= (pwr_step == PWR_PRESENT);
    end
  end

  // ==========================================================================
  // Overcurrent
  // ==========================================================================
  logic   [NUM_RAILS-1:0] oc_q;
  logic   [NUM_RAILS-1:0] oc_prev_q;
  logic   [NUM_RAILS-1:0] oc_rise;
  logic   [          7:0] oc_hold_count;
  logic   [          7:0] oc_hold_next;
  logic                   oc_active_q;
  fcode_t                 oc_ceiling_q;

  // Rise of the registered alert
  assign oc_rise = oc_q & ~oc_prev_q;

  always_comb begin
    oc_hold_next = oc_hold_count;
    if (oc_q[RAIL_COMPUTE]) begin
      oc_hold_next = cfg.telem_cfg.oc_hold_us;
    end else if (tick.us_tick && (oc_hold_count != '0)) begin
      oc_hold_next = oc_hold_count - 8'd1;
    end
  end

  // Alerts pass one flop only, on the way to the throttle pins
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oc_q      <= '0;
      oc_prev_q <= '0;
    end else begin
      oc_q      <= oc_alert;
      oc_prev_q <= oc_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oc_hold_count <= '0;
      oc_active_q   <= 1'b0;
      oc_ceiling_q  <= FCODE_NONE;
    end else begin
      oc_hold_count <= oc_hold_next;
      oc_active_q <= oc_alert[RAIL_COMPUTE] || (oc_hold_next != '0);
      oc_ceiling_q  <= (oc_alert[RAIL_COMPUTE] || (oc_hold_next != '0)) ? cfg.telem_cfg.oc_fcode
                                                                        : FCODE_NONE;
    end
  end

  // ==========================================================================
  // Interrupts and events
  // ==========================================================================
  logic     irq_stale_q;
  irq_vec_t irq_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_stale_q <= 1'b0;
    end else begin
      irq_stale_q <= |(stale_set | stale_clear);
    end
  end

  // Alert rises leave without a further flop, so that the status bit is set
  // at the edge after the registered alert rises
  always_comb begin
    irq_out                 = '0;
    irq_out[IRQ_STALE]      = irq_stale_q;
    irq_out[IRQ_OC_COMPUTE] = oc_rise[RAIL_COMPUTE];
    irq_out[IRQ_OC_UNCORE]  = oc_rise[RAIL_UNCORE];
  end

  // --------------------------------------------------------------------------
  // Event sources: stale change per rail, then alert rise per rail
  // --------------------------------------------------------------------------
  logic   [NUM_EV_SRC-1:0] ev_request;
  logic   [NUM_EV_SRC-1:0] ev_pending;
  logic   [NUM_EV_SRC-1:0] ev_candidates;
  logic   [NUM_EV_SRC-1:0] ev_grant;
  logic   [ NUM_RAILS-1:0] stale_code_pending;
  logic   [ NUM_RAILS-1:0] stale_code_next;
  logic                    ev_send;
  event_t                  ev_next;
  event_t                  ev_q;

  assign ev_request    = {oc_rise, stale_set | stale_clear};
  assign ev_candidates = (ev_pending != '0) ? ev_pending : ev_request;
  assign ev_grant      = ev_candidates & (~ev_candidates + NUM_EV_SRC'(1));
  assign ev_send       = (ev_candidates != '0);

  // A new stale change replaces the code of one still waiting
  always_comb begin
    for (int r = 0; r < NUM_RAILS; r++) begin
      stale_code_next[r] = (stale_set[r] || stale_clear[r]) ? stale_set[r] : stale_code_pending[r];
    end
  end

  always_comb begin
    ev_next = '0;
    for (int s = 0; s < NUM_EV_SRC; s++) begin
      if (ev_grant[s]) begin
        ev_next.valid = 1'b1;
        ev_next.index = (s < NUM_RAILS) ? 4'(s) : 4'(s - NUM_RAILS);
        if (s < NUM_RAILS) begin
          ev_next.code = stale_code_next[s] ? EV_STALE : EV_FRESH;
        end else begin
          ev_next.code = EV_OC;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_pending         <= '0;
      stale_code_pending <= '0;
    end else if (ev_send || (ev_request != '0)) begin
      ev_pending         <= (ev_pending | ev_request) & ~ev_grant;
      stale_code_pending <= stale_code_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ev_q <= '0;
    end else if (ev_send || ev_q.valid) begin
      ev_q <= ev_next;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign telem.pwr_valid  = pwr_valid_q;
  assign telem.rail_pwr   = rail_pwr_q;
  assign telem.v_med      = v_med_q;
  assign telem.i_med      = i_med_q;
  assign telem.stale      = stale_q;
  assign telem.oc_alert   = oc_q;
  assign telem.oc_active  = oc_active_q;
  assign telem.oc_ceiling = oc_ceiling_q;
  assign stat.irq_telem   = irq_out;
  assign events.ev_telem  = ev_q;

endmodule
