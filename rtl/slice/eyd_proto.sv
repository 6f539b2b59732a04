// ============================================================================
// eyd_proto.sv : home-side protocol engine, stage P
// ============================================================================

module eyd_proto
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input  proto_in_t  in_i,
    output proto_out_t out_o
);

  // ==========================================================================
  // Table parts
  // ==========================================================================

  proto_out_t req_out;
  proto_out_t cpl_out;
  proto_out_t mnt_out;

  eyd_proto_req #(
      .Sets(Sets)
  ) u_req (
      .in_i (in_i),
      .out_o(req_out)
  );

  eyd_proto_cpl u_cpl (
      .in_i (in_i),
      .out_o(cpl_out)
  );

  eyd_proto_mnt u_mnt (
      .in_i (in_i),
      .out_o(mnt_out)
  );

  // ==========================================================================
  // Selection by op kind
  // ==========================================================================

  // Maintenance ops and victim recalls are told apart by their opcode.
  logic home_op;
  logic victim_op;

  assign home_op   = (in_i.op.opcode == OpHome);
  assign victim_op = (in_i.op.opcode == OP_INV) || (in_i.op.opcode == OP_FWD_GETM);

  always_comb begin
    case (in_i.op.kind)
      OPK_REQ, OPK_DMA: out_o = req_out;
      OPK_REPLAY: out_o = home_op ? mnt_out : (victim_op ? cpl_out : req_out);
      OPK_COMPLETE: out_o = home_op ? mnt_out : cpl_out;
      OPK_FILL_ERR, OPK_FILL_MRG, OPK_MERGE_WR: out_o = cpl_out;
      default: out_o = mnt_out;
    endcase
  end

endmodule
