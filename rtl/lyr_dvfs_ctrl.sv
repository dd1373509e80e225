// ============================================================================
// lyr_dvfs_ctrl.sv : enable, quiet period, start-up and safe point
// ============================================================================

module lyr_dvfs_ctrl
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests
    input logic        enable,
    input logic        safe_req,
    input logic        trip,
    input logic        fault_clear,
    input logic        abandon,
    input logic [15:0] quiet_cfg,
    input logic        prescale_tick,
    input logic        ack_any,
    input logic        any_clk_fault,
    input logic        safe_reached,
    input logic        table_write,
    input logic        top_current,

    // Sequencer control
    output logic init,
    output logic init_active,
    output logic off,
    output logic issue_en,
    output logic ack_en,

    // Grant select per clock channel
    output logic [NUM_CLUSTERS-1:0] safe_select,

    // Status
    output logic running,
    output logic safe_active,
    output logic partial_safe,
    output logic quiet,

    // Safe point reports
    output logic       safe_enter,
    output logic       safe_irq,
    output logic       safe_exit,
    output logic [4:0] safe_cause
);

  typedef enum logic [2:0] {
    ST_OFF   = 3'd0,
    ST_QUIET = 3'd1,
    ST_INIT  = 3'd2,
    ST_START = 3'd3,
    ST_RUN   = 3'd4,
    ST_STOP  = 3'd5
  } state_e;

  // Cycles the safe point must hold before it counts as reached. The arbiter
  // answers a change of held codes three cycles later, so a shorter window
  // could accept a rail target that is about to move.
  localparam int unsigned SETTLE_W = 3;
  localparam int unsigned QUIET_W = 17;
  localparam int unsigned CAUSE_STARTUP = 0;
  localparam int unsigned CAUSE_DISABLE = 1;
  localparam int unsigned CAUSE_RETRY = 2;
  localparam int unsigned CAUSE_REQUEST = 3;
  localparam int unsigned CAUSE_TRIP = 4;

  state_e                state_q;
  state_e                state_next;
  logic   [ QUIET_W-1:0] quiet_q;
  logic   [SETTLE_W-1:0] settle_q;
  logic                  settled;
  logic                  retry_safe_q;
  logic                  trip_q;

  // --------------------------------------------------------------------------
  // Settle counter
  // --------------------------------------------------------------------------
  // Counts cycles with the safe point reached in the start-up and stop
  // states, and cycles with a current table top in the init state. The safe
  // point is registered first, which keeps the compares of eight channels off
  // the state machine, and a table write drops that cycle from the count.
  logic                  reached_q;
  logic                  settle_run;
  logic                  settle_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reached_q <= 1'b0;
    end else begin
      reached_q <= safe_reached && !table_write;
    end
  end

  assign settle_run  = ((state_q == ST_INIT) && top_current) ||
                       (((state_q == ST_START) || (state_q == ST_STOP)) && reached_q);
  assign settled = &settle_q;
  assign settle_done = settled && settle_run;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settle_q <= '0;
    end else if (state_next != state_q) begin
      settle_q <= '0;
    end else if (settle_run && !settled) begin
      settle_q <= settle_q + 1'b1;
    end else if (!settle_run) begin
      settle_q <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Quiet timer
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if ((state_q == ST_OFF) && enable) begin
      quiet_q <= QUIET_W'(quiet_cfg) + QUIET_W'(1);
    end else if ((state_q == ST_QUIET) && prescale_tick && (quiet_q != '0)) begin
      quiet_q <= quiet_q - 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // State machine
  // --------------------------------------------------------------------------
  always_comb begin
    state_next = state_q;
    case (state_q)
      ST_OFF: begin
        if (enable) begin
          state_next = ST_QUIET;
        end
      end
      ST_QUIET: begin
        if (!enable) begin
          state_next = ST_OFF;
        end else if ((quiet_q == '0) && !ack_any) begin
          state_next = ST_INIT;
        end
      end
      ST_INIT: begin
        if (!enable) begin
          state_next = ST_OFF;
        end else if (settle_done) begin
          state_next = ST_START;
        end
      end
      ST_START: begin
        if (!enable) begin
          state_next = ST_STOP;
        end else if (settle_done) begin
          state_next = ST_RUN;
        end
      end
      ST_RUN: begin
        if (!enable) begin
          state_next = ST_STOP;
        end
      end
      ST_STOP: begin
        if (settle_done) begin
          state_next = ST_OFF;
        end
      end
      default: begin
        state_next = ST_OFF;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= ST_OFF;
    end else begin
      state_q <= state_next;
    end
  end

  // --------------------------------------------------------------------------
  // Safe point causes
  // --------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retry_safe_q <= 1'b0;
    end else if (abandon) begin
      retry_safe_q <= 1'b1;
    end else if (fault_clear) begin
      retry_safe_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      trip_q <= 1'b0;
    end else if (trip) begin
      trip_q <= 1'b1;
    end
  end

  logic [4:0] cause;
  logic       safe_next;

  always_comb begin
    cause = '0;
    cause[CAUSE_STARTUP] = (state_next == ST_QUIET) || (state_next == ST_INIT) ||
                           (state_next == ST_START);
    cause[CAUSE_DISABLE] = (state_next == ST_STOP) || (state_next == ST_OFF);
    cause[CAUSE_RETRY] = retry_safe_q || abandon;
    cause[CAUSE_REQUEST] = safe_req;
    cause[CAUSE_TRIP] = trip_q || trip;
  end

  assign safe_next = |cause;

  // --------------------------------------------------------------------------
  // Status and reports
  // --------------------------------------------------------------------------
  logic       safe_q;
  logic       running_q;
  logic       partial_q;
  logic       init_q;
  logic       enter_q;
  logic       irq_q;
  logic       exit_q;
  logic [4:0] cause_q;

  // Each clock channel has its own copy of the safe flag to choose its grant,
  // because one flag in front of all eight misses the clock on fanout. The
  // copies are equal by design and kept so that synthesis does not join them.
  (* keep *)
  logic [NUM_CLUSTERS-1:0] select_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      select_q <= '1;
    end else begin
      select_q <= {NUM_CLUSTERS{safe_next}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      safe_q    <= 1'b1;
      running_q <= 1'b0;
      partial_q <= 1'b0;
      init_q    <= 1'b0;
      enter_q   <= 1'b0;
      irq_q     <= 1'b0;
      exit_q    <= 1'b0;
      cause_q   <= '0;
    end else begin
      safe_q    <= safe_next;
      running_q <= (state_next == ST_RUN);
      partial_q <= safe_next && any_clk_fault;
      init_q    <= (state_q == ST_QUIET) && (state_next == ST_INIT);
      enter_q   <= (safe_next && !safe_q) || ((state_q == ST_QUIET) && (state_next == ST_INIT));
      irq_q     <= safe_next && !safe_q && (state_next == ST_RUN);
      exit_q    <= !safe_next && safe_q;
      cause_q   <= cause;
    end
  end

  assign init = init_q;
  assign init_active = (state_q == ST_INIT);
  assign off = (state_q == ST_OFF);
  assign issue_en     = (state_q == ST_START) || (state_q == ST_RUN) ||
                        ((state_q == ST_STOP) && !settle_done);
  assign ack_en = (state_q != ST_QUIET);
  assign running = running_q;
  assign safe_active = safe_q;
  assign safe_select = select_q;
  assign partial_safe = partial_q;
  assign quiet = (state_q == ST_QUIET);
  assign safe_enter = enter_q;
  assign safe_irq = irq_q;
  assign safe_exit = exit_q;
  assign safe_cause = cause_q;

endmodule
