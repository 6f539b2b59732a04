// ============================================================================
// eyd_trk_if.sv : tracker file toward arbiter, pipeline and fill path
// ============================================================================

interface eyd_trk_if
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // allocation in stage A
  logic                         alloc_valid;
  logic                         alloc_reserved;
  op_t                          alloc_op;
  logic        [     LineW-1:0] alloc_data;
  logic        [  LineParW-1:0] alloc_parity;
  logic        [ LineBytes-1:0] alloc_mask;
  logic                         alloc_ready;
  logic        [      TrkW-1:0] alloc_id;
  logic                         alloc_chained;
  logic                         alloc_duplicate;
  logic        [NumSources-1:0] src_full;

  // allocation limits seen before a class is picked
  logic                         req_trk_free;
  logic                         rsv_trk_free;
  logic                         lb_claimed;

  // busy ways of one set, looked up in T1
  logic        [      SetW-1:0] busy_set;
  logic        [   NumWays-1:0] busy_ways;

  // tracker update from stage P
  logic                         upd_valid;
  logic        [      TrkW-1:0] upd_id;
  trk_action_e                  upd_action;
  resource_e                    upd_resource;
  logic        [ NumAgents-1:0] upd_pending;
  logic                         upd_owner_valid;
  logic        [    AgentW-1:0] upd_owner;
  logic        [      SetW-1:0] upd_set;
  logic        [      WayW-1:0] upd_way;

  // victim tracker taken in stage P, placed at the head of its line
  logic                         vic_avail;
  logic        [      TrkW-1:0] vic_id;
  logic                         vic_valid;
  op_t                          vic_op;
  logic        [ NumAgents-1:0] vic_pending;
  logic                         vic_owner_valid;
  logic        [    AgentW-1:0] vic_owner;
  logic        [      SetW-1:0] vic_set;
  logic        [      WayW-1:0] vic_way;

  // live victim tracker on the line of the op in P
  logic        [ LineAddrW-1:0] vic_query_line;
  logic        [      TrkW-1:0] vic_query_trk;
  logic                         vic_query_trk_valid;
  logic                         vic_query_hit;

  // line buffer read in P, data in W
  logic                         lb_rd_valid;
  logic        [      TrkW-1:0] lb_rd_id;
  logic        [     LineW-1:0] lb_rd_data;
  logic        [  LineParW-1:0] lb_rd_parity;
  logic        [ LineBytes-1:0] lb_rd_mask;

  // replays and completions toward the arbiter
  logic                         wake_valid;
  logic                         wake_ready;
  op_t                          wake_op;

  // inbound responses, never refused
  logic                         rsp_valid;
  msg_t                         rsp_msg;

  // Inv-Set data of a live set recall, toward the writeback buffer
  logic                         set_data_valid;
  logic        [ LineAddrW-1:0] set_data_line;
  logic        [   SourceW-1:0] set_data_source;
  logic        [     LineW-1:0] set_data;
  logic        [  LineParW-1:0] set_data_parity;
  logic                         set_data_poison;

  // fill written and answered
  logic                         fill_done_valid;
  logic        [      TrkW-1:0] fill_done_id;

  // forward, Inv or Inv-Set leaving the slice
  logic                         fwd_sent_valid;
  logic        [      TrkW-1:0] fwd_sent_trk;

  // resources returned
  logic                         read_free;
  logic                         wb_free;

  // fences
  logic        [ NumAgents-1:0] fence;
  logic        [ NumAgents-1:0] fence_req;
  logic        [ NumAgents-1:0] names_agent;

  // status
  logic        [        TrkW:0] live_count;

  modport trk(
      input alloc_valid, alloc_reserved, alloc_op, alloc_data, alloc_parity, alloc_mask,
      output alloc_ready, alloc_id, alloc_chained, alloc_duplicate, src_full,
      output req_trk_free, rsv_trk_free, lb_claimed,
      input busy_set,
      output busy_ways,
      input upd_valid, upd_id, upd_action, upd_resource, upd_pending, upd_owner_valid,
      input upd_owner, upd_set, upd_way,
      output vic_avail, vic_id,
      input vic_valid, vic_op, vic_pending, vic_owner_valid, vic_owner, vic_set, vic_way,
      input vic_query_line, vic_query_trk, vic_query_trk_valid,
      output vic_query_hit,
      input lb_rd_valid, lb_rd_id,
      output lb_rd_data, lb_rd_parity, lb_rd_mask,
      output wake_valid, wake_op,
      input wake_ready,
      input rsp_valid, rsp_msg,
      output set_data_valid, set_data_line, set_data_source, set_data, set_data_parity,
      output set_data_poison,
      input fill_done_valid, fill_done_id,
      input fwd_sent_valid, fwd_sent_trk,
      input read_free, wb_free,
      input fence,
      output fence_req, names_agent, live_count
  );

  modport arb(
      output alloc_valid, alloc_reserved, alloc_op, alloc_data, alloc_parity, alloc_mask,
      input alloc_ready, alloc_id, alloc_chained, alloc_duplicate, src_full,
      input req_trk_free, rsv_trk_free, lb_claimed,
      input wake_valid, wake_op,
      output wake_ready
  );


  modport rsp(output rsp_valid, rsp_msg);

  modport fill(output fill_done_valid, fill_done_id, read_free, wb_free);

  modport ctl(output fence, input fence_req, names_agent, live_count);

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output upd_valid, upd_id, upd_action, upd_resource, upd_pending, upd_owner_valid,
      output upd_owner, upd_set, upd_way,
      input vic_avail, vic_id,
      output vic_valid, vic_op, vic_pending, vic_owner_valid, vic_owner, vic_set, vic_way,
      output vic_query_line, vic_query_trk, vic_query_trk_valid,
      input vic_query_hit,
      output lb_rd_valid, lb_rd_id
  );

  modport pipe_wd(input lb_rd_data, lb_rd_parity, lb_rd_mask);

endinterface
