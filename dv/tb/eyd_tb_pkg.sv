// ============================================================================
// eyd_tb_pkg.sv : top-level testbench classes for eyd_llc
// ============================================================================

package eyd_tb_pkg;

  import eyd_pkg::*;

  // ==========================================================================
  // Reference model
  // ==========================================================================

  import "DPI-C" function void eyd_ref_init(input int sets);
  import "DPI-C" function void eyd_ref_reset();
  import "DPI-C" function int eyd_ref_request(
    input int port,
    input bit [255:0] hdr,
    input bit [511:0] line
  );
  import "DPI-C" function int eyd_ref_dma_beat(
    input int port,
    input bit [255:0] beat
  );
  import "DPI-C" function int eyd_ref_response(
    input int plane,
    input int port,
    input bit [255:0] hdr,
    input bit [511:0] line
  );
  import "DPI-C" function int eyd_ref_memory(
    input int slice,
    input int event_kind,
    input longint addr,
    input int flag,
    input bit [511:0] line
  );
  import "DPI-C" function int eyd_ref_config(
    input int item,
    input int index,
    input longint value
  );
  import "DPI-C" function int eyd_ref_final();
  import "DPI-C" function int eyd_ref_dir(
    input longint addr,
    output int state,
    output int owner,
    output int sharers,
    output int dirty,
    output int poison
  );
  import "DPI-C" function int eyd_ref_hypotheses(input longint addr);
  import "DPI-C" function int eyd_ref_maint(
    input int op,
    input longint first,
    input longint last,
    input int all,
    input int slices
  );
  import "DPI-C" function int eyd_ref_maint_done();
  import "DPI-C" function longint eyd_ref_set_line(
    input int slice,
    input int set,
    input int k
  );
  import "DPI-C" function int eyd_ref_dir_check(
    input longint addr,
    input int present,
    input int state,
    input int owner,
    input int sharers,
    input int dirty,
    input int poison
  );
  import "DPI-C" function longint eyd_ref_rogue_dropped();
  import "DPI-C" function longint eyd_ref_duplicates();
  import "DPI-C" function string eyd_ref_error();
  import "DPI-C" function void eyd_ref_stats(
    output longint requests,
    output longint checks,
    output longint max_hyps,
    output longint dropped
  );

  localparam int PlaneRspIn = 0;
  localparam int PlaneFwdOut = 1;
  localparam int PlaneRspOut = 2;
  localparam int PlaneDmaRsp = 3;

  localparam int MemAr = 0;
  localparam int MemR = 1;
  localparam int MemW = 2;
  localparam int MemB = 3;

  // planes as the testbench names them
  localparam int PlReq = 0;
  localparam int PlRspIn = 1;
  localparam int PlFwd = 2;
  localparam int PlRspOut = 3;
  localparam int PlDmaReq = 4;
  localparam int PlDmaRsp = 5;

  localparam int CfgSrcParts = 0;
  localparam int CfgFence = 1;
  localparam int CfgRogue = 2;
  localparam int CfgPoison = 4;
  localparam int CfgTagLost = 5;
  localparam int CfgLossClear = 6;
  localparam int CfgFenceSettled = 7;
  localparam int CfgReqHeader = 8;
  localparam int CfgPartWays = 9;
  localparam int CfgFenceWindow = 10;
  localparam int CfgRspLossy = 11;

  // a fence is in force in every slice this many cycles after it shows
  localparam int FenceSettleCycles = 8;
  // A FENCE_SET write is in force at the ingress from this many edges after
  // the edge that ends its access phase, and answers taken at the window's
  // edges before that may be used or dropped.
  localparam int FenceIngressEdges = 2;
  localparam int FenceWindow = 25;

  // ==========================================================================
  // Test status
  // ==========================================================================

  string test_name = "none";
  int sets = SetsLayout;  // sets per slice of the block under test
  int errors = 0;
  string first_error = "";
  string phase = "start";
  longint unsigned cycle = 0;
  // port activity seen by the top module around each reset
  logic irq_level = 1'b0;
  longint unsigned reset_release_cycle = 0;
  longint unsigned sweep_violations = 0;
  string first_sweep_violation = "";
  // tracker life checker of the slices and the waits a test states for it
  typedef struct {
    longint unsigned g;
    longint unsigned p;
    longint unsigned r;
    longint unsigned f;
    longint unsigned v;
    longint unsigned l;
    longint unsigned n;
  } life_waits_t;
  bit life_on = 0;
  life_waits_t life_waits = '{g: 0, p: 0, r: 0, f: 0, v: 1, l: 1, n: 1};
  // triage only (+PUT_ACK_HOME_TID): accept a home tracker ID in Put-Ack
  bit put_ack_home_tid = 0;

  // A model that dropped orders at its limits can no longer judge the run,
  // and its later calls slow down by orders of magnitude, so the run ends.
  function automatic void tb_error(string text);
    errors++;
    if (errors == 1) first_error = text;
    if (errors <= 20) $display("[%0d] ERROR %s", cycle, text);
    if (text.substr(0, 17) == "model: model limit") begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1);
    end
  endfunction

  // A release that nothing holds up ends within this many cycles of its
  // sweep start, and a register poll sees the end at most one poll later.
  function automatic int release_bound();
    return 24 * sets + 256;
  endfunction

  function automatic void tb_note(string text);
    $display("[%0d] %s", cycle, text);
  endfunction

  // ==========================================================================
  // Address and data helpers
  // ==========================================================================

  function automatic int slice_index(longint unsigned addr);
    return int'(slice_of(AddrW'(addr)));
  endfunction

  function automatic string op_name(int op);
    case (op)
      OP_GETS:         return "GetS";
      OP_GETM:         return "GetM";
      OP_PUTS:         return "PutS";
      OP_PUTM:         return "PutM";
      OP_FWD_GETS:     return "Fwd-GetS";
      OP_FWD_GETM:     return "Fwd-GetM";
      OP_INV:          return "Inv";
      OP_PUT_ACK:      return "Put-Ack";
      OP_INV_SET:      return "Inv-Set";
      OP_INV_ACK:      return "Inv-Ack";
      OP_DATA:         return "Data";
      OP_INV_SET_DATA: return "Inv-Set-Data";
      OP_INV_SET_ACK:  return "Inv-Set-Ack";
      OP_DATA_RSP:     return "DataRsp";
      OP_ERR_RSP:      return "ErrRsp";
      OP_DMA_READ:     return "DmaRead";
      OP_DMA_WRITE:    return "DmaWrite";
      OP_DMA_RDATA:    return "DmaRData";
      OP_DMA_WACK:     return "DmaWAck";
      OP_DMA_ERR:      return "DmaErr";
      default:         return $sformatf("op%02x", op);
    endcase
  endfunction

  // messages that carry a line after the header
  function automatic bit has_line(int op);
    return op == OP_PUTM || op == OP_DATA || op == OP_INV_SET_DATA || op == OP_DATA_RSP ||
           op == OP_DMA_RDATA;
  endfunction

  // Every written byte takes a value that byte has not held before, so the
  // data seen later tells which write was last. The count wraps after 255
  // writes of one byte, which no test reaches.
  byte unsigned write_count[longint unsigned];

  function automatic byte unsigned fresh_byte(longint unsigned byte_addr);
    byte unsigned v;
    if (!write_count.exists(byte_addr)) write_count[byte_addr] = 0;
    write_count[byte_addr]++;
    if (write_count[byte_addr] == 0) write_count[byte_addr] = 1;
    v = write_count[byte_addr] ^ initial_byte(byte_addr);
    if (v == initial_byte(byte_addr)) v = ~v;
    return v;
  endfunction

  // memory content before any write
  function automatic byte unsigned initial_byte(longint unsigned byte_addr);
    longint unsigned h;
    h = byte_addr * 64'h9E37_79B9_7F4A_7C15;
    return byte'(h >> 56);
  endfunction

  function automatic bit [511:0] initial_line(longint unsigned line_addr);
    bit [511:0] d;
    for (int k = 0; k < 64; k++) d[8*k+:8] = initial_byte(line_addr * 64 + longint'(k));
    return d;
  endfunction

  // ==========================================================================
  // Message
  // ==========================================================================

  class eyd_tb_msg;
    hdr_t hdr;
    bit [511:0] line;
    bit [255:0] payload[$];  // DMA write beats
    int port;
    longint unsigned stamp;  // cycle of the header beat handshake
    longint unsigned data_stamp;  // cycle of the first data beat handshake
    longint unsigned last_stamp;  // cycle of the last beat handshake
    bit bad_parity;
    int corrupt_beat;  // beat sent with one parity bit flipped, -1 for none
    int corrupt_group;  // parity bit flipped in corrupt_beat, -1 for a random one
    int force_beats;  // beats sent in place of the opcode's length, 0 for none

    function new();
      hdr = '0;
      line = '0;
      corrupt_beat = -1;
      corrupt_group = -1;
      force_beats = 0;
    endfunction

    function eyd_tb_msg copy();
      eyd_tb_msg m;
      m = new();
      m.hdr = hdr;
      m.line = line;
      m.payload = payload;
      m.port = port;
      return m;
    endfunction

    function automatic int beats();
      if (force_beats != 0) return force_beats;
      if (payload.size() != 0) return 1 + payload.size();
      return has_line(int'(hdr.opcode)) ? 3 : 1;
    endfunction

    function automatic bit [255:0] beat(int k);
      if (k == 0) return hdr;
      if (payload.size() != 0) return payload[k-1];
      return line[256*(k-1)+:256];
    endfunction

    function automatic longint unsigned addr();
      return longint'(hdr.addr);
    endfunction

    function automatic string show();
      if (hdr.opcode == OP_DMA_READ || hdr.opcode == OP_DMA_WRITE)
        return $sformatf(
            "%s port %0d tid 0x%02x addr 0x%010h length %0d stream %0d %s",
            op_name(
                int'(hdr.opcode)
            ),
            int'(hdr.source) - NumAgents,
            hdr.tid,
            hdr.addr,
            hdr.length,
            hdr.stream,
            hdr.dma_mode ? "coherent" : "LLC-coherent"
        );
      return $sformatf(
          "%s src %0d tid 0x%02x addr 0x%010h grant %0d poison %0d dirty %0d",
          op_name(
              int'(hdr.opcode)
          ),
          hdr.source,
          hdr.tid,
          hdr.addr,
          hdr.grant,
          hdr.poison,
          hdr.dirty
      );
    endfunction
  endclass

  function automatic eyd_tb_msg make_msg(int op, int source, int tid, longint unsigned addr);
    eyd_tb_msg m;
    m = new();
    m.hdr.opcode = OpcodeW'(op);
    m.hdr.source = SourceW'(source);
    m.hdr.tid    = TagIdW'(tid);
    m.hdr.addr   = AddrW'(addr);
    return m;
  endfunction

  `include "eyd_tb_port.svh"
  `include "eyd_tb_sb.svh"
  `include "eyd_tb_mem.svh"
  `include "eyd_tb_apb.svh"
  `include "eyd_tb_agent.svh"
  `include "eyd_tb_dma.svh"
  `include "eyd_tb_latency.svh"
  `include "eyd_tb_env.svh"
  `include "eyd_tb_inject.svh"
  `include "eyd_tb_tests.svh"

endpackage
