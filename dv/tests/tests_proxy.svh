// ============================================================================
// tests_proxy.svh : top-level tests of the proxy unit
// ============================================================================

task automatic run_proxy_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    default: found = 1'b0;
  endcase
endtask
