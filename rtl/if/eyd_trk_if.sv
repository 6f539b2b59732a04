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

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport trk(
      input  alloc_valid,
      input  alloc_reserved,
      input  alloc_op,
      input  alloc_data,
      input  alloc_parity,
      input  alloc_mask,
      output alloc_ready,
      output alloc_id,
      output alloc_chained,
      output alloc_duplicate,
      output src_full,
      output req_trk_free,
      output rsv_trk_free,
      output lb_claimed,
      input  busy_set,
      output busy_ways,
      input  upd_valid,
      input  upd_id,
      input  upd_action,
      input  upd_resource,
      input  upd_pending,
      input  upd_owner_valid,
      input  upd_owner,
      input  upd_set,
      input  upd_way,
      output vic_avail,
      output vic_id,
      input  vic_valid,
      input  vic_op,
      input  vic_pending,
      input  vic_owner_valid,
      input  vic_owner,
      input  vic_set,
      input  vic_way,
      input  vic_query_line,
      input  vic_query_trk,
      input  vic_query_trk_valid,
      output vic_query_hit,
      input  lb_rd_valid,
      input  lb_rd_id,
      output lb_rd_data,
      output lb_rd_parity,
      output lb_rd_mask,
      output wake_valid,
      output wake_op,
      input  wake_ready,
      input  rsp_valid,
      input  rsp_msg,
      output set_data_valid,
      output set_data_line,
      output set_data_source,
      output set_data,
      output set_data_parity,
      output set_data_poison,
      input  fill_done_valid,
      input  fill_done_id,
      input  fwd_sent_valid,
      input  fwd_sent_trk,
      input  read_free,
      input  wb_free,
      input  fence,
      output fence_req,
      output names_agent,
      output live_count
  );

  modport arb(
      output alloc_valid,
      output alloc_reserved,
      output alloc_op,
      output alloc_data,
      output alloc_parity,
      output alloc_mask,
      input  alloc_ready,
      input  alloc_id,
      input  alloc_chained,
      input  alloc_duplicate,
      input  src_full,
      input  req_trk_free,
      input  rsv_trk_free,
      input  lb_claimed,
      input  wake_valid,
      input  wake_op,
      output wake_ready
  );

  modport fill(
      output fill_done_valid,
      output fill_done_id,
      output read_free,
      output wb_free
  );

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output upd_valid,
      output upd_id,
      output upd_action,
      output upd_resource,
      output upd_pending,
      output upd_owner_valid,
      output upd_owner,
      output upd_set,
      output upd_way,
      input  vic_avail,
      input  vic_id,
      output vic_valid,
      output vic_op,
      output vic_pending,
      output vic_owner_valid,
      output vic_owner,
      output vic_set,
      output vic_way,
      output vic_query_line,
      output vic_query_trk,
      output vic_query_trk_valid,
      input  vic_query_hit,
      output lb_rd_valid,
      output lb_rd_id
  );

  modport pipe_wd(
      input  lb_rd_data,
      input  lb_rd_parity,
      input  lb_rd_mask
  );
  // verilog_format: on

endinterface
