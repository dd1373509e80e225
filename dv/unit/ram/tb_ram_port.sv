// ============================================================================
// tb_ram_port.sv : random traffic and checks for one RAM wrapper
// ============================================================================

module tb_ram_port #(
    parameter int unsigned DEPTH  = 16,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 4000
) (
    input  logic clk,
    output logic done,
    output int   checks,
    output int   errors
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              en;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;

  lyr_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------
  logic [WIDTH-1:0] model        [DEPTH];
  bit               written      [DEPTH];
  logic [WIDTH-1:0] expect_data;
  bit               expect_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int unsigned bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // --------------------------------------------------------------------------
  // Traffic and checks
  // --------------------------------------------------------------------------
  // Inputs change on the falling edge and rdata is checked there, half a
  // cycle after the rising edge that loads it.
  initial begin
    done         = 1'b0;
    checks       = 0;
    errors       = 0;
    en           = 1'b0;
    we           = 1'b0;
    addr         = '0;
    wdata        = '0;
    expect_known = 1'b0;
    for (int unsigned index = 0; index < DEPTH; index++) begin
      written[index] = 1'b0;
    end

    // Fill half the words first so that reads find data early
    for (int unsigned index = 0; index < DEPTH; index += 2) begin
      @(negedge clk);
      en    = 1'b1;
      we    = 1'b1;
      addr  = ADDR_W'(index);
      wdata = random_word();
      @(posedge clk);
      model[index]   = wdata;
      written[index] = 1'b1;
    end

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expect_known) begin
        checks++;
        if (rdata !== expect_data) begin
          errors++;
          $error("%0dx%0d: rdata %h, expected %h", DEPTH, WIDTH, rdata, expect_data);
        end
      end
      en    = ($urandom_range(9) < 7);
      we    = $urandom_range(1) == 1;
      addr  = ADDR_W'($urandom_range(DEPTH - 1));
      wdata = random_word();
      @(posedge clk);
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expect_known = written[addr];
        expect_data  = model[addr];
      end
    end

    @(negedge clk);
    en   = 1'b0;
    done = 1'b1;
  end

endmodule
