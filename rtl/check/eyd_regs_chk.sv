// ============================================================================
// eyd_regs_chk.sv : APB slave and error log checks
// ============================================================================

module eyd_regs_chk
  import eyd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 psel,
    input logic                 penable,
    input logic                 pready,
    input logic [ ApbDataW-1:0] prdata,
    input logic                 pslverr,
    input logic [NumAgents-1:0] fence_q,
    input logic [NumAgents-1:0] rel_run_q,
    input logic                 rel_active_q,
    input logic [NumAgents-1:0] agent_busy
);

  a_pready_reset :
  assert property (@(posedge clk) !rst_n |-> !pready);
  a_slverr_phase :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> psel && penable && pready);
  a_slverr_data :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> prdata == '0);

  // a running release sweep names only fenced agents, which stay fenced
  a_release_fenced :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rel_active_q |-> (rel_run_q & ~fence_q) == '0);

  // a fence never clears while a request or message of its agent is left
  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    a_release_idle :
    assert property (@(posedge clk) disable iff (!rst_n)
                     fence_q[a] && agent_busy[a] |=> fence_q[a]);
  end

endmodule

bind eyd_regs eyd_regs_chk u_regs_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .psel        (psel),
    .penable     (penable),
    .pready      (pready),
    .prdata      (prdata),
    .pslverr     (pslverr),
    .fence_q     (fence_q),
    .rel_run_q   (rel_run_q),
    .rel_active_q(rel_active_q),
    .agent_busy  (agent_busy)
);
