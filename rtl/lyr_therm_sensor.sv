// ============================================================================
// lyr_therm_sensor.sv : sensor capture, staleness and trip count
// ============================================================================

module lyr_therm_sensor
  import lyr_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        valid,
    input temp_t       code,
    input logic        us_tick,
    input logic  [7:0] stale_us,
    input temp_t       trip_code,
    input logic  [3:0] trip_count,
    input logic        in_zone,

    output temp_t value,
    output logic  stale,
    output logic  trip_hit
);

  localparam int unsigned AGE_W = 8;
  localparam int unsigned RUN_W = 4;

  // --------------------------------------------------------------------------
  // Capture
  // --------------------------------------------------------------------------
  temp_t code_q;
  logic  sample_q;
  logic  was_stale_q;
  logic  stale_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q      <= '0;
      was_stale_q <= 1'b1;
    end else if (valid) begin
      code_q      <= code;
      was_stale_q <= stale_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sample_q <= 1'b0;
    end else begin
      sample_q <= valid;
    end
  end

  // --------------------------------------------------------------------------
  // Age and staleness
  // --------------------------------------------------------------------------
  logic [AGE_W-1:0] age_q;
  logic [AGE_W-1:0] stale_limit;
  logic             stale_set;

  assign stale_limit = (stale_us == '0) ? AGE_W'(1) : stale_us;
  assign stale_set   = !stale_q && us_tick && !valid && (age_q >= stale_limit - 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else if (valid) begin
      age_q <= '0;
    end else if (us_tick && !stale_q && (age_q != '1)) begin
      age_q <= age_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale_q <= 1'b1;
    end else if (valid) begin
      stale_q <= 1'b0;
    end else if (stale_set) begin
      stale_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Trip run length
  // --------------------------------------------------------------------------
  // A sample taken while stale starts a new run, so staleness between two
  // samples needs no clear of its own.
  logic [RUN_W-1:0] run_q;
  logic [RUN_W-1:0] run_next;
  logic [RUN_W-1:0] run_inc;
  logic [RUN_W-1:0] run_limit;
  logic             run_reach;
  logic             hot;

  assign hot       = in_zone && (code_q >= trip_code);
  assign run_inc   = (run_q != '1) ? run_q + 1'b1 : run_q;
  assign run_limit = (trip_count == '0) ? RUN_W'(1) : trip_count;

  always_comb begin
    if (!hot) begin
      run_next = '0;
    end else if (was_stale_q) begin
      run_next = RUN_W'(1);
    end else begin
      run_next = run_inc;
    end
  end

  // Limit check beside the code compare, so only an AND follows the compare
  assign run_reach = was_stale_q ? (run_limit == RUN_W'(1)) : (run_inc >= run_limit);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      run_q <= '0;
    end else if (sample_q) begin
      run_q <= run_next;
    end
  end

  assign value    = code_q;
  assign stale    = stale_q;
  assign trip_hit = sample_q && hot && run_reach;

endmodule
