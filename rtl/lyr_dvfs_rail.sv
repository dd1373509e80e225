// ============================================================================
// lyr_dvfs_rail.sv : regulator command controller of one rail
// ============================================================================

module lyr_dvfs_rail
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sequencer control
    input logic init,
    input logic issue_en,
    input logic ack_en,
    input logic safe_active,
    input logic fault_clear,
    input logic prescale_tick,

    // Target and lowering permission
    input vcode_t target,
    input logic   lower_ok,

    // Configuration
    input slew_t               slew,
    input logic  [       15:0] tmo_base,
    input logic  [        7:0] tmo_code,
    input logic  [RETRY_W-1:0] retries,
    input logic  [       15:0] drain,

    // Regulator
    output logic   reg_cmd_valid,
    output vcode_t reg_vcode,
    output slew_t  reg_slew,
    input  logic   reg_ack,

    // State
    output vcode_t vcode_ack,
    output vcode_t vcode_out,
    output vcode_t floor_code,
    output logic   busy,
    output logic   fault,
    output logic   lower_pending,

    // Pulses
    output logic retry_pulse,
    output logic fault_pulse,
    output logic abandon_pulse,
    output logic unexp_pulse
);

  localparam int unsigned TMO_W = 18;
  localparam int unsigned DRAIN_W = 17;

  typedef logic [TMO_W-1:0] tmo_t;
  typedef logic [DRAIN_W-1:0] drain_t;

  // --------------------------------------------------------------------------
  // Rail state
  // --------------------------------------------------------------------------
  vcode_t                   ack_code_q;
  vcode_t                   out_code_q;
  slew_t                    slew_q;
  logic                     in_flight_q;
  logic   [ISSUE_CNT_W-1:0] issued_q;
  logic   [    RETRY_W-1:0] retry_q;
  logic                     in_safe_q;
  logic                     fault_q;
  logic                     cmd_q;
  logic   [           11:0] part_low_q;
  logic   [           11:0] part_high_q;
  logic                     tmo_load_q;
  tmo_t                     tmo_q;
  drain_t                   drain_q;

  // --------------------------------------------------------------------------
  // Issue decision
  // --------------------------------------------------------------------------
  logic                     can_issue;
  logic                     raise;
  logic                     lower;
  logic                     issue;

  assign can_issue     = issue_en && !in_flight_q && (issued_q == '0) && !fault_q;
  assign raise         = target > ack_code_q;
  assign lower         = target < ack_code_q;
  assign issue         = can_issue && (raise || (lower && lower_ok));
  assign lower_pending = can_issue && lower;

  // --------------------------------------------------------------------------
  // Acknowledge, timeout and retry
  // --------------------------------------------------------------------------
  logic take_ack;
  logic unexpected;
  logic answer;
  logic expire;
  logic retry;
  logic abandon;

  assign take_ack   = ack_en && reg_ack;
  assign unexpected = take_ack && (issued_q == '0);
  assign answer     = take_ack && (issued_q != '0);
  assign expire     = in_flight_q && !tmo_load_q && (tmo_q == '0) && !answer;
  assign retry      = expire && (retry_q < retries);
  assign abandon    = expire && !retry;

  // --------------------------------------------------------------------------
  // Command registers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_q <= 1'b0;
    end else begin
      cmd_q <= issue || retry;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_code_q <= '0;
      slew_q     <= '0;
    end else if (issue) begin
      out_code_q <= target;
      slew_q     <= slew;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_flight_q <= 1'b0;
      retry_q     <= '0;
      in_safe_q   <= 1'b0;
    end else if (init) begin
      in_flight_q <= 1'b0;
      retry_q     <= '0;
    end else if (issue) begin
      in_flight_q <= 1'b1;
      retry_q     <= '0;
      in_safe_q   <= safe_active;
    end else if (answer || abandon) begin
      in_flight_q <= 1'b0;
    end else if (retry) begin
      retry_q <= retry_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ack_code_q <= '0;
    end else if (init) begin
      ack_code_q <= '0;
    end else if (answer && in_flight_q) begin
      ack_code_q <= out_code_q;
    end else if (abandon && (out_code_q < ack_code_q)) begin
      ack_code_q <= out_code_q;
    end
  end

  // --------------------------------------------------------------------------
  // Unanswered issues and drain timer
  // --------------------------------------------------------------------------
  // An issue counts at the end of its cycle on the pins, so an acknowledge in
  // that cycle cannot answer it. Only a retry's pin cycle can meet an answer.
  // The drain timer counts prescaler ticks from DRAIN + 1, so it never ends
  // before 16 x DRAIN cycles. It holds while a command is in flight, so after
  // an abandonment the rail still waits a full drain time for late answers
  // and for the safe target, under the DRAIN loaded at the last issue.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_q <= '0;
    end else if (init) begin
      issued_q <= '0;
    end else if (cmd_q || answer) begin
      issued_q <= issued_q + ISSUE_CNT_W'(cmd_q) - ISSUE_CNT_W'(answer);
    end else if (!in_flight_q && (drain_q == '0)) begin
      issued_q <= '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (init) begin
      drain_q <= '0;
    end else if (issue || retry || take_ack) begin
      drain_q <= drain_t'(drain) + drain_t'(1);
    end else if (prescale_tick && !in_flight_q && (drain_q != '0)) begin
      drain_q <= drain_q - drain_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Timeout
  // --------------------------------------------------------------------------
  // The code distance is multiplied by the two digits of TMO_CODE in the
  // issue cycle, and the partial products are added to the base in the next,
  // which delays the start of the count by one cycle. The products are read
  // only after an issue and no new one comes while a command is open, so they
  // are loaded whenever the rail could move. A lowering that waits for the
  // clusters then keeps its check off this path.
  logic [VCODE_W-1:0] distance;
  logic               product_load;

  assign distance     = raise ? (target - ack_code_q) : (ack_code_q - target);
  assign product_load = can_issue && (raise || lower);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      part_low_q  <= '0;
      part_high_q <= '0;
    end else if (product_load) begin
      part_low_q  <= 12'(distance) * 12'(tmo_code[3:0]);
      part_high_q <= 12'(distance) * 12'(tmo_code[7:4]);
    end
  end

  tmo_t tmo_load_value;

  assign tmo_load_value = tmo_t'(tmo_base) + tmo_t'(part_low_q) + (tmo_t'(part_high_q) << 4) +
                          tmo_t'(1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tmo_load_q <= 1'b0;
      tmo_q      <= '0;
    end else if (init) begin
      tmo_load_q <= 1'b0;
      tmo_q      <= '0;
    end else if (issue) begin
      tmo_load_q <= 1'b1;
    end else if (tmo_load_q || retry) begin
      tmo_load_q <= 1'b0;
      tmo_q      <= tmo_load_value;
    end else if (in_flight_q && prescale_tick && (tmo_q != '0)) begin
      tmo_q <= tmo_q - tmo_t'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Final fault
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_q <= 1'b0;
    end else if (abandon && in_safe_q) begin
      fault_q <= 1'b1;
    end else if (fault_clear) begin
      fault_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Pulses
  // --------------------------------------------------------------------------
  logic retry_pulse_q;
  logic fault_pulse_q;
  logic abandon_pulse_q;
  logic unexp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_pulse_q   <= 1'b0;
      fault_pulse_q   <= 1'b0;
      abandon_pulse_q <= 1'b0;
      unexp_q         <= 1'b0;
    end else begin
      retry_pulse_q   <= retry;
      fault_pulse_q   <= abandon && in_safe_q;
      abandon_pulse_q <= abandon && !in_safe_q;
      unexp_q         <= unexpected;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign reg_cmd_valid = cmd_q;
  assign reg_vcode     = out_code_q;
  assign reg_slew      = slew_q;
  assign vcode_ack     = ack_code_q;
  assign vcode_out     = out_code_q;
  assign floor_code    = (in_flight_q && (out_code_q < ack_code_q)) ? out_code_q : ack_code_q;
  assign busy          = in_flight_q;
  assign fault         = fault_q;
  assign retry_pulse   = retry_pulse_q;
  assign fault_pulse   = fault_pulse_q;
  assign abandon_pulse = abandon_pulse_q;
  assign unexp_pulse   = unexp_q;

endmodule
