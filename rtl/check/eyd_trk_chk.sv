// ============================================================================
// eyd_trk_chk.sv : tracker file invariants, bound into eyd_trk_file
// ============================================================================

module eyd_trk_chk
  import eyd_pkg::*;
#(
    parameter int unsigned AgeLimit = 2
) (
    input logic clk,
    input logic rst_n,

    input logic [NumTrackers-1:0]                valid_q,
    input logic [NumTrackers-1:0][          2:0] state_q,
    input logic [NumTrackers-1:0]                tail_q,
    input logic [NumTrackers-1:0]                pred_valid_q,
    input logic [NumTrackers-1:0][     TrkW-1:0] pred_q,
    input logic [NumTrackers-1:0]                succ_valid_q,
    input logic [NumTrackers-1:0][     TrkW-1:0] succ_q,
    input logic [NumTrackers-1:0][LineAddrW-1:0] line,
    input logic [NumTrackers-1:0][NumAgents-1:0] pending_q,
    input logic [NumTrackers-1:0][ TimeoutW-1:0] timer_q,
    input logic [NumTrackers-1:0]                started_q,
    input logic [   TimeoutW-1:0]                fwd_timeout,
    input logic [NumTrackers-1:0]                tmo_fire_q,
    input logic [NumTrackers-1:0]                tmo_err_q,
    input logic [NumTrackers-1:0]                requester,
    input logic [NumTrackers-1:0]                recall,
    input logic [NumTrackers-1:0][  SourceW-1:0] source,
    input logic [ NumSources-1:0][       TrkW:0] src_count_q,
    input logic [         TrkW:0]                live_q,

    input logic                          upd_q_valid,
    input logic        [       TrkW-1:0] upd_q_id,
    input trk_action_e                   upd_q_action,
    input logic                          fill_q_valid,
    input logic        [       TrkW-1:0] fill_q_id,
    input logic                          sent_q_valid,
    input logic        [       TrkW-1:0] sent_q_id,
    input logic                          vic_q_valid,
    input logic                          vic_link,
    input logic        [       TrkW-1:0] vic_q_id,
    input logic                          head_found,
    input logic        [       TrkW-1:0] head_id,
    input logic                          vic_head_freeing,
    input logic                          alloc_fire,
    input logic        [       TrkW-1:0] alloc_id,
    input logic        [NumTrackers-1:0] occupied,
    input logic                          lb_wr_valid,
    input logic        [       TrkW-1:0] lb_wr_id,
    input logic                          lb_rd_valid,
    input logic        [       TrkW-1:0] lb_rd_id,
    input logic                          payload_we,
    input logic        [       TrkW-1:0] payload_waddr,
    input logic                          payload_re,
    input logic        [       TrkW-1:0] payload_raddr,
    input logic                          take,
    input logic        [       TrkW-1:0] take_id,

    input logic wake_valid,
    input logic wake_ready,
    input op_t wake_op,
    input logic err_valid,
    input logic err_ready,
    input err_event_t err_ev
);

  localparam logic [2:0] TsRun = 3'd0;
  localparam logic [2:0] TsChain = 3'd1;
  localparam logic [2:0] TsWaitRsp = 3'd4;
  localparam logic [2:0] TsWaitFil = 3'd5;
  localparam logic [2:0] TsReplayQ = 3'd6;
  localparam logic [2:0] TsCmplQ = 3'd7;

  // other ops taken ahead of a queued op, at most
  localparam int unsigned QueueTakes = NumTrackers * (AgeLimit + 1) - 1;
  localparam int unsigned PassW = $clog2(QueueTakes + 2);
  localparam int unsigned TurnW = $clog2(AgeLimit + 2);

  // ==========================================================================
  // Chain shape
  // ==========================================================================

  logic two_heads;
  logic bad_link;
  logic no_head;
  logic bad_count;

  always_comb begin
    two_heads = 1'b0;
    bad_link  = 1'b0;
    no_head   = 1'b0;
    for (int i = 0; i < NumTrackers; i++) begin
      for (int j = i + 1; j < NumTrackers; j++) begin
        if (valid_q[i] && valid_q[j] && !pred_valid_q[i] && !pred_valid_q[j]
            && !recall[i] && !recall[j] && (line[i] == line[j])) begin
          two_heads = 1'b1;
        end
      end
      if (valid_q[i]) begin
        if (succ_valid_q[i] && !(valid_q[succ_q[i]] && pred_valid_q[succ_q[i]]
                                 && (pred_q[succ_q[i]] == TrkW'(i))
                                 && (line[succ_q[i]] == line[i]))) begin
          bad_link = 1'b1;
        end
        if (pred_valid_q[i] && !(valid_q[pred_q[i]] && succ_valid_q[pred_q[i]]
                                 && (succ_q[pred_q[i]] == TrkW'(i)))) begin
          bad_link = 1'b1;
        end
        if (tail_q[i] == succ_valid_q[i]) bad_link = 1'b1;
      end
    end

    // walking back from any tracker must reach a head, so no chain is a ring
    for (int i = 0; i < NumTrackers; i++) begin
      logic [TrkW-1:0] at;
      logic            found;
      at    = TrkW'(i);
      found = 1'b0;
      if (valid_q[i]) begin
        for (int step = 0; step < NumTrackers; step++) begin
          if (!found) begin
            if (!pred_valid_q[at]) found = 1'b1;
            else at = pred_q[at];
          end
        end
        if (!found) no_head = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Counts
  // ==========================================================================

  always_comb begin
    logic [        TrkW:0]         live;
    logic [NumSources-1:0][TrkW:0] per_source;
    live       = '0;
    per_source = '0;
    for (int i = 0; i < NumTrackers; i++) begin
      if (valid_q[i]) begin
        live = live + 1'b1;
        if (requester[i]) per_source[source[i]] = per_source[source[i]] + 1'b1;
      end
    end
    bad_count = (live != live_q) || (per_source != src_count_q);
  end

  // ==========================================================================
  // Pending masks
  // ==========================================================================

  logic [NumTrackers-1:0]                waiting;
  logic [NumTrackers-1:0]                running;
  logic [NumTrackers-1:0]                was_waiting;
  logic [NumTrackers-1:0]                was_running;
  logic [NumTrackers-1:0][NumAgents-1:0] was_pending;
  logic                                  mask_grew;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      waiting[i] = valid_q[i] && (state_q[i] == TsWaitRsp);
      running[i] = waiting[i] && started_q[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      was_waiting[i] <= rst_n && waiting[i];
      was_running[i] <= rst_n && running[i];
      was_pending[i] <= pending_q[i];
    end
  end

  always_comb begin
    mask_grew = 1'b0;
    for (int i = 0; i < NumTrackers; i++) begin
      if (was_waiting[i] && valid_q[i] && (state_q[i] == TsWaitRsp)
          && ((pending_q[i] & ~was_pending[i]) != '0)) begin
        mask_grew = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Timeout records
  // ==========================================================================

  // A tracker keeps one timeout record, so a timeout while the record of an
  // earlier one is still pending would overwrite agents not yet logged.
  logic [NumTrackers-1:0] was_tmo_err;

  always_ff @(posedge clk) was_tmo_err <= tmo_err_q;

  // ==========================================================================
  // Wake queue turns and waits
  // ==========================================================================

  logic [NumTrackers-1:0]               queued;
  logic [NumTrackers-1:0]               replaying;
  logic                                 replay_waits;
  logic                                 take_replay;
  logic [      TurnW-1:0]               turn_q;
  logic [NumTrackers-1:0][   PassW-1:0] passed_q;
  logic [NumTrackers-1:0][TimeoutW-1:0] rsp_age_q;
  logic [NumTrackers-1:0][TimeoutW-1:0] rsp_limit_q;
  logic [NumTrackers-1:0][TimeoutW-1:0] hold_age_q;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      replaying[i] = valid_q[i] && (state_q[i] == TsReplayQ);
      queued[i]    = replaying[i] || (valid_q[i] && (state_q[i] == TsCmplQ));
    end
    replay_waits = |replaying;
    take_replay  = take && replaying[take_id];
  end

  // completions taken in a row while a replay waits
  always_ff @(posedge clk) begin
    if (!rst_n || !replay_waits || take_replay) turn_q <= '0;
    else if (take && (turn_q != '1)) turn_q <= turn_q + 1'b1;
  end

  // Ops taken ahead of each queued tracker, the age of each wait for
  // answers against the timer it was loaded with, and the cycles that a
  // waiting tracker's forward spent in the slice before its timer started.
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (!rst_n || !queued[i]) passed_q[i] <= '0;
      else if (take && (take_id != TrkW'(i)) && (passed_q[i] != '1)) begin
        passed_q[i] <= passed_q[i] + 1'b1;
      end
      if (!running[i] || !was_running[i]) begin
        rsp_age_q[i]   <= '0;
        rsp_limit_q[i] <= timer_q[i];
      end else if (rsp_age_q[i] != '1) begin
        rsp_age_q[i] <= rsp_age_q[i] + 1'b1;
      end
      if (!rst_n || !waiting[i] || running[i]) hold_age_q[i] <= '0;
      else if (hold_age_q[i] != '1) hold_age_q[i] <= hold_age_q[i] + 1'b1;
    end
  end

  // ==========================================================================
  // Payload rows
  // ==========================================================================

  // rows written since reset, read only after their first write
  logic [NumReqTrk-1:0] payload_written_q;
  logic                 payload_read_requester;
  logic                 payload_read_written;

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumReqTrk; i++) begin
      if (!rst_n) payload_written_q[i] <= 1'b0;
      else if (payload_we && (payload_waddr == TrkW'(i))) payload_written_q[i] <= 1'b1;
    end
  end

  always_comb begin
    payload_read_requester = payload_raddr < TrkW'(NumReqTrk);
    payload_read_written   = 1'b0;
    for (int i = 0; i < NumReqTrk; i++) begin
      if (payload_raddr == TrkW'(i)) payload_read_written = payload_written_q[i];
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  a_one_head_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !two_heads);
  a_chain_links :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_link);
  a_chain_acyclic :
  assert property (@(posedge clk) disable iff (!rst_n) !no_head);
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n) !bad_count);
  a_pending_shrinks :
  assert property (@(posedge clk) disable iff (!rst_n) !mask_grew);

  // Nothing lost or freed twice. An op at P updates its running tracker,
  // and a fill op (poisoned, merged or for a fenced requester) the tracker
  // that waits for that fill, so an update names a tracker in one of the
  // two states. The slice checker matches the state to the op kind.
  logic upd_fill;

  assign upd_fill = valid_q[upd_q_id] && (state_q[upd_q_id] == TsWaitFil);

  a_update_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_q_valid && (upd_q_action != TRK_NONE)
    |-> valid_q[upd_q_id] && (state_q[upd_q_id] inside {TsRun, TsWaitFil}));
  // A fill op whose own way became unreadable restarts its tracker instead.
  a_fill_retires_or_restarts :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_q_valid && upd_fill |-> upd_q_action inside {TRK_RETIRE, TRK_RESTART});
  a_retire_is_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_q_valid && (upd_q_action == TRK_RETIRE) |-> !pred_valid_q[upd_q_id]);
  a_fill_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    fill_q_valid |-> valid_q[fill_q_id] && (state_q[fill_q_id] == TsWaitFil)
                     && !pred_valid_q[fill_q_id]);
  a_one_free_each :
  assert property (@(posedge clk) disable iff (!rst_n)
    upd_q_valid && (upd_q_action == TRK_RETIRE) && fill_q_valid |-> upd_q_id != fill_q_id);

  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_fire |-> !occupied[alloc_id]);
  a_victim_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_q_valid |-> !valid_q[vic_q_id] && (vic_q_id >= TrkW'(NumReqTrk)));
  a_alloc_victim_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_fire && vic_q_valid |-> alloc_id != vic_q_id);

  // A victim may only pass a head whose op has not yet waited at P, because
  // that head will still replay and see that it lost its place.
  a_victim_passes_idle_head :
  assert property (@(posedge clk) disable iff (!rst_n)
    vic_link && head_found && !vic_head_freeing |->
      !(state_q[head_id] inside {TsWaitRsp, TsWaitFil, TsCmplQ}));

  // a replay waits for at most AgeLimit completions in a row
  a_replay_turn :
  assert property (@(posedge clk) disable iff (!rst_n)
    take && !take_replay && replay_waits |-> turn_q < TurnW'(AgeLimit));

  // per-tracker waits and links
  for (genvar i = 0; i < NumTrackers; i++) begin : g_trk
    a_queue_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      queued[i] |-> passed_q[i] <= PassW'(QueueTakes));
    // the first running cycle holds the loaded timer, which is never zero
    a_rsp_wait :
    assert property (@(posedge clk) disable iff (!rst_n)
      was_running[i] && running[i] |-> rsp_age_q[i] < rsp_limit_q[i] - 1'b1);
    // a tracker whose forward is still in the slice neither completes nor
    // times out
    a_held_waits :
    assert property (@(posedge clk) disable iff (!rst_n)
      waiting[i] && !started_q[i] |=> waiting[i] && !tmo_fire_q[i]);

    a_tmo_record_free :
    assert property (@(posedge clk) disable iff (!rst_n) tmo_fire_q[i] |-> !was_tmo_err[i]);

    // a chained tracker always has a live tracker ahead of it
    a_chain_has_pred :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && (state_q[i] == TsChain) |-> pred_valid_q[i]);
    a_recall_unchained :
    assert property (@(posedge clk) disable iff (!rst_n)
      valid_q[i] && recall[i] |-> !pred_valid_q[i] && !succ_valid_q[i]);
  end

  // Every forward, Inv or Inv-Set leaving the slice names a tracker that
  // waits for it, exactly once per wait.
  a_sent_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    sent_q_valid |-> waiting[sent_q_id] && !started_q[sent_q_id]);

  // a forward held in the slice for longer than the timeout
  c_sent_after_timeout :
  cover property (@(posedge clk) disable iff (!rst_n)
    sent_q_valid && (hold_age_q[sent_q_id] > fwd_timeout));

  // a macro read of the word being written is undefined
  a_lb_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    lb_wr_valid && lb_rd_valid |-> lb_wr_id != lb_rd_id);
  a_payload_read_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    payload_we && payload_re |-> payload_waddr != payload_raddr);
  a_payload_write_requester :
  assert property (@(posedge clk) disable iff (!rst_n)
    payload_we |-> payload_waddr < TrkW'(NumReqTrk));
  a_payload_read_requester :
  assert property (@(posedge clk) disable iff (!rst_n) payload_re |-> payload_read_requester);
  a_payload_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) payload_re |-> payload_read_written);

  // handshakes hold until taken
  a_wake_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    wake_valid && !wake_ready |=> wake_valid && $stable(
      wake_op
  ));
  a_err_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
    err_valid && !err_ready |=> err_valid && $stable(
      err_ev
  ));

