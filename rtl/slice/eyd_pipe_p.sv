// ============================================================================
// eyd_pipe_p.sv : slice pipeline stage P, decision and side effects
// ============================================================================

module eyd_pipe_p
  import eyd_pkg::*;
  import eyd_pipe_pkg::*;
  import eyd_proto_pkg::has_requester;
#(
    parameter int unsigned              Sets    = SetsFull,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                                  pipe_adv,
    input logic [NumPartitions-1:0][NumWays-1:0] way_mask,
    input logic [    NumAgents-1:0]              fence,

    // stage P register
    input logic                                  p_valid,
    input op_t                                   p_op,
    input logic       [     SetW-1:0]            p_set,
    input dir_entry_t [  NumWays-1:0]            p_entries,
    input logic       [  NumWays-1:0][RripW-1:0] p_rrip,
    input logic                                  p_loss,
    input logic       [  NumWays-1:0]            p_busy,
    input logic                                  p_tag_single,
    input logic                                  p_tag_double,
    input logic       [  NumWays-1:0]            p_tag_double_ways,
    input logic       [SyndromeW-1:0]            p_tag_syndrome,

    // poison found by the merge read, now in D2, and by the line buffer
    // check of the array write in W
    input logic merge_read_poison,
    input logic w_lb_poison,

    // set produced for the bypass
    output logic                                prod_valid,
    output logic       [   SetW-1:0]            prod_set,
    output logic                                prod_tag_write,
    output dir_entry_t [NumWays-1:0]            prod_entries,
    output logic                                prod_rrip_write,
    output logic       [NumWays-1:0][RripW-1:0] prod_rrip,
    output logic                                prod_loss,
    output logic       [NumWays-1:0]            prod_busy,

    // tracker file, memory reads and writeback entries
    eyd_trk_if.pipe_p trk,
    eyd_mem_if.pipe_p mem,
    eyd_wb_if.pipe_p  wb,

    // stage W register
    output logic                                w_valid,
    output pipe_ctl_t                           w_ctl,
    output pipe_ctl_t                           w_ctl_next,
    output logic                                w_tag_write,
    output logic                                w_rrip_write,
    output logic       [   SetW-1:0]            w_set,
    output dir_entry_t [NumWays-1:0]            w_entries,
    output logic       [NumWays-1:0][RripW-1:0] w_rrip,
    output logic                                w_loss,

    // set recall and maintenance handshakes
    input  logic            recall_ready,
    output logic            recall_valid,
    output logic [SetW-1:0] recall_set,
    output logic            maint_done,
    output logic            maint_retry,
    output logic            scrub_read,

    // directory read, one way per cycle
    output logic                   dir_valid,
    output logic       [ WayW-1:0] dir_way,
    output dir_entry_t             dir_entry,
    output logic       [RripW-1:0] dir_rrip,

    // errors
    output logic       tag_err_valid,
    output err_event_t tag_err_ev,
    output logic       proto_err_valid,
    output err_event_t proto_err_ev,
    output logic       loss_err_valid,
    output err_event_t loss_err_ev
);

  localparam int unsigned SetIdxW = $clog2(Sets);

  function automatic logic uses_lbuf(data_src_e src);
    return src inside {DSRC_LBUF, DSRC_MERGE, DSRC_FMRG};
  endfunction

  function automatic logic uses_fill(data_src_e src);
    return src inside {DSRC_FILL, DSRC_FMRG};
  endfunction

  // only ops that may start a transaction on their line wait for its victim
  function automatic logic may_lose_head(op_kind_e kind);
    return kind inside {OPK_REQ, OPK_DMA, OPK_REPLAY, OPK_MAINT};
  endfunction

  logic                  fire;
  proto_in_t             pin;
  proto_out_t            pout;
  logic                  merge_write;
  logic       [WayW-1:0] merge_way;
  logic                  merge_poison;
  logic                  lb_array_write;
  logic                  w_patch;

  assign fire = p_valid && pipe_adv;

  // ==========================================================================
  // Hit re-check on the newest set copy
  // ==========================================================================

  logic [   TagW-1:0] my_tag;
  logic [NumWays-1:0] hit_vec;
  logic               hit;
  logic [   WayW-1:0] hit_way;
  logic               recall_way;

  assign my_tag     = TagW'(p_op.line >> SetIdxW);
  assign recall_way = (p_op.kind == OPK_MAINT) && (p_op.maint_op == MNT_RECALL_WAY);

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < NumWays; w++) begin
      hit_vec[w] = (p_entries[w].state != DIR_I) && (p_entries[w].tag == my_tag);
    end
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (hit_vec[w]) hit_way = WayW'(w);
    end
  end

  // a set recall step names its way and never hits
  assign hit = (hit_vec != '0) && !recall_way;

  // ==========================================================================
  // Victim choice
  // ==========================================================================

  logic                                  vic_found;
  logic       [     WayW-1:0]            sel_way;
  logic       [     WayW-1:0]            vic_way;
  logic       [  NumWays-1:0][RripW-1:0] rrip_aged;
  dir_entry_t                            vic_entry;
  logic       [LineAddrW-1:0]            vic_line;

  eyd_victim_sel u_victim_sel (
      .entries  (p_entries),
      .rrip     (p_rrip),
      .busy     (p_busy),
      .way_mask (way_mask[p_op.part]),
      .found    (vic_found),
      .way      (sel_way),
      .rrip_aged(rrip_aged)
  );

  // A set recall step presents the way it names as the victim, so that its
  // writeback takes the line, the array way and the entry of that way.
  assign vic_way   = recall_way ? p_op.way : sel_way;
  assign vic_entry = p_entries[vic_way];
  assign vic_line  = (LineAddrW'(vic_entry.tag) << SetIdxW) | LineAddrW'(p_set[SetIdxW-1:0]);

  // ==========================================================================
  // Victim tracker on the line
  // ==========================================================================

  // The tracker file answers whether a victim tracker, including one taken
  // in the cycle before, still recalls this line. Victim tags seen in the
  // bypass are not used, because a replay can enter A after the tag write
  // has landed and an op can see a victim that has already retired.
  logic head_lost;

  assign trk.vic_query_line      = p_op.line;
  assign trk.vic_query_trk       = p_op.trk;
  assign trk.vic_query_trk_valid = p_op.trk_valid;
  assign head_lost               = trk.vic_query_hit && may_lose_head(p_op.kind);

  // ==========================================================================
  // Protocol engine
  // ==========================================================================

  always_comb begin
    pin                  = '0;
    pin.op               = p_op;
    pin.hit              = hit;
    pin.hit_way          = hit_way;
    pin.entry            = p_entries[hit_way];
    pin.victim_found     = vic_found;
    pin.victim_way       = vic_way;
    pin.victim           = vic_entry;
    pin.set_double_error = p_tag_double;
    pin.head_lost        = head_lost;
    pin.vic_trk_avail    = trk.vic_avail;
    pin.read_avail       = mem.rd_avail;
    pin.wb_avail         = wb.alloc_avail;
    pin.fence            = fence;
    pin.hit_busy         = hit && p_busy[hit_way];
    pin.set_busy         = (p_busy != '0);
    pin.merge_armed      = merge_write;
    pin.recall_ready     = recall_ready;
    pin.victim_readable  = !p_tag_double_ways[vic_way];
    pin.wb_recall_avail  = wb.recall_avail;
  end

  eyd_proto #(
      .Sets(Sets)
  ) u_proto (
      .in_i (pin),
      .out_o(pout)
  );

  // ==========================================================================
  // New set contents
  // ==========================================================================

  logic                                alloc_way;
  logic       [   WayW-1:0]            line_way;
  logic                                loss_clear;
  dir_entry_t [NumWays-1:0]            new_entries;
  logic       [NumWays-1:0][RripW-1:0] new_rrip;
  logic                                new_loss;
  logic                                tag_write;
  logic                                rrip_write;

  assign alloc_way  = pout.dir_write && !hit && vic_found && (pout.dir_way == vic_way);
  assign line_way   = pout.dir_write ? pout.dir_way : hit_way;
  assign loss_clear = (p_op.kind == OPK_MAINT) && (p_op.maint_op == MNT_LOSS_CLEAR);

  always_comb begin
    new_entries = p_entries;
    if (pout.set_invalidate) new_entries = '0;
    if (pout.dir_write) new_entries[pout.dir_way] = pout.dir_entry;
    if (merge_poison) new_entries[merge_way].poison = 1'b1;
    if (w_patch && !pout.set_invalidate && !(pout.dir_write && (pout.dir_way == w_ctl.way))) begin
      new_entries[w_ctl.way].poison = 1'b1;
    end
  end

  // new lines are inserted one step short of the eviction value
  always_comb begin
    new_rrip = alloc_way ? rrip_aged : p_rrip;
    if (alloc_way) new_rrip[vic_way] = RripW'(RripMax - 1);
    else if (pout.rrip_touch && hit) new_rrip[hit_way] = '0;
  end

  // An unreadable way may have held dirty data, so the set is marked lost
  // on the first double-bit error and fills stay poisoned until cleared.
  assign new_loss = (p_loss || p_tag_double) && !loss_clear;

  // A set with an unreadable way is never rewritten from its decoded copy,
  // only invalidated whole once its recall is over. Every merge write on a
  // hit and every array write from the line buffer writes the set, so that
  // only the poison bit waits on the check in D2 or W. A fill op writes the
  // set for the same reason, because its fill buffer line is checked in W.
  assign lb_array_write = pout.array_write &&
                          (pout.array_dsrc inside {DSRC_LBUF, DSRC_FMRG, DSRC_FILL});

  assign tag_write  = pout.set_invalidate ||
                      ((pout.dir_write || p_tag_single ||
                        (merge_write && hit) || lb_array_write) && !p_tag_double);
  assign rrip_write = alloc_way || (pout.rrip_touch && hit) || (new_loss != p_loss);

  // ==========================================================================
  // Bypass production
  // ==========================================================================

  logic trk_keeps_way;

  assign trk_keeps_way = p_op.trk_valid && (pout.trk_action inside {TRK_WAIT_RSP, TRK_WAIT_FILL});

  always_comb begin
    prod_busy = '0;
    if (trk_keeps_way) prod_busy[line_way] = 1'b1;
    if (pout.vic_trk_alloc) prod_busy[vic_way] = 1'b1;
  end

  assign prod_valid      = fire;
  assign prod_set        = p_set;
  assign prod_tag_write  = tag_write;
  assign prod_entries    = new_entries;
  assign prod_rrip_write = rrip_write;
  assign prod_rrip       = new_rrip;
  assign prod_loss       = new_loss;

  // ==========================================================================
  // Tracker file
  // ==========================================================================

  logic lb_read;
  logic fb_read;

  assign trk.upd_valid       = fire && p_op.trk_valid && (pout.trk_action != TRK_NONE);
  assign trk.upd_id          = p_op.trk;
  assign trk.upd_action      = pout.trk_action;
  assign trk.upd_resource    = pout.trk_resource;
  assign trk.upd_pending     = pout.trk_pending;
  assign trk.upd_owner_valid = pout.trk_owner_valid;
  assign trk.upd_owner       = pout.trk_owner;
  assign trk.upd_set         = p_set;
  assign trk.upd_way         = line_way;

  always_comb begin
    trk.vic_op           = '0;
    trk.vic_op.kind      = OPK_COMPLETE;
    trk.vic_op.trk       = trk.vic_id;
    trk.vic_op.trk_valid = 1'b1;
    trk.vic_op.opcode    = pout.vic_owner_valid ? OP_FWD_GETM : OP_INV;
    trk.vic_op.source    = SourceNone;
    trk.vic_op.part      = p_op.part;
    trk.vic_op.line      = vic_line;
    trk.vic_op.way       = vic_way;
    trk.vic_op.wb_id     = wb.alloc_id;
  end

  assign trk.vic_valid = fire && pout.vic_trk_alloc;
  assign trk.vic_pending = pout.vic_pending;
  assign trk.vic_owner_valid = pout.vic_owner_valid;
  assign trk.vic_owner = pout.vic_owner;
  assign trk.vic_set = p_set;
  assign trk.vic_way = vic_way;

  // The read half of a masked DMA merge takes the line buffer bytes and mask
  // into D2 beside the array line.
  assign lb_read = p_op.trk_valid && (uses_lbuf(
      pout.rsp_dsrc
  ) || uses_lbuf(
      pout.dma_rsp_dsrc
  ) || uses_lbuf(
      pout.wb_dsrc
  ) || uses_lbuf(
      pout.array_dsrc
  ) || (pout.merge_pending && p_op.dma_write));
  assign fb_read = p_op.trk_valid && (uses_fill(
      pout.rsp_dsrc
  ) || uses_fill(
      pout.dma_rsp_dsrc
  ) || uses_fill(
      pout.wb_dsrc
  ) || uses_fill(
      pout.array_dsrc
  ));

  assign trk.lb_rd_valid = fire && lb_read;
  assign trk.lb_rd_id = p_op.trk;

  // ==========================================================================
  // Memory read and fill buffer
  // ==========================================================================

  logic is_dma;

  assign is_dma          = p_op.source >= SourceW'(NumAgents);

  assign mem.fb_rd_valid = fire && fb_read;
  assign mem.fb_rd_trk   = p_op.trk;

  assign mem.rd_valid    = fire && pout.mem_read;
  assign mem.rd_trk      = p_op.trk;
  assign mem.rd_line     = p_op.line;
  assign mem.rd_set      = p_set;
  assign mem.rd_way      = line_way;
  assign mem.rd_to_dma   = is_dma;
  assign mem.rd_needs_op = pout.fill_merge;
  assign mem.rd_dma_full = p_op.dma_write && p_op.dma_full_mask;

  always_comb begin
    mem.rd_rsp            = '0;
    mem.rd_rsp.opcode     = OP_DATA_RSP;
    mem.rd_rsp.dest       = p_op.source[AgentW-1:0];
    mem.rd_rsp.tid        = p_op.tid;
    mem.rd_rsp.grant      = pout.rsp_grant;
    mem.rd_rsp.poison     = pout.rsp_poison || p_loss;
    mem.rd_rsp.addr       = {p_op.line, LineOffW'(0)};
    mem.rd_rsp.has_data   = 1'b1;

    mem.rd_dma_rsp        = '0;
    mem.rd_dma_rsp.write  = p_op.dma_write;
    mem.rd_dma_rsp.port   = p_op.dma_port;
    mem.rd_dma_rsp.slot   = p_op.dma_slot;
    mem.rd_dma_rsp.poison = pout.dma_rsp_poison || p_loss;
    mem.rd_dma_rsp.error  = pout.dma_rsp_error;
  end

  // ==========================================================================
  // Writeback entry
  // ==========================================================================

  assign wb.alloc_valid     = fire && pout.wb_alloc;
  assign wb.alloc_line      = pout.wb_victim ? vic_line : p_op.line;
  assign wb.reserve_valid   = fire && pout.wb_reserve;
  assign wb.unreserve_valid = fire && pout.wb_unreserve;

  // ==========================================================================
  // Merge write
  // ==========================================================================

  // The merge write two slots behind its read lands on the way the read saw.
  logic            merge_armed;
  logic [TrkW-1:0] merge_trk;

  assign merge_write  = merge_armed && (p_op.kind == OPK_MERGE_WR) && (p_op.trk == merge_trk);

  // The read is in D2 while its merge write is in P. A double-bit error or a
  // line buffer parity error found there poisons the line in this write,
  // because the merged data goes to the array as a poisoned (zero) line.
  assign merge_poison = merge_write && hit && merge_read_poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_armed <= 1'b0;
    end else if (fire) begin
      if (pout.merge_pending) merge_armed <= 1'b1;
      else if (p_op.kind == OPK_MERGE_WR) merge_armed <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_trk <= '0;
      merge_way <= '0;
    end else if (fire && pout.merge_pending) begin
      merge_trk <= p_op.trk;
      merge_way <= hit ? hit_way : line_way;
    end
  end

  // ==========================================================================
  // W register
  // ==========================================================================

  pipe_ctl_t                ctl;
  dir_entry_t [NumWays-1:0] w_entries_q;

  always_comb begin
    ctl                = '0;
    ctl.op             = p_op;
    ctl.set            = p_set;
    ctl.way            = merge_write ? merge_way : (hit ? hit_way : vic_way);
    ctl.vic_line       = vic_line;
    ctl.vic_trk        = trk.vic_id;
    ctl.array_read     = pout.array_read;
    ctl.array_write    = pout.array_write && ((p_op.kind != OPK_MERGE_WR) || merge_write);
    ctl.array_victim   = !hit;
    ctl.array_dsrc     = merge_write ? DSRC_MERGE : pout.array_dsrc;
    ctl.merge_capture  = pout.merge_pending;
    ctl.lb_read        = lb_read;
    ctl.fb_read        = fb_read;
    ctl.fwd_valid      = pout.fwd_valid;
    ctl.fwd_opcode     = pout.fwd_opcode;
    ctl.fwd_dest       = pout.fwd_dest;
    ctl.fwd_victim     = pout.fwd_victim;
    ctl.rsp_valid      = pout.rsp_valid;
    ctl.rsp_opcode     = pout.rsp_opcode;
    ctl.rsp_dest       = pout.rsp_dest;
    ctl.rsp_grant      = pout.rsp_grant;
    ctl.rsp_poison     = pout.rsp_poison;
    ctl.rsp_dsrc       = pout.rsp_dsrc;
    ctl.dma_rsp_valid  = pout.dma_rsp_valid;
    ctl.dma_rsp_poison = pout.dma_rsp_poison || merge_poison;
    ctl.dma_rsp_error  = pout.dma_rsp_error;
    ctl.dma_rsp_dsrc   = pout.dma_rsp_dsrc;
    ctl.wb_data        = pout.wb_alloc || pout.wb_release;
    ctl.wb_id          = pout.wb_release ? p_op.wb_id : wb.alloc_id;
    ctl.wb_dsrc        = pout.wb_dsrc;
    ctl.wb_poison      = pout.wb_poison || (w_patch && pout.wb_victim && (vic_way == w_ctl.way));
    ctl.wb_hold        = pout.wb_hold;
    ctl.wb_dirty       = pout.wb_dirty;
    ctl.wb_release     = pout.wb_release;
    ctl.wb_keep        = pout.wb_keep;
  end

  // the data array takes its access from here a cycle ahead
  assign w_ctl_next = ctl;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid      <= 1'b0;
      w_ctl        <= '0;
      w_tag_write  <= 1'b0;
      w_rrip_write <= 1'b0;
    end else if (pipe_adv) begin
      w_valid      <= p_valid;
      w_ctl        <= ctl;
      w_tag_write  <= tag_write;
      w_rrip_write <= rrip_write;
    end
  end

  // the set copy is used only while w_valid is set
  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      w_set       <= p_set;
      w_entries_q <= new_entries;
      w_rrip      <= new_rrip;
      w_loss      <= new_loss;
    end
  end

  // Line buffer parity of an array write is known only in W, after its set
  // copy left P. The poison bit is added to the set write in W, to the copy
  // of the op now in P, and to a writeback of that way by the op in P.
  always_comb begin
    w_entries = w_entries_q;
    if (w_lb_poison) w_entries[w_ctl.way].poison = 1'b1;
  end

  assign w_patch = w_lb_poison && (w_set == p_set);

  // ==========================================================================
  // Directory read
  // ==========================================================================

  dir_entry_t [NumWays-1:0]            dir_buf;
  logic       [NumWays-1:0][RripW-1:0] dir_rrip_buf;

  logic                                dir_read;

  assign dir_read = fire && (p_op.kind == OPK_MAINT) && (p_op.maint_op == MNT_DIR_READ) &&
                    !pout.maint_retry;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dir_valid <= 1'b0;
      dir_way   <= '0;
    end else if (dir_read) begin
      dir_valid <= 1'b1;
      dir_way   <= '0;
    end else if (dir_valid) begin
      dir_way <= dir_way + 1'b1;
      if (dir_way == WayW'(NumWays - 1)) dir_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (dir_read) begin
      dir_buf      <= p_entries;
      dir_rrip_buf <= p_rrip;
    end
  end

  assign dir_entry = dir_buf[dir_way];
  assign dir_rrip  = dir_rrip_buf[dir_way];

  // ==========================================================================
  // Errors
  // ==========================================================================

  // set index at bits 16:6
  logic [AddrW-1:0] set_addr;

  assign set_addr = AddrW'({p_set, LineOffW'(0)});

  always_comb begin
    tag_err_valid             = fire && (p_tag_single || p_tag_double);
    tag_err_ev                = '0;
    tag_err_ev.cls            = p_tag_double ? ERR_TAG_DOUBLE : ERR_TAG_CORRECTED;
    tag_err_ev.source         = p_op.source;
    tag_err_ev.source_valid   = 1'b0;
    tag_err_ev.slice          = SliceId;
    tag_err_ev.slice_valid    = 1'b1;
    tag_err_ev.addr           = p_tag_double ? set_addr : {p_op.line, LineOffW'(0)};
    tag_err_ev.syndrome       = p_tag_syndrome;

    // the loss flag of the set goes up, syndrome holds the unreadable ways
    loss_err_valid            = fire && new_loss && !p_loss;
    loss_err_ev               = '0;
    loss_err_ev.cls           = ERR_SET_LOSS;
    loss_err_ev.source        = SourceNone;
    loss_err_ev.slice         = SliceId;
    loss_err_ev.slice_valid   = 1'b1;
    loss_err_ev.addr          = set_addr;
    loss_err_ev.syndrome      = p_tag_double_ways;

    proto_err_valid           = fire && pout.err_valid;
    proto_err_ev              = '0;
    proto_err_ev.cls          = pout.err_class;
    proto_err_ev.source       = p_op.source;
    proto_err_ev.source_valid = has_requester(p_op.kind, p_op.opcode);
    proto_err_ev.slice        = SliceId;
    proto_err_ev.slice_valid  = 1'b1;
    proto_err_ev.addr         = {p_op.line, LineOffW'(0)};
    case (pout.err_class)
      ERR_DUPLICATE:  proto_err_ev.syndrome = SyndromeW'(p_op.tid);
      ERR_FENCED:     proto_err_ev.syndrome = SyndromeW'(p_op.opcode);
      ERR_UNEXPECTED: proto_err_ev.syndrome = {p_op.tid, p_op.opcode};
      default:        proto_err_ev.syndrome = '0;
    endcase
  end

  // ==========================================================================
  // Maintenance
  // ==========================================================================

  assign recall_valid = fire && pout.set_recall;
  assign recall_set   = p_set;
  assign maint_done   = fire && pout.maint_done;
  assign maint_retry  = fire && pout.maint_retry;
  assign scrub_read   = fire && (p_op.kind == OPK_SCRUB) && pout.array_read;

endmodule
