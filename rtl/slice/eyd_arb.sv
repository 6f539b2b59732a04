// ============================================================================
// eyd_arb.sv : slice arbiter and tracker allocation, stage A
// ============================================================================

module eyd_arb
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic pipe_adv,
    input logic sweep_busy,
    input logic fill_starved,

    input  logic req_valid,
    output logic req_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // dirty and grant carry nothing on the request plane
    input  msg_t req_msg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic req_dup,

    // closing messages still in the slice, for the duplicate check
    input close_t [NumSliceClose-1:0] close_view,

    input  logic      dma_valid,
    output logic      dma_ready,
    input  dma_line_t dma_msg,

    eyd_trk_if.arb trk,
    eyd_mem_if.arb mem,
    eyd_chan_if.rx mnt,

    output logic a_valid,
    output op_t  a_op
);

  // ==========================================================================
  // Source classes
  // ==========================================================================

  localparam int unsigned NumClasses = 5;
  localparam int unsigned ClsWake = 0;
  localparam int unsigned ClsFill = 1;
  localparam int unsigned ClsReq = 2;
  localparam int unsigned ClsDma = 3;
  localparam int unsigned ClsMaint = 4;
  localparam int unsigned AgeW = 4;
  localparam int unsigned AgeLimit = 15;
  localparam int unsigned GapW = 3;
  localparam int unsigned StarveGap = 5;

  typedef enum logic [1:0] {
    MERGE_IDLE  = 2'd0,
    MERGE_GAP   = 2'd1,
    MERGE_WRITE = 2'd2
  } merge_phase_e;

  logic         [NumClasses-1:0]           cls_valid;
  logic         [NumClasses-1:0]           can_take;
  logic         [NumClasses-1:0]           takeable;
  logic         [NumClasses-1:0]           urgent;
  logic         [NumClasses-1:0]           first_urgent;
  logic         [NumClasses-1:0]           first_takeable;
  logic         [NumClasses-1:0]           grant;
  logic         [NumClasses-1:0]           taken;
  logic         [NumClasses-1:0][AgeW-1:0] age;
  logic                                    can_issue;
  logic                                    starve_gap;
  logic         [      GapW-1:0]           gap_wait;
  merge_phase_e                            merge_phase;
  op_t                                     merge_op;
  op_t                                     req_op;
  op_t                                     dma_op;
  op_t                                     new_op;
  logic                                    alloc_grant;
  logic                                    mnt_needs_trk;
  logic                                    alloc_done;

  // ==========================================================================
  // Message to op conversion
  // ==========================================================================

  always_comb begin
    req_op          = '0;
    req_op.kind     = OPK_REQ;
    req_op.opcode   = req_msg.opcode;
    req_op.source   = req_msg.source;
    req_op.tid      = req_msg.tid;
    req_op.part     = req_msg.part;
    req_op.line     = req_msg.addr[AddrW-1:LineOffW];
    req_op.has_data = req_msg.has_data;
    req_op.poison   = req_msg.poison;
  end

  always_comb begin
    dma_op               = '0;
    dma_op.kind          = OPK_DMA;
    dma_op.opcode        = dma_msg.write ? OP_DMA_WRITE : OP_DMA_READ;
    dma_op.source        = SourceW'(NumAgents) + SourceW'(dma_msg.port);
    dma_op.tid           = {dma_msg.port, dma_msg.stream, dma_msg.slot};
    dma_op.part          = dma_msg.part;
    dma_op.line          = dma_msg.line;
    dma_op.has_data      = dma_msg.write;
    dma_op.dma_write     = dma_msg.write;
    dma_op.dma_coherent  = dma_msg.coherent;
    dma_op.dma_port      = dma_msg.port;
    dma_op.dma_slot      = dma_msg.slot;
    dma_op.dma_full_mask = (dma_msg.mask == '1);
  end

  // A merge write reserves the two slots behind its read.
  function automatic logic needs_merge(op_kind_e kind, logic dma_write, logic dma_full_mask);
    logic masked_write;
    masked_write = dma_write && !dma_full_mask && (kind inside {OPK_DMA, OPK_REPLAY, OPK_COMPLETE});
    return masked_write || (kind == OPK_SCRUB);
  endfunction

  // ==========================================================================
  // Grant
  // ==========================================================================

  assign cls_valid[ClsWake] = trk.wake_valid;
  assign cls_valid[ClsFill] = mem.op_valid;
  assign cls_valid[ClsReq] = req_valid;
  assign cls_valid[ClsDma] = dma_valid;
  assign cls_valid[ClsMaint] = mnt.valid;

  // A starved fill gets one empty slot, then the gap reaches W before
  // another is considered.
  assign starve_gap = fill_starved && (gap_wait == '0);
  assign can_issue = pipe_adv && !sweep_busy && (merge_phase == MERGE_IDLE) && !starve_gap;

  // Whether a grant would be taken this cycle, from the same terms as the
  // tracker file's alloc_ready. A class that cannot allocate does not hold
  // the grant while another class can be taken, so a request that finds no
  // free request tracker passes neither the completions that free one nor a
  // maintenance step that takes a reserved tracker.
  assign can_take[ClsWake] = 1'b1;
  assign can_take[ClsFill] = 1'b1;
  assign can_take[ClsReq] = req_dup || (trk.req_trk_free && !trk.src_full[req_op.source] &&
                                        !(trk.lb_claimed && req_op.has_data));
  assign can_take[ClsDma] = trk.req_trk_free && !trk.src_full[dma_op.source] &&
                            !(trk.lb_claimed && dma_op.has_data);
  assign can_take[ClsMaint] = !mnt_needs_trk ||
                              (trk.rsv_trk_free &&
                               !(trk.lb_claimed && (mnt.msg.has_data || mnt.msg.dma_write)));

  assign takeable = cls_valid & can_take;

  always_comb begin
    for (int c = 0; c < NumClasses; c++) begin
      urgent[c] = takeable[c] && (age[c] == AgeW'(AgeLimit));
    end
  end

  // lowest class first, which puts completions ahead of new work
  function automatic logic [NumClasses-1:0] first_class(logic [NumClasses-1:0] classes);
    logic [NumClasses-1:0] first;
    first = '0;
    for (int c = NumClasses - 1; c >= 0; c--) begin
      if (classes[c]) first = NumClasses'(1) << c;
    end
    return first;
  endfunction

  // Aged classes first, then the others that can be taken. The two picks
  // run side by side ahead of one select, to keep the path from can_take
  // short.
  assign first_urgent   = first_class(urgent);
  assign first_takeable = first_class(takeable);

  always_comb begin
    grant = '0;
    if (can_issue) grant = (urgent != '0) ? first_urgent : first_takeable;
  end

  // ==========================================================================
  // Tracker allocation
  // ==========================================================================

  // Line flushes, invalidations and set recalls take a reserved tracker here,
  // so that they serialize with requests on their line.
  assign mnt_needs_trk = (mnt.msg.kind == OPK_MAINT) &&
                         (mnt.msg.maint_op inside {MNT_FLUSH, MNT_INVALIDATE, MNT_SET_RECALL});

  assign alloc_grant = (grant[ClsReq] && !req_dup) || grant[ClsDma] ||
                       (grant[ClsMaint] && mnt_needs_trk);

  always_comb begin
    if (grant[ClsReq]) new_op = req_op;
    else if (grant[ClsDma]) new_op = dma_op;
    else new_op = mnt.msg;
  end

  // ==========================================================================
  // Duplicates
  // ==========================================================================

  // A request marked upstream takes neither a tracker nor quota. One whose
  // line has a closing message of its source still in the slice, past its
  // retired tracker, is refused like a duplicate found by the tracker file.
  logic req_closed;
  logic closed_dup;

  always_comb begin
    req_closed = 1'b0;
    for (int k = 0; k < NumSliceClose; k++) begin
      req_closed |= closes_line(close_view[k], req_msg.source, req_op.line);
    end
  end

  assign closed_dup         = grant[ClsReq] && !req_dup && req_closed;

  assign trk.alloc_valid    = alloc_grant && !closed_dup;
  assign trk.alloc_reserved = grant[ClsMaint];
  assign trk.alloc_op       = new_op;
  assign trk.alloc_data     = grant[ClsReq] ? req_msg.data : dma_msg.data;
  assign trk.alloc_parity   = grant[ClsReq] ? req_msg.parity : dma_msg.parity;

  always_comb begin
    if (grant[ClsReq]) trk.alloc_mask = {LineBytes{req_msg.has_data}};
    else if (grant[ClsDma]) trk.alloc_mask = dma_msg.mask;
    else trk.alloc_mask = '0;
  end

  assign alloc_done      = alloc_grant && trk.alloc_ready;

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  assign trk.wake_ready  = grant[ClsWake];
  assign mem.op_ready    = grant[ClsFill];
  assign mnt.ready       = grant[ClsMaint] && (!mnt_needs_trk || trk.alloc_ready);
  assign req_ready       = grant[ClsReq] && (req_dup || trk.alloc_ready);
  assign dma_ready       = grant[ClsDma] && trk.alloc_ready;

  assign taken[ClsWake]  = grant[ClsWake];
  assign taken[ClsFill]  = grant[ClsFill];
  assign taken[ClsReq]   = req_ready;
  assign taken[ClsDma]   = dma_ready;
  assign taken[ClsMaint] = mnt.ready;

  // ==========================================================================
  // Op toward T1
  // ==========================================================================

  always_comb begin
    a_valid = 1'b0;
    a_op    = '0;
    if (pipe_adv && (merge_phase == MERGE_WRITE)) begin
      a_valid = 1'b1;
      a_op    = merge_op;
    end else if (grant[ClsWake]) begin
      a_valid = 1'b1;
      a_op    = trk.wake_op;
    end else if (grant[ClsFill]) begin
      a_valid = 1'b1;
      a_op    = mem.op;
    end else if (grant[ClsMaint] && !mnt_needs_trk) begin
      a_valid = 1'b1;
      a_op    = mnt.msg;
    end else if ((grant[ClsReq] && req_dup) ||
                 (alloc_done && (trk.alloc_duplicate || closed_dup))) begin
      // A duplicate also matches its own line, but gets no tracker and only
      // carries its error response.
      a_valid        = 1'b1;
      a_op           = new_op;
      a_op.kind      = OPK_ERR_RSP;
      a_op.trk       = '0;
      a_op.trk_valid = 1'b0;
    end else if (alloc_done && !trk.alloc_chained) begin
      a_valid        = 1'b1;
      a_op           = new_op;
      a_op.trk       = trk.alloc_id;
      a_op.trk_valid = 1'b1;
    end
  end

  // ==========================================================================
  // Merge slots and ages
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      merge_phase <= MERGE_IDLE;
      merge_op    <= '0;
    end else if (pipe_adv) begin
      case (merge_phase)
        MERGE_IDLE: begin
          if (a_valid && needs_merge(a_op.kind, a_op.dma_write, a_op.dma_full_mask)) begin
            merge_phase   <= MERGE_GAP;
            merge_op      <= a_op;
            merge_op.kind <= OPK_MERGE_WR;
          end
        end
        MERGE_GAP:   merge_phase <= MERGE_WRITE;
        MERGE_WRITE: merge_phase <= MERGE_IDLE;
        default:     merge_phase <= MERGE_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_wait <= '0;
    end else if (pipe_adv && (merge_phase == MERGE_IDLE)) begin
      if (starve_gap) gap_wait <= GapW'(StarveGap);
      else if (gap_wait != '0) gap_wait <= gap_wait - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else if (can_issue) begin
      for (int c = 0; c < NumClasses; c++) begin
        if (!cls_valid[c] || taken[c]) age[c] <= '0;
        else if (age[c] != AgeW'(AgeLimit)) age[c] <= age[c] + 1'b1;
      end
    end
  end

endmodule
