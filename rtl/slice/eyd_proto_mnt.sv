// ============================================================================
// eyd_proto_mnt.sv : protocol decisions for maintenance, scrub and errors
// ============================================================================

module eyd_proto_mnt
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // victim choice and read credits belong to requests
    input  proto_in_t  in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output proto_out_t out_o
);

  // ==========================================================================
  // Op decode
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // maintenance ops read only their own op fields
  op_t                        op;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_entry_t                 entry;
  logic                       first_run;
  logic                       completion;
  logic                       flush;
  logic       [NumAgents-1:0] owner_bit;
  logic                       owner_live;
  logic                       owner_lost;
  logic       [NumAgents-1:0] live_sharers;
  logic       [NumAgents-1:0] holders;
  logic       [NumAgents-1:0] recall_targets;
  logic       [NumAgents-1:0] released;
  logic                       owner_released;
  logic       [NumAgents-1:0] vic_owner_bit;
  logic                       victim_lost;
  dir_entry_t                 cleared;

  assign op             = in_i.op;
  assign entry          = in_i.entry;
  assign first_run      = (op.kind == OPK_MAINT) || (op.kind == OPK_REPLAY);
  assign completion     = (op.kind == OPK_COMPLETE);
  assign flush          = (op.maint_op == MNT_FLUSH);
  assign owner_bit      = agent_bit(entry.owner);
  assign owner_live     = is_owned(entry.state) && ((owner_bit & ~in_i.fence) != '0);
  assign owner_lost     = is_owned(entry.state) && !owner_live;
  assign live_sharers   = (entry.state == DIR_S) ? (entry.sharers & ~in_i.fence) : '0;
  assign holders        = owner_live ? owner_bit : live_sharers;
  assign recall_targets = ~in_i.fence;

  // agents of a release sweep, carried by its op
  assign released       = op.rsp.missing;
  assign owner_released = is_owned(entry.state) && ((owner_bit & released) != '0);

  // a set recall step finds a lost copy in an E or M way of a fenced owner
  assign vic_owner_bit  = agent_bit(in_i.victim.owner);
  assign victim_lost    = is_owned(in_i.victim.state) && ((vic_owner_bit & in_i.fence) != '0);

  always_comb begin
    cleared       = '0;
    cleared.state = DIR_I;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_comb begin
    dir_entry_t next;
    proto_out_t out;
    logic       lost;
    logic       keep;
    logic       dirty;
    logic       poison;

    out = idle_out(in_i.hit_way, in_i.entry);
    next = entry;
    lost = 1'b0;
    keep = 1'b0;
    dirty = 1'b0;
    poison = 1'b0;

    // ------------------------------------------------------------------------
    // Line flush and invalidate, first pass
    // ------------------------------------------------------------------------
    if (first_run && (op.maint_op inside {MNT_FLUSH, MNT_INVALIDATE})) begin
      if (in_i.head_lost) begin
        if (op.trk_valid) out = with_park(out, TRK_PARK_HEAD, RES_VICTIM_TRK);
        else out.maint_retry = 1'b1;
      end else if (in_i.set_double_error) begin
        // The sequencer itself runs the recall, so the op gives its tracker
        // back and is issued again afterwards.
        out.set_recall  = in_i.recall_ready;
        out.maint_retry = 1'b1;
        out             = with_retire(out, op.trk_valid);
      end else if (!in_i.hit) begin
        out = with_retire(out, op.trk_valid);
      end else if (!op.trk_valid && (in_i.hit_busy || (holders != '0))) begin
        // a recall needs a tracker of its own
        out.maint_retry = 1'b1;
      end else if (!is_stable(entry.state)) begin
        out = with_event(out, op.trk_valid, ERR_UNEXPECTED);
      end else if (holders != '0) begin
        next.state = owner_live ? ((entry.state == DIR_E) ? DIR_EID : DIR_MID) : DIR_SIA;
        out = with_dir(out, in_i.hit_way, next);
        out = with_fwd(out, owner_live ? OP_FWD_GETM : OP_INV, holders);
        out = with_wait(out, holders, owner_live, entry.owner);
      end else if (flush && (entry.dirty || owner_lost) && !in_i.wb_avail) begin
        if (op.trk_valid) out = with_park(out, TRK_PARK_RES, RES_WB_ENTRY);
        else out.maint_retry = 1'b1;
      end else begin
        if (flush && (entry.dirty || owner_lost)) begin
          out = with_wb(out, 1'b0, DSRC_ARRAY, entry.poison || owner_lost);
        end
        out = with_dir(out, in_i.hit_way, cleared);
        out = with_retire(out, op.trk_valid);
      end

      // ------------------------------------------------------------------------
      // Line flush and invalidate after the recall
      // ------------------------------------------------------------------------
    end else if (completion && (op.maint_op inside {MNT_FLUSH, MNT_INVALIDATE})) begin
      keep = flush && op.rsp.data_valid;
      if (!in_i.hit && in_i.set_double_error) begin
        // The way of the line is unreadable. A flush writes the owner Data to
        // memory, and the step is issued again after the recall.
        if (!in_i.recall_ready) begin
          out = with_park(out, TRK_PARK_RES, RES_VICTIM_TRK);
        end else if (keep && !in_i.wb_avail) begin
          out = with_park(out, TRK_PARK_RES, RES_WB_ENTRY);
        end else begin
          if (keep) out = with_wb(out, 1'b0, DSRC_LBUF, op.rsp.data_poison);
          out.set_recall  = 1'b1;
          out.maint_retry = 1'b1;
          out             = with_retire(out, op.trk_valid);
        end
      end else if (!in_i.hit || !(entry.state inside {DIR_SIA, DIR_EID, DIR_MID})) begin
        out = with_event(out, op.trk_valid, ERR_UNEXPECTED);
      end else begin
        lost   = (entry.state != DIR_SIA) && ((op.rsp.missing & owner_bit) != '0)
                 && !op.rsp.data_valid;
        keep = op.rsp.data_valid && op.rsp.data_dirty;
        dirty = entry.dirty || keep || lost;
        poison = op.rsp.data_valid ? (keep ? op.rsp.data_poison : (entry.poison || op.rsp.data_poison))
                                   : (entry.poison || lost);
        out = with_retire(out, op.trk_valid);
        if (!flush || !dirty) begin
          out = with_dir(out, in_i.hit_way, cleared);
        end else if (in_i.wb_avail) begin
          out = with_wb(out, 1'b0, op.rsp.data_valid ? DSRC_LBUF : DSRC_ARRAY, poison);
          out = with_dir(out, in_i.hit_way, cleared);
        end else if (in_i.set_double_error) begin
          // the set recall passes over this way, so the line waits for an entry
          out = with_park(idle_out(in_i.hit_way, in_i.entry), TRK_PARK_RES, RES_WB_ENTRY);
        end else begin
          // Without a writeback entry the line stays dirty V and is flushed again.
          next.state   = DIR_V;
          next.owner   = '0;
          next.sharers = '0;
          next.dirty   = 1'b1;
          next.poison  = poison;
          if (op.rsp.data_valid) out = with_array_write(out, DSRC_LBUF);
          out = with_dir(out, in_i.hit_way, next);
          out.maint_retry = 1'b1;
        end
      end

      // ------------------------------------------------------------------------
      // Set recall by Inv-Set broadcast
      // ------------------------------------------------------------------------
    end else if (first_run && (op.maint_op == MNT_SET_RECALL)) begin
      if (!in_i.set_double_error) begin
        out = with_retire(out, op.trk_valid);
      end else if (in_i.set_busy) begin
        if (op.trk_valid) out = with_park(out, TRK_PARK_SET, RES_VICTIM_TRK);
        else out.maint_retry = 1'b1;
      end else if (!op.trk_valid) begin
        out.maint_retry = 1'b1;
      end else if (recall_targets == '0) begin
        out.set_invalidate = 1'b1;
        out = with_retire(out, op.trk_valid);
      end else if (!in_i.wb_recall_avail) begin
        out = with_park(out, TRK_PARK_RES, RES_WB_ENTRY);
      end else begin
        out = with_fwd(out, OP_INV_SET, recall_targets);
        out = with_wait(out, recall_targets, 1'b0, '0);
        out.wb_reserve = 1'b1;
      end

      // Before the broadcast every readable way in a stable state that is
      // dirty or a lost copy is written back. A way left transient belongs to
      // a transaction that completed in the set after the error and wrote a
      // dirty outcome itself. The pipeline presents the way named by the op
      // as the victim.
    end else if ((op.kind == OPK_MAINT) && (op.maint_op == MNT_RECALL_WAY)) begin
      if (in_i.set_double_error && in_i.set_busy) begin
        out.maint_retry = 1'b1;
      end else if (in_i.set_double_error && in_i.victim_readable
                   && (in_i.victim.dirty || victim_lost)
                   && (in_i.victim.state inside {DIR_V, DIR_S, DIR_E, DIR_M})) begin
        if (in_i.wb_avail) begin
          out = with_wb(out, 1'b1, DSRC_ARRAY, in_i.victim.poison || victim_lost);
        end else begin
          out.maint_retry = 1'b1;
        end
      end

    end else if (completion && (op.maint_op == MNT_SET_RECALL)) begin
      out.set_invalidate = 1'b1;
      out.wb_unreserve = 1'b1;
      out = with_retire(out, op.trk_valid);

      // ------------------------------------------------------------------------
      // Fence release sweep, one line at a time
      // ------------------------------------------------------------------------
    end else if ((op.kind == OPK_MAINT) && (op.maint_op == MNT_RELEASE)) begin
      if (in_i.set_double_error) begin
        out.set_recall = in_i.recall_ready;
      end else if (in_i.hit) begin
        next.sharers = entry.sharers & ~released;
        if (owner_released) begin
          next.state  = DIR_V;
          next.owner  = '0;
          next.dirty  = 1'b1;
          next.poison = 1'b1;
        end else if ((entry.state == DIR_S) && (next.sharers == '0)) begin
          next.state = DIR_V;
        end
        if (next != entry) out = with_dir(out, in_i.hit_way, next);
      end

      // ------------------------------------------------------------------------
      // Directory read and flag clears
      // ------------------------------------------------------------------------
    end else if ((op.kind == OPK_MAINT) && (op.maint_op == MNT_DIR_READ)) begin
      if (in_i.set_double_error) out = with_recall_wait(out, op.trk_valid, in_i.recall_ready);

    end else if ((op.kind == OPK_MAINT)
                 && (op.maint_op inside {MNT_LOSS_CLEAR, MNT_LOST_CLEAR})) begin
      out.maint_done = 1'b1;

      // ------------------------------------------------------------------------
      // Patrol scrub read
      // ------------------------------------------------------------------------
    end else if (op.kind == OPK_SCRUB) begin
      if (in_i.set_double_error) begin
        out.set_recall = in_i.recall_ready;
      end else if (in_i.hit && !in_i.hit_busy && is_stable(entry.state)) begin
        out.dir_way       = in_i.hit_way;
        out.array_read    = 1'b1;
        out.merge_pending = 1'b1;
      end

      // ------------------------------------------------------------------------
      // Duplicate request
      // ------------------------------------------------------------------------
    end else if (op.kind == OPK_ERR_RSP) begin
      out = with_error(out, op.source, op.trk_valid, ERR_DUPLICATE);

    end else begin
      out = with_event(out, op.trk_valid, ERR_UNEXPECTED);
    end

    // a home op is finished once its tracker retires or it needed none
    if ((op.kind inside {OPK_MAINT, OPK_SCRUB, OPK_REPLAY, OPK_COMPLETE}) && !out.maint_retry) begin
      out.maint_done = op.trk_valid ? (out.trk_action == TRK_RETIRE) : 1'b1;
    end

    out_o = out;
  end

endmodule
