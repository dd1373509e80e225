// ============================================================================
// tests_regs.svh : register file and commit tests
// ============================================================================

localparam int unsigned DEFAULT_CYCLES_PER_US = 400;
localparam int unsigned DEFAULT_EPOCH_US = 100;
localparam int unsigned SHORT_EPOCH_US = 10;
localparam int unsigned DELAY_SEARCH_LIMIT = 12;

lyr_reg_model reg_model;

// Set while the unit status words hold their quiet values (never enabled,
// no rail samples, no alert)
bit quiet_valid;

// ============================================================================
// Checked transfers
// ============================================================================
task automatic regs_quiet_reset();
  rail_valid_block = '1;
  oc_alert_inject  = '0;
  freq_ack_inject  = '0;
  reg_ack_inject   = '0;
  reset_dut(RESET_CYCLES);
  reg_model   = new();
  quiet_valid = 1'b1;

  // The limiter first updates its outputs at the first µs tick
  wait_until_cycle(2 * DEFAULT_CYCLES_PER_US + 2);
endtask

task automatic check_write(input addr_t addr, input logic [31:0] data,
                           input logic [3:0] strb = 4'hF);
  bit expected_slverr;
  bit slverr;
  expected_slverr = reg_model.write(addr, data, strb);
  apb_write(addr, data, strb, slverr);
  if (slverr != expected_slverr) begin
    error($sformatf(
          "write 0x%04h = 0x%08h strb %b: pslverr %0d, expected %0d",
          addr,
          data,
          strb,
          slverr,
          expected_slverr
          ));
  end
endtask

// Fields that belong to the register file are compared even when the unit
// state is not predictable
function automatic logic [31:0] own_fields(input int unsigned offset);
  case (offset)
    ADDR_STATUS:     return (32'h1 << STATUS_ENABLED) | (32'h1 << STATUS_COMMIT_PENDING);
    ADDR_IRQ_STATUS: return (32'h1 << IRQ_BIT_TABLE_ERR) | (32'h1 << IRQ_BIT_COMMIT_DONE);
    default:         return 32'h0;
  endcase
endfunction

task automatic check_read(input addr_t addr);
  logic       [31:0] data;
  logic       [31:0] expected;
  logic       [31:0] compare_mask;
  bit                expected_slverr;
  bit                slverr;
  read_kind_e        kind;
  reg_desc_t         entry;

  expected_slverr = reg_model.read(addr, expected, kind);
  apb_read(addr, data, slverr);
  if (slverr != expected_slverr) begin
    error($sformatf("read 0x%04h: pslverr %0d, expected %0d", addr, slverr, expected_slverr));
    return;
  end
  if (expected_slverr) begin
    if (LOG_BASE <= (addr & 16'hFFFC) && (addr & 16'hFFFC) <= LOG_LAST && data !== 32'h0) begin
      error($sformatf("read 0x%04h of the absent log: data 0x%08h, expected 0", addr, data));
    end
    return;
  end
  if ($isunknown(data)) begin
    error($sformatf("read 0x%04h: data 0x%08h has X or Z", addr, data));
    return;
  end

  void'(reg_model.lookup(addr, entry));
  if (kind == READ_EXACT || (kind == READ_QUIET && quiet_valid)) begin
    compare_mask = 32'hFFFF_FFFF;
    // Whether a disabled controller counts as being at the safe point is
    // not fixed, so STATUS.SAFE is left out
    if (entry.offset == ADDR_STATUS) begin
      compare_mask[STATUS_SAFE] = 1'b0;
    end
  end else begin
    compare_mask = own_fields(entry.offset);
  end
  if ((data & compare_mask) !== (expected & compare_mask)) begin
    error($sformatf(
          "read %s (0x%04h): 0x%08h, expected 0x%08h (mask 0x%08h)",
          entry.name,
          addr,
          data,
          expected,
          compare_mask
          ));
  end
endtask

task automatic check_all_registers();
  foreach (reg_model.regs[i]) begin
    check_read(addr_t'(reg_model.regs[i].offset));
  end
  check_irq_pin();
endtask

// irq is registered, so it is compared two cycles after the last transfer
// The droop and thermal units set interrupt bits that the register model
// does not predict, so with them built the pin is held against the status
// read back just before and just after it is sampled
task automatic check_irq_pin();
  logic        expected;
  logic        expected_after;
  logic [31:0] status;
  expected = reg_model.irq_expected(reg_model.value[ADDR_IRQ_ENABLE]) [0];
  expected_after = expected;
  if (irq_kind() == READ_VOLATILE) begin
    apb_read_ok(ADDR_IRQ_STATUS, status);
    expected = |(status & reg_model.value[ADDR_IRQ_ENABLE]);
  end
  wait_cycles(2);
  if (irq_kind() == READ_VOLATILE && irq !== expected) begin
    apb_read_ok(ADDR_IRQ_STATUS, status);
    expected_after = |(status & reg_model.value[ADDR_IRQ_ENABLE]);
  end
  if (quiet_valid && irq !== expected && irq !== expected_after) begin
    error($sformatf(
          "irq %b, expected %b (IRQ_STATUS 0x%04h, IRQ_ENABLE 0x%04h)",
          irq,
          expected,
          reg_model.irq_status,
          reg_model.value[ADDR_IRQ_ENABLE]
          ));
  end
endtask

// Level of irq during a given cycle, sampled at the edge that ends it
task automatic irq_during(input longint cycle, output logic level);
  wait_until_cycle(cycle + 1);
  level = irq;
endtask

// ============================================================================
// Firmware steps through the model
// ============================================================================
task automatic model_program_tables(input vf_table_t compute, input vf_table_t uncore,
                                    input fcode_t safe_fcode, input vcode_t safe_vcode_compute,
                                    input vcode_t safe_vcode_uncore);
  for (int i = 0; i < VF_ENTRIES; i++) begin
    check_write(word(ADDR_VF_COMPUTE0, i), {16'h0, compute[i]});
    check_write(word(ADDR_VF_UNCORE0, i), {16'h0, uncore[i]});
  end
  check_write(ADDR_SAFE, {8'h0, safe_vcode_uncore, safe_vcode_compute, safe_fcode});
  u_plant.store_vf_table(RAIL_COMPUTE, compute);
  u_plant.store_vf_table(RAIL_UNCORE, uncore);
endtask

task automatic model_program_legal();
  vf_table_t table_value;
  table_value = default_vf_table();
  model_program_tables(table_value, table_value, table_value[0].fcode, table_value[0].vcode,
                       table_value[0].vcode);
endtask

// Polls COMMIT until the pending flag clears, then applies the commit
task automatic model_wait_commit(input longint limit_cycles);
  logic   [31:0] data;
  longint        start;
  start = cycle_count;
  do begin
    apb_read_ok(ADDR_COMMIT, data);
    if (data[COMMIT_PENDING] && cycle_count - start > limit_cycles) begin
      error($sformatf("COMMIT.PENDING still set after %0d cycles", cycle_count - start));
      return;
    end
  end while (data[COMMIT_PENDING]);
  reg_model.commit();
endtask

// Unit values that follow the active copies are refreshed once per µs, and a
// random commit can set the µs up to 1023 cycles long
task automatic settle_after_commit();
  wait_cycles(4 * 1024);
endtask

task automatic read_at(input longint setup_cycle, input addr_t addr, output logic [31:0] data);
  wait_until_cycle(setup_cycle);
  apb_read_ok(addr, data);
endtask

// Value of TIMESTAMP in a cycle while the active CYCLES_PER_US has stayed
// at its reset value: the n-th µs tick is high in cycle n × 400 and
// TIMESTAMP steps at the edge that raises it
function automatic logic [31:0] timestamp_in_cycle(input longint cycle);
  return 32'(cycle / DEFAULT_CYCLES_PER_US);
endfunction

// First cycle that sees EPOCH_COUNT and the commit of the epoch tick high
// in cycle `tick`
function automatic longint after_tick(input longint tick);
  return tick + 1;
endfunction

// ============================================================================
// Tests
// ============================================================================
task automatic test_smoke();
  apb_check(ADDR_ID, ID_VALUE);
  apb_check(ADDR_UNITS, UNITS_VALUE);
endtask

// ----------------------------------------------------------------------------
// Reset values
// ----------------------------------------------------------------------------
task automatic test_reg_reset_values();
  logic [31:0] data;
  longint setup;
  addr_t log_words[] = '{
      16'h800,
      16'hBFC,
      16'hC00,
      16'hCFC,
      16'hD00,
      16'hD4C,
      16'hE00,
      16'hE04,
      16'hE08,
      16'hFFC
  };

  regs_quiet_reset();

  // Timestamp and epoch count
  setup = current_cycle();
  apb_read_ok(ADDR_TIMESTAMP, data);
  if (data !== timestamp_in_cycle(setup)) begin
    error($sformatf(
          "TIMESTAMP %0d in cycle %0d after reset, expected %0d",
          data,
          setup,
          timestamp_in_cycle(
              setup
          )
          ));
  end
  apb_check(ADDR_EPOCH_COUNT, 32'h0);

  check_all_registers();

  // Absent log
  foreach (log_words[i]) begin
    check_read(log_words[i]);
  end

  // Outputs at reset
  if (irq !== 1'b0 || emergency_shutdown !== 1'b0) begin
    error($sformatf("irq %b, emergency_shutdown %b after reset", irq, emergency_shutdown));
  end
  if (freq_req !== '0 || reg_cmd_valid !== '0 || stretch_req !== '0 || throttle_level !== '0) begin
    error("a cluster or rail output is not idle after reset");
  end
  for (int c = 0; c < NUM_CLUSTERS; c++) begin
    if (freq_code[c] !== reg_model.value[ADDR_SAFE][7:0]) begin
      error($sformatf(
            "freq_code[%0d] 0x%02h, expected the SAFE.FCODE reset value 0x%02h",
            c,
            freq_code[c],
            reg_model.value[ADDR_SAFE][7:0]
            ));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Access types
// ----------------------------------------------------------------------------
task automatic test_reg_access_types();
  logic [31:0] pattern;

  regs_quiet_reset();

  // CTRL.EN and COMMIT are left out of the patterns because they start an
  // enable or a commit, and are tested below.
  for (int pass = 0; pass < 4; pass++) begin
    foreach (reg_model.regs[i]) begin
      case (pass)
        0:       pattern = 32'hFFFF_FFFF;
        1:       pattern = 32'h0000_0000;
        default: pattern = $urandom;
      endcase
      case (reg_model.regs[i].offset)
        ADDR_COMMIT: ;
        ADDR_CTRL:   check_write(ADDR_CTRL, pattern & ~32'h3);
        default:     check_write(addr_t'(reg_model.regs[i].offset), pattern);
      endcase
    end
    check_all_registers();
  end

  // W1S
  check_write(ADDR_COMMIT, 32'hFFFF_FFFE);
  check_read(ADDR_COMMIT);
  check_write(ADDR_COMMIT, 32'h1);
  check_read(ADDR_COMMIT);
  check_read(ADDR_STATUS);
  model_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  settle_after_commit();
  check_all_registers();

  // Safe-point request
  check_write(ADDR_CTRL, 32'h1 << CTRL_SAFE_REQ);
  check_read(ADDR_CTRL);
  check_write(ADDR_CTRL, 32'h0);
  check_read(ADDR_CTRL);
  quiet_valid = 1'b0;

  // Refused enable (SAFE.FCODE of 0 is never legal)
  check_write(ADDR_SAFE, 32'h0020_2000);
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_read(ADDR_CTRL);
  check_read(ADDR_TABLE_ERR_INFO);

  // W1C
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_IRQ_STATUS, 32'h0);
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_COMMIT_DONE);
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF);
  check_read(ADDR_IRQ_STATUS);

  check_all_registers();
endtask

// ----------------------------------------------------------------------------
// Error responses
// ----------------------------------------------------------------------------
task automatic test_reg_pslverr();
  logic [31:0] data;
  addr_t addr;
  addr_t high_words[] = '{
      16'h1000,
      16'h1004,
      16'h1008,
      16'h100C,
      16'h1100,
      16'h1300,
      16'h2000,
      16'h4000,
      16'h7FFC,
      16'h8000,
      16'h8008,
      16'hF000,
      16'hFFF8,
      16'hFFFC
  };

  regs_quiet_reset();

  // Unmapped words of the register file
  for (int unsigned offset = 0; offset < REG_SPACE; offset += 4) begin
    if (!reg_model.is_mapped(offset)) begin
      check_read(addr_t'(offset));
      check_write(addr_t'(offset), $urandom);
    end
  end

  // Above 4 KiB
  foreach (high_words[i]) begin
    check_read(high_words[i]);
    check_write(high_words[i], $urandom);
  end
  foreach (reg_model.regs[i]) begin
    if (i % 7 == 0) begin
      addr = addr_t'(reg_model.regs[i].offset) | addr_t'((1 + $urandom_range(14)) << 12);
      check_write(addr, $urandom);
      check_read(addr);
    end
  end
  repeat (256) begin
    addr = addr_t'($urandom_range(APB_SPACE - 1, REG_SPACE));
    check_write(addr, $urandom, 4'($urandom));
    check_read(addr);
  end

  // Read-only writes
  foreach (reg_model.regs[i]) begin
    if (reg_model.regs[i].access inside {ACC_RO, ACC_ACTIVE}) begin
      check_write(addr_t'(reg_model.regs[i].offset), $urandom);
    end
  end

  // Address bits 1 and 0
  check_write(ADDR_IRQ_ENABLE | 16'h1, 32'h0000_00A5);
  check_read(ADDR_IRQ_ENABLE | 16'h3);
  check_write(ADDR_IRQ_ENABLE | 16'h2, 32'h0000_5A00);
  check_read(ADDR_IRQ_ENABLE);
  check_read(ADDR_ID | 16'h2);
  check_write(ADDR_IRQ_ENABLE, 32'h0);

  check_all_registers();

  // Table writes while enabled
  model_program_legal();
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  quiet_valid = 1'b0;
  check_write(ADDR_SAFE, 32'h0030_3010);
  for (int i = 0; i < VF_WORDS; i += 5) begin
    check_write(word(ADDR_VF_COMPUTE0, i), $urandom);
    check_write(word(ADDR_VF_UNCORE0, i), $urandom);
  end
  for (int i = 0; i < LEAK_WORDS; i += 9) begin
    check_write(word(ADDR_LEAK0, i), $urandom);
  end
  for (int i = 0; i < ACT_WEIGHT_WORDS; i += 3) begin
    check_write(word(ADDR_ACT_WEIGHT0, i), $urandom);
    check_write(word(ADDR_ZONE_MAP0, i), $urandom);
  end
  check_read(ADDR_STATUS);
  check_read(ADDR_CTRL);

  // Second enable
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_write(ADDR_SAFE, 32'h0);

  // Disable
  check_write(ADDR_CTRL, 32'h0);
  check_write(ADDR_SAFE, 32'h0031_3110);
  check_write(word(ADDR_LEAK0, 3), 32'h1234);

  // Absent log windows
  for (int unsigned offset = LOG_BASE; offset <= LOG_LAST; offset += 4) begin
    check_read(addr_t'(offset));
    if (offset % 64 == 0) begin
      check_write(addr_t'(offset), $urandom);
    end
  end

  foreach (reg_model.regs[i]) begin
    if (reg_model.regs[i].access inside {ACC_TBL, ACC_SH, ACC_RW}) begin
      check_read(addr_t'(reg_model.regs[i].offset));
    end
  end
endtask

// ----------------------------------------------------------------------------
// Byte strobes
// ----------------------------------------------------------------------------
task automatic test_reg_byte_strobes();
  regs_quiet_reset();

  // Storage registers
  foreach (reg_model.regs[i]) begin
    if (reg_model.regs[i].access inside {ACC_SH, ACC_TBL} ||
        reg_model.regs[i].offset == ADDR_IRQ_ENABLE) begin
      for (int strb = 0; strb < 16; strb++) begin
        check_write(addr_t'(reg_model.regs[i].offset), $urandom, 4'(strb));
        check_read(addr_t'(reg_model.regs[i].offset));
      end
    end
  end

  // CTRL, COMMIT and FAULT_CLEAR
  check_write(ADDR_CTRL, 32'h3, 4'b1110);
  check_read(ADDR_CTRL);
  check_write(ADDR_CTRL, 32'hFFFF_FF00, 4'b1111);
  check_read(ADDR_CTRL);
  check_write(ADDR_COMMIT, 32'hFFFF_FFFF, 4'b1110);
  check_read(ADDR_COMMIT);
  check_write(ADDR_FAULT_CLEAR, 32'hFFFF_FFFF, 4'b0000);

  // IRQ_STATUS (TABLE_ERR in byte 0, OC_UNCORE in byte 1)
  check_write(ADDR_SAFE, 32'h0020_2000);
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  raise_oc_alert(RAIL_UNCORE);
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b1101);
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_IRQ_STATUS, 32'hFFFF_FFFF, 4'b0010);
  check_read(ADDR_IRQ_STATUS);

  check_all_registers();
endtask

// Pulses an overcurrent alert and waits until the unit state is quiet again
task automatic raise_oc_alert(input int rail);
  logic [31:0] telem_cfg;
  telem_cfg = reg_model.value[active_of(ADDR_TELEM_CFG)];
  oc_alert_inject <= oc_alert_inject | (NUM_RAILS'(1) << rail);
  wait_cycles(8);
  oc_alert_inject <= oc_alert_inject & ~(NUM_RAILS'(1) << rail);
  reg_model.set_irq(rail == RAIL_COMPUTE ? IRQ_BIT_OC_COMPUTE : IRQ_BIT_OC_UNCORE);
  wait_cycles((telem_cfg[23:16] + 2) * reg_model.value[active_of(ADDR_TIMEBASE)][9:0] + 8);
endtask

// ----------------------------------------------------------------------------
// Commit: every active copy moves at one epoch tick
// ----------------------------------------------------------------------------
task automatic test_commit_atomic();
  addr_t         shadows      [$];
  bit            seen_old     [$];
  bit            seen_new     [$];
  logic   [31:0] old_values   [$];
  logic   [31:0] epoch_first;
  logic   [31:0] epoch_second;
  logic   [31:0] data;
  logic   [31:0] expected;
  logic   [31:0] timebase;
  longint        setup;
  longint        tick;
  int            index;
  int            remaining;

  regs_quiet_reset();
  set_max_cycles(6 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);

  // New shadow values and a 10 µs epoch
  foreach (reg_model.regs[i]) begin
    if (reg_model.regs[i].access == ACC_SH) begin
      shadows.push_back(addr_t'(reg_model.regs[i].offset));
      old_values.push_back(reg_model.value[reg_model.regs[i].offset+ACTIVE_OFFSET]);
      seen_old.push_back(1'b0);
      seen_new.push_back(1'b0);
    end
  end
  foreach (shadows[i]) begin
    if (shadows[i] == ADDR_TIMEBASE) begin
      timebase = 32'(DEFAULT_CYCLES_PER_US) | (32'(SHORT_EPOCH_US) << TIMEBASE_EPOCH_LSB);
      check_write(shadows[i], timebase);
    end else begin
      check_write(shadows[i], ~old_values[i]);
    end
  end
  check_all_registers();
  check_write(ADDR_COMMIT, 32'h1);

  // An active copy read between two equal epoch counts must match that
  // epoch. The first boundary is the tick of cycle 100 × 400.
  tick      = DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US;
  index     = 0;
  remaining = shadows.size();
  while (remaining > 0) begin
    setup = current_cycle();
    apb_read_ok(ADDR_EPOCH_COUNT, epoch_first);
    apb_read_ok(active_of(shadows[index]), data);
    apb_read_ok(ADDR_EPOCH_COUNT, epoch_second);
    if (epoch_first !== ((setup >= after_tick(tick)) ? 32'd1 : 32'd0)) begin
      error(
          $sformatf(
          "EPOCH_COUNT %0d in cycle %0d, epoch tick expected in cycle %0d", epoch_first, setup, tick
          ));
    end
    if (epoch_first === epoch_second) begin
      expected = (epoch_first == 0) ? old_values[index] : reg_model.value[shadows[index]];
      if (data !== expected) begin
        error($sformatf(
              "active 0x%04h in epoch %0d: 0x%08h, expected 0x%08h",
              active_of(
                  shadows[index]
              ),
              epoch_first,
              data,
              expected
              ));
      end
      if (epoch_first == 0) begin
        seen_old[index] = 1'b1;
      end else if (!seen_new[index]) begin
        seen_new[index] = 1'b1;
        remaining--;
      end
    end
    index = (index + 1) % shadows.size();
    if (cycle_count > 4 * tick) begin
      error("commit not seen on every active copy");
      break;
    end
  end
  foreach (seen_old[i]) begin
    if (!seen_old[i]) begin
      error($sformatf("active 0x%04h never read before the commit", active_of(shadows[i])));
    end
  end
  reg_model.commit();
  check_read(ADDR_COMMIT);
  check_read(ADDR_IRQ_STATUS);

  // New epoch length
  tick = tick + SHORT_EPOCH_US * DEFAULT_CYCLES_PER_US;
  read_at(tick - 1, ADDR_EPOCH_COUNT, data);
  if (data !== 32'd1) begin
    error($sformatf("EPOCH_COUNT %0d in cycle %0d, expected 1", data, tick - 1));
  end
  read_at(after_tick(tick), ADDR_EPOCH_COUNT, data);
  if (data !== 32'd2) begin
    error($sformatf(
          "EPOCH_COUNT %0d in cycle %0d, expected 2 after the 10 µs epoch", data, after_tick(tick)
          ));
  end
  setup = current_cycle();
  apb_read_ok(ADDR_TIMESTAMP, data);
  if (data !== timestamp_in_cycle(setup)) begin
    error($sformatf(
          "TIMESTAMP %0d in cycle %0d, expected %0d", data, setup, timestamp_in_cycle(setup)));
  end

  settle_after_commit();
  check_all_registers();
endtask

// ----------------------------------------------------------------------------
// Requests meeting in one cycle
// ----------------------------------------------------------------------------
// Commits a 10 µs epoch at the first boundary, after which the epoch ticks
// fall every 4000 cycles from cycle 40000
task automatic short_epochs(output longint first_tick, output longint period);
  check_write(ADDR_TIMEBASE,
              32'(DEFAULT_CYCLES_PER_US) | (32'(SHORT_EPOCH_US) << TIMEBASE_EPOCH_LSB));
  check_write(ADDR_COMMIT, 32'h1);
  first_tick = DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US;
  period     = SHORT_EPOCH_US * DEFAULT_CYCLES_PER_US;
  wait_until_cycle(after_tick(first_tick));
  reg_model.commit();
  check_read(active_of(ADDR_TIMEBASE));
  check_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_COMMIT_DONE);
endtask

function automatic longint next_tick(input longint first_tick, input longint period,
                                     input longint margin);
  longint tick;
  tick = first_tick;
  while (tick < current_cycle() + margin) begin
    tick += period;
  end
  return tick;
endfunction

// Returns how many cycles after a rising oc_alert pin IRQ_STATUS.OC_COMPUTE
// is first read as set, or 0 when it is never seen
task automatic oc_irq_delay(output int delay);
  logic   [31:0] data;
  longint        rise;
  delay = 0;
  for (int d = 0; d < DELAY_SEARCH_LIMIT && delay == 0; d++) begin
    wait_cycles(4);
    apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_OC_COMPUTE);
    rise = current_cycle();
    oc_alert_inject[RAIL_COMPUTE] <= 1'b1;
    read_at(rise + d, ADDR_IRQ_STATUS, data);
    if (data[IRQ_BIT_OC_COMPUTE]) begin
      delay = d;
    end
    oc_alert_inject[RAIL_COMPUTE] <= 1'b0;
  end
  wait_cycles(4);
  apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_OC_COMPUTE);
  if (delay == 0) begin
    error("IRQ_STATUS.OC_COMPUTE never set by a rising oc_alert");
  end
endtask

// Raises the compute alert in cycle `rise` and runs a write whose access
// phase is cycle `access`
task automatic alert_with_write(input longint rise, input longint access, input addr_t addr,
                                input logic [31:0] data);
  fork
    begin
      wait_until_cycle(rise);
      oc_alert_inject[RAIL_COMPUTE] <= 1'b1;
    end
    begin
      wait_until_cycle(access - 1);
      apb_write_ok(addr, data);
    end
  join
endtask

task automatic test_commit_same_cycle();
  logic   [31:0] data;
  logic   [31:0] value_a;
  logic   [31:0] value_b;
  logic          level;
  longint        first_tick;
  longint        period;
  longint        tick;
  longint        rise;
  longint        set_cycle;
  int            delay;
  int            counted;

  regs_quiet_reset();
  set_max_cycles(40 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  short_epochs(first_tick, period);

  // Shadow write in the commit cycle
  value_a = 32'h1111_1111;
  value_b = 32'h2222_2222;
  check_write(ADDR_FIXED0, value_a);
  check_write(ADDR_COMMIT, 32'h1);
  tick = next_tick(first_tick, period, 64);
  wait_until_cycle(tick - 1);
  reg_model.commit();
  check_write(ADDR_FIXED0, value_b);
  check_read(active_of(ADDR_FIXED0));
  check_read(ADDR_FIXED0);
  check_read(ADDR_COMMIT);
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * period);
  check_read(active_of(ADDR_FIXED0));

  // COMMIT while pending
  check_write(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_COMMIT_DONE);
  check_write(ADDR_FIXED1, 32'h3333_3333);
  check_write(ADDR_COMMIT, 32'h1);
  check_write(ADDR_COMMIT, 32'h1);
  check_read(ADDR_COMMIT);
  model_wait_commit(2 * period);
  check_read(ADDR_IRQ_STATUS);
  check_write(ADDR_FIXED1, 32'h4444_4444);
  tick = next_tick(first_tick, period, 0);
  wait_until_cycle(after_tick(tick) + 2);
  check_read(ADDR_COMMIT);
  check_read(active_of(ADDR_FIXED1));

  // COMMIT in the commit cycle
  check_write(ADDR_COMMIT, 32'h1);
  tick = next_tick(first_tick, period, 64);
  wait_until_cycle(tick - 1);
  reg_model.commit();
  check_write(ADDR_COMMIT, 32'h1);
  check_read(ADDR_COMMIT);
  check_read(active_of(ADDR_FIXED1));
  check_write(ADDR_FIXED1, 32'h5555_5555);
  model_wait_commit(2 * period);
  check_read(active_of(ADDR_FIXED1));
  check_read(ADDR_COMMIT);

  // W1C in the set cycle
  quiet_valid = 1'b0;
  oc_irq_delay(delay);
  note($sformatf("IRQ_STATUS.OC_COMPUTE reads as set %0d cycles after oc_alert rises", delay));
  if (delay > 0) begin
    set_cycle = delay - 1;

    wait_cycles(16);
    rise = current_cycle() + 4;
    alert_with_write(rise, rise + set_cycle, ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_OC_COMPUTE);
    oc_alert_inject[RAIL_COMPUTE] <= 1'b0;
    apb_read_ok(ADDR_IRQ_STATUS, data);
    if (!data[IRQ_BIT_OC_COMPUTE]) begin
      error("W1C in the set cycle cleared IRQ_STATUS.OC_COMPUTE");
    end

    // W1C one cycle later
    wait_cycles(16);
    apb_write_ok(ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_OC_COMPUTE);
    rise = current_cycle() + 4;
    alert_with_write(rise, rise + set_cycle + 1, ADDR_IRQ_STATUS, 32'h1 << IRQ_BIT_OC_COMPUTE);
    oc_alert_inject[RAIL_COMPUTE] <= 1'b0;
    apb_read_ok(ADDR_IRQ_STATUS, data);
    if (data[IRQ_BIT_OC_COMPUTE]) begin
      error("W1C one cycle after the set cycle left IRQ_STATUS.OC_COMPUTE set");
    end

    // IRQ_ENABLE in the set cycle
    wait_cycles(16);
    apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
    apb_write_ok(ADDR_IRQ_ENABLE, 32'h0);
    wait_cycles(4);
    rise = current_cycle() + 4;
    alert_with_write(rise, rise + set_cycle, ADDR_IRQ_ENABLE, 32'h1 << IRQ_BIT_OC_COMPUTE);
    oc_alert_inject[RAIL_COMPUTE] <= 1'b0;
    irq_during(rise + set_cycle + 1, level);
    if (level !== 1'b0) begin
      error("irq high in the cycle after IRQ_ENABLE and the status bit were set");
    end
    irq_during(rise + set_cycle + 2, level);
    if (level !== 1'b1) begin
      error("irq low two cycles after IRQ_ENABLE and the status bit were set");
    end
    apb_write_ok(ADDR_IRQ_ENABLE, 32'h0);
    apb_write_ok(ADDR_IRQ_STATUS, 32'hFFFF);
  end

  // Counter read in its increment cycle
  for (int n = 0; n < 8; n++) begin
    tick = (current_cycle() / DEFAULT_CYCLES_PER_US + 2) * DEFAULT_CYCLES_PER_US;
    read_at(tick + n % 4 - 2, ADDR_TIMESTAMP, data);
    if (data !== timestamp_in_cycle(tick + n % 4 - 2)) begin
      error($sformatf(
            "TIMESTAMP %0d with the setup phase in cycle %0d, expected %0d",
            data,
            tick + n % 4 - 2,
            timestamp_in_cycle(
                tick + n % 4 - 2
            )
            ));
    end
  end

  // Unexpected clock acknowledges
  apb_read_ok(ADDR_CLK_UNEXP, data);
  counted = data[15:0];
  for (int n = 0; n < 4; n++) begin
    rise = current_cycle() + 2;
    fork
      begin
        wait_until_cycle(rise);
        freq_ack_inject[n] <= 1'b1;
        wait_cycles(4);
        freq_ack_inject[n] <= 1'b0;
      end
      begin
        read_at(rise + n, ADDR_CLK_UNEXP, data);
      end
    join
    if (data[15:0] != counted && data[15:0] != counted + 1) begin
      error($sformatf(
            "CLK_UNEXP %0d read during its step, expected %0d or %0d",
            data[15:0],
            counted,
            counted + 1
            ));
    end
    wait_cycles(8);
    counted++;
    apb_read_ok(ADDR_CLK_UNEXP, data);
    if (data[15:0] != counted) begin
      error($sformatf(
            "CLK_UNEXP %0d after %0d unexpected acknowledges, expected %0d",
            data[15:0],
            n + 1,
            counted
            ));
    end
  end
  apb_read_ok(ADDR_IRQ_STATUS, data);
  if (!data[IRQ_BIT_UNEXP_ACK]) begin
    error("IRQ_STATUS.UNEXP_ACK not set by an unexpected freq_ack");
  end
endtask

// ----------------------------------------------------------------------------
// Refused enables
// ----------------------------------------------------------------------------
typedef enum int {
  FAULT_COMPUTE_VCODE,
  FAULT_COMPUTE_FCODE,
  FAULT_UNCORE_VCODE,
  FAULT_UNCORE_FCODE,
  FAULT_SAFE_FCODE_ZERO,
  FAULT_SAFE_FCODE_HIGH,
  FAULT_SAFE_VCODE_C,
  FAULT_SAFE_VCODE_U,
  FAULT_NO_USABLE,
  FAULT_ALL,
  FAULT_NONE
} table_fault_e;

task automatic test_enable_refused();
  vf_table_t compute;
  vf_table_t uncore;
  fcode_t    safe_fcode;
  vcode_t    safe_vcode_compute;
  vcode_t    safe_vcode_uncore;
  vcode_t    guard;
  vcode_t    guard_active;

  regs_quiet_reset();
  guard_active = '0;

  for (int fault = FAULT_COMPUTE_VCODE; fault <= FAULT_NONE; fault++) begin
    compute            = default_vf_table();
    uncore             = default_vf_table();
    // Equal neighbours and a safe point on entry 0 are still legal
    compute[7]         = compute[6];
    uncore[20]         = uncore[19];
    safe_fcode         = compute[0].fcode;
    safe_vcode_compute = compute[0].vcode;
    safe_vcode_uncore  = uncore[0].vcode;

    if (fault == FAULT_COMPUTE_VCODE || fault == FAULT_ALL) compute[5].vcode = compute[4].vcode - 1;
    if (fault == FAULT_COMPUTE_FCODE || fault == FAULT_ALL)
      compute[31].fcode = compute[30].fcode - 1;
    if (fault == FAULT_UNCORE_VCODE || fault == FAULT_ALL) uncore[12].vcode = 8'h00;
    if (fault == FAULT_UNCORE_FCODE || fault == FAULT_ALL) uncore[1].fcode = uncore[0].fcode - 1;
    if (fault == FAULT_SAFE_FCODE_ZERO) safe_fcode = 8'h00;
    if (fault == FAULT_SAFE_FCODE_HIGH || fault == FAULT_ALL) safe_fcode = compute[0].fcode + 1;
    if (fault == FAULT_SAFE_VCODE_C || fault == FAULT_ALL)
      safe_vcode_compute = compute[0].vcode - 1;
    if (fault == FAULT_SAFE_VCODE_U || fault == FAULT_ALL) safe_vcode_uncore = uncore[0].vcode - 1;

    // A compute guard that takes entry 0 one code past 255
    guard = '0;
    if (fault == FAULT_NO_USABLE || fault == FAULT_ALL) guard = VCODE_W'(256 - int'(compute[0].vcode));
    if (guard != guard_active) begin
      check_write(ADDR_RAIL_CFG, 32'(guard));
      check_write(ADDR_COMMIT, 32'h1);
      model_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
      check_read(active_of(ADDR_RAIL_CFG));
      guard_active = guard;
    end

    model_program_tables(compute, uncore, safe_fcode, safe_vcode_compute, safe_vcode_uncore);
    check_write(ADDR_IRQ_STATUS, 32'hFFFF);

    // Enable, then a table write right after it
    check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
    check_write(word(ADDR_LEAK0, fault), 32'(fault));
    if (reg_model.enabled) begin
      quiet_valid = 1'b0;
    end
    check_read(ADDR_CTRL);
    check_read(ADDR_STATUS);
    check_read(ADDR_TABLE_ERR_INFO);
    check_read(ADDR_IRQ_STATUS);
    check_read(word(ADDR_LEAK0, fault));
    if (reg_model.enabled) begin
      check_write(ADDR_CTRL, 32'h0);
      check_write(ADDR_SAFE, 32'h0);
      check_read(ADDR_SAFE);
    end
  end
endtask

// ----------------------------------------------------------------------------
// Events of the register file
// ----------------------------------------------------------------------------
longint regs_event_cycles[$];

task automatic regs_watch_events();
  forever begin
    @(posedge clk);
    if (u_dut.event_bus.ev_regs.valid === 1'b1) begin
      regs_event_cycles.push_back(current_cycle() - 1);
    end
  end
endtask

// Pops the FIFO and compares the entries of source 0 with the model's events,
// in order. With consecutive set the events must have been presented in
// consecutive cycles, from the cycle after first_tick when it is not 0.
task automatic regs_check_events(input string where, input longint first_tick = 0,
                                 input bit consecutive = 1'b1);
  logic [31:0] count;
  logic [31:0] low;
  logic [31:0] high;
  logic [27:0] logged[$];
  longint      first;
  int          pops;

  wait_cycles(32);
  pops = 0;
  apb_read_ok(ADDR_LOG_FIFO_COUNT, count);
  while (count[7:0] != 0 && pops < 256) begin
    apb_read_ok(ADDR_LOG_FIFO_LOW, low);
    apb_read_ok(ADDR_LOG_FIFO_HIGH, high);
    if (low[31:28] == 4'(REG_EVENT_SOURCE)) logged.push_back(low[27:0]);
    pops++;
    apb_read_ok(ADDR_LOG_FIFO_COUNT, count);
  end

  if (logged.size() != reg_model.events.size()) begin
    error($sformatf("%s: %0d events of source 0 logged, expected %0d", where, logged.size(),
                    reg_model.events.size()));
  end
  foreach (reg_model.events[n]) begin
    if (n < logged.size() && logged[n] !== reg_model.events[n]) begin
      error($sformatf("%s: event %0d code 0x%02h data 0x%04h, expected code 0x%02h data 0x%04h",
                      where, n, logged[n][27:20], logged[n][15:0], reg_model.events[n][27:20],
                      reg_model.events[n][15:0]));
    end
  end

  if (regs_event_cycles.size() != reg_model.events.size()) begin
    error($sformatf("%s: %0d events of source 0 presented, expected %0d", where,
                    regs_event_cycles.size(), reg_model.events.size()));
  end else if (consecutive && regs_event_cycles.size() > 0) begin
    first = (first_tick != 0) ? first_tick + 1 : regs_event_cycles[0];
    foreach (regs_event_cycles[n]) begin
      if (regs_event_cycles[n] != first + n) begin
        error($sformatf("%s: event %0d presented in cycle %0d, expected %0d", where, n,
                        regs_event_cycles[n], first + n));
      end
    end
  end

  reg_model.events.delete();
  regs_event_cycles.delete();
endtask

// A commit made while enabled that leaves no usable compute entry logs its
// commit event and then a table error with TABLE_ERR_INFO bit 5, also when it
// meets an enable check or a disable. A commit that restores the entry, or one
// made while disabled, logs only its commit event.
task automatic test_guard_commit_no_usable_entry_event();
  vf_table_t table_value;
  vcode_t    guard_none;
  longint    first_tick;
  longint    period;
  longint    tick;
  logic [31:0] drops;

  regs_quiet_reset();
  set_max_cycles(40 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  fork
    regs_watch_events();
  join_none
  short_epochs(first_tick, period);
  table_value = default_vf_table();
  model_program_tables(table_value, table_value, table_value[0].fcode, table_value[0].vcode,
                       table_value[0].vcode);
  guard_none = VCODE_W'(256 - int'(table_value[0].vcode));
  regs_check_events("before the enable");

  // Running
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  quiet_valid = 1'b0;
  regs_check_events("enable");
  check_write(ADDR_RAIL_CFG, 32'(guard_none));
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * period);
  check_read(ADDR_TABLE_ERR_INFO);
  check_read(ADDR_IRQ_STATUS);
  regs_check_events("guard committed while running");

  check_write(ADDR_RAIL_CFG, 32'h0);
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * period);
  check_read(ADDR_TABLE_ERR_INFO);
  regs_check_events("guard restored");

  // Disable in the commit cycle
  check_write(ADDR_RAIL_CFG, 32'(guard_none));
  check_write(ADDR_COMMIT, 32'h1);
  tick = next_tick(first_tick, period, 64);
  wait_until_cycle(tick - 1);
  reg_model.commit(1'b1);
  check_write(ADDR_CTRL, 32'h0);
  check_read(ADDR_TABLE_ERR_INFO);
  regs_check_events("disable in the commit cycle", tick);

  // Commit while disabled
  check_write(ADDR_RAIL_CFG, 32'h0);
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * period);
  regs_check_events("guard restored while disabled");

  // Commit in the check cycle of an enable that passes
  check_write(ADDR_RAIL_CFG, 32'(guard_none));
  check_write(ADDR_COMMIT, 32'h1);
  tick = next_tick(first_tick, period, 64);
  wait_until_cycle(tick - 2);
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  reg_model.commit();
  check_read(ADDR_CTRL);
  check_read(ADDR_TABLE_ERR_INFO);
  regs_check_events("commit in the check cycle", tick);

  // Commit in the cycle of the CTRL write that sets EN, which the check then
  // refuses on the new guard
  check_write(ADDR_CTRL, 32'h0);
  check_write(ADDR_RAIL_CFG, 32'h0);
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * period);
  regs_check_events("disable and restore", 0, 1'b0);
  check_write(ADDR_RAIL_CFG, 32'(guard_none));
  check_write(ADDR_COMMIT, 32'h1);
  tick = next_tick(first_tick, period, 64);
  wait_until_cycle(tick - 1);
  reg_model.commit();
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_read(ADDR_CTRL);
  check_read(ADDR_TABLE_ERR_INFO);
  regs_check_events("commit in the cycle of the enable write", tick);

  apb_read_ok(ADDR_LOG_DROP, drops);
  if (drops != 0) error($sformatf("LOG_DROP %0d", drops));
endtask

// ----------------------------------------------------------------------------
// Interrupt pin
// ----------------------------------------------------------------------------
task automatic write_enable_and_check_irq(input logic [31:0] enable_mask);
  longint access;
  logic   level;
  logic   level_old;
  logic   level_new;
  level_old = reg_model.irq_expected(reg_model.value[ADDR_IRQ_ENABLE])[0];
  level_new = reg_model.irq_expected(enable_mask)[0];
  access    = current_cycle() + 1;
  check_write(ADDR_IRQ_ENABLE, enable_mask);
  irq_during(access + 1, level);
  if (level !== level_old) begin
    error($sformatf("irq %b in the cycle after the IRQ_ENABLE write, expected %b", level, level_old
          ));
  end
  irq_during(access + 2, level);
  if (level !== level_new) begin
    error($sformatf("irq %b two cycles after the IRQ_ENABLE write, expected %b", level, level_new));
  end
endtask

task automatic clear_and_check_irq(input int bit_index);
  logic [31:0] status;
  longint access;
  logic level;
  logic level_new;
  access = current_cycle() + 1;
  check_write(ADDR_IRQ_STATUS, 32'h1 << bit_index);
  level_new = reg_model.irq_expected(reg_model.value[ADDR_IRQ_ENABLE]) [0];
  irq_during(access + 2, level);
  if (level !== level_new) begin
    apb_read_ok(ADDR_IRQ_STATUS, status);
    error($sformatf(
          "irq %b two cycles after clearing bit %0d, expected %b (IRQ_STATUS 0x%04h)",
          level,
          bit_index,
          level_new,
          status
          ));
  end
endtask

task automatic test_irq_set_clear();
  int sources[] = '{
      IRQ_BIT_TABLE_ERR,
      IRQ_BIT_COMMIT_DONE,
      IRQ_BIT_OC_COMPUTE,
      IRQ_BIT_OC_UNCORE,
      IRQ_BIT_UNEXP_ACK
  };

  regs_quiet_reset();
  set_max_cycles(4 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);

  // Sources with every enable low
  check_write(ADDR_IRQ_ENABLE, 32'h0);
  check_write(ADDR_SAFE, 32'h0020_2000);
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  raise_oc_alert(RAIL_COMPUTE);
  raise_oc_alert(RAIL_UNCORE);
  freq_ack_inject[3] <= 1'b1;
  wait_cycles(4);
  freq_ack_inject[3] <= 1'b0;
  wait_cycles(8);
  reg_model.set_irq(IRQ_BIT_UNEXP_ACK);
  reg_model.value[ADDR_CLK_UNEXP] = 32'h1;
  check_all_registers();

  // One enable bit at a time
  foreach (sources[i]) begin
    write_enable_and_check_irq(32'h1 << sources[i]);
    check_read(ADDR_IRQ_STATUS);
  end

  // Enable bits without status
  write_enable_and_check_irq(
      IRQ_MASK & ~unit_irq_bits() & ~((32'h1 << IRQ_BIT_TABLE_ERR) |
                                          (32'h1 << IRQ_BIT_COMMIT_DONE) |
                                          (32'h1 << IRQ_BIT_OC_COMPUTE) |
                                          (32'h1 << IRQ_BIT_OC_UNCORE) |
                                          (32'h1 << IRQ_BIT_UNEXP_ACK)));

  // Clears with every bit enabled
  write_enable_and_check_irq(IRQ_MASK & ~unit_irq_bits());
  foreach (sources[i]) begin
    clear_and_check_irq(sources[i]);
    check_read(ADDR_IRQ_STATUS);
  end

  // New event
  check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
  check_all_registers();
  write_enable_and_check_irq(32'h0);
  check_all_registers();
endtask

// ----------------------------------------------------------------------------
// Register header against the DUT
// ----------------------------------------------------------------------------
`ifndef LYR_NO_REGMAP_DPI
import "DPI-C" function int lyr_hdr_count();
import "DPI-C" function void lyr_hdr_entry(
  input  int index,
  output int offset,
  output int reset,
  output int write_mask,
  output int kind
);
import "DPI-C" function int lyr_hdr_event_count();
import "DPI-C" function int lyr_hdr_event(
  input  string name,
  output int    code,
  output int    source
);
`endif

localparam int HEADER_TYPE_RO = 0;
localparam int HEADER_TYPE_RW = 1;
localparam int HEADER_TYPE_SH = 2;
localparam int HEADER_TYPE_TBL = 3;
localparam int HEADER_TYPE_W1C = 4;
localparam int HEADER_TYPE_W1S = 5;
localparam int HEADER_TYPE_WO = 6;
localparam int HEADER_TYPE_LIVE = 'h10;

function automatic int header_type(input reg_access_e access);
  case (access)
    ACC_RO, ACC_ACTIVE: return HEADER_TYPE_RO;
    ACC_RW:             return HEADER_TYPE_RW;
    ACC_SH:             return HEADER_TYPE_SH;
    ACC_TBL:            return HEADER_TYPE_TBL;
    ACC_W1C:            return HEADER_TYPE_W1C;
    ACC_W1S:            return HEADER_TYPE_W1S;
    default:            return HEADER_TYPE_WO;
  endcase
endfunction

task automatic test_regmap_header();
`ifdef LYR_NO_REGMAP_DPI
  error("register header entries are not compiled in");
`else
  int               count;
  int               offset;
  int               reset_value;
  int               write_mask;
  int               kind;
  bit               live;
  bit               slverr;
  bit               listed      [int unsigned];
  logic      [31:0] data;
  reg_desc_t        entry;

  regs_quiet_reset();
  count = lyr_hdr_count();
  if (count == 0) begin
    error("the register header lists no register");
  end

  for (int i = 0; i < count; i++) begin
    lyr_hdr_entry(i, offset, reset_value, write_mask, kind);
    live = (kind & HEADER_TYPE_LIVE) != 0;
    kind = kind & ~HEADER_TYPE_LIVE;

    // Header against the specification
    if (!reg_model.lookup(offset, entry)) begin
      error($sformatf("header offset 0x%04h is not in the register map", offset));
      continue;
    end
    if (listed.exists(offset)) begin
      error($sformatf("header lists 0x%04h twice", offset));
    end
    listed[offset] = 1'b1;
    if (kind != header_type(entry.access)) begin
      error($sformatf(
            "header type %0d for %s, expected %s", kind, entry.name, access_name(entry.access)));
    end
    if (!live && entry.kind == READ_EXACT && 32'(reset_value) !== entry.reset) begin
      error($sformatf(
            "header reset 0x%08h for %s, expected 0x%08h", reset_value, entry.name, entry.reset));
    end
    if (entry.access inside {ACC_RW, ACC_SH, ACC_TBL, ACC_W1C, ACC_W1S, ACC_WO} &&
        32'(write_mask) !== entry.mask) begin
      error($sformatf(
            "header write mask 0x%08h for %s, expected 0x%08h", write_mask, entry.name, entry.mask
            ));
    end

    // Header against the DUT
    if (!live && kind != HEADER_TYPE_WO) begin
      apb_read(addr_t'(offset), data, slverr);
      if (slverr || data !== 32'(reset_value)) begin
        error($sformatf(
              "header %s reset 0x%08h, DUT reads 0x%08h (pslverr %0d)",
              entry.name,
              reset_value,
              data,
              slverr
              ));
      end
    end
    case (kind)
      HEADER_TYPE_RO: begin
        apb_write(addr_t'(offset), ~32'(reset_value), 4'hF, slverr);
        if (!slverr) begin
          error($sformatf("header %s is read-only, DUT takes the write", entry.name));
        end
      end
      HEADER_TYPE_SH, HEADER_TYPE_TBL: begin
        apb_write(addr_t'(offset), 32'hFFFF_FFFF, 4'hF, slverr);
        apb_read(addr_t'(offset), data, slverr);
        if (data !== 32'(write_mask)) begin
          error($sformatf(
                "header %s write mask 0x%08h, DUT reads 0x%08h after all ones",
                entry.name,
                write_mask,
                data
                ));
        end
        apb_write(addr_t'(offset), 32'(reset_value), 4'hF, slverr);
      end
      default: ;
    endcase
  end

  foreach (reg_model.regs[i]) begin
    if (!listed.exists(reg_model.regs[i].offset)) begin
      error(
          $sformatf(
          "%s (0x%04h) is missing from the header", reg_model.regs[i].name, reg_model.regs[i].offset
          ));
    end
  end

  // Event codes against the specification
  check_header_events();
`endif
endtask

`ifndef LYR_NO_REGMAP_DPI
task automatic check_header_events();
  int code;
  int source;
  if (lyr_hdr_event_count() != NUM_EVENT_CODES) begin
    error($sformatf("header lists %0d event codes, expected %0d", lyr_hdr_event_count(),
                    NUM_EVENT_CODES));
  end
  foreach (EVENT_CODES[i]) begin
    if (!lyr_hdr_event(EVENT_CODES[i].name, code, source)) begin
      error($sformatf("EV_%s is missing from the header", EVENT_CODES[i].name));
    end else if (code != int'(EVENT_CODES[i].code) || source != int'(EVENT_CODES[i].source)) begin
      error($sformatf("header EV_%s code 0x%02h source %0d, expected 0x%02h source %0d",
                      EVENT_CODES[i].name, code, source, EVENT_CODES[i].code,
                      EVENT_CODES[i].source));
    end
  end
endtask
`endif

// ----------------------------------------------------------------------------
// Reset in the middle of traffic
// ----------------------------------------------------------------------------
task automatic random_traffic();
  logic [31:0] data;
  bit          slverr;
  int          index;
  forever begin
    index = $urandom_range(reg_model.regs.size() - 1);
    if (reg_model.regs[index].access inside {ACC_SH, ACC_TBL} || $urandom_range(3) == 0) begin
      apb_write(addr_t'(reg_model.regs[index].offset), $urandom, 4'($urandom), slverr);
    end else begin
      apb_read(addr_t'(reg_model.regs[index].offset), data, slverr);
    end
  end
endtask

// A reset length of 0 draws two to six cycles for every trial
task automatic test_reset_mid_traffic(input int unsigned reset_cycles = 0);
  logic [31:0] data;
  bit          slverr;
  int          hold;

  // The log model follows every reset and checks the drop count exactly
  log_monitor_on = 1'b1;
  regs_quiet_reset();

  for (int trial = 0; trial < 6; trial++) begin
    fork
      random_traffic();
      wait_cycles($urandom_range(400, 20));
    join_any
    disable fork;

    // Reset with the interrupted transfer or a forced access phase on the
    // bus. The bus goes idle in the last reset cycle, as it would from a
    // master leaving reset.
    hold     = (reset_cycles == 0) ? $urandom_range(6, 2) : reset_cycles;
    apb_busy = 1'b1;
    rst_n <= 1'b0;
    if (trial % 3 == 2) begin
      fork
        apb_drive(1'b1, 1'b1, apb.pwrite, apb.paddr, apb.pwdata, apb.pstrb);
      join_none
    end
    for (int n = 0; n < hold; n++) begin
      if (n == hold - 1) begin
        apb_busy = 1'b0;
      end
      @(posedge clk);
      if (n > 0 && apb.pready !== 1'b0) begin
        error($sformatf("pready %b while rst_n is low", apb.pready));
      end
    end

    // Setup phase in the first cycle after reset
    rst_n <= 1'b1;
    reg_model = new();
    if (trial % 2 == 0) begin
      apb_read(ADDR_ID, data, slverr);
      if (slverr || data !== ID_VALUE) begin
        error($sformatf("first read after reset: 0x%08h, pslverr %0d", data, slverr));
      end
    end else begin
      check_write(ADDR_IRQ_ENABLE, 32'h0000_8001);
      check_read(ADDR_IRQ_ENABLE);
    end
    wait_until_cycle(2 * DEFAULT_CYCLES_PER_US + 2);
    check_all_registers();
  end
endtask

// ----------------------------------------------------------------------------
// Short resets with every unit busy
// ----------------------------------------------------------------------------
localparam int unsigned BUSY_WAIT_US  = 2000;
localparam int unsigned BUSY_SKIP_MAX = 60;

// Log window, proxy round, sequencer transition, climber pair and droop, from
// the most significant bit down
function automatic logic [4:0] units_busy();
  return {
    u_dut.u_log.u_residency.window_q,
    u_dut.u_proxy.u_round.step_q != '0,
    (u_dut.dvfs_bus.clk_busy != '0) || (u_dut.dvfs_bus.rail_busy != '0),
    u_dut.climb_bus.pair_active,
    u_dut.droop_bus.droop_active != '0
  };
endfunction

// After the register traffic trials, the climber runs pairs under the plant,
// a held margin code keeps one cluster in droop, and the reset comes in a
// cycle where the climber is in a pair, the sequencer in a transition, the
// proxy in a round and the log in its update window. The first transfer
// after reset has its setup phase in the first cycle out of reset.
task automatic test_reset_mid_traffic_cycles(input int unsigned reset_cycles);
  logic [31:0] data;
  bit          slverr;
  int          cluster;
  int          skip;
  longint      start;

  test_reset_mid_traffic(reset_cycles);
  reset_dut(RESET_CYCLES);
  rail_valid_block = '0;
  quiet_valid      = 1'b0;

  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(2 + $urandom_range(2));
  wait_cycles($urandom_range(CLB_EPOCH_US * CYCLES_PER_US));

  // Droop held on one cluster
  clb_check_on   = 1'b0;
  pwr_monitor_on = 1'b0;
  cluster        = $urandom_range(NUM_CLUSTERS - 1);
  @(negedge clk);
  drp_code[cluster]  = 2;
  drp_force[cluster] = 1'b1;

  // Reset point, a random number of busy cycles into the busy stretches
  start = cycle_count;
  skip  = $urandom_range(BUSY_SKIP_MAX);
  for (int n = 0; n <= skip; n++) begin
    do @(posedge clk);
    while ((units_busy() != '1) && (cycle_count - start < BUSY_WAIT_US * CYCLES_PER_US));
  end
  if (units_busy() != '1) begin
    error($sformatf("no cycle with every unit busy in %0d us: busy %b", BUSY_WAIT_US,
                    units_busy()));
  end
  note($sformatf("%0d-cycle reset at cycle %0d, proxy step %0d, log pair %0d", reset_cycles,
                 cycle_count, u_dut.u_proxy.u_round.step_q, u_dut.u_log.u_residency.pair_q));

  u_plant.u_invariants.disarm();
  rst_n <= 1'b0;
  apb_busy = 1'b0;
  repeat (reset_cycles) @(posedge clk);
  drp_force[cluster] = 1'b0;
  rst_n <= 1'b1;

  // Reset values, the first read in the first cycle out of reset
  apb_read(ADDR_ID, data, slverr);
  if (slverr || data !== ID_VALUE) begin
    error($sformatf("%0d-cycle reset: ID 0x%08h, pslverr %0d in the first cycle", reset_cycles,
                    data, slverr));
  end
  apb_read_ok(ADDR_STATUS, data);
  if (data[STATUS_ENABLED]) error($sformatf("%0d-cycle reset: STATUS 0x%08h", reset_cycles, data));
  apb_read_ok(ADDR_CLIMB_STATUS, data);
  clb_compare("CLIMB_STATUS after reset", data, 0);
  apb_read_ok(ADDR_CLIMB_PAIRS, data);
  clb_compare("CLIMB_PAIRS after reset", data, 0);
  apb_read_ok(ADDR_CLIMB_BASE0, data);
  clb_compare("CLIMB_BASE0 after reset", data, 0);
  u_plant.u_invariants.forget_outstanding();

  // Climbing again from the reset state
  clb_pairs_seen = 0;
  clb_irq_seen   = 0;
  pwr_running    = 1'b0;
  clb_setup("dv/tests/cases/climb_mixed_lo.scn", MODE_CLIMB, PWR_SAFE_FCODE + 40);
  clb_run_pairs(4);
  clb_finish_checks(4);
endtask

// ----------------------------------------------------------------------------
// Random register traffic
// ----------------------------------------------------------------------------
function automatic logic [31:0] random_word(input reg_desc_t entry);
  logic [31:0] data;
  data = $urandom;
  case (entry.offset)
    // Short µs and epoch so that commits come within the test
    ADDR_TIMEBASE: data = 32'($urandom_range(64)) | (32'($urandom_range(40)) << 16);
    ADDR_CTRL:     if ($urandom_range(3) != 0) data[CTRL_EN] = 1'b0;
    ADDR_COMMIT:   data[COMMIT_PENDING] = 1'b0;
    default:       ;
  endcase
  return data;
endfunction

task automatic test_reg_random(input int transfers);
  reg_desc_t        entry;
  logic      [ 3:0] strb;
  addr_t            addr;
  int               choice;
  longint           epoch_cycles;
  logic      [31:0] timebase;

  regs_quiet_reset();
  set_max_cycles(longint'(transfers) * 400 + 2_000_000);

  // Short random µs and epoch first, so that later commits come quickly
  void'(reg_model.lookup(ADDR_TIMEBASE, entry));
  check_write(ADDR_TIMEBASE, random_word(entry));
  check_write(ADDR_COMMIT, 32'h1);
  model_wait_commit(2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
  settle_after_commit();

  for (int n = 0; n < transfers; n++) begin
    entry  = reg_model.regs[$urandom_range(reg_model.regs.size()-1)];
    addr   = addr_t'(entry.offset) | addr_t'($urandom_range(3));
    strb   = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
    choice = $urandom_range(99);
    if (choice < 40) begin
      check_write(addr, random_word(entry), strb);
    end else if (choice < 80) begin
      check_read(addr);
    end else if (choice < 90) begin
      addr = addr_t'($urandom_range(APB_SPACE - 1));
      if ($urandom_range(1) == 0) begin
        check_read(addr);
      end else begin
        check_write(addr, $urandom, strb);
      end
    end else if (choice < 97) begin
      check_write(ADDR_IRQ_STATUS, $urandom, strb);
    end else begin
      // Commits are waited for at once, so that no transfer races them
      timebase = reg_model.value[active_of(ADDR_TIMEBASE)];
      epoch_cycles = 64'(timebase[29:16] < 10 ? 10 : timebase[29:16]) *
                     64'(timebase[9:0] < 2 ? 2 : timebase[9:0]);
      check_write(ADDR_COMMIT, 32'h1);
      model_wait_commit(2 * epoch_cycles + 2 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);
      settle_after_commit();
    end
    if (reg_model.enabled || reg_model.value[ADDR_CTRL][CTRL_SAFE_REQ]) begin
      quiet_valid = 1'b0;
    end
    if (n % 64 == 63) begin
      check_irq_pin();
    end
  end

  check_all_registers();
endtask

// ----------------------------------------------------------------------------
// One-cycle resets at register-file events
// ----------------------------------------------------------------------------
// A reset of one cycle whose edge samples an enable check or a commit. The
// register model gives the values after reset.
localparam int unsigned PULSE_AFTER_CTRL   = 0;
localparam int unsigned PULSE_AT_COMMIT    = 1;
localparam int unsigned PULSE_AFTER_COMMIT = 2;

task automatic test_reset_1cyc_events();
  longint      tick;
  logic [31:0] shadow;
  logic [31:0] data;
  bit          hit;

  set_max_cycles(16 * DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US);

  for (int point = PULSE_AFTER_CTRL; point <= PULSE_AFTER_COMMIT; point++) begin
    for (int delay = 0; delay < ((point == PULSE_AFTER_CTRL) ? 3 : 1); delay++) begin
      regs_quiet_reset();

      if (point == PULSE_AFTER_CTRL) begin
        // Enable with legal tables, then the reset 0 to 2 cycles after the
        // write, while the enable check or its result is in flight
        model_program_legal();
        u_plant.u_invariants.disarm();
        check_write(ADDR_CTRL, 32'h1 << CTRL_EN);
        repeat (delay) @(posedge clk);
        rst_n <= 1'b0;
        @(negedge clk);
        hit = (u_dut.u_regs.check_pending_q === 1'b1) || (u_dut.u_regs.ctrl_en_q === 1'b1);
        @(posedge clk);
        rst_n <= 1'b1;
        u_plant.u_invariants.forget_outstanding();
      end else begin
        // New shadow values and a pending commit, then the reset in the cycle
        // of the epoch tick that takes it, or in the cycle after
        foreach (reg_model.regs[i]) begin
          if (reg_model.regs[i].access == ACC_SH && reg_model.regs[i].offset != ADDR_TIMEBASE) begin
            shadow = ~reg_model.value[reg_model.regs[i].offset];
            check_write(addr_t'(reg_model.regs[i].offset), shadow);
          end
        end
        check_write(ADDR_COMMIT, 32'h1);
        tick = DEFAULT_EPOCH_US * DEFAULT_CYCLES_PER_US;
        wait_until_cycle(tick + ((point == PULSE_AFTER_COMMIT) ? 1 : 0));
        rst_n <= 1'b0;
        @(negedge clk);
        if (point == PULSE_AT_COMMIT) begin
          hit = (u_dut.u_regs.commit_pending_q === 1'b1) && (u_dut.tick_bus.epoch_tick === 1'b1);
        end else begin
          hit = (u_dut.u_regs.commit_pending_q === 1'b0) && (u_dut.cfg_bus.commit === 1'b1);
        end
        @(posedge clk);
        rst_n <= 1'b1;
      end

      if (!hit) begin
        error($sformatf("reset point %0d, delay %0d: the reset edge missed its event", point,
                        delay));
      end

      // Reset values from the model
      @(posedge clk);
      reg_model = new();
      apb_read_ok(ADDR_STATUS, data);
      if (data[STATUS_ENABLED] || data[STATUS_COMMIT_PENDING]) begin
        error($sformatf("reset point %0d, delay %0d: STATUS 0x%08h", point, delay, data));
      end
      wait_until_cycle(2 * DEFAULT_CYCLES_PER_US + 2);
      check_all_registers();
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic run_regs_test(input string name, output bit found);
  int transfers;
  found = 1'b1;
  case (name)
    "smoke":              test_smoke();
    "reg_reset_values":   test_reg_reset_values();
    "reg_access_types":   test_reg_access_types();
    "reg_pslverr":        test_reg_pslverr();
    "reg_byte_strobes":   test_reg_byte_strobes();
    "commit_atomic":      test_commit_atomic();
    "commit_same_cycle":  test_commit_same_cycle();
    "enable_refused":     test_enable_refused();
    "guard_commit_no_usable_entry_event": test_guard_commit_no_usable_entry_event();
    "irq_set_clear":      test_irq_set_clear();
    "regmap_header":      test_regmap_header();
    "reset_mid_traffic":  test_reset_mid_traffic();
    "epoch_length_clamp": test_epoch_length_clamp();
    "reset_mid_traffic_1cyc": test_reset_mid_traffic_cycles(1);
    "reset_mid_traffic_2cyc": test_reset_mid_traffic_cycles(2);
    "reset_mid_traffic_3cyc": test_reset_mid_traffic_cycles(3);
    "reset_1cyc_events":  test_reset_1cyc_events();
    default: begin
      if (name.len() > 11 && name.substr(0, 10) == "reg_random_") begin
        if (!$value$plusargs("TRANSFERS=%d", transfers)) begin
          transfers = 3000;
        end
        test_reg_random(transfers);
      end else begin
        found = 1'b0;
      end
    end
  endcase
endtask

// ============================================================================
// Timebase limits
// ============================================================================
localparam int unsigned CLAMP_CYCLES_PER_US = 20;
localparam int unsigned CLAMP_EPOCH_ASKED = 12_000;
localparam int unsigned CLAMP_EPOCH_US = 10_000;

// TIMESTAMP in the first few cycles after EPOCH_COUNT steps, which is the
// value it took at the epoch tick
task automatic next_epoch_stamp(output logic [31:0] stamp);
  logic   [31:0] start;
  logic   [31:0] epochs;
  longint        seen;

  apb_read_ok(ADDR_EPOCH_COUNT, start);
  do begin
    wait_cycles(1);
    apb_read_ok(ADDR_EPOCH_COUNT, epochs);
  end while (epochs == start);
  seen = cycle_count;
  apb_read_ok(ADDR_TIMESTAMP, stamp);
  if (cycle_count - seen >= CLAMP_CYCLES_PER_US - 1) begin
    error($sformatf("TIMESTAMP read %0d cycles after the epoch step", cycle_count - seen));
  end
endtask

// EPOCH_US above the maximum acts as 10,000 µs
task automatic test_epoch_length_clamp();
  logic [31:0] stamps[3];

  regs_quiet_reset();
  set_max_cycles(longint'(4 * CLAMP_EPOCH_US * CLAMP_CYCLES_PER_US) + 200_000);
  apb_write_ok(
      ADDR_TIMEBASE,
      (CLAMP_EPOCH_ASKED << TIMEBASE_EPOCH_LSB) | (CLAMP_CYCLES_PER_US << TIMEBASE_CPU_LSB));
  commit_and_wait();

  foreach (stamps[i]) begin
    next_epoch_stamp(stamps[i]);
  end
  for (int i = 1; i < 3; i++) begin
    if (stamps[i] - stamps[i-1] != CLAMP_EPOCH_US) begin
      error($sformatf(
            "epoch %0d lasted %0d µs, expected %0d", i, stamps[i] - stamps[i-1], CLAMP_EPOCH_US));
    end
  end
endtask
