// ============================================================================
// eyd_rr_arb.sv : round-robin arbiter with one-hot grant
// ============================================================================

module eyd_rr_arb #(
    parameter int unsigned N = 4
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic [N-1:0] req,
    input  logic         advance,
    output logic [N-1:0] gnt
);

  // mask_q keeps the requesters after the last winner
  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick;

  assign masked = req & mask_q;
  assign pick   = (masked != '0) ? masked : req;
  assign gnt    = pick & (~pick + 1'b1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mask_q <= '1;
    end else if (advance && gnt != '0) begin
      mask_q <= ~(gnt | (gnt - 1'b1));
    end
  end

endmodule
