// ============================================================================
// eyd_top_pkg.sv : types shared by the top-level port units
// ============================================================================

package eyd_top_pkg;

  import eyd_pkg::*;

  // ==========================================================================
  // Plane kinds
  // ==========================================================================

  typedef enum logic [1:0] {
    PLANE_REQ = 2'd0,
    PLANE_RSP = 2'd1,
    PLANE_DMA = 2'd2
  } plane_e;

  // format error reason codes, syndrome bits [15:8]
  localparam logic [7:0] FmtOpcode = 8'd1;
  localparam logic [7:0] FmtLength = 8'd2;
  localparam logic [7:0] FmtReserved = 8'd3;
  localparam logic [7:0] FmtDmaLen = 8'd4;
  localparam logic [7:0] FmtAlign = 8'd5;

  localparam int unsigned BeatIdxW = 8;

  // ingress units, request and response per agent and one per DMA port
  localparam int unsigned NumIngress = 2 * NumAgents + NumDmaPorts;

  // messages per egress queue and per slice boundary queue, and closing
  // messages seen by one ingress
  localparam int unsigned EgressDepth = 2;
  localparam int unsigned BoundaryDepth = 2;
  localparam int unsigned NumHeldClose = 2 * EgressDepth + 2 * NumSlices * BoundaryDepth;
  localparam int unsigned NumTakenClose = 2 * NumSlices;

  // ==========================================================================
  // Outbound message, one header and an optional line
  // ==========================================================================

  typedef struct packed {
    logic [OpcodeW-1:0]  opcode;
    logic [SourceW-1:0]  source;
    logic [TagIdW-1:0]   tid;
    logic                poison;
    logic                dirty;
    logic [1:0]          grant;
    logic [AddrW-1:0]    addr;
    logic [StreamW-1:0]  stream;
    logic [SliceW-1:0]   inv_slice;
    logic [SetW-1:0]     inv_set;
    logic                has_data;
    logic [LineW-1:0]    data;
    logic [LineParW-1:0] parity;
    logic                dup_err;
  } out_msg_t;

  // ==========================================================================
  // DMA plane after ingress checks
  // ==========================================================================

  // A header entry opens a burst. Data entries follow, the final one with
  // last set; bad marks a beat that failed a check and everything after it.
  typedef struct packed {
    logic                is_hdr;
    logic                write;
    logic                coherent;
    logic [StreamW-1:0]  stream;
    logic [PartW-1:0]    part;
    logic [TagIdW-1:0]   tid;
    logic [AddrW-1:0]    addr;
    logic [DmaLenW-1:0]  length;
    logic [BeatW-1:0]    data;
    logic [BeatParW-1:0] parity;
    logic                bad;
    logic                last;
  } dma_in_t;

  // ==========================================================================
  // Register fields
  // ==========================================================================

  // Field names and positions are those of the register map. Reserved bits
  // read as zero.
  typedef struct packed {
    logic [3:0] reserved_31_28;
    logic [3:0] agents;
    logic [3:0] dma_ports;
    logic       reserved_19;
    logic [2:0] slices;
    logic [2:0] reserved_15_13;
    logic [4:0] ways;
    logic [2:0] reserved_7_5;
    logic [4:0] set_bits;
  } reg_config_t;

  typedef struct packed {
    logic [26:0]          reserved_31_5;
    logic                 ready;
    logic [NumSlices-1:0] sweep;
  } reg_status_t;

  typedef struct packed {
    logic [5:0]     reserved_31_26;
    logic           maint_busy;
    logic           sweep;
    logic           reserved_23;
    logic [TrkW:0]  reads_live;
    logic           reserved_15;
    logic [WbIdW:0] wb_live;
    logic           reserved_7;
    logic [TrkW:0]  trk_live;
  } reg_slice_status_t;

  typedef struct packed {
    logic [3:0]           reserved_31_28;
    logic [NumAgents-1:0] released;
    logic [3:0]           reserved_15_12;
    logic [NumAgents-1:0] fenced;
  } reg_fence_t;

  typedef struct packed {
    logic [TimeoutW-1:0] interval;
    logic [14:0]         reserved_15_1;
    logic                enable;
  } reg_scrub_ctrl_t;

  typedef struct packed {
    logic [4:0]           reserved_31_27;
    logic [SetW-1:0]      set;
    logic [3:0]           reserved_15_12;
    logic [NumSlices-1:0] slices;
    logic [2:0]           reserved_7_5;
    logic                 all;
    logic                 reserved_3;
    maint_op_e            op;
  } reg_maint_cmd_t;

  typedef struct packed {
    logic [19:0]          reserved_31_12;
    logic [NumSlices-1:0] done;
    logic [3:0]           reserved_7_4;
    logic [NumSlices-1:0] busy;
  } reg_maint_status_t;

  typedef struct packed {
    logic [17:0]       reserved_31_14;
    logic [SliceW-1:0] slice;
    logic              reserved_11;
    logic [SetW-1:0]   set;
  } reg_dir_read_ctrl_t;

  typedef struct packed {
    logic [29:0] reserved_31_2;
    logic        done;
    logic        busy;
  } reg_dir_read_stat_t;

  // second word of a way in DIR_READ_DATA, the first holds the tag
  typedef struct packed {
    logic [5:0]           reserved_31_26;
    logic [RripW-1:0]     rrip;
    logic [1:0]           reserved_23_22;
    logic                 poison;
    logic                 dirty;
    logic [NumAgents-1:0] sharers;
    logic [AgentW-1:0]    owner;
    dir_state_e           state;
  } reg_dir_entry_t;

  // ERR_FIRST_INFO and ERR_LOG_INFO
  typedef struct packed {
    logic               valid;
    logic [11:0]        reserved_30_19;
    logic               slice_valid;
    logic [SliceW-1:0]  slice;
    logic [2:0]         reserved_15_13;
    logic               source_valid;
    logic [SourceW-1:0] source;
    logic [2:0]         reserved_7_5;
    err_class_e         err_class;
  } reg_err_info_t;

  typedef struct packed {
    logic [22:0]             reserved_31_9;
    logic                    overflow;
    logic [2:0]              reserved_7_5;
    logic [ErrLogCountW-1:0] count;
  } reg_err_log_status_t;

  typedef struct packed {
    logic [30:0] reserved_31_1;
    logic        pop;
  } reg_err_log_pop_t;

  // IRQ_STATUS and IRQ_ENABLE, bits 3:0
  typedef struct packed {
    logic dir_done;
    logic release_done;
    logic maint_done;
    logic error;
  } reg_irq_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // The conversions copy only the fields that an outbound opcode uses.
  // verilator lint_off UNUSEDSIGNAL

  function automatic hdr_t hdr_of(out_msg_t m);
    hdr_t h;
    h           = '0;
    h.opcode    = m.opcode;
    h.source    = m.source;
    h.tid       = m.tid;
    h.poison    = m.poison;
    h.dirty     = m.dirty;
    h.grant     = m.grant;
    h.addr      = m.addr;
    h.stream    = m.stream;
    h.inv_slice = m.inv_slice;
    h.inv_set   = m.inv_set;
    return h;
  endfunction

  function automatic out_msg_t out_of_rsp(rsp_t r);
    out_msg_t m;
    m          = '0;
    m.opcode   = r.opcode;
    m.tid      = r.tid;
    m.poison   = r.poison;
    m.grant    = r.grant;
    m.addr     = r.addr;
    m.has_data = r.has_data;
    m.data     = r.data;
    m.parity   = r.parity;
    m.dup_err  = r.dup_err;
    return m;
  endfunction

  function automatic out_msg_t out_of_fwd(fwd_t f);
    out_msg_t m;
    m           = '0;
    m.opcode    = f.opcode;
    m.tid       = f.tid;
    m.addr      = f.addr;
    m.inv_slice = f.inv_slice;
    m.inv_set   = f.inv_set;
    return m;
  endfunction

  // data beats of a DMA write: 32-byte blocks touched by [addr, addr+len)
  function automatic logic [BeatIdxW-1:0] dma_data_beats(logic [AddrW-1:0] addr,
                                                         logic [DmaLenW-1:0] length);
    logic [DmaLenW+1:0] span;
    span = (DmaLenW + 2)'(addr[4:0]) + (DmaLenW + 2)'(length) + (DmaLenW + 2)'(31);
    return BeatIdxW'(span >> 5);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
