// ============================================================================
// lyr_climb_tick.sv : climber limits and entries sampled at pair tick
// ============================================================================

module lyr_climb_tick
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Pair tick
    input logic first,

    // Settings, tables and limits
    input vf_table_t                          vf,
    input vcode_t                             ll_guard,
    input logic      [             3:0]       delta_code,
    input pwr_t      [ NUM_WINDOWS-1:0]       limit,
    input logic      [ NUM_WINDOWS-1:0][15:0] limit_guard_band,
    input pwr_t                               total_pwr,
    input logic      [NUM_CLUSTERS-1:0]       clk_fault,
    input fcode_t    [NUM_CLUSTERS-1:0]       fcode_held,

    // Values held for the pair
    output logic   [          15:0] limit_room,
    output logic   [          15:0] power_now,
    output fcode_t                  held_top,
    output logic   [VF_ENTRIES-1:0] usable,
    output logic   [  VF_IDX_W-1:0] top_entry,
    output vcode_t                  guard
);

  localparam logic [15:0] SAT16 = 16'hFFFF;

  logic                               en_limits;

  // ==========================================================================
  // Usable entries, sampled at the pair tick
  // ==========================================================================
  logic   [  VF_ENTRIES-1:0]          usable_q;
  logic   [    VF_IDX_W-1:0]          top_entry_q;
  vcode_t                             guard_q;

  // ==========================================================================
  // Values of the pair tick
  // ==========================================================================
  logic   [            15:0]          limit_guard_q;
  logic   [            15:0]          power_now_q;
  fcode_t                             held_top_q;

  logic   [ NUM_WINDOWS-1:0][PWR_W:0] limit_less_guard;
  logic   [ NUM_WINDOWS-1:0][   15:0] room_now;
  logic   [ NUM_WINDOWS-1:0][   15:0] room_q;
  logic   [            15:0]          limit_guard;
  logic                               first_q;
  logic                               en_first;
  logic                               en_room;
  fcode_t                             held_now;
  logic   [       FCODE_W:0]          low_room;
  fcode_t                             low_code;
  fcode_t                             low_code_q;
  fcode_t [NUM_CLUSTERS-1:0]          faulted_held;
  fcode_t [NUM_CLUSTERS-1:0]          faulted_held_q;
  fcode_t                             held_max;
  logic   [  VF_ENTRIES-1:0]          usable_now;
  logic   [    VF_IDX_W-1:0]          top_entry_now;

  always_comb begin
    for (int w = 0; w < NUM_WINDOWS; w++) begin
      limit_less_guard[w] = {1'b0, limit[w]} - (PWR_W + 1)'(limit_guard_band[w]);
      if (limit_less_guard[w][PWR_W]) begin
        room_now[w] = '0;
      end else if (limit_less_guard[w][PWR_W-1:0] > PWR_W'(SAT16)) begin
        room_now[w] = SAT16;
      end else begin
        room_now[w] = limit_less_guard[w][15:0];
      end
    end

    // The smallest room of the three windows, one cycle later
    limit_guard = room_q[0];
    for (int w = 1; w < NUM_WINDOWS; w++) begin
      if (room_q[w] < limit_guard) begin
        limit_guard = room_q[w];
      end
    end

    // The pair's floor leaves room for the perturbation above F_LO, so that a
    // one-code entry 0 cannot hold every cluster without a gap
    low_room = {1'b0, (vf[0].fcode == '0) ? FCODE_W'(1) : vf[0].fcode} + (FCODE_W + 1)'(delta_code);
    low_code = low_room[FCODE_W] ? FCODE_MAX : low_room[FCODE_W-1:0];
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      faulted_held[c] = clk_fault[c] ? fcode_held[c] : '0;
    end

    // The held codes are sampled at the pair tick and their maximum is formed
    // one cycle later, because they arrive late from the DVFS unit
    held_max = max_of_eight(faulted_held_q);
    held_now = (held_max > low_code_q) ? held_max : low_code_q;

    top_entry_now = '0;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      usable_now[i] = ({1'b0, vf[i].vcode} + {1'b0, ll_guard}) <= 9'd255;
      if (usable_now[i]) begin
        top_entry_now = VF_IDX_W'(i);
      end
    end
  end

  assign en_limits = first;
  assign en_first  = first || first_q;
  assign en_room   = first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_q <= 1'b0;
    end else if (en_first) begin
      first_q <= first;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limit_guard_q <= '0;
      held_top_q    <= '0;
    end else if (en_room) begin
      limit_guard_q <= limit_guard;
      held_top_q    <= held_now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      room_q         <= '0;
      power_now_q    <= '0;
      low_code_q     <= '0;
      faulted_held_q <= '0;
      usable_q       <= '0;
      top_entry_q    <= '0;
      guard_q        <= '0;
    end else if (en_limits) begin
      room_q         <= room_now;
      power_now_q    <= (total_pwr > PWR_W'(SAT16)) ? SAT16 : total_pwr[15:0];
      low_code_q     <= low_code;
      faulted_held_q <= faulted_held;
      usable_q       <= usable_now;
      top_entry_q    <= top_entry_now;
      guard_q        <= ll_guard;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign limit_room = limit_guard_q;
  assign power_now  = power_now_q;
  assign held_top   = held_top_q;
  assign usable     = usable_q;
  assign top_entry  = top_entry_q;
  assign guard      = guard_q;

endmodule
