// ============================================================================
// eyd_chan_if.sv : message-wide valid-ready channel
// ============================================================================

// Carries request, response, forward, DMA and pipeline op messages, one
// whole message per handshake.
interface eyd_chan_if #(
    parameter type T = logic
) (
    input logic clk,
    input logic rst_n
);

  logic valid;
  logic ready;
  T     msg;

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport tx(
      output valid,
      output msg,
      input  ready
  );
  modport rx(
      input  valid,
      input  msg,
      output ready
  );
  // verilog_format: on

endinterface
