// ============================================================================
// eyd_err_if.sv : error event toward the error log
// ============================================================================

interface eyd_err_if
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  logic       valid;
  logic       ready;
  err_event_t ev;

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport src(
      output valid,
      output ev,
      input  ready
  );
  // verilog_format: on

endinterface
