// ============================================================================
// eyd_proto_pkg.sv : protocol engine helper functions
// ============================================================================

package eyd_proto_pkg;

  import eyd_pkg::*;

  // Home-originated ops (maintenance, set recall) carry no message opcode.
  localparam logic [OpcodeW-1:0] OpHome = 8'h00;

  // ==========================================================================
  // Directory state classes
  // ==========================================================================

  function automatic logic is_stable(dir_state_e state);
    return state inside {DIR_I, DIR_V, DIR_S, DIR_E, DIR_M};
  endfunction

  function automatic logic is_owned(dir_state_e state);
    return state inside {DIR_E, DIR_M};
  endfunction

  function automatic logic [NumAgents-1:0] agent_bit(logic [AgentW-1:0] agent);
    logic [NumAgents-1:0] bits;
    bits = '0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (agent == AgentW'(a)) bits[a] = 1'b1;
    end
    return bits;
  endfunction

  function automatic logic is_dma_source(logic [SourceW-1:0] source);
    return source >= SourceW'(NumAgents);
  endfunction

  // Home ops and victim recalls carry SourceNone, which is also the source
  // number of DMA port 3, so they are told apart by kind and opcode.
  function automatic logic has_requester(op_kind_e kind, logic [OpcodeW-1:0] opcode);
    return (kind inside {OPK_REQ, OPK_DMA, OPK_ERR_RSP}) ||
        !(opcode inside {OpHome, OP_INV, OP_FWD_GETM});
  endfunction

  // ==========================================================================
  // Output builders
  // ==========================================================================

  function automatic proto_out_t idle_out(logic [WayW-1:0] hit_way, dir_entry_t entry);
    proto_out_t out;
    out              = '0;
    out.dir_way      = hit_way;
    out.dir_entry    = entry;
    out.trk_action   = TRK_NONE;
    out.trk_resource = RES_VICTIM_TRK;
    out.err_class    = ERR_UNEXPECTED;
    out.rsp_dsrc     = DSRC_NONE;
    out.dma_rsp_dsrc = DSRC_NONE;
    out.wb_dsrc      = DSRC_NONE;
    out.array_dsrc   = DSRC_NONE;
    return out;
  endfunction

  function automatic proto_out_t with_data(proto_out_t out, logic [AgentW-1:0] dest, grant_e grant,
                                           logic poison, data_src_e dsrc);
    out.rsp_valid  = 1'b1;
    out.rsp_opcode = OP_DATA_RSP;
    out.rsp_dest   = dest;
    out.rsp_grant  = grant;
    out.rsp_poison = poison;
    out.rsp_dsrc   = dsrc;
    if (dsrc == DSRC_ARRAY) out.array_read = 1'b1;
    return out;
  endfunction

  function automatic proto_out_t with_dma(proto_out_t out, logic poison, data_src_e dsrc);
    out.dma_rsp_valid  = 1'b1;
    out.dma_rsp_poison = poison;
    out.dma_rsp_dsrc   = dsrc;
    if (dsrc == DSRC_ARRAY) out.array_read = 1'b1;
    return out;
  endfunction

  function automatic proto_out_t with_fwd(proto_out_t out, opcode_e opcode,
                                          logic [NumAgents-1:0] dest);
    out.fwd_valid  = 1'b1;
    out.fwd_opcode = opcode;
    out.fwd_dest   = dest;
    return out;
  endfunction

  function automatic proto_out_t with_dir(proto_out_t out, logic [WayW-1:0] way, dir_entry_t entry);
    out.dir_write = 1'b1;
    out.dir_way   = way;
    out.dir_entry = entry;
    return out;
  endfunction

  function automatic proto_out_t with_wait(proto_out_t out, logic [NumAgents-1:0] pending,
                                           logic owner_valid, logic [AgentW-1:0] owner);
    out.trk_action      = TRK_WAIT_RSP;
    out.trk_pending     = pending;
    out.trk_owner_valid = owner_valid;
    out.trk_owner       = owner;
    return out;
  endfunction

  function automatic proto_out_t with_park(proto_out_t out, trk_action_e action,
                                           resource_e resource);
    out.trk_action   = action;
    out.trk_resource = resource;
    return out;
  endfunction

  function automatic proto_out_t with_wb(proto_out_t out, logic victim, data_src_e dsrc,
                                         logic poison);
    out.wb_alloc  = 1'b1;
    out.wb_victim = victim;
    out.wb_dsrc   = dsrc;
    out.wb_poison = poison;
    if (dsrc == DSRC_ARRAY) out.array_read = 1'b1;
    return out;
  endfunction

  // A recalled victim keeps its entry out of the write queue until the
  // recall completes. Only a dirty LLC copy is read from the array.
  function automatic proto_out_t with_wb_hold(proto_out_t out, logic dirty, logic poison);
    out          = with_wb(out, 1'b1, dirty ? DSRC_ARRAY : DSRC_NONE, poison);
    out.wb_hold  = 1'b1;
    out.wb_dirty = dirty;
    return out;
  endfunction

  // With keep set, the held LLC copy is written if it is dirty or poisoned,
  // and the entry is freed otherwise. Without keep the entry is written with
  // the new data and poison.
  function automatic proto_out_t with_wb_release(proto_out_t out, logic keep, data_src_e dsrc,
                                                 logic poison);
    out.wb_release = 1'b1;
    out.wb_keep    = keep;
    out.wb_dsrc    = dsrc;
    out.wb_poison  = poison;
    return out;
  endfunction

  function automatic proto_out_t with_array_write(proto_out_t out, data_src_e dsrc);
    out.array_write = 1'b1;
    out.array_dsrc  = dsrc;
    return out;
  endfunction

  // Error event, error response to the requester and the tracker freed.
  function automatic proto_out_t with_error(proto_out_t out, logic [SourceW-1:0] source,
                                            logic trk_valid, err_class_e cls);
    out.err_valid = 1'b1;
    out.err_class = cls;
    if (is_dma_source(source)) begin
      out.dma_rsp_valid = 1'b1;
      out.dma_rsp_error = 1'b1;
    end else begin
      out.rsp_valid  = 1'b1;
      out.rsp_opcode = OP_ERR_RSP;
      out.rsp_dest   = source[AgentW-1:0];
    end
    if (trk_valid) out.trk_action = TRK_RETIRE;
    return out;
  endfunction

  // Event logged without a message, tracker freed
  function automatic proto_out_t with_event(proto_out_t out, logic trk_valid, err_class_e cls);
    out.err_valid = 1'b1;
    out.err_class = cls;
    if (trk_valid) out.trk_action = TRK_RETIRE;
    return out;
  endfunction

  function automatic proto_out_t with_retire(proto_out_t out, logic trk_valid);
    if (trk_valid) out.trk_action = TRK_RETIRE;
    return out;
  endfunction

  // A set with an unreadable way waits for its recall. A tracker parks on the
  // set, or on the reserved trackers when the recall queue is full.
  function automatic proto_out_t with_recall_wait(proto_out_t out, logic trk_valid,
                                                  logic recall_ready);
    out.set_recall = recall_ready;
    if (!trk_valid) out.maint_retry = 1'b1;
    else if (recall_ready) out.trk_action = TRK_PARK_SET;
    else begin
      out.trk_action   = TRK_PARK_RES;
      out.trk_resource = RES_VICTIM_TRK;
    end
    return out;
  endfunction

endpackage
