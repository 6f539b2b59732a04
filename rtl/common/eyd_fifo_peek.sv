// ============================================================================
// eyd_fifo_peek.sv : flop FIFO with every entry visible
// ============================================================================

module eyd_fifo_peek #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 2,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,

    input  logic             in_valid,
    output logic             in_ready,
    input  logic [Width-1:0] in_data,

    output logic             out_valid,
    input  logic             out_ready,
    output logic [Width-1:0] out_data,

    output logic [CountW-1:0] count,

    // entries by storage slot, in no particular order
    output logic [Depth-1:0]            slot_valid,
    output logic [Depth-1:0][Width-1:0] slot_data,
    // bits set in a held entry
    input  logic [Depth-1:0][Width-1:0] slot_set
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Depth-1:0][Width-1:0] storage;
  logic [Depth-1:0]            held;
  logic [ PtrW-1:0]            wr_ptr;
  logic [ PtrW-1:0]            rd_ptr;
  logic                        push;
  logic                        pop;

  assign in_ready   = (count != CountW'(Depth));
  assign out_valid  = (count != '0);
  assign out_data   = storage[rd_ptr];
  assign push       = in_valid && in_ready;
  assign pop        = out_valid && out_ready;
  assign slot_valid = held;
  assign slot_data  = storage;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      held   <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PtrW'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == PtrW'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      count <= count + CountW'(push) - CountW'(pop);
      for (int i = 0; i < Depth; i++) begin
        if (push && (wr_ptr == PtrW'(i))) held[i] <= 1'b1;
        else if (pop && (rd_ptr == PtrW'(i))) held[i] <= 1'b0;
      end
    end
  end

  // A push never lands on a held slot, so the set bits and the write
  // cannot meet on one entry.
  always_ff @(posedge clk) begin
    for (int i = 0; i < Depth; i++) begin
      if (push && (wr_ptr == PtrW'(i))) storage[i] <= in_data;
      else if (held[i]) storage[i] <= storage[i] | slot_set[i];
    end
  end

endmodule
