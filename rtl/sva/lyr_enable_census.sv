// ============================================================================
// lyr_enable_census.sv : flop-cycles with register enables low
// ============================================================================

module lyr_enable_census #(
    parameter string       UNIT  = "unit",
    parameter int unsigned TOTAL = 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  bit              measure_en,
    input  int unsigned     low_now,
    output longint unsigned flop_cycles,
    output longint unsigned flop_cycles_low,
    output longint unsigned measured_cycles
);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flop_cycles     <= 0;
      flop_cycles_low <= 0;
      measured_cycles <= 0;
    end else if (measure_en) begin
      flop_cycles     <= flop_cycles + 64'(TOTAL);
      flop_cycles_low <= flop_cycles_low + 64'(low_now);
      measured_cycles <= measured_cycles + 64'd1;
    end
  end

  final begin
    if (measured_cycles != 0) begin
      $display("METRIC %s_enable_low_pct %0.2f %% target 90", UNIT,
               100.0 * real'(flop_cycles_low) / real'(flop_cycles));
      $display("%s register groups: %0d flops over %0d cycles", UNIT, TOTAL, measured_cycles);
    end
  end

endmodule
