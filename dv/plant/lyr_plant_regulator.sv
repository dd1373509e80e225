// ============================================================================
// lyr_plant_regulator.sv : rail regulator with slew, load line and ack
// ============================================================================

module lyr_plant_regulator #(
    parameter real LOAD_LINE_OHM = 0.0002,
    parameter int  RAIL          = 0
) (
    input     logic       clk,
    input     logic       cmd_valid,
    input     logic [7:0] vcode,
    input     logic [3:0] slew,
    output    logic       ack,
    input var real        i_load,
    output    real        v_set,
    output    real        v_out
);
  import lyr_plant_pkg::*;

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------
  typedef enum int {
    REG_CMD,
    REG_ACK,
    REG_DROP
  } reg_event_e;

  typedef struct {
    reg_event_e kind;
    longint     cycle;
    int         code;
  } reg_log_t;

  typedef struct {
    int code;
    int slew;
    bit drop;
  } reg_cmd_t;

  localparam real CYCLES_PER_US = 1000.0 / CLK_PERIOD_NS;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int       ack_delay = 20;
  int       drop_ack_count = 0;
  int       extra_delay_next = 0;
  bit       no_ack = 1'b0;
  bit       verbose = 1'b0;
  real      start_volts = vcode_to_volts(0);
  real      volts_base = VCODE_BASE_V;
  real      volts_per_code = VCODE_STEP_V;
  real      load_line_ohm = LOAD_LINE_OHM;

  // Settling time after a command in place of the slew, when settle_cycles
  // is not negative: settle_cycles + settle_per_code per code moved + 0 to
  // settle_jitter cycles, with the output ramped over that time
  int       settle_cycles = -1;
  int       settle_per_code = 0;
  int       settle_jitter = 0;

  // --------------------------------------------------------------------------
  // State and log
  // --------------------------------------------------------------------------
  reg_cmd_t pending                         [$];
  reg_log_t history                         [$];
  reg_cmd_t active;
  real      setpoint = 0.0;
  bit       busy = 1'b0;
  bit       started = 1'b0;
  bit       settled = 1'b0;
  int       wait_left = 0;
  longint   cycle = 0;
  int       cmd_count = 0;
  int       ack_count = 0;
  int       last_ack_code = -1;
  int       settled_code = -1;
  int       settle_left = 0;

  // Volts of a code as the regulator settles on it
  function automatic real target_volts(input int code);
    return volts_base + volts_per_code * code;
  endfunction

  // Force the setpoint, for tests that start the rail elsewhere
  function automatic void set_volts(input real volts);
    setpoint = volts;
    started  = 1'b1;
  endfunction

  function automatic void clear_history();
    history.delete();
  endfunction

  // No command queued or slewing
  function automatic bit idle();
    return !busy && (pending.size() == 0);
  endfunction

  // --------------------------------------------------------------------------
  // Command intake and slew
  // --------------------------------------------------------------------------
  initial begin
    ack   = 1'b0;
    v_set = 0.0;
  end

  always @(posedge clk) begin
    reg_cmd_t incoming;
    real      step;
    real      goal;

    cycle <= cycle + 1;
    ack   <= 1'b0;

    if (!started) begin
      setpoint = start_volts;
      started  = 1'b1;
    end

    // Queue a new command
    if (cmd_valid === 1'b1) begin
      incoming.code = int'(vcode);
      incoming.slew = int'(slew);
      incoming.drop = 1'b0;
      if (no_ack) begin
        incoming.drop = 1'b1;
      end else if (drop_ack_count > 0) begin
        incoming.drop  = 1'b1;
        drop_ack_count = drop_ack_count - 1;
      end
      pending.push_back(incoming);
      history.push_back('{kind: REG_CMD, cycle: cycle, code: incoming.code});
      cmd_count++;
      if (verbose)
        $display(
            "%t rail %0d command code %0d slew %0d", $time, RAIL, incoming.code, incoming.slew
        );
    end

    // Take the next command
    if (!busy && pending.size() > 0) begin
      active           = pending.pop_front();
      busy             = 1'b1;
      settled          = 1'b0;
      wait_left        = ack_delay + extra_delay_next;
      extra_delay_next = 0;
      if (settle_cycles >= 0) begin
        settle_left = settle_cycles + $urandom_range(settle_jitter) + settle_per_code *
                      int'(((target_volts(active.code) > setpoint) ?
                            (target_volts(active.code) - setpoint) :
                            (setpoint - target_volts(active.code))) / volts_per_code + 0.5);
        wait_left   = 0;
      end
    end

    // Slew toward the target, then count out the ack delay
    if (busy) begin
      goal = target_volts(active.code);
      step = (active.slew + 1) * SLEW_V_PER_US_UNIT / CYCLES_PER_US;
      if (!settled && settle_cycles >= 0) begin
        if (settle_left > 1) begin
          setpoint = setpoint + (goal - setpoint) / real'(settle_left);
          settle_left--;
        end else begin
          setpoint     = goal;
          settled      = 1'b1;
          settled_code = active.code;
        end
      end else if (!settled) begin
        if (setpoint < goal - step) setpoint = setpoint + step;
        else if (setpoint > goal + step) setpoint = setpoint - step;
        else begin
          setpoint     = goal;
          settled      = 1'b1;
          settled_code = active.code;
        end
      end else if (wait_left > 0) begin
        wait_left--;
      end else begin
        busy = 1'b0;
        if (active.drop) begin
          history.push_back('{kind: REG_DROP, cycle: cycle, code: active.code});
        end else begin
          ack <= 1'b1;
          ack_count++;
          last_ack_code = active.code;
          history.push_back('{kind: REG_ACK, cycle: cycle, code: active.code});
          if (verbose) $display("%t rail %0d ack code %0d", $time, RAIL, active.code);
        end
      end
    end

    v_set <= setpoint;
  end

  // --------------------------------------------------------------------------
  // Load line
  // --------------------------------------------------------------------------
  always_comb v_out = v_set - load_line_ohm * i_load;

endmodule
