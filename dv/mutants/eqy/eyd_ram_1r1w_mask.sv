// ============================================================================
// eyd_ram_1r1w_mask.sv : RAM wrapper shell for equivalence runs
// ============================================================================

// Read in place of rtl/common/eyd_ram_1r1w_mask.sv. Read data is left
// undriven, and the run script cuts it loose and exposes it as an input that
// gold and gate share, while every port into the shell is compared. Two RAMs
// that see the same reads and writes from the same start return the same
// data, so sharing any read data covers the real arrays without keeping
// their contents.
module eyd_ram_1r1w_mask #(
    parameter  int unsigned Width        = 576,
    parameter  int unsigned Depth        = 64,
    parameter  int unsigned MaskW        = 64,
    parameter  int unsigned MacroMinBits = 4097,
    parameter  bit          AddrEarly    = 1'b0,
    localparam int unsigned AddrW        = $clog2(Depth)
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             clk,
    input  logic             re,
    input  logic [AddrW-1:0] raddr,
    output logic [Width-1:0] rdata,
    input  logic             we,
    input  logic [AddrW-1:0] waddr,
    input  logic [MaskW-1:0] wmask,
    input  logic [Width-1:0] wdata
    /* verilator lint_on UNUSEDSIGNAL */
);

endmodule
