// ============================================================================
// lyr_dvfs_if.sv : sequencer state for the other units
// ============================================================================

interface lyr_dvfs_if;
  import lyr_pkg::*;

  // Per cluster
  fcode_t [NUM_CLUSTERS-1:0] fcode_ack;
  fcode_t [NUM_CLUSTERS-1:0] fcode_held;
  fcode_t [NUM_CLUSTERS-1:0] fcode_want;
  logic   [NUM_CLUSTERS-1:0] clk_busy;
  logic   [NUM_CLUSTERS-1:0] clk_fault;
  logic   [NUM_CLUSTERS-1:0] trans_done;

  // Per rail
  vcode_t [NUM_RAILS-1:0]    vcode_ack;
  vcode_t [NUM_RAILS-1:0]    vcode_out;
  logic   [NUM_RAILS-1:0]    rail_busy;
  logic   [NUM_RAILS-1:0]    reg_fault;

  // Controller
  logic                      running;
  logic                      safe_active;
  logic                      partial_safe;
  logic                      quiet;

  modport dvfs (
    output fcode_ack, fcode_held, fcode_want, clk_busy, clk_fault, trans_done,
    output vcode_ack, vcode_out, rail_busy, reg_fault,
    output running, safe_active, partial_safe, quiet
  );

  modport arb   (input fcode_held, fcode_want, safe_active, running);
  modport climb (
    input fcode_ack, fcode_held, clk_busy, clk_fault, trans_done, vcode_ack, running, safe_active
  );
  modport limit (input fcode_held);
  modport proxy (input vcode_ack, vcode_out, rail_busy);
  modport droop (input running);
  modport therm (input fcode_ack);
  modport log   (input fcode_ack, vcode_ack, running);
  modport regs  (
    input fcode_ack, fcode_held, clk_busy, clk_fault, vcode_ack, vcode_out,
    input rail_busy, reg_fault, running, safe_active, partial_safe, quiet
  );

endinterface
