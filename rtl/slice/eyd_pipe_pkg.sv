// ============================================================================
// eyd_pipe_pkg.sv : slice pipeline control carried from P to D2
// ============================================================================

package eyd_pipe_pkg;

  import eyd_pkg::*;

  typedef struct packed {
    op_t                  op;
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
    logic [LineAddrW-1:0] vic_line;
    logic [TrkW-1:0]      vic_trk;
    // data array in W
    logic                 array_read;
    logic                 array_write;
    logic                 array_victim;
    data_src_e            array_dsrc;
    logic                 merge_capture;
    logic                 lb_read;
    logic                 fb_read;
    // forward plane
    logic                 fwd_valid;
    logic [OpcodeW-1:0]   fwd_opcode;
    logic [NumAgents-1:0] fwd_dest;
    logic                 fwd_victim;
    // response plane
    logic                 rsp_valid;
    logic [OpcodeW-1:0]   rsp_opcode;
    logic [AgentW-1:0]    rsp_dest;
    logic [1:0]           rsp_grant;
    logic                 rsp_poison;
    data_src_e            rsp_dsrc;
    // DMA response
    logic                 dma_rsp_valid;
    logic                 dma_rsp_poison;
    logic                 dma_rsp_error;
    data_src_e            dma_rsp_dsrc;
    // writeback data
    logic                 wb_data;
    logic [WbIdW-1:0]     wb_id;
    data_src_e            wb_dsrc;
    logic                 wb_poison;
    logic                 wb_hold;
    logic                 wb_dirty;
    logic                 wb_release;
    logic                 wb_keep;
  } pipe_ctl_t;

  // ==========================================================================
  // Closing messages of an op in W or D2
  // ==========================================================================

  // verilator lint_off UNUSEDSIGNAL
  // each reads only the fields of its own plane
  function automatic close_t rsp_close_of(logic valid, pipe_ctl_t ctl);
    close_t c;
    c.valid = valid && ctl.rsp_valid && (ctl.op.kind != OPK_ERR_RSP);
    c.agent = ctl.rsp_dest;
    c.line  = ctl.op.line;
    return c;
  endfunction

  function automatic close_t ack_close_of(logic valid, pipe_ctl_t ctl);
    close_t c;
    c.valid = valid && ctl.fwd_valid && (ctl.fwd_opcode == OP_PUT_ACK);
    c.agent = agent_of_mask(ctl.fwd_dest);
    c.line  = ctl.fwd_victim ? ctl.vic_line : ctl.op.line;
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
