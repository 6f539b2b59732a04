// ============================================================================
// eyd_fwd_fanout_chk.sv : forward multicast copy checks
// ============================================================================

module eyd_fwd_fanout_chk
  import eyd_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 fwd_valid,
    input logic                 fwd_ready,
    input fwd_t                 fwd_msg,
    input logic [NumAgents-1:0] out_valid,
    input logic [NumAgents-1:0] out_ready,
    input logic [NumAgents-1:0] taken_q
);

  logic [NumAgents-1:0] copies;
  assign copies = taken_q | (out_valid & out_ready);

  a_slice_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fwd_valid && !fwd_ready |=> fwd_valid && $stable(
      fwd_msg
  ));

  // every destination gets exactly one copy, and nobody else gets one
  a_exactly_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fwd_valid && fwd_ready |-> copies == fwd_msg.dest);
  a_no_second_copy :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & taken_q) == '0);
  a_only_dest :
  assert property (@(posedge clk) disable iff (!rst_n) (out_valid & ~fwd_msg.dest) == '0);
  // a Put-Ack has one destination, so its copy and its release are one
  // handshake, which the duplicate marks of the crossbar rely on
  a_put_ack_single :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fwd_valid && (fwd_msg.opcode == OP_PUT_ACK) |-> $onehot(
      fwd_msg.dest
  ));

  // a copy offered to an agent stays offered until taken
  for (genvar a = 0; a < NumAgents; a++) begin : g_agent
    a_copy_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_valid[a] && !out_ready[a] |=> out_valid[a]);
  end

  a_idle_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !fwd_valid |-> taken_q == '0);

endmodule

bind eyd_fwd_fanout eyd_fwd_fanout_chk u_fwd_fanout_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fwd_valid(fwd_valid),
    .fwd_ready(fwd_ready),
    .fwd_msg  (fwd_msg),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .taken_q  (taken_q)
);
