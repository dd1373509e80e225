// ============================================================================
// lyr_timebase_sva.sv : timebase period and epoch checks
// ============================================================================

module lyr_timebase_sva
  import lyr_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic       [  CPU_W-1:0] cycles_per_us_cfg,
    input logic       [EPOCH_W-1:0] epoch_len_us_cfg,
    input logic                     us_tick,
    input logic                     epoch_tick,
    input logic                     pair_phase,
    input timestamp_t               timestamp
);

  // --------------------------------------------------------------------------
  // Expected period and epoch length
  // --------------------------------------------------------------------------
  int unsigned expect_cycles;
  int unsigned expect_us;

  always_comb begin
    expect_cycles = (cycles_per_us_cfg < 20) ? 20 : int'(cycles_per_us_cfg);
    if (epoch_len_us_cfg < 10) begin
      expect_us = 10;
    end else if (epoch_len_us_cfg > 10000) begin
      expect_us = 10000;
    end else begin
      expect_us = int'(epoch_len_us_cfg);
    end
  end

  // --------------------------------------------------------------------------
  // Observed period and epoch length
  // --------------------------------------------------------------------------
  // A window that saw a configuration change is not checked, because the new
  // value applies from whichever count is running when it arrives. The
  // references are taken again in the first cycle out of reset, because the
  // value sampled at the reset edge is the one the reset clears.
  int unsigned               cycles_seen;
  int unsigned               us_seen;
  logic        [  CPU_W-1:0] cycles_ref;
  logic        [EPOCH_W-1:0] epoch_ref;
  logic                      cycles_dirty;
  logic                      epoch_dirty;
  logic                      started;
  timestamp_t                timestamp_prev;
  logic                      pair_phase_prev;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycles_seen  <= 0;
      cycles_ref   <= cycles_per_us_cfg;
      cycles_dirty <= 1'b0;
    end else if (us_tick) begin
      cycles_seen  <= 1;
      cycles_ref   <= cycles_per_us_cfg;
      cycles_dirty <= 1'b0;
    end else if (!started) begin
      cycles_seen  <= cycles_seen + 1;
      cycles_ref   <= cycles_per_us_cfg;
      cycles_dirty <= 1'b0;
    end else begin
      cycles_seen  <= cycles_seen + 1;
      cycles_dirty <= cycles_dirty || (cycles_per_us_cfg != cycles_ref);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      us_seen     <= 0;
      epoch_ref   <= epoch_len_us_cfg;
      epoch_dirty <= 1'b0;
    end else if (epoch_tick) begin
      us_seen     <= 0;
      epoch_ref   <= epoch_len_us_cfg;
      epoch_dirty <= 1'b0;
    end else if (!started) begin
      epoch_ref   <= epoch_len_us_cfg;
      epoch_dirty <= 1'b0;
    end else begin
      if (us_tick) begin
        us_seen <= us_seen + 1;
      end
      epoch_dirty <= epoch_dirty || (epoch_len_us_cfg != epoch_ref);
    end
  end

  lyr_sva_past u_past (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(started)
  );

  always_ff @(posedge clk) begin
    timestamp_prev  <= timestamp;
    pair_phase_prev <= pair_phase;
  end

  // --------------------------------------------------------------------------
  // Values in the first cycle after reset
  // --------------------------------------------------------------------------
  a_reset_values :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rst_n && !started) |-> (!us_tick && !epoch_tick && !pair_phase && (timestamp == '0)))
  else $error("tick outputs not at their reset values");

  // --------------------------------------------------------------------------
  // Microsecond tick
  // --------------------------------------------------------------------------
  a_us_period :
  assert property (@(posedge clk) disable iff (!rst_n)
    (us_tick && !cycles_dirty && (cycles_per_us_cfg == cycles_ref))
      |-> (cycles_seen == expect_cycles))
  else
    $error(
        "us_tick after %0d cycles, expected %0d", $sampled(cycles_seen), $sampled(expect_cycles)
    );

  a_us_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!cycles_dirty && (cycles_per_us_cfg == cycles_ref)) |-> (cycles_seen <= expect_cycles))
  else $error("us_tick missing after %0d cycles", $sampled(cycles_seen));

  a_timestamp_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (started && us_tick) |-> (timestamp == timestamp_prev + 1))
  else $error("timestamp did not step by one at a us_tick");

  a_timestamp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    (started && !us_tick) |-> (timestamp == timestamp_prev))
  else $error("timestamp moved outside a us_tick");

  // --------------------------------------------------------------------------
  // Epoch tick
  // --------------------------------------------------------------------------
  a_epoch_on_us :
  assert property (@(posedge clk) disable iff (!rst_n) epoch_tick |-> us_tick)
  else $error("epoch_tick without us_tick");

  a_epoch_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    (us_tick && !epoch_dirty && (epoch_len_us_cfg == epoch_ref))
      |-> (epoch_tick == (us_seen + 1 == expect_us)))
  else $error("epoch_tick after %0d us, expected %0d", $sampled(us_seen) + 1, $sampled(expect_us));

  a_phase_toggle :
  assert property (@(posedge clk) disable iff (!rst_n)
    started |-> (pair_phase == (epoch_tick ? !pair_phase_prev : pair_phase_prev)))
  else $error("pair_phase did not toggle exactly at an epoch_tick");

  // --------------------------------------------------------------------------
  // Coverage
  // --------------------------------------------------------------------------
  c_short_divider :
  cover property (@(posedge clk) disable iff (!rst_n) us_tick && (cycles_per_us_cfg < 20));

endmodule

bind lyr_timebase lyr_timebase_sva u_timebase_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .cycles_per_us_cfg(cfg.time_cfg.cycles_per_us),
    .epoch_len_us_cfg (cfg.time_cfg.epoch_len_us),
    .us_tick          (tick.us_tick),
    .epoch_tick       (tick.epoch_tick),
    .pair_phase       (tick.pair_phase),
    .timestamp        (tick.timestamp)
);
