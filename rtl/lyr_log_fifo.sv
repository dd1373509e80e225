// ============================================================================
// lyr_log_fifo.sv : event FIFO with prefetched head register
// ============================================================================

module lyr_log_fifo
  import lyr_pkg::*;
#(
    parameter int unsigned DEPTH = 128
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  clear,
    input  logic                  write_valid,
    input  logic [   EVENT_W-1:0] write_entry,
    output logic                  write_grant,
    output logic                  full,
    input  logic                  read_start,
    input  logic [           1:0] read_sel,
    output logic [APB_DATA_W-1:0] read_data
);

  // verilog_format: off
  localparam int unsigned PTR_W   = $clog2(DEPTH);
  localparam int unsigned LEVEL_W = PTR_W + 1;
  localparam logic [1:0]  SEL_LOW   = 2'd0;
  localparam logic [1:0]  SEL_HIGH  = 2'd1;
  localparam logic [1:0]  SEL_COUNT = 2'd2;
  // verilog_format: on

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [LEVEL_W-1:0] level_t;

  // ==========================================================================
  // Pointers and level
  // ==========================================================================
  level_t level_q;
  ptr_t   read_ptr_q;
  ptr_t   write_ptr_q;
  logic   refill_q;
  logic   empty;
  logic   pop;
  logic   refill;
  logic   write;

  assign empty       = (level_q == '0);
  assign full        = (level_q == LEVEL_W'(DEPTH));

  // A pop that leaves entries in the RAM takes the port to fetch the next
  // head, so the collector waits one cycle
  assign refill      = pop && (level_q != LEVEL_W'(1));
  assign write_grant = !clear && !full && !refill;
  assign write       = write_valid && write_grant;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      level_q     <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      refill_q    <= 1'b0;
    end else if (clear) begin
      level_q     <= '0;
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      refill_q    <= 1'b0;
    end else begin
      level_q     <= level_q + LEVEL_W'(write) - LEVEL_W'(pop);
      read_ptr_q  <= read_ptr_q + PTR_W'(pop);
      write_ptr_q <= write_ptr_q + PTR_W'(write);
      refill_q    <= refill;
    end
  end

  // ==========================================================================
  // RAM and head register
  // ==========================================================================
  logic [EVENT_W-1:0] ram_rdata;
  logic [EVENT_W-1:0] head_q;
  logic               bypass;

  lyr_ram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(EVENT_W)
  ) u_ram (
      .clk  (clk),
      .en   (write || refill),
      .we   (write),
      .addr (refill ? (read_ptr_q + PTR_W'(1)) : write_ptr_q),
      .wdata(write_entry),
      .rdata(ram_rdata)
  );

  // An entry written into an empty FIFO, or beside the pop of the last one,
  // goes straight into the head register
  assign bypass = write && (empty || (pop && (level_q == LEVEL_W'(1))));

  always_ff @(posedge clk) begin
    if (refill_q) begin
      head_q <= ram_rdata;
    end else if (bypass) begin
      head_q <= write_entry;
    end
  end

  // ==========================================================================
  // APB reads
  // ==========================================================================
  // The head is valid whenever the FIFO holds an entry and no refill is in
  // flight. A refill ends two cycles after its pop, before the next request,
  // so a head read never waits. The pop itself is made in the answer cycle.
  logic pop_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pop_q <= 1'b0;
    end else begin
      pop_q <= read_start && (read_sel == SEL_HIGH) && !empty && !clear;
    end
  end

  assign pop = pop_q;

  always_comb begin
    case (read_sel)
      SEL_LOW:   read_data = empty ? '0 : head_q[APB_DATA_W-1:0];
      SEL_HIGH:  read_data = empty ? '0 : head_q[EVENT_W-1:APB_DATA_W];
      SEL_COUNT: read_data = APB_DATA_W'(level_q);
      default:   read_data = '0;
    endcase
  end

endmodule
