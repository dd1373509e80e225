// ============================================================================
// lyr_stat_if.sv : interrupt sources and counters for the register file
// ============================================================================

interface lyr_stat_if;
  import lyr_pkg::*;

  // Interrupt set pulses
  irq_vec_t irq_telem;
  irq_vec_t irq_proxy;
  irq_vec_t irq_limit;
  irq_vec_t irq_climb;
  irq_vec_t irq_therm;
  irq_vec_t irq_droop;
  irq_vec_t irq_dvfs;
  irq_vec_t irq_log;

  // Counters
  count_t [NUM_CLUSTERS-1:0] droop_count;
  count_t [NUM_RAILS-1:0]    reg_retry_count;
  count_t [NUM_RAILS-1:0]    reg_unexp_count;
  count_t                    clk_unexp_count;
  count_t                    overrun_count;
  count_t                    pair_discard_count;
  count_t                    log_drop_count;

  modport regs  (
    input irq_telem, irq_proxy, irq_limit, irq_climb, irq_therm, irq_droop, irq_dvfs, irq_log,
    input droop_count, reg_retry_count, reg_unexp_count, clk_unexp_count,
    input overrun_count, pair_discard_count, log_drop_count
  );

  modport telem (output irq_telem);
  modport proxy (output irq_proxy, overrun_count);
  modport limit (output irq_limit);
  modport climb (output irq_climb, pair_discard_count);
  modport therm (output irq_therm);
  modport droop (output irq_droop, droop_count);
  modport dvfs  (output irq_dvfs, reg_retry_count, reg_unexp_count, clk_unexp_count);
  modport log   (output irq_log, log_drop_count);

endinterface
