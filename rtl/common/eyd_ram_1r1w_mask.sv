// ============================================================================
// eyd_ram_1r1w_mask.sv : two-port RAM wrapper with a lane write mask
// ============================================================================

// Each mask bit enables one lane of Width / MaskW bits. Read data is valid in
// the cycle after a read. With EYD_ASAP7_MACROS defined, an array of at least
// MacroMinBits bits is tiled from fakeregfile_128x64, whose bit mask takes
// the expanded lanes.
//
// A read of the address written in the same cycle returns the old data in
// the behavioral model and undefined data from the macro. The tag and RRIP
// RAMs make such reads and replace their data with the write from the set
// bypass, and no other user makes one, as the bound checker of each asserts.
//
// With AddrEarly set, raddr and waddr carry the addresses of the next cycle
// and are registered here. Each macro row then has its own copy, loaded
// only when the row is addressed, because one register driving every row
// of a deep array cannot switch 200 or more macro pins within the cycle.
module eyd_ram_1r1w_mask #(
    parameter  int unsigned Width        = 576,
    parameter  int unsigned Depth        = 64,
    parameter  int unsigned MaskW        = 64,
    parameter  int unsigned MacroMinBits = 4097,
    parameter  bit          AddrEarly    = 1'b0,
    localparam int unsigned AddrW        = $clog2(Depth)
) (
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [MaskW-1:0] wmask,
    input  logic [Width-1:0] wdata
);

  localparam int unsigned LaneW = Width / MaskW;
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

`ifdef EYD_ASAP7_MACROS
  localparam bit Macros = 1'b1;
`else
  localparam bit Macros = 1'b0;
`endif
  localparam bit UseMacro = Macros && ((Depth * Width) >= MacroMinBits);

  if (LaneW * MaskW != Width) begin : g_bad_lanes
    $error("eyd_ram_1r1w_mask: Width must be a multiple of MaskW");
  end

  if (UseMacro) begin : g_macro
    localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;

    logic [Cols*MacroWidth-1:0]                      wide_wdata;
    logic [Cols*MacroWidth-1:0]                      wide_wmask;
    logic [           Rows-1:0][Cols*MacroWidth-1:0] row_rdata;
    logic [           RowW-1:0]                      rrow;
    logic [           RowW-1:0]                      rrow_q;
    logic [           Rows-1:0]                      row_ren;
    logic [           Rows-1:0]                      row_wen;
    logic [           Rows-1:0][     MacroAddrW-1:0] row_raddr;
    logic [           Rows-1:0][     MacroAddrW-1:0] row_waddr;

    always_comb begin
      wide_wdata            = '0;
      wide_wdata[Width-1:0] = wdata;
      wide_wmask            = '0;
      for (int m = 0; m < MaskW; m++) wide_wmask[m*LaneW+:LaneW] = {LaneW{wmask[m]}};
    end

    if (AddrEarly) begin : g_early
      logic [RowW-1:0] rrow_next;
      logic [RowW-1:0] wrow_next;
      logic [Rows-1:0] rsel_q;
      logic [Rows-1:0] wsel_q;

      assign rrow_next = (Rows > 1) ? RowW'(32'(raddr) >> MacroAddrW) : '0;
      assign wrow_next = (Rows > 1) ? RowW'(32'(waddr) >> MacroAddrW) : '0;

      always_ff @(posedge clk) begin
        rrow <= rrow_next;
        for (int r = 0; r < Rows; r++) begin
          rsel_q[r] <= rrow_next == RowW'(r);
          wsel_q[r] <= wrow_next == RowW'(r);
          if (rrow_next == RowW'(r)) row_raddr[r] <= MacroAddrW'(raddr);
          if (wrow_next == RowW'(r)) row_waddr[r] <= MacroAddrW'(waddr);
        end
      end

      assign row_ren = {Rows{re}} & rsel_q;
      assign row_wen = {Rows{we}} & wsel_q;
    end else begin : g_late
      logic [RowW-1:0] wrow;

      assign rrow = (Rows > 1) ? RowW'(32'(raddr) >> MacroAddrW) : '0;
      assign wrow = (Rows > 1) ? RowW'(32'(waddr) >> MacroAddrW) : '0;

      for (genvar r = 0; r < Rows; r++) begin : g_sel
        assign row_ren[r]   = re && (rrow == RowW'(r));
        assign row_wen[r]   = we && (wrow == RowW'(r));
        assign row_raddr[r] = MacroAddrW'(raddr);
        assign row_waddr[r] = MacroAddrW'(waddr);
      end
    end

    // the output row follows the last read
    always_ff @(posedge clk) begin
      if (re) rrow_q <= rrow;
    end

    for (genvar r = 0; r < Rows; r++) begin : g_row
      for (genvar c = 0; c < Cols; c++) begin : g_col
        fakeregfile_128x64 u_macro (
            .rclk     (clk),
            .ren_in   (row_ren[r]),
            .raddr_in (row_raddr[r]),
            .rdata_out(row_rdata[r][c*MacroWidth+:MacroWidth]),
            .wclk     (clk),
            .wen_in   (row_wen[r]),
            .waddr_in (row_waddr[r]),
            .wdata_in (wide_wdata[c*MacroWidth+:MacroWidth]),
            .wmask_in (wide_wmask[c*MacroWidth+:MacroWidth])
        );
      end
    end

    assign rdata = row_rdata[rrow_q][Width-1:0];
  end else begin : g_model
    logic [Width-1:0] mem[Depth];
    logic [AddrW-1:0] raddr_now;
    logic [AddrW-1:0] waddr_now;

    if (AddrEarly) begin : g_early
      always_ff @(posedge clk) begin
        raddr_now <= raddr;
        waddr_now <= waddr;
      end
    end else begin : g_late
      assign raddr_now = raddr;
      assign waddr_now = waddr;
    end

    always_ff @(posedge clk) begin
      if (re) rdata <= mem[raddr_now];
      if (we) begin
        for (int m = 0; m < MaskW; m++) begin
          if (wmask[m]) mem[waddr_now][m*LaneW+:LaneW] <= wdata[m*LaneW+:LaneW];
        end
      end
    end
  end

endmodule
