// ============================================================================
// proto_corner.svh : required corner cases as decision sequences
// ============================================================================

task automatic run_corner();
  proto_in_t            in;
  proto_out_t           o;
  logic [NumAgents-1:0] req_b;
  logic [NumAgents-1:0] oth_b;

  req_b = bit_of(Req);
  oth_b = bit_of(Other);

  // ==========================================================================
  // PutM racing Fwd-GetM
  // ==========================================================================

  // Req owns A in M. Other asks for it while the PutM of Req is in flight.
  in = agent_in(OP_GETM, ent(DIR_M, Req, '0, 1'b0, 1'b0), Other);
  o = e_dir(blank(), HitWay, ent(DIR_MD, Req, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, req_b);
  o = e_wait(o, req_b, 1'b1, Req);
  o.rrip_touch = 1'b1;
  check("race_putm_fwd_getm_issue", in, o);

  // Req answers the forward from its MI_A state with dirty data.
  in = cpl_in(OP_GETM, SourceW'(Other), ent(DIR_MD, Req, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Other, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_data(o, Other, GRANT_M, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("race_putm_fwd_getm_complete", in, o);

  // The stale PutM then finds Other as owner: Put-Ack only, data dropped.
  in = agent_in(OP_PUTM, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  in.op.kind = OPK_REPLAY;
  check("race_putm_fwd_getm_stale_put", in, e_put_ack(blank(), Req));

  // ==========================================================================
  // Inclusive eviction of an M line whose PutM is in flight
  // ==========================================================================

  // A GetS miss for A takes the way of B, which Req holds in M.
  in = agent_in(OP_GETS, invalid_entry(), Other);
  in.victim = ent(DIR_M, Req, '0, 1'b0, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, req_b, 1'b1);
  o = e_wb_hold(o, 1'b0, 1'b0);
  o.vic_trk_alloc   = 1'b1;
  o.vic_pending     = req_b;
  o.vic_owner_valid = 1'b1;
  o.vic_owner       = Req;
  o.mem_read        = 1'b1;
  o.rsp_grant       = GRANT_E;
  o.rrip_touch      = 1'b1;
  o.trk_action      = TRK_WAIT_FILL;
  check("evict_putm_victim", in, o);

  // The PutM of B was allocated before the victim tracker took the line.
  in = agent_in(OP_PUTM, ent(DIR_M, Req, '0, 1'b0, 1'b0, LineB));
  in.op.line   = LineB;
  in.head_lost = 1'b1;
  check("evict_putm_parks", in, e_trk(blank(), TRK_PARK_HEAD));

  // A replay of a fenced requester that lost its head place parks too. Its
  // error answer waits until it is the head again.
  in = agent_in(OP_GETS, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  in.op.kind   = OPK_REPLAY;
  in.head_lost = 1'b1;
  in.fence     = req_b;
  check("fenced_head_lost_parks", in, e_trk(blank(), TRK_PARK_HEAD));

  // Req answers the Fwd-GetM with its dirty copy, which replaces the held
  // entry and goes to memory.
  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b1, 1'b1, '0);
  in.op.line = LineB;
  o = e_wb_release(blank(), 1'b0, DSRC_LBUF, 1'b0);
  o.trk_action = TRK_RETIRE;
  check("evict_putm_writeback", in, o);

  // The replayed PutM misses: Put-Ack, nothing else.
  in = agent_in(OP_PUTM, invalid_entry());
  in.op.kind = OPK_REPLAY;
  in.op.line = LineB;
  check("evict_putm_stale_put", in, e_put_ack(blank(), Req));

  // ==========================================================================
  // Miss to a set with every way transient or busy
  // ==========================================================================

  in = agent_in(OP_GETS, invalid_entry());
  in.victim_found = 1'b0;
  check("full_set_gets", in, e_trk(blank(), TRK_PARK_SET));

  in = agent_in(OP_GETM, invalid_entry());
  in.op.kind      = OPK_REPLAY;
  in.victim_found = 1'b0;
  check("full_set_getm_replay", in, e_trk(blank(), TRK_PARK_SET));

  in = dma_in(1'b1, 1'b1, 1'b0, invalid_entry());
  in.victim_found = 1'b0;
  check("full_set_dma", in, e_trk(blank(), TRK_PARK_SET));

  // once a way frees, the replay allocates it
  in = agent_in(OP_GETS, invalid_entry());
  in.op.kind = OPK_REPLAY;
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_E;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("full_set_replay_allocates", in, o);

  // ==========================================================================
  // Byte-masked coherent DMA write to a line a core holds in M
  // ==========================================================================

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_MID, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("masked_dma_recall", in, o);

  // The owner data sits under the inverse of the DMA mask in the line
  // buffer, so the whole line is written from there.
  in = cpl_in(OP_DMA_WRITE, DmaSrc, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  in.op.dma_coherent = 1'b1;
  in.op.dma_write    = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("masked_dma_complete", in, o);

  // A silent owner leaves the LLC copy, poisoned, to merge under the mask.
  in = cpl_in(OP_DMA_WRITE, DmaSrc, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b);
  in.op.dma_coherent = 1'b1;
  in.op.dma_write    = 1'b1;
  in.fence           = oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o.array_read    = 1'b1;
  o.merge_pending = 1'b1;
  check("masked_dma_owner_timeout", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  in.op.kind     = OPK_MERGE_WR;
  in.op.way      = HitWay;
  in.merge_armed = 1'b1;
  o = e_awrite(blank(), DSRC_MERGE);
  o = e_dma(o, 1'b1, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("masked_dma_owner_timeout_merge", in, o);

  // ==========================================================================
  // Double-bit error on a dirty victim
  // ==========================================================================

  // Data error: the dirty victim is written back from its array read, where
  // the data check adds the poison flag.
  in = agent_in(OP_GETM, invalid_entry());
  in.victim = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_wb(o, 1'b1, DSRC_ARRAY, 1'b0);
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_M;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("dirty_victim_data_error", in, o);

  // Tag error: the miss cannot trust the set, asks for a recall and parks.
  in = agent_in(OP_GETM, invalid_entry());
  in.victim           = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  in.set_double_error = 1'b1;
  o = e_trk(blank(), TRK_PARK_SET);
  o.set_recall = 1'b1;
  check("dirty_victim_tag_error", in, o);

  // A readable dirty way is written back before the broadcast.
  in = maint_in(OPK_MAINT, MNT_RECALL_WAY, invalid_entry(), 1'b0);
  in.set_double_error = 1'b1;
  in.victim           = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  in.victim_readable  = 1'b1;
  o = e_wb(blank(), 1'b1, DSRC_ARRAY, 1'b0);
  o.maint_done = 1'b1;
  check("dirty_victim_recall_writeback", in, o);

  // The broadcast waits for the ways still in use.
  in = maint_in(OPK_MAINT, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  in.set_busy         = 1'b1;
  check("dirty_victim_recall_waits", in, e_trk(blank(), TRK_PARK_SET));

  in = maint_in(OPK_REPLAY, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  o = e_fwd(blank(), OP_INV_SET, '1);
  o = e_wait(o, '1);
  o.wb_reserve = 1'b1;
  check("dirty_victim_recall_broadcast", in, o);

  in = maint_in(OPK_COMPLETE, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  o = e_trk(blank(), TRK_RETIRE);
  o.set_invalidate = 1'b1;
  o.wb_unreserve   = 1'b1;
  o.maint_done     = 1'b1;
  check("dirty_victim_recall_done", in, o);

  // the parked miss then replays on the rewritten set
  in = agent_in(OP_GETM, invalid_entry());
  in.op.kind = OPK_REPLAY;
  o = e_dir(blank(), VicWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_M;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("dirty_victim_replay", in, o);
endtask
