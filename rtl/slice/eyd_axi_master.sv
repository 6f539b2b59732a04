// ============================================================================
// eyd_axi_master.sv : slice AXI4 master, reads and fill path
// ============================================================================

// FIFO ready and count outputs stay open where the depth covers every entry
/* verilator lint_off PINCONNECTEMPTY */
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

  localparam int unsigned Trackers = NumTrackers;
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned DmaPortW = $clog2(NumDmaPorts);
  localparam int unsigned GrantW = $bits(grant_e);
  localparam int unsigned ArOutDepth = 2;
  localparam int unsigned OpDepth = 2;
  localparam int unsigned RedoDepth = 2;
  localparam int unsigned BufEvDepth = 6;
  localparam int unsigned BufEvCountW = $clog2(BufEvDepth + 1);
  localparam int unsigned FbW = AxiDataW + BeatParW;
  localparam int unsigned OpCountW = $clog2(OpDepth + 1);
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);

  // per-read context, kept until the fill leaves
  typedef struct packed {
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
    logic                 to_dma;
    logic [OpcodeW-1:0]   opcode;
    logic [AgentW-1:0]    dest;
    logic [TagIdW-1:0]    tid;
    logic [GrantW-1:0]    grant;
    logic                 poison;
    logic                 dirty;
    logic [AddrW-1:0]     addr;
    logic                 has_data;
    logic                 dma_write;
    logic [DmaPortW-1:0]  dma_port;
    logic [DmaSlotW-1:0]  dma_slot;
    logic                 dma_poison;
    logic                 dma_error;
    logic                 dma_full;
    logic [LineAddrW-1:0] line;
  } meta_t;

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
  // Read accept, stage P
  // ==========================================================================

  logic                            rd_take;
  logic [Trackers-1:0]             needs_op;
  logic [Trackers-1:0][AgentW-1:0] trk_dest;
  logic [Trackers-1:0]             trk_agent;
  logic [Trackers-1:0]             fb_poison;
  logic [Trackers-1:0]             fb_lost;
  logic [Trackers-1:0]             fb_beat;
  logic [Trackers-1:0]             fb_bad;
  logic [      TrkW:0]             inflight;
  logic                            credit_back;

  // no port takes a transfer before the first cycle out of reset
  logic                            running;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  assign rd_take      = mem.rd_valid && mem.rd_avail;
  assign mem.rd_avail = running && (inflight < (TrkW + 1)'(NumReads));
  assign reads_live   = inflight;

  // These flags steer the fill of a tracker at F0 through a select by
  // done_head, so they are reset to keep the entries of unused trackers known.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      needs_op  <= '0;
      trk_dest  <= '0;
      trk_agent <= '0;
    end else if (rd_take) begin
      needs_op[mem.rd_trk]  <= mem.rd_needs_op;
      trk_dest[mem.rd_trk]  <= mem.rd_rsp.dest;
      trk_agent[mem.rd_trk] <= !mem.rd_to_dma;
    end
  end

  // The pipeline poisons the response template of a miss only for a set
  // whose loss flag is set. A DMA write that needs no merge already has its
  // data in the array, so the flag poisons only its ack.
  logic dma_fills;
  logic rd_loss;

  assign dma_fills = mem.rd_needs_op || !mem.rd_dma_rsp.write;
  assign rd_loss   = mem.rd_to_dma ? (mem.rd_dma_rsp.poison && dma_fills) : mem.rd_rsp.poison;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + (TrkW + 1)'(rd_take) - (TrkW + 1)'(credit_back);
    end
  end

  assign trk.read_free = credit_back;

  meta_t meta_in;
  meta_t meta_out;
  logic meta_re;
  logic [TrkW-1:0] meta_raddr;

  always_comb begin
    meta_in            = '0;
    meta_in.set        = mem.rd_set;
    meta_in.way        = mem.rd_way;
    meta_in.to_dma     = mem.rd_to_dma;
    meta_in.opcode     = mem.rd_rsp.opcode;
    meta_in.dest       = mem.rd_rsp.dest;
    meta_in.tid        = mem.rd_rsp.tid;
    meta_in.grant      = mem.rd_rsp.grant;
    meta_in.poison     = mem.rd_rsp.poison;
    meta_in.dirty      = mem.rd_rsp.dirty;
    meta_in.addr       = mem.rd_rsp.addr;
    meta_in.has_data   = mem.rd_rsp.has_data;
    meta_in.dma_write  = mem.rd_dma_rsp.write;
    meta_in.dma_port   = mem.rd_dma_rsp.port;
    meta_in.dma_slot   = mem.rd_dma_rsp.slot;
    meta_in.dma_poison = mem.rd_dma_rsp.poison;
    meta_in.dma_error  = mem.rd_dma_rsp.error;
    meta_in.dma_full   = mem.rd_dma_full;
    meta_in.line       = mem.rd_line;
  end

  eyd_ram_1r1w #(
      .Width($bits(meta_t)),
      .Depth(Trackers)
  ) u_meta (
      .clk  (clk),
      .re   (meta_re),
      .raddr(meta_raddr),
      .rdata(meta_out),
      .we   (rd_take),
      .waddr(mem.rd_trk),
      .wdata(meta_in)
  );

  // ==========================================================================
  // Read check and issue
  // ==========================================================================

  // A read whose line still has a writeback entry parks in wait_mask and
  // is checked again after every entry free. A read of a line that a
  // lost-line record covers still goes to memory, and its fill is poisoned.
  logic            arq_valid;
  logic            arq_pop;
  logic [TrkW-1:0] arq_head;

  eyd_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_ar_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_take),
      .in_ready (),
      .in_data  (mem.rd_trk),
      .out_valid(arq_valid),
      .out_ready(arq_pop),
      .out_data (arq_head),
      .count    ()
  );

  logic [Trackers-1:0] wait_mask;
  logic [Trackers-1:0] armed;
  logic                armed_any;
  logic [    TrkW-1:0] armed_id;

  always_comb begin
    armed_any = 1'b0;
    armed_id  = '0;
    for (int t = Trackers - 1; t >= 0; t--) begin
      if (armed[t]) begin
        armed_any = 1'b1;
        armed_id  = TrkW'(t);
      end
    end
  end

  // C0 picks a read and registers its line, C1 compares it against the
  // writeback entries and the lost-line records.
  logic                 cand_valid;
  logic [     TrkW-1:0] cand_id;
  logic                 c0_take;
  logic                 c1_valid;
  logic [     TrkW-1:0] c1_id;
  logic [LineAddrW-1:0] c1_line;
  logic                 c1_wait;
  logic                 c1_lost;
  logic                 c1_issue;
  logic                 c1_go;
  logic                 ar_in_ready;
  logic                 r_done;
  logic                 ev_push;
  logic                 c1_fresh;
  logic [LineAddrW-1:0] c1_line_q;
  logic [LineAddrW-1:0] line_rdata;

  // The line RAM has one read port, and an error event of a read takes it
  // ahead of C0.
  assign cand_valid = armed_any || arq_valid;
  assign cand_id = armed_any ? armed_id : arq_head;
  assign c0_take = cand_valid && (!c1_valid || c1_go) && !ev_push;
  assign arq_pop = c0_take && !armed_any;

  assign wbq.check_line = c1_line;
  assign c1_wait = wbq.check_hit;
  assign c1_lost = !wbq.check_hit && wbq.check_lost;
  assign c1_issue = !wbq.check_hit;
  assign c1_go = c1_valid && (c1_wait || (c1_issue && ar_in_ready));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c1_id    <= '0;
      c1_fresh <= 1'b0;
    end else begin
      c1_fresh <= c0_take;
      if (c0_take) begin
        c1_valid <= 1'b1;
        c1_id    <= cand_id;
      end else if (c1_go) begin
        c1_valid <= 1'b0;
      end
    end
  end

  // The RAM output is good only in the cycle after the read, so C1 keeps
  // the line in a register from its second cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) c1_line_q <= '0;
    else if (c1_fresh) c1_line_q <= line_rdata;
  end

  assign c1_line = c1_fresh ? line_rdata : c1_line_q;

  // A read leaves wait_mask when C0 takes it again and returns if C1 still
  // finds the entry. A free re-arms everything waiting, including a read
  // that C1 parks in the same cycle, because its compare saw the entry
  // before the free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_mask <= '0;
      armed     <= '0;
    end else begin
      logic [Trackers-1:0] next_wait;
      logic [Trackers-1:0] next_armed;
      next_wait  = wait_mask;
      next_armed = armed;
      if (c0_take && armed_any) begin
        next_wait[cand_id]  = 1'b0;
        next_armed[cand_id] = 1'b0;
      end
      if (c1_go && c1_wait) next_wait[c1_id] = 1'b1;
      wait_mask <= next_wait;
      armed     <= wbq.free_valid ? next_wait : next_armed;
    end
  end

  typedef struct packed {
    logic [TrkW-1:0]      id;
    logic [LineAddrW-1:0] line;
  } ar_t;

  ar_t ar_in;
  ar_t ar_head;

  assign ar_in.id   = c1_id;
  assign ar_in.line = c1_line;

  eyd_fifo #(
      .Width($bits(ar_t)),
      .Depth(ArOutDepth)
  ) u_ar_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c1_go && c1_issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_head),
      .count    ()
  );

  assign m_axi_arid    = ar_head.id;
  assign m_axi_araddr  = {ar_head.line, {LineOffW{1'b0}}};
  assign m_axi_arlen   = 8'(AxiLen);
  assign m_axi_arsize  = AxiSize;
  assign m_axi_arburst = AxiIncr;

  // ==========================================================================
  // Read data into the fill buffer
  // ==========================================================================

  // R is never refused. Each beat is registered at the port, then goes to
  // its tracker's fill buffer line.
  logic                r_valid_q;
  logic [    TrkW-1:0] r_id;
  logic [AxiDataW-1:0] r_data_q;
  logic [         1:0] r_resp_q;
  logic                r_last_q;
  logic                r_user_q;
  logic                r_beat;
  logic                r_bad;
  logic [BeatParW-1:0] r_parity;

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

  always_comb begin
    for (int g = 0; g < BeatParW; g++) r_parity[g] = ^r_data_q[32*g+:32];
  end

  assign r_beat      = fb_beat[r_id];
  assign r_bad       = (r_resp_q == RespSlvErr) || (r_resp_q == RespDecErr) || r_user_q;
  assign r_done      = r_valid_q && r_last_q;
  assign credit_back = r_done;

  // Each beat is stored with its parity, which is checked at every read.
  logic            fb_re;
  logic [TrkW-1:0] fb_raddr;
  logic [ FbW-1:0] fb_lo_rdata;
  logic [ FbW-1:0] fb_hi_rdata;

  eyd_ram_1r1w #(
      .Width(FbW),
      .Depth(Trackers)
  ) u_fb_lo (
      .clk  (clk),
      .re   (fb_re),
      .raddr(fb_raddr),
      .rdata(fb_lo_rdata),
      .we   (r_valid_q && !r_beat),
      .waddr(r_id),
      .wdata({r_parity, r_data_q})
  );

  eyd_ram_1r1w #(
      .Width(FbW),
      .Depth(Trackers)
  ) u_fb_hi (
      .clk  (clk),
      .re   (fb_re),
      .raddr(fb_raddr),
      .rdata(fb_hi_rdata),
      .we   (r_valid_q && r_beat),
      .waddr(r_id),
      .wdata({r_parity, r_data_q})
  );

  logic            fill_done_take;
  logic [TrkW-1:0] fill_done_trk;
  logic            f1_par_bad;
  logic [TrkW-1:0] f1_trk;
  logic            pr_par_bad;
  logic [TrkW-1:0] pr_trk;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fb_poison <= '0;
      fb_lost   <= '0;
      fb_beat   <= '0;
      fb_bad    <= '0;
    end else begin
      if (rd_take) begin
        fb_poison[mem.rd_trk] <= 1'b0;
        fb_lost[mem.rd_trk]   <= rd_loss;
        fb_beat[mem.rd_trk]   <= 1'b0;
        fb_bad[mem.rd_trk]    <= 1'b0;
      end
      if (r_valid_q) begin
        fb_beat[r_id] <= !r_beat;
        if (r_bad) fb_poison[r_id] <= 1'b1;
      end
      if (c1_go && c1_lost) fb_lost[c1_id] <= 1'b1;
      if (f1_par_bad) fb_bad[f1_trk] <= 1'b1;
      if (pr_par_bad) fb_bad[pr_trk] <= 1'b1;
    end
  end

  // completed reads
  logic            done_valid;
  logic            done_pop;
  logic [TrkW-1:0] done_head;

  eyd_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_done_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_done),
      .in_ready (),
      .in_data  (r_id),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .count    ()
  );

  // ==========================================================================
  // Read error events
  // ==========================================================================

  // R cannot be held, so the event leaves as a one-cycle pulse that the
  // slice error merge always takes. The line is poisoned either way. The
  // address comes from the line RAM, read in the cycle of the push. Fill
  // buffer parity events wait in their own queue for a cycle without one.
  // Dispatch stops while one waits, but each fill op already past F0 (at
  // most six: two at F1 or in the op queue, three in T1 to P, one in W) can
  // still add one at its pipeline read, and interleaved R bursts can hold
  // the pop for many cycles, so the queue has an entry for each.
  err_event_t                   ev_in;
  err_event_t                   ev_q;
  logic                         ev_axi_q;
  logic                         buf_ev_push;
  err_event_t                   buf_ev_in;
  logic                         buf_ev_valid;
  logic                         buf_ev_pop;
  err_event_t                   buf_ev_head;
  logic       [BufEvCountW-1:0] buf_ev_count;

  always_comb begin
    ev_in              = '0;
    ev_in.cls          = ERR_AXI_READ;
    ev_in.source       = SourceNone;
    ev_in.source_valid = 1'b0;
    ev_in.slice        = SliceId;
    ev_in.slice_valid  = 1'b1;
    ev_in.syndrome     = 16'({r_user_q, r_resp_q});
  end

  // one event per line, on its last beat
  assign ev_push = r_done && (r_bad || fb_poison[r_id]);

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

  assign buf_ev_pop = buf_ev_valid && !ev_push;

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
    if (ev_axi_q) err.ev.addr = {line_rdata, {LineOffW{1'b0}}};
  end

  // ==========================================================================
  // Line addresses
  // ==========================================================================

  eyd_ram_1r1w #(
      .Width       (LineAddrW),
      .Depth       (Trackers),
      .MacroMinBits(1)
  ) u_line (
      .clk  (clk),
      .re   (c0_take || ev_push),
      .raddr(ev_push ? r_id : cand_id),
      .rdata(line_rdata),
      .we   (rd_take),
      .waddr(mem.rd_trk),
      .wdata(mem.rd_line)
  );

  // ==========================================================================
  // Fill dispatch
  // ==========================================================================

  // The pipeline owns the fill buffer read port in the cycles it asserts
  // fb_rd_valid. Dispatch reads the buffer and the context in F0 and sends
  // the fill on in F1, to the op queue or to a response slot reserved at F0.
  // The fence is sampled in F0. A requester fenced later keeps its Data
  // response and is handled as a lost owner by the next use of the line.
  logic [ NumAgents-1:0] fence_q;
  logic                  head_valid;
  logic [      TrkW-1:0] head;
  logic                  f0_free;
  logic                  redo_valid;
  logic [      TrkW-1:0] redo_head;
  logic                  f0_poison;
  logic                  f0_fenced;
  logic                  f0_is_op;
  logic                  f0_go;
  logic                  f1_valid;
  logic                  f1_is_op;
  logic                  f1_poison;
  logic                  f1_dirty;
  logic                  f1_fenced;
  logic [SlotCountW-1:0] free_slots;
  logic [  OpCountW-1:0] opq_count;
  logic                  op_room;
  logic                  slot_room;

  always_ff @(posedge clk) begin
    if (!rst_n) fence_q <= '0;
    else fence_q <= fence;
  end

  // A fill whose buffer line fails parity at F1 is poisoned. An ordinary
  // fill is then sent again from the redo queue, ahead of the done queue,
  // as an error op, because only the pipeline can poison its directory
  // entry. Dispatch waits while a parity event waits, so that neither
  // queue can overflow.
  eyd_fifo #(
      .Width(TrkW),
      .Depth(RedoDepth)
  ) u_redo_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f1_valid && !f1_is_op && f1_par_bad),
      .in_ready (),
      .in_data  (f1_trk),
      .out_valid(redo_valid),
      .out_ready(f0_go && redo_valid),
      .out_data (redo_head),
      .count    ()
  );

  assign head_valid = redo_valid || done_valid;
  assign head       = redo_valid ? redo_head : done_head;
  assign f0_free    = !mem.fb_rd_valid && (buf_ev_count == '0);

  assign f0_poison  = fb_poison[head] || fb_lost[head] || fb_bad[head];
  assign f0_fenced  = trk_agent[head] && fence_q[trk_dest[head]];
  assign f0_is_op   = f0_poison || f0_fenced || needs_op[head];
  assign op_room    = (32'(opq_count) + 32'(f1_valid && f1_is_op)) < OpDepth;
  assign slot_room  = (32'(free_slots) > 32'(f1_valid && !f1_is_op));
  assign f0_go      = head_valid && f0_free && (f0_is_op ? op_room : slot_room);
  assign done_pop   = f0_go && !redo_valid;

  assign fb_re      = f0_go || mem.fb_rd_valid;
  assign fb_raddr   = mem.fb_rd_valid ? mem.fb_rd_trk : head;
  assign meta_re    = f0_go || mem.fb_rd_valid;
  assign meta_raddr = mem.fb_rd_valid ? mem.fb_rd_trk : head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid  <= 1'b0;
      f1_is_op  <= 1'b0;
      f1_trk    <= '0;
      f1_poison <= 1'b0;
      f1_dirty  <= 1'b0;
      f1_fenced <= 1'b0;
    end else begin
      f1_valid <= f0_go;
      if (f0_go) begin
        f1_is_op  <= f0_is_op;
        f1_trk    <= head;
        f1_poison <= f0_poison;
        f1_dirty  <= fb_lost[head];
        f1_fenced <= f0_fenced;
      end
    end
  end

  // ==========================================================================
  // Fill buffer parity, F1 and the pipeline read
  // ==========================================================================

  // Both reads of a line take the same check at the buffer output, the
  // dispatch read in F1 and the pipeline read (pr) in the cycle after
  // fb_rd_valid. The context RAM is read with the pipeline read too, for
  // the source and line of its event.
  logic                fb_rd_poison_q;
  logic                pr_valid;
  logic [   LineW-1:0] fb_data;
  logic [LineParW-1:0] fb_parity;
  logic [LineParW-1:0] fb_fails;
  logic                f1_bad;
  logic                pr_bad;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pr_valid       <= 1'b0;
      pr_trk         <= '0;
      fb_rd_poison_q <= 1'b0;
    end else begin
      pr_valid <= mem.fb_rd_valid;
      if (mem.fb_rd_valid) begin
        pr_trk <= mem.fb_rd_trk;
        fb_rd_poison_q <= fb_poison[mem.fb_rd_trk] || fb_lost[mem.fb_rd_trk] ||
                          fb_bad[mem.fb_rd_trk];
      end
    end
  end

  assign fb_data   = {fb_hi_rdata[AxiDataW-1:0], fb_lo_rdata[AxiDataW-1:0]};
  assign fb_parity = {fb_hi_rdata[FbW-1:AxiDataW], fb_lo_rdata[FbW-1:AxiDataW]};

  always_comb begin
    for (int g = 0; g < LineParW; g++) fb_fails[g] = (^fb_data[32*g+:32]) != fb_parity[g];
  end

  // A redone fill, or the pipeline read of a line that failed at F1, fails
  // again, but its event was sent the first time.
  assign f1_bad           = f1_valid && (fb_fails != '0);
  assign f1_par_bad       = f1_bad && !fb_bad[f1_trk];
  assign pr_bad           = pr_valid && (fb_fails != '0);
  assign pr_par_bad       = pr_bad && !fb_bad[pr_trk];
  assign buf_ev_push      = f1_par_bad || pr_par_bad;

  // The flag of the pipeline read poisons the directory entry and the
  // outputs of the op, but not its data array write, to keep the parity
  // tree off that path.
  assign mem.fb_rd_data   = fb_data;
  assign mem.fb_rd_poison = fb_rd_poison_q;
  assign mem.fb_rd_bad    = pr_bad;

  logic [SourceW-1:0] meta_source;

  assign meta_source = meta_out.to_dma ? SourceW'(NumAgents + 32'(meta_out.dma_port)) :
                                         meta_out.dest;

  always_comb begin
    buf_ev_in              = '0;
    buf_ev_in.cls          = ERR_BUF_PARITY;
    buf_ev_in.source       = meta_source;
    buf_ev_in.source_valid = 1'b1;
    buf_ev_in.slice        = SliceId;
    buf_ev_in.slice_valid  = 1'b1;
    buf_ev_in.addr         = {meta_out.line, {LineOffW{1'b0}}};
    buf_ev_in.syndrome     = fb_fails;
  end

  // ==========================================================================
  // Fill ops
  // ==========================================================================

  // A clean fill for a fenced requester goes as OPK_FILL_MRG, which the
  // protocol engine ends in V with an error response. Poison taken from the
  // lost-line table or the set loss flag is marked dirty so that an
  // eviction writes it back, while an AXI error leaves memory as it was.
  op_t op_in;

  always_comb begin
    op_in = '0;
    op_in.kind = (f1_poison || f1_bad) ? OPK_FILL_ERR : OPK_FILL_MRG;
    op_in.trk = f1_trk;
    op_in.trk_valid = 1'b1;
    op_in.opcode = meta_out.opcode;
    op_in.source = meta_source;
    op_in.tid = meta_out.tid;
    op_in.line = meta_out.line;
    op_in.has_data = 1'b1;
    op_in.dma_write = meta_out.to_dma && meta_out.dma_write;
    op_in.dma_full_mask = meta_out.to_dma && meta_out.dma_full;
    op_in.dma_port = meta_out.dma_port;
    op_in.dma_slot = meta_out.dma_slot;
    op_in.way = meta_out.way;
    op_in.rsp.data_valid = 1'b1;
    op_in.rsp.data_poison = f1_poison || f1_bad;
    op_in.rsp.data_dirty = f1_dirty;
    op_in.rsp.requester_fenced = f1_fenced;
  end

  eyd_fifo #(
      .Width($bits(op_t)),
      .Depth(OpDepth)
  ) u_op_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f1_valid && f1_is_op),
      .in_ready (),
      .in_data  (op_in),
      .out_valid(mem.op_valid),
      .out_ready(mem.op_ready),
      .out_data (mem.op),
      .count    (opq_count)
  );

  // ==========================================================================
  // Ordinary fills
  // ==========================================================================

  rsp_t          load_rsp;
  dma_line_rsp_t load_dma;

  always_comb begin
    load_rsp          = '0;
    load_rsp.opcode   = meta_out.opcode;
    load_rsp.dest     = meta_out.dest;
    load_rsp.tid      = meta_out.tid;
    load_rsp.grant    = meta_out.grant;
    load_rsp.poison   = meta_out.poison;
    load_rsp.dirty    = meta_out.dirty;
    load_rsp.addr     = meta_out.addr;
    load_rsp.has_data = meta_out.has_data;
    load_rsp.data     = fb_data;
    load_rsp.parity   = fb_parity;

    load_dma          = '0;
    load_dma.write    = meta_out.dma_write;
    load_dma.port     = meta_out.dma_port;
    load_dma.slot     = meta_out.dma_slot;
    load_dma.poison   = meta_out.dma_poison;
    load_dma.error    = meta_out.dma_error;
  end

  // A DMA write fill without a merge has its data in the array already, so
  // only the write ack is sent. The slice never issues one, because every
  // DMA write that reads memory merges, but the unit takes it.
  eyd_fill_out #(
      .Slots(Slots)
  ) u_out (
      .clk        (clk),
      .rst_n      (rst_n),
      .load_valid (f1_valid && !f1_is_op && !f1_bad),
      .load_trk   (f1_trk),
      .load_set   (meta_out.set),
      .load_way   (meta_out.way),
      .load_write (!(meta_out.to_dma && meta_out.dma_write)),
      .load_to_dma(meta_out.to_dma),
      .load_rsp   (load_rsp),
      .load_dma   (load_dma),
      .free_slots (free_slots),
      .data       (data),
      .rsp_out    (rsp_out),
      .dma_out    (dma_out),
      .done_valid (fill_done_take),
      .done_trk   (fill_done_trk)
  );

  assign trk.fill_done_valid = fill_done_take;
  assign trk.fill_done_id    = fill_done_trk;

endmodule
/* verilator lint_on PINCONNECTEMPTY */
