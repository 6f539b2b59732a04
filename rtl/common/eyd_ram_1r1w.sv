// ============================================================================
// eyd_ram_1r1w.sv : two-port RAM wrapper
// ============================================================================

// The masked RAM with a single lane, so it has the same macro tiling and
// read timing.
module eyd_ram_1r1w #(
    parameter  int unsigned Width        = 64,
    parameter  int unsigned Depth        = 256,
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
    input  logic [Width-1:0] wdata
);

  eyd_ram_1r1w_mask #(
      .Width       (Width),
      .Depth       (Depth),
      .MaskW       (1),
      .MacroMinBits(MacroMinBits),
      .AddrEarly   (AddrEarly)
  ) u_ram (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wmask(1'b1),
      .wdata(wdata)
  );

endmodule
