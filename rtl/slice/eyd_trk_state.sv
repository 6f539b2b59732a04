// ============================================================================
// eyd_trk_state.sv : tracker states, chain links and stored fields
// ============================================================================

module eyd_trk_state
  import eyd_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input logic clk,
    input logic rst_n,

    input logic [ TimeoutW-1:0] fwd_timeout,
    input logic [NumAgents-1:0] fence,

    // new tracker at stage A
    input logic            alloc_fire,
    input logic [TrkW-1:0] alloc_id,
    /* verilator lint_off UNUSEDSIGNAL */  // line, source, way and the DMA flags only
    input op_t             alloc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            alloc_recall,
    input logic            alloc_chained,
    input logic            alloc_tail,
    input logic            alloc_behind_vic,
    input logic [TrkW-1:0] tail_id,

    // victim tracker taken in P, and the head it goes in front of
    input logic                 vic_valid,
    input logic                 vic_link,
    input logic                 vic_recall,
    input logic [     TrkW-1:0] vic_id,
    /* verilator lint_off UNUSEDSIGNAL */  // line and source only
    input op_t                  vic_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [NumAgents-1:0] vic_pending,
    input logic                 vic_owner_valid,
    input logic [   AgentW-1:0] vic_owner,
    input logic [     SetW-1:0] vic_set,
    input logic [     WayW-1:0] vic_way,
    input logic                 head_found,
    input logic [     TrkW-1:0] head_id,

    // update from P, fill retire, freed trackers
    input logic                          upd_valid,
    input logic                          upd_retire,
    input logic        [       TrkW-1:0] upd_id,
    input trk_action_e                   upd_action,
    input resource_e                     upd_resource,
    input logic        [  NumAgents-1:0] upd_pending,
    input logic                          upd_owner_valid,
    input logic        [     AgentW-1:0] upd_owner,
    input logic        [       SetW-1:0] upd_set,
    input logic        [       WayW-1:0] upd_way,
    input logic                          fill_valid,
    input logic        [       TrkW-1:0] fill_id,
    input logic        [NumTrackers-1:0] freeing,

    // forward, Inv or Inv-Set of a tracker that left the slice
    input logic            sent_valid,
    input logic [TrkW-1:0] sent_id,

    // accepted responses
    input logic                 rsp_accept,
    input logic [     TrkW-1:0] rsp_id,
    input logic [NumAgents-1:0] rsp_agent,
    input logic                 rsp_data,
    input logic                 rsp_dirty,
    input logic                 rsp_poison,

    // wake register, resources, timeout records
    input logic                 take,
    input logic [     TrkW-1:0] take_id,
    input logic                 read_free,
    input logic                 wb_free,
    input logic                 err_tmo_take,
    input logic [     TrkW-1:0] err_tmo_id,
    input logic [NumAgents-1:0] err_tmo_agent,

    // per-tracker state
    output logic [NumTrackers-1:0]                valid_q,
    output logic [NumTrackers-1:0]                tail_q,
    output logic [NumTrackers-1:0]                pred_valid_q,
    output logic [NumTrackers-1:0][LineAddrW-1:0] line_q,
    output logic [NumTrackers-1:0][  SourceW-1:0] source_q,
    output logic [NumTrackers-1:0]                recall_q,
    output logic [NumTrackers-1:0]                masked_q,
    output logic [NumTrackers-1:0][NumAgents-1:0] pending_q,
    output logic [NumTrackers-1:0][NumAgents-1:0] missing_q,
    output logic [NumTrackers-1:0]                owner_valid_q,
    output logic [NumTrackers-1:0][   AgentW-1:0] owner_q,
    output logic [NumTrackers-1:0]                data_valid_q,
    output logic [NumTrackers-1:0]                data_dirty_q,
    output logic [NumTrackers-1:0]                data_poison_q,
    output logic [NumTrackers-1:0]                way_valid_q,
    output logic [NumTrackers-1:0]                victim_q,
    output logic [NumTrackers-1:0][     SetW-1:0] set_q,
    output logic [NumTrackers-1:0][     WayW-1:0] way_q,
    output logic [NumTrackers-1:0]                waiting,
    output logic [NumTrackers-1:0]                cmpl_req,
    output logic [NumTrackers-1:0]                replay_req,
    output logic [NumTrackers-1:0]                complete,

    // timeouts
    output logic [NumTrackers-1:0]                tmo_fire_q,
    output logic [NumTrackers-1:0]                tmo_err_q,
    output logic [NumTrackers-1:0][NumAgents-1:0] tmo_agents_q,
    output logic [NumTrackers-1:0]                tmo_reuse,
    output logic [  NumAgents-1:0]                fence_req_q
);

  localparam int unsigned NumResources = 2 ** $bits(resource_e);

  typedef enum logic [2:0] {
    TS_RUN      = 3'd0,  // op between A and P
    TS_CHAIN    = 3'd1,  // behind an older tracker on its line
    TS_PARK_SET = 3'd2,
    TS_PARK_RES = 3'd3,
    TS_WAIT_RSP = 3'd4,
    TS_WAIT_FIL = 3'd5,
    TS_REPLAY_Q = 3'd6,
    TS_CMPL_Q   = 3'd7
  } trk_state_e;

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  trk_state_e [NumTrackers-1:0]                   state_q;
  logic       [NumTrackers-1:0][        TrkW-1:0] pred_q;
  logic       [NumTrackers-1:0]                   succ_valid_q;
  logic       [NumTrackers-1:0][        TrkW-1:0] succ_q;
  logic       [NumTrackers-1:0][    TimeoutW-1:0] timer_q;
  logic       [NumTrackers-1:0]                   started_q;
  logic       [NumTrackers-1:0]                   completed_q;
  resource_e  [NumTrackers-1:0]                   park_res_q;
  logic       [NumTrackers-1:0]                   seen_set_q;
  logic       [NumTrackers-1:0][NumResources-1:0] seen_res_q;

  logic       [NumTrackers-1:0]                   valid_d;
  trk_state_e [NumTrackers-1:0]                   state_d;
  logic       [NumTrackers-1:0]                   tail_d;
  logic       [NumTrackers-1:0]                   pred_valid_d;
  logic       [NumTrackers-1:0][        TrkW-1:0] pred_d;
  logic       [NumTrackers-1:0]                   succ_valid_d;
  logic       [NumTrackers-1:0][        TrkW-1:0] succ_d;
  logic       [NumTrackers-1:0][   NumAgents-1:0] pending_d;
  logic       [NumTrackers-1:0][   NumAgents-1:0] missing_d;
  logic       [NumTrackers-1:0][    TimeoutW-1:0] timer_d;
  logic       [NumTrackers-1:0]                   started_d;
  logic       [NumTrackers-1:0]                   seen_set_d;
  logic       [NumTrackers-1:0][NumResources-1:0] seen_res_d;
  logic       [NumTrackers-1:0]                   tmo_err_d;
  logic       [NumTrackers-1:0][   NumAgents-1:0] tmo_agents_d;
  logic       [NumTrackers-1:0]                   tmo_fire_d;
  logic       [  NumAgents-1:0]                   fence_req_d;

  logic       [NumTrackers-1:0][        SetW-1:0] home_set;
  logic       [   TimeoutW-1:0]                   timeout_load;
  logic                                           vic_head_freeing;
  logic                                           vic_succ_valid;
  logic       [       TrkW-1:0]                   vic_succ;

  // ==========================================================================
  // Tracker selects
  // ==========================================================================

  // each tracker number is decoded once and shared by every update below
  logic       [NumTrackers-1:0]                   alloc_sel;
  logic       [NumTrackers-1:0]                   vic_sel;
  logic       [NumTrackers-1:0]                   upd_sel;
  logic       [NumTrackers-1:0]                   take_sel;
  logic       [NumTrackers-1:0]                   sent_sel;
  logic       [NumTrackers-1:0]                   rsp_hit;
  logic       [NumTrackers-1:0]                   tail_hit;
  logic       [NumTrackers-1:0]                   head_hit;
  logic       [NumTrackers-1:0]                   tmo_hit;
  logic       [       TrkW-1:0]                   head_succ;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      alloc_sel[i] = alloc_fire && (alloc_id == TrkW'(i));
      vic_sel[i]   = vic_valid && (vic_id == TrkW'(i));
      upd_sel[i]   = upd_valid && (upd_id == TrkW'(i));
      take_sel[i]  = take && (take_id == TrkW'(i));
      sent_sel[i]  = sent_valid && (sent_id == TrkW'(i));
      rsp_hit[i]   = (rsp_id == TrkW'(i));
      tail_hit[i]  = (tail_id == TrkW'(i));
      head_hit[i]  = (head_id == TrkW'(i));
      tmo_hit[i]   = (err_tmo_id == TrkW'(i));
    end
  end

  // a zero timeout still gives one cycle
  assign timeout_load = (fwd_timeout == '0) ? TimeoutW'(1) : fwd_timeout;

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      home_set[i]   = set_of({line_q[i], LineOffW'(0)}, Sets);
      waiting[i]    = valid_q[i] && (state_q[i] == TS_WAIT_RSP);
      cmpl_req[i]   = valid_q[i] && (state_q[i] == TS_CMPL_Q);
      replay_req[i] = valid_q[i] && (state_q[i] == TS_REPLAY_Q);
      // A completion that parked on a resource replays as a completion,
      // because its answers are still needed to decide the line.
      complete[i]   = (state_q[i] == TS_CMPL_Q) || completed_q[i];
    end
  end

  // victim link, forwarded past a head that frees in the same cycle
  assign vic_head_freeing = freeing[head_id];
  assign vic_succ_valid = head_found && (!vic_head_freeing || succ_valid_q[head_id]);
  assign head_succ = succ_q[head_id];
  assign vic_succ = vic_head_freeing ? head_succ : head_id;

  // ==========================================================================
  // Events seen by every tracker
  // ==========================================================================

  logic                    freed_set_a_valid;
  logic [        SetW-1:0] freed_set_a;
  logic                    freed_set_b_valid;
  logic [        SetW-1:0] freed_set_b;
  logic [NumResources-1:0] res_event;
  logic                    alloc_set_event;
  logic [        SetW-1:0] alloc_set;

  // A restart frees the way of its tracker like a retire, so trackers parked
  // on the set, the set recall among them, try again.
  logic                    upd_restart;

  assign upd_restart = upd_valid && (upd_action == TRK_RESTART);
  assign freed_set_a_valid = (upd_retire || upd_restart) && valid_q[upd_id] && way_valid_q[upd_id];
  assign freed_set_a = set_q[upd_id];
  assign freed_set_b_valid = fill_valid && valid_q[fill_id] && way_valid_q[fill_id];
  assign freed_set_b = set_q[fill_id];

  // a new tracker still holds the old line, so compare its own set
  assign alloc_set = set_of({alloc_op.line, LineOffW'(0)}, Sets);
  assign alloc_set_event = (freed_set_a_valid && (freed_set_a == alloc_set))
                           || (freed_set_b_valid && (freed_set_b == alloc_set));

  // indexed by resource_e
  assign res_event[RES_VICTIM_TRK] = |freeing[NumTrackers-1:NumReqTrk];
  assign res_event[RES_READ] = read_free;
  assign res_event[RES_WB_ENTRY] = wb_free;
  assign res_event[RES_NONE] = 1'b1;

  // ==========================================================================
  // Next state
  // ==========================================================================

  always_comb begin
    valid_d      = valid_q;
    state_d      = state_q;
    tail_d       = tail_q;
    pred_valid_d = pred_valid_q;
    pred_d       = pred_q;
    succ_valid_d = succ_valid_q;
    succ_d       = succ_q;
    pending_d    = pending_q;
    missing_d    = missing_q;
    timer_d      = timer_q;
    started_d    = started_q;
    seen_set_d   = seen_set_q;
    seen_res_d   = seen_res_q;
    tmo_err_d    = tmo_err_q;
    tmo_agents_d = tmo_agents_q;
    tmo_fire_d   = '0;
    tmo_reuse    = '0;
    fence_req_d  = '0;

    for (int i = 0; i < NumTrackers; i++) begin
      logic set_event;
      logic [NumAgents-1:0] clear;
      logic [NumAgents-1:0] still;

      clear = '0;
      still = '0;
      set_event = (freed_set_a_valid && (freed_set_a == home_set[i])
                   && !(upd_restart && upd_sel[i]))
                  || (freed_set_b_valid && (freed_set_b == home_set[i]));

      // chain links
      if (pred_valid_q[i] && freeing[pred_q[i]]) begin
        if (vic_link && head_found && vic_head_freeing && (head_succ == TrkW'(i))
            && (pred_q[i] == head_id)) begin
          pred_d[i] = vic_id;
        end else begin
          pred_valid_d[i] = 1'b0;
        end
      end
      if (vic_link && head_found && !vic_head_freeing && head_hit[i]) begin
        pred_valid_d[i] = 1'b1;
        pred_d[i]       = vic_id;
      end
      if (alloc_fire && alloc_tail && tail_hit[i]) begin
        succ_valid_d[i] = 1'b1;
        succ_d[i]       = alloc_id;
        tail_d[i]       = 1'b0;
      end

      // resource and set events while the op is in flight
      if (state_q[i] == TS_RUN) begin
        seen_set_d[i] = seen_set_q[i] || set_event;
        seen_res_d[i] = seen_res_q[i] | res_event;
      end

      // Responses, fences and timeout. The timer is loaded in the cycle
      // after the forward left the slice, and the tracker completes only
      // once it runs, so a forward still in the slice never meets a later
      // use of its tracker.
      if (waiting[i]) begin
        clear = (rsp_accept && rsp_hit[i]) ? rsp_agent : '0;
        still = pending_q[i] & ~clear & ~fence;
        missing_d[i] = missing_q[i] | (pending_q[i] & fence);
        pending_d[i] = still;
        if (!started_q[i]) begin
          if (sent_sel[i]) begin
            timer_d[i]   = timeout_load;
            started_d[i] = 1'b1;
          end
        end else begin
          timer_d[i] = timer_q[i] - 1'b1;
          if (still == '0) begin
            state_d[i] = TS_CMPL_Q;
          end else if (timer_q[i] == TimeoutW'(1)) begin
            missing_d[i]    = missing_d[i] | still;
            pending_d[i]    = '0;
            tmo_err_d[i]    = 1'b1;
            tmo_fire_d[i]   = 1'b1;
            tmo_agents_d[i] = still;
            fence_req_d     = fence_req_d | still;
            state_d[i]      = TS_CMPL_Q;
          end
        end
      end

      // parked trackers
      if (valid_q[i] && (state_q[i] == TS_CHAIN) && !pred_valid_d[i]) state_d[i] = TS_REPLAY_Q;
      if (valid_q[i] && (state_q[i] == TS_PARK_SET) && set_event) state_d[i] = TS_REPLAY_Q;
      if (valid_q[i] && (state_q[i] == TS_PARK_RES) && res_event[park_res_q[i]]) begin
        state_d[i] = TS_REPLAY_Q;
      end

      // update from P
      if (upd_sel[i]) begin
        case (upd_action)
          TRK_WAIT_RSP: begin
            state_d[i]   = TS_WAIT_RSP;
            pending_d[i] = upd_pending;
            missing_d[i] = '0;
            started_d[i] = 1'b0;
          end
          TRK_WAIT_FILL: state_d[i] = TS_WAIT_FIL;
          TRK_PARK_SET: begin
            state_d[i] = (seen_set_q[i] || set_event) ? TS_REPLAY_Q : TS_PARK_SET;
          end
          TRK_PARK_RES: begin
            state_d[i] = (seen_res_q[i][upd_resource] || res_event[upd_resource])
                         ? TS_REPLAY_Q : TS_PARK_RES;
          end
          TRK_PARK_HEAD: state_d[i] = pred_valid_d[i] ? TS_CHAIN : TS_REPLAY_Q;
          // A restart that found the recall queue full names no resource
          // and runs again at once, so that it asks for the recall again.
          TRK_RESTART: begin
            state_d[i]   = (seen_set_q[i] || set_event || (upd_resource == RES_NONE))
                           ? TS_REPLAY_Q : TS_PARK_SET;
            missing_d[i] = '0;
          end
          default: ;
        endcase
      end

      // taken into the wake register
      if (take_sel[i]) begin
        state_d[i]    = TS_RUN;
        seen_set_d[i] = set_event;
        seen_res_d[i] = res_event;
      end

      // victim tracker taken in P
      if (vic_sel[i]) begin
        valid_d[i]      = 1'b1;
        state_d[i]      = TS_WAIT_RSP;
        pred_valid_d[i] = 1'b0;
        succ_valid_d[i] = vic_link && (vic_succ_valid || (alloc_fire && alloc_behind_vic));
        succ_d[i]       = vic_succ_valid ? vic_succ : alloc_id;
        tail_d[i]       = !succ_valid_d[i];
        pending_d[i]    = vic_pending;
        missing_d[i]    = '0;
        started_d[i]    = 1'b0;
        tmo_err_d[i]    = 1'b0;
        tmo_reuse[i]    = 1'b1;
      end

      // new tracker at stage A
      if (alloc_sel[i]) begin
        valid_d[i]      = 1'b1;
        state_d[i]      = alloc_chained ? TS_CHAIN : TS_RUN;
        pred_valid_d[i] = alloc_chained;
        pred_d[i]       = alloc_tail ? tail_id : vic_id;
        succ_valid_d[i] = 1'b0;
        tail_d[i]       = 1'b1;
        pending_d[i]    = '0;
        missing_d[i]    = '0;
        seen_set_d[i]   = alloc_set_event;
        seen_res_d[i]   = res_event;
        tmo_err_d[i]    = 1'b0;
        tmo_reuse[i]    = 1'b1;
      end

      if (freeing[i]) valid_d[i] = 1'b0;
    end

    // timeout records leave one agent at a time
    for (int i = 0; i < NumTrackers; i++) begin
      if (err_tmo_take && !tmo_reuse[i] && tmo_hit[i]) begin
        tmo_agents_d[i] = tmo_agents_q[i] & ~err_tmo_agent;
        if (tmo_agents_d[i] == '0) tmo_err_d[i] = 1'b0;
      end
    end
  end

  // ==========================================================================
  // State registers
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q      <= '0;
      state_q      <= '{default: TS_RUN};
      tail_q       <= '0;
      pred_valid_q <= '0;
      succ_valid_q <= '0;
      pending_q    <= '0;
      missing_q    <= '0;
      started_q    <= '0;
      way_valid_q  <= '0;
      victim_q     <= '0;
      completed_q  <= '0;
      seen_set_q   <= '0;
      seen_res_q   <= '0;
      tmo_err_q    <= '0;
      tmo_fire_q   <= '0;
      fence_req_q  <= '0;
    end else begin
      valid_q      <= valid_d;
      state_q      <= state_d;
      tail_q       <= tail_d;
      pred_valid_q <= pred_valid_d;
      succ_valid_q <= succ_valid_d;
      pending_q    <= pending_d;
      missing_q    <= missing_d;
      started_q    <= started_d;
      seen_set_q   <= seen_set_d;
      seen_res_q   <= seen_res_d;
      tmo_err_q    <= tmo_err_d;
      tmo_fire_q   <= tmo_fire_d;
      fence_req_q  <= fence_req_d;

      for (int i = 0; i < NumTrackers; i++) begin
        if (alloc_sel[i]) begin
          way_valid_q[i] <= 1'b0;
          victim_q[i]    <= 1'b0;
        end
        if (take_sel[i] && (state_q[i] == TS_CMPL_Q)) completed_q[i] <= 1'b1;
        if ((alloc_sel[i]) || (vic_sel[i]) ||
            (upd_sel[i] && (upd_action inside {TRK_WAIT_RSP, TRK_RESTART}))) begin
          completed_q[i] <= 1'b0;
        end
        if (upd_sel[i] && (upd_action == TRK_RESTART)) way_valid_q[i] <= 1'b0;
        if (upd_sel[i] && ((upd_action == TRK_WAIT_RSP) || (upd_action == TRK_WAIT_FILL))) begin
          way_valid_q[i] <= 1'b1;
        end
        if (vic_sel[i]) begin
          way_valid_q[i] <= 1'b1;
          victim_q[i]    <= 1'b1;
        end
      end
    end
  end

  // Links, timers, flags and collected data flags. The line, source, owner,
  // set and way fields below them are read only while their valid bits
  // say so, and stay without reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pred_q        <= '0;
      succ_q        <= '0;
      timer_q       <= '0;
      tmo_agents_q  <= '0;
      recall_q      <= '0;
      masked_q      <= '0;
      owner_valid_q <= '0;
      data_valid_q  <= '0;
      data_dirty_q  <= '0;
      data_poison_q <= '0;
      park_res_q    <= '{default: RES_VICTIM_TRK};
    end else begin
      pred_q       <= pred_d;
      succ_q       <= succ_d;
      timer_q      <= timer_d;
      tmo_agents_q <= tmo_agents_d;

      for (int i = 0; i < NumTrackers; i++) begin
        if (alloc_sel[i]) begin
          recall_q[i]      <= alloc_recall;
          masked_q[i]      <= (alloc_op.kind == OPK_DMA) && alloc_op.dma_write;
          owner_valid_q[i] <= 1'b0;
        end
        if (vic_sel[i]) begin
          recall_q[i]      <= vic_recall;
          masked_q[i]      <= 1'b0;
          owner_valid_q[i] <= vic_owner_valid;
          data_valid_q[i]  <= 1'b0;
          data_dirty_q[i]  <= 1'b0;
          data_poison_q[i] <= 1'b0;
        end
        if (upd_sel[i]) begin
          if (upd_action == TRK_WAIT_RSP) begin
            owner_valid_q[i] <= upd_owner_valid;
            data_valid_q[i]  <= 1'b0;
            data_dirty_q[i]  <= 1'b0;
            data_poison_q[i] <= 1'b0;
          end
          if (upd_action == TRK_PARK_RES) park_res_q[i] <= upd_resource;
        end
        if (rsp_data && rsp_hit[i]) begin
          data_valid_q[i]  <= 1'b1;
          data_dirty_q[i]  <= rsp_dirty;
          data_poison_q[i] <= rsp_poison;
        end
      end
    end
  end

  // stored request fields
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrackers; i++) begin
      if (alloc_sel[i]) begin
        line_q[i]   <= alloc_op.line;
        source_q[i] <= alloc_op.source;
        way_q[i]    <= alloc_op.way;
      end
      if (vic_sel[i]) begin
        line_q[i]   <= vic_op.line;
        source_q[i] <= vic_op.source;
        owner_q[i]  <= vic_owner;
        set_q[i]    <= vic_set;
        way_q[i]    <= vic_way;
      end
      if (upd_sel[i]) begin
        if (upd_action == TRK_WAIT_RSP) owner_q[i] <= upd_owner;
        if ((upd_action == TRK_WAIT_RSP) || (upd_action == TRK_WAIT_FILL)) begin
          set_q[i] <= upd_set;
          way_q[i] <= upd_way;
        end
      end
    end
  end

endmodule
