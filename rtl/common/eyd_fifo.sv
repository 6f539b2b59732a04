// ============================================================================
// eyd_fifo.sv : flop-based valid-ready FIFO
// ============================================================================

module eyd_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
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

    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;

  logic [Width-1:0] storage[Depth];
  logic [ PtrW-1:0] wr_ptr;
  logic [ PtrW-1:0] rd_ptr;
  logic             push;
  logic             pop;

  assign in_ready  = (count != CountW'(Depth));
  assign out_valid = (count != '0);
  assign out_data  = storage[rd_ptr];
  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
    end else begin
      if (push) wr_ptr <= (wr_ptr == PtrW'(Depth - 1)) ? '0 : wr_ptr + 1'b1;
      if (pop) rd_ptr <= (rd_ptr == PtrW'(Depth - 1)) ? '0 : rd_ptr + 1'b1;
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // storage is data only and needs no reset
  always_ff @(posedge clk) begin
    if (push) storage[wr_ptr] <= in_data;
  end

endmodule
