// ============================================================================
// eyd_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

// The controls en, we and addr are those of the next cycle and are
// registered here, while wdata belongs to the cycle of the access. Read
// data is valid in the cycle after the access and holds no promise after
// that. With EYD_ASAP7_MACROS defined, a depth that is a multiple of 2048
// is tiled from fakeram7_2048x39, and each macro row gets its own control
// registers, because a single register cannot switch the enable and
// address pins of every row of a deep bank within the cycle.
module eyd_ram_1rw #(
    parameter  int unsigned Width = 64,
    parameter  int unsigned Depth = 256,
    localparam int unsigned AddrW = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             en,
    input  logic             we,
    input  logic [AddrW-1:0] addr,
    input  logic [Width-1:0] wdata,
    output logic [Width-1:0] rdata
);

  localparam int unsigned MacroDepth = 2048;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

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
    logic [           RowW-1:0]                      row_next;
    logic [           Rows-1:0]                      row_en;
    logic [           Rows-1:0]                      row_we;
    logic [           Rows-1:0][     MacroAddrW-1:0] row_addr;
    logic                                            acc_read;
    logic [           RowW-1:0]                      acc_row;
    logic [           RowW-1:0]                      out_row;

    always_comb begin
      wide_wdata            = '0;
      wide_wdata[Width-1:0] = wdata;
    end
    assign row_next = (Rows > 1) ? RowW'(32'(addr) >> MacroAddrW) : '0;

    // The address copy of a row loads only when that row is addressed, so
    // synthesis cannot merge the copies back into one register.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        row_en   <= '0;
        row_we   <= '0;
        acc_read <= 1'b0;
      end else begin
        for (int r = 0; r < Rows; r++) begin
          row_en[r] <= en && (row_next == RowW'(r));
          row_we[r] <= we && (row_next == RowW'(r));
        end
        acc_read <= en && !we;
      end
    end

    always_ff @(posedge clk) begin
      for (int r = 0; r < Rows; r++) begin
        if (row_next == RowW'(r)) row_addr[r] <= MacroAddrW'(addr);
      end
      acc_row <= row_next;
    end

    // the output row follows the last read
    always_ff @(posedge clk) begin
      if (acc_read) out_row <= acc_row;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (row_en[r]),
            .we_in  (row_we[r]),
            .addr_in(row_addr[r]),
            .wd_in  (wide_wdata[c*MacroWidth+:MacroWidth]),
            .rd_out (row_rdata[r][c*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata = row_rdata[out_row][Width-1:0];
  end else begin : g_model
    logic [Width-1:0] mem    [Depth];
    logic             en_q;
    logic             we_q;
    logic [AddrW-1:0] addr_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        en_q <= 1'b0;
        we_q <= 1'b0;
      end else begin
        en_q <= en;
        we_q <= we;
      end
    end

    always_ff @(posedge clk) begin
      addr_q <= addr;
    end

    always_ff @(posedge clk) begin
      if (en_q) begin
        if (we_q) mem[addr_q] <= wdata;
        else rdata <= mem[addr_q];
      end
    end
  end

endmodule
