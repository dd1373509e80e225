// ============================================================================
// lyr_gls_harness.sv : routed netlist beside the RTL in the testbench
// ============================================================================

// The tests read internal buses of the RTL for their model inputs, and a flat
// netlist has none. The RTL therefore runs in lockstep on the same inputs,
// while the testbench's output nets are forced to the netlist's outputs. The
// plant, the APB master, the model and the droop checker see only the
// netlist. The bound checkers still bind into the RTL copy, so they check the
// RTL and not the netlist.

module lyr_gls_harness
  import lyr_pkg::*;
(
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            psel,
    input logic                                            penable,
    input logic                                            pwrite,
    input logic [ APB_ADDR_W-1:0]                          paddr,
    input logic [ APB_DATA_W-1:0]                          pwdata,
    input logic [ APB_STRB_W-1:0]                          pstrb,
    input logic [            2:0]                          pprot,
    input logic [NUM_CLUSTERS-1:0][TMARGIN_W-1:0]          tmargin,
    input logic [NUM_CLUSTERS-1:0]                         act_valid,
    input logic [NUM_CLUSTERS-1:0][  NUM_ACT-1:0][ACT_W-1:0] act_count,
    input logic [NUM_CLUSTERS-1:0][   WORK_W-1:0]          work_count,
    input logic [NUM_CLUSTERS-1:0]                         freq_ack,
    input logic [   NUM_RAILS-1:0][ SAMPLE_W-1:0]          rail_v,
    input logic [   NUM_RAILS-1:0][ SAMPLE_W-1:0]          rail_i,
    input logic [   NUM_RAILS-1:0]                         rail_valid,
    input logic [   NUM_RAILS-1:0]                         oc_alert,
    input logic [   NUM_RAILS-1:0]                         reg_ack,
    input logic [ NUM_SENSORS-1:0][   TEMP_W-1:0]          therm_code,
    input logic [ NUM_SENSORS-1:0]                         therm_valid,

    // RTL outputs, for the lockstep compare
    input logic [ APB_DATA_W-1:0]                          rtl_prdata,
    input logic                                            rtl_pready,
    input logic                                            rtl_pslverr,
    input logic [NUM_CLUSTERS-1:0]                         rtl_stretch_req,
    input logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0]         rtl_throttle_level,
    input logic [NUM_CLUSTERS-1:0][  FCODE_W-1:0]          rtl_freq_code,
    input logic [NUM_CLUSTERS-1:0]                         rtl_freq_req,
    input logic [   NUM_RAILS-1:0]                         rtl_reg_cmd_valid,
    input logic [   NUM_RAILS-1:0][  VCODE_W-1:0]          rtl_reg_vcode,
    input logic [   NUM_RAILS-1:0][   SLEW_W-1:0]          rtl_reg_slew,
    input logic                                            rtl_irq,
    input logic                                            rtl_emergency_shutdown
);

  localparam int unsigned REPORT_LIMIT = 10;

  // --------------------------------------------------------------------------
  // Netlist
  // --------------------------------------------------------------------------
  logic [ APB_DATA_W-1:0]                  prdata;
  logic                                    pready;
  logic                                    pslverr;
  logic [NUM_CLUSTERS-1:0]                 stretch_req;
  logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0] throttle_level;
  logic [NUM_CLUSTERS-1:0][  FCODE_W-1:0]  freq_code;
  logic [NUM_CLUSTERS-1:0]                 freq_req;
  logic [   NUM_RAILS-1:0]                 reg_cmd_valid;
  logic [   NUM_RAILS-1:0][  VCODE_W-1:0]  reg_vcode;
  logic [   NUM_RAILS-1:0][   SLEW_W-1:0]  reg_slew;
  logic                                    irq;
  logic                                    emergency_shutdown;

  lyr_pmc_gate u_gate (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .tmargin           (tmargin),
      .act_valid         (act_valid),
      .act_count         (act_count),
      .work_count        (work_count),
      .stretch_req       (stretch_req),
      .throttle_level    (throttle_level),
      .freq_code         (freq_code),
      .freq_req          (freq_req),
      .freq_ack          (freq_ack),
      .rail_v            (rail_v),
      .rail_i            (rail_i),
      .rail_valid        (rail_valid),
      .oc_alert          (oc_alert),
      .reg_cmd_valid     (reg_cmd_valid),
      .reg_vcode         (reg_vcode),
      .reg_slew          (reg_slew),
      .reg_ack           (reg_ack),
      .therm_code        (therm_code),
      .therm_valid       (therm_valid),
      .irq               (irq),
      .emergency_shutdown(emergency_shutdown)
  );

  // --------------------------------------------------------------------------
  // Testbench nets from the netlist
  // --------------------------------------------------------------------------
  initial begin
    force tb.apb.prdata          = prdata;
    force tb.apb.pready          = pready;
    force tb.apb.pslverr         = pslverr;
    force tb.stretch_req         = stretch_req;
    force tb.throttle_level      = throttle_level;
    force tb.freq_code           = freq_code;
    force tb.freq_req            = freq_req;
    force tb.reg_cmd_valid       = reg_cmd_valid;
    force tb.reg_vcode           = reg_vcode;
    force tb.reg_slew            = reg_slew;
    force tb.irq                 = irq;
    force tb.emergency_shutdown  = emergency_shutdown;
  end

  // --------------------------------------------------------------------------
  // Known outputs and lockstep compare after the first reset
  // --------------------------------------------------------------------------
  // Outputs are sampled at the falling edge, half a cycle after the netlist's
  // flops have moved. An RTL output that holds X is left out of the compare.
  bit          reset_seen;
  bit          released;
  int unsigned unknown_count;
  int unsigned mismatch_count;

  initial begin
    reset_seen     = 1'b0;
    released       = 1'b0;
    unknown_count  = 0;
    mismatch_count = 0;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_seen <= 1'b1;
    end else if (reset_seen) begin
      released <= 1'b1;
    end
  end

  task automatic check_output(input string name, input logic [63:0] gate, input logic [63:0] rtl);
    if ($isunknown(gate)) begin
      unknown_count++;
      if (unknown_count <= REPORT_LIMIT) begin
        tb.error($sformatf("netlist output %s is unknown: 0x%h", name, gate));
      end
    end else if (!$isunknown(rtl) && gate !== rtl) begin
      mismatch_count++;
      if (mismatch_count <= REPORT_LIMIT) begin
        tb.error($sformatf("netlist output %s is 0x%h, RTL 0x%h", name, gate, rtl));
      end
    end
  endtask

  always @(negedge clk) begin
    if (released) begin
      check_output("prdata", 64'(prdata), 64'(rtl_prdata));
      check_output("pready", 64'(pready), 64'(rtl_pready));
      check_output("pslverr", 64'(pslverr), 64'(rtl_pslverr));
      check_output("stretch_req", 64'(stretch_req), 64'(rtl_stretch_req));
      check_output("throttle_level", 64'(throttle_level), 64'(rtl_throttle_level));
      check_output("freq_code", 64'(freq_code), 64'(rtl_freq_code));
      check_output("freq_req", 64'(freq_req), 64'(rtl_freq_req));
      check_output("reg_cmd_valid", 64'(reg_cmd_valid), 64'(rtl_reg_cmd_valid));
      check_output("reg_vcode", 64'(reg_vcode), 64'(rtl_reg_vcode));
      check_output("reg_slew", 64'(reg_slew), 64'(rtl_reg_slew));
      check_output("irq", 64'(irq), 64'(rtl_irq));
      check_output("emergency_shutdown", 64'(emergency_shutdown), 64'(rtl_emergency_shutdown));
    end
  end

  final begin
    $display("GLS unknown outputs %0d, mismatches %0d", unknown_count, mismatch_count);
  end

