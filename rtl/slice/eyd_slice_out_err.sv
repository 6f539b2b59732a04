// ============================================================================
// eyd_slice_out_err.sv : slice error counts and records onto one port
// ============================================================================

module eyd_slice_out_err
  import eyd_pkg::*;
#(
    parameter int unsigned              NumSrc  = 4,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    // one event per source and cycle, counted here
    input logic       [NumSrc-1:0] in_valid,
    input err_event_t [NumSrc-1:0] in_ev,

    // records whose events the tracker file counts itself
    input  logic       rec_valid,
    output logic       rec_ready,
    input  err_event_t rec_ev,
    input  err_inc_t   rec_count,
    input  logic       rec_lost,

    output logic       err_valid,
    input  logic       err_ready,
    output err_event_t err_ev,
    output err_inc_t   err_count,
    output logic       err_lost
);

  localparam int unsigned Depth = 4;
  localparam int unsigned CountW = $clog2(Depth + 1);

  // ==========================================================================
  // Counts
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_count <= '0;
    end else begin
      for (int c = 0; c < NumErrClasses; c++) begin
        logic [ErrIncW-1:0] sum;
        sum = rec_count[c];
        for (int s = 0; s < NumSrc; s++) begin
          if (in_valid[s] && (32'(in_ev[s].cls) == c)) sum += 1'b1;
        end
        err_count[c] <= sum;
      end
    end
  end

  // ==========================================================================
  // Records
  // ==========================================================================

  // Sources are never refused. Each has one holding register for its record,
  // and a record that finds it full is lost and reported through err_lost.
  // The count of its event is not affected.
  logic       [NumSrc-1:0] held;
  err_event_t [NumSrc-1:0] held_ev;
  logic       [NumSrc-1:0] pick;
  logic                    pick_rec;
  logic                    fifo_in_ready;
  logic                    push;
  err_event_t              push_ev;
  logic                    drop;
  /* verilator lint_off UNUSEDSIGNAL */  // the ready output alone tells when the FIFO is full
  logic       [CountW-1:0] count;
  /* verilator lint_on UNUSEDSIGNAL */

  // lowest source first, tracker file records last
  always_comb begin
    pick     = '0;
    pick_rec = 1'b0;
    push_ev  = rec_ev;
    if (held == '0) begin
      pick_rec = rec_valid;
    end
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (held[s]) begin
        pick    = NumSrc'(1) << s;
        push_ev = held_ev[s];
      end
    end
    push_ev.slice       = SliceId;
    push_ev.slice_valid = 1'b1;
  end

  assign push      = ((held != '0) || rec_valid) && fifo_in_ready;
  assign rec_ready = pick_rec && fifo_in_ready;

  always_comb begin
    drop = 1'b0;
    for (int s = 0; s < NumSrc; s++) begin
      if (in_valid[s] && held[s] && !(push && pick[s])) drop = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held     <= '0;
      err_lost <= 1'b0;
    end else begin
      for (int s = 0; s < NumSrc; s++) begin
        if (push && pick[s]) held[s] <= 1'b0;
        if (in_valid[s] && (!held[s] || (push && pick[s]))) held[s] <= 1'b1;
      end
      err_lost <= drop || rec_lost;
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
