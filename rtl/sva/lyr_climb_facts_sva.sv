// ============================================================================
// lyr_climb_facts_sva.sv : climber facts behind the pair proofs
// ============================================================================

module lyr_climb_facts_sva
  import lyr_pkg::*;
#(
    parameter int unsigned SLOT_W   = 8,
    parameter int unsigned SLOT_NEW = 200
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         enable,
    input vf_table_t                    vf,
    input logic                         taken,
    input logic                         post_on,
    input logic      [      SLOT_W-1:0] slot,
    input logic                         last,
    input logic                         start,
    input logic                         stop,
    input fcode_t                       f_lo,
    input fcode_t    [NUM_CLUSTERS-1:0] top,
    input logic      [  VF_ENTRIES-1:0] usable,
    input logic      [    VF_IDX_W-1:0] top_entry,
    input fcode_t                       held_top,
    input fcode_t    [NUM_CLUSTERS-1:0] base,
    input logic      [    VF_IDX_W-1:0] entry,
    input fcode_t    [NUM_CLUSTERS-1:0] up_next,
    input fcode_t    [NUM_CLUSTERS-1:0] down_next
);

  // verilog_format: off
  localparam logic [SLOT_W-1:0] SLOT_BASE  = SLOT_W'(SLOT_NEW + 1);
  localparam logic [SLOT_W-1:0] SLOT_CODES = SLOT_W'(SLOT_NEW + 5);
  // verilog_format: on

  // ==========================================================================
  // Table and pair reads
  // ==========================================================================
  logic                    legal;
  logic [VF_ENTRIES-1:0]   usable_run;
  logic                    usable_ok;
  logic                    tops_ok;
  logic                    check_q;
  logic                    reads;
  logic                    hold;

  always_comb begin
    legal = (vf[0].fcode != '0);
    for (int i = 0; i + 1 < VF_ENTRIES; i++) begin
      if ((vf[i+1].fcode < vf[i].fcode) || (vf[i+1].vcode < vf[i].vcode)) begin
        legal = 1'b0;
      end
    end

    for (int i = 0; i < VF_ENTRIES; i++) begin
      usable_run[i] = (i <= int'(top_entry));
    end
    usable_ok = (usable == usable_run) || ((usable == '0) && (top_entry == '0));

    tops_ok = 1'b1;
    for (int c = 0; c < NUM_CLUSTERS; c++) begin
      if (top[c] > vf[top_entry].fcode) begin
        tops_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      check_q <= 1'b0;
    end else begin
      check_q <= last && !start && !stop;
    end
  end

  assign reads = post_on || check_q;
  assign hold  = check_q || (post_on && (slot > SLOT_BASE));

  // ==========================================================================
  // Register file rules the climber relies on
  // ==========================================================================
  // The checks that compare with the cycle before start one cycle after a
  // reset, because a reset clears the tables and the pair state.
  // The climber proofs assume both, and table_legal and table_held prove them
  // on the register file.
  a_table_legal :
  assert property (@(posedge clk) disable iff (!rst_n) enable |-> legal)
  else $error("compute table not legal while enabled");

  a_table_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !$stable(vf) |-> !$past(enable))
  else $error("compute table changed while enabled");

  // ==========================================================================
  // Pair stage inputs
  // ==========================================================================
  a_pair_schedule :
  assert property (@(posedge clk) disable iff (!rst_n) !(taken && post_on))
  else $error("estimates taken inside the slots");

  a_pair_table :
  assert property (@(posedge clk) disable iff (!rst_n) reads |-> legal && (f_lo == vf[0].fcode))
  else $error("F_LO %0d, entry 0 %0d, table legal %b", f_lo, vf[0].fcode, legal);

  a_pair_usable :
  assert property (@(posedge clk) disable iff (!rst_n) usable_ok)
  else $error("usable entries %h do not run from entry 0 to %0d", usable, top_entry);

  a_pair_tops :
  assert property (@(posedge clk) disable iff (!rst_n) reads |-> tops_ok)
  else $error("cluster top above the table top %0d", vf[top_entry].fcode);

  a_pair_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && hold |-> $stable(vf) && $stable(f_lo) && $stable(usable) && $stable(top_entry) &&
             $stable(held_top))
  else $error("pair inputs changed in slot %0d", slot);

  // ==========================================================================
  // Pair stage outputs
  // ==========================================================================
  a_pair_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !$past(last || start || stop) |-> $stable(base) && $stable(entry))
  else $error("pair base or entry changed outside a pair start");

  a_pair_codes_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !$past(post_on && (slot == SLOT_CODES)) |->
    $stable(up_next) && $stable(down_next))
  else $error("next pair codes changed outside their slot");

endmodule

bind lyr_climb lyr_climb_facts_sva #(
    .SLOT_W  (SLOT_W),
    .SLOT_NEW(SLOT_NEW)
) u_facts_sva (
    .clk      (clk),
    .rst_n    (rst_n),
    .enable   (cfg.enable),
    .vf       (cfg.vf[RAIL_COMPUTE]),
    .taken    (u_budget.taken),
    .post_on  (post_on),
    .slot     (slot),
    .last     (last),
    .start    (start),
    .stop     (stop),
    .f_lo     (f_lo),
    .top      (top),
    .usable   (usable),
    .top_entry(top_entry),
    .held_top (held_top),
    .base     (base),
    .entry    (entry),
    .up_next  (up_next),
    .down_next(down_next)
);
