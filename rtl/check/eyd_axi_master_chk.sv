// ============================================================================
// eyd_axi_master_chk.sv : AXI master and fill path assertions
// ============================================================================

module eyd_axi_master_chk
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // memory reads and fill ops
    input logic            rd_valid,
    input logic            rd_avail,
    input logic [TrkW-1:0] rd_trk,
    input logic            op_valid,
    input logic            op_ready,
    input op_t             op,
    input logic            op_done_valid,
    input logic [TrkW-1:0] op_done_trk,
    input logic            fb_rd_valid,
    input logic [TrkW-1:0] fb_rd_trk,
    input logic            fb_rd_bad,
    input logic            fill_done_valid,
    input logic [TrkW-1:0] fill_done_id,
    input logic            read_free,
    input logic [  TrkW:0] reads_live,

    // fill outputs
    input logic                      fill_valid,
    input logic                      fill_ready,
    input logic          [ SetW-1:0] fill_set,
    input logic          [ WayW-1:0] fill_way,
    input logic          [LineW-1:0] fill_data,
    input logic                      rsp_valid,
    input logic                      rsp_ready,
    input rsp_t                      rsp_msg,
    input logic                      dma_valid,
    input logic                      dma_ready,
    input dma_line_rsp_t             dma_msg,
    input logic                      err_valid,
    input logic                      err_ready,
    input err_event_t                err_ev,

    // AXI read channels
    input logic                arvalid,
    input logic                arready,
    input logic [  AxiIdW-1:0] arid,
    input logic [   AddrW-1:0] araddr,
    input logic [         7:0] arlen,
    input logic [         2:0] arsize,
    input logic [         1:0] arburst,
    input logic                rvalid,
    input logic                rready,
    input logic [  AxiIdW-1:0] rid,
    input logic                rlast,
    input logic                awvalid,
    input logic [         7:0] awlen,
    input logic [         2:0] awsize,
    input logic [         1:0] awburst,
    input logic [AxiStrbW-1:0] wstrb,
    input logic                wvalid,
    input logic                bvalid,
    input logic [  AxiIdW-1:0] bid,

    // queue pushes and pops
    input logic ar_q_push,
    input logic ar_q_room,
    input logic ar_q_pop,
    input logic ar_q_valid,
    input logic ar_out_push,
    input logic ar_out_room,
    input logic done_q_push,
    input logic done_q_room,
    input logic done_q_pop,
    input logic done_q_valid,
    input logic op_q_push,
    input logic op_q_room,
    input logic redo_q_push,
    input logic redo_q_room,
    input logic buf_ev_push,
    input logic buf_ev_room,
    input logic buf_ev_f1,
    input logic buf_ev_pr,

    // RAM ports
    input logic            meta_re,
    input logic [TrkW-1:0] meta_raddr,
    input logic            meta_we,
    input logic [TrkW-1:0] meta_waddr,
    input logic            fb_re,
    input logic [TrkW-1:0] fb_raddr,
    input logic            fb_we,
    input logic [TrkW-1:0] fb_waddr,
    input logic            line_re,
    input logic [TrkW-1:0] line_raddr,
    input logic            line_we,
    input logic [TrkW-1:0] line_waddr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_ar_hold :
  assert property (arvalid && !arready |=> arvalid);
  a_ar_stable :
  assert property (arvalid && !arready |=> $stable(arid) && $stable(araddr));
  a_op_hold :
  assert property (op_valid && !op_ready |=> op_valid && $stable(op));
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid);
  a_fill_stable :
  assert property (fill_valid && !fill_ready |=> $stable(
      fill_set
  ) && $stable(
      fill_way
  ) && $stable(
      fill_data
  ));
  a_rsp_hold :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp_msg));
  a_dma_hold :
  assert property (dma_valid && !dma_ready |=> dma_valid && $stable(dma_msg));
  // read error events are pulses, and the sink takes every one
  a_err_taken :
  assert property (err_valid |-> err_ready);
  a_err_class :
  assert property (err_valid |-> err_ev.cls inside {ERR_AXI_READ, ERR_BUF_PARITY});
  // R is open from the first cycle after reset
  a_r_always_ready :
  assert property ($past(rst_n) |-> rready);

  // ==========================================================================
  // Queues
  // ==========================================================================

  // The read and done queues hold one entry per tracker and leave their
  // ready output open. A queue drops a push when full and ignores a pop when
  // empty.
  a_ar_q_room :
  assert property (ar_q_push |-> ar_q_room);
  a_ar_q_pop :
  assert property (ar_q_pop |-> ar_q_valid);
  a_ar_out_room :
  assert property (ar_out_push |-> ar_out_room);
  a_done_q_room :
  assert property (done_q_push |-> done_q_room);
  a_done_q_pop :
  assert property (done_q_pop |-> done_q_valid);
  a_op_q_room :
  assert property (op_q_push |-> op_q_room);
  a_redo_q_room :
  assert property (redo_q_push |-> redo_q_room);
  a_buf_ev_room :
  assert property (buf_ev_push |-> buf_ev_room);
  // F1 follows a cycle without a pipeline read, so the two never push at once
  a_buf_ev_one_source :
  assert property (!(buf_ev_f1 && buf_ev_pr));

  // ==========================================================================
  // RAM port rule
  // ==========================================================================

  // the macros return undefined data for a read of the row written in the
  // same cycle
  a_meta_read_not_written :
  assert property (meta_re && meta_we |-> meta_raddr != meta_waddr);
  a_fb_read_not_written :
  assert property (fb_re && fb_we |-> fb_raddr != fb_waddr);
  a_line_read_not_written :
  assert property (line_re && line_we |-> line_raddr != line_waddr);

  // ==========================================================================
  // Fixed AXI attributes
  // ==========================================================================

  // two 32-byte beats per line, incrementing bursts
  localparam logic [2:0] BeatSize = 3'd5;
  localparam logic [1:0] BurstIncr = 2'b01;

  a_ar_shape :
  assert property (
    arvalid |-> arlen == 8'(AxiLen) && arsize == BeatSize && arburst == BurstIncr &&
                araddr[LineOffW-1:0] == '0);
  a_aw_shape :
  assert property (awvalid |-> awlen == 8'(AxiLen) && awsize == BeatSize && awburst == BurstIncr);
  a_w_strobes :
  assert property (wvalid |-> wstrb == '1);
  a_b_id :
  assert property (bvalid |-> bid == '0);

  // ==========================================================================
  // Credits
  // ==========================================================================

  a_rd_credit :
  assert property (rd_valid |-> rd_avail);
  a_credit_bound :
  assert property (reads_live <= (TrkW + 1)'(NumReads));
  a_avail_below_limit :
  assert property (rd_avail |-> reads_live < (TrkW + 1)'(NumReads));
  a_full_at_limit :
  assert property (reads_live >= (TrkW + 1)'(NumReads) |-> !rd_avail);

  // ==========================================================================
  // Per-tracker reads
  // ==========================================================================

  // busy from read accept to fill done or fill op done, on AXI from AR to
  // the last R beat
  logic [NumTrackers-1:0] busy;
  logic [NumTrackers-1:0] on_axi;
  logic [NumTrackers-1:0] second_beat;
  logic [NumTrackers-1:0] op_out;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= '0;
      on_axi      <= '0;
      second_beat <= '0;
      op_out      <= '0;
    end else begin
      if (rd_valid && rd_avail) busy[rd_trk] <= 1'b1;
      if (fill_done_valid) busy[fill_done_id] <= 1'b0;
      if (op_done_valid) busy[op_done_trk] <= 1'b0;
      if (arvalid && arready) on_axi[arid] <= 1'b1;
      if (rvalid && rlast) on_axi[rid] <= 1'b0;
      if (rvalid) second_beat[rid] <= !rlast;
      if (op_valid && op_ready) op_out[op.trk] <= 1'b1;
      if (op_done_valid) op_out[op_done_trk] <= 1'b0;
    end
  end

  a_one_read_per_trk :
  assert property (rd_valid |-> !busy[rd_trk]);
  a_ar_once :
  assert property (arvalid |-> busy[arid] && !on_axi[arid]);
  a_r_expected :
  assert property (rvalid |-> on_axi[rid]);
  a_r_two_beats :
  assert property (rvalid |-> rlast == second_beat[rid]);
  a_fill_done_busy :
  assert property (fill_done_valid |-> busy[fill_done_id] && !on_axi[fill_done_id]);
  a_op_busy :
  assert property (op_valid |-> busy[op.trk] && !on_axi[op.trk]);
  a_op_done_known :
  assert property (op_done_valid |-> op_out[op_done_trk]);
  a_fb_read_op :
  assert property (fb_rd_valid |-> op_out[fb_rd_trk]);
  // the parity flag belongs to the data of the pipeline read
  a_fb_bad_after_read :
  assert property (fb_rd_bad |-> $past(fb_rd_valid));
  // a line that passed dispatch fails at the pipeline read
  c_fb_bad_pipeline_read :
  cover property (buf_ev_pr);
  a_op_kind :
  assert property (op_valid |-> (op.kind == OPK_FILL_ERR) || (op.kind == OPK_FILL_MRG));
  // dirty comes only with poison, and only agents are fenced
  a_op_dirty :
  assert property (op_valid && op.rsp.data_dirty |-> op.kind == OPK_FILL_ERR);
  a_op_fenced_agent :
  assert property (op_valid && op.rsp.requester_fenced |-> op.source < SourceW'(NumAgents));
  a_free_pulse :
  assert property (read_free |-> $past(reads_live) != '0 || $past(rd_valid && rd_avail));

endmodule

bind eyd_axi_master eyd_axi_master_chk u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .rd_valid       (mem.rd_valid),
    .rd_avail       (mem.rd_avail),
    .rd_trk         (mem.rd_trk),
    .op_valid       (mem.op_valid),
    .op_ready       (mem.op_ready),
    .op             (mem.op),
    .op_done_valid  (mem.op_done_valid),
    .op_done_trk    (mem.op_done_trk),
    .fb_rd_valid    (mem.fb_rd_valid),
    .fb_rd_trk      (mem.fb_rd_trk),
    .fb_rd_bad      (mem.fb_rd_bad),
    .fill_done_valid(trk.fill_done_valid),
    .fill_done_id   (trk.fill_done_id),
    .read_free      (trk.read_free),
    .reads_live     (reads_live),
    .fill_valid     (data.fill_valid),
    .fill_ready     (data.fill_ready),
    .fill_set       (data.fill_set),
    .fill_way       (data.fill_way),
    .fill_data      (data.fill_data),
    .rsp_valid      (rsp_out.valid),
    .rsp_ready      (rsp_out.ready),
    .rsp_msg        (rsp_out.msg),
    .dma_valid      (dma_out.valid),
    .dma_ready      (dma_out.ready),
    .dma_msg        (dma_out.msg),
    .err_valid      (err.valid),
    .err_ready      (err.ready),
    .err_ev         (err.ev),
    .arvalid        (m_axi_arvalid),
    .arready        (m_axi_arready),
    .arid           (m_axi_arid),
    .araddr         (m_axi_araddr),
    .arlen          (m_axi_arlen),
    .arsize         (m_axi_arsize),
    .arburst        (m_axi_arburst),
    .rvalid         (m_axi_rvalid),
    .rready         (m_axi_rready),
    .rid            (m_axi_rid),
    .rlast          (m_axi_rlast),
    .awvalid        (m_axi_awvalid),
    .awlen          (m_axi_awlen),
    .awsize         (m_axi_awsize),
    .awburst        (m_axi_awburst),
    .wstrb          (m_axi_wstrb),
    .wvalid         (m_axi_wvalid),
    .bvalid         (m_axi_bvalid),
    .bid            (m_axi_bid),
    .ar_q_push      (rd_take),
    .ar_q_room      (u_ar_q.in_ready),
    .ar_q_pop       (arq_pop),
    .ar_q_valid     (arq_valid),
    .ar_out_push    (u_ar_out.in_valid),
    .ar_out_room    (ar_in_ready),
    .done_q_push    (r_done),
    .done_q_room    (u_done_q.in_ready),
    .done_q_pop     (done_pop),
    .done_q_valid   (done_valid),
    .op_q_push      (u_op_q.in_valid),
    .op_q_room      (u_op_q.in_ready),
    .redo_q_push    (u_redo_q.in_valid),
    .redo_q_room    (u_redo_q.in_ready),
    .buf_ev_push    (buf_ev_push),
    .buf_ev_room    (u_buf_ev_q.in_ready),
    .buf_ev_f1      (f1_par_bad),
    .buf_ev_pr      (pr_par_bad),
    .meta_re        (meta_re),
    .meta_raddr     (meta_raddr),
    .meta_we        (rd_take),
    .meta_waddr     (mem.rd_trk),
    .fb_re          (fb_re),
    .fb_raddr       (fb_raddr),
    .fb_we          (r_valid_q),
    .fb_waddr       (r_id),
    .line_re        (c0_take || ev_push),
    .line_raddr     (ev_push ? r_id : cand_id),
    .line_we        (rd_take),
    .line_waddr     (mem.rd_trk)
);
