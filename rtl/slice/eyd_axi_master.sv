// ============================================================================
// eyd_axi_master.sv : slice AXI4 master, reads and fill path
// ============================================================================

module eyd_axi_master
  import eyd_pkg::*;
#(
    parameter logic [SliceW-1:0] SliceId = '0
) (
    input  logic                            clk,
    input  logic                            rst_n,
           eyd_mem_if.axi                   mem,
           eyd_wb_if.axi                    wbq,
           eyd_data_if.fill                 data,
           eyd_trk_if.fill                  trk,
           eyd_chan_if.tx                   rsp_out,
           eyd_chan_if.tx                   dma_out,
           eyd_err_if.src                   err,
    input  logic            [NumAgents-1:0] fence,
    output logic            [       TrkW:0] reads_live,

    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [   AddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_ruser,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [   AddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wuser,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    // every write uses ID 0, so BID carries nothing
    input  logic [  AxiIdW-1:0] m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic [         1:0] m_axi_bresp
);

  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam int unsigned BufEvDepth = 8;
  localparam int unsigned BufEvCountW = $clog2(BufEvDepth + 1);

  // ==========================================================================
  // Write channels
  // ==========================================================================

  assign m_axi_awvalid = wbq.aw_valid;
  assign wbq.aw_ready  = m_axi_awready;
  assign m_axi_awid    = '0;
  assign m_axi_awaddr  = wbq.aw_addr;
  assign m_axi_awlen   = 8'(AxiLen);
  assign m_axi_awsize  = AxiSize;
  assign m_axi_awburst = AxiIncr;
  assign m_axi_wvalid  = wbq.w_valid;
  assign wbq.w_ready   = m_axi_wready;
  assign m_axi_wdata   = wbq.w_data;
  assign m_axi_wstrb   = '1;
  assign m_axi_wlast   = wbq.w_last;
  assign m_axi_wuser   = wbq.w_user;
  assign wbq.b_valid   = m_axi_bvalid;
  assign m_axi_bready  = wbq.b_ready;
  assign wbq.b_resp    = m_axi_bresp;

  assign trk.wb_free   = wbq.free_valid;

  // ==========================================================================
  // Read beats
  // ==========================================================================

  // no port takes a transfer before the first cycle out of reset
  logic running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  // R is never refused. Each beat is registered at the port, then goes to
  // its tracker's fill buffer line.
  logic                r_valid_q;
  logic [    TrkW-1:0] r_id;
  logic [AxiDataW-1:0] r_data_q;
  logic [         1:0] r_resp_q;
  logic                r_last_q;
  logic                r_user_q;
  logic                r_done;

  assign m_axi_rready = running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_valid_q <= 1'b0;
    end else begin
      r_valid_q <= m_axi_rvalid && m_axi_rready;
    end
  end

  always_ff @(posedge clk) begin
    if (m_axi_rvalid && m_axi_rready) begin
      r_id     <= m_axi_rid;
      r_data_q <= m_axi_rdata;
      r_resp_q <= m_axi_rresp;
      r_last_q <= m_axi_rlast;
      r_user_q <= m_axi_ruser;
    end
  end

  // the last beat of a read returns its credit
  assign r_done        = r_valid_q && r_last_q;
  assign trk.read_free = r_done;

  // ==========================================================================
  // Read issue and fill path
  // ==========================================================================

  logic                       rd_take;
  logic                       rd_loss;
  logic                       lost_valid;
  logic       [     TrkW-1:0] lost_trk;
  logic                       ev_push;
  err_event_t                 ev_in;
  logic       [LineAddrW-1:0] ev_line;
  logic                       buf_ev_push;
  err_event_t                 buf_ev_in;
  logic                       buf_ev_idle;

  // The pipeline poisons the response template of a miss only for a set
  // whose loss flag is set.
  assign rd_loss = mem.rd_to_dma ? mem.rd_dma_rsp.poison : mem.rd_rsp.poison;

  eyd_axi_read u_read (
      .clk          (clk),
      .rst_n        (rst_n),
      .running      (running),
      .rd_valid     (mem.rd_valid),
      .rd_avail     (mem.rd_avail),
      .rd_take      (rd_take),
      .rd_trk       (mem.rd_trk),
      .rd_line      (mem.rd_line),
      .read_done    (r_done),
      .reads_live   (reads_live),
      .check_line   (wbq.check_line),
      .check_hit    (wbq.check_hit),
      .check_lost   (wbq.check_lost),
      .wb_free      (wbq.free_valid),
      .lost_valid   (lost_valid),
      .lost_trk     (lost_trk),
      .ev_push      (ev_push),
      .ev_trk       (r_id),
      .ev_line      (ev_line),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst)
  );

  eyd_axi_fill #(
      .SliceId(SliceId)
  ) u_fill (
      .clk            (clk),
      .rst_n          (rst_n),
      .rd_take        (rd_take),
      .rd_trk         (mem.rd_trk),
      .rd_line        (mem.rd_line),
      .rd_set         (mem.rd_set),
      .rd_way         (mem.rd_way),
      .rd_to_dma      (mem.rd_to_dma),
      .rd_dest        (mem.rd_rsp.dest),
      .rd_tid         (mem.rd_rsp.tid),
      .rd_grant       (mem.rd_rsp.grant),
      .rd_dma_port    (mem.rd_dma_rsp.port),
      .rd_dma_slot    (mem.rd_dma_rsp.slot),
      .rd_dma_full    (mem.rd_dma_full),
      .rd_needs_op    (mem.rd_needs_op),
      .rd_loss        (rd_loss),
      .lost_valid     (lost_valid),
      .lost_trk       (lost_trk),
      .fence          (fence),
      .fb_rd_valid    (mem.fb_rd_valid),
      .fb_rd_trk      (mem.fb_rd_trk),
      .fb_rd_data     (mem.fb_rd_data),
      .fb_rd_poison   (mem.fb_rd_poison),
      .fb_rd_bad      (mem.fb_rd_bad),
      .op_valid       (mem.op_valid),
      .op_ready       (mem.op_ready),
      .op             (mem.op),
      .r_valid        (r_valid_q),
      .r_trk          (r_id),
      .r_data         (r_data_q),
      .r_resp         (r_resp_q),
      .r_user         (r_user_q),
      .read_done      (r_done),
      .ev_push        (ev_push),
      .ev             (ev_in),
      .buf_ev_push    (buf_ev_push),
      .buf_ev         (buf_ev_in),
      .buf_ev_idle    (buf_ev_idle),
      .data           (data),
      .rsp_out        (rsp_out),
      .dma_out        (dma_out),
      .fill_done_valid(trk.fill_done_valid),
      .fill_done_trk  (trk.fill_done_id)
  );

  // ==========================================================================
  // Error events
  // ==========================================================================

  // R cannot be held, so a read error event leaves as a one-cycle pulse
  // that the slice error merge always takes. The line is poisoned either
  // way. The address comes from the line RAM, read in the cycle of the
  // push. Fill buffer parity events wait in their own queue for a cycle
  // without one. Dispatch stops while one waits, but every fill already
  // dispatched can still add one, at F1 or at its pipeline read (two failing
  // at F1 in consecutive cycles, two in the op queue, three in T1 to P).
  // Interleaved R bursts can hold the pop for many cycles, so the queue has
  // an entry for each of these seven and one to spare.
  err_event_t                   ev_q;
  logic                         ev_axi_q;
  logic                         buf_ev_valid;
  logic                         buf_ev_pop;
  err_event_t                   buf_ev_head;
  logic       [BufEvCountW-1:0] buf_ev_count;

  // ready open, the depth covers every event still due once dispatch stops
  /* verilator lint_off PINCONNECTEMPTY */
  eyd_fifo #(
      .Width($bits(err_event_t)),
      .Depth(BufEvDepth)
  ) u_buf_ev_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (buf_ev_push),
      .in_ready (),
      .in_data  (buf_ev_in),
      .out_valid(buf_ev_valid),
      .out_ready(buf_ev_pop),
      .out_data (buf_ev_head),
      .count    (buf_ev_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign buf_ev_pop  = buf_ev_valid && !ev_push;
  assign buf_ev_idle = (buf_ev_count == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err.valid <= 1'b0;
      ev_axi_q  <= 1'b0;
    end else begin
      err.valid <= ev_push || buf_ev_valid;
      ev_axi_q  <= ev_push;
    end
  end

  always_ff @(posedge clk) begin
    if (ev_push) ev_q <= ev_in;
    else if (buf_ev_valid) ev_q <= buf_ev_head;
  end

  always_comb begin
    err.ev = ev_q;
    if (ev_axi_q) err.ev.addr = {ev_line, {LineOffW{1'b0}}};
  end

endmodule
