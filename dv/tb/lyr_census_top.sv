// ============================================================================
// lyr_census_top.sv : flop totals of the enable checkers
// ============================================================================

module lyr_census_top;

  // Checkers left unconnected, only their sizes are read
  lyr_limit_sva u_limit ();
  lyr_proxy_sva u_proxy ();
  lyr_climb_sva u_climb ();

  initial begin
    $display("CENSUS u_limit %0d", u_limit.GROUP_TOTAL);
    $display("CENSUS u_proxy %0d", u_proxy.GROUP_TOTAL);
    $display("CENSUS u_climb %0d", u_climb.GROUP_TOTAL);
    $finish;
  end

endmodule
