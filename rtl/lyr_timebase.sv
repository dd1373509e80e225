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
  localparam logic [CPU_W-1:0] CYCLES_MIN = CPU_W'(20);
  localparam logic [EPOCH_W-1:0] EPOCH_MIN = EPOCH_W'(10);
  localparam logic [EPOCH_W-1:0] EPOCH_MAX = EPOCH_W'(10000);

  logic [  CPU_W-1:0] cycles_per_us;
  logic [  CPU_W-1:0] cycle_last;
  logic [EPOCH_W-1:0] epoch_len;
  logic [EPOCH_W-1:0] epoch_last;

  assign cycles_per_us = (cfg.time_cfg.cycles_per_us < CYCLES_MIN) ? CYCLES_MIN
                                                                   : cfg.time_cfg.cycles_per_us;
  assign cycle_last = cycles_per_us - CPU_W'(1);

  always_comb begin
    if (cfg.time_cfg.epoch_len_us < EPOCH_MIN) begin
      epoch_len = EPOCH_MIN;
    end else if (cfg.time_cfg.epoch_len_us > EPOCH_MAX) begin
      epoch_len = EPOCH_MAX;
    end else begin
      epoch_len = cfg.time_cfg.epoch_len_us;
    end
  end

  assign epoch_last = epoch_len - EPOCH_W'(1);

  // --------------------------------------------------------------------------
  // Cycle counter
  // --------------------------------------------------------------------------
  logic [CPU_W-1:0] cycle_count;
  logic             us_wrap;

  // A lowered divider must not strand the count above the new limit
  assign us_wrap = (cycle_count >= cycle_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else if (us_wrap) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + CPU_W'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Epoch counter
  // --------------------------------------------------------------------------
  logic [EPOCH_W-1:0] us_count;
  logic               epoch_wrap;

  assign epoch_wrap = us_wrap && (us_count >= epoch_last);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_count <= '0;
    end else if (epoch_wrap) begin
      us_count <= '0;
    end else if (us_wrap) begin
      us_count <= us_count + EPOCH_W'(1);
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
