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

  modport tx(output valid, msg, input ready);
  modport rx(input valid, msg, output ready);
  modport mon(input valid, ready, msg);

endinterface
