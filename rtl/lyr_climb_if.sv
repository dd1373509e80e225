// ============================================================================
// lyr_climb_if.sv : climber frequency requests
// ============================================================================

interface lyr_climb_if;
  import lyr_pkg::*;

  fcode_t [NUM_CLUSTERS-1:0] request;
  fcode_t [NUM_CLUSTERS-1:0] base;
  step_t  [NUM_CLUSTERS-1:0] step;
  grad_t  [NUM_CLUSTERS-1:0] grad_t_filt;
  grad_t  [NUM_CLUSTERS-1:0] grad_p_filt;
  logic   [NUM_CLUSTERS-1:0] sign_pattern;
  logic   [NUM_CLUSTERS-1:0] discard_mask;
  logic   [NUM_CLUSTERS-1:0] skip_mask;
  logic   [NUM_CLUSTERS-1:0] parked;
  logic                      budget_cut;
  logic                      half_delta;
  logic   [    VF_IDX_W-1:0] entry;
  logic                      pair_active;
  count_t                    pair_count;

  // Price of a watt: asks and headroom at each pair end
  logic                      running;
  logic                      price_valid;
  logic   [     PWR_W+1:0]   asks;
  logic   [     PWR_W+1:0]   ask_max;   // largest single ask of the pair end
  logic signed [PWR_W+2:0]   room;

  modport climb(
      output request, base, step, grad_t_filt, grad_p_filt,
      output sign_pattern, discard_mask, skip_mask, parked, budget_cut, half_delta, entry,
      output pair_active, pair_count,
      output running, price_valid, asks, ask_max, room
  );
  modport arb(input request);
  modport limit(input running, price_valid, asks, ask_max, room);
  modport regs(
      input request, base, step, grad_t_filt, grad_p_filt,
      input sign_pattern, discard_mask, skip_mask, parked, budget_cut, half_delta, entry,
      input pair_active, pair_count
  );

endinterface
