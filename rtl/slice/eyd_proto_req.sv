// ============================================================================
// eyd_proto_req.sv : protocol table for agent and DMA requests
// ============================================================================

module eyd_proto_req
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    /* verilator lint_off UNUSEDSIGNAL */  // busy, merge and set recall inputs serve other ops
    input  proto_in_t  in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output proto_out_t out_o
);

  localparam int unsigned SetIdxW = $clog2(Sets);

  // ==========================================================================
  // Request decode
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // requests read only their own op fields
  op_t                        op;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_entry_t                 entry;
  logic                       is_dma;
  logic       [   AgentW-1:0] req;
  logic       [NumAgents-1:0] req_bit;
  logic                       get_s;
  logic                       get_m;
  logic                       put_s;
  logic                       put_m;
  logic                       known;

  assign op = in_i.op;
  assign entry = in_i.entry;
  assign is_dma = is_dma_source(op.source);
  assign req = op.source[AgentW-1:0];
  assign req_bit = is_dma ? '0 : agent_bit(req);
  assign get_s = !is_dma && (op.opcode == OP_GETS);
  assign get_m = !is_dma && (op.opcode == OP_GETM);
  assign put_s = !is_dma && (op.opcode == OP_PUTS);
  assign put_m = !is_dma && (op.opcode == OP_PUTM);
  assign known   = is_dma ? (op.opcode inside {OP_DMA_READ, OP_DMA_WRITE})
                          : (get_s || get_m || put_s || put_m);

  // ==========================================================================
  // Hit line holders
  // ==========================================================================

  logic                 owned;
  logic                 owner_live;
  logic                 owner_lost;
  logic                 owner_is_req;
  logic [NumAgents-1:0] owner_bit;
  logic [NumAgents-1:0] live_sharers;
  logic [NumAgents-1:0] other_sharers;
  logic [NumAgents-1:0] holders;

  assign owned         = is_owned(entry.state);
  assign owner_bit     = agent_bit(entry.owner);
  assign owner_live    = owned && ((owner_bit & ~in_i.fence) != '0);
  assign owner_lost    = owned && !owner_live;
  assign owner_is_req  = owned && !is_dma && (entry.owner == req);
  assign live_sharers  = (entry.state == DIR_S) ? (entry.sharers & ~in_i.fence) : '0;
  assign other_sharers = live_sharers & ~req_bit;
  assign holders       = owner_live ? owner_bit : live_sharers;

  // ==========================================================================
  // Victim of a miss
  // ==========================================================================

  logic                       vic_valid;
  logic                       vic_owner_live;
  logic                       vic_lost;
  logic       [NumAgents-1:0] vic_owner_bit;
  logic       [NumAgents-1:0] vic_holders;
  logic                       need_vic_trk;
  logic                       vic_copy;
  logic                       need_wb;
  logic                       full_write;
  logic                       need_read;
  dir_entry_t                 fresh;

  assign vic_valid = (in_i.victim.state != DIR_I);
  assign vic_owner_bit = agent_bit(in_i.victim.owner);
  assign vic_owner_live = is_owned(in_i.victim.state) && ((vic_owner_bit & ~in_i.fence) != '0);
  assign vic_lost = is_owned(in_i.victim.state) && !vic_owner_live;
  assign vic_holders    = vic_owner_live ? vic_owner_bit
                        : (in_i.victim.state == DIR_S) ? (in_i.victim.sharers & ~in_i.fence) : '0;
  assign need_vic_trk = (vic_holders != '0);
  assign vic_copy = vic_valid && (in_i.victim.dirty || vic_lost);
  assign need_wb = vic_copy || need_vic_trk;
  assign full_write = is_dma && op.dma_write && op.dma_full_mask;

  // A full-line DMA write over a dirty victim still reads memory, because the
  // victim way cannot be read for the writeback and written in the same slot.
  assign need_read = !full_write || vic_copy;

  // A DMA write that reads memory stays clean until its fill merges, so that
  // a set recall never writes the unmerged array copy over the fill's write.
  always_comb begin
    fresh         = '0;
    fresh.tag     = TagW'(op.line >> SetIdxW);
    fresh.state   = is_dma ? DIR_V : (get_s ? DIR_E : DIR_M);
    fresh.owner   = is_dma ? '0 : req;
    fresh.sharers = '0;
    fresh.dirty   = is_dma && op.dma_write && !need_read;
    fresh.poison  = 1'b0;
  end

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_comb begin
    dir_entry_t next;
    proto_out_t out;

    out  = idle_out(in_i.hit_way, in_i.entry);
    next = entry;

    // An op whose line took a victim tracker ahead of it parks before any
    // error answer, because its tracker may retire only as the line's head.
    if (in_i.head_lost) begin
      out = with_park(out, TRK_PARK_HEAD, RES_VICTIM_TRK);

    end else if (!known) begin
      out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);

    end else if (!is_dma && ((req_bit & in_i.fence) != '0)) begin
      out = with_error(out, op.source, op.trk_valid, ERR_FENCED);

    end else if (in_i.set_double_error) begin
      out = with_recall_wait(out, op.trk_valid, in_i.recall_ready);

    end else if (in_i.hit && !is_stable(entry.state)) begin
      // same-line requests are serialized, so this is a broken chain
      out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);

      // ----------------------------------------------------------------------
      // PutS and PutM
      // ----------------------------------------------------------------------
    end else if (put_s || put_m) begin
      out = with_retire(out, op.trk_valid);
      if (in_i.hit && owner_is_req && put_s && (entry.state == DIR_M)) begin
        // an M owner cannot drop its line clean
        out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);
      end else begin
        out = with_fwd(out, OP_PUT_ACK, req_bit);
        if (in_i.hit && owner_is_req) begin
          next.state = DIR_V;
          next.owner = '0;
          if (put_m) begin
            next.dirty  = 1'b1;
            next.poison = op.poison;
            out         = with_array_write(out, DSRC_LBUF);
          end
          out = with_dir(out, in_i.hit_way, next);
        end else if (in_i.hit && (entry.state == DIR_S) && ((entry.sharers & req_bit) != '0)) begin
          next.sharers = entry.sharers & ~req_bit;
          if ((next.sharers & ~in_i.fence) == '0) begin
            next.state   = DIR_V;
            next.sharers = '0;
          end
          out = with_dir(out, in_i.hit_way, next);
        end
      end

      // ----------------------------------------------------------------------
      // Agent GetS and GetM on a hit
      // ----------------------------------------------------------------------
    end else if (in_i.hit && !is_dma) begin
      out.rrip_touch = 1'b1;
      if (owner_is_req) begin
        out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);
        out.rrip_touch = 1'b0;

      end else if (owner_live) begin
        next.state = get_s ? DIR_SD : DIR_MD;
        out = with_dir(out, in_i.hit_way, next);
        out = with_fwd(out, get_s ? OP_FWD_GETS : OP_FWD_GETM, owner_bit);
        out = with_wait(out, owner_bit, 1'b1, entry.owner);

      end else if (get_m && (other_sharers != '0)) begin
        next.state = DIR_SMA;
        out = with_dir(out, in_i.hit_way, next);
        out = with_fwd(out, OP_INV, other_sharers);
        out = with_wait(out, other_sharers, 1'b0, '0);

      end else if (get_s && (entry.state == DIR_S)) begin
        next.sharers = entry.sharers | req_bit;
        out = with_dir(out, in_i.hit_way, next);
        out = with_data(out, req, GRANT_S, entry.poison, DSRC_ARRAY);
        out = with_retire(out, op.trk_valid);

      end else begin
        // V, S with no other live sharer, or E and M whose owner is fenced
        next.state   = get_s ? DIR_E : DIR_M;
        next.owner   = req;
        next.sharers = '0;
        if (owner_lost) begin
          next.dirty  = 1'b1;
          next.poison = 1'b1;
        end
        out = with_dir(out, in_i.hit_way, next);
        out = with_data(out, req, get_s ? GRANT_E : GRANT_M, next.poison, DSRC_ARRAY);
        out = with_retire(out, op.trk_valid);
      end

      // ----------------------------------------------------------------------
      // DMA line on a hit
      // ----------------------------------------------------------------------
    end else if (in_i.hit) begin
      out.rrip_touch = 1'b1;
      if (op.dma_coherent && (holders != '0)) begin
        next.state = owner_live ? ((entry.state == DIR_E) ? DIR_EID : DIR_MID) : DIR_SIA;
        out = with_dir(out, in_i.hit_way, next);
        out = with_fwd(out, owner_live ? OP_FWD_GETM : OP_INV, holders);
        out = with_wait(out, holders, owner_live, entry.owner);
      end else begin
        if (op.dma_coherent) begin
          next.state   = DIR_V;
          next.owner   = '0;
          next.sharers = '0;
          if (owner_lost) begin
            next.dirty  = 1'b1;
            next.poison = 1'b1;
          end
        end
        if (!op.dma_write) begin
          out = with_dma(out, next.poison, DSRC_ARRAY);
          out = with_retire(out, op.trk_valid);
        end else if (op.dma_full_mask) begin
          next.dirty = 1'b1;
          next.poison = 1'b0;
          out = with_array_write(out, DSRC_LBUF);
          out = with_dma(out, 1'b0, DSRC_NONE);
          out = with_retire(out, op.trk_valid);
        end else begin
          // the merge write two slots behind sends the ack and retires
          next.dirty        = 1'b1;
          out.array_read    = 1'b1;
          out.merge_pending = 1'b1;
        end
        if (next != entry) out = with_dir(out, in_i.hit_way, next);
      end

      // ----------------------------------------------------------------------
      // Miss
      // ----------------------------------------------------------------------
    end else if (!in_i.victim_found) begin
      out = with_park(out, TRK_PARK_SET, RES_VICTIM_TRK);

    end else if (need_vic_trk && !in_i.vic_trk_avail) begin
      out = with_park(out, TRK_PARK_RES, RES_VICTIM_TRK);

    end else if (need_read && !in_i.read_avail) begin
      out = with_park(out, TRK_PARK_RES, RES_READ);

    end else if (need_wb && !in_i.wb_avail) begin
      out = with_park(out, TRK_PARK_RES, RES_WB_ENTRY);

    end else begin
      out            = with_dir(out, in_i.victim_way, fresh);
      out.rrip_touch = 1'b1;

      // The victim leaves the directory now. A recalled victim is written
      // once, after its holders have answered.
      if (need_vic_trk) out = with_wb_hold(out, in_i.victim.dirty, in_i.victim.poison);
      else if (need_wb) out = with_wb(out, 1'b1, DSRC_ARRAY, in_i.victim.poison || vic_lost);
      if (need_vic_trk) begin
        out.vic_trk_alloc   = 1'b1;
        out.vic_pending     = vic_holders;
        out.vic_owner_valid = vic_owner_live;
        out.vic_owner       = in_i.victim.owner;
        out                 = with_fwd(out, vic_owner_live ? OP_FWD_GETM : OP_INV, vic_holders);
        out.fwd_victim      = 1'b1;
      end

      // the fill path answers once memory data is in
      if (need_read) begin
        out.mem_read   = 1'b1;
        out.trk_action = TRK_WAIT_FILL;
        out.fill_merge = is_dma && op.dma_write;
        if (!is_dma) out.rsp_grant = get_s ? GRANT_E : GRANT_M;
      end else begin
        out = with_array_write(out, DSRC_LBUF);
        out = with_dma(out, 1'b0, DSRC_NONE);
        out = with_retire(out, op.trk_valid);
      end
    end

    out_o = out;
  end

endmodule
