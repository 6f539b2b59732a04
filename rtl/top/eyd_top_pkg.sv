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
