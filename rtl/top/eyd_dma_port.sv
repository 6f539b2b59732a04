// ============================================================================
// eyd_dma_port.sv : DMA burst split, write ordering and read reorder
// ============================================================================

module eyd_dma_port
  import eyd_pkg::*;
  import eyd_top_pkg::*;
#(
    parameter int unsigned Port = 0
) (
    input logic clk,
    input logic rst_n,

    // checked bursts from ingress
    input  logic    in_valid,
    output logic    in_ready,
    input  dma_in_t in,

    // line requests toward the crossbar
    output logic      line_valid,
    input  logic      line_ready,
    output dma_line_t line_msg,

    // line responses from the slices
    input  logic          [NumSlices-1:0] rsp_valid,
    output logic          [NumSlices-1:0] rsp_ready,
    input  dma_line_rsp_t                 rsp_msg  [NumSlices],

    // completions toward the DMA response egress
    output logic     out_valid,
    input  logic     out_ready,
    output out_msg_t out_msg
);

  localparam int unsigned Slots = DmaWbufLines;
  localparam int unsigned RobSize = DmaRobLines;
  localparam int unsigned SlotW = DmaSlotW;
  localparam int unsigned HalfW = BeatW + BeatParW;
  localparam int unsigned RobW = LineW + LineParW;
  localparam int unsigned RobIdxW = $clog2(RobSize);
  localparam int unsigned RobCountW = $clog2(RobSize + 1);
  localparam int unsigned BeatOffW = $clog2(BeatW / 8);
  localparam int unsigned BlockW = AddrW - BeatOffW;
  localparam int unsigned NumCand = NumStreams + 1;
  localparam int unsigned PortW = $clog2(NumDmaPorts);
  localparam logic [LineOffW-1:0] OffFirst = LineOffW'(0);
  localparam logic [LineOffW-1:0] OffLast = LineOffW'(LineBytes - 1);

  function automatic logic [LineBytes-1:0] byte_mask(logic [LineOffW-1:0] first,
                                                     logic [LineOffW-1:0] last);
    logic [LineBytes-1:0] low;
    logic [LineBytes-1:0] high;
    low  = {LineBytes{1'b1}} << first;
    high = {LineBytes{1'b1}} >> (LineOffW'(LineBytes - 1) - last);
    return low & high;
  endfunction

  // ==========================================================================
  // Write buffer slots
  // ==========================================================================

  logic [Slots-1:0]                slot_free_q;
  logic [Slots-1:0][LineAddrW-1:0] slot_line_q;
  logic [Slots-1:0][LineBytes-1:0] slot_mask_q;
  logic [Slots-1:0]                slot_last_q;
  logic [Slots-1:0]                slot_skip_q;
  logic [Slots-1:0][   TagIdW-1:0] slot_tid_q;
  logic [Slots-1:0][    AddrW-1:0] slot_addr_q;
  logic [Slots-1:0][  StreamW-1:0] slot_stream_q;
  logic [Slots-1:0][    PartW-1:0] slot_part_q;
  logic [Slots-1:0]                slot_coherent_q;

  logic                            slot_avail;
  logic [SlotW-1:0]                slot_new;

  always_comb begin
    slot_avail = 1'b0;
    slot_new   = '0;
    for (int i = Slots - 1; i >= 0; i--) begin
      if (slot_free_q[i]) begin
        slot_avail = 1'b1;
        slot_new   = SlotW'(i);
      end
    end
  end

  // ==========================================================================
  // Burst in progress
  // ==========================================================================

  logic                 cur_active_q;
  logic                 cur_write_q;
  logic                 cur_coherent_q;
  logic [  StreamW-1:0] cur_stream_q;
  logic [    PartW-1:0] cur_part_q;
  logic [   TagIdW-1:0] cur_tid_q;
  logic [    AddrW-1:0] cur_addr_q;
  logic [LineAddrW-1:0] cur_line_q;
  logic [LineAddrW-1:0] cur_first_q;
  logic [LineAddrW-1:0] cur_final_q;
  logic [ LineOffW-1:0] cur_first_off_q;
  logic [ LineOffW-1:0] cur_final_off_q;
  logic [   BlockW-1:0] cur_block_q;
  logic                 cur_open_q;
  logic [    SlotW-1:0] cur_slot_q;
  logic                 cur_drop_q;

  logic [    AddrW-1:0] hdr_end;
  assign hdr_end = in.addr + AddrW'(in.length) - 1'b1;

  // line and byte mask of the beat on the port
  logic [LineAddrW-1:0] beat_line;
  logic                 beat_half;
  logic [LineBytes-1:0] beat_mask;
  logic [LineBytes-1:0] read_mask;

  assign beat_line = cur_block_q[BlockW-1:1];
  assign beat_half = cur_block_q[0];
  assign beat_mask = byte_mask(
      (beat_line == cur_first_q) ? cur_first_off_q : OffFirst,
      (beat_line == cur_final_q) ? cur_final_off_q : OffLast
  );
  assign read_mask = byte_mask(
      (cur_line_q == cur_first_q) ? cur_first_off_q : OffFirst,
      (cur_line_q == cur_final_q) ? cur_final_off_q : OffLast
  );

  logic hdr_take;
  logic beat_take;
  logic beat_store;
  logic beat_bad;
  logic line_start;
  logic line_end;
  logic slot_use;
  logic [SlotW-1:0] beat_slot;

  assign line_start = !cur_open_q;
  assign slot_use   = line_start && !cur_drop_q;
  assign beat_slot  = cur_open_q ? cur_slot_q : slot_new;

  // a refused burst holds a slot only to keep its DMA error in stream order
  always_comb begin
    in_ready = 1'b0;
    if (!cur_active_q) in_ready = !(in.is_hdr && in.bad) || slot_avail;
    else if (cur_write_q) in_ready = cur_drop_q || !line_start || slot_avail;
  end

  logic refuse_take;
  logic slot_take;
  logic [SlotW-1:0] push_slot;
  logic [StreamW-1:0] push_stream;

  assign hdr_take    = in_valid && in_ready && !cur_active_q && in.is_hdr && !in.bad;
  assign refuse_take = in_valid && in_ready && !cur_active_q && in.is_hdr && in.bad;
  assign push_slot   = refuse_take ? slot_new : beat_slot;
  assign push_stream = refuse_take ? in.stream : cur_stream_q;
  assign beat_take  = in_valid && in_ready && cur_active_q && cur_write_q;
  assign beat_store = beat_take && !cur_drop_q && !in.bad;
  assign beat_bad   = beat_take && !cur_drop_q && in.bad;
  assign slot_take  = (beat_take && !cur_drop_q && slot_use) || refuse_take;
  assign line_end   = beat_half || in.last;

  // ==========================================================================
  // Stream write queues
  // ==========================================================================

  logic [NumStreams-1:0]            wq_push;
  logic [NumStreams-1:0]            wq_pop;
  logic [NumStreams-1:0]            wq_valid;
  logic [NumStreams-1:0][SlotW-1:0] wq_head;
  logic [NumStreams-1:0]            wq_empty;
  // verilator lint_off UNUSEDSIGNAL
  // A queue holds at most the Slots slots, so it is never full. The bound
  // checker asserts it.
  logic [NumStreams-1:0]            wq_room;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar s = 0; s < NumStreams; s++) begin : g_wq
    logic [$clog2(Slots+1)-1:0] count;
    eyd_fifo #(
        .Width(SlotW),
        .Depth(Slots)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (wq_push[s]),
        .in_ready (wq_room[s]),
        .in_data  (push_slot),
        .out_valid(wq_valid[s]),
        .out_ready(wq_pop[s]),
        .out_data (wq_head[s]),
        .count    (count)
    );
    assign wq_empty[s] = (count == '0);
    assign wq_push[s]  = (refuse_take || beat_bad || (beat_store && line_end)) &&
        (push_stream == StreamW'(s));
  end

  // ==========================================================================
  // Write buffer data
  // ==========================================================================

  logic             wb_rd;
  logic [SlotW-1:0] wb_rd_slot;
  logic [HalfW-1:0] wb_lo_rdata;
  logic [HalfW-1:0] wb_hi_rdata;
  logic             wb_lo_we;
  logic             wb_hi_we;
  logic [HalfW-1:0] wb_lo_wdata;
  logic [HalfW-1:0] wb_hi_wdata;

  // The half of a new line that the burst does not reach is written as zero
  // with good parity, so the whole line checks clean in the slice.
  assign wb_lo_we    = beat_store && (!beat_half || line_start);
  assign wb_hi_we    = beat_store && (beat_half || line_start);
  assign wb_lo_wdata = beat_half ? '0 : {in.parity, in.data};
  assign wb_hi_wdata = beat_half ? {in.parity, in.data} : '0;

  eyd_ram_1r1w #(
      .Width(HalfW),
      .Depth(Slots)
  ) u_wbuf_lo (
      .clk  (clk),
      .re   (wb_rd),
      .raddr(wb_rd_slot),
      .rdata(wb_lo_rdata),
      .we   (wb_lo_we),
      .waddr(beat_slot),
      .wdata(wb_lo_wdata)
  );

  eyd_ram_1r1w #(
      .Width(HalfW),
      .Depth(Slots)
  ) u_wbuf_hi (
      .clk  (clk),
      .re   (wb_rd),
      .raddr(wb_rd_slot),
      .rdata(wb_hi_rdata),
      .we   (wb_hi_we),
      .waddr(beat_slot),
      .wdata(wb_hi_wdata)
  );

  // ==========================================================================
  // Reorder buffer
  // ==========================================================================

  logic [   RobSize-1:0]                rob_valid_q;
  logic [   RobSize-1:0]                rob_done_q;
  logic [   RobSize-1:0]                rob_poison_q;
  logic [   RobSize-1:0][LineAddrW-1:0] rob_line_q;
  logic [   RobSize-1:0][   TagIdW-1:0] rob_tid_q;
  logic [   RobSize-1:0][  StreamW-1:0] rob_stream_q;
  logic [   RobIdxW-1:0]                rob_head_q;
  logic [   RobIdxW-1:0]                rob_tail_q;
  logic [ RobCountW-1:0]                rob_count_q;
  logic [NumStreams-1:0][RobCountW-1:0] rob_in_stream_q;

  logic                                 rob_we;
  logic [   RobIdxW-1:0]                rob_waddr;
  logic [      RobW-1:0]                rob_wdata;
  logic                                 rob_rd;
  logic [      RobW-1:0]                rob_rdata;

  eyd_ram_1r1w #(
      .Width(RobW),
      .Depth(RobSize)
  ) u_rob (
      .clk  (clk),
      .re   (rob_rd),
      .raddr(rob_head_q),
      .rdata(rob_rdata),
      .we   (rob_we),
      .waddr(rob_waddr),
      .wdata(rob_wdata)
  );

  // ==========================================================================
  // Same-line guard
  // ==========================================================================

  logic [NumStreams-1:0]            w_busy_q;
  logic [NumStreams-1:0][SlotW-1:0] w_slot_q;

  function automatic logic line_live(logic [LineAddrW-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < RobSize; i++) begin
      if (rob_valid_q[i] && !rob_done_q[i] && rob_line_q[i] == line) hit = 1'b1;
    end
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (w_busy_q[s] && slot_line_q[w_slot_q[s]] == line) hit = 1'b1;
    end
    return hit;
  endfunction

  // ==========================================================================
  // Completion registers, one per stream
  // ==========================================================================

  logic [NumStreams-1:0]             cpl_valid_q;
  logic [NumStreams-1:0]             cpl_error_q;
  logic [NumStreams-1:0]             cpl_poison_q;
  logic [NumStreams-1:0][TagIdW-1:0] cpl_tid_q;
  logic [NumStreams-1:0][ AddrW-1:0] cpl_addr_q;
  logic [NumStreams-1:0]             w_poison_q;

  // ==========================================================================
  // Line issue
  // ==========================================================================

  // Candidate 0 is the read burst in progress, candidates 1 to 4 the heads
  // of the four stream write queues. A stream only switches between reads
  // and writes once everything of the other kind has been answered.
  logic [   NumCand-1:0]             cand;
  logic [   NumCand-1:0]             pick;
  logic                              issue_load;
  logic                              read_go;
  logic [NumStreams-1:0]             write_go;
  logic [NumStreams-1:0]             skip_go;

  always_comb begin
    cand[0] = cur_active_q && !cur_write_q && (rob_count_q != RobCountW'(RobSize)) &&
        wq_empty[cur_stream_q] && !w_busy_q[cur_stream_q] && !cpl_valid_q[cur_stream_q] &&
        !line_live(cur_line_q);
    for (int unsigned s = 0; s < NumStreams; s++) begin
      cand[s+1] = wq_valid[s] && !w_busy_q[s] && (rob_in_stream_q[s] == '0) &&
          !(slot_last_q[wq_head[s]] && cpl_valid_q[s]) &&
          (slot_skip_q[wq_head[s]] || !line_live(slot_line_q[wq_head[s]]));
    end
  end

  eyd_rr_arb #(
      .N(NumCand)
  ) u_issue_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (cand),
      .advance(issue_load),
      .gnt    (pick)
  );

  // The crossbar's ready comes late from the slice, so a line is issued
  // only into an empty register. At most one line every second cycle leaves
  // the port, which is the rate of its two-beat lines.
  assign issue_load = !line_valid;
  assign read_go    = issue_load && pick[0];

  always_comb begin
    for (int unsigned s = 0; s < NumStreams; s++) begin
      write_go[s] = issue_load && pick[s+1] && !slot_skip_q[wq_head[s]];
      skip_go[s]  = issue_load && pick[s+1] && slot_skip_q[wq_head[s]];
    end
  end

  assign wq_pop = write_go | skip_go;

  always_comb begin
    wb_rd      = 1'b0;
    wb_rd_slot = '0;
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (write_go[s]) begin
        wb_rd      = 1'b1;
        wb_rd_slot = wq_head[s];
      end
    end
  end

  // line request register, data read from the write buffer one cycle later
  dma_line_t line_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid <= 1'b0;
    end else if (issue_load) begin
      line_valid <= read_go || (write_go != '0);
    end else if (line_ready) begin
      line_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (read_go) begin
      line_q          <= '0;
      line_q.write    <= 1'b0;
      line_q.coherent <= cur_coherent_q;
      line_q.port     <= PortW'(Port);
      line_q.stream   <= cur_stream_q;
      line_q.slot     <= rob_tail_q;
      line_q.part     <= cur_part_q;
      line_q.line     <= cur_line_q;
      line_q.mask     <= read_mask;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (write_go[s]) begin
          line_q          <= '0;
          line_q.write    <= 1'b1;
          line_q.coherent <= slot_coherent_q[wq_head[s]];
          line_q.port     <= PortW'(Port);
          line_q.stream   <= StreamW'(s);
          line_q.slot     <= wq_head[s];
          line_q.part     <= slot_part_q[wq_head[s]];
          line_q.line     <= slot_line_q[wq_head[s]];
          line_q.mask     <= slot_mask_q[wq_head[s]];
        end
      end
    end
  end

  always_comb begin
    line_msg = line_q;
    if (line_q.write) begin
      line_msg.data   = {wb_hi_rdata[BeatW-1:0], wb_lo_rdata[BeatW-1:0]};
      line_msg.parity = {wb_hi_rdata[HalfW-1:BeatW], wb_lo_rdata[HalfW-1:BeatW]};
    end
  end

  // ==========================================================================
  // Responses from the slices
  // ==========================================================================

  logic          [NumSlices-1:0] rsp_pick;
  // verilator lint_off UNUSEDSIGNAL
  // the port number was already used by the top to route the response here
  dma_line_rsp_t                 rsp;
  // verilator lint_on UNUSEDSIGNAL
  logic                          rsp_take;
  logic                          rsp_bad;
  logic          [  StreamW-1:0] rsp_stream;

  eyd_rr_arb #(
      .N(NumSlices)
  ) u_rsp_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (rsp_valid),
      .advance(1'b1),
      .gnt    (rsp_pick)
  );

  assign rsp_ready = rsp_pick;

  always_comb begin
    rsp = '0;
    for (int unsigned s = 0; s < NumSlices; s++) begin
      if (rsp_pick[s]) rsp = rsp_msg[s];
    end
  end

  assign rsp_take   = (rsp_pick != '0);
  assign rsp_bad    = rsp.poison || rsp.error;
  assign rsp_stream = slot_stream_q[rsp.slot];
  assign rob_we     = rsp_take && !rsp.write;
  assign rob_waddr  = rsp.slot;
  assign rob_wdata  = {rsp.parity, rsp.data};

  // ==========================================================================
  // Completions toward the egress
  // ==========================================================================

  logic     [NumCand-1:0] out_cand;
  logic     [NumCand-1:0] out_pick;
  logic                   out_load;
  logic                   drain_go;
  out_msg_t               out_q;

  always_comb begin
    out_cand[0] = rob_valid_q[rob_head_q] && rob_done_q[rob_head_q];
    for (int unsigned s = 0; s < NumStreams; s++) out_cand[s+1] = cpl_valid_q[s];
  end

  eyd_rr_arb #(
      .N(NumCand)
  ) u_out_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (out_cand),
      .advance(out_load),
      .gnt    (out_pick)
  );

  assign out_load = !out_valid || out_ready;
  assign drain_go = out_load && out_pick[0];
  assign rob_rd   = drain_go;

  always_ff @(posedge clk) begin
    if (!rst_n) out_valid <= 1'b0;
    else if (out_load) out_valid <= (out_cand != '0);
  end

  always_ff @(posedge clk) begin
    if (drain_go) begin
      out_q          <= '0;
      out_q.opcode   <= OP_DMA_RDATA;
      out_q.tid      <= rob_tid_q[rob_head_q];
      out_q.poison   <= rob_poison_q[rob_head_q];
      out_q.addr     <= {rob_line_q[rob_head_q], OffFirst};
      out_q.stream   <= rob_stream_q[rob_head_q];
      out_q.has_data <= 1'b1;
    end else begin
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (out_load && out_pick[s+1]) begin
          out_q        <= '0;
          out_q.opcode <= cpl_error_q[s] ? OP_DMA_ERR : OP_DMA_WACK;
          out_q.tid    <= cpl_tid_q[s];
          out_q.poison <= cpl_poison_q[s];
          out_q.addr   <= cpl_addr_q[s];
          out_q.stream <= StreamW'(s);
        end
      end
    end
  end

  always_comb begin
    out_msg = out_q;
    if (out_q.has_data) begin
      out_msg.data   = rob_rdata[LineW-1:0];
      out_msg.parity = rob_rdata[RobW-1:LineW];
    end
  end

  // ==========================================================================
  // Control state
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cur_active_q    <= 1'b0;
      cur_write_q     <= 1'b0;
      cur_stream_q    <= '0;
      cur_line_q      <= '0;
      cur_final_q     <= '0;
      cur_block_q     <= '0;
      cur_open_q      <= 1'b0;
      cur_slot_q      <= '0;
      cur_drop_q      <= 1'b0;
      slot_free_q     <= '1;
      slot_skip_q     <= '0;
      slot_last_q     <= '0;
      slot_stream_q   <= '0;
      w_busy_q        <= '0;
      w_slot_q        <= '0;
      w_poison_q      <= '0;
      cpl_valid_q     <= '0;
      cpl_error_q     <= '0;
      cpl_poison_q    <= '0;
      rob_valid_q     <= '0;
      rob_done_q      <= '0;
      rob_stream_q    <= '0;
      rob_head_q      <= '0;
      rob_tail_q      <= '0;
      rob_count_q     <= '0;
      rob_in_stream_q <= '0;
    end else begin

      // burst front
      if (hdr_take) begin
        cur_active_q <= 1'b1;
        cur_write_q  <= in.write;
        cur_stream_q <= in.stream;
        cur_line_q   <= in.addr[AddrW-1:LineOffW];
        cur_final_q  <= hdr_end[AddrW-1:LineOffW];
        cur_block_q  <= in.addr[AddrW-1:BeatOffW];
        cur_open_q   <= 1'b0;
        cur_drop_q   <= 1'b0;
      end

      if (read_go) begin
        cur_line_q <= cur_line_q + 1'b1;
        if (cur_line_q == cur_final_q) cur_active_q <= 1'b0;
      end

      if (beat_take) begin
        cur_block_q <= cur_block_q + 1'b1;
        if (in.last) begin
          cur_active_q <= 1'b0;
          cur_drop_q   <= 1'b0;
        end else if (beat_bad) begin
          cur_drop_q <= 1'b1;
        end
        if (beat_bad || (beat_store && line_end)) cur_open_q <= 1'b0;
        else if (beat_store) cur_open_q <= 1'b1;
        if (beat_store && line_start) cur_slot_q <= slot_new;
      end

      // write buffer slots
      if (slot_take) slot_free_q[slot_new] <= 1'b0;
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (skip_go[s]) slot_free_q[wq_head[s]] <= 1'b1;
      end
      if (rsp_take && rsp.write) slot_free_q[rsp.slot] <= 1'b1;

      if (refuse_take) begin
        slot_stream_q[slot_new] <= in.stream;
        slot_skip_q[slot_new]   <= 1'b1;
        slot_last_q[slot_new]   <= 1'b1;
      end
      if (beat_take && !cur_drop_q) begin
        if (line_start) slot_stream_q[beat_slot] <= cur_stream_q;
        slot_skip_q[beat_slot] <= in.bad;
        slot_last_q[beat_slot] <= in.last || in.bad;
      end

      // stream writes in flight and their completions
      for (int unsigned s = 0; s < NumStreams; s++) begin
        if (write_go[s]) begin
          w_busy_q[s] <= 1'b1;
          w_slot_q[s] <= wq_head[s];
        end
        if (skip_go[s]) begin
          cpl_valid_q[s]  <= 1'b1;
          cpl_error_q[s]  <= 1'b1;
          cpl_poison_q[s] <= 1'b0;
          w_poison_q[s]   <= 1'b0;
        end
        if (out_load && out_pick[s+1]) cpl_valid_q[s] <= 1'b0;
      end

      if (rsp_take && rsp.write) begin
        w_busy_q[rsp_stream] <= 1'b0;
        if (slot_last_q[rsp.slot]) begin
          cpl_valid_q[rsp_stream]  <= 1'b1;
          cpl_error_q[rsp_stream]  <= 1'b0;
          cpl_poison_q[rsp_stream] <= w_poison_q[rsp_stream] || rsp_bad;
          w_poison_q[rsp_stream]   <= 1'b0;
        end else begin
          w_poison_q[rsp_stream] <= w_poison_q[rsp_stream] || rsp_bad;
        end
      end

      // reorder buffer
      if (read_go) begin
        rob_valid_q[rob_tail_q]  <= 1'b1;
        rob_done_q[rob_tail_q]   <= 1'b0;
        rob_stream_q[rob_tail_q] <= cur_stream_q;
        rob_tail_q               <= rob_tail_q + 1'b1;
      end
      if (rsp_take && !rsp.write) rob_done_q[rsp.slot] <= 1'b1;
      if (drain_go) begin
        rob_valid_q[rob_head_q] <= 1'b0;
        rob_head_q              <= rob_head_q + 1'b1;
      end
      rob_count_q <= rob_count_q + RobCountW'(read_go) - RobCountW'(drain_go);
      for (int unsigned s = 0; s < NumStreams; s++) begin
        rob_in_stream_q[s] <= rob_in_stream_q[s] +
            RobCountW'(read_go && cur_stream_q == StreamW'(s)) -
            RobCountW'(drain_go && rob_stream_q[rob_head_q] == StreamW'(s));
      end
    end
  end

  // ==========================================================================
  // Descriptors and completion fields
  // ==========================================================================

  // Every field below is read only under a valid or busy bit of the control
  // state, so these registers have no reset.
  always_ff @(posedge clk) begin
    if (hdr_take) begin
      cur_coherent_q  <= in.coherent;
      cur_part_q      <= in.part;
      cur_tid_q       <= in.tid;
      cur_addr_q      <= in.addr;
      cur_first_q     <= in.addr[AddrW-1:LineOffW];
      cur_first_off_q <= in.addr[LineOffW-1:0];
      cur_final_off_q <= hdr_end[LineOffW-1:0];
    end

    // slot descriptors, written when a line opens
    if (refuse_take) begin
      slot_tid_q[slot_new]  <= in.tid;
      slot_addr_q[slot_new] <= in.addr;
    end
    if (beat_take && !cur_drop_q && line_start) begin
      slot_line_q[beat_slot]     <= beat_line;
      slot_mask_q[beat_slot]     <= beat_mask;
      slot_tid_q[beat_slot]      <= cur_tid_q;
      slot_addr_q[beat_slot]     <= cur_addr_q;
      slot_part_q[beat_slot]     <= cur_part_q;
      slot_coherent_q[beat_slot] <= cur_coherent_q;
    end

    // completions
    for (int unsigned s = 0; s < NumStreams; s++) begin
      if (skip_go[s]) begin
        cpl_tid_q[s]  <= slot_tid_q[wq_head[s]];
        cpl_addr_q[s] <= slot_addr_q[wq_head[s]];
      end
    end
    if (rsp_take && rsp.write && slot_last_q[rsp.slot]) begin
      cpl_tid_q[rsp_stream]  <= slot_tid_q[rsp.slot];
      cpl_addr_q[rsp_stream] <= slot_addr_q[rsp.slot];
    end

    // reorder buffer
    if (read_go) begin
      rob_line_q[rob_tail_q] <= cur_line_q;
      rob_tid_q[rob_tail_q]  <= cur_tid_q;
    end
    if (rsp_take && !rsp.write) rob_poison_q[rsp.slot] <= rsp_bad;
  end

endmodule
