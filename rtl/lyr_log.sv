// ============================================================================
// lyr_log.sv : residency, energy and event log
// ============================================================================

module lyr_log
  import lyr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    lyr_cfg_if.log     cfg,
    lyr_tick_if.unit   tick,
    lyr_telem_if.log   telem,
    lyr_proxy_if.log   proxy,
    lyr_dvfs_if.log    dvfs,
    lyr_event_if.log   events,
    lyr_log_bus_if.log log_bus,
    lyr_stat_if.log    stat
);

  // verilog_format: off
  localparam int unsigned NUM_ACC    = NUM_RAILS + NUM_CLUSTERS;
  localparam int unsigned ACC_IDX_W  = $clog2(NUM_ACC);
  localparam int unsigned RAIL_IDX_W = $clog2(NUM_RAILS);
  localparam int unsigned FIFO_WORDS = 3;
  // verilog_format: on

  // Window pages on address bits 11:8 (residency on bits 11:10)
  // verilog_format: off
  localparam logic [1:0] PAGE_RESIDENCY = 2'b10;
  localparam logic [3:0] PAGE_RAIL      = 4'hC;
  localparam logic [3:0] PAGE_ENERGY    = 4'hD;
  localparam logic [3:0] PAGE_FIFO      = 4'hE;
  // verilog_format: on

  // ==========================================================================
  // Window decode
  // ==========================================================================
  logic [APB_ADDR_W-1:0] addr;
  logic                  hit_residency;
  logic                  hit_rail;
  logic                  hit_energy;
  logic                  hit_fifo;
  logic                  mapped;
  logic                  busy_q;
  logic                  start;
  logic                  reject;
  logic                  accept;

  assign addr          = log_bus.addr;
  assign hit_residency = (addr[11:10] == PAGE_RESIDENCY);
  assign hit_rail      = (addr[11:8] == PAGE_RAIL);
  assign hit_energy    = (addr[11:8] == PAGE_ENERGY) && (addr[7:3] < 5'(NUM_ACC));
  assign hit_fifo      = (addr[11:8] == PAGE_FIFO) && (addr[7:2] < 6'(FIFO_WORDS));
  assign mapped        = hit_residency || hit_rail || hit_energy || hit_fifo;

  assign start         = log_bus.req && !busy_q;
  assign reject        = start && !mapped;
  assign accept        = start && mapped;

  // ==========================================================================
  // Clear pulses
  // ==========================================================================
  logic clear_residency;
  logic clear_energy;
  logic clear_events;

  assign clear_residency = log_bus.clear[lyr_regs_pkg::LOG_CLEAR_RESIDENCY];
  assign clear_energy    = log_bus.clear[lyr_regs_pkg::LOG_CLEAR_ENERGY];
  assign clear_events    = log_bus.clear[lyr_regs_pkg::LOG_CLEAR_EVENTS];

  // ==========================================================================
  // Residency
  // ==========================================================================
  logic                  residency_valid;
  logic [APB_DATA_W-1:0] residency_data;

  lyr_log_residency u_residency (
      .clk       (clk),
      .rst_n     (rst_n),
      .us_tick   (tick.us_tick),
      .clear     (clear_residency),
      .fcode_ack (dvfs.fcode_ack),
      .vf        (cfg.vf[RAIL_COMPUTE]),
      .read_start(accept && hit_residency),
      .read_word (addr[2+:CLUSTER_IDX_W+VF_IDX_W]),
      .read_valid(residency_valid),
      .read_data (residency_data)
  );

  // --------------------------------------------------------------------------
  // Rail residency
  // --------------------------------------------------------------------------
  logic [APB_DATA_W-1:0] rail_data;

  lyr_log_rail u_rail (
      .clk       (clk),
      .rst_n     (rst_n),
      .us_tick   (tick.us_tick),
      .clear     (clear_residency),
      .vcode_ack (dvfs.vcode_ack),
      .ll_guard  (cfg.arb_cfg.ll_guard),
      .vf        (cfg.vf),
      .read_rail (addr[2+VF_IDX_W+:RAIL_IDX_W]),
      .read_entry(addr[2+:VF_IDX_W]),
      .read_data (rail_data)
  );

  // ==========================================================================
  // Energy
  // ==========================================================================
  logic [APB_DATA_W-1:0] energy_data;

  lyr_log_energy #(
      .NUM_ACC(NUM_ACC)
  ) u_energy (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear_energy),
      .rail_valid   (telem.pwr_valid),
      .rail_pwr     (telem.rail_pwr),
      .cluster_valid(proxy.cluster_valid),
      .cluster_pwr  (proxy.cluster_pwr),
      .read_start   (accept && hit_energy),
      .read_acc     (addr[3+:ACC_IDX_W]),
      .read_high    (addr[2]),
      .read_data    (energy_data)
  );

  // ==========================================================================
  // Events
  // ==========================================================================
  event_t [NUM_EVENT_SRC-1:0] source_event;
  logic                       fifo_full;
  logic                       write_grant;
  logic                       write_valid;
  logic   [      EVENT_W-1:0] write_entry;
  logic   [NUM_EVENT_SRC-1:0] source_ready;
  logic                       overflow;

  assign source_event[EVS_REGS]  = events.ev_regs;
  assign source_event[EVS_TELEM] = events.ev_telem;
  assign source_event[EVS_PROXY] = events.ev_proxy;
  assign source_event[EVS_LIMIT] = events.ev_limit;
  assign source_event[EVS_CLIMB] = events.ev_climb;
  assign source_event[EVS_THERM] = events.ev_therm;
  assign source_event[EVS_DROOP] = events.ev_droop;
  assign source_event[EVS_DVFS]  = events.ev_dvfs;

  lyr_log_collect #(
      .DEPTH        (4),
      .READY_SOURCES(NUM_EVENT_SRC'((1 << EVS_REGS) | (1 << EVS_THERM) | (1 << EVS_DROOP) |
                                    (1 << EVS_DVFS)))
  ) u_collect (
      .clk        (clk),
      .rst_n      (rst_n),
      .events     (source_event),
      .mask       (cfg.log_cfg.event_mask[NUM_EVENT_SRC-1:0]),
      .timestamp  (tick.timestamp),
      .clear      (clear_events),
      .full       (fifo_full),
      .write_grant(write_grant),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .ready      (source_ready),
      .drop_count (stat.log_drop_count),
      .overflow   (overflow)
  );

  assign events.ready_regs  = source_ready[3'(EVS_REGS)];
  assign events.ready_therm = source_ready[3'(EVS_THERM)];
  assign events.ready_droop = source_ready[3'(EVS_DROOP)];
  assign events.ready_dvfs  = source_ready[3'(EVS_DVFS)];

  logic [APB_DATA_W-1:0] fifo_data;

  lyr_log_fifo u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (clear_events),
      .write_valid(write_valid),
      .write_entry(write_entry),
      .write_grant(write_grant),
      .full       (fifo_full),
      .read_start (accept && hit_fifo),
      .read_sel   (addr[3:2]),
      .read_data  (fifo_data)
  );

  always_comb begin
    stat.irq_log                   = '0;
    stat.irq_log[IRQ_LOG_OVERFLOW] = overflow;
  end

  // ==========================================================================
  // Read answer
  // ==========================================================================
  logic                  answer;
  logic [APB_DATA_W-1:0] answer_data;
  logic                  ready_q;
  logic [APB_DATA_W-1:0] rdata_q;

  assign answer = (accept && !hit_residency) || residency_valid;

  always_comb begin
    if (hit_residency) begin
      answer_data = residency_data;
    end else if (hit_rail) begin
      answer_data = rail_data;
    end else if (hit_energy) begin
      answer_data = energy_data;
    end else begin
      answer_data = fifo_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      ready_q <= 1'b0;
      rdata_q <= '0;
    end else begin
      ready_q <= answer;
      if (accept) begin
        busy_q <= 1'b1;
      end else if (ready_q) begin
        busy_q <= 1'b0;
      end
      if (answer) begin
        rdata_q <= answer_data;
      end
    end
  end

  // Unmapped offsets are refused at once, with no wait state
  assign log_bus.ready = ready_q || reject;
  assign log_bus.err   = reject;
  assign log_bus.rdata = ready_q ? rdata_q : '0;

  logic unused_inputs;
  assign unused_inputs = ^{cfg.enable, cfg.log_cfg.event_mask[15:NUM_EVENT_SRC], cfg.arb_cfg.mode,
                           cfg.arb_cfg.fmax, cfg.arb_cfg.fixed, cfg.arb_cfg.uncore_sel,
                           dvfs.running, tick.epoch_tick, tick.pair_phase, addr[15:12],
                           addr[1:0], source_ready[3'(EVS_CLIMB):3'(EVS_TELEM)]};

endmodule
