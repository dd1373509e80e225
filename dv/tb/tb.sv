// ============================================================================
// tb.sv : top-level testbench of lyr_pmc
// ============================================================================

`timescale 1ns / 1ps

module tb;
  import lyr_pkg::*;
  import lyr_regmap_pkg::*;
  import lyr_model_pkg::*;

  localparam real CLK_PERIOD_NS = 2.5;
  localparam int unsigned CYCLES_PER_US = 400;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned APB_WAIT_LIMIT = 64;
  localparam longint DEFAULT_MAX_CYCLES = 2_000_000;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk   = 1'b0;
    rst_n = 1'b0;
  end

  always #(CLK_PERIOD_NS / 2.0) clk = ~clk;

  // ==========================================================================
  // Pins
  // ==========================================================================
  lyr_apb_if apb (.clk(clk));

  logic                                               irq;
  logic                                               emergency_shutdown;

  logic [NUM_CLUSTERS-1:0][ TMARGIN_W-1:0]            tmargin;
  logic [NUM_CLUSTERS-1:0]                            act_valid;
  logic [NUM_CLUSTERS-1:0][   NUM_ACT-1:0][ACT_W-1:0] act_count;
  logic [NUM_CLUSTERS-1:0][    WORK_W-1:0]            work_count;
  logic [NUM_CLUSTERS-1:0]                            stretch_req;
  logic [NUM_CLUSTERS-1:0][THROTTLE_W-1:0]            throttle_level;
  logic [NUM_CLUSTERS-1:0][   FCODE_W-1:0]            freq_code;
  logic [NUM_CLUSTERS-1:0]                            freq_req;
  logic [NUM_CLUSTERS-1:0]                            freq_ack;
  logic [NUM_CLUSTERS-1:0]                            plant_freq_ack;

  logic [   NUM_RAILS-1:0][  SAMPLE_W-1:0]            rail_v;
  logic [   NUM_RAILS-1:0][  SAMPLE_W-1:0]            rail_i;
  logic [   NUM_RAILS-1:0]                            rail_valid;
  logic [   NUM_RAILS-1:0]                            plant_rail_valid;
  logic [   NUM_RAILS-1:0]                            oc_alert;
  logic [   NUM_RAILS-1:0]                            plant_oc_alert;
  logic [   NUM_RAILS-1:0]                            reg_cmd_valid;
  logic [   NUM_RAILS-1:0][   VCODE_W-1:0]            reg_vcode;
  logic [   NUM_RAILS-1:0][    SLEW_W-1:0]            reg_slew;
  logic [   NUM_RAILS-1:0]                            reg_ack;
  logic [   NUM_RAILS-1:0]                            plant_reg_ack;

  logic [ NUM_SENSORS-1:0][    TEMP_W-1:0]            therm_code;
  logic [ NUM_SENSORS-1:0]                            therm_valid;
  logic [ NUM_SENSORS-1:0][    TEMP_W-1:0]            plant_therm_code;
  logic [ NUM_SENSORS-1:0]                            plant_therm_valid;

  // ==========================================================================
  // Stimulus overrides
  // ==========================================================================
  // Tests drive these to reach a pin state the plant would not produce. An
  // inject is ORed onto the plant's output and a block masks it.
  logic [NUM_CLUSTERS-1:0]                            freq_ack_inject;
  logic [NUM_CLUSTERS-1:0]                            freq_ack_block;
  logic [   NUM_RAILS-1:0]                            reg_ack_inject;
  logic [   NUM_RAILS-1:0]                            reg_ack_block;
  logic [   NUM_RAILS-1:0]                            oc_alert_inject;
  logic [   NUM_RAILS-1:0]                            rail_valid_block;
  logic [ NUM_SENSORS-1:0]                            therm_inject;
  logic [ NUM_SENSORS-1:0][    TEMP_W-1:0]            therm_inject_code;

  initial begin
    freq_ack_inject  = '0;
    freq_ack_block   = '0;
    reg_ack_inject   = '0;
    reg_ack_block    = '0;
    oc_alert_inject  = '0;
    rail_valid_block = '0;
    therm_inject      = '0;
    therm_inject_code = '0;
  end

  assign freq_ack   = (plant_freq_ack & ~freq_ack_block) | freq_ack_inject;
  assign reg_ack    = (plant_reg_ack & ~reg_ack_block) | reg_ack_inject;
  assign oc_alert   = plant_oc_alert | oc_alert_inject;
  assign rail_valid = plant_rail_valid & ~rail_valid_block;

  // An injected sample replaces the plant's in its cycle
  assign therm_valid = plant_therm_valid | therm_inject;
  for (genvar s = 0; s < NUM_SENSORS; s++) begin : g_therm_inject
    assign therm_code[s] = therm_inject[s] ? therm_inject_code[s] : plant_therm_code[s];
  end

  // ==========================================================================
  // DUT
  // ==========================================================================
  lyr_pmc u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (apb.psel),
      .penable           (apb.penable),
      .pwrite            (apb.pwrite),
      .paddr             (apb.paddr),
      .pwdata            (apb.pwdata),
      .pstrb             (apb.pstrb),
      .pprot             (apb.pprot),
      .prdata            (apb.prdata),
      .pready            (apb.pready),
      .pslverr           (apb.pslverr),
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

  // ==========================================================================
  // Plant
  // ==========================================================================
  lyr_plant u_plant (
      .clk               (clk),
      .tmargin           (tmargin),
      .act_valid         (act_valid),
      .act_count         (act_count),
      .work_count        (work_count),
      .stretch_req       (stretch_req),
      .throttle_level    (throttle_level),
      .freq_code         (freq_code),
      .freq_req          (freq_req),
      .freq_ack          (plant_freq_ack),
      .rail_v            (rail_v),
      .rail_i            (rail_i),
      .rail_valid        (plant_rail_valid),
      .oc_alert          (plant_oc_alert),
      .reg_cmd_valid     (reg_cmd_valid),
      .reg_vcode         (reg_vcode),
      .reg_slew          (reg_slew),
      .reg_ack           (plant_reg_ack),
      .therm_code        (plant_therm_code),
      .therm_valid       (plant_therm_valid),
      .emergency_shutdown(emergency_shutdown)
  );

  // ==========================================================================
  // Droop and overcurrent bound
  // ==========================================================================
  lyr_droop_checker u_droop_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .tmargin       (tmargin),
      .stretch_req   (stretch_req),
      .throttle_level(throttle_level),
      .oc_alert      (oc_alert),
      .thresh        (u_dut.cfg_bus.droop_cfg.thresh),
      .stretch_en    (u_dut.cfg_bus.droop_cfg.resp.stretch),
      .throttle_en   (u_dut.cfg_bus.droop_cfg.resp.throttle),
      .droop_level   (u_dut.cfg_bus.droop_cfg.level),
      .oc_level      (u_dut.cfg_bus.droop_cfg.oc_level)
  );

  // ==========================================================================
  // Test status
  // ==========================================================================
  bit     apb_busy;
  string  test_name;
  int     error_count;
  longint cycle_count;
  longint max_cycles;
  bit     max_cycles_from_plusarg;
  bit     test_finished;

  initial begin
    error_count   = 0;
    cycle_count   = 0;
    test_finished = 1'b0;
    max_cycles    = DEFAULT_MAX_CYCLES;
    max_cycles_from_plusarg = $value$plusargs("MAX_CYCLES=%d", max_cycles);
  end

  task automatic error(input string msg);
    error_count++;
    $display("ERROR: %0t %s", $time, msg);
  endtask

  function automatic void note(input string msg);
    $display("NOTE: %0t %s", $time, msg);
  endfunction

  task automatic metric(input string name, input real value, input string unit, input real target);
    $display("METRIC %s %0g %s target %0g", name, value, unit, target);
  endtask

  // Plant checkers report on their own, so their counts join the verdict here
  function automatic int plant_error_count();
    return u_plant.u_invariants.error_count +
           u_plant.g_cluster[0].u_clkgen.error_count + u_plant.g_cluster[1].u_clkgen.error_count +
           u_plant.g_cluster[2].u_clkgen.error_count + u_plant.g_cluster[3].u_clkgen.error_count +
           u_plant.g_cluster[4].u_clkgen.error_count + u_plant.g_cluster[5].u_clkgen.error_count +
           u_plant.g_cluster[6].u_clkgen.error_count + u_plant.g_cluster[7].u_clkgen.error_count;
  endfunction

  task automatic finish_test();
    test_finished = 1'b1;
    if (plant_error_count() != 0) begin
      $display("ERROR: %0t plant checkers counted %0d errors", $time, plant_error_count());
      error_count += plant_error_count();
    end
    error_count += u_droop_check.finish();
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED (%0d errors)", error_count);
    end
    $finish;
  endtask

  // Per-test limit, overridden by +MAX_CYCLES
  function automatic void set_max_cycles(input longint cycles);
    if (!max_cycles_from_plusarg) begin
      max_cycles = cycles;
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    cycle_count <= cycle_count + 1;
    if (!test_finished && cycle_count >= max_cycles) begin
      $display("ERROR: %0t watchdog after %0d cycles in test %s", $time, cycle_count, test_name);
      $display("TEST FAILED (watchdog)");
      $finish;
    end
  end

  // ==========================================================================
  // Timing helpers
  // ==========================================================================
  // Cycle 1 after reset starts at the first rising edge that samples rst_n
  // high. The count moves on the falling edge, so a process woken by a
  // rising edge reads it without a race.
  longint reset_cycle;

  initial reset_cycle = 0;

  always @(negedge clk) begin
    if (!rst_n) begin
      reset_cycle = 0;
    end else begin
      reset_cycle = reset_cycle + 1;
    end
  end

  // Number of the cycle that starts at the rising edge just seen
  function automatic longint current_cycle();
    return reset_cycle;
  endfunction

  // Returns at the rising edge that starts cycle n after reset
  task automatic wait_until_cycle(input longint cycle);
    if (current_cycle() > cycle) begin
      error($sformatf("cycle %0d already passed (now %0d)", cycle, current_cycle()));
      return;
    end
    while (current_cycle() < cycle) begin
      @(posedge clk);
    end
  endtask

  task automatic wait_cycles(input longint cycles);
    repeat (cycles) @(posedge clk);
  endtask

  task automatic wait_us(input longint microseconds);
    wait_cycles(microseconds * CYCLES_PER_US);
  endtask

  // Reset is driven and released on a clock edge
  task automatic reset_dut(input int unsigned cycles = RESET_CYCLES);
    @(posedge clk);
    rst_n <= 1'b0;
    apb_busy = 1'b0;
    wait_cycles(cycles);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  // ==========================================================================
  // Outputs idle in reset
  // ==========================================================================
  // Checked on the falling edge of every cycle with rst_n low, so the first
  // half cycle from time 0 counts. One error is reported per reset.
  localparam logic [FCODE_W-1:0] SAFE_FCODE_AT_RESET = 8'h10;

  bit reset_idle_reported;

  initial reset_idle_reported = 1'b0;

  always @(negedge clk) begin
    if (rst_n) begin
      reset_idle_reported = 1'b0;
    end else if (!reset_idle_reported) begin
      if (stretch_req !== '0 || throttle_level !== '0 || freq_req !== '0 ||
          freq_code !== {NUM_CLUSTERS{SAFE_FCODE_AT_RESET}} || reg_cmd_valid !== '0 ||
          irq !== 1'b0 || emergency_shutdown !== 1'b0 || apb.pready !== 1'b0) begin
        reset_idle_reported = 1'b1;
        error($sformatf({"output not idle in reset: stretch %h throttle %h freq_req %h ",
                         "freq_code %h reg_cmd_valid %h irq %b shutdown %b pready %b"},
                        stretch_req, throttle_level, freq_req, freq_code, reg_cmd_valid, irq,
                        emergency_shutdown, apb.pready));
      end
    end
  end

  // ==========================================================================
  // APB master
  // ==========================================================================
  // The bus is driven on the falling edge, half a cycle clear of the edge
  // at which the DUT samples it. A transfer starts right after a rising edge
  // and owns the bus while apb_busy is set. Between transfers the bus goes
  // idle at the next falling edge, so transfers called in a row run back to
  // back.
  initial begin
    apb_busy    = 1'b0;
    apb.psel    = 1'b0;
    apb.penable = 1'b0;
    apb.pwrite  = 1'b0;
    apb.paddr   = '0;
    apb.pwdata  = '0;
    apb.pstrb   = '0;
    apb.pprot   = '0;
  end

  always @(negedge clk) begin
    if (!apb_busy) begin
      apb.psel    = 1'b0;
      apb.penable = 1'b0;
      apb.pwrite  = 1'b0;
    end
  end

  // Drives the bus at the next falling edge
  task automatic apb_drive(input logic select, input logic enable, input logic write,
                           input addr_t addr, input logic [31:0] wdata, input logic [3:0] strb);
    @(negedge clk);
    apb.psel    = select;
    apb.penable = enable;
    apb.pwrite  = write;
    apb.paddr   = addr;
    apb.pwdata  = wdata;
    apb.pstrb   = strb;
    apb.pprot   = 3'b000;
  endtask

  // The setup phase is the cycle that started at the last rising edge. Read
  // data and error are sampled at the edge that ends the access phase.
  task automatic apb_transfer(input addr_t addr, input bit write, input logic [31:0] wdata,
                              input logic [3:0] strb, output logic [31:0] rdata, output bit slverr);
    int unsigned waits;
    logic [31:0] data;
    logic [3:0] lanes;

    apb_busy = 1'b1;
    data     = write ? wdata : 32'h0;
    lanes    = write ? strb : 4'h0;
    apb_drive(1'b1, 1'b0, write, addr, data, lanes);
    @(posedge clk);

    apb_drive(1'b1, 1'b1, write, addr, data, lanes);
    waits = 0;
    @(posedge clk);
    while (apb.pready !== 1'b1 && waits < APB_WAIT_LIMIT) begin
      waits++;
      @(posedge clk);
    end
    if (apb.pready !== 1'b1) begin
      error($sformatf(
            "APB %s 0x%03h: no pready after %0d wait states", write ? "write" : "read", addr, waits
            ));
    end
    rdata  = apb.prdata;
    slverr = (apb.pslverr === 1'b1);
    if (apb.pslverr !== 1'b0 && apb.pslverr !== 1'b1) begin
      error($sformatf("APB 0x%03h: pslverr is %b", addr, apb.pslverr));
    end
    apb_busy = 1'b0;
  endtask

  task automatic apb_write(input addr_t addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF, output bit slverr);
    logic [31:0] unused;
    apb_transfer(addr, 1'b1, data, strb, unused, slverr);
  endtask

  task automatic apb_read(input addr_t addr, output logic [31:0] data, output bit slverr);
    apb_transfer(addr, 1'b0, 32'h0, 4'h0, data, slverr);
  endtask

  task automatic apb_write_ok(input addr_t addr, input logic [31:0] data,
                              input logic [3:0] strb = 4'hF);
    bit slverr;
    apb_write(addr, data, strb, slverr);
    if (slverr) begin
      error($sformatf("APB write 0x%03h = 0x%08h: unexpected pslverr", addr, data));
    end
  endtask

  task automatic apb_read_ok(input addr_t addr, output logic [31:0] data);
    bit slverr;
    apb_read(addr, data, slverr);
    if (slverr) begin
      error($sformatf("APB read 0x%03h: unexpected pslverr", addr));
    end
    if ($isunknown(data)) begin
      error($sformatf("APB read 0x%03h: data 0x%08h has X or Z", addr, data));
    end
  endtask

  task automatic apb_check(input addr_t addr, input logic [31:0] expected,
                           input logic [31:0] mask = 32'hFFFF_FFFF);
    logic [31:0] data;
    apb_read_ok(addr, data);
    if ((data & mask) !== (expected & mask)) begin
      error($sformatf(
            "read 0x%03h: 0x%08h, expected 0x%08h (mask 0x%08h)", addr, data, expected, mask));
    end
  endtask

  // ==========================================================================
  // Firmware helpers
  // ==========================================================================
  // Legal tables matching the plant's defaults
  function automatic vf_table_t default_vf_table();
    vf_table_t table_value;
    for (int i = 0; i < VF_ENTRIES; i++) begin
      table_value[i].vcode = VCODE_W'(40 + 6 * i);
      table_value[i].fcode = FCODE_W'(64 + 6 * i);
    end
    return table_value;
  endfunction

  task automatic program_vf_tables(input vf_table_t compute, input vf_table_t uncore);
    for (int i = 0; i < VF_ENTRIES; i++) begin
      apb_write_ok(word(ADDR_VF_COMPUTE0, i), {16'h0, compute[i]});
    end
    for (int i = 0; i < VF_ENTRIES; i++) begin
      apb_write_ok(word(ADDR_VF_UNCORE0, i), {16'h0, uncore[i]});
    end
    u_plant.store_vf_table(RAIL_COMPUTE, compute);
    u_plant.store_vf_table(RAIL_UNCORE, uncore);
  endtask

  task automatic set_safe(input fcode_t fcode, input vcode_t vcode_compute,
                          input vcode_t vcode_uncore);
    apb_write_ok(ADDR_SAFE, {8'h0, vcode_uncore, vcode_compute, fcode});
  endtask

  task automatic commit_and_wait(input longint limit_cycles = 2 * 10_000 * CYCLES_PER_US);
    logic   [31:0] status;
    longint        start;
    apb_write_ok(ADDR_COMMIT, 32'h1 << COMMIT_PENDING);
    start = cycle_count;
    do begin
      apb_read_ok(ADDR_STATUS, status);
      if (status[STATUS_COMMIT_PENDING] && cycle_count - start > limit_cycles) begin
        error($sformatf("commit still pending after %0d cycles", cycle_count - start));
        return;
      end
    end while (status[STATUS_COMMIT_PENDING]);
  endtask

  task automatic enable_and_wait_running(input longint limit_cycles = 4_000_000);
    logic   [31:0] ctrl;
    logic   [31:0] status;
    logic   [31:0] info;
    longint        start;
    apb_read_ok(ADDR_CTRL, ctrl);
    apb_write_ok(ADDR_CTRL, ctrl | (32'h1 << CTRL_EN));
    apb_read_ok(ADDR_STATUS, status);
    if (!status[STATUS_ENABLED]) begin
      apb_read_ok(ADDR_TABLE_ERR_INFO, info);
      error($sformatf("enable refused, TABLE_ERR_INFO 0x%02h", info));
      return;
    end
    start = cycle_count;
    do begin
      wait_cycles(64);
      apb_read_ok(ADDR_STATUS, status);
      if (!status[STATUS_RUNNING] && cycle_count - start > limit_cycles) begin
        error($sformatf(
              "STATUS.RUNNING not set %0d cycles after enable (STATUS 0x%08h)",
              cycle_count - start,
              status
              ));
        return;
      end
    end while (!status[STATUS_RUNNING]);
  endtask

  task automatic load_scenario(input string path);
    int errors;
    u_plant.load_scenario(path, errors);
    if (errors != 0) begin
      error($sformatf("scenario %s: %0d lines in error", path, errors));
    end
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================
  `include "tests_regs.svh"
  `include "tests_seq.svh"
  `include "tests_power.svh"
  `include "tests_droop.svh"
  `include "tests_therm.svh"
  `include "tests_proxy.svh"
  `include "tests_climb.svh"
  `include "tests_climb_price.svh"
  `include "tests_climb_review.svh"
  `include "tests_climb_draws.svh"
  `include "tests_log.svh"
  `include "tests_log_regs.svh"
  `include "tests_gls.svh"
  `include "tests_limit_faults.svh"
  `include "tests_seq_ports.svh"

  initial begin
    bit found;

    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "";
    end
    reset_dut(RESET_CYCLES);

    found = 1'b0;
    run_regs_test(test_name, found);
    if (!found) begin
      run_seq_test(test_name, found);
    end
    if (!found) begin
      run_power_test(test_name, found);
    end
    if (!found) begin
      run_droop_test(test_name, found);
    end
    if (!found) begin
      run_therm_test(test_name, found);
    end
    if (!found) begin
      run_proxy_test(test_name, found);
    end
    if (!found) begin
      run_climb_test(test_name, found);
    end
    if (!found) begin
      run_price_test(test_name, found);
    end
    if (!found) begin
      run_review_test(test_name, found);
    end
    if (!found) begin
      run_draw_test(test_name, found);
    end
    if (!found) begin
      run_log_test(test_name, found);
    end
    if (!found) begin
      run_log_regs_test(test_name, found);
    end
    if (!found) begin
      run_gls_test(test_name, found);
    end
    if (!found) begin
      run_limit_faults_test(test_name, found);
    end
    if (!found) begin
      run_seq_ports_test(test_name, found);
    end
    if (!found) begin
      error($sformatf("unknown test '%s'", test_name));
    end
    finish_test();
  end

endmodule
