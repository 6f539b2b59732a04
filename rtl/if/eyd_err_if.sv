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

  modport src(output valid, ev, input ready);
  modport sink(input valid, ev, output ready);
  modport mon(input valid, ready, ev);

endinterface
