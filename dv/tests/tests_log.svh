// ============================================================================
// tests_log.svh : top-level tests of the log unit
// ============================================================================

task automatic run_log_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
