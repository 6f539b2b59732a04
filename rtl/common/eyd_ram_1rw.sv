// ============================================================================
// eyd_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

// Read data is valid in the cycle after a read and holds no promise after
// that. With EYD_ASAP7_MACROS defined, a depth that is a multiple of 2048
// is tiled from fakeram7_2048x39, and any other size stays behavioral.
module eyd_ram_1rw #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrW = 11;

`ifdef EYD_ASAP7_MACROS
  localparam bit UseMacro = (Depth % MacroDepth) == 0;
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = Depth / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0]                      wide_wdata;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [           RowW-1:0]                      row;
    logic [           RowW-1:0]                      row_q;

    always_comb begin
      wide_wdata            = '0;
      wide_wdata[Width-1:0] = wdata;
    end
    assign row        = (Rows > 1) ? RowW'(addr >> MacroAddrW) : '0;

    // the output row follows the last read
    always_ff @(posedge clk) begin
      if (en && !we) row_q <= row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (en && (row == RowW'(r))),
            .we_in  (we),
            .addr_in(addr[MacroAddrW-1:0]),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata = row_rdata[row_q][Width-1:0];
  end else begin : g_model
    logic [Width-1:0] mem[Depth];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) mem[addr] <= wdata;
        else rdata <= mem[addr];
      end
    end
  end

endmodule
