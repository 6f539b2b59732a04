// ============================================================================
// eyd_proto_formal.sv : protocol table exclusive ownership harness
// ============================================================================

// The protocol engine decides in one stage without state, so one step over
// every input covers every transition of its table. The directory entries
// read from the arrays are assumed to hold single writer or many readers.
module eyd_proto_formal
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input proto_in_t in_i
);

  proto_out_t out_o;

  eyd_proto #(
      .Sets(SetsFull)
  ) dut (
      .in_i (in_i),
      .out_o(out_o)
  );

  // ==========================================================================
  // Single writer or many readers
  // ==========================================================================

  // fenced agents count as absent from every sharer vector
  function automatic logic one_writer(dir_entry_t entry, logic [NumAgents-1:0] fence);
    case (entry.state)
      DIR_E, DIR_M, DIR_SD, DIR_MD, DIR_EID, DIR_MID:
      return ((entry.sharers & ~fence) == '0) && (entry.owner < AgentW'(NumAgents));
      DIR_I, DIR_V: return ((entry.sharers & ~fence) == '0);
      DIR_S, DIR_SMA, DIR_SIA: return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  logic entries_ok;
  logic data_rsp;
  logic grant_own;
  logic grant_share;
  logic dir_ok;
  logic own_ok;
  logic share_ok;

  // Same-line ops are serialized by the tracker file, so a request meets a
  // stable line, a fill the entry its miss wrote, a completion its own
  // transient state, and a victim way never holds a live transaction.
  // The miss of a fill wrote E or M with the requester as owner, or V for
  // DMA, and a fill carries the opcode of its request.
  logic first_run;
  logic fill_op;
  logic serial_ok;

  assign first_run = (in_i.op.kind inside {OPK_REQ, OPK_DMA})
                     || ((in_i.op.kind == OPK_REPLAY) && (in_i.op.opcode != OpHome));
  assign fill_op = in_i.op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG};
  assign serial_ok = (!fill_op || (is_dma_source(
      in_i.op.source
  ) ? (in_i.op.opcode inside {OP_DMA_READ, OP_DMA_WRITE}) :
      (in_i.op.opcode inside {OP_GETS, OP_GETM}))) && (!in_i.hit || !first_run || is_stable(
      in_i.entry.state
  )) && (!in_i.hit || !fill_op || (is_dma_source(
      in_i.op.source
  ) ? (in_i.entry.state == DIR_V) : (is_owned(
      in_i.entry.state
  ) && (in_i.entry.owner == in_i.op.source[AgentW-1:0])))) &&
      (!in_i.hit || (in_i.op.kind != OPK_COMPLETE) || (in_i.op.opcode == OpHome) || !is_stable(
      in_i.entry.state
  )) && (!in_i.victim_found || is_stable(
      in_i.victim.state
  ));

  assign entries_ok = one_writer(
      in_i.entry, in_i.fence
  ) && one_writer(
      in_i.victim, in_i.fence
  ) && serial_ok;
  assign data_rsp = out_o.rsp_valid && (out_o.rsp_opcode == OP_DATA_RSP);
  assign grant_own = data_rsp && (out_o.rsp_grant inside {GRANT_E, GRANT_M});
  assign grant_share = data_rsp && (out_o.rsp_grant == GRANT_S);

  assign dir_ok = !out_o.dir_write || one_writer(out_o.dir_entry, in_i.fence);
  // the entry the line holds after this step
  dir_entry_t after;

  assign after    = out_o.dir_write ? out_o.dir_entry : in_i.entry;
  assign own_ok   = !grant_own || (is_owned(after.state) && (after.owner == out_o.rsp_dest));
  assign share_ok = !grant_share || !is_owned(after.state);

`ifdef FORMAL

  always_comb begin
    assume (entries_ok);
    assert (dir_ok);
    assert (own_ok);
    assert (share_ok);
    cover (entries_ok && grant_own);
    cover (entries_ok && out_o.dir_write && is_owned(out_o.dir_entry.state));
    cover (entries_ok && out_o.dir_write && (out_o.dir_entry.state == DIR_S));
  end

`else

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================

  owned_dir :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok |-> dir_ok);

  owned_grant :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok |-> own_ok);

  shared_grant :
  assert property (@(posedge clk) disable iff (!rst_n) entries_ok |-> share_ok);

`endif

endmodule
