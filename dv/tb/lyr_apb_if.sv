// ============================================================================
// lyr_apb_if.sv : APB4 signals between the testbench and the DUT
// ============================================================================

interface lyr_apb_if (
    input logic clk
);

  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic [31:0] prdata;
  logic        pready;
  logic        pslverr;

  modport master(
      input clk,
      output psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      input prdata, pready, pslverr
  );

  modport slave(
      input clk,
      input psel, penable, pwrite, paddr, pwdata, pstrb, pprot,
      output prdata, pready, pslverr
  );

  modport monitor(
      input clk, psel, penable, pwrite, paddr, pwdata, pstrb, pprot, prdata, pready, pslverr
  );

endinterface
