// ============================================================================
// tb_ram.sv : RAM wrapper test in flop and macro forms
// ============================================================================

module tb_ram;

  localparam int unsigned PORTS = 4;

  logic             clk;
  logic [PORTS-1:0] done;
  int               checks[PORTS];
  int               errors[PORTS];

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // --------------------------------------------------------------------------
  // Wrapper forms
  // --------------------------------------------------------------------------
  tb_ram_port #(
      .DEPTH(16),
      .WIDTH(8)
  ) u_flop_small (
      .clk   (clk),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  // Largest array that stays in flops
  tb_ram_port #(
      .DEPTH(64),
      .WIDTH(64)
  ) u_flop_limit (
      .clk   (clk),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_ram_port #(
      .DEPTH(256),
      .WIDTH(32)
  ) u_macro_256x32 (
      .clk   (clk),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_ram_port #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_macro_128x64 (
      .clk   (clk),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  initial begin
    string test;
    int    total_checks;
    int    total_errors;

    if (!$value$plusargs("TEST=%s", test)) begin
      test = "random";
    end
    if (test != "random") begin
      $display("TEST FAILED: unknown test %s", test);
      $fatal(1, "unknown test %s", test);
    end

    wait (&done);
    total_checks = 0;
    total_errors = 0;
    for (int port = 0; port < PORTS; port++) begin
      total_checks += checks[port];
      total_errors += errors[port];
    end
    $display("METRIC ram_checks %0d", total_checks);
    if (total_errors == 0 && total_checks > 1000) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors in %0d checks", total_errors, total_checks);
    end
    $finish;
  end

  // Cycle watchdog
  initial begin
    repeat (100000) @(posedge clk);
    $display("TEST FAILED: watchdog");
    $fatal(1, "watchdog");
  end

endmodule
