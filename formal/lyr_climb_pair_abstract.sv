// ============================================================================
// lyr_climb_pair_abstract.sv : pair stage reduced to its proved facts
// ============================================================================

module lyr_climb_pair
  import lyr_pkg::*;
  import lyr_climb_pkg::*;
#(
    parameter int unsigned SLOT_W = 8,
    parameter int unsigned SUM_W = 28,
    parameter int unsigned HEAD_W = 34,
    parameter int unsigned SLOT_NEW = 200
) (
    input logic clk,
    input logic rst_n,

    // Schedule
    input logic              start,
    input logic              abort,
    input logic              last,
    input logic              post_on,
    input logic [SLOT_W-1:0] slot,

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
    output logic       [NUM_CLUSTERS-1:0] limited,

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
    input fcode_t    [NUM_CLUSTERS-1:0] grant,

    // Pair state
    output fcode_t [NUM_CLUSTERS-1:0] base,
    output fcode_t [NUM_CLUSTERS-1:0] up_next,
    output fcode_t [NUM_CLUSTERS-1:0] down_next,
    output logic   [    VF_IDX_W-1:0] entry,
    output logic   [NUM_CLUSTERS-1:0] parked,
    output logic                      budget_cut,
    output logic                      half_delta
);

  typedef logic [FCODE_W:0] wide_t;

  localparam logic [SLOT_W-1:0] SLOT_CODES = SLOT_W'(SLOT_NEW + 5);

  // ==========================================================================
  // Free outputs
  // ==========================================================================
  // Taken from inputs of the harness, because an undriven variable is
  // elaborated as a constant
  assign base       = lyr_climb_formal.pair_base;
  assign up_next    = lyr_climb_formal.pair_up;
  assign down_next  = lyr_climb_formal.pair_down;
  assign entry      = lyr_climb_formal.pair_entry;
  assign parked     = lyr_climb_formal.pair_parked;
  assign limited    = lyr_climb_formal.pair_limited;
  assign budget_cut = lyr_climb_formal.pair_cut;
  assign half_delta = lyr_climb_formal.pair_half;

  // ==========================================================================
  // Facts of lyr_climb_pair
  // ==========================================================================
  // The base codes and the entry change only at the edge after a pair start,
  // a start or an abort, and the next codes only at the edge after slot 205,
  // as pair_state proves. In the cycle after a pair start every code lies in
  // the entry, as pair_in_entry and pair_entry prove, with F_LO at entry 0.
  // Only the request proof takes these facts. The facts that the pair proofs
  // assume are proved with the outputs left free, so the reasoning is not
  // circular.
`ifdef PAIR_FACTS
  logic                      rst_q;
  logic                      en_pair_q;
  logic                      en_codes_q;
  logic                      check_q;
  fcode_t [NUM_CLUSTERS-1:0] base_q;
  fcode_t [NUM_CLUSTERS-1:0] up_q;
  fcode_t [NUM_CLUSTERS-1:0] down_q;
  logic   [    VF_IDX_W-1:0] entry_q;

  always_ff @(posedge clk) begin
    rst_q      <= rst_n;
    en_pair_q  <= last || start || abort;
    en_codes_q <= post_on && (slot == SLOT_CODES);
    check_q    <= rst_n && last && !start && !abort;
    base_q     <= base;
    up_q       <= up_next;
    down_q     <= down_next;
    entry_q    <= entry;
  end

  wide_t entry_top;
  wide_t entry_low;

  assign entry_top = wide_t'(vf[entry].fcode);
  assign entry_low = (entry == '0) ? wide_t'(vf[0].fcode) :
                     wide_t'(vf[entry-VF_IDX_W'(1)].fcode) + wide_t'(1);

  always_comb begin
    if (rst_n && rst_q && !en_pair_q) begin
      assume (base == base_q);
      assume (entry == entry_q);
    end
    if (rst_n && rst_q && !en_codes_q) begin
      assume (up_next == up_q);
      assume (down_next == down_q);
    end
    if (rst_n && check_q) begin
      for (int c = 0; c < NUM_CLUSTERS; c++) begin
        assume (wide_t'(up_next[c]) <= entry_top);
        assume (wide_t'(down_next[c]) <= entry_top);
        if (wide_t'(base[c]) >= entry_low) begin
          assume (wide_t'(up_next[c]) >= entry_low);
          assume (wide_t'(down_next[c]) >= entry_low);
        end
      end
    end
  end

`endif

  logic unused_inputs;
  assign unused_inputs = ^{chosen, chosen_sum, headroom, any_rise, spread_delta, parked_now,
                           clamp, move, top, f_hi, f_lo, held_top, usable, top_entry,
                           delta_code, grant, effic, elastic, cost, asks, pass_up, room};

endmodule
