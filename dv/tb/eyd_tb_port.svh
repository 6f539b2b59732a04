// ============================================================================
// eyd_tb_port.svh : beat drivers, ready drivers and port monitors
// ============================================================================

typedef class eyd_tb_sb;
typedef class eyd_tb_latency;

// ============================================================================
// Transmit side of a plane into the home
// ============================================================================

class eyd_tb_tx;
  virtual eyd_beat_if   vif;
  string                name;
  mailbox #(eyd_tb_msg) box;
  int                   gap_pct;  // chance of an idle cycle before a message
  int                   corrupt_pct;  // rogue: chance of flipping one parity bit
  bit                   fill_unused;  // random values in the header fields the opcode does not use
  int                   pending;

  function new(virtual eyd_beat_if vif, string name);
    this.vif = vif;
    this.name = name;
    box = new();
    gap_pct = 0;
    corrupt_pct = 0;
    fill_unused = 0;
    pending = 0;
  endfunction

  // Every header field that the opcode does not use gets a random value, and
  // an Inv-Set ack gets an address with bits 5:0 not zero. The home must
  // ignore all of them.
  function automatic bit [255:0] scramble_unused(bit [255:0] beat);
    hdr_t h;
    bit   uses_part;
    bit   uses_poison;
    bit   uses_dirty;
    bit   dma;
    h           = hdr_t'(beat);
    dma         = h.opcode inside {OP_DMA_READ, OP_DMA_WRITE};
    uses_part   = h.opcode inside {OP_GETS, OP_GETM, OP_DMA_READ, OP_DMA_WRITE};
    uses_poison = h.opcode inside {OP_PUTM, OP_DATA, OP_INV_SET_DATA};
    uses_dirty  = h.opcode == OP_DATA;
    if (!uses_part) h.part = PartW'($urandom);
    if (!uses_poison) h.poison = 1'($urandom);
    if (!uses_dirty) h.dirty = 1'($urandom);
    h.grant     = 2'($urandom);
    h.inv_slice = SliceW'($urandom);
    h.inv_set   = SetW'($urandom);
    if (!dma) begin
      h.length   = DmaLenW'($urandom);
      h.stream   = StreamW'($urandom);
      h.dma_mode = 1'($urandom);
    end
    if (h.opcode == OP_INV_SET_ACK) h.addr = AddrW'({$urandom, $urandom}) | AddrW'(1);
    return h;
  endfunction

  function void send(eyd_tb_msg m);
    pending++;
    void'(box.try_put(m));
  endfunction

  function void flush();
    eyd_tb_msg m;
    while (box.try_get(m)) pending--;
  endfunction

  task run();
    eyd_tb_msg m;
    bit [255:0] b;
    vif.valid  = 1'b0;
    vif.last   = 1'b0;
    vif.data   = '0;
    vif.parity = '0;
    forever begin
      if (!box.try_get(m)) begin
        @(negedge vif.clk);
        vif.valid = 1'b0;
        box.get(m);
      end
      while (gap_pct != 0 && $urandom_range(
          99
      ) < gap_pct) begin
        @(negedge vif.clk);
        vif.valid = 1'b0;
      end
      for (int k = 0; k < m.beats(); k++) begin
        b = m.beat(k);
        if (k == 0 && fill_unused) b = scramble_unused(b);
        @(negedge vif.clk);
        vif.valid  = vif.rst_n;
        vif.data   = b;
        vif.parity = beat_parity(b);
        if (k == m.corrupt_beat || (corrupt_pct != 0 && $urandom_range(99) < corrupt_pct)) begin
          int unsigned flip;
          flip = $urandom_range(BeatParW - 1);
          if (k == m.corrupt_beat && m.corrupt_group >= 0) flip = m.corrupt_group;
          vif.parity[flip] = ~vif.parity[flip];
        end
        vif.last = (k == m.beats() - 1);
        do @(posedge vif.clk); while (!(vif.ready && vif.valid) && vif.rst_n);
        if (!vif.rst_n) break;
      end
      pending--;
      if (!vif.rst_n) begin
        flush();
        @(negedge vif.clk);
        vif.valid = 1'b0;
        wait (vif.rst_n);
      end
    end
  endtask
endclass

// ============================================================================
// Ready side of a plane out of the home
// ============================================================================

class eyd_tb_rx;
  virtual eyd_beat_if vif;
  int                 stall_pct;  // chance of holding ready low in a cycle
  int                 max_stall;  // longest run of low ready
  int                 hold;  // test control: ready forced low
  int                 allow;  // test control: beats still taken while hold is set
  int                 pace;  // test control: one beat taken per pace cycles

  function new(virtual eyd_beat_if vif);
    this.vif = vif;
    stall_pct = 0;
    max_stall = 8;
    hold = 0;
    allow = 0;
    pace = 0;
  endfunction

  task run();
    int run_length;
    int since;
    bit took;
    run_length = 0;
    since      = 0;
    vif.ready  = 1'b0;
    forever begin
      @(posedge vif.clk);
      took = vif.valid && vif.ready;
      if (took && hold != 0 && allow > 0) allow--;
      @(negedge vif.clk);
      since = took ? 0 : since + 1;
      if (hold != 0) begin
        vif.ready = allow > 0;
      end else if (pace != 0) begin
        vif.ready = since >= pace - 1;
      end else if (stall_pct != 0 && run_length < max_stall && $urandom_range(99) < stall_pct) begin
        vif.ready = 1'b0;
        run_length++;
      end else begin
        vif.ready  = 1'b1;
        run_length = 0;
      end
    end
  endtask
