// ============================================================================
// tests_droop.svh : top-level tests of the droop unit
// ============================================================================

task automatic run_droop_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
