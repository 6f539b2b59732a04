// ============================================================================
// eyd_proto_cpl.sv : protocol table for completions, fills and merges
// ============================================================================

module eyd_proto_cpl
  import eyd_pkg::*;
  import eyd_proto_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */  // victims, resources and recall inputs belong to requests
    input  proto_in_t  in_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output proto_out_t out_o
);

  // ==========================================================================
  // Op decode
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // completions read only the op fields they answer
  op_t                        op;
  /* verilator lint_on UNUSEDSIGNAL */
  dir_entry_t                 entry;
  logic                       is_dma;
  logic       [   AgentW-1:0] req;
  logic       [NumAgents-1:0] req_bit;
  logic                       victim_op;
  logic                       get_s;
  logic                       get_m;

  assign op        = in_i.op;
  assign entry     = in_i.entry;
  assign victim_op = (op.opcode == OP_INV) || (op.opcode == OP_FWD_GETM);
  assign is_dma    = !victim_op && is_dma_source(op.source);
  assign req       = op.source[AgentW-1:0];
  assign req_bit   = is_dma ? '0 : agent_bit(req);
  assign get_s     = !is_dma && (op.opcode == OP_GETS);
  assign get_m     = !is_dma && (op.opcode == OP_GETM);

  // ==========================================================================
  // Collected answers
  // ==========================================================================

  logic [NumAgents-1:0] owner_bit;
  logic                 owner_missing;
  logic                 data_keep;
  logic                 data_bad;
  logic                 lost;
  logic                 req_fenced;

  assign owner_bit = agent_bit(entry.owner);
  assign owner_missing = (op.rsp.missing & owner_bit) != '0;

  // owner data that differs from memory has to land in the LLC or memory
  assign data_keep = op.rsp.data_valid && op.rsp.data_dirty;
  assign data_bad = op.rsp.data_valid && op.rsp.data_poison;
  assign req_fenced = op.rsp.requester_fenced || ((req_bit & in_i.fence) != '0);

  // owner Data still to be kept when the way of the line is unreadable
  logic owner_line;

  assign owner_line = op.rsp.data_valid && !(is_dma && op.dma_write && op.dma_full_mask);

  // an E or M copy that never answered is gone
  assign lost          = (entry.state inside {DIR_SD, DIR_MD, DIR_EID, DIR_MID})
                         && owner_missing && !op.rsp.data_valid;

  function automatic data_src_e cpl_wb_src(logic merge_pending, logic array_write,
                                           data_src_e array_dsrc);
    if (merge_pending) return DSRC_MERGE;
    if (array_write && (array_dsrc == DSRC_LBUF)) return DSRC_LBUF;
    return DSRC_ARRAY;
  endfunction

  // ==========================================================================
  // Decision
  // ==========================================================================

  always_comb begin
    dir_entry_t next;
    proto_out_t out;
    logic       poison;
    data_src_e  wb_src;

    out    = idle_out(in_i.hit_way, in_i.entry);
    next   = entry;
    poison = 1'b0;
    wb_src = DSRC_NONE;

    case (op.kind)

      // ----------------------------------------------------------------------
      // Victim recall finished, the line has already left the directory
      // ----------------------------------------------------------------------
      // A victim replay has lost its answers and cannot tell whether memory
      // is current, so its held copy is written poisoned. Other replays go
      // to the request table.
      OPK_REPLAY: begin
        out = with_wb_release(out, 1'b1, DSRC_NONE, 1'b1);
        out = with_retire(out, op.trk_valid);
      end

      OPK_COMPLETE: begin
        if (victim_op) begin
          // Dirty owner Data replaces the held copy. A silent owner leaves the
          // held copy poisoned, and a clean answer writes it only if dirty.
          out = with_retire(out, op.trk_valid);
          if ((op.opcode == OP_FWD_GETM) && data_keep) begin
            out = with_wb_release(out, 1'b0, DSRC_LBUF, op.rsp.data_poison);
          end else begin
            out = with_wb_release(out, 1'b1, DSRC_NONE,
                                  (op.opcode == OP_FWD_GETM) && (op.rsp.missing != '0));
          end

          // --------------------------------------------------------------------
          // Own way unreadable: the request runs again after the set recall
          // --------------------------------------------------------------------
          // The set cannot take the outcome, so owner Data goes to memory,
          // where the request finds it when it runs again. A full-mask DMA
          // write replaces every byte and keeps nothing of the owner.
        end else if (!in_i.hit && in_i.set_double_error) begin
          if (!in_i.recall_ready) begin
            out = with_park(out, TRK_PARK_RES, RES_VICTIM_TRK);
          end else if (owner_line && !in_i.wb_avail) begin
            out = with_park(out, TRK_PARK_RES, RES_WB_ENTRY);
          end else begin
            out.set_recall = 1'b1;
            out.trk_action = TRK_RESTART;
            if (owner_line) out = with_wb(out, 1'b0, DSRC_LBUF, op.rsp.data_poison);
          end

        end else if (!in_i.hit) begin
          out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);

          // --------------------------------------------------------------------
          // GetS waiting for the owner
          // --------------------------------------------------------------------
        end else if (get_s && (entry.state == DIR_SD)) begin
          next.owner = '0;
          next.sharers = (op.rsp.requester_fenced ? '0 : req_bit)
                       | (op.rsp.data_valid ? owner_bit : '0);
          next.sharers = next.sharers & ~in_i.fence;
          next.state = (next.sharers != '0) ? DIR_S : DIR_V;
          if (data_keep) begin
            next.dirty = 1'b1;
            next.poison = op.rsp.data_poison;
            out = with_array_write(out, DSRC_LBUF);
          end else if (data_bad) begin
            next.poison = 1'b1;
          end else if (lost) begin
            next.dirty  = 1'b1;
            next.poison = 1'b1;
          end
          out = with_dir(out, in_i.hit_way, next);
          if (op.rsp.requester_fenced) out = with_error(out, op.source, op.trk_valid, ERR_FENCED);
          else if (op.rsp.data_valid)
            out = with_data(out, req, GRANT_S, op.rsp.data_poison, DSRC_LBUF);
          else out = with_data(out, req, GRANT_S, next.poison, DSRC_ARRAY);
          out = with_retire(out, op.trk_valid);

          // --------------------------------------------------------------------
          // GetM waiting for the owner or for the other sharers
          // --------------------------------------------------------------------
        end else if (get_m && (entry.state inside {DIR_MD, DIR_SMA})) begin
          next.sharers = '0;
          if (data_keep) begin
            next.dirty = 1'b1;
            next.poison = op.rsp.data_poison;
            out = with_array_write(out, DSRC_LBUF);
          end else if (data_bad) begin
            next.poison = 1'b1;
          end else if (lost) begin
            next.dirty  = 1'b1;
            next.poison = 1'b1;
          end
          if (op.rsp.requester_fenced) begin
            next.state = DIR_V;
            next.owner = '0;
            out = with_error(out, op.source, op.trk_valid, ERR_FENCED);
          end else begin
            next.state = DIR_M;
            next.owner = req;
            if (op.rsp.data_valid)
              out = with_data(out, req, GRANT_M, op.rsp.data_poison, DSRC_LBUF);
            else out = with_data(out, req, GRANT_M, next.poison, DSRC_ARRAY);
          end
          out = with_dir(out, in_i.hit_way, next);
          out = with_retire(out, op.trk_valid);

          // --------------------------------------------------------------------
          // Coherent DMA after its invalidation or recall, now on V
          // --------------------------------------------------------------------
        end else if (is_dma && (entry.state inside {DIR_SIA, DIR_EID, DIR_MID})) begin
          next.state   = DIR_V;
          next.owner   = '0;
          next.sharers = '0;
          if (lost) begin
            next.dirty  = 1'b1;
            next.poison = 1'b1;
          end
          out = with_retire(out, op.trk_valid);
          if (!op.dma_write) begin
            if (data_keep) begin
              next.dirty = 1'b1;
              next.poison = op.rsp.data_poison;
              out = with_array_write(out, DSRC_LBUF);
            end else if (data_bad) begin
              next.poison = 1'b1;
            end
            if (op.rsp.data_valid) out = with_dma(out, op.rsp.data_poison, DSRC_LBUF);
            else out = with_dma(out, next.poison, DSRC_ARRAY);
          end else if (op.rsp.data_valid || op.dma_full_mask) begin
            // owner bytes sit under the inverse of the DMA mask
            next.dirty = 1'b1;
            next.poison = op.rsp.data_valid && op.rsp.data_poison && !op.dma_full_mask;
            out = with_array_write(out, DSRC_LBUF);
            out = with_dma(out, next.poison, DSRC_NONE);
          end else begin
            next.dirty        = 1'b1;
            out.array_read    = 1'b1;
            out.merge_pending = 1'b1;
            out.trk_action    = TRK_NONE;
          end
          out = with_dir(out, in_i.hit_way, next);

        end else begin
          out = with_error(out, op.source, op.trk_valid, ERR_UNEXPECTED);
        end

        // A readable way in a set with an unreadable one completes, but the
        // set keeps its old copy, and the recall passes over a way left in a
        // transient state. A dirty outcome therefore goes to memory here with
        // its new poison bit, so a lost copy is written poisoned. The line is
        // the one written to the data array, the merge of a DMA write (the
        // same line that its merge write stores) or the array copy.
        if (!victim_op && in_i.hit && in_i.set_double_error) begin
          out.set_recall = in_i.recall_ready;
          if (out.dir_write && out.dir_entry.dirty) begin
            if (!in_i.wb_avail) begin
              out = with_park(idle_out(in_i.hit_way, in_i.entry), TRK_PARK_RES, RES_WB_ENTRY);
            end else begin
              wb_src = cpl_wb_src(out.merge_pending, out.array_write, out.array_dsrc);
              out = with_wb(out, 1'b0, wb_src, out.dir_entry.poison);
            end
          end
        end
      end

      // ----------------------------------------------------------------------
      // Memory fill that needs a slot: poisoned, merged under DMA bytes, or
      // for a requester fenced while its miss was in flight
      // ----------------------------------------------------------------------
      OPK_FILL_ERR, OPK_FILL_MRG: begin
        // Own way unreadable while the read was out. The fill is dropped and
        // the request runs again after the set recall, as a completion does.
        // The line buffer keeps the DMA bytes of a merged write for the rerun.
        if (!in_i.hit && in_i.set_double_error) begin
          out.set_recall = in_i.recall_ready;
          out.trk_action = TRK_RESTART;
          if (!in_i.recall_ready) out.trk_resource = RES_NONE;

        end else if (!in_i.hit) begin
          out = with_event(out, op.trk_valid, ERR_UNEXPECTED);
        end else begin
          // the fill path flags poison taken from the lost-line table or the
          // set loss flag as dirty, so that an eviction writes it back
          if (op.kind == OPK_FILL_ERR) begin
            next.poison = 1'b1;
            next.dirty  = entry.dirty || op.rsp.data_dirty;
          end
          // a full-mask DMA write replaces every byte of the poisoned fill
          if (is_dma && op.dma_write && op.dma_full_mask) next.poison = 1'b0;
          if (is_dma && op.dma_write) begin
            next.dirty = 1'b1;
            out = with_array_write(out, DSRC_FMRG);
            out = with_dma(out, next.poison, DSRC_NONE);
          end else if (is_dma) begin
            out = with_array_write(out, DSRC_FILL);
            out = with_dma(out, next.poison, DSRC_FILL);
          end else if (req_fenced) begin
            next.state = DIR_V;
            next.owner = '0;
            out = with_array_write(out, DSRC_FILL);
            out = with_error(out, op.source, op.trk_valid, ERR_FENCED);
          end else begin
            out = with_array_write(out, DSRC_FILL);
            out = with_data(out, req, (entry.state == DIR_M) ? GRANT_M : GRANT_E, next.poison,
                            DSRC_FILL);
          end
          if (next != entry) out = with_dir(out, in_i.hit_way, next);
          out = with_retire(out, op.trk_valid);
        end
      end

      // ----------------------------------------------------------------------
      // Second half of a read-modify-write
      // ----------------------------------------------------------------------
      OPK_MERGE_WR: begin
        if (in_i.merge_armed) begin
          out.dir_way = op.way;
          out = with_array_write(out, DSRC_MERGE);
          if (op.trk_valid && is_dma && op.dma_write) begin
            poison = in_i.hit && entry.poison;
            out = with_dma(out, poison, DSRC_NONE);
            out = with_retire(out, op.trk_valid);
          end
        end
      end

      // requests, DMA lines and maintenance go to the other tables
      default: ;
    endcase

    out_o = out;
  end

endmodule