endmodule

bind tb lyr_gls_harness u_gls (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .psel                  (apb.psel),
    .penable               (apb.penable),
    .pwrite                (apb.pwrite),
    .paddr                 (apb.paddr),
    .pwdata                (apb.pwdata),
    .pstrb                 (apb.pstrb),
    .pprot                 (apb.pprot),
    .tmargin               (tmargin),
    .act_valid             (act_valid),
    .act_count             (act_count),
    .work_count            (work_count),
    .freq_ack              (freq_ack),
    .rail_v                (rail_v),
    .rail_i                (rail_i),
    .rail_valid            (rail_valid),
    .oc_alert              (oc_alert),
    .reg_ack               (reg_ack),
    .therm_code            (therm_code),
    .therm_valid           (therm_valid),
    .rtl_prdata            (u_dut.prdata),
    .rtl_pready            (u_dut.pready),
    .rtl_pslverr           (u_dut.pslverr),
    .rtl_stretch_req       (u_dut.stretch_req),
    .rtl_throttle_level    (u_dut.throttle_level),
    .rtl_freq_code         (u_dut.freq_code),
    .rtl_freq_req          (u_dut.freq_req),
    .rtl_reg_cmd_valid     (u_dut.reg_cmd_valid),
    .rtl_reg_vcode         (u_dut.reg_vcode),
    .rtl_reg_slew          (u_dut.reg_slew),
    .rtl_irq               (u_dut.irq),
    .rtl_emergency_shutdown(u_dut.emergency_shutdown)
);