endmodule

bind eyd_trk_file eyd_trk_chk u_trk_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .valid_q         (valid_q),
    .state_q         (u_state.state_q),
    .tail_q          (tail_q),
    .pred_valid_q    (pred_valid_q),
    .pred_q          (u_state.pred_q),
    .succ_valid_q    (u_state.succ_valid_q),
    .succ_q          (u_state.succ_q),
    .line            (line),
    .pending_q       (pending_q),
    .timer_q         (u_state.timer_q),
    .started_q       (u_state.started_q),
    .fwd_timeout     (cfg.fwd_timeout),
    .tmo_fire_q      (tmo_fire_q),
    .tmo_err_q       (tmo_err_q),
    .requester       (requester),
    .recall          (recall),
    .source          (source),
    .src_count_q     (src_count_q),
    .live_q          (live_q),
    .upd_q_valid     (upd_q_valid),
    .upd_q_id        (upd_q_id),
    .upd_q_action    (upd_q_action),
    .fill_q_valid    (fill_q_valid),
    .fill_q_id       (fill_q_id),
    .sent_q_valid    (sent_q_valid),
    .sent_q_id       (sent_q_id),
    .vic_q_valid     (vic_q_valid),
    .vic_link        (vic_link),
    .vic_q_id        (vic_q_id),
    .head_found      (head_found),
    .head_id         (head_id),
    .vic_head_freeing(u_state.vic_head_freeing),
    .alloc_fire      (alloc_fire),
    .alloc_id        (alloc_id),
    .occupied        (occupied),
    .lb_wr_valid     (lb_wr_valid),
    .lb_wr_id        (lb_wr_id),
    .lb_rd_valid     (trk.lb_rd_valid),
    .lb_rd_id        (trk.lb_rd_id),
    .payload_we      (u_issue.payload_we),
    .payload_waddr   (alloc_id),
    .payload_re      (u_issue.payload_re),
    .payload_raddr   (u_issue.payload_raddr),
    .take            (take),
    .take_id         (take_id),
    .wake_valid      (trk.wake_valid),
    .wake_ready      (trk.wake_ready),
    .wake_op         (trk.wake_op),
    .err_valid       (err.valid),
    .err_ready       (err.ready),
    .err_ev          (err.ev)
);
