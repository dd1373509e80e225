// ============================================================================
// lyr_timebase.sv : microsecond tick, epoch tick and timestamp
// ============================================================================

module lyr_timebase
  import lyr_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
          lyr_cfg_if.timebase  cfg,
          lyr_tick_if.timebase tick
);

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  // The power and limiter sequences need 16 cycles between ticks
  localparam logic [CPU_W:0] CYCLES_MIN = (CPU_W + 1)'(20);
  localparam logic [EPOCH_W:0] EPOCH_MIN = (EPOCH_W + 1)'(10);
  localparam logic [EPOCH_W:0] EPOCH_MAX = (EPOCH_W + 1)'(10000);

  // --------------------------------------------------------------------------
  // Cycle counter
  // --------------------------------------------------------------------------
  // Each count is compared one ahead, with the setting and with its clamp in
  // parallel, so that no clamp or subtraction lies between the late register
  // settings and the wrap, which enables every timestamp bit.
  logic [CPU_W-1:0] cycle_count;
  logic [  CPU_W:0] cycle_ahead;
  logic             us_wrap;

  // A lowered divider must not strand the count above the new limit
  assign cycle_ahead = {1'b0, cycle_count} + (CPU_W + 1)'(1);
  assign us_wrap = (cycle_ahead >= CYCLES_MIN) &&
      (cycle_ahead >= {1'b0, cfg.time_cfg.cycles_per_us});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else if (us_wrap) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_ahead[CPU_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Epoch counter
  // --------------------------------------------------------------------------
  logic [EPOCH_W-1:0] us_count;
  logic [  EPOCH_W:0] us_ahead;
  logic               epoch_full;
  logic               epoch_wrap;

  assign us_ahead = {1'b0, us_count} + (EPOCH_W + 1)'(1);
  assign epoch_full = (us_ahead >= EPOCH_MIN) &&
      ((us_ahead >= {1'b0, cfg.time_cfg.epoch_len_us}) || (us_ahead >= EPOCH_MAX));
  assign epoch_wrap = us_wrap && epoch_full;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count <= '0;
    end else if (epoch_wrap) begin
      us_count <= '0;
    end else if (us_wrap) begin
      us_count <= us_ahead[EPOCH_W-1:0];
    end
  end

  // --------------------------------------------------------------------------
  // Tick outputs
  // --------------------------------------------------------------------------
  logic       us_tick_q;
  logic       epoch_tick_q;
  logic       pair_phase_q;
  timestamp_t timestamp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_tick_q    <= 1'b0;
      epoch_tick_q <= 1'b0;
    end else begin
      us_tick_q    <= us_wrap;
      epoch_tick_q <= epoch_wrap;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pair_phase_q <= 1'b0;
    end else if (epoch_wrap) begin
      pair_phase_q <= ~pair_phase_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timestamp_q <= '0;
    end else if (us_wrap) begin
      timestamp_q <= timestamp_q + timestamp_t'(1);
    end
  end

  assign tick.us_tick    = us_tick_q;
  assign tick.epoch_tick = epoch_tick_q;
  assign tick.pair_phase = pair_phase_q;
  assign tick.timestamp  = timestamp_q;

endmodule
