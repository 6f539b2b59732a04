// ============================================================================
// eyd_arb_chk.sv : arbiter and stage A assertions
// ============================================================================

module eyd_arb_chk
  import eyd_pkg::*;
#(
    parameter int unsigned NumClasses = 5
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pipe_adv,
    input logic                       sweep_busy,
    input logic      [NumClasses-1:0] cls_valid,
    input logic                       can_issue,
    input logic      [NumClasses-1:0] grant,
    input logic      [NumClasses-1:0] can_take,
    input logic      [NumClasses-1:0] taken,
    input logic      [NumClasses-1:0] urgent,
    input logic                       a_valid,
    input op_t                        a_op,
    input logic                       req_valid,
    input logic                       req_ready,
    input msg_t                       req_msg,
    input logic                       req_dup,
    input logic                       closed_dup,
    input logic                       dma_valid,
    input logic                       dma_ready,
    input dma_line_t                  dma_msg,
    input logic                       wake_valid,
    input logic                       wake_ready,
    input op_t                        wake_op,
    input logic                       fill_valid,
    input logic                       fill_ready,
    input op_t                        fill_op,
    input logic                       mnt_valid,
    input logic                       mnt_ready,
    input op_t                        mnt_op,
    input logic                       alloc_valid,
    input logic                       alloc_ready,
    input logic                       alloc_chained,
    input logic                       alloc_duplicate
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Grant and issue
  // ==========================================================================

  a_grant_onehot :
  assert property ($onehot0(grant));
  a_issue_on_adv :
  assert property (a_valid |-> pipe_adv);
  a_sweep_quiet :
  assert property (
    sweep_busy |-> !a_valid && !req_ready && !dma_ready && !wake_ready && !fill_ready && !mnt_ready);
  a_ready_valid :
  assert property (
    (req_ready |-> req_valid) and (dma_ready |-> dma_valid) and (wake_ready |-> wake_valid)
    and (fill_ready |-> fill_valid) and (mnt_ready |-> mnt_valid));
  a_one_taken :
  assert property ($onehot0({req_ready, dma_ready, wake_ready, fill_ready, mnt_ready}));

  // Only a class that can be taken is granted, and the tracker file takes
  // every grant, so the forecast never promises what alloc_ready refuses.
  // An aged class that can be taken is never passed over.
  a_take_forecast :
  assert property ((grant & ~can_take) == '0 && (grant & ~taken) == '0);
  a_urgent_wins :
  assert property ((urgent != '0) && (grant != '0) |-> (grant & urgent) != '0);

  // a waiting class that can be taken is granted whenever the arbiter issues
  a_takeable_first :
  assert property (can_issue && ((cls_valid & can_take) != '0) |-> grant != '0);

  // a new request enters T1 with a request tracker, a duplicate without one
  a_new_trk :
  assert property (
    a_valid && (a_op.kind inside {OPK_REQ, OPK_DMA}) |->
      a_op.trk_valid && (a_op.trk < TrkW'(NumReqTrk)));
  a_dup_no_trk :
  assert property (a_valid && (a_op.kind == OPK_ERR_RSP) |-> !a_op.trk_valid);
  a_chained_stays :
  assert property (alloc_valid && alloc_ready && alloc_chained && !alloc_duplicate |-> !a_valid);
  a_dup_is_err :
  assert property (
    alloc_valid && alloc_ready && alloc_duplicate |-> a_valid && (a_op.kind == OPK_ERR_RSP));

  // a request marked upstream, or meeting a closing message of its source
  // in the slice, leaves as an error response and allocates nothing
  a_marked_is_err :
  assert property (
    req_valid && req_ready && req_dup |->
      a_valid && (a_op.kind == OPK_ERR_RSP) && !alloc_valid);
  a_closed_no_alloc :
  assert property (closed_dup |-> !alloc_valid);
  a_closed_is_err :
  assert property (closed_dup && req_ready |-> a_valid && (a_op.kind == OPK_ERR_RSP));

  // ==========================================================================
  // Source handshakes
  // ==========================================================================

  // the duplicate mark of a waiting request may still rise, so it is not held
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_msg));
  a_dma_hold :
  assert property (dma_valid && !dma_ready |=> dma_valid && $stable(dma_msg));
  a_wake_hold :
  assert property (wake_valid && !wake_ready |=> wake_valid && $stable(wake_op));
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill_op));
  a_mnt_hold :
  assert property (mnt_valid && !mnt_ready |=> mnt_valid && $stable(mnt_op));

  // ==========================================================================
  // Merge slots
  // ==========================================================================

  // After a masked write or scrub read, the next slot is empty and the one
  // after it is the merge write of the same tracker.
  logic [1:0] merge_step;
  op_t        merge_first;
  logic       starts_merge;

  assign starts_merge = a_valid && (merge_step == 2'd0) &&
                        (((a_op.kind inside {OPK_DMA, OPK_REPLAY, OPK_COMPLETE}) &&
                          a_op.dma_write && !a_op.dma_full_mask) || (a_op.kind == OPK_SCRUB));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_step <= 2'd0;
    end else if (pipe_adv) begin
      case (merge_step)
        2'd0:    if (starts_merge) merge_step <= 2'd1;
        2'd1:    merge_step <= 2'd2;
        default: merge_step <= 2'd0;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (starts_merge && pipe_adv) merge_first <= a_op;
  end

  a_merge_gap :
  assert property (pipe_adv && (merge_step == 2'd1) |-> !a_valid);
  a_merge_write :
  assert property (
    pipe_adv && (merge_step == 2'd2) |->
      a_valid && (a_op.kind == OPK_MERGE_WR) && (a_op.trk == merge_first.trk) &&
      (a_op.line == merge_first.line));

  c_merge :
  cover property (pipe_adv && (merge_step == 2'd2));

endmodule

bind eyd_arb eyd_arb_chk #(
    .NumClasses(NumClasses)
) u_arb_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .pipe_adv       (pipe_adv),
    .sweep_busy     (sweep_busy),
    .cls_valid      (cls_valid),
    .can_issue      (can_issue),
    .grant          (grant),
    .can_take       (can_take),
    .taken          (taken),
    .urgent         (urgent),
    .a_valid        (a_valid),
    .a_op           (a_op),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .req_msg        (req_msg),
    .req_dup        (req_dup),
    .closed_dup     (closed_dup),
    .dma_valid      (dma_valid),
    .dma_ready      (dma_ready),
    .dma_msg        (dma_msg),
    .wake_valid     (trk.wake_valid),
    .wake_ready     (trk.wake_ready),
    .wake_op        (trk.wake_op),
    .fill_valid     (mem.op_valid),
    .fill_ready     (mem.op_ready),
    .fill_op        (mem.op),
    .mnt_valid      (mnt.valid),
    .mnt_ready      (mnt.ready),
    .mnt_op         (mnt.msg),
    .alloc_valid    (trk.alloc_valid),
    .alloc_ready    (trk.alloc_ready),
    .alloc_chained  (trk.alloc_chained),
    .alloc_duplicate(trk.alloc_duplicate)
);
