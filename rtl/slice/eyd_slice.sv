// ============================================================================
// eyd_slice.sv : one LLC slice with directory and memory port
// ============================================================================

module eyd_slice
  import eyd_pkg::*;
  import eyd_pipe_pkg::*;
  import eyd_proto_pkg::OpHome;
#(
    parameter int unsigned              Sets    = SetsFull,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // agent requests
    input  logic                           req_valid,
    output logic                           req_ready,
    input  msg_t                           req_msg,
    input  logic                           req_dup,
    output logic          [NumSources-1:0] src_full,
    // inbound responses
    input  logic                           rsp_in_valid,
    input  msg_t                           rsp_in_msg,
    // DMA line requests
    input  logic                           dma_valid,
    output logic                           dma_ready,
    input  dma_line_t                      dma_msg,
    // forward plane
    output logic                           fwd_valid,
    input  logic                           fwd_ready,
    output fwd_t                           fwd_msg,
    // response plane
    output logic                           rsp_valid,
    input  logic                           rsp_ready,
    output rsp_t                           rsp_msg,
    // DMA line responses
    output logic                           dma_rsp_valid,
    input  logic                           dma_rsp_ready,
    output dma_line_rsp_t                  dma_rsp_msg,
    // AXI4 master
    output logic                           m_axi_arvalid,
    input  logic                           m_axi_arready,
    output logic          [    AxiIdW-1:0] m_axi_arid,
    output logic          [     AddrW-1:0] m_axi_araddr,
    output logic          [           7:0] m_axi_arlen,
    output logic          [           2:0] m_axi_arsize,
    output logic          [           1:0] m_axi_arburst,
    input  logic                           m_axi_rvalid,
    output logic                           m_axi_rready,
    input  logic          [    AxiIdW-1:0] m_axi_rid,
    input  logic          [  AxiDataW-1:0] m_axi_rdata,
    input  logic          [           1:0] m_axi_rresp,
    input  logic                           m_axi_rlast,
    input  logic                           m_axi_ruser,
    output logic                           m_axi_awvalid,
    input  logic                           m_axi_awready,
    output logic          [    AxiIdW-1:0] m_axi_awid,
    output logic          [     AddrW-1:0] m_axi_awaddr,
    output logic          [           7:0] m_axi_awlen,
    output logic          [           2:0] m_axi_awsize,
    output logic          [           1:0] m_axi_awburst,
    output logic                           m_axi_wvalid,
    input  logic                           m_axi_wready,
    output logic          [  AxiDataW-1:0] m_axi_wdata,
    output logic          [  AxiStrbW-1:0] m_axi_wstrb,
    output logic                           m_axi_wlast,
    output logic                           m_axi_wuser,
    input  logic                           m_axi_bvalid,
    output logic                           m_axi_bready,
    input  logic          [    AxiIdW-1:0] m_axi_bid,
    input  logic          [           1:0] m_axi_bresp,
    // configuration, maintenance, directory read, status
    input  cfg_t                           cfg,
    input  logic                           mnt_valid,
    output logic                           mnt_ready,
    input  maint_op_e                      mnt_op,
    input  logic                           mnt_all,
    input  logic          [ LineAddrW-1:0] mnt_start,
    input  logic          [ LineAddrW-1:0] mnt_end,
    input  logic          [ NumAgents-1:0] mnt_agents,
    input  logic          [      SetW-1:0] mnt_set,
    output logic                           mnt_done,
    output logic                           dir_valid,
    output logic          [      WayW-1:0] dir_way,
    output dir_entry_t                     dir_entry,
    output logic          [     RripW-1:0] dir_rrip,
    output logic          [ NumAgents-1:0] fence_req,
    output logic          [ NumAgents-1:0] agent_busy,
    output logic                           sweep_busy,
    output logic          [        TrkW:0] trk_live,
    output logic          [       WbIdW:0] wb_live,
    output logic          [        TrkW:0] reads_live,
    output logic          [          31:0] scrub_count,
    // error records and counts
    output logic                           err_valid,
    input  logic                           err_ready,
    output err_event_t                     err_ev,
    output err_inc_t                       err_count,
    output logic                           err_lost
);

  // ==========================================================================
  // Unit interfaces
  // ==========================================================================

  eyd_trk_if u_trk_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_mem_if u_mem_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_wb_if u_wb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_data_if u_data_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_chan_if #(
      .T(op_t)
  ) u_mnt_chan (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_chan_if #(
      .T(rsp_t)
  ) u_fill_rsp_chan (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_chan_if #(
      .T(dma_line_rsp_t)
  ) u_fill_dma_chan (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if u_trk_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if u_axi_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if u_wb_err (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // The configuration is registered at the slice input, because it feeds
  // the victim choice and writeback allocation of stage P and comes from the
  // register file at the top. Its reset values are those of the register
  // file, so one edge with rst_n low leaves both in the same state.
  cfg_t cfg_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg_q               <= '0;
      cfg_q.way_mask      <= '1;
      cfg_q.allowed_parts <= '1;
      for (int unsigned n = 0; n < NumSources; n++) cfg_q.quota[n] <= (TrkW + 1)'(QuotaReset);
      cfg_q.fwd_timeout    <= TimeoutW'(FwdTimeoutReset);
      cfg_q.egress_timeout <= TimeoutW'(EgressTimeoutReset);
      cfg_q.scrub_interval <= TimeoutW'(ScrubIntervalReset);
    end else begin
      cfg_q <= cfg;
    end
  end

  // ==========================================================================
  // Pipeline wiring
  // ==========================================================================

  logic                                     pipe_adv;
  logic                                     a_valid;
  op_t                                      a_op;

  logic                                     p_valid;
  op_t                                      p_op;
  logic          [     SetW-1:0]            p_set;
  dir_entry_t    [  NumWays-1:0]            p_entries;
  logic          [  NumWays-1:0][RripW-1:0] p_rrip;
  logic                                     p_loss;
  logic          [  NumWays-1:0]            p_busy;
  logic                                     p_tag_single;
  logic                                     p_tag_double;
  logic          [  NumWays-1:0]            p_tag_double_ways;
  logic          [SyndromeW-1:0]            p_tag_syndrome;
  logic                                     merge_read_poison;
  logic                                     w_lb_poison;

  logic                                     prod_valid;
  logic          [     SetW-1:0]            prod_set;
  logic                                     prod_tag_write;
  dir_entry_t    [  NumWays-1:0]            prod_entries;
  logic                                     prod_rrip_write;
  logic          [  NumWays-1:0][RripW-1:0] prod_rrip;
  logic                                     prod_loss;
  logic          [  NumWays-1:0]            prod_busy;

  logic                                     w_valid;
  pipe_ctl_t                                w_ctl;
  pipe_ctl_t                                w_ctl_next;
  logic                                     w_tag_write;
  logic                                     w_rrip_write;
  logic          [     SetW-1:0]            w_set;
  dir_entry_t    [  NumWays-1:0]            w_entries;
  logic          [  NumWays-1:0][RripW-1:0] w_rrip;
  logic                                     w_loss;
  logic                                     recall_ready;
  logic                                     recall_valid;
  logic          [     SetW-1:0]            recall_set;
  logic                                     maint_done;
  logic                                     maint_retry;
  logic                                     scrub_read;
  logic                                     scan_valid;

  logic                                     fwd_push;
  fwd_t                                     fwd_push_msg;
  logic                                     rsp_push;
  rsp_t                                     rsp_push_msg;
  logic                                     dma_push;
  dma_line_rsp_t                            dma_push_msg;

  // closing messages past their retired trackers, in W, D2 and the output queues
  localparam int unsigned StageClose = 2;
  localparam int unsigned OutClose = NumSliceClose - 2 * StageClose;

  close_t [NumSliceClose-1:0] close_view;
  close_t [   StageClose-1:0] d2_close;
  close_t [     OutClose-1:0] out_close;

  assign close_view[0] = rsp_close_of(w_valid, w_ctl);
  assign close_view[1] = ack_close_of(w_valid, w_ctl);
  assign close_view[2*StageClose-1:StageClose] = d2_close;
  assign close_view[NumSliceClose-1:2*StageClose] = out_close;

  // ==========================================================================
  // Requests held per agent
  // ==========================================================================

  // A tracker that names the agent, a closing message toward it or the
  // error response of its duplicate keeps the agent busy, which holds the
  // release of its fence.
  localparam int unsigned DupCountW = 4;

  logic [NumAgents-1:0]                dup_enter_q;
  logic [NumAgents-1:0]                dup_leave_q;
  logic [NumAgents-1:0][DupCountW-1:0] dup_count;
  logic [NumAgents-1:0]                busy_now;

  // A duplicate takes no tracker, so its error response is counted per agent
  // from stage A until it leaves the slice. Both ends are registered first,
  // and the count of an agent is then at most seven.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dup_enter_q <= '0;
      dup_leave_q <= '0;
    end else begin
      dup_enter_q <= '0;
      dup_leave_q <= '0;
      if (a_valid && (a_op.kind == OPK_ERR_RSP) && (a_op.source < SourceW'(NumAgents))) begin
        dup_enter_q[a_op.source[AgentW-1:0]] <= 1'b1;
      end
      if (rsp_valid && rsp_ready && rsp_msg.dup_err) dup_leave_q[rsp_msg.dest] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dup_count <= '0;
    end else begin
      for (int a = 0; a < NumAgents; a++) begin
        if (dup_enter_q[a] && !dup_leave_q[a]) dup_count[a] <= dup_count[a] + 1'b1;
        else if (!dup_enter_q[a] && dup_leave_q[a]) dup_count[a] <= dup_count[a] - 1'b1;
      end
    end
  end

  always_comb begin
    busy_now = u_trk_if.names_agent | dup_enter_q;
    for (int a = 0; a < NumAgents; a++) begin
      if (dup_count[a] != '0) busy_now[a] = 1'b1;
    end
    for (int k = 0; k < NumSliceClose; k++) begin
      if (close_view[k].valid) busy_now[close_view[k].agent] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) agent_busy <= '0;
    else agent_busy <= busy_now;
  end

  // ==========================================================================
  // Error sources
  // ==========================================================================

  // error event sources of the slice, in the order of their pick
  localparam int unsigned ErrSrcTag = 0;
  localparam int unsigned ErrSrcProto = 1;
  localparam int unsigned ErrSrcData = 2;
  localparam int unsigned ErrSrcBuf = 3;
  localparam int unsigned ErrSrcLoss = 4;
  localparam int unsigned ErrSrcAxi = 5;
  localparam int unsigned ErrSrcWb = 6;
  localparam int unsigned NumErrSrc = 7;

  logic       [NumErrSrc-1:0] err_src_valid;
  err_event_t [NumErrSrc-1:0] err_src_ev;
  err_inc_t                   trk_err_count;
  logic                       trk_err_lost;

  // ==========================================================================
  // Stage A
  // ==========================================================================

  eyd_arb u_arb (
      .clk         (clk),
      .rst_n       (rst_n),
      .pipe_adv    (pipe_adv),
      .sweep_busy  (sweep_busy),
      .fill_starved(u_data_if.fill_starved),
      .req_valid   (req_valid),
      .req_ready   (req_ready),
      .req_msg     (req_msg),
      .req_dup     (req_dup),
      .close_view  (close_view),
      .dma_valid   (dma_valid),
      .dma_ready   (dma_ready),
      .dma_msg     (dma_msg),
      .trk         (u_trk_if.arb),
      .mem         (u_mem_if.arb),
      .mnt         (u_mnt_chan.rx),
      .a_valid     (a_valid),
      .a_op        (a_op)
  );

  // ==========================================================================
  // Stages T1 and T2
  // ==========================================================================

  eyd_tag_pipe #(
      .Sets(Sets)
  ) u_tag_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_adv         (pipe_adv),
      .sweep_busy       (sweep_busy),
      .a_valid          (a_valid),
      .a_op             (a_op),
      .busy_set         (u_trk_if.busy_set),
      .busy_ways        (u_trk_if.busy_ways),
      .prod_valid       (prod_valid),
      .prod_set         (prod_set),
      .prod_tag_write   (prod_tag_write),
      .prod_entries     (prod_entries),
      .prod_rrip_write  (prod_rrip_write),
      .prod_rrip        (prod_rrip),
      .prod_loss        (prod_loss),
      .prod_busy        (prod_busy),
      .w_tag_we         (w_valid && w_tag_write && pipe_adv),
      .w_rrip_we        (w_valid && w_rrip_write && pipe_adv),
      .w_set            (w_set),
      .w_entries        (w_entries),
      .w_rrip           (w_rrip),
      .w_loss           (w_loss),
      .p_valid          (p_valid),
      .p_op             (p_op),
      .p_set            (p_set),
      .p_entries        (p_entries),
      .p_rrip           (p_rrip),
      .p_loss           (p_loss),
      .p_busy           (p_busy),
      .p_tag_single     (p_tag_single),
      .p_tag_double     (p_tag_double),
      .p_tag_double_ways(p_tag_double_ways),
      .p_tag_syndrome   (p_tag_syndrome)
  );

  // ==========================================================================
  // Stage P
  // ==========================================================================

  eyd_pipe_p #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) u_pipe_p (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_adv         (pipe_adv),
      .way_mask         (cfg_q.way_mask),
      .fence            (cfg_q.fence),
      .p_valid          (p_valid),
      .p_op             (p_op),
      .p_set            (p_set),
      .p_entries        (p_entries),
      .p_rrip           (p_rrip),
      .p_loss           (p_loss),
      .p_busy           (p_busy),
      .p_tag_single     (p_tag_single),
      .p_tag_double     (p_tag_double),
      .p_tag_double_ways(p_tag_double_ways),
      .p_tag_syndrome   (p_tag_syndrome),
      .merge_read_poison(merge_read_poison),
      .w_lb_poison      (w_lb_poison),
      .prod_valid       (prod_valid),
      .prod_set         (prod_set),
      .prod_tag_write   (prod_tag_write),
      .prod_entries     (prod_entries),
      .prod_rrip_write  (prod_rrip_write),
      .prod_rrip        (prod_rrip),
      .prod_loss        (prod_loss),
      .prod_busy        (prod_busy),
      .trk              (u_trk_if.pipe_p),
      .mem              (u_mem_if.pipe_p),
      .wb               (u_wb_if.pipe_p),
      .w_valid          (w_valid),
      .w_ctl            (w_ctl),
      .w_ctl_next       (w_ctl_next),
      .w_tag_write      (w_tag_write),
      .w_rrip_write     (w_rrip_write),
      .w_set            (w_set),
      .w_entries        (w_entries),
      .w_rrip           (w_rrip),
      .w_loss           (w_loss),
      .recall_ready     (recall_ready),
      .recall_valid     (recall_valid),
      .recall_set       (recall_set),
      .maint_done       (maint_done),
      .maint_retry      (maint_retry),
      .scrub_read       (scrub_read),
      .dir_valid        (scan_valid),
      .dir_way          (dir_way),
      .dir_entry        (dir_entry),
      .dir_rrip         (dir_rrip),
      .tag_err_valid    (err_src_valid[ErrSrcTag]),
      .tag_err_ev       (err_src_ev[ErrSrcTag]),
      .proto_err_valid  (err_src_valid[ErrSrcProto]),
      .proto_err_ev     (err_src_ev[ErrSrcProto]),
      .loss_err_valid   (err_src_valid[ErrSrcLoss]),
      .loss_err_ev      (err_src_ev[ErrSrcLoss])
  );

  // ==========================================================================
  // Stages W and D2
  // ==========================================================================

  eyd_pipe_wd #(
      .SliceId(SliceId)
  ) u_pipe_wd (
      .clk              (clk),
      .rst_n            (rst_n),
      .pipe_adv         (pipe_adv),
      .w_valid          (w_valid),
      .w_ctl            (w_ctl),
      .p_valid          (p_valid),
      .w_ctl_next       (w_ctl_next),
      .trk              (u_trk_if.pipe_wd),
      .mem              (u_mem_if.pipe_wd),
      .data             (u_data_if.pipe),
      .wb               (u_wb_if.pipe_wd),
      .fwd_push         (fwd_push),
      .fwd_msg          (fwd_push_msg),
      .rsp_push         (rsp_push),
      .rsp_msg          (rsp_push_msg),
      .dma_push         (dma_push),
      .dma_msg          (dma_push_msg),
      .d2_close         (d2_close),
      .merge_read_poison(merge_read_poison),
      .w_lb_poison      (w_lb_poison),
      .data_err_valid   (err_src_valid[ErrSrcData]),
      .data_err_ev      (err_src_ev[ErrSrcData]),
      .buf_err_valid    (err_src_valid[ErrSrcBuf]),
      .buf_err_ev       (err_src_ev[ErrSrcBuf])
  );

  // ==========================================================================
  // Stage O
  // ==========================================================================

  // Inv-Set data written to the writeback buffer holds the pipeline for one
  // cycle, so that its data port is free.
  logic out_adv;

  assign pipe_adv = out_adv && !u_wb_if.set_stall;

  eyd_slice_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .pipe_adv     (out_adv),
      .fwd_push     (fwd_push),
      .fwd_push_msg (fwd_push_msg),
      .rsp_push     (rsp_push),
      .rsp_push_msg (rsp_push_msg),
      .dma_push     (dma_push),
      .dma_push_msg (dma_push_msg),
      .fill_rsp     (u_fill_rsp_chan.rx),
      .fill_dma     (u_fill_dma_chan.rx),
      .fwd_valid    (fwd_valid),
      .fwd_ready    (fwd_ready),
      .fwd_msg      (fwd_msg),
      .rsp_valid    (rsp_valid),
      .rsp_ready    (rsp_ready),
      .rsp_msg      (rsp_msg),
      .dma_rsp_valid(dma_rsp_valid),
      .dma_rsp_ready(dma_rsp_ready),
      .dma_rsp_msg  (dma_rsp_msg),
      .held_close   (out_close)
  );

  // ==========================================================================
  // Tracker file
  // ==========================================================================

  assign u_wb_if.set_valid = u_trk_if.set_data_valid;
  assign u_wb_if.set_line = u_trk_if.set_data_line;
  assign u_wb_if.set_source = u_trk_if.set_data_source;
  assign u_wb_if.set_data = u_trk_if.set_data;
  assign u_wb_if.set_poison = u_trk_if.set_data_poison || (line_parity(
      u_trk_if.set_data
  ) != u_trk_if.set_data_parity);

  assign u_trk_if.rsp_valid = rsp_in_valid;
  assign u_trk_if.rsp_msg = rsp_in_msg;
  assign u_trk_if.fence = cfg_q.fence;

  // A forward starts the timer of its tracker when it leaves the slice. A
  // Put-Ack carries the requester's tag and has no tracker waiting.
  assign u_trk_if.fwd_sent_valid = fwd_valid && fwd_ready && (fwd_msg.opcode != OP_PUT_ACK);
  assign u_trk_if.fwd_sent_trk = fwd_msg.tid[TrkW-1:0];

  assign src_full = u_trk_if.src_full;
  assign trk_live = u_trk_if.live_count;

  eyd_trk_file #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) u_trk_file (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_q),
      .trk      (u_trk_if.trk),
      .err      (u_trk_err.src),
      .err_count(trk_err_count),
      .err_lost (trk_err_lost)
  );

  // ==========================================================================
  // Data array, writeback buffer and AXI master
  // ==========================================================================

  eyd_data_array #(
      .Sets(Sets)
  ) u_data_array (
      .clk  (clk),
      .rst_n(rst_n),
      .data (u_data_if.array)
  );

  logic                  lost_clear;
  /* verilator lint_off UNUSEDSIGNAL */  // no slice port carries the lost-line count
  logic [LostCountW-1:0] lost_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign lost_clear = p_valid && pipe_adv && (p_op.kind == OPK_MAINT) &&
                      (p_op.maint_op == MNT_LOST_CLEAR);

  eyd_wb_buf #(
      .SliceId(SliceId)
  ) u_wb_buf (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (u_wb_if.wb),
      .err       (u_wb_err.src),
      .lost_clear(lost_clear),
      .live_count(wb_live),
      .lost_count(lost_count)
  );

  eyd_axi_master #(
      .SliceId(SliceId)
  ) u_axi_master (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (u_mem_if.axi),
      .wbq          (u_wb_if.axi),
      .data         (u_data_if.fill),
      .trk          (u_trk_if.fill),
      .rsp_out      (u_fill_rsp_chan.tx),
      .dma_out      (u_fill_dma_chan.tx),
      .err          (u_axi_err.src),
      .fence        (cfg_q.fence),
      .reads_live   (reads_live),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

  // ==========================================================================
  // Maintenance
  // ==========================================================================

  // Reserved trackers held by maintenance ops and victim recalls, so that a
  // flush can tell when its recalls and the evictions it caused are over.
  localparam int unsigned RsvCountW = $clog2(NumRsvTrk + 1);

  logic [RsvCountW-1:0] home_live;
  logic                 home_alloc;
  logic                 home_retire;
  logic [RsvCountW-1:0] victim_live;
  logic                 victim_retire;
  logic                 drained;

  assign home_alloc = u_trk_if.alloc_valid && u_trk_if.alloc_ready && u_trk_if.alloc_reserved;
  assign home_retire = u_trk_if.upd_valid && (u_trk_if.upd_action == TRK_RETIRE) &&
                       (p_op.opcode == OpHome);

  assign victim_retire = u_trk_if.upd_valid && (u_trk_if.upd_action == TRK_RETIRE) &&
                         (p_op.opcode inside {OP_INV, OP_FWD_GETM}) &&
                         (p_op.source == SourceNone);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      home_live   <= '0;
      victim_live <= '0;
    end else begin
      home_live   <= home_live + RsvCountW'(home_alloc) - RsvCountW'(home_retire);
      victim_live <= victim_live + RsvCountW'(u_trk_if.vic_valid) - RsvCountW'(victim_retire);
    end
  end

  assign drained = (home_live == '0) && (victim_live == '0) && !u_wb_if.any_pending;

  eyd_maint #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_q),
      .mnt_valid   (mnt_valid),
      .mnt_ready   (mnt_ready),
      .mnt_op      (mnt_op),
      .mnt_all     (mnt_all),
      .mnt_start   (mnt_start),
      .mnt_end     (mnt_end),
      .mnt_agents  (mnt_agents),
      .mnt_set     (mnt_set),
      .mnt_done    (mnt_done),
      .op_o        (u_mnt_chan.tx),
      .op_done     (maint_done),
      .op_retry    (maint_retry),
      .scrub_read  (scrub_read),
      .dir_valid   (scan_valid),
      .dir_way     (dir_way),
      .dir_entry   (dir_entry),
      .sw_dir_valid(dir_valid),
      .recall_valid(recall_valid),
      .recall_set  (recall_set),
      .recall_ready(recall_ready),
      .names_agent (u_trk_if.names_agent),
      .drained     (drained),
      .scrub_count (scrub_count)
  );

  // ==========================================================================
  // Fences and errors
  // ==========================================================================

  assign fence_req                = u_trk_if.fence_req;

  // The AXI read and writeback event streams are pulses, one cycle per
  // event, and are never held.
  assign u_axi_err.ready          = 1'b1;
  assign u_wb_err.ready           = 1'b1;

  assign err_src_valid[ErrSrcAxi] = u_axi_err.valid;
  assign err_src_ev[ErrSrcAxi]    = u_axi_err.ev;
  assign err_src_valid[ErrSrcWb]  = u_wb_err.valid;
  assign err_src_ev[ErrSrcWb]     = u_wb_err.ev;

  eyd_slice_out_err #(
      .NumSrc (NumErrSrc),
      .SliceId(SliceId)
  ) u_err (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_src_valid),
      .in_ev    (err_src_ev),
      .rec_valid(u_trk_err.valid),
      .rec_ready(u_trk_err.ready),
      .rec_ev   (u_trk_err.ev),
      .rec_count(trk_err_count),
      .rec_lost (trk_err_lost),
      .err_valid(err_valid),
      .err_ready(err_ready),
      .err_ev   (err_ev),
      .err_count(err_count),
      .err_lost (err_lost)
  );

endmodule
