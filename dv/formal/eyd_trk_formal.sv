// ============================================================================
// eyd_trk_formal.sv : tracker file ordering and progress harness
// ============================================================================

// The environment is built from free choice inputs, so every stimulus is
// legal by construction and the same harness serves the proof and the
// random simulation. Two agents (0 and 1) send requests to two lines.
module eyd_trk_formal
  import eyd_pkg::*;
#(
    parameter int unsigned              Slots     = 6,
    parameter int unsigned              AgeLimit  = 2,
    parameter int unsigned              ReadyGap  = 2,
    parameter int unsigned              PipeMin   = 2,
    parameter int unsigned              PipeMax   = 4,
    parameter int unsigned              FillMax   = 4,
    parameter int unsigned              ResMax    = 4,
    parameter int unsigned              Visits    = 3,
    parameter int unsigned              Timeout   = 4,
    parameter int unsigned              SendMax   = 2,
    parameter int unsigned              Budget    = 0,
    parameter bit                       Stray     = 1'b1,
    parameter bit                       Stalls    = 1'b1,
    parameter bit                       Victims   = 1'b1,
    parameter bit                       Fences    = 1'b1,
    parameter bit                       FenceHold = 1'b1,
    parameter bit                       Restart   = 1'b1,
    parameter bit                       MetCover  = 1'b0,
    parameter logic        [       5:0] Check     = 6'h1f,
    parameter logic        [       4:0] Assume    = '0,
    parameter logic        [SliceW-1:0] SliceId   = 2'd1
) (
    input logic clk,
    input logic rst_n,

    // request choice
    input logic new_valid,
    input logic new_source,
    input logic new_line,

    // stage P choice
    input logic       upd_go,
    input logic [2:0] upd_pick,
    input logic [1:0] upd_choice,
    input logic [1:0] pend_choice,
    input logic       owner_choice,
    input logic       res_choice,

    // victim choice
    input logic       vic_go,
    input logic [1:0] vic_pend_choice,
    input logic       vic_owner_choice,

    // fill choice
    input logic       fill_go,
    input logic [2:0] fill_pick,
    input logic       fill_restart,

    // response choice
    input logic            rsp_go,
    input logic            rsp_agent,
    input logic            rsp_is_data,
    input logic            rsp_stray,
    input logic [     2:0] rsp_pick,
    input logic [TrkW-1:0] rsp_stray_id,
    input logic            rsp_stray_line,

    // forward departure choice
    input logic       sent_go,
    input logic [2:0] sent_pick,

    // resources, fences and arbiter
    input logic       read_free,
    input logic       wb_free,
    input logic [1:0] fence_in,
    input logic [1:0] fence_off,
    input logic       wake_ready_in
);

  // ==========================================================================
  // Completion bound
  // ==========================================================================

  // The terms of the bound of doc/interface.rst (Completion Bound) for the
  // waits of this environment. Slots stands for the tracker count, because
  // no more trackers are live at once.
  localparam int unsigned PipeTo = Stalls ? PipeMax : PipeMin;
  localparam int unsigned TimeoutTo = (Timeout == 0) ? 1 : Timeout;
  localparam int unsigned SendTo = SendMax + 1;
  localparam int unsigned TimerTo = TimeoutTo + SendTo;
  localparam int unsigned QueueOps = Slots * (AgeLimit + 1) - 1;
  localparam int unsigned Queue = (QueueOps + 2) * (ReadyGap + 1) - 1;
  localparam int unsigned ToP = PipeTo + Slots - 1;
  localparam int unsigned FillTo = FillMax + Slots;
  localparam int unsigned BackTo = (TimerTo > ResMax ? TimerTo : ResMax) + 2 > FillTo + 2
                                   ? (TimerTo > ResMax ? TimerTo : ResMax) + 2 : FillTo + 2;
  localparam int unsigned Visit = BackTo + Queue + 1 + ToP;
  localparam int unsigned ReqTurn = Queue + ToP + (Visits - 1) * Visit + FillTo + 3;
  localparam int unsigned VicTurn = TimerTo + 2 * Queue + 2 * ToP + (Visits - 1) * Visit + 6;
  localparam int unsigned LifeBound = Slots * (ReqTurn + VicTurn);
  localparam int unsigned Bound = Queue + 3;
  localparam int unsigned ParkBound = ResMax + Queue + 2;

  // Turn limits of the life proof at two slots. A woken tracker has waited
  // at most WakeMax cycles since its last update, a visit from one update
  // to the next takes fewer than VisitMax cycles, and a turn of at most three
  // visits (one of them a fill restart) fewer than TurnMax.
  localparam int unsigned WakeMax = (Timeout + SendTo + Bound + 1 > ParkBound - 1)
                                    ? Timeout + SendTo + Bound + 1 : ParkBound - 1;
  localparam int unsigned VisitMax = WakeMax + ToP + 2;
  localparam int unsigned TurnMax = 3 * VisitMax;

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned WaitW = $clog2(Bound + ParkBound + 2);
  localparam int unsigned LifeW = $clog2(LifeBound + 2);
  localparam int unsigned EnvW = $clog2(PipeMax + FillMax + ResMax + Slots + 2);
  localparam int unsigned RspW = $clog2(Timeout + SendTo + Bound + 4);
  localparam int unsigned HoldW = $clog2(SendMax + 2);

  localparam logic [LineAddrW-1:0] LineA = LineAddrW'(34'h0_1234_5678);
  localparam logic [LineAddrW-1:0] LineB = LineAddrW'(34'h0_1234_5679);

  typedef enum logic [2:0] {
    SL_CHAIN = 3'd0,
    SL_PIPE  = 3'd1,
    SL_RSP   = 3'd2,
    SL_FILL  = 3'd3,
    SL_PARK  = 3'd4
  } slot_state_e;

  // ==========================================================================
  // Tracker file
  // ==========================================================================

  eyd_trk_if trk (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  cfg_t     cfg;
  err_inc_t err_count;
  logic     err_lost;

  always_comb begin
    cfg             = '0;
    cfg.fwd_timeout = TimeoutW'(Timeout);
    for (int s = 0; s < NumSources; s++) cfg.quota[s] = (TrkW + 1)'(QuotaReset);
  end

  eyd_trk_file #(
      .Sets   (SetsFull),
      .SliceId(SliceId)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .trk      (trk.trk),
      .err      (err.src),
      .err_count(err_count),
      .err_lost (err_lost)
  );

  assign err.ready = 1'b1;

  // ==========================================================================
  // Shadow of the live trackers
  // ==========================================================================

  logic        [Slots-1:0]            used_q;
  logic        [Slots-1:0][ TrkW-1:0] id_q;
  logic        [Slots-1:0]            line_q;
  logic        [Slots-1:0]            victim_q;
  slot_state_e [Slots-1:0]            state_q;
  logic        [Slots-1:0]            complete_q;
  logic        [Slots-1:0]            way_q;
  logic        [Slots-1:0][ EnvW-1:0] env_q;
  logic        [Slots-1:0][      1:0] pend_q;
  logic        [Slots-1:0]            owner_valid_q;
  logic        [Slots-1:0]            owner_q;
  logic        [Slots-1:0][Slots-1:0] older_q;
  logic        [Slots-1:0][WaitW-1:0] wait_q;
  logic        [Slots-1:0][ RspW-1:0] rsp_age_q;
  logic        [Slots-1:0]            sent_q;
  logic        [Slots-1:0][HoldW-1:0] hold_q;
  logic        [Slots-1:0][      1:0] visits_q;
  logic        [Slots-1:0][LifeW-1:0] life_q;
  logic        [Slots-1:0][LifeW-1:0] turn_q;
  logic        [Slots-1:0][LifeW-1:0] since_q;
  logic        [      1:0]            evicted_q;
  logic        [      1:0]            fence_q;
  logic        [      1:0]            named_q;
  logic        [      1:0]            fence_now;
  logic        [WaitW-1:0]            gap_q;
  logic        [      7:0]            allocs_q;

  function automatic logic [LineAddrW-1:0] line_of(logic which);
    return which ? LineB : LineA;
  endfunction

  // ==========================================================================
  // Arbiter side
  // ==========================================================================

  logic             free_found;
  logic [SlotW-1:0] free_slot;
  logic             free_two;
  logic [SlotW-1:0] vic_slot;
  logic             wake_fire;
  logic             alloc_fire;
  logic             alloc_take;
  logic             budget_ok;
  op_t              new_op;

  // requests take the lowest free slot, victims the highest
  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    free_two   = 1'b0;
    vic_slot   = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!used_q[s]) begin
        free_two   = free_found;
        free_found = 1'b1;
        free_slot  = SlotW'(s);
      end
    end
    for (int s = 0; s < Slots; s++) begin
      if (!used_q[s]) vic_slot = SlotW'(s);
    end
  end

  // a request budget keeps the proof small, zero means no limit
  assign budget_ok      = (Budget == 0) || (allocs_q < 8'(Budget));

  // the arbiter grants one class per cycle, so a request never meets a wake
  assign trk.wake_ready = wake_ready_in || (gap_q == WaitW'(ReadyGap));
  assign wake_fire      = trk.wake_valid && trk.wake_ready;

  always_comb begin
    new_op           = '0;
    new_op.kind      = OPK_REQ;
    new_op.opcode    = OP_GETM;
    new_op.source    = SourceW'(new_source);
    new_op.tid       = TagIdW'({new_line, new_source});
    new_op.line      = line_of(new_line);
    new_op.trk_valid = 1'b0;
  end

  assign trk.alloc_valid    = rst_n && new_valid && free_found && !wake_fire && budget_ok;
  assign trk.alloc_reserved = 1'b0;
  assign trk.alloc_op       = new_op;
  assign trk.alloc_data     = '0;
  assign trk.alloc_parity   = '0;
  assign trk.alloc_mask     = '0;

  assign alloc_fire         = trk.alloc_valid && trk.alloc_ready;
  assign alloc_take         = alloc_fire && !trk.alloc_duplicate;

  // ==========================================================================
  // Stage P
  // ==========================================================================

  // An op may wait at P from PipeMin cycles after its wake or allocation. At
  // PipeMax cycles P must take it, the longest waiting first, so each op
  // reaches P within PipeMax + Slots - 1 cycles.
  logic [Slots-1:0] at_p;
  logic [Slots-1:0] must_p;
  logic [SlotW-1:0] p_slot;
  logic             p_due;
  logic             p_forced;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      at_p[s]   = used_q[s] && (state_q[s] == SL_PIPE) && (env_q[s] >= EnvW'(PipeMin));
      must_p[s] = at_p[s] && (!Stalls || (env_q[s] >= EnvW'(PipeMax)));
    end
    p_slot   = '0;
    p_forced = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (must_p[s] && (!p_forced || (env_q[s] > env_q[p_slot]))) begin
        p_slot   = SlotW'(s);
        p_forced = 1'b1;
      end
    end
    p_due = p_forced;
    if (!p_forced && Stalls && upd_go && (upd_pick < 3'(Slots)) && at_p[SlotW'(upd_pick)]) begin
      p_slot = SlotW'(upd_pick);
      p_due  = 1'b1;
    end
  end

  // A fill op whose own way became unreadable restarts its tracker. It takes
  // the update port only in a cycle without an op at P.
  logic             fill_restart_fire;
  logic [SlotW-1:0] fill_slot;
  logic             fill_due;
  logic [SlotW-1:0] upd_slot;
  logic             upd_due;

  assign upd_slot = p_due ? p_slot : fill_slot;
  assign upd_due  = p_due || fill_restart_fire;

  logic [1:0] upd_pend;
  logic       upd_owner;
  logic       upd_last;
  logic       upd_head;

  // P never names a fenced agent, and an op whose agents are all fenced
  // retires at once
  assign upd_pend = ((pend_choice == 2'b00) ? 2'b11 : pend_choice) & ~(FenceHold ? fence_q : 2'b00);
  assign upd_owner = (upd_pend == 2'b11) ? res_choice : upd_pend[1];
  assign upd_last = (visits_q[upd_slot] >= 2'(Visits - 1));

  // a live victim on the line of a request turns the request back behind it
  assign trk.vic_query_line = line_of(line_q[upd_slot]);
  assign trk.vic_query_trk = id_q[upd_slot];
  assign trk.vic_query_trk_valid = 1'b1;
  assign upd_head = p_due && !complete_q[upd_slot] && trk.vic_query_hit;

  assign trk.upd_valid = rst_n && upd_due;
  assign trk.upd_id = id_q[upd_slot];

  always_comb begin
    trk.upd_action      = TRK_RETIRE;
    trk.upd_resource    = res_choice ? RES_WB_ENTRY : RES_READ;
    trk.upd_pending     = '0;
    trk.upd_owner_valid = 1'b0;
    trk.upd_owner       = '0;
    // A restart here always found the recall queue full, so it names no
    // resource and runs again at once.
    if (!p_due) begin
      trk.upd_action   = TRK_RESTART;
      trk.upd_resource = RES_NONE;
    end else if (upd_head) begin
      trk.upd_action = TRK_PARK_HEAD;
    end else if (upd_last) begin
      trk.upd_action = TRK_RETIRE;
    end else if (complete_q[upd_slot]) begin
      if (Restart && (upd_choice == 2'd2) && !victim_q[upd_slot]) begin
        trk.upd_action   = TRK_RESTART;
        trk.upd_resource = RES_NONE;
      end else begin
        trk.upd_action = upd_choice[0] ? TRK_PARK_RES : TRK_RETIRE;
      end
    end else begin
      case (upd_choice)
        2'd1:
        if (upd_pend != '0) begin
          trk.upd_action      = TRK_WAIT_RSP;
          trk.upd_pending     = NumAgents'(upd_pend);
          trk.upd_owner_valid = owner_choice;
          trk.upd_owner       = AgentW'(upd_owner);
        end
        2'd2:    trk.upd_action = TRK_WAIT_FILL;
        2'd3:    trk.upd_action = TRK_PARK_RES;
        default: trk.upd_action = TRK_RETIRE;
      endcase
    end
  end

  assign trk.upd_set     = SetW'(line_of(line_q[upd_slot]));
  assign trk.upd_way     = WayW'(upd_slot);
  assign trk.busy_set    = '0;
  assign trk.lb_rd_valid = 1'b0;
  assign trk.lb_rd_id    = '0;

  // ==========================================================================
  // Victims
  // ==========================================================================

  // A miss in P on one line may evict the other. The evicted line holds no
  // way of a live tracker, and it is not evicted again before a request
  // of its own has filled it. A P op sends one forward at most, so the
  // victim comes with a wait for the fill and never with a wait for
  // answers.
  logic       vic_line;
  logic       vic_busy;
  logic       vic_fire;
  logic [1:0] vic_pend;

  assign vic_line = !line_q[upd_slot];
  assign vic_pend = ((vic_pend_choice == 2'b00) ? 2'b11 : vic_pend_choice)
                    & ~(FenceHold ? fence_q : 2'b00);

  always_comb begin
    vic_busy = evicted_q[vic_line];
    for (int s = 0; s < Slots; s++) begin
      if (used_q[s] && (line_q[s] == vic_line) && way_q[s]) vic_busy = 1'b1;
    end
  end

  assign vic_fire = Victims && p_due && trk.upd_valid && !upd_head && !complete_q[upd_slot]
                    && (trk.upd_action == TRK_WAIT_FILL)
                    && vic_go && !vic_busy && trk.vic_avail && free_two && budget_ok
                    && (vic_pend != '0);

  always_comb begin
    trk.vic_valid        = vic_fire;
    trk.vic_op           = '0;
    trk.vic_op.kind      = OPK_COMPLETE;
    trk.vic_op.trk       = trk.vic_id;
    trk.vic_op.trk_valid = 1'b1;
    trk.vic_op.opcode    = vic_owner_choice ? OP_FWD_GETM : OP_INV;
    trk.vic_op.source    = SourceNone;
    trk.vic_op.line      = line_of(vic_line);
    trk.vic_pending      = NumAgents'(vic_pend);
    trk.vic_owner_valid  = vic_owner_choice;
    trk.vic_owner        = AgentW'(vic_pend[1] && !vic_pend[0]);
    trk.vic_set          = SetW'(line_of(vic_line));
    trk.vic_way          = WayW'(Slots);
  end

  // ==========================================================================
  // Fill path and resources
  // ==========================================================================

  logic [Slots-1:0] must_fill;
  logic             res_due;
  logic             fill_fire;
  logic [Slots-1:0] retiring;

  always_comb begin
    res_due = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      must_fill[s] = used_q[s] && (state_q[s] == SL_FILL) && (env_q[s] >= EnvW'(FillMax));
      if (used_q[s] && (state_q[s] == SL_PARK) && (env_q[s] >= EnvW'(ResMax))) res_due = 1'b1;
    end
    // forced fills first, the longest waiting first
    fill_slot = '0;
    fill_due  = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (must_fill[s] && (!fill_due || (env_q[s] > env_q[fill_slot]))) begin
        fill_slot = SlotW'(s);
        fill_due  = 1'b1;
      end
    end
    if (!fill_due && fill_go && (fill_pick < 3'(Slots)) && used_q[SlotW'(fill_pick)]
        && (state_q[SlotW'(fill_pick)] == SL_FILL)) begin
      fill_slot = SlotW'(fill_pick);
      fill_due  = 1'b1;
    end
  end

  assign fill_restart_fire   = Restart && rst_n && fill_due && fill_restart && !p_due;

  assign trk.fill_done_valid = rst_n && fill_due && !fill_restart_fire;
  assign trk.fill_done_id    = id_q[fill_slot];
  assign fill_fire           = trk.fill_done_valid;

  assign trk.read_free       = rst_n && (read_free || res_due);
  assign trk.wb_free         = rst_n && (wb_free || res_due);
  assign trk.fence           = NumAgents'(fence_now);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      retiring[s] = (trk.upd_valid && (upd_slot == SlotW'(s)) && (trk.upd_action == TRK_RETIRE))
                    || (fill_fire && (fill_slot == SlotW'(s)));
    end
  end

  // ==========================================================================
  // Forward departure
  // ==========================================================================

  // The forward, Inv or Inv-Set of a wait for answers leaves the slice from
  // the cycle after its update or victim on, and at the latest SendMax
  // cycles later, one per cycle, the longest held first.
  logic [Slots-1:0] held;
  logic [Slots-1:0] must_send;
  logic [SlotW-1:0] send_slot;
  logic             send_due;
  logic             send_fire;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      held[s]      = used_q[s] && (state_q[s] == SL_RSP) && !sent_q[s];
      must_send[s] = held[s] && (hold_q[s] >= HoldW'(SendMax));
    end
    send_slot = '0;
    send_due  = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      if (must_send[s] && (!send_due || (hold_q[s] > hold_q[send_slot]))) begin
        send_slot = SlotW'(s);
        send_due  = 1'b1;
      end
    end
    if (!send_due && sent_go && (sent_pick < 3'(Slots)) && held[SlotW'(sent_pick)]) begin
      send_slot = SlotW'(sent_pick);
      send_due  = 1'b1;
    end
  end

  assign send_fire          = rst_n && send_due;
  assign trk.fwd_sent_valid = send_fire;
  assign trk.fwd_sent_trk   = id_q[send_slot];

  // ==========================================================================
  // Fences
  // ==========================================================================

  // A held fence is set at any time and released only once no tracker, and
  // no update on its way into one, names the agent. Without FenceHold the
  // fences are free every cycle, which the ordering proofs allow, but the
  // shadow then clears a pending agent that the file still waits for.
  assign fence_now          = !Fences ? 2'b00 : (FenceHold ? fence_q : fence_in);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fence_q <= '0;
      named_q <= '0;
    end else begin
      named_q <= ((trk.upd_valid && (trk.upd_action == TRK_WAIT_RSP)) ? upd_pend : 2'b00)
                 | (vic_fire ? vic_pend : 2'b00);
      if (Fences) begin
        fence_q <= (fence_q | fence_in) & ~(fence_off & ~trk.names_agent[1:0] & ~named_q);
      end
    end
  end

  // ==========================================================================
  // Agent responses
  // ==========================================================================

  logic [ TrkW-1:0] rsp_id;
  logic             rsp_line;
  logic [SlotW-1:0] rsp_slot;
  logic [Slots-1:0] rsp_match;

  assign rsp_slot = (rsp_pick < 3'(Slots)) ? SlotW'(rsp_pick) : '0;
  assign rsp_id   = (Stray && rsp_stray) ? rsp_stray_id : id_q[rsp_slot];
  assign rsp_line = (Stray && rsp_stray) ? rsp_stray_line : line_q[rsp_slot];

  always_comb begin
    trk.rsp_valid        = rst_n && rsp_go;
    trk.rsp_msg          = '0;
    trk.rsp_msg.opcode   = rsp_is_data ? OP_DATA : OP_INV_ACK;
    trk.rsp_msg.source   = SourceW'(rsp_agent);
    trk.rsp_msg.tid      = {SliceId, rsp_id};
    trk.rsp_msg.addr     = {line_of(rsp_line), LineOffW'(0)};
    trk.rsp_msg.has_data = rsp_is_data;
  end

  // An Inv-Ack clears its sender, Data only the named owner. Anything else
  // is unexpected and must leave the tracker as it was.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      rsp_match[s] = trk.rsp_valid && used_q[s] && (state_q[s] == SL_RSP)
                     && (id_q[s] == rsp_id) && (line_q[s] == rsp_line) && pend_q[s][rsp_agent]
                     && (!rsp_is_data || (owner_valid_q[s] && (owner_q[s] == rsp_agent)));
    end
  end

  // ==========================================================================
  // Shadow update
  // ==========================================================================

  logic [Slots-1:0] wake_hit;
  logic [Slots-1:0] chain_ready;
  logic [Slots-1:0] cmpl_ready;
  logic [Slots-1:0] park_ready;
  logic [Slots-1:0] live_now;
  logic [Slots-1:0] at_head;
  logic             vic_take;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      at_head[s]     = (older_q[s] & used_q) == '0;
      wake_hit[s]    = wake_fire && used_q[s] && (id_q[s] == trk.wake_op.trk);
      chain_ready[s] = used_q[s] && (state_q[s] == SL_CHAIN) && ((older_q[s] & used_q) == '0);
      cmpl_ready[s]  = used_q[s] && (state_q[s] == SL_RSP) && sent_q[s] && (pend_q[s] == '0);
      park_ready[s]  = used_q[s] && (state_q[s] == SL_PARK);
      live_now[s]    = used_q[s] && !retiring[s];
    end
  end

  assign vic_take = vic_fire;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q    <= '0;
      evicted_q <= '0;
      gap_q     <= '0;
      allocs_q  <= '0;
    end else begin
      gap_q <= (trk.wake_valid && !trk.wake_ready) ? gap_q + 1'b1 : '0;
      if (allocs_q != '1) allocs_q <= allocs_q + 8'(alloc_take) + 8'(vic_take);

      for (int s = 0; s < Slots; s++) begin
        if (used_q[s] && (env_q[s] != '1)) env_q[s] <= env_q[s] + 1'b1;
        if (used_q[s] && (life_q[s] != '1)) life_q[s] <= life_q[s] + 1'b1;

        // turn and visit clocks of the life proof, stopped behind an older tracker
        if (used_q[s] && at_head[s] && (turn_q[s] != '1)) turn_q[s] <= turn_q[s] + 1'b1;
        if (used_q[s] && at_head[s] && (since_q[s] != '1)) since_q[s] <= since_q[s] + 1'b1;
        if (used_q[s] && (state_q[s] == SL_RSP) && (rsp_age_q[s] != '1)) begin
          rsp_age_q[s] <= rsp_age_q[s] + 1'b1;
        end
        if (held[s] && (hold_q[s] != '1)) hold_q[s] <= hold_q[s] + 1'b1;
        if (send_fire && (send_slot == SlotW'(s))) sent_q[s] <= 1'b1;

        wait_q[s] <= (chain_ready[s] || cmpl_ready[s] || park_ready[s]) ? wait_q[s] + 1'b1 : '0;

        pend_q[s] <= pend_q[s] & ~fence_now;
        if (rsp_match[s]) pend_q[s][rsp_agent] <= 1'b0;

        if (wake_hit[s]) begin
          state_q[s]    <= SL_PIPE;
          complete_q[s] <= (trk.wake_op.kind == OPK_COMPLETE);
          env_q[s]      <= '0;
        end

        if (trk.upd_valid && (upd_slot == SlotW'(s))) begin
          env_q[s]   <= '0;
          since_q[s] <= '0;
          if (!upd_head) visits_q[s] <= visits_q[s] + 1'b1;
          case (trk.upd_action)
            TRK_WAIT_RSP: begin
              state_q[s]       <= SL_RSP;
              way_q[s]         <= 1'b1;
              pend_q[s]        <= upd_pend;
              owner_valid_q[s] <= trk.upd_owner_valid;
              owner_q[s]       <= upd_owner;
              rsp_age_q[s]     <= '0;
              sent_q[s]        <= 1'b0;
              hold_q[s]        <= '0;
            end
            TRK_WAIT_FILL: begin
              state_q[s] <= SL_FILL;
              way_q[s]   <= 1'b1;
            end
            TRK_PARK_RES:  state_q[s] <= SL_PARK;
            TRK_PARK_HEAD: state_q[s] <= SL_CHAIN;
            TRK_RESTART: begin
              state_q[s]    <= SL_PARK;
              complete_q[s] <= 1'b0;
              way_q[s]      <= 1'b0;
            end
            default:       ;
          endcase
        end

        if (retiring[s]) begin
          used_q[s] <= 1'b0;
          if (way_q[s] && !victim_q[s]) evicted_q[line_q[s]] <= 1'b0;
        end
        older_q[s] <= older_q[s] & ~retiring;

        // a victim heads its line, older than every tracker already there
        if (vic_take && live_now[s] && (line_q[s] == vic_line)) older_q[s][vic_slot] <= 1'b1;
      end

      if (alloc_take) begin
        used_q[free_slot]     <= 1'b1;
        id_q[free_slot]       <= trk.alloc_id;
        line_q[free_slot]     <= new_line;
        victim_q[free_slot]   <= 1'b0;
        state_q[free_slot]    <= trk.alloc_chained ? SL_CHAIN : SL_PIPE;
        complete_q[free_slot] <= 1'b0;
        way_q[free_slot]      <= 1'b0;
        env_q[free_slot]      <= '0;
        pend_q[free_slot]     <= '0;
        wait_q[free_slot]     <= '0;
        visits_q[free_slot]   <= '0;
        life_q[free_slot]     <= '0;
        turn_q[free_slot]     <= '0;
        since_q[free_slot]    <= '0;
        rsp_age_q[free_slot]  <= '0;
        sent_q[free_slot]     <= 1'b0;
        hold_q[free_slot]     <= '0;
        for (int s = 0; s < Slots; s++) begin
          older_q[free_slot][s] <= live_now[s] && (line_q[s] == new_line);
        end
        if (vic_take && (new_line == vic_line)) older_q[free_slot][vic_slot] <= 1'b1;
      end

      if (vic_take) begin
        evicted_q[vic_line]     <= 1'b1;
        used_q[vic_slot]        <= 1'b1;
        id_q[vic_slot]          <= trk.vic_id;
        line_q[vic_slot]        <= vic_line;
        victim_q[vic_slot]      <= 1'b1;
        state_q[vic_slot]       <= SL_RSP;
        complete_q[vic_slot]    <= 1'b0;
        way_q[vic_slot]         <= 1'b1;
        env_q[vic_slot]         <= '0;
        pend_q[vic_slot]        <= vic_pend;
        owner_valid_q[vic_slot] <= trk.vic_owner_valid;
        owner_q[vic_slot]       <= trk.vic_owner[0];
        older_q[vic_slot]       <= '0;
        wait_q[vic_slot]        <= '0;
        visits_q[vic_slot]      <= '0;
        life_q[vic_slot]        <= '0;
        turn_q[vic_slot]        <= '0;
        since_q[vic_slot]       <= '0;
        rsp_age_q[vic_slot]     <= '0;
        sent_q[vic_slot]        <= 1'b0;
        hold_q[vic_slot]        <= '0;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [Slots-1:0] chain_wake;
  logic [Slots-1:0] cmpl_wake;
  logic [Slots-1:0] tmo_wake;
  logic [Slots-1:0] met_victim_q;
  logic [Slots-1:0] met_timeout_q;
  logic [Slots-1:0] met_replay_q;
  logic [Slots-1:0] met_all;
  logic [Slots-1:0] older_live;
  logic [Slots-1:0] older_req_live;
  logic             same_line_live;
  logic             alloc_id_live;
  logic             vic_id_live;
  logic             wake_known;

  always_comb begin
    same_line_live = 1'b0;
    alloc_id_live  = 1'b0;
    vic_id_live    = 1'b0;
    wake_known     = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      older_live[s] = (older_q[s] & used_q & ~retiring) != '0;
      older_req_live[s] = (older_q[s] & used_q & ~retiring & ~victim_q) != '0;
      chain_wake[s] = wake_hit[s] && (state_q[s] == SL_CHAIN) && (trk.wake_op.kind == OPK_REPLAY);
      cmpl_wake[s] = wake_hit[s] && (trk.wake_op.kind == OPK_COMPLETE);
      tmo_wake[s] = cmpl_wake[s] && (state_q[s] == SL_RSP) && (pend_q[s] != '0);
      if (live_now[s] && (line_q[s] == new_line)) same_line_live = 1'b1;
      if (live_now[s] && (id_q[s] == trk.alloc_id)) alloc_id_live = 1'b1;
      if (used_q[s] && (id_q[s] == trk.vic_id)) vic_id_live = 1'b1;
      if (wake_hit[s] && trk.wake_op.trk_valid && (state_q[s] == SL_CHAIN)
          && (trk.wake_op.kind == OPK_REPLAY))
        wake_known = 1'b1;
      if (wake_hit[s] && trk.wake_op.trk_valid && (state_q[s] == SL_PARK)
          && (trk.wake_op.kind == (complete_q[s] ? OPK_COMPLETE : OPK_REPLAY)))
        wake_known = 1'b1;
      if (wake_hit[s] && trk.wake_op.trk_valid && (state_q[s] == SL_RSP) && sent_q[s]
          && (trk.wake_op.kind == OPK_COMPLETE))
        wake_known = 1'b1;
    end
  end

  // A live request that has met a victim, a timeout and its own chain
  // replay on its line shows that a run reaches the cases that matter.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      met_victim_q  <= '0;
      met_timeout_q <= '0;
      met_replay_q  <= '0;
    end else begin
      for (int s = 0; s < Slots; s++) begin
        for (int t = 0; t < Slots; t++) begin
          if (used_q[t] && victim_q[t] && (line_q[t] == line_q[s])) met_victim_q[s] <= 1'b1;
          if (tmo_wake[t] && (line_q[t] == line_q[s])) met_timeout_q[s] <= 1'b1;
        end
        if (chain_wake[s]) met_replay_q[s] <= 1'b1;
      end
      if (alloc_take) begin
        met_victim_q[free_slot]  <= 1'b0;
        met_timeout_q[free_slot] <= 1'b0;
        met_replay_q[free_slot]  <= 1'b0;
      end
    end
  end

  assign met_all = used_q & ~victim_q & met_victim_q & met_timeout_q & met_replay_q;

  // ==========================================================================
  // Turn invariants of the life proof
  // ==========================================================================

  // With two slots no victim fits, so a tracker waits behind at most one
  // older request, which heads its line. The turn clock counts from the
  // head, the visit clock from the last update, and each state bounds the
  // visit clock by the wait that group 2 or 3 bounds. Together they make
  // the life bound inductive.
  if (Check[5] && ((Slots != 2) || (Visits != 2))) begin : g_turn_size
    $error("eyd_trk_formal: the turn invariants hold at two slots and two visits only");
  end

  logic [Slots-1:0] turn_slots_ok;
  logic [Slots-1:0] turn_behind_ok;
  logic [Slots-1:0] turn_count_ok;
  logic [Slots-1:0] turn_state_ok;
  logic             turn_file_ok;
  logic             turn_ok;

  // the tracker file holds no victim, so no request is parked at the head
  assign turn_file_ok = !dut.vic_q_valid && ((dut.valid_q & dut.victim_q) == '0);

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      turn_slots_ok[s]  = 1'b1;
      turn_behind_ok[s] = 1'b1;
      turn_count_ok[s]  = 1'b1;
      turn_state_ok[s]  = 1'b1;
      if (used_q[s]) begin
        // slot bookkeeping
        turn_slots_ok[s] = !victim_q[s] && !older_q[s][s] && ((older_q[s] & ~used_q) == '0);
        for (int t = 0; t < Slots; t++) begin
          if ((t != s) && used_q[t]) begin
            if (id_q[s] == id_q[t]) turn_slots_ok[s] = 1'b0;
            if ((state_q[s] == state_q[t]) && (state_q[s] inside {SL_PIPE, SL_FILL})
                && (env_q[s] == env_q[t]))
              turn_slots_ok[s] = 1'b0;
          end
        end

        // behind an older tracker that heads the line
        if (!at_head[s]) begin
          turn_behind_ok[s] = (state_q[s] == SL_CHAIN) && (visits_q[s] == '0)
                              && (turn_q[s] == '0) && (since_q[s] == '0);
          for (int t = 0; t < Slots; t++) begin
            if (older_q[s][t] && used_q[t]
                && ((line_q[t] != line_q[s]) || !at_head[t] || (life_q[s] >= turn_q[t])))
              turn_behind_ok[s] = 1'b0;
          end
        end else begin
          // turn and life against the visits made
          turn_count_ok[s] = (visits_q[s] <= 2'd2)
                             && (32'(turn_q[s]) <= 32'(visits_q[s]) * VisitMax + 32'(since_q[s]))
                             && (32'(life_q[s]) <= TurnMax + 32'(turn_q[s]));

          // visit clock against the wait of each state
          case (state_q[s])
            SL_CHAIN: turn_state_ok[s] = (visits_q[s] == '0) && (32'(since_q[s]) == 32'(wait_q[s]));
            SL_PIPE:
            turn_state_ok[s] = (32'(env_q[s]) <= ToP)
                               && (32'(since_q[s]) <= WakeMax + 1 + 32'(env_q[s]));
            SL_RSP:
            turn_state_ok[s] = (visits_q[s] == 2'd1) && (32'(since_q[s]) == 32'(rsp_age_q[s]));
            SL_FILL:
            turn_state_ok[s] = (visits_q[s] == 2'd1) && (32'(since_q[s]) == 32'(env_q[s]))
                               && (32'(env_q[s]) < FillMax + Slots);
            SL_PARK: turn_state_ok[s] = (visits_q[s] != '0) && (32'(since_q[s]) == 32'(wait_q[s]));
            default: turn_state_ok[s] = 1'b0;
          endcase
        end
      end
    end
    turn_ok = &(turn_slots_ok & turn_behind_ok & turn_count_ok & turn_state_ok) && turn_file_ok;
  end

`ifdef FORMAL

  // one reset cycle, then none
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
  end

  // Check selects the groups asserted in one run: order, naming, wake
  // bound, response bound, tracker life and the turn invariants. Each group
  // is one assertion, which pdr closes faster than one per slot. Assume
  // takes groups proved elsewhere as assumptions of the life proof.
  logic order_ok;
  logic name_ok;
  logic wake_ok;
  logic rsp_ok;
  logic life_ok;

  always_comb begin
    order_ok = !alloc_take || trk.alloc_chained || !same_line_live;
    name_ok  = (!wake_fire || wake_known) && (!alloc_take || !alloc_id_live)
               && (!vic_take || !vic_id_live);
    wake_ok = 1'b1;
    rsp_ok = 1'b1;
    life_ok = 1'b1;
    for (int s = 0; s < Slots; s++) begin
      if (retiring[s] && older_live[s]) order_ok = 1'b0;
      if (wake_hit[s] && (state_q[s] == SL_CHAIN) && older_req_live[s]) order_ok = 1'b0;
      if (chain_ready[s] && (wait_q[s] >= WaitW'(Bound))) wake_ok = 1'b0;
      if (cmpl_ready[s] && (wait_q[s] >= WaitW'(Bound))) wake_ok = 1'b0;
      if (park_ready[s] && (wait_q[s] >= WaitW'(ParkBound))) wake_ok = 1'b0;
      if (tmo_wake[s] && (rsp_age_q[s] < RspW'(Timeout) + RspW'(hold_q[s]))) rsp_ok = 1'b0;
      if (used_q[s] && (state_q[s] == SL_RSP)
          && (rsp_age_q[s] >= RspW'(Timeout + SendTo + Bound + 2))) begin
        rsp_ok = 1'b0;
      end
      if (used_q[s] && (life_q[s] >= LifeW'(LifeBound))) life_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      if (Check[0]) assert (order_ok);
      if (Check[1]) assert (name_ok);
      if (Check[2]) assert (wake_ok);
      if (Check[3]) assert (rsp_ok);
      if (Check[4]) assert (life_ok);
      if (Check[5]) assert (turn_ok);
      if (Assume[0]) assume (order_ok);
      if (Assume[1]) assume (name_ok);
      if (Assume[2]) assume (wake_ok);
      if (Assume[3]) assume (rsp_ok);

      // reachability
      cover (|chain_wake);
      cover (|cmpl_wake);
      cover (|tmo_wake);
      cover (trk.upd_valid && (trk.upd_action == TRK_PARK_HEAD));
      cover (|(retiring & victim_q));
      if (Restart) cover (trk.upd_valid && (trk.upd_action == TRK_RESTART) && !p_due);
      if (Restart) cover (trk.upd_valid && (trk.upd_action == TRK_RESTART) && p_due);
      if (MetCover) cover (|met_all);
    end
  end

`else

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    retire_order :
    assert property (@(posedge clk) disable iff (!rst_n) retiring[s] |-> !older_live[s]);

    chain_order :
    assert property (@(posedge clk) disable iff (!rst_n)
      wake_hit[s] && (state_q[s] == SL_CHAIN) |-> !older_req_live[s]);

    chain_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        chain_ready[s]
    ) |-> ##[1:Bound] !chain_ready[s]);

    cmpl_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        cmpl_ready[s]
    ) |-> ##[1:Bound] !cmpl_ready[s]);

    park_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        park_ready[s]
    ) |-> ##[1:ParkBound] !park_ready[s]);

    tmo_early :
    assert property (@(posedge clk) disable iff (!rst_n) tmo_wake[s] |-> $past(
        used_q[s] && (state_q[s] == SL_RSP) && sent_q[s], Timeout
    ));

    rsp_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        used_q[s] && (state_q[s] == SL_RSP)
    ) |-> ##[1:Timeout+SendTo+Bound+2] !(used_q[s] && (state_q[s] == SL_RSP)));

    life_bound :
    assert property (@(posedge clk) disable iff (!rst_n) $rose(
        used_q[s]
    ) |-> ##[1:LifeBound] !used_q[s]);

    if (Check[5]) begin : g_turn
      turn_slots :
      assert property (@(posedge clk) disable iff (!rst_n) turn_slots_ok[s]);

      turn_behind :
      assert property (@(posedge clk) disable iff (!rst_n) turn_behind_ok[s]);

      turn_count :
      assert property (@(posedge clk) disable iff (!rst_n) turn_count_ok[s]);

      turn_state :
      assert property (@(posedge clk) disable iff (!rst_n) turn_state_ok[s]);
    end
  end

  if (Check[5]) begin : g_turn_file
    turn_file :
    assert property (@(posedge clk) disable iff (!rst_n) turn_file_ok);
  end

  alloc_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && !trk.alloc_chained |-> !same_line_live);

  wake_named :
  assert property (@(posedge clk) disable iff (!rst_n) wake_fire |-> wake_known);

  alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_take |-> !alloc_id_live);

  victim_free :
  assert property (@(posedge clk) disable iff (!rst_n) vic_take |-> !vic_id_live);

`endif

endmodule
