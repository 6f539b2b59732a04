// ============================================================================
// eyd_regs_chk.sv : APB slave, fence release and command checks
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
    input logic [NumAgents-1:0] agent_busy,
    input logic                 wr,
    input logic [ ApbAddrW-1:0] paddr,
    input logic [ ApbDataW-1:0] pwdata,
    input logic [NumAgents-1:0] rel_req_q,

    input logic      [NumSlices-1:0]                mnt_valid,
    input logic      [NumSlices-1:0]                mnt_ready,
    input maint_op_e                                mnt_op    [NumSlices],
    input logic      [NumSlices-1:0]                mnt_all,
    input logic      [NumSlices-1:0][LineAddrW-1:0] mnt_start,
    input logic      [NumSlices-1:0][LineAddrW-1:0] mnt_end,
    input logic      [NumSlices-1:0][NumAgents-1:0] mnt_agents,
    input logic      [NumSlices-1:0][     SetW-1:0] mnt_set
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

  // A release written for a fenced agent whose sweep is not running is
  // either queued or running in the next cycle.
  for (genvar a = 0; a < NumAgents; a++) begin : g_release
    a_release_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     wr && paddr == REG_FENCE_RELEASE && pwdata[a] && fence_q[a] && !rel_run_q[a]
                     |=> rel_req_q[a] || rel_run_q[a]);
  end

  // A slice command stays offered and unchanged until taken. The range
  // belongs to the maintenance operations only.
  localparam int unsigned CommandW = $bits(maint_op_e) + 1 + NumAgents + SetW;

  logic [NumSlices-1:0][   CommandW-1:0] command;
  logic [NumSlices-1:0][2*LineAddrW-1:0] range;
  logic [NumSlices-1:0]                  ranged;

  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      command[s] = {mnt_op[s], mnt_all[s], mnt_agents[s], mnt_set[s]};
      range[s]   = {mnt_start[s], mnt_end[s]};
      ranged[s]  = !(mnt_op[s] inside {MNT_RELEASE, MNT_DIR_READ});
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    a_mnt_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mnt_valid[s] && !mnt_ready[s] |=> mnt_valid[s] && $stable(
        command[s]
    ));
    a_mnt_range_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     mnt_valid[s] && !mnt_ready[s] && ranged[s] |=> $stable(
        range[s]
    ));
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
    .agent_busy  (agent_busy),
    .wr          (wr),
    .paddr       (paddr),
    .pwdata      (pwdata),
    .rel_req_q   (rel_req_q),
    .mnt_valid   (mnt_valid),
    .mnt_ready   (mnt_ready),
    .mnt_op      (mnt_op),
    .mnt_all     (mnt_all),
    .mnt_start   (mnt_start),
    .mnt_end     (mnt_end),
    .mnt_agents  (mnt_agents),
    .mnt_set     (mnt_set)
);
