// ============================================================================
// lyr_log_bus_if.sv : register-file access to the log windows
// ============================================================================

interface lyr_log_bus_if;
  import lyr_pkg::*;

  logic                  req;
  logic [APB_ADDR_W-1:0] addr;
  logic                  ready;
  logic                  err;
  logic [APB_DATA_W-1:0] rdata;
  logic [LOG_CLEAR_W-1:0] clear;

  modport regs (output req, addr, clear, input ready, err, rdata);
  modport log  (input req, addr, clear, output ready, err, rdata);

endinterface
