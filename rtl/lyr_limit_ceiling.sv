// ============================================================================
// lyr_limit_ceiling.sv : hot channels, frequency ceiling and its events
// ============================================================================

module lyr_limit_ceiling
  import lyr_pkg::*;
  import lyr_limit_pkg::*;
(
    input logic   clk,
    input logic   rst_n,
    input logic   ceil_enabled,
    input phase_t phase,

    // Samples and channel tests of the microsecond
    input pwr_t                                   total,
    input sample_t                                i_snap,
    input logic    [NUM_WINDOWS-1:0][GUARD_W-1:0] margin,
    input sample_t                                imargin,
    input logic    [   NUM_CHAN-1:0]              over,

    // Settings
    input logic    [NUM_WINDOWS-1:0][PWR_W-1:0]   limit,
    input logic    [NUM_WINDOWS-1:0][GUARD_W-1:0] guard,
    input sample_t                                ilimit,
    input sample_t                                iguard,
    input logic    [            3:0]            ceil_step_shift,
    input logic    [            3:0]            ceil_step_max,
    input logic    [            7:0]            ceil_rise_us,
    input logic    [            7:0]            ceil_fall_us,
    input fcode_t                               ceil_floor,

    // Sequencer and arbiter
    input fcode_t [NUM_CLUSTERS-1:0] fcode_held,
    input fcode_t                    grant_max,

    output fcode_t ceiling,
    output logic   ceil_active,
    output logic   release_now,
    output event_t ceil_event
);

  // verilog_format: off
  localparam int unsigned STEP_W = 4;
  localparam int unsigned RISE_W = 8;
  // verilog_format: on

  // ==========================================================================
  // Hot test
  // ==========================================================================
  // --------------------------------------------------------------------------
  // Sample excess over the hot level, sample over the guard band
  // --------------------------------------------------------------------------
  logic                          en_excess;
  excess_t     [NUM_WINDOWS-1:0] excess_q;
  logic signed [  IEXCESS_W-1:0] iexcess_q;
  logic        [   NUM_CHAN-1:0] sample_high_q;

  assign en_excess = (phase == PH_EXCESS);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      excess_q      <= '0;
      iexcess_q     <= '0;
      sample_high_q <= '0;
    end else if (en_excess) begin
      for (int k = 0; k < NUM_WINDOWS; k++) begin
        excess_q[k] <= $signed({2'b0, total}) + $signed({4'b0, margin[k]}) -
            $signed({2'b0, limit[k]});
        sample_high_q[k] <= ({2'b0, total} + {4'b0, guard[k]}) > {2'b0, limit[k]};
      end
      iexcess_q <= $signed({2'b0, i_snap}) + $signed({2'b0, imargin}) - $signed({2'b0, ilimit});
      sample_high_q[CHAN_CURRENT] <= ({1'b0, i_snap} + {1'b0, iguard}) > {1'b0, ilimit};
    end
  end

  // --------------------------------------------------------------------------
  // Hot channels and fall step
  // --------------------------------------------------------------------------
  logic                                      en_step;
  logic   [      NUM_CHAN-1:0]               hot;
  logic   [      NUM_CHAN-1:0][EXCESS_W-1:0] excess_all;
  logic   [      NUM_CHAN-1:0][  STEP_W-1:0] chan_step;
  logic   [      NUM_CHAN-1:0][  STEP_W-1:0] hot_step_q;
  logic   [        STEP_W-1:0]               fall_step;
  logic   [        STEP_W-1:0]               step_max;
  logic                                      any_hot_q;
  logic                                      any_high_q;
  logic                                      any_over_q;
  fcode_t [NUM_CLUSTERS/2-1:0]               held_pair;
  fcode_t [NUM_CLUSTERS/4-1:0]               held_quad;
  fcode_t                                    held_max;
  fcode_t                                    held_max_q;

  assign en_step = (phase == PH_STEP);

  always_comb begin
    for (int k = 0; k < NUM_WINDOWS; k++) begin
      excess_all[k] = excess_q[k];
    end
    excess_all[CHAN_CURRENT] = EXCESS_W'(iexcess_q);
  end

  assign step_max = (ceil_step_max == '0) ? STEP_W'(1) : ceil_step_max;

  // Each hot channel's step is registered, and the largest is taken in the
  // ceiling stage, because the shift and the four-way maximum together miss
  // the cycle at the slow corner
  always_comb begin
    logic [EXCESS_W-1:0] scaled;
    for (int c = 0; c < NUM_CHAN; c++) begin
      hot[c] = over[c] && !excess_all[c][EXCESS_W-1] && (excess_all[c] != '0);
      scaled = excess_all[c] >> ceil_step_shift;
      chan_step[c] = (scaled < EXCESS_W'(step_max)) ? STEP_W'(scaled) + STEP_W'(1) : step_max;
    end
  end

  // Highest held code, where an inactive ceiling starts
  always_comb begin
    for (int k = 0; k < NUM_CLUSTERS / 2; k++) begin
      held_pair[k] = (fcode_held[2*k] > fcode_held[2*k+1]) ? fcode_held[2*k] : fcode_held[2*k+1];
    end
    for (int k = 0; k < NUM_CLUSTERS / 4; k++) begin
      held_quad[k] = (held_pair[2*k] > held_pair[2*k+1]) ? held_pair[2*k] : held_pair[2*k+1];
    end
    held_max = (held_quad[0] > held_quad[1]) ? held_quad[0] : held_quad[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hot_step_q <= '0;
      any_hot_q  <= 1'b0;
      any_high_q <= 1'b0;
      any_over_q <= 1'b0;
      held_max_q <= '0;
    end else if (en_step) begin
      for (int c = 0; c < NUM_CHAN; c++) begin
        hot_step_q[c] <= hot[c] ? chan_step[c] : '0;
      end
      any_hot_q  <= |hot;
      any_high_q <= |sample_high_q;
      any_over_q <= |over;
      held_max_q <= held_max;
    end
  end

  // The step grows with the excess, so the largest step is the step of the
  // largest excess
  always_comb begin
    logic [STEP_W-1:0] low_pair;
    logic [STEP_W-1:0] high_pair;
    low_pair  = (hot_step_q[0] > hot_step_q[1]) ? hot_step_q[0] : hot_step_q[1];
    high_pair = (hot_step_q[2] > hot_step_q[3]) ? hot_step_q[2] : hot_step_q[3];
    fall_step = (low_pair > high_pair) ? low_pair : high_pair;
  end

  // ==========================================================================
  // Ceiling
  // ==========================================================================
  logic                en_ceil_eval;
  logic                en_ceiling;
  fcode_t              ceiling_q;
  logic                ceil_active_q;
  logic   [RISE_W-1:0] rise_count_q;
  logic   [RISE_W-1:0] rise_last;
  logic   [RISE_W-1:0] fall_count_q;
  logic   [RISE_W-1:0] fall_last;
  logic                fall_due;
  logic                fall_now;
  fcode_t              fall_base;
  logic   [ FCODE_W:0] fall_raw;
  fcode_t              fall_code;
  logic                rise_due;
  logic                rise_now;
  fcode_t              kept_base;
  fcode_t              kept_code;
  logic                activate_now;

  assign en_ceil_eval = (phase == PH_CEIL) && ceil_enabled;
  assign en_ceiling = en_ceil_eval || (!ceil_enabled && ceil_active_q);

  assign rise_last = (ceil_rise_us == '0) ? RISE_W'(0) : ceil_rise_us - RISE_W'(1);
  assign rise_due = (rise_count_q >= rise_last);
  assign fall_last = (ceil_fall_us == '0) ? RISE_W'(0) : ceil_fall_us - RISE_W'(1);
  assign fall_due = (fall_count_q >= fall_last);
  assign fall_base = ceil_active_q ? ceiling_q : held_max_q;
  assign fall_raw = {1'b0, fall_base} - (FCODE_W + 1)'(fall_step);
  assign fall_code = (fall_raw[FCODE_W] || (fall_raw[FCODE_W-1:0] < ceil_floor))
                     ? ceil_floor : fall_raw[FCODE_W-1:0];

  assign activate_now = en_ceil_eval && any_hot_q && !ceil_active_q;
  assign fall_now = en_ceil_eval && any_hot_q && (fall_due || !ceil_active_q);
  assign release_now  = ceil_active_q &&
                        (!ceil_enabled || (en_ceil_eval && !any_over_q && rise_due &&
                                           (ceiling_q >= grant_max)));

  // A due rise waits while a sample is above its guard band, because the
  // windows lag the power and would let the ceiling climb past the cap. A
  // hold or a rise also lifts the ceiling to a floor raised by a commit.
  assign rise_now  = ceil_active_q && !any_over_q && rise_due && !any_high_q;
  assign kept_base = rise_now ? ceiling_q + FCODE_W'(1) : ceiling_q;
  assign kept_code = (kept_base < ceil_floor) ? ceil_floor : kept_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ceiling_q     <= FCODE_NONE;
      ceil_active_q <= 1'b0;
      rise_count_q  <= '0;
    end else if (en_ceiling) begin
      if (release_now) begin
        ceiling_q     <= FCODE_NONE;
        ceil_active_q <= 1'b0;
        rise_count_q  <= '0;
      end else if (fall_now) begin
        ceiling_q     <= fall_code;
        ceil_active_q <= 1'b1;
        rise_count_q  <= '0;
      end else if (!ceil_active_q) begin
        rise_count_q <= '0;
      end else begin
        ceiling_q <= kept_code;
        if (any_over_q || rise_now) begin
          rise_count_q <= '0;
        end else if (!rise_due) begin
          rise_count_q <= rise_count_q + RISE_W'(1);
        end
      end
    end
  end

  // Microseconds since the last fall, held at the top of the count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fall_count_q <= '0;
    end else if (en_ceiling) begin
      if (release_now || fall_now) begin
        fall_count_q <= '0;
      end else if (ceil_active_q && (fall_count_q != '1)) begin
        fall_count_q <= fall_count_q + RISE_W'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ceiling events
  // --------------------------------------------------------------------------
  logic   en_event;
  logic   event_valid_q;
  logic   event_on_q;
  fcode_t event_code_q;
  event_t event_out;

  assign en_event = activate_now || release_now || event_valid_q;

  // Activation carries the first ceiling, release the last one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_valid_q <= 1'b0;
      event_on_q    <= 1'b0;
      event_code_q  <= '0;
    end else if (en_event) begin
      event_valid_q <= activate_now || release_now;
      event_on_q    <= activate_now;
      event_code_q  <= activate_now ? fall_code : ceiling_q;
    end
  end

  always_comb begin
    event_out       = '0;
    event_out.valid = event_valid_q;
    event_out.code  = event_on_q ? EV_CEIL_ON : EV_CEIL_OFF;
    event_out.data  = 16'(event_code_q);
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign ceiling     = ceiling_q;
  assign ceil_active = ceil_active_q;
  assign ceil_event  = event_out;

endmodule
