// ============================================================================
// eyd_ingress.sv : port beat assembly and message checks
// ============================================================================

module eyd_ingress
  import eyd_pkg::*;
  import eyd_top_pkg::*;
#(
    parameter plane_e      Plane = PLANE_REQ,
    parameter int unsigned Port  = 0
) (
    input logic clk,
    input logic rst_n,

    // port plane
    input  logic                in_valid,
    output logic                in_ready,
    input  logic [   BeatW-1:0] in_data,
    input  logic [BeatParW-1:0] in_parity,
    input  logic                in_last,

    // configuration
    // verilator lint_off UNUSEDSIGNAL
    // only the fence and partition fields concern a port
    input cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic hold,

    // release of the agent starting, a partly taken message is dropped
    input logic abandon,

    // closing messages toward this agent, for the duplicate check
    // verilator lint_off UNUSEDSIGNAL
    // the DMA plane has no duplicate check
    input close_t [ NumHeldClose-1:0] close_held,
    input close_t [NumTakenClose-1:0] close_taken,
    // verilator lint_on UNUSEDSIGNAL

    // verilator lint_off UNUSEDSIGNAL
    // each plane kind leaves the ready of the other kind's output unused
    // agent message toward the crossbar
    output logic msg_valid,
    input  logic msg_ready,
    output msg_t msg,
    output logic msg_dup,

    // DMA header and beats toward the DMA port
    output logic    dma_valid,
    input  logic    dma_ready,
    // verilator lint_on UNUSEDSIGNAL
    output dma_in_t dma,

    // error response to a fenced requester
    output logic     ersp_valid,
    input  logic     ersp_ready,
    output out_msg_t ersp,

    // a request of the agent is held here, for the release of a fence
    output logic req_held,

    // error record, count pulse and lost record
    output logic       err_valid,
    input  logic       err_ready,
    output err_event_t err_ev,
    output logic       err_fire,
    output err_class_e err_fire_cls,
    output logic       err_lost
);

  localparam logic [SourceW-1:0] PortSource =
      (Plane == PLANE_DMA) ? SourceW'(NumAgents + Port) : SourceW'(Port);

  localparam int unsigned MsgW = $bits(msg_t);
  localparam int unsigned DmaW = $bits(dma_in_t);
  localparam int unsigned QueueDepth = 2;

  // ==========================================================================
  // Opcode rules per plane
  // ==========================================================================

  function automatic logic opcode_legal(logic [OpcodeW-1:0] op);
    case (Plane)
      PLANE_REQ: return op inside {OP_GETS, OP_GETM, OP_PUTS, OP_PUTM};
      PLANE_RSP: return op inside {OP_INV_ACK, OP_DATA, OP_INV_SET_DATA, OP_INV_SET_ACK};
      default:   return op inside {OP_DMA_READ, OP_DMA_WRITE};
    endcase
  endfunction

  function automatic logic opcode_has_data(logic [OpcodeW-1:0] op);
    return op inside {OP_PUTM, OP_DATA, OP_INV_SET_DATA};
  endfunction

  function automatic logic opcode_uses_part(logic [OpcodeW-1:0] op);
    return op inside {OP_GETS, OP_GETM, OP_DMA_READ, OP_DMA_WRITE};
  endfunction

  // an agent message names a line, except the Inv-Set ack, which names none
  function automatic logic opcode_uses_line(logic [OpcodeW-1:0] op);
    return (Plane != PLANE_DMA) && (op != OP_INV_SET_ACK);
  endfunction

  // verilator lint_off UNUSEDSIGNAL
  // the check reads only the reserved fields of the header
  function automatic logic reserved_clear(hdr_t h);
    return (h.reserved_hi == '0) && (h.reserved_12 == '0) && !h.reserved_31;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // ==========================================================================
  // Beat decode
  // ==========================================================================

  hdr_t                hdr_in;
  logic [BeatParW-1:0] parity_groups;
  logic                parity_bad;
  logic                accept;
  logic                first;

  logic [BeatIdxW-1:0] beat_q;
  logic [BeatIdxW-1:0] beat_next;
  logic [BeatIdxW-1:0] expect_q;
  logic [BeatIdxW-1:0] expect_beats;
  logic                err_q;
  logic                dropping_q;

  // verilator lint_off UNUSEDSIGNAL
  // the DMA plane forwards beats at once and keeps only header fields
  hdr_t                hdr_q;
  logic [   BeatW-1:0] beat1_data_q;
  logic [BeatParW-1:0] beat1_parity_q;
  hdr_t                hdr_cur;
  // verilator lint_on UNUSEDSIGNAL

  assign hdr_in        = hdr_t'(in_data);
  assign parity_groups = beat_parity(in_data) ^ in_parity;
  assign parity_bad    = (parity_groups != '0);
  assign accept        = in_valid && in_ready;
  assign first         = (beat_q == '0);
  assign beat_next     = (beat_q == '1) ? beat_q : beat_q + 1'b1;
  assign hdr_cur       = first ? hdr_in : hdr_q;

  // total beats of the message, header included
  always_comb begin
    if (Plane == PLANE_DMA) begin
      expect_beats = (hdr_in.opcode == OP_DMA_WRITE) ?
          dma_data_beats(hdr_in.addr, hdr_in.length) + 1'b1 : BeatIdxW'(1);
    end else begin
      expect_beats = opcode_has_data(hdr_in.opcode) ? BeatIdxW'(1 + BeatsPerLine) : BeatIdxW'(1);
    end
  end

  logic [BeatIdxW-1:0] expect_cur;
  assign expect_cur = first ? expect_beats : expect_q;

  // ==========================================================================
  // Checks, first failure wins
  // ==========================================================================

  logic                       hdr_fail;
  err_class_e                 hdr_cls;
  logic       [SyndromeW-1:0] hdr_synd;
  logic                       length_bad;
  logic                       new_fail;
  err_class_e                 new_cls;
  logic       [SyndromeW-1:0] new_synd;
  logic                       fenced_now;
  logic                       dma_len_bad;
  logic                       dma_past_top;
  // verilator lint_off UNUSEDSIGNAL
  // used by the DMA plane only
  logic                       dma_refuse;
  // verilator lint_on UNUSEDSIGNAL

  assign fenced_now = (Plane != PLANE_DMA) && cfg.fence[Port[AgentW-1:0]];
  assign dma_len_bad = (hdr_in.length == '0) || (hdr_in.length > DmaLenW'(DmaMaxLen));
  assign dma_past_top =
      ({1'b0, hdr_in.addr} + (AddrW + 1)'(hdr_in.length)) > (AddrW + 1)'(1) << AddrW;

  // A beat count that has saturated can no longer match, so an endless
  // message is dropped as too long once last arrives.
  assign length_bad = in_last ? (beat_next != expect_cur) : (beat_next >= expect_cur);

  // header checks in the order parity, format, source, fence, partition
  always_comb begin
    hdr_fail = 1'b1;
    hdr_cls  = ERR_PARITY;
    hdr_synd = SyndromeW'(parity_groups);
    if (parity_bad) begin
      hdr_cls = ERR_PARITY;
    end else if (!opcode_legal(hdr_in.opcode)) begin
      hdr_cls  = ERR_FORMAT;
      hdr_synd = {FmtOpcode, hdr_in.opcode};
    end else if (!reserved_clear(hdr_in)) begin
      hdr_cls  = ERR_FORMAT;
      hdr_synd = {FmtReserved, hdr_in.opcode};
    end else if (Plane == PLANE_DMA && (dma_len_bad || dma_past_top)) begin
      hdr_cls  = ERR_FORMAT;
      hdr_synd = {FmtDmaLen, hdr_in.opcode};
    end else if (length_bad) begin
      hdr_cls  = ERR_FORMAT;
      hdr_synd = {FmtLength, hdr_in.opcode};
    end else if (opcode_uses_line(hdr_in.opcode) && hdr_in.addr[LineOffW-1:0] != '0) begin
      hdr_cls  = ERR_FORMAT;
      hdr_synd = {FmtAlign, hdr_in.opcode};
    end else if (hdr_in.source != PortSource) begin
      hdr_cls  = ERR_SOURCE;
      hdr_synd = SyndromeW'(hdr_in.source);
    end else if (fenced_now) begin
      // judged as fenced once the whole message has arrived
      hdr_fail = 1'b0;
    end else if (Plane != PLANE_RSP && opcode_uses_part(
            hdr_in.opcode
        ) && !cfg.allowed_parts[PortSource][hdr_in.part]) begin
      hdr_cls  = ERR_PARTITION;
      hdr_synd = SyndromeW'(hdr_in.part);
    end else begin
      hdr_fail = 1'b0;
    end
  end

  always_comb begin
    new_fail = 1'b0;
    new_cls  = ERR_PARITY;
    new_synd = '0;
    if (first && hdr_fail) begin
      new_fail = 1'b1;
      new_cls  = hdr_cls;
      new_synd = hdr_synd;
    end else if (!first && parity_bad) begin
      new_fail = 1'b1;
      new_cls  = ERR_PARITY;
      new_synd = {beat_q, parity_groups};
    end else if (!first && length_bad) begin
      new_fail = 1'b1;
      new_cls  = ERR_FORMAT;
      new_synd = {FmtLength, hdr_cur.opcode};
    end
  end

  // a DMA header that passed parity, opcode and source is answered with a
  // DMA error when a later check fails
  assign dma_refuse = (Plane == PLANE_DMA) && first && new_fail && !parity_bad && opcode_legal(
      hdr_in.opcode
  ) && (hdr_in.source == PortSource);

  // ==========================================================================
  // Message state
  // ==========================================================================

  logic msg_done;
  logic msg_good;
  logic raise;
  err_class_e raise_cls;
  logic [SyndromeW-1:0] raise_synd;

  assign msg_done = accept && in_last;
  assign msg_good = msg_done && !err_q && !dropping_q && !new_fail;

  always_comb begin
    raise      = 1'b0;
    raise_cls  = new_cls;
    raise_synd = new_synd;
    if (accept && !err_q && !dropping_q && new_fail) begin
      raise = 1'b1;
    end else if (msg_good && fenced_now) begin
      raise      = 1'b1;
      raise_cls  = ERR_FENCED;
      raise_synd = SyndromeW'(hdr_cur.opcode);
    end
  end

  // A message still partly taken when the release of its agent starts was
  // cut short by the agent's reset, and its remaining beats never come.
  logic cut;

  assign cut = (Plane != PLANE_DMA) && abandon;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q     <= '0;
      expect_q   <= '0;
      err_q      <= 1'b0;
      dropping_q <= 1'b0;
    end else if (cut) begin
      beat_q     <= '0;
      err_q      <= 1'b0;
      dropping_q <= 1'b0;
    end else if (accept) begin
      if (in_last) begin
        beat_q     <= '0;
        err_q      <= 1'b0;
        dropping_q <= 1'b0;
      end else begin
        beat_q <= beat_next;
        if (first) expect_q <= expect_beats;
        if (new_fail) err_q <= 1'b1;
        // a DMA burst drops the rest of its beats after a bad header or its length
        if (Plane == PLANE_DMA && (first ? new_fail : beat_next >= expect_q)) dropping_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (accept && first) hdr_q <= hdr_in;
    if (accept && beat_q == BeatIdxW'(1)) begin
      beat1_data_q   <= in_data;
      beat1_parity_q <= in_parity;
    end
  end

  // ==========================================================================
  // Error event and error response registers
  // ==========================================================================

  logic ersp_push;
  logic space;
  logic err_free;
  logic err_load;

  assign ersp_push = (Plane == PLANE_REQ) && msg_good && fenced_now;

  // Every event is counted through err_fire. Its record waits in err_ev, and
  // a record that finds the register still full is lost and reported, so the
  // port never waits for the error log.
  assign err_free  = !err_valid || err_ready;
  assign err_load  = raise && err_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid  <= 1'b0;
      err_fire   <= 1'b0;
      err_lost   <= 1'b0;
      ersp_valid <= 1'b0;
    end else begin
      if (err_load) err_valid <= 1'b1;
      else if (err_ready) err_valid <= 1'b0;
      err_fire <= raise;
      err_lost <= raise && !err_free;
      if (ersp_push) ersp_valid <= 1'b1;
      else if (ersp_ready) ersp_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (raise) err_fire_cls <= raise_cls;
    if (err_load) begin
      err_ev.cls          <= raise_cls;
      err_ev.source       <= PortSource;
      err_ev.source_valid <= 1'b1;
      err_ev.slice        <= '0;
      err_ev.slice_valid  <= 1'b0;
      err_ev.addr         <= hdr_cur.addr;
      err_ev.syndrome     <= raise_synd;
    end
    if (ersp_push) begin
      ersp        <= '0;
      ersp.opcode <= OP_ERR_RSP;
      ersp.tid    <= hdr_cur.tid;
      ersp.addr   <= hdr_cur.addr;
    end
  end

  // ==========================================================================
  // Output queue and port ready
  // ==========================================================================

  logic                            push;
  logic                            push_ready;
  // verilator lint_off UNUSEDSIGNAL
  // read by the bound checker
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  // verilator lint_on UNUSEDSIGNAL

  if (Plane == PLANE_DMA) begin : g_dma
    dma_in_t entry;

    always_comb begin
      entry          = '0;
      entry.is_hdr   = first;
      entry.write    = (hdr_in.opcode == OP_DMA_WRITE);
      entry.coherent = hdr_in.dma_mode;
      entry.stream   = hdr_in.stream;
      entry.part     = hdr_in.part;
      entry.tid      = hdr_in.tid;
      entry.addr     = hdr_in.addr;
      entry.length   = hdr_in.length;
      entry.data     = in_data;
      entry.parity   = in_parity;
      entry.bad      = err_q || new_fail;
      entry.last     = first ? (!entry.write || new_fail) : (in_last || beat_next >= expect_q);
    end

    assign push = accept && !dropping_q && (first ? (!new_fail || dma_refuse) : 1'b1);

    eyd_fifo #(
        .Width(DmaW),
        .Depth(QueueDepth)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push),
        .in_ready (push_ready),
        .in_data  (entry),
        .out_valid(dma_valid),
        .out_ready(dma_ready),
        .out_data (dma),
        .count    (queue_count)
    );

    assign msg_valid = 1'b0;
    assign msg       = '0;
    assign msg_dup   = 1'b0;
  end else begin : g_agent
    msg_t                          entry;
    logic [QueueDepth-1:0]         slot_valid;
    logic [QueueDepth-1:0][MsgW:0] slot_data;
    logic [QueueDepth-1:0][MsgW:0] slot_set;
    // verilator lint_off UNUSEDSIGNAL
    // only the address of a waiting entry is compared
    msg_t                          slot_msg   [QueueDepth];
    // verilator lint_on UNUSEDSIGNAL
    logic [ LineAddrW-1:0]         hdr_line;
    logic                          held_hit;
    logic                          taken_hit;
    logic                          dup_now;
    logic                          dup_q;

    // ========================================================================
    // Duplicate marks
    // ========================================================================

    // A request is a duplicate when its header meets a closing message for
    // the same line toward this agent, held in a boundary or egress queue or
    // taken from a slice in the cycle before. A request that already waits
    // here is marked by a closing message taken later, until it leaves for
    // the crossbar.
    function automatic logic any_closes(close_t [NumTakenClose-1:0] taken,
                                        logic [LineAddrW-1:0] line);
      logic hit;
      hit = 1'b0;
      for (int k = 0; k < NumTakenClose; k++) hit |= closes_line(taken[k], PortSource, line);
      return hit;
    endfunction

    assign hdr_line = hdr_cur.addr[AddrW-1:LineOffW];

    always_comb begin
      held_hit = 1'b0;
      for (int k = 0; k < NumHeldClose; k++) begin
        held_hit |= closes_line(close_held[k], PortSource, hdr_line);
      end
      taken_hit = any_closes(close_taken, hdr_line);
    end

    assign dup_now = (Plane == PLANE_REQ) &&
        (first ? (held_hit || taken_hit) : (dup_q || taken_hit));

    always_ff @(posedge clk) begin
      if (!rst_n) dup_q <= 1'b0;
      else dup_q <= dup_now;
    end

    always_comb begin
      for (int i = 0; i < QueueDepth; i++) begin
        slot_msg[i] = msg_t'(slot_data[i][MsgW-1:0]);
        slot_set[i] = '0;
        slot_set[i][MsgW] = (Plane == PLANE_REQ) && slot_valid[i] &&
            any_closes(close_taken, slot_msg[i].addr[AddrW-1:LineOffW]);
      end
    end

    // Header fields that the opcode does not use are passed on as zero, so
    // that no slice can act on them. No inbound opcode uses grant.
    always_comb begin
      entry          = '0;
      entry.opcode   = hdr_cur.opcode;
      entry.source   = hdr_cur.source;
      entry.tid      = hdr_cur.tid;
      entry.part     = opcode_uses_part(hdr_cur.opcode) ? hdr_cur.part : '0;
      entry.poison   = opcode_has_data(hdr_cur.opcode) && hdr_cur.poison;
      entry.dirty    = (hdr_cur.opcode == OP_DATA) && hdr_cur.dirty;
      entry.addr     = hdr_cur.addr;
      entry.has_data = !first;
      entry.data     = first ? '0 : {in_data, beat1_data_q};
      entry.parity   = first ? '0 : {in_parity, beat1_parity_q};
    end

    assign push = msg_good && !fenced_now;

    eyd_fifo_peek #(
        .Width(MsgW + 1),
        .Depth(QueueDepth)
    ) u_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (push),
        .in_ready  (push_ready),
        .in_data   ({dup_now, entry}),
        .out_valid (msg_valid),
        .out_ready (msg_ready),
        .out_data  ({msg_dup, msg}),
        .count     (queue_count),
        .slot_valid(slot_valid),
        .slot_data (slot_data),
        .slot_set  (slot_set)
    );

    assign dma_valid = 1'b0;
    assign dma       = '0;
  end

  assign space    = push_ready && !ersp_valid;

  assign req_held = (Plane == PLANE_REQ) && ((beat_q != '0) || msg_valid || ersp_valid);
  assign in_ready = rst_n && !hold && !cut && space;

endmodule
