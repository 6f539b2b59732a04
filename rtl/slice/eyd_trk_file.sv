// ============================================================================
// eyd_trk_file.sv : slice tracker file with same-line chains
// ============================================================================

module eyd_trk_file
  import eyd_pkg::*;
#(
    parameter int unsigned              Sets    = SetsFull,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input  logic          clk,
    input  logic          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only quotas, fences and the forward timeout are used
    input  cfg_t          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
           eyd_trk_if.trk trk,
           eyd_err_if.src err,
    output err_inc_t      err_count,
    output logic          err_lost
);

  /* verilator lint_off UNUSEDSIGNAL */  // kind and maintenance op only
  function automatic logic is_recall(op_t op);
    return (op.kind == OPK_MAINT) && (op.maint_op == MNT_SET_RECALL);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  logic        [NumTrackers-1:0]                valid_q;
  logic        [NumTrackers-1:0]                tail_q;
  logic        [NumTrackers-1:0]                pred_valid_q;
  logic        [NumTrackers-1:0][LineAddrW-1:0] line_q;
  logic        [NumTrackers-1:0][  SourceW-1:0] source_q;
  logic        [NumTrackers-1:0]                recall_q;
  logic        [NumTrackers-1:0]                masked_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] pending_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] missing_q;
  logic        [NumTrackers-1:0]                owner_valid_q;
  logic        [NumTrackers-1:0][   AgentW-1:0] owner_q;
  logic        [NumTrackers-1:0]                data_valid_q;
  logic        [NumTrackers-1:0]                data_dirty_q;
  logic        [NumTrackers-1:0]                data_poison_q;
  logic        [NumTrackers-1:0]                way_valid_q;
  logic        [NumTrackers-1:0]                victim_q;
  logic        [NumTrackers-1:0][     SetW-1:0] set_q;
  logic        [NumTrackers-1:0][     WayW-1:0] way_q;
  logic        [NumTrackers-1:0]                cmpl_req;
  logic        [NumTrackers-1:0]                replay_req;
  logic        [NumTrackers-1:0]                complete;
  logic        [NumTrackers-1:0]                tmo_err_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] tmo_agents_q;
  logic        [NumTrackers-1:0]                tmo_fire_q;
  logic        [NumTrackers-1:0]                tmo_reuse;

  logic                                         err_tmo_take;
  logic        [       TrkW-1:0]                err_tmo_id;
  logic        [  NumAgents-1:0]                err_tmo_agent;

  logic        [ NumSources-1:0][       TrkW:0] src_count_q;
  logic        [ NumSources-1:0][       TrkW:0] src_count_d;
  logic        [         TrkW:0]                live_q;
  logic        [  NumAgents-1:0]                fence_req_q;

  // ==========================================================================
  // Registered inputs from P and the fill path
  // ==========================================================================

  // Registering these keeps P off the stage A compare. The busy way lookup
  // folds in the held update, so the extra cycle is not visible in T1.
  logic                                         upd_q_valid;
  logic        [       TrkW-1:0]                upd_q_id;
  trk_action_e                                  upd_q_action;
  resource_e                                    upd_q_resource;
  logic        [  NumAgents-1:0]                upd_q_pending;
  logic                                         upd_q_owner_valid;
  logic        [     AgentW-1:0]                upd_q_owner;
  logic        [       SetW-1:0]                upd_q_set;
  logic        [       WayW-1:0]                upd_q_way;

  logic                                         vic_q_valid;
  logic        [       TrkW-1:0]                vic_q_id;
  op_t                                          vic_q_op;
  logic        [  NumAgents-1:0]                vic_q_pending;
  logic                                         vic_q_owner_valid;
  logic        [     AgentW-1:0]                vic_q_owner;
  logic        [       SetW-1:0]                vic_q_set;
  logic        [       WayW-1:0]                vic_q_way;

  logic                                         fill_q_valid;
  logic        [       TrkW-1:0]                fill_q_id;

  // A forward that left the slice is registered before it starts a timer,
  // which keeps the slice output handshake away from the timer array.
  logic                                         sent_q_valid;
  logic        [       TrkW-1:0]                sent_q_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_q_valid  <= 1'b0;
      vic_q_valid  <= 1'b0;
      fill_q_valid <= 1'b0;
      sent_q_valid <= 1'b0;
    end else begin
      upd_q_valid  <= trk.upd_valid;
      vic_q_valid  <= trk.vic_valid;
      fill_q_valid <= trk.fill_done_valid;
      sent_q_valid <= trk.fwd_sent_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_q_id          <= '0;
      upd_q_action      <= TRK_NONE;
      upd_q_resource    <= RES_VICTIM_TRK;
      upd_q_pending     <= '0;
      upd_q_owner_valid <= 1'b0;
      upd_q_owner       <= '0;
      upd_q_set         <= '0;
      upd_q_way         <= '0;
      vic_q_id          <= '0;
      vic_q_op          <= '0;
      vic_q_pending     <= '0;
      vic_q_owner_valid <= 1'b0;
      vic_q_owner       <= '0;
      vic_q_set         <= '0;
      vic_q_way         <= '0;
      fill_q_id         <= '0;
      sent_q_id         <= '0;
    end else begin
      if (trk.upd_valid) begin
        upd_q_id          <= trk.upd_id;
        upd_q_action      <= trk.upd_action;
        upd_q_resource    <= trk.upd_resource;
        upd_q_pending     <= trk.upd_pending;
        upd_q_owner_valid <= trk.upd_owner_valid;
        upd_q_owner       <= trk.upd_owner;
        upd_q_set         <= trk.upd_set;
        upd_q_way         <= trk.upd_way;
      end
      if (trk.vic_valid) begin
        vic_q_id          <= trk.vic_id;
        vic_q_op          <= trk.vic_op;
        vic_q_pending     <= trk.vic_pending;
        vic_q_owner_valid <= trk.vic_owner_valid;
        vic_q_owner       <= trk.vic_owner;
        vic_q_set         <= trk.vic_set;
        vic_q_way         <= trk.vic_way;
      end
      if (trk.fill_done_valid) fill_q_id <= trk.fill_done_id;
      if (trk.fwd_sent_valid) sent_q_id <= trk.fwd_sent_trk;
    end
  end

  // ==========================================================================
  // Per-tracker views
  // ==========================================================================

  logic [NumAgents-1:0] fence_vec;
  logic [NumTrackers-1:0] occupied;
  logic [NumTrackers-1:0] head;
  logic [NumTrackers-1:0] requester;
  logic [NumTrackers-1:0] recall;
  logic [NumTrackers-1:0] waiting;
  logic [NumTrackers-1:0] freeing;
  logic [NumTrackers-1:0][LineAddrW-1:0] line;
  logic [NumTrackers-1:0][SourceW-1:0] source;
  logic [NumTrackers-1:0] fenced;
  logic [NumTrackers-1:0][NumAgents-1:0] req_agent;
  logic upd_retire;

  assign fence_vec  = cfg.fence | trk.fence;
  assign upd_retire = upd_q_valid && (upd_q_action == TRK_RETIRE);

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      line[i] = line_q[i];
      source[i] = source_q[i];
      head[i] = !pred_valid_q[i];
      requester[i] = (i < NumReqTrk);
      recall[i] = recall_q[i];
      freeing[i]   = (upd_retire && (upd_q_id == TrkW'(i)))
                     || (fill_q_valid && (fill_q_id == TrkW'(i)));
      req_agent[i] = (requester[i] && (source[i] < SourceW'(NumAgents)))
                     ? (NumAgents'(1) << source[i][AgentW-1:0]) : '0;
      fenced[i] = |(req_agent[i] & fence_vec);
      occupied[i] = valid_q[i] || (vic_q_valid && (vic_q_id == TrkW'(i)));
    end
  end

  // ==========================================================================
  // Allocation lookup
  // ==========================================================================

  logic            tail_found;
  logic [TrkW-1:0] tail_id;
  logic            duplicate;
  logic            head_found;
  logic [TrkW-1:0] head_id;
  logic            req_free_found;
  logic [TrkW-1:0] req_free_id;
  logic            rsv_alloc_ok;
  logic [TrkW-1:0] rsv_free_id;

  eyd_trk_alloc u_alloc (
      .trk_valid     (valid_q),
      .trk_occupied  (occupied),
      .trk_tail      (tail_q),
      .trk_head      (head),
      .trk_requester (requester),
      .trk_freeing   (freeing),
      .trk_recall    (recall),
      .trk_line      (line),
      .trk_source    (source),
      .alloc_reserved(trk.alloc_reserved),
      .alloc_line    (trk.alloc_op.line),
      .alloc_source  (trk.alloc_op.source),
      .vic_line      (vic_q_op.line),
      .tail_found    (tail_found),
      .tail_id       (tail_id),
      .duplicate     (duplicate),
      .head_found    (head_found),
      .head_id       (head_id),
      .req_free_found(req_free_found),
      .req_free_id   (req_free_id),
      .rsv_alloc_ok  (rsv_alloc_ok),
      .rsv_free_id   (rsv_free_id),
      .vic_avail     (trk.vic_avail),
      .vic_id        (trk.vic_id)
  );

  logic            lb_claim;
  logic            alloc_needs_lb;
  logic            alloc_fire;
  logic [TrkW-1:0] alloc_id;
  logic            alloc_behind_vic;
  logic            alloc_recall;
  logic            alloc_tail;
  logic            vic_link;

  assign alloc_needs_lb = trk.alloc_op.has_data || trk.alloc_op.dma_write;

  assign trk.alloc_ready = !(lb_claim && alloc_needs_lb)
                           && (trk.alloc_reserved ? rsv_alloc_ok
                                                  : (req_free_found
                                                     && !trk.src_full[trk.alloc_op.source]));

  // A victim inserted in this cycle is already part of its line.
  assign alloc_recall = is_recall(trk.alloc_op);
  assign alloc_tail = tail_found && !alloc_recall;
  assign vic_link = vic_q_valid && !is_recall(vic_q_op);
  assign alloc_behind_vic = vic_link && !tail_found && !alloc_recall
                            && (trk.alloc_op.line == vic_q_op.line);

  assign alloc_id = trk.alloc_reserved ? rsv_free_id : req_free_id;
  assign trk.alloc_id = alloc_id;
  assign trk.alloc_duplicate = duplicate;
  assign trk.alloc_chained = alloc_tail || alloc_behind_vic;
  assign alloc_fire = trk.alloc_valid && trk.alloc_ready && !duplicate;

  assign trk.req_trk_free = req_free_found;
  assign trk.rsv_trk_free = rsv_alloc_ok;
  assign trk.lb_claimed = lb_claim;

  // ==========================================================================
  // Victim lookup for the op in P
  // ==========================================================================

  // Victims only ever take reserved trackers, so four compares are enough.
  // The asking op's own tracker and a victim retiring now do not count.
  always_comb begin
    trk.vic_query_hit = vic_q_valid && (vic_q_op.line == trk.vic_query_line)
                        && !(trk.vic_query_trk_valid && (trk.vic_query_trk == vic_q_id));
    for (int i = NumReqTrk; i < NumTrackers; i++) begin
      if (valid_q[i] && victim_q[i] && !freeing[i] && (line[i] == trk.vic_query_line)
          && !(trk.vic_query_trk_valid && (trk.vic_query_trk == TrkW'(i)))) begin
        trk.vic_query_hit = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Response intake
  // ==========================================================================

  logic                       rsp_accept;
  logic       [     TrkW-1:0] rsp_id;
  logic       [NumAgents-1:0] rsp_agent;
  logic                       rsp_data;
  logic                       rsp_dirty;
  logic                       rsp_poison;
  logic       [    LineW-1:0] rsp_line;
  logic       [ LineParW-1:0] rsp_parity;
  logic                       rsp_unexpected;
  err_event_t                 rsp_ev;

  eyd_trk_rsp #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) u_rsp (
      .clk            (clk),
      .rst_n          (rst_n),
      .rsp_valid      (trk.rsp_valid),
      .rsp_msg        (trk.rsp_msg),
      .fence          (fence_vec),
      .trk_waiting    (waiting),
      .trk_recall     (recall),
      .trk_pending    (pending_q),
      .trk_owner_valid(owner_valid_q),
      .trk_owner      (owner_q),
      .trk_line       (line),
      .lb_claim       (lb_claim),
      .accept         (rsp_accept),
      .accept_id      (rsp_id),
      .accept_agent   (rsp_agent),
      .accept_data    (rsp_data),
      .data_dirty     (rsp_dirty),
      .data_poison    (rsp_poison),
      .data           (rsp_line),
      .parity         (rsp_parity),
      .set_data_valid (trk.set_data_valid),
      .set_data_line  (trk.set_data_line),
      .set_data_source(trk.set_data_source),
      .unexpected     (rsp_unexpected),
      .unexpected_ev  (rsp_ev)
  );

  assign trk.set_data        = rsp_line;
  assign trk.set_data_parity = rsp_parity;
  assign trk.set_data_poison = rsp_poison;

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  logic                 lb_wr_valid;
  logic [     TrkW-1:0] lb_wr_id;
  logic [    LineW-1:0] lb_wr_data;
  logic [ LineParW-1:0] lb_wr_parity;
  logic [LineBytes-1:0] lb_wr_bytes;
  logic [LineBytes-1:0] rsp_mask;

  // owner data fills only the bytes a DMA write left alone
  always_comb begin
    if (rsp_data) begin
      lb_wr_valid  = 1'b1;
      lb_wr_id     = rsp_id;
      lb_wr_data   = rsp_line;
      lb_wr_parity = rsp_parity;
      lb_wr_bytes  = masked_q[rsp_id] ? ~rsp_mask : '1;
    end else begin
      lb_wr_valid  = alloc_fire && alloc_needs_lb;
      lb_wr_id     = alloc_id;
      lb_wr_data   = trk.alloc_data;
      lb_wr_parity = trk.alloc_parity;
      lb_wr_bytes  = '1;
    end
  end

  eyd_line_buf u_line_buf (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (lb_wr_valid),
      .wr_id         (lb_wr_id),
      .wr_data       (lb_wr_data),
      .wr_parity     (lb_wr_parity),
      .wr_bytes      (lb_wr_bytes),
      .mask_wr_valid (alloc_fire),
      .mask_wr_id    (alloc_id),
      .mask_wr_data  (trk.alloc_mask),
      .mask_clr_valid(vic_q_valid),
      .mask_clr_id   (vic_q_id),
      .mask_id       (rsp_id),
      .mask          (rsp_mask),
      .rd_valid      (trk.lb_rd_valid),
      .rd_id         (trk.lb_rd_id),
      .rd_data       (trk.lb_rd_data),
      .rd_parity     (trk.lb_rd_parity),
      .rd_mask       (trk.lb_rd_mask)
  );

  // ==========================================================================
  // Wake ops
  // ==========================================================================

  logic            take;
  logic [TrkW-1:0] take_id;

  eyd_trk_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .cmpl_req     (cmpl_req),
      .replay_req   (replay_req),
      .complete     (complete),
      .line_q       (line_q),
      .source_q     (source_q),
      .way_q        (way_q),
      .missing_q    (missing_q),
      .data_valid_q (data_valid_q),
      .data_dirty_q (data_dirty_q),
      .data_poison_q(data_poison_q),
      .fenced       (fenced),
      .alloc_fire   (alloc_fire),
      .alloc_id     (alloc_id),
      .alloc_op     (trk.alloc_op),
      .vic_valid    (vic_q_valid),
      .vic_id       (vic_q_id),
      .vic_op       (vic_q_op),
      .take         (take),
      .take_id      (take_id),
      .wake_valid   (trk.wake_valid),
      .wake_ready   (trk.wake_ready),
      .wake_op      (trk.wake_op)
  );

  // ==========================================================================
  // Tracker states
  // ==========================================================================

  eyd_trk_state #(
      .Sets(Sets)
  ) u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .fwd_timeout     (cfg.fwd_timeout),
      .fence           (fence_vec),
      .alloc_fire      (alloc_fire),
      .alloc_id        (alloc_id),
      .alloc_op        (trk.alloc_op),
      .alloc_recall    (alloc_recall),
      .alloc_chained   (trk.alloc_chained),
      .alloc_tail      (alloc_tail),
      .alloc_behind_vic(alloc_behind_vic),
      .tail_id         (tail_id),
      .vic_valid       (vic_q_valid),
      .vic_link        (vic_link),
      .vic_recall      (is_recall(vic_q_op)),
      .vic_id          (vic_q_id),
      .vic_op          (vic_q_op),
      .vic_pending     (vic_q_pending),
      .vic_owner_valid (vic_q_owner_valid),
      .vic_owner       (vic_q_owner),
      .vic_set         (vic_q_set),
      .vic_way         (vic_q_way),
      .head_found      (head_found),
      .head_id         (head_id),
      .upd_valid       (upd_q_valid),
      .upd_retire      (upd_retire),
      .upd_id          (upd_q_id),
      .upd_action      (upd_q_action),
      .upd_resource    (upd_q_resource),
      .upd_pending     (upd_q_pending),
      .upd_owner_valid (upd_q_owner_valid),
      .upd_owner       (upd_q_owner),
      .upd_set         (upd_q_set),
      .upd_way         (upd_q_way),
      .fill_valid      (fill_q_valid),
      .fill_id         (fill_q_id),
      .freeing         (freeing),
      .sent_valid      (sent_q_valid),
      .sent_id         (sent_q_id),
      .rsp_accept      (rsp_accept),
      .rsp_id          (rsp_id),
      .rsp_agent       (rsp_agent),
      .rsp_data        (rsp_data),
      .rsp_dirty       (rsp_dirty),
      .rsp_poison      (rsp_poison),
      .take            (take),
      .take_id         (take_id),
      .read_free       (trk.read_free),
      .wb_free         (trk.wb_free),
      .err_tmo_take    (err_tmo_take),
      .err_tmo_id      (err_tmo_id),
      .err_tmo_agent   (err_tmo_agent),
      .valid_q         (valid_q),
      .tail_q          (tail_q),
      .pred_valid_q    (pred_valid_q),
      .line_q          (line_q),
      .source_q        (source_q),
      .recall_q        (recall_q),
      .masked_q        (masked_q),
      .pending_q       (pending_q),
      .missing_q       (missing_q),
      .owner_valid_q   (owner_valid_q),
      .owner_q         (owner_q),
      .data_valid_q    (data_valid_q),
      .data_dirty_q    (data_dirty_q),
      .data_poison_q   (data_poison_q),
      .way_valid_q     (way_valid_q),
      .victim_q        (victim_q),
      .set_q           (set_q),
      .way_q           (way_q),
      .waiting         (waiting),
      .cmpl_req        (cmpl_req),
      .replay_req      (replay_req),
      .complete        (complete),
      .tmo_fire_q      (tmo_fire_q),
      .tmo_err_q       (tmo_err_q),
      .tmo_agents_q    (tmo_agents_q),
      .tmo_reuse       (tmo_reuse),
      .fence_req_q     (fence_req_q)
  );

  // ==========================================================================
  // Quota counters and live count
  // ==========================================================================

  logic [1:0] free_count;

  always_comb begin
    src_count_d = src_count_q;
    if (alloc_fire && !trk.alloc_reserved) begin
      src_count_d[trk.alloc_op.source] = src_count_d[trk.alloc_op.source] + 1'b1;
    end
    if (upd_retire && requester[upd_q_id]) begin
      src_count_d[source[upd_q_id]] = src_count_d[source[upd_q_id]] - 1'b1;
    end
    if (fill_q_valid && requester[fill_q_id]) begin
      src_count_d[source[fill_q_id]] = src_count_d[source[fill_q_id]] - 1'b1;
    end
  end

  assign free_count = 2'(upd_retire) + 2'(fill_q_valid);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      src_count_q <= '0;
      live_q      <= '0;
    end else begin
      src_count_q <= src_count_d;
      live_q      <= live_q + (TrkW + 1)'(alloc_fire) + (TrkW + 1)'(vic_q_valid)
                     - (TrkW + 1)'(free_count);
    end
  end

  always_comb begin
    for (int s = 0; s < NumSources; s++) begin
      trk.src_full[s] = (src_count_q[s] >= cfg.quota[s]);
    end
  end

  assign trk.live_count = live_q;

  // ==========================================================================
  // Busy ways, named agents, fence requests
  // ==========================================================================

  // one-hot way decodes ORed together, no indexed writes
  logic [NumTrackers-1:0] busy_hit;
  logic                   upd_busy;
  logic                   vic_busy;

  assign upd_busy = upd_q_valid && (upd_q_set == trk.busy_set)
                    && ((upd_q_action == TRK_WAIT_RSP) || (upd_q_action == TRK_WAIT_FILL));
  assign vic_busy = vic_q_valid && (vic_q_set == trk.busy_set);

  always_comb begin
    trk.busy_ways   = '0;
    trk.names_agent = '0;
    for (int i = 0; i < NumTrackers; i++) begin
      busy_hit[i] = valid_q[i] && way_valid_q[i] && (set_q[i] == trk.busy_set);
      trk.busy_ways |= busy_hit[i] ? (NumWays'(1) << way_q[i]) : '0;
      trk.names_agent |= valid_q[i] ? (req_agent[i] | pending_q[i] | missing_q[i]) : '0;
    end
    trk.busy_ways |= upd_busy ? (NumWays'(1) << upd_q_way) : '0;
    trk.busy_ways |= vic_busy ? (NumWays'(1) << vic_q_way) : '0;
    trk.names_agent |= vic_q_valid ? vic_q_pending : '0;
  end

  assign trk.fence_req = fence_req_q;

  // ==========================================================================
  // Error events
  // ==========================================================================

  eyd_trk_err #(
      .SliceId(SliceId)
  ) u_err (
      .clk           (clk),
      .rst_n         (rst_n),
      .unexpected    (rsp_unexpected),
      .unexpected_ev (rsp_ev),
      .tmo_fire      (tmo_fire_q),
      .tmo_pending   (tmo_err_q),
      .tmo_agents    (tmo_agents_q),
      .tmo_reuse     (tmo_reuse),
      .trk_line      (line),
      .tmo_take      (err_tmo_take),
      .tmo_take_id   (err_tmo_id),
      .tmo_take_agent(err_tmo_agent),
      .count         (err_count),
      .lost          (err_lost),
      .err           (err)
  );

endmodule
