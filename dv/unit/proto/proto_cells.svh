// ============================================================================
// proto_cells.svh : one check per protocol table cell
// ============================================================================

task automatic run_table();
  proto_in_t            in;
  proto_out_t           o;
  logic [NumAgents-1:0] req_b;
  logic [NumAgents-1:0] oth_b;
  logic [NumAgents-1:0] thr_b;
  logic [NumAgents-1:0] gone_b;

  req_b  = bit_of(Req);
  oth_b  = bit_of(Other);
  thr_b  = bit_of(Third);
  gone_b = bit_of(Gone);

  // ==========================================================================
  // GetS
  // ==========================================================================

  in = agent_in(OP_GETS, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_E, 1'b0, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("gets_v", in, o);

  in = agent_in(OP_GETS, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_dir(blank(), HitWay, ent(DIR_E, Req, '0, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_E, 1'b1, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("gets_v_poisoned", in, o);

  in = agent_in(OP_GETS, ent(DIR_S, '0, oth_b | thr_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b | thr_b, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("gets_s", in, o);

  in = agent_in(OP_GETS, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_SD, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETS, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("gets_e_other", in, o);

  in = agent_in(OP_GETS, ent(DIR_M, Other, '0, 1'b1, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_SD, Other, '0, 1'b1, 1'b0));
  o = e_fwd(o, OP_FWD_GETS, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("gets_m_other", in, o);

  in = agent_in(OP_GETS, ent(DIR_M, Gone, '0, 1'b0, 1'b0));
  in.fence = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_E, Req, '0, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_E, 1'b1, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("gets_m_fenced_owner", in, o);

  in = agent_in(OP_GETS, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_err(blank(), Req, ERR_UNEXPECTED);
  check("gets_from_owner", in, o);

  in = agent_in(OP_GETS, invalid_entry());
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_E;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("gets_miss", in, o);

  // ==========================================================================
  // GetM
  // ==========================================================================

  in = agent_in(OP_GETM, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("getm_v", in, o);

  in = agent_in(OP_GETM, ent(DIR_S, '0, req_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("getm_s_only_sharer", in, o);

  in = agent_in(OP_GETM, ent(DIR_S, '0, req_b | oth_b | thr_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_SMA, '0, req_b | oth_b | thr_b, 1'b0, 1'b0));
  o = e_fwd(o, OP_INV, oth_b | thr_b);
  o = e_wait(o, oth_b | thr_b);
  o.rrip_touch = 1'b1;
  check("getm_s_upgrade", in, o);

  in = agent_in(OP_GETM, ent(DIR_S, '0, oth_b | gone_b, 1'b0, 1'b0));
  in.fence = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_SMA, '0, oth_b | gone_b, 1'b0, 1'b0));
  o = e_fwd(o, OP_INV, oth_b);
  o = e_wait(o, oth_b);
  o.rrip_touch = 1'b1;
  check("getm_s_fenced_sharer_skipped", in, o);

  in = agent_in(OP_GETM, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_MD, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("getm_e_other", in, o);

  in = agent_in(OP_GETM, ent(DIR_M, Gone, '0, 1'b0, 1'b0));
  in.fence = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_M, 1'b1, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("getm_m_fenced_owner", in, o);

  in = agent_in(OP_GETM, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_err(blank(), Req, ERR_UNEXPECTED);
  check("getm_from_owner", in, o);

  in = agent_in(OP_GETM, invalid_entry());
  in.victim = ent(DIR_S, '0, oth_b | thr_b, 1'b0, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_INV, oth_b | thr_b, 1'b1);
  o = e_wb_hold(o, 1'b0, 1'b0);
  o.vic_trk_alloc = 1'b1;
  o.vic_pending   = oth_b | thr_b;
  o.mem_read      = 1'b1;
  o.rsp_grant     = GRANT_M;
  o.rrip_touch    = 1'b1;
  o.trk_action    = TRK_WAIT_FILL;
  check("getm_miss_shared_victim", in, o);

  // ==========================================================================
  // PutS
  // ==========================================================================

  in = agent_in(OP_PUTS, ent(DIR_S, '0, req_b | oth_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o = e_put_ack(o, Req);
  check("puts_sharer", in, o);

  in = agent_in(OP_PUTS, ent(DIR_S, '0, req_b, 1'b1, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_put_ack(o, Req);
  check("puts_last_sharer", in, o);

  in = agent_in(OP_PUTS, ent(DIR_S, '0, req_b | gone_b, 1'b0, 1'b0));
  in.fence = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_put_ack(o, Req);
  check("puts_last_live_sharer", in, o);

  in = agent_in(OP_PUTS, ent(DIR_E, Req, '0, 1'b1, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_put_ack(o, Req);
  check("puts_e_owner", in, o);

  in = agent_in(OP_PUTS, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_err(blank(), Req, ERR_UNEXPECTED);
  check("puts_m_owner", in, o);

  in = agent_in(OP_PUTS, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o = e_put_ack(blank(), Req);
  check("puts_stale_s", in, o);

  in = agent_in(OP_PUTS, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  o = e_put_ack(blank(), Req);
  check("puts_stale_e", in, o);

  in = agent_in(OP_PUTS, invalid_entry());
  o = e_put_ack(blank(), Req);
  check("puts_miss", in, o);

  // ==========================================================================
  // PutM
  // ==========================================================================

  in = agent_in(OP_PUTM, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_put_ack(o, Req);
  check("putm_m_owner", in, o);

  in = agent_in(OP_PUTM, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  in.op.poison = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_awrite(o, DSRC_LBUF);
  o = e_put_ack(o, Req);
  check("putm_e_owner_poisoned", in, o);

  in = agent_in(OP_PUTM, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  o = e_put_ack(blank(), Req);
  check("putm_stale_m", in, o);

  in = agent_in(OP_PUTM, ent(DIR_S, '0, req_b | oth_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o = e_put_ack(o, Req);
  check("putm_sharer", in, o);

  in = agent_in(OP_PUTM, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_put_ack(blank(), Req);
  check("putm_stale_v", in, o);

  in = agent_in(OP_PUTM, invalid_entry());
  o = e_put_ack(blank(), Req);
  check("putm_miss", in, o);

  // ==========================================================================
  // Requests that wait or fail
  // ==========================================================================

  in = agent_in(OP_GETS, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  in.fence = req_b;
  o = e_err(blank(), Req, ERR_FENCED);
  check("requester_fenced", in, o);

  in = agent_in(OP_GETM, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  in.head_lost = 1'b1;
  check("head_lost", in, e_trk(blank(), TRK_PARK_HEAD));

  in = agent_in(OP_GETS, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  in.set_double_error = 1'b1;
  o = e_trk(blank(), TRK_PARK_SET);
  o.set_recall = 1'b1;
  check("tag_double_recall", in, o);

  in = agent_in(OP_PUTM, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  in.set_double_error = 1'b1;
  in.recall_ready     = 1'b0;
  check("tag_double_recall_full", in, e_trk(blank(), TRK_PARK_RES, RES_VICTIM_TRK));

  in = agent_in(OP_GETS, invalid_entry());
  in.victim_found = 1'b0;
  check("miss_no_way", in, e_trk(blank(), TRK_PARK_SET));

  in = agent_in(OP_GETS, invalid_entry());
  in.victim        = ent(DIR_E, Other, '0, 1'b0, 1'b0, LineB);
  in.vic_trk_avail = 1'b0;
  check("miss_no_victim_trk", in, e_trk(blank(), TRK_PARK_RES, RES_VICTIM_TRK));

  in = agent_in(OP_GETS, invalid_entry());
  in.read_avail = 1'b0;
  check("miss_no_read", in, e_trk(blank(), TRK_PARK_RES, RES_READ));

  in = agent_in(OP_GETS, invalid_entry());
  in.victim   = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  in.wb_avail = 1'b0;
  check("miss_no_wb", in, e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = agent_in(OP_GETS, invalid_entry());
  in.victim = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_wb(o, 1'b1, DSRC_ARRAY, 1'b0);
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_E;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("miss_dirty_victim", in, o);

  in = agent_in(OP_GETS, invalid_entry());
  in.victim = ent(DIR_M, Other, '0, 1'b0, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b, 1'b1);
  o = e_wb_hold(o, 1'b0, 1'b0);
  o.vic_trk_alloc   = 1'b1;
  o.vic_pending     = oth_b;
  o.vic_owner_valid = 1'b1;
  o.vic_owner       = Other;
  o.mem_read        = 1'b1;
  o.rsp_grant       = GRANT_E;
  o.rrip_touch      = 1'b1;
  o.trk_action      = TRK_WAIT_FILL;
  check("miss_owned_victim", in, o);

  // a dirty owned victim keeps the LLC copy in its held entry
  in.victim = ent(DIR_M, Other, '0, 1'b1, 1'b1, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b, 1'b1);
  o = e_wb_hold(o, 1'b1, 1'b1);
  o.vic_trk_alloc   = 1'b1;
  o.vic_pending     = oth_b;
  o.vic_owner_valid = 1'b1;
  o.vic_owner       = Other;
  o.mem_read        = 1'b1;
  o.rsp_grant       = GRANT_E;
  o.rrip_touch      = 1'b1;
  o.trk_action      = TRK_WAIT_FILL;
  check("miss_owned_dirty_victim", in, o);

  in.wb_avail = 1'b0;
  check("miss_owned_victim_no_wb", in, e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = agent_in(OP_GETS, invalid_entry());
  in.victim = ent(DIR_E, Gone, '0, 1'b0, 1'b0, LineB);
  in.fence  = gone_b;
  o = e_dir(blank(), VicWay, ent(DIR_E, Req, '0, 1'b0, 1'b0));
  o = e_wb(o, 1'b1, DSRC_ARRAY, 1'b1);
  o.mem_read   = 1'b1;
  o.rsp_grant  = GRANT_E;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("miss_victim_fenced_owner", in, o);

  in = agent_in(OP_INV_ACK, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  check("unknown_opcode", in, e_err(blank(), Req, ERR_UNEXPECTED));

  in = agent_in(OP_GETS, ent(DIR_SD, Other, '0, 1'b0, 1'b0));
  check("transient_hit", in, e_err(blank(), Req, ERR_UNEXPECTED), 1'b0);

  in = agent_in(OP_GETS, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  in.op.kind      = OPK_ERR_RSP;
  in.op.trk_valid = 1'b0;
  check("duplicate_agent", in, e_err(blank(), Req, ERR_DUPLICATE, 1'b0));

  in = dma_in(1'b0, 1'b1, 1'b0, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  in.op.kind      = OPK_ERR_RSP;
  in.op.trk_valid = 1'b0;
  o = e_dma(blank(), 1'b0, DSRC_NONE, 1'b1);
  o.err_valid = 1'b1;
  o.err_class = ERR_DUPLICATE;
  check("duplicate_dma", in, o);

  // ==========================================================================
  // DMA lines
  // ==========================================================================

  in = dma_in(1'b0, 1'b1, 1'b0, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_SIA, '0, oth_b, 1'b0, 1'b0));
  o = e_fwd(o, OP_INV, oth_b);
  o = e_wait(o, oth_b);
  o.rrip_touch = 1'b1;
  check("dma_read_s", in, o);

  in = dma_in(1'b0, 1'b1, 1'b0, ent(DIR_E, Other, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_EID, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("dma_read_e", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_MID, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  o.rrip_touch = 1'b1;
  check("dma_write_m", in, o);

  in = dma_in(1'b0, 1'b1, 1'b0, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_dma(blank(), 1'b1, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_read_v_poisoned", in, o);

  in = dma_in(1'b1, 1'b1, 1'b1, ent(DIR_V, '0, '0, 1'b0, 1'b1));
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_write_full_v", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o.array_read    = 1'b1;
  o.merge_pending = 1'b1;
  o.rrip_touch    = 1'b1;
  check("dma_write_partial_v", in, o);

  in = dma_in(1'b0, 1'b0, 1'b0, ent(DIR_M, Other, '0, 1'b0, 1'b0));
  o = e_dma(blank(), 1'b0, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_llc_read_m", in, o);

  in = dma_in(1'b1, 1'b0, 1'b1, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_llc_write_s", in, o);

  in = dma_in(1'b0, 1'b1, 1'b0, ent(DIR_M, Gone, '0, 1'b0, 1'b0));
  in.fence = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_dma(o, 1'b1, DSRC_ARRAY);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_read_m_fenced_owner", in, o);

  in = dma_in(1'b0, 1'b1, 1'b0, invalid_entry());
  o = e_dir(blank(), VicWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o.mem_read   = 1'b1;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("dma_read_miss", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, invalid_entry());
  o = e_dir(blank(), VicWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o.mem_read   = 1'b1;
  o.fill_merge = 1'b1;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("dma_write_partial_miss", in, o);

  in = dma_in(1'b1, 1'b0, 1'b1, invalid_entry());
  o = e_dir(blank(), VicWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("dma_write_full_miss", in, o);

  in = dma_in(1'b1, 1'b1, 1'b1, invalid_entry());
  in.victim = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  o = e_dir(blank(), VicWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_wb(o, 1'b1, DSRC_ARRAY, 1'b0);
  o.mem_read   = 1'b1;
  o.fill_merge = 1'b1;
  o.rrip_touch = 1'b1;
  o.trk_action = TRK_WAIT_FILL;
  check("dma_write_full_miss_dirty_victim", in, o);

  // ==========================================================================
  // Completions of agent requests
  // ==========================================================================

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b0, '0);
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("sd_data_clean", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("sd_data_dirty", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b0, '0);
  in.op.rsp.data_poison = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b, 1'b0, 1'b1));
  o = e_data(o, Req, GRANT_S, 1'b1, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("sd_data_clean_poisoned", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, '0);
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("sd_owner_inv_ack", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b);
  in.fence = oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_S, 1'b1, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("sd_owner_timeout", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0, 1'b1);
  in.fence = req_b;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_err(o, Req, ERR_FENCED);
  check("sd_requester_fenced", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b, 1'b1);
  in.fence = req_b | oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_err(o, Req, ERR_FENCED);
  check("sd_both_fenced", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("md_data_dirty", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b0, '0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("md_data_clean", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b1, 1'b0), 1'b0, 1'b0, '0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("md_clean_inv_ack", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b);
  in.fence = oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_M, 1'b1, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("md_owner_timeout", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0, 1'b1);
  in.fence = req_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_err(o, Req, ERR_FENCED);
  check("md_requester_fenced", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_SMA, '0, req_b | oth_b, 1'b0, 1'b0), 1'b0, 1'b0, '0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("sma_acks", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_SMA, '0, oth_b | thr_b, 1'b0, 1'b0), 1'b0, 1'b0, thr_b);
  in.fence = thr_b;
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("sma_sharer_timeout", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_SMA, '0, oth_b, 1'b0, 1'b0), 1'b0, 1'b0, '0, 1'b1);
  in.fence = req_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_err(o, Req, ERR_FENCED);
  check("sma_requester_fenced", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, '0);
  check("completion_wrong_state", in, e_err(blank(), Req, ERR_UNEXPECTED));

  // ==========================================================================
  // Completions of DMA lines
  // ==========================================================================

  in = cpl_in(OP_DMA_READ, DmaSrc, ent(DIR_EID, Other, '0, 1'b0, 1'b0), 1'b1, 1'b0, '0);
  in.op.dma_coherent = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_dma(o, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("dma_read_eid_clean", in, o);

  in = cpl_in(OP_DMA_READ, DmaSrc, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  in.op.dma_coherent = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_LBUF);
  o.trk_action = TRK_RETIRE;
  check("dma_read_mid_dirty", in, o);

  in = cpl_in(OP_DMA_READ, DmaSrc, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b);
  in.op.dma_coherent = 1'b1;
  in.fence = oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_dma(o, 1'b1, DSRC_ARRAY);
  o.trk_action = TRK_RETIRE;
  check("dma_read_mid_timeout", in, o);

  in = cpl_in(OP_DMA_WRITE, DmaSrc, ent(DIR_SIA, '0, oth_b, 1'b0, 1'b0), 1'b0, 1'b0, '0);
  in.op.dma_coherent = 1'b1;
  in.op.dma_write    = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o.array_read    = 1'b1;
  o.merge_pending = 1'b1;
  check("dma_write_partial_sia", in, o);

  in = cpl_in(OP_DMA_WRITE, DmaSrc, ent(DIR_EID, Other, '0, 1'b0, 1'b1), 1'b0, 1'b0, oth_b);
  in.op.dma_coherent  = 1'b1;
  in.op.dma_write     = 1'b1;
  in.op.dma_full_mask = 1'b1;
  in.fence = oth_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("dma_write_full_eid_timeout", in, o);

  // ==========================================================================
  // Completions of victim recalls
  // ==========================================================================

  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b1, 1'b1, '0);
  in.op.line = LineB;
  o = e_wb_release(blank(), 1'b0, DSRC_LBUF, 1'b0);
  o.trk_action = TRK_RETIRE;
  check("victim_owner_dirty", in, o);

  in.op.rsp.data_poison = 1'b1;
  o = e_wb_release(blank(), 1'b0, DSRC_LBUF, 1'b1);
  o.trk_action = TRK_RETIRE;
  check("victim_owner_dirty_poisoned", in, o);

  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b0, 1'b0, '0);
  o = e_wb_release(blank(), 1'b1, DSRC_NONE, 1'b0);
  o.trk_action = TRK_RETIRE;
  check("victim_owner_clean", in, o);

  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b1, 1'b0, '0);
  in.op.rsp.data_poison = 1'b1;
  check("victim_owner_clean_poisoned", in, o);

  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b0, 1'b0, oth_b);
  in.fence = oth_b;
  o = e_wb_release(blank(), 1'b1, DSRC_NONE, 1'b1);
  o.trk_action = TRK_RETIRE;
  check("victim_owner_timeout", in, o);

  in = cpl_in(OP_INV, SourceNone, invalid_entry(), 1'b0, 1'b0, thr_b);
  in.fence = thr_b;
  o = e_wb_release(blank(), 1'b1, DSRC_NONE, 1'b0);
  o.trk_action = TRK_RETIRE;
  check("victim_sharer_timeout", in, o);

  // the release needs no free entry
  in = cpl_in(OP_FWD_GETM, SourceNone, invalid_entry(), 1'b1, 1'b1, '0);
  in.wb_avail = 1'b0;
  o = e_wb_release(blank(), 1'b0, DSRC_LBUF, 1'b0);
  o.trk_action = TRK_RETIRE;
  check("victim_no_free_wb", in, o);

  // a victim replay has no summary and writes its held copy poisoned
  in = base_in(OPK_REPLAY, OP_FWD_GETM, SourceNone, LineB);
  o = e_wb_release(blank(), 1'b1, DSRC_NONE, 1'b1);
  o.trk_action = TRK_RETIRE;
  check("victim_replay", in, o);

  // ==========================================================================
  // Fill ops and merge writes
  // ==========================================================================

  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, SourceW'(Req));
  in.hit   = 1'b1;
  in.entry = ent(DIR_E, Req, '0, 1'b0, 1'b0);
  o = e_dir(blank(), HitWay, ent(DIR_E, Req, '0, 1'b0, 1'b1));
  o = e_awrite(o, DSRC_FILL);
  o = e_data(o, Req, GRANT_E, 1'b1, DSRC_FILL);
  o.trk_action = TRK_RETIRE;
  check("fill_err_gets", in, o);

  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, DmaSrc);
  in.hit   = 1'b1;
  in.entry = ent(DIR_V, '0, '0, 1'b0, 1'b0);
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b1));
  o = e_awrite(o, DSRC_FILL);
  o = e_dma(o, 1'b1, DSRC_FILL);
  o.trk_action = TRK_RETIRE;
  check("fill_err_dma_read", in, o);

  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, DmaSrc);
  in.op.dma_write = 1'b1;
  in.hit          = 1'b1;
  in.entry        = ent(DIR_V, '0, '0, 1'b1, 1'b0);
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_awrite(o, DSRC_FMRG);
  o = e_dma(o, 1'b1, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("fill_err_dma_write", in, o);

  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, DmaSrc);
  in.op.dma_write     = 1'b1;
  in.op.dma_full_mask = 1'b1;
  in.hit              = 1'b1;
  in.entry            = ent(DIR_V, '0, '0, 1'b1, 1'b0);
  o = e_awrite(blank(), DSRC_FMRG);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("fill_err_dma_write_full", in, o);

  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, SourceW'(Req));
  in.op.rsp.data_dirty = 1'b1;
  in.hit   = 1'b1;
  in.entry = ent(DIR_M, Req, '0, 1'b0, 1'b0);
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b1));
  o = e_awrite(o, DSRC_FILL);
  o = e_data(o, Req, GRANT_M, 1'b1, DSRC_FILL);
  o.trk_action = TRK_RETIRE;
  check("fill_err_lost_line", in, o);

  in = base_in(OPK_FILL_MRG, OP_DATA_RSP, SourceW'(Req));
  in.fence = req_b;
  in.hit   = 1'b1;
  in.entry = ent(DIR_E, Req, '0, 1'b0, 1'b0);
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o = e_awrite(o, DSRC_FILL);
  o = e_err(o, Req, ERR_FENCED);
  check("fill_requester_fenced", in, o);

  in = base_in(OPK_FILL_MRG, OP_DATA_RSP, DmaSrc);
  in.op.dma_write = 1'b1;
  in.hit          = 1'b1;
  in.entry        = ent(DIR_V, '0, '0, 1'b1, 1'b0);
  o = e_awrite(blank(), DSRC_FMRG);
  o = e_dma(o, 1'b0, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("fill_merge", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  in.op.kind     = OPK_MERGE_WR;
  in.op.way      = HitWay;
  in.merge_armed = 1'b1;
  o = e_awrite(blank(), DSRC_MERGE);
  o = e_dma(o, 1'b1, DSRC_NONE);
  o.trk_action = TRK_RETIRE;
  check("merge_write_dma", in, o);

  in = dma_in(1'b1, 1'b1, 1'b0, ent(DIR_MID, Other, '0, 1'b0, 1'b0));
  in.op.kind = OPK_MERGE_WR;
  check("merge_write_unarmed", in, blank());

  in = maint_in(OPK_MERGE_WR, MNT_FLUSH, ent(DIR_V, '0, '0, 1'b0, 1'b0), 1'b0);
  in.merge_armed = 1'b1;
  check("merge_write_scrub", in, e_awrite(blank(), DSRC_MERGE));

  // ==========================================================================
  // Maintenance
  // ==========================================================================

  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_V, '0, '0, 1'b1, 1'b0), 1'b1);
  o = e_dir(blank(), HitWay, invalid_entry());
  o = e_wb(o, 1'b0, DSRC_ARRAY, 1'b0);
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("flush_v_dirty", in, o);

  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_V, '0, '0, 1'b0, 1'b0), 1'b1);
  o = e_dir(blank(), HitWay, invalid_entry());
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("flush_v_clean", in, o);

  in = maint_in(OPK_MAINT, MNT_INVALIDATE, ent(DIR_V, '0, '0, 1'b1, 1'b0), 1'b1);
  o = e_dir(blank(), HitWay, invalid_entry());
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("invalidate_v_dirty", in, o);

  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b1);
  o = e_dir(blank(), HitWay, ent(DIR_MID, Other, '0, 1'b0, 1'b0));
  o = e_fwd(o, OP_FWD_GETM, oth_b);
  o = e_wait(o, oth_b, 1'b1, Other);
  check("flush_m", in, o);

  in = maint_in(OPK_MAINT, MNT_INVALIDATE, ent(DIR_S, '0, oth_b | thr_b, 1'b0, 1'b0), 1'b1);
  o = e_dir(blank(), HitWay, ent(DIR_SIA, '0, oth_b | thr_b, 1'b0, 1'b0));
  o = e_fwd(o, OP_INV, oth_b | thr_b);
  o = e_wait(o, oth_b | thr_b);
  check("invalidate_s", in, o);

  in = maint_in(OPK_MAINT, MNT_FLUSH, invalid_entry(), 1'b1);
  o = e_trk(blank(), TRK_RETIRE);
  o.maint_done = 1'b1;
  check("flush_miss", in, o);

  // the sequencer runs the recall itself, so the flush must not wait on it
  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_V, '0, '0, 1'b1, 1'b0), 1'b1);
  in.set_double_error = 1'b1;
  o = e_trk(blank(), TRK_RETIRE);
  o.set_recall  = 1'b1;
  o.maint_retry = 1'b1;
  check("flush_tag_double", in, o);

  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_V, '0, '0, 1'b1, 1'b0), 1'b1);
  in.wb_avail = 1'b0;
  check("flush_no_wb", in, e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = maint_in(OPK_MAINT, MNT_FLUSH, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b0);
  o = blank();
  o.maint_retry = 1'b1;
  check("flush_recall_without_tracker", in, o);

  in = maint_in(OPK_COMPLETE, MNT_FLUSH, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1);
  in.op.rsp.data_valid = 1'b1;
  in.op.rsp.data_dirty = 1'b1;
  o = e_dir(blank(), HitWay, invalid_entry());
  o = e_wb(o, 1'b0, DSRC_LBUF, 1'b0);
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("flush_mid_data", in, o);

  in = maint_in(OPK_COMPLETE, MNT_INVALIDATE, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1);
  in.op.rsp.data_valid = 1'b1;
  in.op.rsp.data_dirty = 1'b1;
  o = e_dir(blank(), HitWay, invalid_entry());
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("invalidate_mid_data", in, o);

  in = maint_in(OPK_COMPLETE, MNT_FLUSH, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1);
  in.op.rsp.data_valid = 1'b1;
  in.op.rsp.data_dirty = 1'b1;
  in.wb_avail          = 1'b0;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o.trk_action  = TRK_RETIRE;
  o.maint_retry = 1'b1;
  check("flush_mid_no_wb", in, o);

  in = maint_in(OPK_COMPLETE, MNT_FLUSH, ent(DIR_EID, Other, '0, 1'b0, 1'b0), 1'b1);
  in.op.rsp.missing = oth_b;
  in.op.rsp.timeout = 1'b1;
  in.fence          = oth_b;
  o = e_dir(blank(), HitWay, invalid_entry());
  o = e_wb(o, 1'b0, DSRC_ARRAY, 1'b1);
  o.trk_action = TRK_RETIRE;
  o.maint_done = 1'b1;
  check("flush_eid_timeout", in, o);

  in = maint_in(OPK_MAINT, MNT_SET_RECALL, invalid_entry(), 1'b1);
  o = e_trk(blank(), TRK_RETIRE);
  o.maint_done = 1'b1;
  check("recall_not_needed", in, o);

  in = maint_in(OPK_MAINT, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  in.set_busy         = 1'b1;
  check("recall_set_busy", in, e_trk(blank(), TRK_PARK_SET));

  in = maint_in(OPK_MAINT, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  in.fence            = gone_b;
  o = e_fwd(blank(), OP_INV_SET, ~gone_b);
  o = e_wait(o, ~gone_b);
  o.wb_reserve = 1'b1;
  check("recall_broadcast", in, o);

  // the broadcast waits for room for the data that may come back
  in.wb_recall_avail = 1'b0;
  check("recall_no_wb", in, e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = maint_in(OPK_COMPLETE, MNT_SET_RECALL, invalid_entry(), 1'b1);
  in.set_double_error = 1'b1;
  o = e_trk(blank(), TRK_RETIRE);
  o.set_invalidate = 1'b1;
  o.wb_unreserve   = 1'b1;
  o.maint_done     = 1'b1;
  check("recall_done", in, o);

  in = maint_in(OPK_MAINT, MNT_RECALL_WAY, invalid_entry(), 1'b0);
  in.set_double_error = 1'b1;
  in.victim           = ent(DIR_M, Other, '0, 1'b1, 1'b1, LineB);
  in.victim_readable  = 1'b1;
  o = e_wb(blank(), 1'b1, DSRC_ARRAY, 1'b1);
  o.maint_done = 1'b1;
  check("recall_way_dirty", in, o);

  in.victim_readable = 1'b0;
  o = blank();
  o.maint_done = 1'b1;
  check("recall_way_unreadable", in, o);

  in.victim_readable = 1'b1;
  in.victim          = ent(DIR_S, '0, oth_b, 1'b0, 1'b0, LineB);
  check("recall_way_clean", in, o);

  in.set_busy = 1'b1;
  o = blank();
  o.maint_retry = 1'b1;
  check("recall_way_busy", in, o);

  in = maint_in(OPK_MAINT, MNT_RECALL_WAY, invalid_entry(), 1'b0);
  in.set_double_error = 1'b1;
  in.victim           = ent(DIR_V, '0, '0, 1'b1, 1'b0, LineB);
  in.victim_readable  = 1'b1;
  in.wb_avail         = 1'b0;
  check("recall_way_no_wb", in, o);

  // a way left transient by a completion after the error was written by it
  in.victim_readable = 1'b1;
  in.wb_avail        = 1'b1;
  in.victim          = ent(DIR_SD, Other, '0, 1'b1, 1'b0, LineB);
  o                  = blank();
  o.maint_done       = 1'b1;
  check("recall_way_transient", in, o);

  in.victim = ent(DIR_MID, Other, '0, 1'b1, 1'b0, LineB);
  check("recall_way_transient_mid", in, o);

  // a clean E or M way of a fenced owner is a lost copy, written poisoned
  in.victim = ent(DIR_M, Other, '0, 1'b0, 1'b0, LineB);
  in.fence  = oth_b;
  o         = e_wb(blank(), 1'b1, DSRC_ARRAY, 1'b1);
  o.maint_done = 1'b1;
  check("recall_way_fenced_owner", in, o);

  in.fence = '0;
  o        = blank();
  o.maint_done = 1'b1;
  check("recall_way_live_owner", in, o);

  // ==========================================================================
  // Completions on a readable way of a set with an unreadable one
  // ==========================================================================

  // a dirty outcome goes to memory with its new poison bit, a lost copy too
  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b1, 1'b0), 1'b0, 1'b0, oth_b);
  in.fence            = oth_b;
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_S, 1'b1, DSRC_ARRAY);
  o = e_wb(o, 1'b0, DSRC_ARRAY, 1'b1);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("sd_owner_timeout_tag_double_peer", in, o);

  in.recall_ready = 1'b0;
  o.set_recall    = 1'b0;
  check("sd_owner_timeout_tag_double_peer_queue_full", in, o);

  in.recall_ready = 1'b1;
  in.wb_avail     = 1'b0;
  check("sd_owner_timeout_tag_double_peer_no_wb", in,
        e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b0, 1'b0), 1'b0, 1'b0, oth_b);
  in.fence            = oth_b;
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b1));
  o = e_data(o, Req, GRANT_M, 1'b1, DSRC_ARRAY);
  o = e_wb(o, 1'b0, DSRC_ARRAY, 1'b1);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("md_owner_timeout_tag_double_peer", in, o);

  in = cpl_in(OP_GETM, Req, ent(DIR_MD, Other, '0, 1'b1, 1'b0), 1'b0, 1'b0, '0);
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_M, Req, '0, 1'b1, 1'b0));
  o = e_data(o, Req, GRANT_M, 1'b0, DSRC_ARRAY);
  o = e_wb(o, 1'b0, DSRC_ARRAY, 1'b0);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("md_clean_inv_ack_tag_double_peer", in, o);

  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b1, '0);
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b, 1'b1, 1'b0));
  o = e_awrite(o, DSRC_LBUF);
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_LBUF);
  o = e_wb(o, 1'b0, DSRC_LBUF, 1'b0);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("sd_data_dirty_tag_double_peer", in, o);

  // a clean outcome leaves memory as it is
  in = cpl_in(OP_GETS, Req, ent(DIR_SD, Other, '0, 1'b0, 1'b0), 1'b1, 1'b0, '0);
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, req_b | oth_b, 1'b0, 1'b0));
  o = e_data(o, Req, GRANT_S, 1'b0, DSRC_LBUF);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("sd_data_clean_tag_double_peer", in, o);

  // a fill merged under DMA bytes goes to memory with the poison of the fill
  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, DmaSrc);
  in.op.dma_write     = 1'b1;
  in.hit              = 1'b1;
  in.entry            = ent(DIR_V, '0, '0, 1'b0, 1'b0);
  in.set_double_error = 1'b1;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o = e_awrite(o, DSRC_FMRG);
  o = e_dma(o, 1'b1, DSRC_NONE);
  o = e_wb(o, 1'b0, DSRC_FMRG, 1'b1);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("fill_err_dma_write_tag_double_peer", in, o);

  // without a writeback entry the fill is dropped and its request runs again
  in.wb_avail = 1'b0;
  o = e_trk(blank(), TRK_RESTART);
  o.set_recall = 1'b1;
  check("fill_err_dma_write_tag_double_peer_no_wb", in, o);

  in.recall_ready = 1'b0;
  check("fill_err_dma_write_tag_double_peer_no_wb_queue_full", in,
        e_trk(blank(), TRK_RESTART, RES_NONE));

  // a clean fill of a read leaves memory as it is
  in = base_in(OPK_FILL_ERR, OP_DATA_RSP, SourceW'(Req));
  in.hit              = 1'b1;
  in.entry            = ent(DIR_E, Req, '0, 1'b0, 1'b0);
  in.set_double_error = 1'b1;
  in.wb_avail         = 1'b0;
  o = e_dir(blank(), HitWay, ent(DIR_E, Req, '0, 1'b0, 1'b1));
  o = e_awrite(o, DSRC_FILL);
  o = e_data(o, Req, GRANT_E, 1'b1, DSRC_FILL);
  o.set_recall = 1'b1;
  o.trk_action = TRK_RETIRE;
  check("fill_err_gets_tag_double_peer", in, o);

  // a flush step without a writeback entry cannot leave its line to the recall
  in = maint_in(OPK_COMPLETE, MNT_FLUSH, ent(DIR_MID, Other, '0, 1'b0, 1'b0), 1'b1);
  in.op.rsp.data_valid = 1'b1;
  in.op.rsp.data_dirty = 1'b1;
  in.wb_avail          = 1'b0;
  in.set_double_error  = 1'b1;
  check("flush_mid_no_wb_tag_double_peer", in, e_trk(blank(), TRK_PARK_RES, RES_WB_ENTRY));

  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_S, '0, oth_b | gone_b, 1'b0, 1'b0), 1'b0);
  in.fence = gone_b;
  in.op.rsp.missing = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o.maint_done = 1'b1;
  check("release_sharer", in, o);

  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_S, '0, gone_b, 1'b0, 1'b0), 1'b0);
  in.fence = gone_b;
  in.op.rsp.missing = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b0, 1'b0));
  o.maint_done = 1'b1;
  check("release_last_sharer", in, o);

  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_M, Gone, '0, 1'b0, 1'b0), 1'b0);
  in.fence = gone_b;
  in.op.rsp.missing = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_V, '0, '0, 1'b1, 1'b1));
  o.maint_done = 1'b1;
  check("release_owner", in, o);

  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_V, '0, '0, 1'b1, 1'b0), 1'b0);
  in.fence = gone_b;
  in.op.rsp.missing = gone_b;
  o = blank();
  o.maint_done = 1'b1;
  check("release_untouched", in, o);

  // an agent that stays fenced keeps its entries
  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b0);
  in.fence = oth_b | gone_b;
  in.op.rsp.missing = gone_b;
  o = blank();
  o.maint_done = 1'b1;
  check("release_keeps_fenced_owner", in, o);

  in = maint_in(OPK_MAINT, MNT_RELEASE, ent(DIR_S, '0, oth_b | gone_b, 1'b0, 1'b0), 1'b0);
  in.fence = oth_b | gone_b;
  in.op.rsp.missing = gone_b;
  o = e_dir(blank(), HitWay, ent(DIR_S, '0, oth_b, 1'b0, 1'b0));
  o.maint_done = 1'b1;
  check("release_keeps_fenced_sharer", in, o);

  in = maint_in(OPK_MAINT, MNT_DIR_READ, invalid_entry(), 1'b0);
  o = blank();
  o.maint_done = 1'b1;
  check("dir_read", in, o);

  in = maint_in(OPK_MAINT, MNT_DIR_READ, invalid_entry(), 1'b0);
  in.set_double_error = 1'b1;
  o = blank();
  o.set_recall  = 1'b1;
  o.maint_retry = 1'b1;
  check("dir_read_tag_double", in, o);

  in = maint_in(OPK_MAINT, MNT_LOSS_CLEAR, invalid_entry(), 1'b0);
  o = blank();
  o.maint_done = 1'b1;
  check("loss_clear", in, o);

  in = maint_in(OPK_SCRUB, MNT_FLUSH, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b0);
  o = blank();
  o.array_read    = 1'b1;
  o.merge_pending = 1'b1;
  o.maint_done    = 1'b1;
  check("scrub_valid", in, o);

  in = maint_in(OPK_SCRUB, MNT_FLUSH, ent(DIR_M, Other, '0, 1'b0, 1'b0), 1'b0);
  in.hit_busy = 1'b1;
  o = blank();
  o.maint_done = 1'b1;
  check("scrub_busy", in, o);

  in = maint_in(OPK_SCRUB, MNT_FLUSH, invalid_entry(), 1'b0);
  o = blank();
  o.maint_done = 1'b1;
  check("scrub_miss", in, o);
endtask
