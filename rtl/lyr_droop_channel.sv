// ============================================================================
// lyr_droop_channel.sv : droop detector, hold and ramp of one cluster
// ============================================================================

module lyr_droop_channel
  import lyr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input tmargin_t   tmargin,
    input cfg_droop_t cfg,

    output logic      start,
    output logic      active,
    output logic      stretch,
    output throttle_t level_next,
    output count_t    count,
    output count_t    count_next
);

  localparam int unsigned HOLD_W = 16;
  localparam int unsigned RAMP_W = 16;

  // --------------------------------------------------------------------------
  // Input register and compare
  // --------------------------------------------------------------------------
  tmargin_t               margin_q;
  logic                   active_q;
  logic     [ HOLD_W-1:0] hold_q;
  logic     [TMARGIN_W:0] clear_level;
  logic                   below;
  logic                   clear;
  logic                   hold_done;
  logic                   active_next;
  logic                   finish;

  // Resets to full margin, because the pin is ignored while in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      margin_q <= '1;
    end else begin
      margin_q <= tmargin;
    end
  end

  // The sum is one bit wider than the code, so a sum past 63 is never met
  assign clear_level = {1'b0, cfg.thresh} + {1'b0, cfg.hyst};
  assign below       = (margin_q < cfg.thresh);
  assign clear       = ({1'b0, margin_q} >= clear_level);
  assign hold_done   = (hold_q <= HOLD_W'(1));

  // --------------------------------------------------------------------------
  // Droop state and hold
  // --------------------------------------------------------------------------
  assign start       = !active_q && below;
  assign finish      = active_q && clear && hold_done;
  assign active_next = start || (active_q && !finish);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else begin
      active_q <= active_next;
    end
  end

  // Counts down from DROOP_HOLD taken at the start
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else if (start) begin
      hold_q <= cfg.hold;
    end else if (active_q && (hold_q != '0)) begin
      hold_q <= hold_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Stretch
  // --------------------------------------------------------------------------
  logic stretch_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stretch_q <= 1'b0;
    end else begin
      stretch_q <= active_next && cfg.resp.stretch;
    end
  end

  // --------------------------------------------------------------------------
  // Throttle level and ramp
  // --------------------------------------------------------------------------
  throttle_t              level_q;
  logic      [RAMP_W-1:0] ramp_q;
  logic      [RAMP_W-1:0] ramp_len;
  logic      [RAMP_W-1:0] ramp_next;
  logic                   level_en;

  assign ramp_len = (cfg.ramp == '0) ? RAMP_W'(1) : cfg.ramp;

  always_comb begin
    if (!cfg.resp.throttle) begin
      level_next = '0;
      ramp_next  = '0;
    end else if (active_next) begin
      level_next = cfg.level;
      ramp_next  = '0;
    end else if (finish) begin
      level_next = level_q;
      ramp_next  = ramp_len;
    end else if ((level_q != '0) && (ramp_q <= RAMP_W'(1))) begin
      level_next = level_q - 1'b1;
      ramp_next  = ramp_len;
    end else if (level_q != '0) begin
      level_next = level_q;
      ramp_next  = ramp_q - 1'b1;
    end else begin
      level_next = '0;
      ramp_next  = '0;
    end
  end

  assign level_en = active_q || active_next || (level_q != '0) || (ramp_q != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q <= '0;
      ramp_q  <= '0;
    end else if (level_en) begin
      level_q <= level_next;
      ramp_q  <= ramp_next;
    end
  end

  // --------------------------------------------------------------------------
  // Event count
  // --------------------------------------------------------------------------
  count_t count_q;

  assign count_next = (start && (count_q != '1)) ? count_q + 1'b1 : count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (start) begin
      count_q <= count_next;
    end
  end

  // The overcurrent level is merged in the parent
  logic unused_cfg;
  assign unused_cfg = ^cfg.oc_level;

  assign active = active_q;
  assign stretch = stretch_q;
  assign count = count_q;

endmodule
