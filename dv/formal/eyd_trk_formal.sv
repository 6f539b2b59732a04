// ============================================================================
// eyd_trk_formal.sv : tracker file ordering and progress harness
// ============================================================================

// The environment is built from free choice inputs, so every stimulus is
// legal by construction and the same harness serves the proof and the
// random simulation. Two agents (0 and 1) send requests to two lines.
module eyd_trk_formal
  import eyd_pkg::*;
#(
  parameter int unsigned       Slots    = 4,
  parameter int unsigned       Bound    = 10,
  parameter int unsigned       ReadyGap = 2,
  parameter int unsigned       PipeMin  = 2,
  parameter int unsigned       Budget   = 0,
  parameter bit                Stray    = 1'b1,
  parameter bit                Stalls   = 1'b1,
  parameter bit                Eager    = 1'b0,
  parameter logic [SliceW-1:0] SliceId  = 2'd1
) (
  input logic clk,
  input logic rst_n,

  // request choice
  input logic new_valid,
  input logic new_source,
  input logic new_line,

  // stage P choice
  input logic       upd_go,
  input logic [1:0] upd_pick,
  input logic [1:0] upd_choice,
  input logic [1:0] pend_choice,
  input logic       owner_choice,
  input logic       res_choice,

  // fill choice
  input logic       fill_go,
  input logic [1:0] fill_pick,

  // response choice
  input logic            rsp_go,
  input logic            rsp_agent,
  input logic            rsp_is_data,
  input logic            rsp_stray,
  input logic [     1:0] rsp_pick,
  input logic [TrkW-1:0] rsp_stray_id,
  input logic            rsp_stray_line,

  // resources and arbiter
  input logic read_free,
  input logic wb_free,
  input logic wake_ready_in
);

  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned WaitW = $clog2(Bound + 2);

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

  cfg_t cfg;

  always_comb begin
    cfg             = '0;
    cfg.fwd_timeout = '1;
    for (int s = 0; s < NumSources; s++) cfg.quota[s] = (TrkW + 1)'(QuotaReset);
  end

  eyd_trk_file #(
    .Sets   (SetsFull),
    .SliceId(SliceId)
  ) dut (
    .clk  (clk),
    .rst_n(rst_n),
    .cfg  (cfg),
    .trk  (trk.trk),
    .err  (err.src)
  );

  assign err.ready = 1'b1;

  // ==========================================================================
  // Shadow of the live trackers
  // ==========================================================================

  logic        [Slots-1:0]                used_q;
  logic        [Slots-1:0][     TrkW-1:0] id_q;
  logic        [Slots-1:0]                line_q;
  logic        [Slots-1:0]                source_q;
  slot_state_e [Slots-1:0]                state_q;
  logic        [Slots-1:0]                complete_q;
  logic        [Slots-1:0][          1:0] age_q;
  logic        [Slots-1:0][          1:0] pend_q;
  logic        [Slots-1:0]                owner_valid_q;
  logic        [Slots-1:0]                owner_q;
  logic        [Slots-1:0][    Slots-1:0] older_q;
  logic        [Slots-1:0][    WaitW-1:0] wait_q;
  logic        [ WaitW-1:0]               gap_q;
  logic        [      7:0]                allocs_q;

  function automatic logic [LineAddrW-1:0] line_of(logic which);
    return which ? LineB : LineA;
  endfunction

  // ==========================================================================
  // Arbiter side
  // ==========================================================================

  logic             free_found;
  logic [SlotW-1:0] free_slot;
  logic             wake_fire;
  logic             alloc_fire;
  logic             alloc_take;
  op_t              new_op;

  always_comb begin
    free_found = 1'b0;
    free_slot  = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (!used_q[s]) begin
        free_found = 1'b1;
        free_slot  = SlotW'(s);
      end
    end
  end

  // the arbiter grants one class per cycle, so a request never meets a wake
  assign trk.wake_ready = Eager || wake_ready_in || (gap_q == WaitW'(ReadyGap));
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

  // a request budget keeps the proof small, zero means no limit
  assign trk.alloc_valid    = rst_n && new_valid && free_found && !wake_fire
                              && ((Budget == 0) || (allocs_q < 8'(Budget)));
  assign trk.alloc_reserved = 1'b0;
  assign trk.alloc_op       = new_op;
  assign trk.alloc_data     = '0;
  assign trk.alloc_parity   = '0;
  assign trk.alloc_mask     = '0;

  assign alloc_fire = trk.alloc_valid && trk.alloc_ready;
  assign alloc_take = alloc_fire && !trk.alloc_duplicate;

  // ==========================================================================
  // Pipeline side
  // ==========================================================================

  logic [     1:0] upd_pend;
  logic            upd_owner;
  logic            fill_fire;
  logic [Slots-1:0] retiring;

  assign upd_pend  = (pend_choice == 2'b00) ? 2'b11 : pend_choice;
  assign upd_owner = (upd_pend == 2'b11) ? res_choice : upd_pend[1];

  // Without stalls every op reaches P exactly PipeMin cycles after stage A.
  logic [SlotW-1:0] upd_slot;
  logic             upd_due;

  always_comb begin
    upd_slot = upd_pick;
    upd_due  = upd_go && used_q[upd_pick] && (state_q[upd_pick] == SL_PIPE)
               && (age_q[upd_pick] == 2'(PipeMin));
    if (!Stalls) begin
      upd_due = 1'b0;
      for (int s = 0; s < Slots; s++) begin
        if (used_q[s] && (state_q[s] == SL_PIPE) && (age_q[s] == 2'(PipeMin))) begin
          upd_slot = SlotW'(s);
          upd_due  = 1'b1;
        end
      end
    end
  end

  assign trk.upd_valid = rst_n && upd_due;
  assign trk.upd_id    = id_q[upd_slot];

  always_comb begin
    trk.upd_action      = TRK_RETIRE;
    trk.upd_resource    = res_choice ? RES_WB_ENTRY : RES_READ;
    trk.upd_pending     = '0;
    trk.upd_owner_valid = 1'b0;
    trk.upd_owner       = '0;
    if (!complete_q[upd_slot]) begin
      case (upd_choice)
        2'd1: begin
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

  assign trk.upd_set   = SetW'(line_of(line_q[upd_slot]));
  assign trk.upd_way   = WayW'(upd_slot);
  assign trk.busy_set  = '0;
  assign trk.lb_rd_valid = 1'b0;
  assign trk.lb_rd_id  = '0;

  // fill-op retires and the victim head lookup are not driven in the proof
  assign trk.upd_fill            = 1'b0;
  assign trk.vic_query_line      = '0;
  assign trk.vic_query_trk       = '0;
  assign trk.vic_query_trk_valid = 1'b0;

  assign trk.vic_valid       = 1'b0;
  assign trk.vic_op          = '0;
  assign trk.vic_pending     = '0;
  assign trk.vic_owner_valid = 1'b0;
  assign trk.vic_owner       = '0;
  assign trk.vic_set         = '0;
  assign trk.vic_way         = '0;

  // An eager environment answers every fill and response in the first cycle
  // it can, so that only the requests and the P decisions stay free.
  logic [SlotW-1:0] fill_slot;
  logic             fill_due;

  always_comb begin
    fill_slot = fill_pick;
    fill_due  = fill_go && used_q[fill_pick] && (state_q[fill_pick] == SL_FILL);
    if (Eager) begin
      fill_due = 1'b0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (used_q[s] && (state_q[s] == SL_FILL)) begin
          fill_slot = SlotW'(s);
          fill_due  = 1'b1;
        end
      end
    end
  end

  assign trk.fill_done_valid = rst_n && fill_due;
  assign trk.fill_done_id    = id_q[fill_slot];
  assign fill_fire           = trk.fill_done_valid;

  assign trk.read_free = rst_n && read_free;
  assign trk.wb_free   = rst_n && wb_free;
  assign trk.fence     = '0;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      retiring[s] = (trk.upd_valid && (upd_slot == SlotW'(s)) && (trk.upd_action == TRK_RETIRE))
                    || (fill_fire && (fill_slot == SlotW'(s)));
    end
  end

  // ==========================================================================
  // Agent responses
  // ==========================================================================

  logic [TrkW-1:0]  rsp_id;
  logic             rsp_line;
  logic             rsp_send;
  logic             rsp_from;
  logic             rsp_data;
  logic [SlotW-1:0] rsp_slot;
  logic [Slots-1:0] rsp_match;

  always_comb begin
    rsp_send = rsp_go;
    rsp_slot = rsp_pick;
    rsp_from = rsp_agent;
    rsp_data = rsp_is_data;
    if (Eager) begin
      rsp_send = 1'b0;
      for (int s = Slots - 1; s >= 0; s--) begin
        if (used_q[s] && (state_q[s] == SL_RSP) && (pend_q[s] != '0)) begin
          rsp_send = 1'b1;
          rsp_slot = SlotW'(s);
          rsp_from = !pend_q[s][0];
          rsp_data = owner_valid_q[s] && (owner_q[s] == !pend_q[s][0]);
        end
      end
    end
  end

  assign rsp_id   = (Stray && rsp_stray) ? rsp_stray_id : id_q[rsp_slot];
  assign rsp_line = (Stray && rsp_stray) ? rsp_stray_line : line_q[rsp_slot];

  always_comb begin
    trk.rsp_valid        = rst_n && rsp_send;
    trk.rsp_msg          = '0;
    trk.rsp_msg.opcode   = rsp_data ? OP_DATA : OP_INV_ACK;
    trk.rsp_msg.source   = SourceW'(rsp_from);
    trk.rsp_msg.tid      = {SliceId, rsp_id};
    trk.rsp_msg.addr     = {line_of(rsp_line), LineOffW'(0)};
    trk.rsp_msg.has_data = rsp_data;
  end

  // An Inv-Ack clears its sender, Data only the named owner. Anything else
  // is unexpected and must leave the tracker as it was.
  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      rsp_match[s] = trk.rsp_valid && used_q[s] && (state_q[s] == SL_RSP)
                     && (id_q[s] == rsp_id) && (line_q[s] == rsp_line)
                     && pend_q[s][rsp_from]
                     && (!rsp_data || (owner_valid_q[s] && (owner_q[s] == rsp_from)));
    end
  end

  // ==========================================================================
  // Shadow update
  // ==========================================================================

  logic [Slots-1:0] wake_hit;
  logic [Slots-1:0] chain_ready;
  logic [Slots-1:0] cmpl_ready;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      wake_hit[s]    = wake_fire && used_q[s] && (id_q[s] == trk.wake_op.trk);
      chain_ready[s] = used_q[s] && (state_q[s] == SL_CHAIN) && (older_q[s] == '0);
      cmpl_ready[s]  = used_q[s] && (state_q[s] == SL_RSP) && (pend_q[s] == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      used_q   <= '0;
      gap_q    <= '0;
      allocs_q <= '0;
    end else begin
      gap_q <= (trk.wake_valid && !trk.wake_ready) ? gap_q + 1'b1 : '0;
      if (alloc_fire && (allocs_q != '1)) allocs_q <= allocs_q + 1'b1;

      for (int s = 0; s < Slots; s++) begin
        if (used_q[s] && (state_q[s] == SL_PIPE) && (age_q[s] != 2'(PipeMin))) begin
          age_q[s] <= age_q[s] + 1'b1;
        end

        wait_q[s] <= (chain_ready[s] || cmpl_ready[s]) ? wait_q[s] + 1'b1 : '0;

        if (rsp_match[s]) pend_q[s][rsp_from] <= 1'b0;

        if (wake_hit[s]) begin
          state_q[s]    <= SL_PIPE;
          complete_q[s] <= (trk.wake_op.kind == OPK_COMPLETE);
          age_q[s]      <= '0;
        end

        if (trk.upd_valid && (upd_slot == SlotW'(s))) begin
          case (trk.upd_action)
            TRK_WAIT_RSP: begin
              state_q[s]       <= SL_RSP;
              pend_q[s]        <= upd_pend;
              owner_valid_q[s] <= trk.upd_owner_valid;
              owner_q[s]       <= upd_owner;
            end
            TRK_WAIT_FILL: state_q[s] <= SL_FILL;
            TRK_PARK_RES:  state_q[s] <= SL_PARK;
            default:       ;
          endcase
        end

        if (retiring[s]) used_q[s] <= 1'b0;
        older_q[s] <= older_q[s] & ~retiring;
      end

      if (alloc_take) begin
        used_q[free_slot]     <= 1'b1;
        id_q[free_slot]       <= trk.alloc_id;
        line_q[free_slot]     <= new_line;
        source_q[free_slot]   <= new_source;
        state_q[free_slot]    <= trk.alloc_chained ? SL_CHAIN : SL_PIPE;
        complete_q[free_slot] <= 1'b0;
        age_q[free_slot]      <= '0;
        pend_q[free_slot]     <= '0;
        wait_q[free_slot]     <= '0;
        for (int s = 0; s < Slots; s++) begin
          older_q[free_slot][s] <= used_q[s] && !retiring[s] && (line_q[s] == new_line);
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [Slots-1:0] live_now;
  logic [Slots-1:0] chain_wake;
  logic [Slots-1:0] cmpl_wake;
  logic             same_line_live;
  logic             alloc_id_live;
  logic             wake_known;

  always_comb begin
    same_line_live = 1'b0;
    alloc_id_live  = 1'b0;
    wake_known     = 1'b0;
    for (int s = 0; s < Slots; s++) begin
      live_now[s]   = used_q[s] && !retiring[s];
      chain_wake[s] = wake_hit[s] && (state_q[s] == SL_CHAIN) && (trk.wake_op.kind == OPK_REPLAY);
      cmpl_wake[s]  = wake_hit[s] && (trk.wake_op.kind == OPK_COMPLETE);
      if (live_now[s] && (line_q[s] == new_line)) same_line_live = 1'b1;
      if (live_now[s] && (id_q[s] == trk.alloc_id)) alloc_id_live = 1'b1;
      if (wake_hit[s] && trk.wake_op.trk_valid
          && ((state_q[s] == SL_CHAIN) || (state_q[s] == SL_PARK)) && (trk.wake_op.kind == OPK_REPLAY))
        wake_known = 1'b1;
      if (wake_hit[s] && trk.wake_op.trk_valid
          && (state_q[s] == SL_RSP) && (trk.wake_op.kind == OPK_COMPLETE))
        wake_known = 1'b1;
    end
  end

`ifdef FORMAL

  // one reset cycle, then none
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // same-line order
      for (int s = 0; s < Slots; s++) begin
        assert (!wake_hit[s] || ((older_q[s] & ~retiring) == '0));
      end
      assert (!alloc_take || trk.alloc_chained || !same_line_live);

      // wake and allocation name the right trackers
      assert (!wake_fire || wake_known);
      assert (!alloc_take || !alloc_id_live);

      // progress within the bound
      for (int s = 0; s < Slots; s++) begin
        assert (!chain_ready[s] || (wait_q[s] < WaitW'(Bound)));
        assert (!cmpl_ready[s] || (wait_q[s] < WaitW'(Bound)));
      end

      // reachability
      cover (|chain_wake);
      cover (|cmpl_wake);
    end
  end

`else

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================

  for (genvar s = 0; s < Slots; s++) begin : g_slot
    order_wake : assert property (@(posedge clk) disable iff (!rst_n)
      wake_hit[s] |-> ((older_q[s] & ~retiring) == '0));

    chain_bound : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(chain_ready[s]) |-> ##[1:Bound] !chain_ready[s]);

    cmpl_bound : assert property (@(posedge clk) disable iff (!rst_n)
      $rose(cmpl_ready[s]) |-> ##[1:Bound] !cmpl_ready[s]);
  end

  order_alloc : assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take && !trk.alloc_chained |-> !same_line_live);

  wake_named : assert property (@(posedge clk) disable iff (!rst_n)
    wake_fire |-> wake_known);

  alloc_free : assert property (@(posedge clk) disable iff (!rst_n)
    alloc_take |-> !alloc_id_live);

`endif

endmodule
