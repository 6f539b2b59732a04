// ============================================================================
// eyd_axi_fill.sv : fill buffer, fill dispatch and fill ops
// ============================================================================

module eyd_axi_fill
  import eyd_pkg::*;
#(
    parameter  logic        [SliceW-1:0] SliceId  = '0,
    localparam int unsigned              DmaPortW = $clog2(NumDmaPorts),
    localparam int unsigned              GrantW   = $bits(grant_e)
) (
    input logic clk,
    input logic rst_n,

    // read accept at stage P
    input logic                 rd_take,
    input logic [     TrkW-1:0] rd_trk,
    input logic [LineAddrW-1:0] rd_line,
    input logic [     SetW-1:0] rd_set,
    input logic [     WayW-1:0] rd_way,
    input logic                 rd_to_dma,
    input logic [   AgentW-1:0] rd_dest,
    input logic [   TagIdW-1:0] rd_tid,
    input logic [   GrantW-1:0] rd_grant,
    input logic [ DmaPortW-1:0] rd_dma_port,
    input logic [ DmaSlotW-1:0] rd_dma_slot,
    input logic                 rd_dma_full,
    input logic                 rd_needs_op,
    input logic                 rd_loss,
    input logic                 lost_valid,
    input logic [     TrkW-1:0] lost_trk,
    input logic [NumAgents-1:0] fence,

    // fill buffer reads of the pipeline and fill ops
    input  logic             fb_rd_valid,
    input  logic [ TrkW-1:0] fb_rd_trk,
    output logic [LineW-1:0] fb_rd_data,
    output logic             fb_rd_poison,
    output logic             fb_rd_bad,
    output logic             op_valid,
    input  logic             op_ready,
    output op_t              op,

    // R beats as registered at the port
    input logic                r_valid,
    input logic [    TrkW-1:0] r_trk,
    input logic [AxiDataW-1:0] r_data,
    input logic [         1:0] r_resp,
    input logic                r_user,
    input logic                read_done,

    // read error and fill buffer parity events
    output logic       ev_push,
    output err_event_t ev,
    output logic       buf_ev_push,
    output err_event_t buf_ev,
    input  logic       buf_ev_idle,

    // fill array write, responses and tracker completion
           eyd_data_if.fill            data,
           eyd_chan_if.tx              rsp_out,
           eyd_chan_if.tx              dma_out,
    output logic                       fill_done_valid,
    output logic            [TrkW-1:0] fill_done_trk
);

  localparam int unsigned Trackers = NumTrackers;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam int unsigned RSyndromeW = 3;
  localparam int unsigned OpDepth = 2;
  localparam int unsigned RedoDepth = 2;
  localparam int unsigned FbW = AxiDataW + BeatParW;
  localparam int unsigned OpCountW = $clog2(OpDepth + 1);
  localparam int unsigned Slots = 4;
  localparam int unsigned SlotCountW = $clog2(Slots + 1);

  // Per-read context, kept until the fill leaves. A fill that leaves
  // without an op is an unpoisoned Data or DMA read answer, so the rest of
  // its response is fixed, and a DMA write always leaves as a merge op.
  typedef struct packed {
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
    logic                 to_dma;
    logic [AgentW-1:0]    dest;
    logic [TagIdW-1:0]    tid;
    logic [GrantW-1:0]    grant;
    logic [DmaPortW-1:0]  dma_port;
    logic [DmaSlotW-1:0]  dma_slot;
    logic                 dma_full;
    logic [LineAddrW-1:0] line;
  } meta_t;

  // ==========================================================================
  // Read context, stage P
  // ==========================================================================

  logic [Trackers-1:0]             needs_op;
  logic [Trackers-1:0][AgentW-1:0] trk_dest;
  logic [Trackers-1:0]             trk_agent;
  logic [Trackers-1:0]             fb_poison;
  logic [Trackers-1:0]             fb_lost;
  logic [Trackers-1:0]             fb_beat;
  logic [Trackers-1:0]             fb_bad;

  // These flags steer the fill of a tracker at F0 through a select by
  // done_head, so they are reset to keep the entries of unused trackers known.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      needs_op  <= '0;
      trk_dest  <= '0;
      trk_agent <= '0;
    end else if (rd_take) begin
      needs_op[rd_trk]  <= rd_needs_op;
      trk_dest[rd_trk]  <= rd_dest;
      trk_agent[rd_trk] <= !rd_to_dma;
    end
  end

  meta_t meta_in;
  meta_t meta_out;
  logic meta_re;
  logic [TrkW-1:0] meta_raddr;

  always_comb begin
    meta_in          = '0;
    meta_in.set      = rd_set;
    meta_in.way      = rd_way;
    meta_in.to_dma   = rd_to_dma;
    meta_in.dest     = rd_dest;
    meta_in.tid      = rd_tid;
    meta_in.grant    = rd_grant;
    meta_in.dma_port = rd_dma_port;
    meta_in.dma_slot = rd_dma_slot;
    meta_in.dma_full = rd_dma_full;
    meta_in.line     = rd_line;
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
      .waddr(rd_trk),
      .wdata(meta_in)
  );

  // ==========================================================================
  // Read data into the fill buffer
  // ==========================================================================

  logic                r_beat;
  logic                r_bad;
  logic [BeatParW-1:0] r_parity;

  always_comb begin
    for (int g = 0; g < BeatParW; g++) r_parity[g] = ^r_data[ParGroupW*g+:ParGroupW];
  end

  assign r_beat = fb_beat[r_trk];
  assign r_bad  = (r_resp == RespSlvErr) || (r_resp == RespDecErr) || r_user;

  // The event of a line names its first failing beat, so the response and
  // poison of a failed first beat are kept until the last one.
  logic [Trackers-1:0][RSyndromeW-1:0] first_syndrome;

  always_ff @(posedge clk) begin
    if (r_valid && !r_beat) first_syndrome[r_trk] <= {r_user, r_resp};
  end

  logic [RSyndromeW-1:0] r_syndrome;

  assign r_syndrome = fb_poison[r_trk] ? first_syndrome[r_trk] : {r_user, r_resp};

  // One read error event per line, on its last beat. The address is added
  // from the line RAM in the next cycle.
  assign ev_push = read_done && (r_bad || fb_poison[r_trk]);

  always_comb begin
    ev              = '0;
    ev.cls          = ERR_AXI_READ;
    ev.source       = SourceNone;
    ev.source_valid = 1'b0;
    ev.slice        = SliceId;
    ev.slice_valid  = 1'b1;
    ev.syndrome     = SyndromeW'(r_syndrome);
  end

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
      .we   (r_valid && !r_beat),
      .waddr(r_trk),
      .wdata({r_parity, r_data})
  );

  eyd_ram_1r1w #(
      .Width(FbW),
      .Depth(Trackers)
  ) u_fb_hi (
      .clk  (clk),
      .re   (fb_re),
      .raddr(fb_raddr),
      .rdata(fb_hi_rdata),
      .we   (r_valid && r_beat),
      .waddr(r_trk),
      .wdata({r_parity, r_data})
  );

  logic            f1_par_bad;
  logic [TrkW-1:0] f1_trk;
  logic            pr_valid;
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
        fb_poison[rd_trk] <= 1'b0;
        fb_lost[rd_trk]   <= rd_loss;
        fb_beat[rd_trk]   <= 1'b0;
        fb_bad[rd_trk]    <= 1'b0;
      end
      if (r_valid) begin
        fb_beat[r_trk] <= !r_beat;
        if (r_bad) fb_poison[r_trk] <= 1'b1;
      end
      if (lost_valid) fb_lost[lost_trk] <= 1'b1;
      if (f1_par_bad) fb_bad[f1_trk] <= 1'b1;
      if (pr_par_bad) fb_bad[pr_trk] <= 1'b1;
    end
  end

  // completed reads
  logic            done_valid;
  logic            done_pop;
  logic [TrkW-1:0] done_head;

  // ready and count open, one entry per tracker
  /* verilator lint_off PINCONNECTEMPTY */
  eyd_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_done_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (read_done),
      .in_ready (),
      .in_data  (r_trk),
      .out_valid(done_valid),
      .out_ready(done_pop),
      .out_data (done_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Fill dispatch
  // ==========================================================================

  // The pipeline owns the fill buffer read port in the cycles it asserts
  // fb_rd_valid and the context read port in the cycle after. Dispatch
  // reads the buffer and the context in F0 and sends the fill on in F1, to
  // the op queue or to a response slot reserved at F0.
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
  logic                  f1_merge;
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
  // entry. Each redo push comes with a parity event, and F0 waits while
  // one waits, so only the fills in F1 and F0 in the cycle of the first
  // push can enter the queue. Its ready and count outputs stay open.
  /* verilator lint_off PINCONNECTEMPTY */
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
  /* verilator lint_on PINCONNECTEMPTY */

  assign head_valid = redo_valid || done_valid;
  assign head       = redo_valid ? redo_head : done_head;
  assign f0_free    = !fb_rd_valid && !pr_valid && buf_ev_idle;

  assign f0_poison  = fb_poison[head] || fb_lost[head] || fb_bad[head];
  assign f0_fenced  = trk_agent[head] && fence_q[trk_dest[head]];
  assign f0_is_op   = f0_poison || f0_fenced || needs_op[head];
  assign op_room    = (32'(opq_count) + 32'(f1_valid && f1_is_op)) < OpDepth;
  assign slot_room  = (32'(free_slots) > 32'(f1_valid && !f1_is_op));
  assign f0_go      = head_valid && f0_free && (f0_is_op ? op_room : slot_room);
  assign done_pop   = f0_go && !redo_valid;

  assign fb_re      = f0_go || fb_rd_valid;
  assign fb_raddr   = fb_rd_valid ? fb_rd_trk : head;
  assign meta_re    = f0_go || pr_valid;
  assign meta_raddr = pr_valid ? pr_trk : head;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid  <= 1'b0;
      f1_is_op  <= 1'b0;
      f1_trk    <= '0;
      f1_poison <= 1'b0;
      f1_dirty  <= 1'b0;
      f1_fenced <= 1'b0;
      f1_merge  <= 1'b0;
    end else begin
      f1_valid <= f0_go;
      if (f0_go) begin
        f1_is_op  <= f0_is_op;
        f1_trk    <= head;
        f1_poison <= f0_poison;
        f1_dirty  <= fb_lost[head];
        f1_fenced <= f0_fenced;
        f1_merge  <= needs_op[head];
      end
    end
  end

  // ==========================================================================
  // Fill buffer parity, F1 and the pipeline read
  // ==========================================================================

  // Both reads of a line take the same check at the buffer output, the
  // dispatch read in F1 and the pipeline read (pr) in the cycle after
  // fb_rd_valid. The context of a pipeline read is read in its pr cycle and
  // its event is pushed a cycle later, to keep the read enable of the
  // context RAM off the timing path from the pipeline's fire.
  logic                fb_rd_poison_q;
  logic [   LineW-1:0] fb_data;
  logic [LineParW-1:0] fb_parity;
  logic [LineParW-1:0] fb_fails;
  logic                f1_bad;
  logic                pr_bad;
  logic                pr_ev_valid;
  logic [LineParW-1:0] pr_ev_fails;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pr_valid       <= 1'b0;
      pr_trk         <= '0;
      fb_rd_poison_q <= 1'b0;
    end else begin
      pr_valid <= fb_rd_valid;
      if (fb_rd_valid) begin
        pr_trk <= fb_rd_trk;
        fb_rd_poison_q <= fb_poison[fb_rd_trk] || fb_lost[fb_rd_trk] || fb_bad[fb_rd_trk];
      end
    end
  end

  assign fb_data   = {fb_hi_rdata[AxiDataW-1:0], fb_lo_rdata[AxiDataW-1:0]};
  assign fb_parity = {fb_hi_rdata[FbW-1:AxiDataW], fb_lo_rdata[FbW-1:AxiDataW]};

  always_comb begin
    for (int g = 0; g < LineParW; g++) begin
      fb_fails[g] = (^fb_data[ParGroupW*g+:ParGroupW]) != fb_parity[g];
    end
  end

  // A redone fill, or the pipeline read of a line that failed at F1, fails
  // again, but its event was sent the first time.
  assign f1_bad      = f1_valid && (fb_fails != '0);
  assign f1_par_bad  = f1_bad && !fb_bad[f1_trk];
  assign pr_bad      = pr_valid && (fb_fails != '0);
  assign pr_par_bad  = pr_bad && !fb_bad[pr_trk];
  assign buf_ev_push = f1_par_bad || pr_ev_valid;

  // pipeline read event, a cycle late
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pr_ev_valid <= 1'b0;
      pr_ev_fails <= '0;
    end else begin
      pr_ev_valid <= pr_par_bad;
      if (pr_par_bad) pr_ev_fails <= fb_fails;
    end
  end

  // The flag of the pipeline read poisons the directory entry and the
  // outputs of the op, but not its data array write, to keep the parity
  // tree off that path.
  assign fb_rd_data   = fb_data;
  assign fb_rd_poison = fb_rd_poison_q;
  assign fb_rd_bad    = pr_bad;

  logic [SourceW-1:0] meta_source;

  assign meta_source = meta_out.to_dma ? SourceW'(NumAgents + 32'(meta_out.dma_port)) :
                                         meta_out.dest;

  always_comb begin
    buf_ev              = '0;
    buf_ev.cls          = ERR_BUF_PARITY;
    buf_ev.source       = meta_source;
    buf_ev.source_valid = 1'b1;
    buf_ev.slice        = SliceId;
    buf_ev.slice_valid  = 1'b1;
    buf_ev.addr         = {meta_out.line, {LineOffW{1'b0}}};
    buf_ev.syndrome     = pr_ev_valid ? pr_ev_fails : fb_fails;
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
    op_in.opcode = OP_DATA_RSP;
    op_in.source = meta_source;
    op_in.tid = meta_out.tid;
    op_in.line = meta_out.line;
    op_in.has_data = 1'b1;
    op_in.dma_write = f1_merge;
    op_in.dma_full_mask = meta_out.to_dma && meta_out.dma_full;
    op_in.dma_port = meta_out.dma_port;
    op_in.dma_slot = meta_out.dma_slot;
    op_in.way = meta_out.way;
    op_in.rsp.data_valid = 1'b1;
    op_in.rsp.data_poison = f1_poison || f1_bad;
    op_in.rsp.data_dirty = f1_dirty;
    op_in.rsp.requester_fenced = f1_fenced;
  end

  // ready open, F0 sends an op only with op_room, which counts the op in F1
  /* verilator lint_off PINCONNECTEMPTY */
  eyd_fifo #(
      .Width($bits(op_t)),
      .Depth(OpDepth)
  ) u_op_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (f1_valid && f1_is_op),
      .in_ready (),
      .in_data  (op_in),
      .out_valid(op_valid),
      .out_ready(op_ready),
      .out_data (op),
      .count    (opq_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Ordinary fills
  // ==========================================================================

  rsp_t load_rsp;

  always_comb begin
    load_rsp          = '0;
    load_rsp.opcode   = OP_DATA_RSP;
    load_rsp.dest     = meta_out.dest;
    load_rsp.tid      = meta_out.tid;
    load_rsp.grant    = meta_out.grant;
    load_rsp.addr     = {meta_out.line, {LineOffW{1'b0}}};
    load_rsp.has_data = 1'b1;
    load_rsp.data     = fb_data;
    load_rsp.parity   = fb_parity;
  end

  eyd_fill_out #(
      .Slots(Slots)
  ) u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .load_valid   (f1_valid && !f1_is_op && !f1_bad),
      .load_trk     (f1_trk),
      .load_set     (meta_out.set),
      .load_way     (meta_out.way),
      .load_to_dma  (meta_out.to_dma),
      .load_rsp     (load_rsp),
      .load_dma_port(meta_out.dma_port),
      .load_dma_slot(meta_out.dma_slot),
      .free_slots   (free_slots),
      .data         (data),
      .rsp_out      (rsp_out),
      .dma_out      (dma_out),
      .done_valid   (fill_done_valid),
      .done_trk     (fill_done_trk)
  );

endmodule
