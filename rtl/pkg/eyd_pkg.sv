// ============================================================================
// eyd_pkg.sv : Eurydome-LLC shared parameters and types
// ============================================================================

package eyd_pkg;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // verilog_format: off
  localparam int unsigned NumCores      = 8;
  localparam int unsigned NumAgents     = 12;
  localparam int unsigned NumDmaPorts   = 4;
  localparam int unsigned NumSources    = 16;
  localparam int unsigned NumSlices     = 4;
  localparam int unsigned NumWays       = 16;
  localparam int unsigned NumPartitions = 8;
  localparam int unsigned NumStreams    = 4;

  localparam int unsigned SetsFull      = 2048;
  localparam int unsigned SetsLayout    = 256;

  localparam int unsigned AddrW         = 40;
  localparam int unsigned LineOffW      = 6;
  localparam int unsigned LineAddrW     = AddrW - LineOffW;
  localparam int unsigned LineBytes     = 64;
  localparam int unsigned LineW         = 512;
  localparam int unsigned LineParW      = 16;
  localparam int unsigned BeatW         = 256;
  localparam int unsigned BeatParW      = 8;
  localparam int unsigned BeatsPerLine  = 2;
  localparam int unsigned ParGroupW     = 32;
  localparam int unsigned ParGroupBytes = ParGroupW / 8;

  localparam int unsigned SourceW       = 4;
  localparam int unsigned AgentW        = 4;
  localparam int unsigned SliceW        = 2;
  localparam int unsigned WayW          = 4;
  localparam int unsigned PartW         = 3;
  localparam int unsigned StreamW       = 2;
  localparam int unsigned TagIdW        = 8;
  localparam int unsigned OpcodeW       = 8;

  // set index width covers the full-size configuration, upper bits zero otherwise
  localparam int unsigned SetW          = 11;
  localparam int unsigned TagW          = AddrW - LineOffW - $clog2(SetsLayout);

  localparam int unsigned NumTrackers   = 64;
  localparam int unsigned NumReqTrk     = 60;
  localparam int unsigned NumRsvTrk     = 4;
  localparam int unsigned TrkW          = 6;
  localparam int unsigned NumReads      = 48;
  localparam int unsigned NumWbEntries  = 48;
  localparam int unsigned WbIdW         = 6;
  localparam int unsigned LostRecords   = 16;
  localparam int unsigned LostCountW    = $clog2(LostRecords + 1);

  localparam int unsigned DmaLenW       = 13;
  localparam int unsigned DmaMaxLen     = 4096;
  localparam int unsigned DmaRobLines   = 16;
  localparam int unsigned DmaWbufLines  = 16;
  localparam int unsigned DmaSlotW      = 4;

  localparam int unsigned RripW         = 2;
  localparam int unsigned RripMax       = 3;

  localparam int unsigned AxiIdW        = 6;
  localparam int unsigned AxiDataW      = 256;
  localparam int unsigned AxiStrbW      = AxiDataW / 8;
  localparam int unsigned AxiLen        = 1;

  localparam int unsigned ApbAddrW      = 16;
  localparam int unsigned ApbDataW      = 32;

  // reset values of programmable limits
  localparam int unsigned QuotaReset         = 16;
  localparam int unsigned FwdTimeoutReset    = 1024;
  localparam int unsigned EgressTimeoutReset = 512;
  localparam int unsigned ScrubIntervalReset = 256;
  localparam int unsigned TimeoutW           = 16;

  // error log entries and the width of their count
  localparam int unsigned ErrLogDepth        = 16;
  localparam int unsigned ErrLogCountW       = $clog2(ErrLogDepth) + 1;
  // verilog_format: on

  // ==========================================================================
  // Opcodes
  // ==========================================================================

  // values are unique across planes, so a message on the wrong plane fails format
  typedef enum logic [OpcodeW-1:0] {
    // request plane, agent to home
    OP_GETS         = 8'h01,
    OP_GETM         = 8'h02,
    OP_PUTS         = 8'h03,
    OP_PUTM         = 8'h04,
    // forward plane, home to agent
    OP_FWD_GETS     = 8'h10,
    OP_FWD_GETM     = 8'h11,
    OP_INV          = 8'h12,
    OP_PUT_ACK      = 8'h13,
    OP_INV_SET      = 8'h14,
    // response plane, agent to home
    OP_INV_ACK      = 8'h20,
    OP_DATA         = 8'h21,
    OP_INV_SET_DATA = 8'h22,
    OP_INV_SET_ACK  = 8'h23,
    // response plane, home to agent
    OP_DATA_RSP     = 8'h30,
    OP_ERR_RSP      = 8'h31,
    // DMA request plane
    OP_DMA_READ     = 8'h40,
    OP_DMA_WRITE    = 8'h41,
    // DMA response plane
    OP_DMA_RDATA    = 8'h50,
    OP_DMA_WACK     = 8'h51,
    OP_DMA_ERR      = 8'h52
  } opcode_e;

  // granted state carried in a data response
  typedef enum logic [1:0] {
    GRANT_NONE = 2'd0,
    GRANT_S    = 2'd1,
    GRANT_E    = 2'd2,
    GRANT_M    = 2'd3
  } grant_e;

  // ==========================================================================
  // Header beat layout
  // ==========================================================================

  localparam int unsigned HdrUsedW = 101;

  // bits [255:101] and [15:12], [31] are reserved and must be zero
  typedef struct packed {
    logic [BeatW-HdrUsedW-1:0] reserved_hi;
    logic [SetW-1:0]           inv_set;
    logic [SliceW-1:0]         inv_slice;
    logic                      dma_mode;
    logic [StreamW-1:0]        stream;
    logic [DmaLenW-1:0]        length;
    logic [AddrW-1:0]          addr;
    logic                      reserved_31;
    logic [1:0]                grant;
    logic                      dirty;
    logic                      poison;
    logic [PartW-1:0]          part;
    logic [TagIdW-1:0]         tid;
    logic [3:0]                reserved_12;
    logic [SourceW-1:0]        source;
    logic [OpcodeW-1:0]        opcode;
  } hdr_t;

  // ==========================================================================
  // Message-wide channels inside the block
  // ==========================================================================

  // agent request or response, as assembled by ingress
  typedef struct packed {
    logic [OpcodeW-1:0]  opcode;
    logic [SourceW-1:0]  source;
    logic [TagIdW-1:0]   tid;
    logic [PartW-1:0]    part;
    logic                poison;
    logic                dirty;
    logic [1:0]          grant;
    logic [AddrW-1:0]    addr;
    logic                has_data;
    logic [LineW-1:0]    data;
    logic [LineParW-1:0] parity;
  } msg_t;

  // forward-plane message leaving a slice, replicated by destination mask
  typedef struct packed {
    logic [OpcodeW-1:0]   opcode;
    logic [NumAgents-1:0] dest;
    logic [TagIdW-1:0]    tid;
    logic [AddrW-1:0]     addr;
    logic [SliceW-1:0]    inv_slice;
    logic [SetW-1:0]      inv_set;
  } fwd_t;

  // response-plane message leaving a slice toward one agent
  typedef struct packed {
    logic [OpcodeW-1:0]  opcode;
    logic [AgentW-1:0]   dest;
    logic [TagIdW-1:0]   tid;
    logic [1:0]          grant;
    logic                poison;
    logic                dirty;
    logic [AddrW-1:0]    addr;
    logic                has_data;
    logic [LineW-1:0]    data;
    logic [LineParW-1:0] parity;
    logic                dup_err;
  } rsp_t;

  // A message that ends a live agent request (Data, Put-Ack or an error
  // response other than that of a duplicate). The duplicate check compares
  // new requests with these wherever such a message waits.
  typedef struct packed {
    logic                 valid;
    logic [AgentW-1:0]    agent;
    logic [LineAddrW-1:0] line;
  } close_t;

  localparam int unsigned NumSliceClose = 8;

  function automatic logic closes_line(close_t c, logic [SourceW-1:0] source,
                                       logic [LineAddrW-1:0] line);
    return c.valid && (c.agent == source) && (c.line == line);
  endfunction

  function automatic logic [AgentW-1:0] agent_of_mask(logic [NumAgents-1:0] mask);
    logic [AgentW-1:0] a;
    a = '0;
    for (int i = 0; i < NumAgents; i++) begin
      if (mask[i]) a |= AgentW'(i);
    end
    return a;
  endfunction

  // DMA line request, DMA port to slice
  typedef struct packed {
    logic                 write;
    logic                 coherent;
    logic [1:0]           port;
    logic [StreamW-1:0]   stream;
    logic [DmaSlotW-1:0]  slot;
    logic [PartW-1:0]     part;
    logic [LineAddrW-1:0] line;
    logic [LineBytes-1:0] mask;
    logic [LineW-1:0]     data;
    logic [LineParW-1:0]  parity;
  } dma_line_t;

  // DMA line response, slice to DMA port
  typedef struct packed {
    logic                write;
    logic [1:0]          port;
    logic [DmaSlotW-1:0] slot;
    logic                poison;
    logic                error;
    logic [LineW-1:0]    data;
    logic [LineParW-1:0] parity;
  } dma_line_rsp_t;

  // ==========================================================================
  // Directory
  // ==========================================================================

  typedef enum logic [3:0] {
    DIR_I   = 4'd0,
    DIR_V   = 4'd1,
    DIR_S   = 4'd2,
    DIR_E   = 4'd3,
    DIR_M   = 4'd4,
    DIR_SD  = 4'd5,
    DIR_MD  = 4'd6,
    DIR_SMA = 4'd7,
    DIR_SIA = 4'd8,
    DIR_EID = 4'd9,
    DIR_MID = 4'd10
  } dir_state_e;

  typedef struct packed {
    logic [TagW-1:0]      tag;
    dir_state_e           state;
    logic [AgentW-1:0]    owner;
    logic [NumAgents-1:0] sharers;
    logic                 dirty;
    logic                 poison;
  } dir_entry_t;

  localparam int unsigned DirEntryW = $bits(dir_entry_t);

  // ==========================================================================
  // SECDED widths
  // ==========================================================================

  // Hamming check bits plus one overall parity bit
  function automatic int unsigned secded_check_w(int unsigned data_w);
    int unsigned r;
    r = 1;
    while ((1 << r) < data_w + r + 1) r++;
    return r + 1;
  endfunction

  localparam int unsigned DirCheckW = secded_check_w(DirEntryW);
  localparam int unsigned DirCodeW = DirEntryW + DirCheckW;
  localparam int unsigned DataWordW = 64;
  localparam int unsigned DataCheckW = secded_check_w(DataWordW);
  localparam int unsigned DataCodeW = DataWordW + DataCheckW;
  localparam int unsigned LineCodeW = (LineW / DataWordW) * DataCodeW;
  localparam int unsigned DataWordIdxW = $clog2(LineW / DataWordW);

  // ==========================================================================
  // Address mapping
  // ==========================================================================

  // slice bit b is the XOR of address bits 6+b, 8+b, ... 38+b
  function automatic logic [SliceW-1:0] slice_of(logic [AddrW-1:0] addr);
    logic [SliceW-1:0] s;
    s = '0;
    for (int unsigned k = LineOffW; k + 1 < AddrW; k += SliceW) begin
      s ^= addr[k+:SliceW];
    end
    return s;
  endfunction

  // the set index takes a field of the address and leaves the rest
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(logic [AddrW-1:0] addr, int unsigned sets);
    logic [SetW-1:0] s;
    s = SetW'(addr[LineOffW+:SetW]);
    return s & SetW'(sets - 1);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [TagW-1:0] tag_of(logic [AddrW-1:0] addr, int unsigned sets);
    return TagW'(addr >> (LineOffW + $clog2(sets)));
  endfunction

  // even parity per 32-bit group: the parity bit is the XOR of its group
  function automatic logic [BeatParW-1:0] beat_parity(logic [BeatW-1:0] data);
    logic [BeatParW-1:0] p;
    for (int unsigned g = 0; g < BeatParW; g++) p[g] = ^data[ParGroupW*g+:ParGroupW];
    return p;
  endfunction

  function automatic logic [LineParW-1:0] line_parity(logic [LineW-1:0] data);
    logic [LineParW-1:0] p;
    for (int unsigned g = 0; g < LineParW; g++) p[g] = ^data[ParGroupW*g+:ParGroupW];
    return p;
  endfunction

  // ==========================================================================
  // Slice pipeline op
  // ==========================================================================

  typedef enum logic [3:0] {
    OPK_REQ      = 4'd0,  // new agent request, tracker just allocated
    OPK_DMA      = 4'd1,  // new DMA line, tracker just allocated
    OPK_REPLAY   = 4'd2,  // woken tracker re-running its request
    OPK_COMPLETE = 4'd3,  // tracker responses collected or timed out
    OPK_FILL_ERR = 4'd4,  // memory fill with error or poison
    OPK_FILL_MRG = 4'd5,  // memory fill merged under a DMA byte mask
    OPK_MAINT    = 4'd6,  // maintenance, release sweep or directory read
    OPK_SCRUB    = 4'd7,  // patrol scrub read
    OPK_MERGE_WR = 4'd8,  // second half of a read-modify-write
    OPK_ERR_RSP  = 4'd9   // error response without a tracker
  } op_kind_e;

  typedef enum logic [2:0] {
    MNT_FLUSH      = 3'd0,
    MNT_INVALIDATE = 3'd1,
    MNT_RELEASE    = 3'd2,
    MNT_DIR_READ   = 3'd3,
    MNT_SET_RECALL = 3'd4,
    MNT_LOSS_CLEAR = 3'd5,
    MNT_LOST_CLEAR = 3'd6,
    MNT_RECALL_WAY = 3'd7   // set recall step: write back one readable dirty way
  } maint_op_e;

  // summary of the responses a tracker collected
  typedef struct packed {
    logic                 timeout;
    logic [NumAgents-1:0] missing;
    logic                 data_valid;
    logic                 data_dirty;
    logic                 data_poison;
    logic                 requester_fenced;
  } rsp_sum_t;

  typedef struct packed {
    op_kind_e             kind;
    logic [TrkW-1:0]      trk;
    logic                 trk_valid;
    logic [OpcodeW-1:0]   opcode;
    logic [SourceW-1:0]   source;
    logic [TagIdW-1:0]    tid;
    logic [PartW-1:0]     part;
    logic [LineAddrW-1:0] line;
    logic                 has_data;
    logic                 dma_write;
    logic                 dma_coherent;
    logic [1:0]           dma_port;
    logic [DmaSlotW-1:0]  dma_slot;
    logic                 dma_full_mask;
    maint_op_e            maint_op;
    logic [WayW-1:0]      way;
    rsp_sum_t             rsp;
    logic                 poison;         // PutM data carried the poison flag
    logic [WbIdW-1:0]     wb_id;          // victim recall: its held writeback entry
  } op_t;

  // ==========================================================================
  // Tracker actions decided in P
  // ==========================================================================

  typedef enum logic [2:0] {
    TRK_NONE      = 3'd0,
    TRK_WAIT_RSP  = 3'd1,  // wait for the pending mask to empty
    TRK_WAIT_FILL = 3'd2,  // miss issued, way busy until fill written
    TRK_PARK_SET  = 3'd3,  // no way free in the set
    TRK_PARK_RES  = 3'd4,  // resource missing, replay when it frees
    TRK_PARK_HEAD = 3'd5,  // victim tracker now heads the line
    TRK_RETIRE    = 3'd6,  // done, free and wake successor
    TRK_RESTART   = 3'd7   // answers dropped, way freed, waits on its set unless RES_NONE
  } trk_action_e;

  typedef enum logic [1:0] {
    RES_VICTIM_TRK = 2'd0,
    RES_READ       = 2'd1,
    RES_WB_ENTRY   = 2'd2,
    RES_NONE       = 2'd3   // nothing to wait for, replay at once
  } resource_e;

  // ==========================================================================
  // Error events
  // ==========================================================================

  typedef enum logic [4:0] {
    ERR_PARITY         = 5'd0,
    ERR_FORMAT         = 5'd1,
    ERR_SOURCE         = 5'd2,
    ERR_PARTITION      = 5'd3,
    ERR_FENCED         = 5'd4,
    ERR_UNEXPECTED     = 5'd5,
    ERR_DUPLICATE      = 5'd6,
    ERR_FWD_TIMEOUT    = 5'd7,
    ERR_EGRESS_TIMEOUT = 5'd8,
    ERR_TAG_CORRECTED  = 5'd9,
    ERR_TAG_DOUBLE     = 5'd10,
    ERR_DATA_CORRECTED = 5'd11,
    ERR_DATA_DOUBLE    = 5'd12,
    ERR_AXI_READ       = 5'd13,
    ERR_AXI_WRITE      = 5'd14,
    ERR_AXI_WRITE_LOST = 5'd15,
    ERR_BUF_PARITY     = 5'd16,
    ERR_SET_LOSS       = 5'd17
  } err_class_e;

  localparam int unsigned NumErrClasses = 18;
  localparam int unsigned SyndromeW = 16;
  localparam logic [SourceW-1:0] SourceNone = '1;

  typedef struct packed {
    err_class_e           cls;
    logic [SourceW-1:0]   source;
    logic                 source_valid;
    logic [SliceW-1:0]    slice;
    logic                 slice_valid;
    logic [AddrW-1:0]     addr;
    logic [SyndromeW-1:0] syndrome;
  } err_event_t;

  // Events of each class in one cycle, from one slice. The widest case is
  // every tracker of a slice timing out on every agent in one cycle.
  localparam int unsigned ErrIncW = 10;

  typedef logic [NumErrClasses-1:0][ErrIncW-1:0] err_inc_t;

  // ==========================================================================
  // Protocol engine decision, stage P
  // ==========================================================================

  // where the data of an outgoing line comes from
  typedef enum logic [2:0] {
    DSRC_NONE  = 3'd0,
    DSRC_ARRAY = 3'd1,  // data array read in W, corrected in D2
    DSRC_LBUF  = 3'd2,  // tracker line buffer read in P
    DSRC_MERGE = 3'd3,  // array data under line buffer byte mask
    DSRC_FILL  = 3'd4,  // fill buffer read in P
    DSRC_FMRG  = 3'd5   // fill data under line buffer byte mask
  } data_src_e;

  typedef struct packed {
    op_t                  op;
    logic                 hit;
    logic [WayW-1:0]      hit_way;
    dir_entry_t           entry;
    logic                 victim_found;
    logic [WayW-1:0]      victim_way;
    dir_entry_t           victim;
    logic                 set_double_error;
    logic                 head_lost;
    logic                 vic_trk_avail;
    logic                 read_avail;
    logic                 wb_avail;
    logic [NumAgents-1:0] fence;
    logic                 hit_busy;          // a live tracker holds the hit way
    logic                 set_busy;          // a live tracker holds any way of the set
    logic                 merge_armed;       // this merge write follows its own read
    logic                 recall_ready;      // maintenance can take a set recall request
    logic                 victim_readable;   // victim way decoded without a double-bit error
    logic                 wb_recall_avail;   // writeback entries free for a set recall's data
  } proto_in_t;

  typedef struct packed {
    // directory writes
    logic                 dir_write;
    logic [WayW-1:0]      dir_way;
    dir_entry_t           dir_entry;
    logic                 rrip_touch;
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
    // memory and writeback
    logic                 mem_read;
    logic                 wb_alloc;
    logic                 wb_victim;
    data_src_e            wb_dsrc;
    logic                 wb_poison;
    // data array
    logic                 array_read;
    logic                 array_write;
    data_src_e            array_dsrc;
    logic                 merge_pending;
    // trackers
    trk_action_e          trk_action;
    resource_e            trk_resource;
    logic [NumAgents-1:0] trk_pending;
    logic                 trk_owner_valid;
    logic [AgentW-1:0]    trk_owner;
    logic                 vic_trk_alloc;
    logic [NumAgents-1:0] vic_pending;
    logic                 vic_owner_valid;
    logic [AgentW-1:0]    vic_owner;
    // errors
    logic                 err_valid;
    err_class_e           err_class;
    // fills, recalls and maintenance
    logic                 fill_merge;       // fill returns as OPK_FILL_MRG, also for a full mask
    logic                 set_recall;       // request a recall of this set
    logic                 set_invalidate;   // rewrite the whole set as invalid
    logic                 maint_done;       // maintenance op finished
    logic                 maint_retry;      // maintenance op without a tracker must be reissued
    // victim writeback held until the recall completes
    logic                 wb_hold;          // new entry waits for its release
    logic                 wb_dirty;         // held LLC copy differs from memory
    logic                 wb_release;       // release the held entry of a victim op
    logic                 wb_keep;          // release keeps the held LLC copy
    // writeback entries reserved for Inv-Set data while a set recall runs
    logic                 wb_reserve;
    logic                 wb_unreserve;
  } proto_out_t;

  // ==========================================================================
  // Configuration seen by the slices and ports
  // ==========================================================================

  typedef struct packed {
    logic [NumPartitions-1:0][NumWays-1:0]    way_mask;
    logic [NumSources-1:0][NumPartitions-1:0] allowed_parts;
    logic [NumSources-1:0][TrkW:0]            quota;
    logic [TimeoutW-1:0]                      fwd_timeout;
    logic [TimeoutW-1:0]                      egress_timeout;
    logic [NumAgents-1:0]                     fence;
    logic                                     scrub_enable;
    logic [TimeoutW-1:0]                      scrub_interval;
  } cfg_t;

  // ==========================================================================
  // APB register offsets
  // ==========================================================================

  // verilog_format: off
  localparam logic [ApbAddrW-1:0] REG_ID             = 16'h0000;
  localparam logic [ApbAddrW-1:0] REG_CONFIG         = 16'h0004;
  localparam logic [ApbAddrW-1:0] REG_STATUS         = 16'h0008;
  localparam logic [ApbAddrW-1:0] REG_PART_WAYS      = 16'h0020;  // 8 words
  localparam logic [ApbAddrW-1:0] REG_SRC_PARTS      = 16'h0040;  // 16 words
  localparam logic [ApbAddrW-1:0] REG_SRC_QUOTA      = 16'h0080;  // 16 words
  localparam logic [ApbAddrW-1:0] REG_FWD_TIMEOUT    = 16'h00C0;
  localparam logic [ApbAddrW-1:0] REG_EGRESS_TIMEOUT = 16'h00C4;
  localparam logic [ApbAddrW-1:0] REG_FENCE          = 16'h00D0;
  localparam logic [ApbAddrW-1:0] REG_FENCE_SET      = 16'h00D4;
  localparam logic [ApbAddrW-1:0] REG_FENCE_RELEASE  = 16'h00D8;
  localparam logic [ApbAddrW-1:0] REG_SCRUB_CTRL     = 16'h00E0;
  localparam logic [ApbAddrW-1:0] REG_SCRUB_STATUS   = 16'h00E4;
  localparam logic [ApbAddrW-1:0] REG_SCRUB_COUNT    = 16'h00F0;  // 4 words
  localparam logic [ApbAddrW-1:0] REG_MAINT_CMD      = 16'h0100;
  localparam logic [ApbAddrW-1:0] REG_MAINT_START_LO = 16'h0104;
  localparam logic [ApbAddrW-1:0] REG_MAINT_START_HI = 16'h0108;
  localparam logic [ApbAddrW-1:0] REG_MAINT_END_LO   = 16'h010C;
  localparam logic [ApbAddrW-1:0] REG_MAINT_END_HI   = 16'h0110;
  localparam logic [ApbAddrW-1:0] REG_MAINT_STATUS   = 16'h0114;
  localparam logic [ApbAddrW-1:0] REG_DIR_READ_CTRL  = 16'h0120;
  localparam logic [ApbAddrW-1:0] REG_DIR_READ_STAT  = 16'h0124;
  localparam logic [ApbAddrW-1:0] REG_DIR_READ_DATA  = 16'h0180;  // 32 words
  localparam logic [ApbAddrW-1:0] REG_ERR_STATUS     = 16'h0200;
  localparam logic [ApbAddrW-1:0] REG_ERR_MASK       = 16'h0204;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST_INFO = 16'h0208;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST_ALO  = 16'h020C;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST_AHI  = 16'h0210;
  localparam logic [ApbAddrW-1:0] REG_ERR_FIRST_SYND = 16'h0214;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_STATUS = 16'h0218;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_POP    = 16'h021C;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_INFO   = 16'h0220;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_ALO    = 16'h0224;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_AHI    = 16'h0228;
  localparam logic [ApbAddrW-1:0] REG_ERR_LOG_SYND   = 16'h022C;
  localparam logic [ApbAddrW-1:0] REG_IRQ_STATUS     = 16'h0230;
  localparam logic [ApbAddrW-1:0] REG_IRQ_ENABLE     = 16'h0234;
  localparam logic [ApbAddrW-1:0] REG_ERR_COUNT      = 16'h0280;  // 32 words
  localparam logic [ApbAddrW-1:0] REG_SLICE_STATUS   = 16'h0300;  // 4 words

  localparam logic [ApbDataW-1:0] IdValue            = 32'h4559_4401;
  // verilog_format: on

endpackage
