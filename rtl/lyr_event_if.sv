// ============================================================================
// lyr_event_if.sv : event reports to the log
// ============================================================================

interface lyr_event_if;
  import lyr_pkg::*;

  event_t ev_regs;
  event_t ev_telem;
  event_t ev_proxy;
  event_t ev_limit;
  event_t ev_climb;
  event_t ev_therm;
  event_t ev_droop;
  event_t ev_dvfs;

  // Units that hold an event until the log takes it
  logic   ready_regs;
  logic   ready_therm;
  logic   ready_droop;
  logic   ready_dvfs;

  modport regs  (output ev_regs, input ready_regs);
  modport telem (output ev_telem);
  modport proxy (output ev_proxy);
  modport limit (output ev_limit);
  modport climb (output ev_climb);
  modport therm (output ev_therm, input ready_therm);
  modport droop (output ev_droop, input ready_droop);
  modport dvfs  (output ev_dvfs, input ready_dvfs);
  modport log   (input ev_regs, ev_telem, ev_proxy, ev_limit, ev_climb, ev_therm, ev_droop, ev_dvfs,
                 output ready_regs, ready_therm, ready_droop, ready_dvfs);

endinterface
