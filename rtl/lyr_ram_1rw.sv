// ============================================================================
// lyr_ram_1rw.sv : single-port RAM wrapper, flops or ASAP7 macro
// ============================================================================

module lyr_ram_1rw #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32
) (
    input  logic                     clk,
    input  logic                     en,
    input  logic                     we,
    input  logic [$clog2(DEPTH)-1:0] addr,
    input  logic [        WIDTH-1:0] wdata,
    output logic [        WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam int unsigned BITS = DEPTH * WIDTH;

  if (BITS <= FLOP_MAX_BITS) begin : g_flop

    // ------------------------------------------------------------------------
    // Flop array
    // ------------------------------------------------------------------------
    // Data and read registers carry no reset, as a macro would not. Every
    // reader must write a word before it reads it.
    logic [WIDTH-1:0] mem[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata_q <= mem[addr];
      end
    end

    assign rdata = rdata_q;

  end else if (DEPTH == 256 && WIDTH == 32) begin : g_256x32

    // ------------------------------------------------------------------------
    // ASAP7 fakeram 256x32
    // ------------------------------------------------------------------------
    fakeram7_256x32 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else if (DEPTH == 128 && WIDTH == 64) begin : g_128x64

    // ------------------------------------------------------------------------
    // ASAP7 fakeram 128x64
    // ------------------------------------------------------------------------
    fakeram7_128x64 u_macro (
        .clk    (clk),
        .ce_in  (en),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );

  end else begin : g_no_macro

    $fatal(1, "lyr_ram_1rw: no macro for %0dx%0d above %0d bits", DEPTH, WIDTH, FLOP_MAX_BITS);

  end

endmodule
