// ============================================================================
// eyd_proto_chk.sv : protocol engine decision invariants
// ============================================================================

module eyd_proto_chk
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       valid,
    /* verilator lint_off UNUSEDSIGNAL */  // properties read only the fields they name
    input proto_in_t  in_i,
    input proto_out_t out_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  logic first_run;
  logic agent_op;
  logic is_put;

  assign first_run = (in_i.op.kind inside {OPK_REQ, OPK_DMA})
                     || ((in_i.op.kind == OPK_REPLAY) && (in_i.op.opcode != OpHome));
  assign agent_op = !is_dma_source(in_i.op.source);
  assign is_put = agent_op && (in_i.op.opcode inside {OP_PUTS, OP_PUTM});

  // ==========================================================================
  // Serialization
  // ==========================================================================

  // Same-line requests are chained, so a request that still heads its line
  // never meets a transaction in flight.
  a_put_not_transient :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && is_put && in_i.hit && !in_i.head_lost && !in_i.set_double_error
    |-> is_stable(
      in_i.entry.state
  ));

  a_req_not_transient :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && first_run && in_i.hit && !in_i.head_lost && !in_i.set_double_error
    |-> is_stable(
      in_i.entry.state
  ));

  // ==========================================================================
  // Tracker actions
  // ==========================================================================

  a_no_trk_no_action :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && !in_i.op.trk_valid |-> (out_o.trk_action == TRK_NONE));

  a_wait_has_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && (out_o.trk_action == TRK_WAIT_RSP) |-> (out_o.trk_pending != '0));

  a_read_waits_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.mem_read |-> (out_o.trk_action == TRK_WAIT_FILL) && in_i.read_avail);

  a_victim_trk :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.vic_trk_alloc
    |-> in_i.vic_trk_avail && (out_o.vic_pending != '0) && out_o.fwd_valid && out_o.fwd_victim);

  // The forward, Inv or Inv-Set leaving the slice starts the timer of its
  // tracker, so every wait for answers sends one, for the op's own tracker
  // or for its new victim tracker, and every other forward is a Put-Ack.
  a_wait_sends_fwd :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && (out_o.trk_action == TRK_WAIT_RSP)
    |-> out_o.fwd_valid && !out_o.fwd_victim && (out_o.fwd_opcode != OP_PUT_ACK));
  a_fwd_has_waiter :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.fwd_valid && (out_o.fwd_opcode != OP_PUT_ACK)
    |-> (out_o.fwd_victim ? out_o.vic_trk_alloc : (out_o.trk_action == TRK_WAIT_RSP)));

  a_wb_avail :
  assert property (@(posedge clk) disable iff (!rst_n) valid && out_o.wb_alloc |-> in_i.wb_avail);

  a_put_no_side_effects :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && is_put |-> !out_o.mem_read && !out_o.vic_trk_alloc && !out_o.wb_alloc);

  a_merge_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.merge_pending |-> out_o.array_read);

  // ==========================================================================
  // Messages and directory entries
  // ==========================================================================

  a_fwd_unfenced :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.fwd_valid && (out_o.fwd_opcode != OP_PUT_ACK)
    |-> ((out_o.fwd_dest & in_i.fence) == '0) && (out_o.fwd_dest != '0));

  a_rsp_to_agent :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.rsp_valid |-> (out_o.rsp_dest < AgentW'(NumAgents)));

  a_owned_no_sharers :
  assert property (@(posedge clk) disable iff (!rst_n) valid && out_o.dir_write && is_owned(
      out_o.dir_entry.state
  ) |-> (out_o.dir_entry.sharers == '0));

  a_shared_has_sharers :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.dir_write && (out_o.dir_entry.state == DIR_S)
    |-> (out_o.dir_entry.sharers != '0));

  // ==========================================================================
  // Illegal input
  // ==========================================================================

  a_illegal_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    valid && out_o.err_valid && (out_o.err_class inside {ERR_UNEXPECTED, ERR_DUPLICATE})
    && (in_i.op.kind inside {OPK_REQ, OPK_DMA, OPK_ERR_RSP})
    |-> !out_o.dir_write && !out_o.array_write);

endmodule

bind eyd_pipe_p eyd_proto_chk u_proto_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(fire),
    .in_i (pin),
    .out_o(pout)
);