endclass

// ============================================================================
// Monitor of one plane
// ============================================================================

// Collects accepted beats into messages, checks parity, framing and the
// hold rule, and hands every message to its consumers.
class eyd_tb_mon;
  virtual eyd_beat_if   vif;
  string                name;
  int                   plane;
  int                   port;
  bit                   home_drives;  // valid and data come from the home
  bit                   dma_request;  // DMA write carries a sized payload
  mailbox #(eyd_tb_msg) out;  // to the agent or DMA model, when set
  eyd_tb_latency        latency;  // completion watch, when set
  int                   messages;
  longint unsigned      first_cycle;  // header handshake of the first message
  longint unsigned      last_header;  // header handshake of the newest message
  longint unsigned      last_end;  // last beat handshake of the newest message
  bit                   cut;  // test control: a partly seen message is forgotten

  function new(virtual eyd_beat_if vif, string name, int plane, int port);
    this.vif = vif;
    this.name = name;
    this.plane = plane;
    this.port = port;
    home_drives = plane == PlFwd || plane == PlRspOut || plane == PlDmaRsp;
    dma_request = plane == PlDmaReq;
    out = null;
    latency = null;
    messages = 0;
    cut = 0;
  endfunction

  function automatic int expected_beats(hdr_t h);
    longint unsigned start;
    if (dma_request && h.opcode == OP_DMA_WRITE) begin
      start = longint'(h.addr) & 31;
      return 1 + int'((start + longint'(h.length) + 31) / 32);
    end
    return has_line(int'(h.opcode)) ? 3 : 1;
  endfunction

  task run(eyd_tb_sb sb);
    eyd_tb_msg         m;
    int                got;
    int                want;
    bit                held;
    bit        [255:0] held_data;
    bit                held_last;
    m = null;
    got = 0;
    want = 1;
    held = 0;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        m = null;
        got = 0;
        held = 0;
        continue;
      end
      if (cut) begin
        m   = null;
        got = 0;
        cut = 0;
      end

      // valid must stay up with stable data until taken
      if (home_drives) begin
        if (held && !vif.valid) tb_error($sformatf("%s valid dropped before ready", name));
        else if (held && (vif.data != held_data || vif.last != held_last))
          tb_error($sformatf("%s beat changed while waiting for ready", name));
        held = vif.valid && !vif.ready;
        held_data = vif.data;
        held_last = vif.last;
      end

      if (!(vif.valid && vif.ready)) continue;

      if (home_drives && vif.parity != beat_parity(vif.data))
        tb_error($sformatf(
                 "%s parity 0x%02h, data wants 0x%02h", name, vif.parity, beat_parity(vif.data)));

      if (got == 0) begin
        m = new();
        m.hdr = hdr_t'(vif.data);
        m.port = port;
        m.stamp = cycle;
        last_header = cycle;
        m.bad_parity = vif.parity != beat_parity(vif.data);
        want = expected_beats(m.hdr);
        if (messages == 0) first_cycle = cycle;
        if (home_drives && m.hdr.reserved_hi != '0)
          tb_error($sformatf("%s reserved header bits set: %s", name, m.show()));
        // a request is live from its header handshake on
        if (plane == PlReq) sb.req_header(port, m.addr());
        // The block may write a line of a burst before the burst ends, so the
        // header and each beat of a DMA write reach the model as taken.
        if (dma_request && m.hdr.opcode == OP_DMA_WRITE && expected_beats(m.hdr) > 1)
          sb.observe(this, m.copy());
      end else begin
        m.bad_parity |= vif.parity != beat_parity(vif.data);
        if (got == 1) m.data_stamp = cycle;
        if (dma_request && m.hdr.opcode == OP_DMA_WRITE) begin
          m.payload.push_back(vif.data);
          sb.dma_beat(port, vif.data);
        end else if (got <= 2) m.line[256*(got-1)+:256] = vif.data;
      end
      got++;

      if (vif.last != (got == want)) begin
        if (home_drives)
          tb_error(
              $sformatf(
              "%s last on beat %0d of a %0d-beat %s", name, got, want, op_name(int'(m.hdr.opcode))
              ));
        if (vif.last) begin
          got = 0;
          continue;
        end
      end
      if (got == want) begin
        got = 0;
        messages++;
        m.last_stamp = cycle;
        last_end = cycle;
        if (!(dma_request && m.hdr.opcode == OP_DMA_WRITE && want > 1)) sb.observe(this, m);
        if (latency != null) latency.observe(plane, port, m);
        if (out != null) void'(out.try_put(m));
      end
    end
  endtask
endclass
