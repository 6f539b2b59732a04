// ============================================================================
// eyd_slice_out_err.sv : error events of the slice onto one port
// ============================================================================

module eyd_slice_out_err
  import eyd_pkg::*;
#(
  parameter int unsigned              NumSrc  = 4,
  parameter logic        [SliceW-1:0] SliceId = '0
) (
  input logic clk,
  input logic rst_n,

  input logic       [NumSrc-1:0] in_valid,
  input err_event_t [NumSrc-1:0] in_ev,

  output logic       err_valid,
  input  logic       err_ready,
  output err_event_t err_ev,

  output logic overflow
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // Sources are never refused. An event that finds its holding register
  // still full is dropped and the sticky overflow bit is set, so error
  // reporting can never stall the pipeline or the tracker file.
  logic       [NumSrc-1:0] held;
  err_event_t [NumSrc-1:0] held_ev;
  logic       [NumSrc-1:0] pick;
  logic                    fifo_in_ready;
  logic                    push;
  err_event_t              push_ev;
  /* verilator lint_off UNUSEDSIGNAL */  // the ready output alone tells when the FIFO is full
  logic       [CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // lowest source first
  always_comb begin
    pick    = '0;
    push_ev = '0;
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (held[s]) begin
        pick    = NumSrc'(1) << s;
        push_ev = held_ev[s];
      end
    end
    push_ev.slice       = SliceId;
    push_ev.slice_valid = 1'b1;
  end

  assign push = (held != '0) && fifo_in_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      overflow <= 1'b0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (push && pick[s]) held[s] <= 1'b0;
        if (in_valid[s]) begin
          if (held[s] && !(push && pick[s])) overflow <= 1'b1;
          else held[s] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < NumSrc; s++) begin
      if (in_valid[s] && (!held[s] || (push && pick[s]))) held_ev[s] <= in_ev[s];
    end
  end

  eyd_fifo #(
    .Width($bits(err_event_t)),
    .Depth(Depth)
  ) u_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (push),
    .in_ready (fifo_in_ready),
    .in_data  (push_ev),
    .out_valid(err_valid),
    .out_ready(err_ready),
    .out_data (err_ev),
    .count    (count)
  );

endmodule
