// ============================================================================
// lyr_apb_master_sva.sv : APB4 checks on the testbench master
// ============================================================================

module lyr_apb_master_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [ 2:0] pprot,
    input logic        pready
);

  logic setup;
  logic access_wait;
  logic access_done;

  assign setup       = psel && !penable;
  assign access_wait = psel && penable && !pready;
  assign access_done = psel && penable && pready;

  // --------------------------------------------------------------------------
  // Phases
  // --------------------------------------------------------------------------
  a_enable_with_select :
  assert property (@(posedge clk) disable iff (!rst_n) penable |-> psel)
  else $error("master: penable without psel");

  a_setup_then_access :
  assert property (@(posedge clk) disable iff (!rst_n) setup |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  )))
  else $error("master: setup phase not followed by its access phase");

  a_access_held :
  assert property (@(posedge clk) disable iff (!rst_n) access_wait |=> (psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ) && $stable(
      pprot
  )))
  else $error("master: transfer changed before pready");

  a_access_ends :
  assert property (@(posedge clk) disable iff (!rst_n) access_done |=> !penable)
  else $error("master: penable held after the transfer completed");

  // --------------------------------------------------------------------------
  // Known values
  // --------------------------------------------------------------------------
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({psel, penable}))
  else $error("master: psel or penable unknown");

  a_transfer_known :
  assert property (@(posedge clk) disable iff (!rst_n) psel |-> !$isunknown({pwrite, paddr, pprot}))
  else $error("master: address or control unknown during a transfer");

  a_write_data_known :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && pwrite) |-> !$isunknown(
      {pwdata, pstrb}
  ))
  else $error("master: write data or strobes unknown");

  a_read_strobes_low :
  assert property (@(posedge clk) disable iff (!rst_n) (psel && !pwrite) |-> (pstrb == 4'h0))
  else $error("master: strobes set on a read");

endmodule

bind tb lyr_apb_master_sva u_apb_master_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (apb.psel),
    .penable(apb.penable),
    .pwrite (apb.pwrite),
    .paddr  (apb.paddr),
    .pwdata (apb.pwdata),
    .pstrb  (apb.pstrb),
    .pprot  (apb.pprot),
    .pready (apb.pready)
);
