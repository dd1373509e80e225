// ============================================================================
// lyr_plant_clkgen.sv : cluster clock generator with hops and relock
// ============================================================================

module lyr_plant_clkgen #(
    parameter int CLUSTER = 0
) (
    input  logic       clk,
    input  logic [7:0] freq_code,
    input  logic       freq_req,
    output logic       freq_ack,
    output real        f_ghz,
    output int         vco_code
);
  import lyr_plant_pkg::*;

  localparam int MAX_SHIFT = 3;

  typedef enum int {
    CLK_IDLE,
    CLK_HOP,
    CLK_RELOCK,
    CLK_LATE,
    CLK_ACKED
  } clk_state_e;

  typedef enum int {
    CLK_REQ,
    CLK_SWITCH,
    CLK_ACK
  } clk_event_e;

  typedef struct {
    clk_event_e kind;
    longint     cycle;
    int         code;
    int         shift;
    real        ghz;
  } clk_log_t;

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  int               hop_cycles = 4;
  int               lock_cycles = 800;
  // With a minimum set, each hop or relock draws its time from the minimum
  // up to hop_cycles or lock_cycles
  int               hop_cycles_min = -1;
  int               lock_cycles_min = -1;
  int               ack_late_cycles = 0;
  bit               no_ack = 1'b0;
  int               start_vco_code = 128;
  real              start_ghz = fcode_to_ghz(128);
  bit               verbose = 1'b0;

  // --------------------------------------------------------------------------
  // State and log
  // --------------------------------------------------------------------------
  clk_state_e       state = CLK_IDLE;
  clk_log_t         history                       [$];
  bit               started = 1'b0;
  logic             req_seen = 1'b0;
  logic       [7:0] held_code = '0;
  int               wait_left = 0;
  int               target_code = 0;
  int               target_shift = 0;
  longint           cycle = 0;
  int               error_count = 0;
  int               hop_count = 0;
  int               relock_count = 0;
  int               vco = 128;
  real              ghz = 0.0;

  function automatic void report(input string msg);
    error_count++;
    $error("clkgen %0d: %s", CLUSTER, msg);
  endfunction

  // Smallest divider shift that reaches the code, or -1 for a relock
  function automatic int hop_shift(input int vco_now, input int code);
    for (int k = 0; k <= MAX_SHIFT; k++) begin
      if ((vco_now >> k) == code) return k;
    end
    return -1;
  endfunction

  // Put the generator at a known point, for tests that start it elsewhere
  function automatic void set_point(input int vco_value, input int shift);
    vco     = vco_value;
    ghz     = fcode_to_ghz(vco_value) / real'(1 << shift);
    started = 1'b1;
  endfunction

  function automatic void clear_history();
    history.delete();
  endfunction

  // No transfer under way and the acknowledge low
  function automatic bit idle();
    return (state == CLK_IDLE) && (freq_ack !== 1'b1);
  endfunction

  initial begin
    freq_ack = 1'b0;
    f_ghz    = 0.0;
    vco_code = 128;
  end

  // --------------------------------------------------------------------------
  // Handshake and switching
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    logic req_rise;

    cycle <= cycle + 1;

    if (!started) begin
      vco     = start_vco_code;
      ghz     = start_ghz;
      started = 1'b1;
    end

    // Protocol checks
    req_rise = (freq_req === 1'b1) && !req_seen;
    if (req_seen && freq_req === 1'b1 && freq_code !== held_code) begin
      report($sformatf(
             "freq_code moved from %0d to %0d while freq_req is high", held_code, freq_code));
    end
    if (req_rise && freq_ack) begin
      report("freq_req rose while freq_ack is still high");
    end
    req_seen = (freq_req === 1'b1);
    if (req_rise) held_code = freq_code;

    if (req_rise && state != CLK_IDLE && state != CLK_ACKED) begin
      report("freq_req rose while the previous transfer is still in progress");
      state = CLK_IDLE;
    end

    case (state)
      CLK_IDLE: begin
        if (req_rise) begin
          target_code  = int'(freq_code);
          target_shift = hop_shift(vco, target_code);
          history.push_back('{kind: CLK_REQ, cycle: cycle, code: target_code,
                            shift: target_shift, ghz: ghz});
          if (target_shift >= 0) begin
            wait_left = (hop_cycles_min < 0) ? hop_cycles :
                        $urandom_range(hop_cycles, hop_cycles_min);
            state     = CLK_HOP;
            hop_count++;
          end else begin
            wait_left = (lock_cycles_min < 0) ? lock_cycles :
                        $urandom_range(lock_cycles, lock_cycles_min);
            state     = CLK_RELOCK;
            relock_count++;
          end
          if (verbose) begin
            $display("%t cluster %0d request code %0d shift %0d", $time, CLUSTER, target_code,
                     target_shift);
          end
        end
      end

      CLK_HOP, CLK_RELOCK: begin
        if (wait_left > 1) begin
          wait_left--;
        end else begin
          if (state == CLK_HOP) begin
            ghz = fcode_to_ghz(vco) / real'(1 << target_shift);
          end else begin
            vco = target_code;
            ghz = fcode_to_ghz(target_code);
          end
          history.push_back('{kind: CLK_SWITCH, cycle: cycle, code: target_code,
                            shift: target_shift, ghz: ghz});
          wait_left = ack_late_cycles;
          state     = CLK_LATE;
        end
      end

      default: ;
    endcase

    // The ack goes out in the switch cycle unless a late ack is asked for
    case (state)
      CLK_LATE: begin
        if (wait_left > 0) begin
          wait_left--;
        end else if (!no_ack) begin
          freq_ack <= 1'b1;
          history.push_back('{kind: CLK_ACK, cycle: cycle, code: target_code,
                            shift: target_shift, ghz: ghz});
          state = CLK_ACKED;
        end else if (freq_req !== 1'b1) begin
          state = CLK_IDLE;
        end
      end

      CLK_ACKED: begin
        if (freq_req !== 1'b1 && freq_ack === 1'b1) begin
          freq_ack <= 1'b0;
          state = CLK_IDLE;
        end
      end

      default: ;
    endcase

    f_ghz    <= ghz;
    vco_code <= vco;
  end

endmodule
