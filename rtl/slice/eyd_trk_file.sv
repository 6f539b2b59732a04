// ============================================================================
// eyd_trk_file.sv : slice tracker file with same-line chains
// ============================================================================

module eyd_trk_file
  import eyd_pkg::*;
#(
    parameter int unsigned              Sets    = SetsFull,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input logic          clk,
    input logic          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // only quotas, fences and the forward timeout are used
    input cfg_t          cfg,
    /* verilator lint_on UNUSEDSIGNAL */
          eyd_trk_if.trk trk,
          eyd_err_if.src err,
    output err_inc_t      err_count,
    output logic          err_lost
);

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

  // request fields read only when the tracker wakes
  typedef struct packed {
    logic [OpcodeW-1:0]  opcode;
    logic [TagIdW-1:0]   tid;
    logic [PartW-1:0]    part;
    logic                has_data;
    logic                dma_write;
    logic                dma_coherent;
    logic [1:0]          dma_port;
    logic [DmaSlotW-1:0] dma_slot;
    logic                dma_full_mask;
    maint_op_e           maint_op;
    logic                poison;
  } payload_t;

  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned RsvW = $clog2(NumRsvTrk);

  /* verilator lint_off UNUSEDSIGNAL */  // each takes a few fields of the op
  function automatic payload_t payload_of(op_t op);
    payload_t p;
    p.opcode        = op.opcode;
    p.tid           = op.tid;
    p.part          = op.part;
    p.has_data      = op.has_data;
    p.dma_write     = op.dma_write;
    p.dma_coherent  = op.dma_coherent;
    p.dma_port      = op.dma_port;
    p.dma_slot      = op.dma_slot;
    p.dma_full_mask = op.dma_full_mask;
    p.maint_op      = op.maint_op;
    p.poison        = op.poison;
    return p;
  endfunction

  function automatic logic is_recall(op_t op);
    return (op.kind == OPK_MAINT) && (op.maint_op == MNT_SET_RECALL);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Tracker state
  // ==========================================================================

  logic        [NumTrackers-1:0]                valid_q;
  trk_state_e  [NumTrackers-1:0]                state_q;
  logic        [NumTrackers-1:0]                tail_q;
  logic        [NumTrackers-1:0]                pred_valid_q;
  logic        [NumTrackers-1:0][     TrkW-1:0] pred_q;
  logic        [NumTrackers-1:0]                succ_valid_q;
  logic        [NumTrackers-1:0][     TrkW-1:0] succ_q;
  logic        [NumTrackers-1:0][LineAddrW-1:0] line_q;
  logic        [NumTrackers-1:0][  SourceW-1:0] source_q;
  logic        [NumTrackers-1:0]                recall_q;
  payload_t    [  NumRsvTrk-1:0]                rsv_payload_q;
  logic        [  NumRsvTrk-1:0][    WbIdW-1:0] rsv_wb_id_q;
  logic        [NumTrackers-1:0]                masked_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] pending_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] missing_q;
  logic        [NumTrackers-1:0]                owner_valid_q;
  logic        [NumTrackers-1:0][   AgentW-1:0] owner_q;
  logic        [NumTrackers-1:0][ TimeoutW-1:0] timer_q;
  logic        [NumTrackers-1:0]                data_valid_q;
  logic        [NumTrackers-1:0]                data_dirty_q;
  logic        [NumTrackers-1:0]                data_poison_q;
  logic        [NumTrackers-1:0]                way_valid_q;
  logic        [NumTrackers-1:0]                victim_q;
  logic        [NumTrackers-1:0]                completed_q;
  logic        [NumTrackers-1:0][     SetW-1:0] set_q;
  logic        [NumTrackers-1:0][     WayW-1:0] way_q;
  resource_e   [NumTrackers-1:0]                park_res_q;
  logic        [NumTrackers-1:0]                seen_set_q;
  logic        [NumTrackers-1:0][          3:0] seen_res_q;
  logic        [NumTrackers-1:0]                tmo_err_q;
  logic        [NumTrackers-1:0][NumAgents-1:0] tmo_agents_q;
  logic        [NumTrackers-1:0]                tmo_fire_q;

  logic        [NumTrackers-1:0]                valid_d;
  trk_state_e  [NumTrackers-1:0]                state_d;
  logic        [NumTrackers-1:0]                tail_d;
  logic        [NumTrackers-1:0]                pred_valid_d;
  logic        [NumTrackers-1:0][     TrkW-1:0] pred_d;
  logic        [NumTrackers-1:0]                succ_valid_d;
  logic        [NumTrackers-1:0][     TrkW-1:0] succ_d;
  logic        [NumTrackers-1:0][NumAgents-1:0] pending_d;
  logic        [NumTrackers-1:0][NumAgents-1:0] missing_d;
  logic        [NumTrackers-1:0][ TimeoutW-1:0] timer_d;
  logic        [NumTrackers-1:0]                seen_set_d;
  logic        [NumTrackers-1:0][          3:0] seen_res_d;
  logic        [NumTrackers-1:0]                tmo_err_d;
  logic        [NumTrackers-1:0][NumAgents-1:0] tmo_agents_d;
  logic        [NumTrackers-1:0]                tmo_fire_d;
  logic        [NumTrackers-1:0]                tmo_reuse;

  logic                                         err_tmo_take;
  logic        [       TrkW-1:0]                err_tmo_id;
  logic        [  NumAgents-1:0]                err_tmo_agent;

  logic        [ NumSources-1:0][       TrkW:0] src_count_q;
  logic        [ NumSources-1:0][       TrkW:0] src_count_d;
  logic        [         TrkW:0]                live_q;
  logic        [  NumAgents-1:0]                fence_req_q;
  logic        [  NumAgents-1:0]                fence_req_d;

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
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker tells fill retires apart with it
  logic                                         upd_q_fill;
  /* verilator lint_on UNUSEDSIGNAL */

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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      upd_q_valid  <= 1'b0;
      vic_q_valid  <= 1'b0;
      fill_q_valid <= 1'b0;
    end else begin
      upd_q_valid  <= trk.upd_valid;
      vic_q_valid  <= trk.vic_valid;
      fill_q_valid <= trk.fill_done_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (trk.upd_valid) begin
      upd_q_id          <= trk.upd_id;
      upd_q_action      <= trk.upd_action;
      upd_q_resource    <= trk.upd_resource;
      upd_q_pending     <= trk.upd_pending;
      upd_q_owner_valid <= trk.upd_owner_valid;
      upd_q_owner       <= trk.upd_owner;
      upd_q_set         <= trk.upd_set;
      upd_q_way         <= trk.upd_way;
      upd_q_fill        <= trk.upd_fill;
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
  logic [NumTrackers-1:0][SetW-1:0] home_set;
  logic [NumTrackers-1:0][NumAgents-1:0] req_agent;
  logic upd_retire;

  assign fence_vec  = cfg.fence | trk.fence;
  assign upd_retire = upd_q_valid && (upd_q_action == TRK_RETIRE);

  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      line[i] = line_q[i];
      source[i] = source_q[i];
      home_set[i] = set_of({line_q[i], LineOffW'(0)}, Sets);
      head[i] = !pred_valid_q[i];
      requester[i] = (i < NumReqTrk);
      recall[i] = recall_q[i];
      waiting[i] = valid_q[i] && (state_q[i] == TS_WAIT_RSP);
      freeing[i]   = (upd_retire && (upd_q_id == TrkW'(i)))
                     || (fill_q_valid && (fill_q_id == TrkW'(i)));
      req_agent[i] = '0;
      if (requester[i] && (source[i] < SourceW'(NumAgents))) begin
        req_agent[i][source[i][AgentW-1:0]] = 1'b1;
      end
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
  logic            vic_head_freeing;
  logic            vic_succ_valid;
  logic [TrkW-1:0] vic_succ;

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

  // victim link, forwarded past a head that frees in the same cycle
  assign vic_head_freeing = freeing[head_id];
  assign vic_succ_valid = head_found && (!vic_head_freeing || succ_valid_q[head_id]);
  assign vic_succ = vic_head_freeing ? succ_q[head_id] : head_id;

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

  logic                         rsp_accept;
  logic       [       TrkW-1:0] rsp_id;
  logic       [  NumAgents-1:0] rsp_agent;
  logic                         rsp_data;
  logic                         rsp_dirty;
  logic                         rsp_poison;
  logic       [      LineW-1:0] rsp_line;
  logic       [   LineParW-1:0] rsp_parity;
  logic                         rsp_unexpected;
  err_event_t                   rsp_ev;
  logic       [NumTrackers-1:0] owner_valid;

  assign owner_valid = owner_valid_q;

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
      .trk_owner_valid(owner_valid),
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
  // Wake queue
  // ==========================================================================

  logic     [NumTrackers-1:0] cmpl_req;
  logic     [NumTrackers-1:0] replay_req;
  op_t      [NumTrackers-1:0] wake_ops;
  logic                       take;
  logic     [       TrkW-1:0] take_id;
  op_t                        wake_head;
  logic                       payload_we;
  logic                       payload_re;
  logic     [       TrkW-1:0] payload_raddr;
  payload_t                   payload_rdata;
  payload_t                   wake_payload;

  // The payload is left out here and joins the op after the wake register.
  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      cmpl_req[i]           = valid_q[i] && (state_q[i] == TS_CMPL_Q);
      replay_req[i]         = valid_q[i] && (state_q[i] == TS_REPLAY_Q);

      wake_ops[i]           = '0;
      wake_ops[i].line      = line_q[i];
      wake_ops[i].source    = source_q[i];
      wake_ops[i].trk       = TrkW'(i);
      wake_ops[i].trk_valid = 1'b1;
      wake_ops[i].way       = way_q[i];
      // A completion that parked on a resource replays as a completion,
      // because its answers are still needed to decide the line.
      if ((state_q[i] == TS_CMPL_Q) || completed_q[i]) begin
        wake_ops[i].kind                 = OPK_COMPLETE;
        wake_ops[i].rsp.timeout          = |missing_q[i];
        wake_ops[i].rsp.missing          = missing_q[i];
        wake_ops[i].rsp.data_valid       = data_valid_q[i];
        wake_ops[i].rsp.data_dirty       = data_dirty_q[i];
        wake_ops[i].rsp.data_poison      = data_poison_q[i];
        wake_ops[i].rsp.requester_fenced = |(req_agent[i] & fence_vec);
      end else begin
        wake_ops[i].kind = OPK_REPLAY;
        wake_ops[i].rsp  = '0;
      end
    end
  end

  eyd_trk_wake u_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmpl_req  (cmpl_req),
      .replay_req(replay_req),
      .trk_op    (wake_ops),
      .take      (take),
      .take_id   (take_id),
      .wake_valid(trk.wake_valid),
      .wake_ready(trk.wake_ready),
      .wake_op   (wake_head)
  );

  // ==========================================================================
  // Payload RAM
  // ==========================================================================

  // Requester trackers keep their payload in a RAM written at allocation.
  // It is read with the pick, so the data arrives with the wake register,
  // and read again each cycle that the op waits there, because the macro
  // output is only valid after a read. The reserved trackers are also
  // written by victims, which can meet an allocation in one cycle, so their
  // payload stays in flops.
  assign payload_we    = alloc_fire && (alloc_id < TrkW'(NumReqTrk));
  assign payload_re    = take || trk.wake_valid;
  assign payload_raddr = take ? take_id : wake_head.trk;

  eyd_ram_1r1w #(
      .Width       (PayloadW),
      .Depth       (NumTrackers),
      .MacroMinBits(1)
  ) u_payload_ram (
      .clk  (clk),
      .re   (payload_re),
      .raddr(payload_raddr),
      .rdata(payload_rdata),
      .we   (payload_we),
      .waddr(alloc_id),
      .wdata(payload_of(trk.alloc_op))
  );

  assign wake_payload = (wake_head.trk < TrkW'(NumReqTrk))
                        ? payload_rdata
                        : rsv_payload_q[RsvW'(wake_head.trk - TrkW'(NumReqTrk))];

  always_comb begin
    trk.wake_op               = wake_head;
    trk.wake_op.opcode        = wake_payload.opcode;
    trk.wake_op.tid           = wake_payload.tid;
    trk.wake_op.part          = wake_payload.part;
    trk.wake_op.has_data      = wake_payload.has_data;
    trk.wake_op.dma_write     = wake_payload.dma_write;
    trk.wake_op.dma_coherent  = wake_payload.dma_coherent;
    trk.wake_op.dma_port      = wake_payload.dma_port;
    trk.wake_op.dma_slot      = wake_payload.dma_slot;
    trk.wake_op.dma_full_mask = wake_payload.dma_full_mask;
    trk.wake_op.maint_op      = wake_payload.maint_op;
    trk.wake_op.poison        = wake_payload.poison;

    // only a victim tracker, always a reserved one, holds a writeback entry
    trk.wake_op.wb_id         = (wake_head.trk < TrkW'(NumReqTrk))
                                ? '0 : rsv_wb_id_q[RsvW'(wake_head.trk - TrkW'(NumReqTrk))];
  end

  // ==========================================================================
  // Events seen by every tracker
  // ==========================================================================

  logic            freed_set_a_valid;
  logic [SetW-1:0] freed_set_a;
  logic            freed_set_b_valid;
  logic [SetW-1:0] freed_set_b;
  logic [     3:0] res_event;
  logic            alloc_set_event;
  logic [SetW-1:0] alloc_set;

  assign freed_set_a_valid = upd_retire && valid_q[upd_q_id] && way_valid_q[upd_q_id];
  assign freed_set_a = set_q[upd_q_id];
  assign freed_set_b_valid = fill_q_valid && valid_q[fill_q_id] && way_valid_q[fill_q_id];
  assign freed_set_b = set_q[fill_q_id];

  // a new tracker still holds the old line, so compare its own set
  assign alloc_set = set_of({trk.alloc_op.line, LineOffW'(0)}, Sets);
  assign alloc_set_event = (freed_set_a_valid && (freed_set_a == alloc_set))
                           || (freed_set_b_valid && (freed_set_b == alloc_set));

  // indexed by resource_e, an output stall is simply retried
  assign res_event[RES_VICTIM_TRK] = |freeing[NumTrackers-1:NumReqTrk];
  assign res_event[RES_READ] = trk.read_free;
  assign res_event[RES_WB_ENTRY] = trk.wb_free;
  assign res_event[RES_OUTPUT] = 1'b1;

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
      set_event = (freed_set_a_valid && (freed_set_a == home_set[i]))
                  || (freed_set_b_valid && (freed_set_b == home_set[i]));

      // chain links
      if (pred_valid_q[i] && freeing[pred_q[i]]) begin
        if (vic_link && head_found && vic_head_freeing && (succ_q[head_id] == TrkW'(i))
            && (pred_q[i] == head_id)) begin
          pred_d[i] = vic_q_id;
        end else begin
          pred_valid_d[i] = 1'b0;
        end
      end
      if (vic_link && head_found && !vic_head_freeing && (head_id == TrkW'(i))) begin
        pred_valid_d[i] = 1'b1;
        pred_d[i]       = vic_q_id;
      end
      if (alloc_fire && alloc_tail && (tail_id == TrkW'(i))) begin
        succ_valid_d[i] = 1'b1;
        succ_d[i]       = alloc_id;
        tail_d[i]       = 1'b0;
      end

      // resource and set events while the op is in flight
      if (state_q[i] == TS_RUN) begin
        seen_set_d[i] = seen_set_q[i] || set_event;
        seen_res_d[i] = seen_res_q[i] | res_event;
      end

      // responses, fences and timeout
      if (waiting[i]) begin
        clear = (rsp_accept && (rsp_id == TrkW'(i))) ? rsp_agent : '0;
        still = pending_q[i] & ~clear & ~fence_vec;
        missing_d[i] = missing_q[i] | (pending_q[i] & fence_vec);
        pending_d[i] = still;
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

      // parked trackers
      if (valid_q[i] && (state_q[i] == TS_CHAIN) && !pred_valid_d[i]) state_d[i] = TS_REPLAY_Q;
      if (valid_q[i] && (state_q[i] == TS_PARK_SET) && set_event) state_d[i] = TS_REPLAY_Q;
      if (valid_q[i] && (state_q[i] == TS_PARK_RES) && res_event[park_res_q[i]]) begin
        state_d[i] = TS_REPLAY_Q;
      end

      // update from P
      if (upd_q_valid && (upd_q_id == TrkW'(i))) begin
        case (upd_q_action)
          TRK_WAIT_RSP: begin
            state_d[i]   = TS_WAIT_RSP;
            pending_d[i] = upd_q_pending;
            missing_d[i] = '0;
            timer_d[i]   = (cfg.fwd_timeout == '0) ? TimeoutW'(1) : cfg.fwd_timeout;
          end
          TRK_WAIT_FILL: state_d[i] = TS_WAIT_FIL;
          TRK_PARK_SET: begin
            state_d[i] = (seen_set_q[i] || set_event) ? TS_REPLAY_Q : TS_PARK_SET;
          end
          TRK_PARK_RES: begin
            state_d[i] = (seen_res_q[i][upd_q_resource] || res_event[upd_q_resource])
                         ? TS_REPLAY_Q : TS_PARK_RES;
          end
          TRK_PARK_HEAD: state_d[i] = pred_valid_d[i] ? TS_CHAIN : TS_REPLAY_Q;
          default: ;
        endcase
      end

      // taken into the wake register
      if (take && (take_id == TrkW'(i))) begin
        state_d[i]    = TS_RUN;
        seen_set_d[i] = set_event;
        seen_res_d[i] = res_event;
      end

      // victim tracker taken in P
      if (vic_q_valid && (vic_q_id == TrkW'(i))) begin
        valid_d[i]      = 1'b1;
        state_d[i]      = TS_WAIT_RSP;
        pred_valid_d[i] = 1'b0;
        succ_valid_d[i] = vic_link && (vic_succ_valid || (alloc_fire && alloc_behind_vic));
        succ_d[i]       = vic_succ_valid ? vic_succ : alloc_id;
        tail_d[i]       = !succ_valid_d[i];
        pending_d[i]    = vic_q_pending;
        missing_d[i]    = '0;
        timer_d[i]      = (cfg.fwd_timeout == '0) ? TimeoutW'(1) : cfg.fwd_timeout;
        tmo_err_d[i]    = 1'b0;
        tmo_reuse[i]    = 1'b1;
      end

      // new tracker at stage A
      if (alloc_fire && (alloc_id == TrkW'(i))) begin
        valid_d[i]      = 1'b1;
        state_d[i]      = trk.alloc_chained ? TS_CHAIN : TS_RUN;
        pred_valid_d[i] = trk.alloc_chained;
        pred_d[i]       = alloc_tail ? tail_id : vic_q_id;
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
    if (err_tmo_take && !tmo_reuse[err_tmo_id]) begin
      tmo_agents_d[err_tmo_id] = tmo_agents_q[err_tmo_id] & ~err_tmo_agent;
      if (tmo_agents_d[err_tmo_id] == '0) tmo_err_d[err_tmo_id] = 1'b0;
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
      seen_set_q   <= seen_set_d;
      seen_res_q   <= seen_res_d;
      tmo_err_q    <= tmo_err_d;
      tmo_fire_q   <= tmo_fire_d;
      fence_req_q  <= fence_req_d;

      for (int i = 0; i < NumTrackers; i++) begin
        if (alloc_fire && (alloc_id == TrkW'(i))) begin
          way_valid_q[i] <= 1'b0;
          victim_q[i]    <= 1'b0;
        end
        if (take && (take_id == TrkW'(i)) && (state_q[i] == TS_CMPL_Q)) completed_q[i] <= 1'b1;
        if ((alloc_fire && (alloc_id == TrkW'(i))) || (vic_q_valid && (vic_q_id == TrkW'(i)))
            || (upd_q_valid && (upd_q_id == TrkW'(i)) && (upd_q_action == TRK_WAIT_RSP))) begin
          completed_q[i] <= 1'b0;
        end
        if (upd_q_valid && (upd_q_id == TrkW'(i))
            && ((upd_q_action == TRK_WAIT_RSP) || (upd_q_action == TRK_WAIT_FILL))) begin
          way_valid_q[i] <= 1'b1;
        end
        if (vic_q_valid && (vic_q_id == TrkW'(i))) begin
          way_valid_q[i] <= 1'b1;
          victim_q[i]    <= 1'b1;
        end
      end
    end
  end

  // writeback entry of each reserved tracker, loaded at every allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_wb_id_q <= '0;
    end else begin
      for (int r = 0; r < NumRsvTrk; r++) begin
        if (alloc_fire && (alloc_id == TrkW'(NumReqTrk + r))) rsv_wb_id_q[r] <= trk.alloc_op.wb_id;
        if (vic_q_valid && (vic_q_id == TrkW'(NumReqTrk + r))) rsv_wb_id_q[r] <= vic_q_op.wb_id;
      end
    end
  end

  // pointers, stored request fields and collected data flags
  always_ff @(posedge clk) begin
    pred_q       <= pred_d;
    succ_q       <= succ_d;
    timer_q      <= timer_d;
    tmo_agents_q <= tmo_agents_d;

    for (int i = 0; i < NumTrackers; i++) begin
      if (alloc_fire && (alloc_id == TrkW'(i))) begin
        line_q[i]        <= trk.alloc_op.line;
        source_q[i]      <= trk.alloc_op.source;
        recall_q[i]      <= alloc_recall;
        way_q[i]         <= trk.alloc_op.way;
        masked_q[i]      <= (trk.alloc_op.kind == OPK_DMA) && trk.alloc_op.dma_write;
        owner_valid_q[i] <= 1'b0;
        if (i >= NumReqTrk) rsv_payload_q[i-NumReqTrk] <= payload_of(trk.alloc_op);
      end
      if (vic_q_valid && (vic_q_id == TrkW'(i))) begin
        line_q[i]        <= vic_q_op.line;
        source_q[i]      <= vic_q_op.source;
        recall_q[i]      <= is_recall(vic_q_op);
        masked_q[i]      <= 1'b0;
        if (i >= NumReqTrk) rsv_payload_q[i-NumReqTrk] <= payload_of(vic_q_op);
        owner_valid_q[i] <= vic_q_owner_valid;
        owner_q[i]       <= vic_q_owner;
        set_q[i]         <= vic_q_set;
        way_q[i]         <= vic_q_way;
        data_valid_q[i]  <= 1'b0;
        data_dirty_q[i]  <= 1'b0;
        data_poison_q[i] <= 1'b0;
      end
      if (upd_q_valid && (upd_q_id == TrkW'(i))) begin
        if (upd_q_action == TRK_WAIT_RSP) begin
          owner_valid_q[i] <= upd_q_owner_valid;
          owner_q[i]       <= upd_q_owner;
          data_valid_q[i]  <= 1'b0;
          data_dirty_q[i]  <= 1'b0;
          data_poison_q[i] <= 1'b0;
        end
        if ((upd_q_action == TRK_WAIT_RSP) || (upd_q_action == TRK_WAIT_FILL)) begin
          set_q[i] <= upd_q_set;
          way_q[i] <= upd_q_way;
        end
        if (upd_q_action == TRK_PARK_RES) park_res_q[i] <= upd_q_resource;
      end
      if (rsp_data && (rsp_id == TrkW'(i))) begin
        data_valid_q[i]  <= 1'b1;
        data_dirty_q[i]  <= rsp_dirty;
        data_poison_q[i] <= rsp_poison;
      end
    end
  end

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

  always_comb begin
    trk.busy_ways   = '0;
    trk.names_agent = '0;
    for (int i = 0; i < NumTrackers; i++) begin
      if (valid_q[i] && way_valid_q[i] && (set_q[i] == trk.busy_set)) begin
        trk.busy_ways[way_q[i]] = 1'b1;
      end
      if (valid_q[i]) trk.names_agent |= req_agent[i] | pending_q[i] | missing_q[i];
    end
    if (upd_q_valid && ((upd_q_action == TRK_WAIT_RSP) || (upd_q_action == TRK_WAIT_FILL))
        && (upd_q_set == trk.busy_set)) begin
      trk.busy_ways[upd_q_way] = 1'b1;
    end
    if (vic_q_valid && (vic_q_set == trk.busy_set)) trk.busy_ways[vic_q_way] = 1'b1;
    if (vic_q_valid) trk.names_agent |= vic_q_pending;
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
