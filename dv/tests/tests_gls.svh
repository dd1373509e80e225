// ============================================================================
// tests_gls.svh : short top-level tests for the routed netlist
// ============================================================================

// ============================================================================
// Settings
// ============================================================================
localparam longint GLS_SEQ_CYCLES   = 70_000;
localparam longint GLS_CLIMB_CYCLES = 90_000;
localparam int     GLS_QUIET        = 'h10;
localparam int     GLS_SLEW         = 15;
localparam int     GLS_SEQ_BASE     = 96;
localparam int     GLS_SEQ_STEP     = 16;
localparam int     GLS_CLIMB_PAIRS  = 2;
localparam string  GLS_CLIMB_SCN    = "dv/tests/cases/climb_mixed_lo.scn";

// ============================================================================
// Sequencing
// ============================================================================
// Tables, safe point, rail settings, a short quiet period and the fixed
// point all go out in one commit. The first epoch boundary after reset is
// 100 us away, and a second commit would cost up to as much again.
task automatic gls_seq_prepare();
  vf_table_t entries;
  int        codes [NUM_CLUSTERS];
  entries = seq_compute_table();
  program_vf_tables(entries, entries);
  set_safe(fcode_t'(SEQ_SAFE_FCODE), vcode_t'(SEQ_SAFE_VCODE_C), vcode_t'(SEQ_SAFE_VCODE_U));
  seq_cfg.safe_fcode               = SEQ_SAFE_FCODE;
  seq_cfg.safe_vcode[RAIL_COMPUTE] = SEQ_SAFE_VCODE_C;
  seq_cfg.safe_vcode[RAIL_UNCORE]  = SEQ_SAFE_VCODE_U;
  seq_write_rail_cfg(SEQ_GUARD_C, GLS_SLEW);
  apb_write_ok(ADDR_QUIET, (32'h4 << 16) | 32'(GLS_QUIET));
  seq_cfg.quiet = GLS_QUIET;
  foreach (codes[c]) codes[c] = GLS_SEQ_BASE + GLS_SEQ_STEP * c;
  seq_write_fixed(codes);
  commit_and_wait();
  u_plant.u_invariants.drain_cycles = seq_cfg.drain_cycles();
endtask

// Start-up to a spread of fixed points, then a firmware safe-point entry
task automatic test_gls_safe_point();
  set_max_cycles(GLS_SEQ_CYCLES);
  gls_seq_prepare();

  seq_enable();
  seq_wait_settled();
  seq_check_settled("start-up");

  seq_ctrl(1'b1, 1'b1);
  seq_wait_settled();
  seq_expect_status(STATUS_SAFE, 1'b1, "SAFE");
  seq_expect_status(STATUS_PARTIAL_SAFE, 1'b0, "PARTIAL_SAFE");
  seq_expect_irq(IRQ_BIT_SAFE, "SAFE");
  seq_check_settled("safe point", 1'b1);

  seq_plant_errors();
  note($sformatf("%0d cycles", cycle_count));
endtask

// ============================================================================
// Climber
// ============================================================================
// The first pairs after reset, each checked against the model
task automatic test_gls_climb_pairs();
  clb_setup(GLS_CLIMB_SCN, MODE_CLIMB, PWR_SAFE_FCODE + 40);
  set_max_cycles(GLS_CLIMB_CYCLES);
  clb_run_pairs(GLS_CLIMB_PAIRS);
  clb_finish_checks(GLS_CLIMB_PAIRS);
  note($sformatf("%0d cycles", cycle_count));
endtask

task automatic run_gls_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "gls_safe_point":  test_gls_safe_point();
    "gls_climb_pairs": test_gls_climb_pairs();
    default:           found = 1'b0;
  endcase
endtask
