// ============================================================================
// lyr_climb_pair_formal.sv : climber pair entry proof harness
// ============================================================================

module lyr_climb_pair_formal
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned SLOT_W   = 8,
    parameter int unsigned SUM_W    = 28,
    parameter int unsigned HEAD_W   = 34,
    parameter int unsigned SLOT_NEW = 200
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic start,
    input logic abort,
    input logic taken,

    // Budget outcome
    input logic        [             3:0] chosen,
    input logic        [       SUM_W-1:0] chosen_sum,
    input logic signed [      HEAD_W-1:0] headroom,
    input logic                           any_rise,
    input logic        [            19:0] spread_delta,
    input logic        [NUM_CLUSTERS-1:0] parked_now,
    input fcode_t      [NUM_CLUSTERS-1:0] clamp,
    input logic                           effic,
    input logic        [NUM_CLUSTERS-1:0] elastic,
    input cost_t       [NUM_CLUSTERS-1:0] cost,
    input logic        [       PWR_W+1:0] asks,
    input logic                           pass_up,
    input logic signed [       PWR_W+2:0] room,

    // Limits, tables and settings
    input move_t     [NUM_CLUSTERS-1:0] move,
    input fcode_t    [NUM_CLUSTERS-1:0] top,
    input fcode_t    [NUM_CLUSTERS-1:0] f_hi,
    input fcode_t                       f_lo,
    input fcode_t                       held_top,
    input logic      [  VF_ENTRIES-1:0] usable,
    input logic      [    VF_IDX_W-1:0] top_entry,
    input vf_table_t                    vf,
    input logic      [             3:0] delta_code,
    input fcode_t    [NUM_CLUSTERS-1:0] grant
);

  localparam int unsigned SLOT_LAST = 208;

  typedef logic [FCODE_W:0] wide_t;

  // ==========================================================================
  // Reset in the first cycle only
  // ==========================================================================
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    assume (rst_n == started_q);
  end

  // ==========================================================================
  // Schedule of the pair-end computation
  // ==========================================================================
  // Slots 1 to 208 follow the estimates, and the pair starts in slot 208. An
  // abort ends the slots, and a new count starts only once they have ended.
  logic              post_q;
  logic [SLOT_W-1:0] count_q;
  logic              last;
  logic              en_post;

  assign last    = post_q && (count_q == SLOT_W'(SLOT_LAST));
  assign en_post = taken || post_q || abort;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      post_q  <= 1'b0;
      count_q <= '0;
    end else if (en_post) begin
      post_q  <= !abort && (taken || (post_q && !last));
      count_q <= taken ? SLOT_W'(1) : count_q + SLOT_W'(1);
    end
  end

  always_comb begin
    assume (!(taken && post_q));
  end

  // The cycle after a pair start
  logic check_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= last && !start && !abort;
    end
  end

  // ==========================================================================
  // Tables and limits
  // ==========================================================================
  fcode_t [VF_ENTRIES-1:0] fcode;

  for (genvar i = 0; i < VF_ENTRIES; i++) begin : g_fcode
    assign fcode[i] = vf[i].fcode;
  end

  // The facts below are proved on the climber by the tasks of
  // lyr_climb.sby, in the slots and in the cycle after the pair start.
  logic reads;

  assign reads = post_q || check_q;

  // A legal table has non-decreasing codes, and the enable check refuses an
  // entry 0 below SAFE.FCODE, which is never 0. F_LO is then entry 0 itself.
  // Entry 0 under every entry follows from the order and is stated as well,
  // so that the solver needs no chain of compares for an unknown entry.
  always_comb begin
    if (reads) begin
      for (int i = 0; i + 1 < VF_ENTRIES; i++) begin
        assume (fcode[i] <= fcode[i+1]);
        assume (fcode[0] <= fcode[i+1]);
      end
      assume (fcode[0] != '0);
      assume (f_lo == fcode[0]);
    end
  end

  // Usable entries are those whose guarded voltage code fits in 8 bits. With
  // non-decreasing voltage codes they run from entry 0 up to the top entry,
  // and no entry is usable when entry 0 does not fit.
  logic [VF_ENTRIES-1:0] usable_below_top;

  always_comb begin
    for (int i = 0; i < VF_ENTRIES; i++) begin
      usable_below_top[i] = (i <= int'(top_entry));
    end
    assume ((usable == usable_below_top) || ((usable == '0) && (top_entry == '0)));
  end

  // Every cluster top lies under F_HI, and so under the table top
  always_comb begin
    if (reads) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        assume (top[c] <= fcode[top_entry]);
      end
    end
  end

  // The limits are taken in the cycle after the pair tick and the tables
  // change only while the controller is disabled, so every value that the
  // new bases, the entry and the codes read holds from slot 201 to the cycle
  // after the pair start.
  fcode_t [VF_ENTRIES-1:0] fcode_q;
  logic   [VF_ENTRIES-1:0] usable_q;
  logic   [  VF_IDX_W-1:0] top_entry_q;
  fcode_t                  f_lo_q;
  fcode_t                  held_top_q;
  logic                    hold;

  always_ff @(posedge clk) begin
    fcode_q     <= fcode;
    usable_q    <= usable;
    top_entry_q <= top_entry;
    f_lo_q      <= f_lo;
    held_top_q  <= held_top;
  end

  assign hold = check_q || (post_q && (count_q > SLOT_W'(SLOT_NEW + 1)) &&
                            (count_q <= SLOT_W'(SLOT_LAST)));

  always_comb begin
    if (started_q && hold) begin
      assume (fcode == fcode_q);
      assume (usable == usable_q);
      assume (top_entry == top_entry_q);
      assume (f_lo == f_lo_q);
      assume (held_top == held_top_q);
    end
  end

  // ==========================================================================
  // Unit under proof
  // ==========================================================================
  fcode_t [NUM_CLUSTERS-1:0] base;
  fcode_t [NUM_CLUSTERS-1:0] up_next;
  fcode_t [NUM_CLUSTERS-1:0] down_next;
  logic   [    VF_IDX_W-1:0] entry;
  logic   [NUM_CLUSTERS-1:0] parked;
  logic                      budget_cut;
  logic                      half_delta;

  logic [NUM_CLUSTERS-1:0] limited;

  lyr_climb_pair #(
      .SLOT_W  (SLOT_W),
      .SUM_W   (SUM_W),
      .HEAD_W  (HEAD_W),
      .SLOT_NEW(SLOT_NEW)
  ) u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (start),
      .abort       (abort),
      .last        (last),
      .post_on     (post_q),
      .slot        (count_q),
      .chosen      (chosen),
      .chosen_sum  (chosen_sum),
      .headroom    (headroom),
      .any_rise    (any_rise),
      .spread_delta(spread_delta),
      .parked_now  (parked_now),
      .clamp       (clamp),
      .effic       (effic),
      .elastic     (elastic),
      .cost        (cost),
      .asks        (asks),
      .pass_up     (pass_up),
      .room        (room),
      .limited     (limited),
      .move        (move),
      .top         (top),
      .f_hi        (f_hi),
      .f_lo        (f_lo),
      .held_top    (held_top),
      .usable      (usable),
      .top_entry   (top_entry),
      .vf          (vf),
      .delta_code  (delta_code),
      .grant       (grant),
      .base        (base),
      .up_next     (up_next),
      .down_next   (down_next),
      .entry       (entry),
      .parked      (parked),
      .budget_cut  (budget_cut),
      .half_delta  (half_delta)
  );

  // ==========================================================================
  // Reference entry
  // ==========================================================================
  // Highest of the base codes and the pair floor
  function automatic fcode_t pair_high(input fcode_t [NUM_CLUSTERS-1:0] codes,
                                       input fcode_t floor);
    fcode_t high;
    high = floor;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (codes[c] > high) begin
        high = codes[c];
      end
    end
    return high;
  endfunction

  // Lowest usable entry whose fcode reaches the code, else the top entry
  function automatic logic [VF_IDX_W-1:0] entry_for(input fcode_t code);
    logic [VF_IDX_W-1:0] index;
    logic                found;
    index = top_entry;
    found = 1'b0;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      if (!found && usable[i] && (fcode[i] >= code)) begin
        index = VF_IDX_W'(i);
        found = 1'b1;
      end
    end
    return index;
  endfunction

  function automatic wide_t entry_low(input logic [VF_IDX_W-1:0] e);
    return (e == '0) ? wide_t'(f_lo) : wide_t'(fcode[e-VF_IDX_W'(1)]) + wide_t'(1);
  endfunction

  // Both codes of every cluster at or below the entry top, and at or above
  // the entry's lowest code for a cluster whose base lies in the entry
  function automatic logic codes_inside(input fcode_t [NUM_CLUSTERS-1:0] codes_base,
                                        input fcode_t [NUM_CLUSTERS-1:0] codes_up,
                                        input fcode_t [NUM_CLUSTERS-1:0] codes_down,
                                        input wide_t top_code, input wide_t low_code);
    logic all_inside;
    all_inside = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if ((wide_t'(codes_up[c]) > top_code) || (wide_t'(codes_down[c]) > top_code)) begin
        all_inside = 1'b0;
      end
      if ((wide_t'(codes_base[c]) >= low_code) &&
          ((wide_t'(codes_up[c]) < low_code) || (wide_t'(codes_down[c]) < low_code))) begin
        all_inside = 1'b0;
      end
    end
    return all_inside;
  endfunction

  // Entry of the pair that has started, and edges of the entry in the stages
  logic [VF_IDX_W-1:0] pair_entry;
  wide_t               pair_top;
  wide_t               pair_low;
  wide_t               stage_top;
  wide_t               stage_low;
  fcode_t              table_top;

  assign pair_entry = entry_for(pair_high(base, held_top));
  assign pair_top   = wide_t'(fcode[pair_entry]);
  assign pair_low   = entry_low(pair_entry);
  assign stage_top  = wide_t'(fcode[u_pair.entry_next_q]);
  assign stage_low  = entry_low(u_pair.entry_next_q);
  assign table_top  = fcode[top_entry];

  // ==========================================================================
  // Stage helpers
  // ==========================================================================
  // Each stage register holds the value of its slot from the slot after it
  // to the cycle after the pair start, and is tied to the stage before it.
  logic after_base;
  logic after_top;
  logic after_entry;
  logic after_edges;
  logic after_codes;

  function automatic logic after_slot(input int unsigned k);
    return check_q || (post_q && (count_q > SLOT_W'(k)) && (count_q <= SLOT_W'(SLOT_LAST)));
  endfunction

  assign after_base  = after_slot(SLOT_NEW + 1);
  assign after_top   = after_slot(SLOT_NEW + 2);
  assign after_entry = after_slot(SLOT_NEW + 3);
  assign after_edges = after_slot(SLOT_NEW + 4);
  assign after_codes = after_slot(SLOT_NEW + 5);

`ifdef CHECK_PAIR_IN_ENTRY
`define PAIR_HELPERS
`endif
`ifdef CHECK_PAIR_ENTRY
`define PAIR_HELPERS
`endif

`ifdef PAIR_HELPERS
  h_count_range :
  assert property (@(posedge clk)
      !rst_n || !post_q || ((count_q != '0) && (count_q <= SLOT_W'(SLOT_LAST))));

  h_check_after_slots :
  assert property (@(posedge clk) !rst_n || !(check_q && post_q));

  h_pair_start :
  assert property (@(posedge clk)
      !rst_n || !check_q || ((base == u_pair.base_next_q) && (entry == u_pair.entry_next_q)));

  h_base_under_top :
  assert property (@(posedge clk)
      !rst_n || !after_base || (pair_high(u_pair.base_next_q, '0) <= table_top));

  h_top :
  assert property (@(posedge clk)
      !rst_n || !after_top || (u_pair.top_next_q == pair_high(u_pair.base_next_q, held_top)));

  h_entry :
  assert property (@(posedge clk)
      !rst_n || !after_entry || (u_pair.entry_next_q == entry_for(u_pair.top_next_q)));
`endif

  // The code stages, needed by the code property alone
`ifdef CHECK_PAIR_IN_ENTRY
  // The entry reaches the highest code unless it is the top entry, and the
  // entry below it does not
  h_entry_reach :
  assert property (@(posedge clk)
      !rst_n || !after_entry ||
      (wide_t'(u_pair.top_next_q) <= stage_top) || (u_pair.entry_next_q == top_entry));

  h_entry_lowest :
  assert property (@(posedge clk)
      !rst_n || !after_entry || (u_pair.entry_next_q == '0) ||
      (fcode[u_pair.entry_next_q-VF_IDX_W'(1)] < u_pair.top_next_q));

  h_bases_reach :
  assert property (@(posedge clk)
      !rst_n || !after_entry ||
      (wide_t'(pair_high(u_pair.base_next_q, '0)) <= stage_top));

  h_edges :
  assert property (@(posedge clk)
      !rst_n || !after_edges ||
      ((wide_t'(u_pair.next_top_q) == stage_top) && (wide_t'(u_pair.next_low_q) == stage_low)));

  h_codes :
  assert property (@(posedge clk)
      !rst_n || !after_codes ||
      codes_inside(u_pair.base_next_q, up_next, down_next, stage_top, stage_low));
`endif

  // ==========================================================================
  // Properties
  // ==========================================================================
`ifdef CHECK_PAIR_IN_ENTRY
  p_pair_in_entry :
  assert property (@(posedge clk)
      !rst_n || !check_q || codes_inside(base, up_next, down_next, pair_top, pair_low));
`endif

`ifdef CHECK_PAIR_ENTRY
  p_pair_entry :
  assert property (@(posedge clk) !rst_n || !check_q || (entry == pair_entry));
`endif

`ifdef CHECK_PAIR_STATE
  // The pair state changes only at the edge after a pair start, a start or
  // an abort, and the next codes only at the edge after their slot
  logic                      rst_q;
  logic                      en_pair_q;
  logic                      en_codes_q;
  fcode_t [NUM_CLUSTERS-1:0] base_q;
  fcode_t [NUM_CLUSTERS-1:0] up_q;
  fcode_t [NUM_CLUSTERS-1:0] down_q;
  logic   [    VF_IDX_W-1:0] entry_q;

  always_ff @(posedge clk) begin
    rst_q      <= rst_n;
    en_pair_q  <= last || start || abort;
    en_codes_q <= post_q && (count_q == SLOT_W'(SLOT_NEW + 5));
    base_q     <= base;
    up_q       <= up_next;
    down_q     <= down_next;
    entry_q    <= entry;
  end

  p_pair_state :
  assert property (@(posedge clk)
      !rst_n || !rst_q ||
      ((en_pair_q || ((base == base_q) && (entry == entry_q))) &&
       (en_codes_q || ((up_next == up_q) && (down_next == down_q)))));
`endif

`ifdef COVER_PAIR_START
  // A pair above entry 0 whose cluster 0 lies in the entry with two codes,
  // so that the antecedent of both properties is reached with every clamp
  // of the codes in play
  c_pair_start :
  cover property (@(posedge clk)
      rst_n && check_q && (entry != '0) && (wide_t'(base[0]) >= pair_low) &&
      (up_next[0] != down_next[0]));
`endif

endmodule
