// ============================================================================
// eyd_xbar_rsp_chk.sv : response plane progress through the crossbar
// ============================================================================

// Responses reach a slice without any ready from it, and each slice takes one
// response per cycle in round-robin order. A response therefore waits at most
// NumAgents - 1 cycles, whatever the request plane and the outputs of the
// block do, so the response queue of an ingress never stays full.
module eyd_xbar_rsp_chk
  import eyd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [NumAgents-1:0] rsp_valid,
    input logic [NumAgents-1:0] rsp_ready
);

  localparam int unsigned WaitW = $clog2(NumAgents + 1);

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    logic [WaitW-1:0] wait_q;

    always_ff @(posedge clk) begin
      if (!rst_n || !rsp_valid[a] || rsp_ready[a]) wait_q <= '0;
      else if (wait_q != WaitW'(NumAgents)) wait_q <= wait_q + 1'b1;
    end

    a_rsp_taken :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < WaitW'(NumAgents));
  end

endmodule

bind eyd_xbar eyd_xbar_rsp_chk u_xbar_rsp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rsp_valid(rsp_valid),
    .rsp_ready(rsp_ready)
);
