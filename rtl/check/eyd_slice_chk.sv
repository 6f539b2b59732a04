// ============================================================================
// eyd_slice_chk.sv : slice port and pipeline assertions
// ============================================================================

module eyd_slice_chk
  import eyd_pkg::*;
  import eyd_pipe_pkg::*;
#(
    parameter int unsigned DupCountW = 4,
    parameter int unsigned OutDepth  = 2,
    parameter int unsigned RsvCountW = 3
) (
    input logic                                           clk,
    input logic                                           rst_n,
    input logic                                           sweep_busy,
    input logic                                           pipe_adv,
    // ports
    input logic                                           req_valid,
    input logic                                           req_ready,
    input msg_t                                           req_msg,
    input logic                                           dma_valid,
    input logic                                           dma_ready,
    input dma_line_t                                      dma_msg,
    input logic                                           fwd_valid,
    input logic                                           fwd_ready,
    input fwd_t                                           fwd_msg,
    input logic                                           rsp_valid,
    input logic                                           rsp_ready,
    input rsp_t                                           rsp_msg,
    input logic                                           dma_rsp_valid,
    input logic                                           dma_rsp_ready,
    input dma_line_rsp_t                                  dma_rsp_msg,
    input logic                                           err_valid,
    input logic                                           err_ready,
    input err_event_t                                     err_ev,
    input logic                                           dir_valid,
    input logic          [       WayW-1:0]                dir_way,
    // pipeline
    input logic                                           w_valid,
    input pipe_ctl_t                                      w_ctl,
    input logic                                           fwd_push,
    input logic                                           fwd_push_ready,
    input logic                                           rsp_push,
    input logic                                           rsp_push_ready,
    input logic                                           dma_push,
    input logic                                           dma_push_ready,
    input logic                                           err_lost,
    input logic                                           err_q_push,
    input logic                                           err_q_room,
    input logic                                           trk_err_valid,
    input logic                                           trk_err_ready,
    input err_event_t                                     trk_err_ev,
    // tracker file
    input logic                                           trk_upd_valid,
    input trk_action_e                                    trk_upd_action,
    input logic          [       TrkW-1:0]                trk_upd_id,
    input logic          [NumTrackers-1:0]                trk_pred_valid_next,
    input logic                                           trk_p_upd_valid,
    input logic          [       TrkW-1:0]                trk_p_upd_id,
    input logic          [NumTrackers-1:0][          2:0] trk_state,
    // reserved trackers held by maintenance ops and victim recalls
    input logic          [  RsvCountW-1:0]                home_live,
    input logic                                           home_alloc,
    input logic                                           home_retire,
    input logic          [  RsvCountW-1:0]                victim_live,
    input logic                                           victim_alloc,
    input logic                                           victim_retire,
    // duplicate error responses per agent, and the stages that hold them
    input logic          [  NumAgents-1:0]                dup_enter_q,
    input logic          [  NumAgents-1:0]                dup_leave_q,
    input logic          [  NumAgents-1:0][DupCountW-1:0] dup_count,
    input logic                                           t1_valid,
    input op_t                                            t1_op,
    input logic                                           t2_valid,
    input op_t                                            t2_op,
    input logic                                           p_valid,
    input op_t                                            p_op,
    input logic                                           d2_valid,
    input pipe_ctl_t                                      d2_ctl,
    input logic          [   OutDepth-1:0]                rsp_slot_valid,
    input rsp_t          [   OutDepth-1:0]                rsp_slot,
    input logic                                           mem_rd_valid,
    input logic                                           mem_rd_dma_write,
    input logic                                           mem_rd_needs_op
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Port handshakes
  // ==========================================================================

  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_msg));
  a_dma_hold :
  assert property (dma_valid && !dma_ready |=> dma_valid && $stable(dma_msg));
  a_fwd_hold :
  assert property (fwd_valid && !fwd_ready |=> fwd_valid && $stable(fwd_msg));
  a_rsp_hold :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_msg));
  a_dma_rsp_hold :
  assert property (dma_rsp_valid && !dma_rsp_ready |=> dma_rsp_valid && $stable(dma_rsp_msg));
  a_err_hold :
  assert property (err_valid && !err_ready |=> err_valid && $stable(err_ev));

  a_sweep_ports :
  assert property (sweep_busy |-> !req_ready && !dma_ready);
  a_fwd_dest :
  assert property (fwd_valid |-> fwd_msg.dest != '0);
  a_rsp_dest :
  assert property (rsp_valid |-> rsp_msg.dest < AgentW'(NumAgents));
  a_rsp_parity :
  assert property (rsp_valid && rsp_msg.has_data |-> rsp_msg.parity == line_parity(rsp_msg.data));

  // ==========================================================================
  // Pipeline
  // ==========================================================================

  // the data array has one port per bank, so a slot reads or writes
  a_one_access :
  assert property (w_valid |-> !(w_ctl.array_read && w_ctl.array_write));
  a_fwd_room :
  assert property (fwd_push |-> fwd_push_ready && pipe_adv);
  a_rsp_room :
  assert property (rsp_push |-> rsp_push_ready && pipe_adv);
  a_dma_room :
  assert property (dma_push |-> dma_push_ready && pipe_adv);
  a_err_q_room :
  assert property (err_q_push |-> err_q_room);
  a_trk_err_hold :
  assert property (trk_err_valid && !trk_err_ready |=> trk_err_valid && $stable(trk_err_ev));

  // a directory read streams all ways in order
  a_dir_start :
  assert property ($rose(dir_valid) |-> dir_way == '0);
  a_dir_run :
  assert property (dir_valid && (dir_way != WayW'(NumWays - 1)) |=> dir_valid && (dir_way == $past(
      dir_way
  ) + 1'b1));

  // An op parks behind a head at P only while it is linked behind a live
  // tracker that will wake it. A victim that retires in the cycle of the
  // lookup has already cleared that link, so it must not park the op.
  a_park_head_linked :
  assert property (trk_upd_valid && (trk_upd_action == TRK_PARK_HEAD) |->
                   trk_pred_valid_next[trk_upd_id]);

  // A fill op updates the tracker that waits for its fill, every other op
  // the running tracker that it belongs to (tracker states 5 and 0).
  logic p_fill_op;

  assign p_fill_op = p_op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG};

  a_fill_op_update :
  assert property (trk_p_upd_valid && p_fill_op |-> trk_state[trk_p_upd_id] == 3'd5);
  a_run_op_update :
  assert property (trk_p_upd_valid && !p_fill_op |-> trk_state[trk_p_upd_id] == 3'd0);

  // ==========================================================================
  // Reserved tracker counts
  // ==========================================================================

  // neither count may wrap
  a_home_live_bound :
  assert property (home_live <= RsvCountW'(NumRsvTrk));
  a_home_no_overflow :
  assert property (home_alloc && !home_retire |-> home_live != RsvCountW'(NumRsvTrk));
  a_home_no_underflow :
  assert property (home_retire && !home_alloc |-> home_live != '0);
  a_victim_live_bound :
  assert property (victim_live <= RsvCountW'(NumRsvTrk));
  a_victim_no_overflow :
  assert property (victim_alloc && !victim_retire |-> victim_live != RsvCountW'(NumRsvTrk));
  a_victim_no_underflow :
  assert property (victim_retire && !victim_alloc |-> victim_live != '0);

  // ==========================================================================
  // Duplicate error responses held per agent
  // ==========================================================================

  // The count of an agent plus its entry and minus its exit, both still in
  // their registers, equals the error responses of its duplicates from T1 to
  // the output queue.
  function automatic int held_at(logic valid, op_t op, int agent);
    return int'(valid && (op.kind == OPK_ERR_RSP) && (op.source == SourceW'(agent)));
  endfunction

  int dup_held[NumAgents];

  always_comb begin
    for (int a = 0; a < NumAgents; a++) begin
      dup_held[a] = held_at(t1_valid, t1_op, a) + held_at(t2_valid, t2_op, a) + held_at(
          p_valid, p_op, a) + held_at(w_valid, w_ctl.op, a) + held_at(d2_valid, d2_ctl.op, a);
      for (int i = 0; i < OutDepth; i++) begin
        dup_held[a] += int'(rsp_slot_valid[i] && rsp_slot[i].dup_err &&
                            (rsp_slot[i].dest == AgentW'(a)));
      end
    end
  end

  for (genvar a = 0; a < NumAgents; a++) begin : g_dup
    a_dup_count :
    assert property (int'(dup_count[a]) + int'(dup_enter_q[a]) - int'(dup_leave_q[a]) ==
                     dup_held[a]);
  end

  // the AXI master takes no DMA write fill without a merge
  a_dma_write_read_merges :
  assert property (mem_rd_valid && mem_rd_dma_write |-> mem_rd_needs_op);

  c_err_lost :
  cover property (err_lost);
  c_out_stall :
  cover property (!pipe_adv && !sweep_busy);

endmodule

bind eyd_slice eyd_slice_chk #(
    .DupCountW(DupCountW),
    .OutDepth (OutClose / 2),
    .RsvCountW(RsvCountW)
) u_slice_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .sweep_busy         (sweep_busy),
    .pipe_adv           (pipe_adv),
    .req_valid          (req_valid),
    .req_ready          (req_ready),
    .req_msg            (req_msg),
    .dma_valid          (dma_valid),
    .dma_ready          (dma_ready),
    .dma_msg            (dma_msg),
    .fwd_valid          (fwd_valid),
    .fwd_ready          (fwd_ready),
    .fwd_msg            (fwd_msg),
    .rsp_valid          (rsp_valid),
    .rsp_ready          (rsp_ready),
    .rsp_msg            (rsp_msg),
    .dma_rsp_valid      (dma_rsp_valid),
    .dma_rsp_ready      (dma_rsp_ready),
    .dma_rsp_msg        (dma_rsp_msg),
    .err_valid          (err_valid),
    .err_ready          (err_ready),
    .err_ev             (err_ev),
    .dir_valid          (dir_valid),
    .dir_way            (dir_way),
    .w_valid            (w_valid),
    .w_ctl              (w_ctl),
    .fwd_push           (fwd_push),
    .fwd_push_ready     (u_out.fwd_in_ready),
    .rsp_push           (rsp_push),
    .rsp_push_ready     (u_out.rsp_in_ready),
    .dma_push           (dma_push),
    .dma_push_ready     (u_out.dma_in_ready),
    .err_lost           (err_lost),
    .err_q_push         (u_err.push),
    .err_q_room         (u_err.fifo_in_ready),
    .trk_err_valid      (u_trk_err.valid),
    .trk_err_ready      (u_trk_err.ready),
    .trk_err_ev         (u_trk_err.ev),
    .trk_upd_valid      (u_trk_file.upd_q_valid),
    .trk_upd_action     (u_trk_file.upd_q_action),
    .trk_upd_id         (u_trk_file.upd_q_id),
    .trk_pred_valid_next(u_trk_file.u_state.pred_valid_d),
    .trk_p_upd_valid    (u_trk_if.upd_valid),
    .trk_p_upd_id       (u_trk_if.upd_id),
    .trk_state          (u_trk_file.u_state.state_q),
    .home_live          (home_live),
    .home_alloc         (home_alloc),
    .home_retire        (home_retire),
    .victim_live        (victim_live),
    .victim_alloc       (u_trk_if.vic_valid),
    .victim_retire      (victim_retire),
    .dup_enter_q        (dup_enter_q),
    .dup_leave_q        (dup_leave_q),
    .dup_count          (dup_count),
    .t1_valid           (u_tag_pipe.t1_valid),
    .t1_op              (u_tag_pipe.t1_op),
    .t2_valid           (u_tag_pipe.t2_valid),
    .t2_op              (u_tag_pipe.t2_op),
    .p_valid            (p_valid),
    .p_op               (p_op),
    .d2_valid           (u_pipe_wd.d2_valid),
    .d2_ctl             (u_pipe_wd.d2_ctl),
    .rsp_slot_valid     (u_out.rsp_slot_valid),
    .rsp_slot           (u_out.rsp_slot),
    .mem_rd_valid       (u_mem_if.rd_valid),
    .mem_rd_dma_write   (u_mem_if.rd_to_dma && u_mem_if.rd_dma_rsp.write),
    .mem_rd_needs_op    (u_mem_if.rd_needs_op)
);
