// ============================================================================
// tests_climb.svh : top-level tests of the climb unit
// ============================================================================

task automatic run_climb_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
