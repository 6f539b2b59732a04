// ============================================================================
// eyd_tb_dma.svh : DMA master model of one DMA port
// ============================================================================

class eyd_tb_dma;
  typedef struct {
    int              tid;
    bit              write;
    int              stream;
    longint unsigned addr;
    int              length;
    longint unsigned next_line;
    longint unsigned last_line;
    longint unsigned issued;
  } burst_t;

  int                   port;
  eyd_tb_tx             tx;
  mailbox #(eyd_tb_msg) rsp_box;
  eyd_tb_golden         golden;
  virtual eyd_beat_if   clk_vif;
  int                   part;

  burst_t               live          [  $];
  bit                   tid_busy      [256];
  int                   tid_next;
  longint unsigned      bursts_done;
  longint unsigned      lines_read;
  longint unsigned      poisoned;
  bit                   expect_errors;

  function new(int port, eyd_tb_tx tx, eyd_tb_golden golden, virtual eyd_beat_if clk_vif);
    this.port = port;
    this.tx = tx;
    this.golden = golden;
    this.clk_vif = clk_vif;
    rsp_box = new();
    part = 0;
    expect_errors = 0;
    clear();
  endfunction

  function void clear();
    live.delete();
    foreach (tid_busy[t]) tid_busy[t] = 0;
    tid_next = 0;
    bursts_done = 0;
    lines_read = 0;
    poisoned = 0;
  endfunction

  function int outstanding();
    return live.size();
  endfunction

  function bit tid_free();
    foreach (tid_busy[t]) if (!tid_busy[t]) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Bursts
  // ==========================================================================

  function void burst(bit write, int stream, longint unsigned addr, int length, bit coherent);
    eyd_tb_msg       m;
    burst_t          b;
    longint unsigned base;
    int              nbeats;
    int              t;

    // nothing is offered while the block is in reset
    if (!clk_vif.rst_n) return;

    t = tid_next;
    while (tid_busy[t]) t = (t + 1) % 256;
    tid_busy[t] = 1;
    tid_next = (t + 1) % 256;

    m = make_msg(write ? OP_DMA_WRITE : OP_DMA_READ, NumAgents + port, t, addr);
    m.hdr.length = DmaLenW'(length);
    m.hdr.stream = StreamW'(stream);
    m.hdr.dma_mode = coherent;
    m.hdr.part = PartW'(part);

    if (write) begin
      base   = addr & ~longint'(31);
      nbeats = int'(((addr & 31) + longint'(length) + 31) / 32);
      for (int k = 0; k < nbeats; k++) begin
        bit [255:0] beat;
        for (int j = 0; j < 32; j++) begin
          longint unsigned a;
          a = base + longint'(32 * k + j);
          if (a >= addr && a < addr + longint'(length)) beat[8*j+:8] = fresh_byte(a);
          else beat[8*j+:8] = 8'($urandom);
        end
        m.payload.push_back(beat);
      end
    end
    for (longint unsigned l = addr >> 6; l <= (addr + longint'(length) - 1) >> 6; l++)
    golden.unchecked[l] = 1;

    b.tid = t;
    b.write = write;
    b.stream = stream;
    b.addr = addr;
    b.length = length;
    b.next_line = addr >> 6;
    b.last_line = (addr + longint'(length) - 1) >> 6;
    b.issued = cycle;
    live.push_back(b);
    tx.send(m);
  endfunction

  function int find(int tid);
    foreach (live[i]) if (live[i].tid == tid) return i;
    return -1;
  endfunction

  // responses of one stream come in burst order, reads and writes alike
  function bit has_older(int index);
    for (int i = 0; i < index; i++) if (live[i].stream == live[index].stream) return 1;
    return 0;
  endfunction

  function void on_response(eyd_tb_msg m);
    int i;
    i = find(int'(m.hdr.tid));
    if (i < 0) begin
      tb_error($sformatf("DMA port %0d got %s for a tag with no live burst", port, m.show()));
      return;
    end
    if (int'(m.hdr.stream) != live[i].stream)
      tb_error($sformatf(
               "DMA port %0d %s names stream %0d, burst 0x%02x is on stream %0d",
               port,
               op_name(
                   int'(m.hdr.opcode)
               ),
               m.hdr.stream,
               live[i].tid,
               live[i].stream
               ));
    if (m.hdr.opcode != OP_DMA_RDATA && m.addr() != live[i].addr)
      tb_error($sformatf(
               "DMA port %0d %s carries address 0x%010h, burst header had 0x%010h",
               port,
               op_name(
                   int'(m.hdr.opcode)
               ),
               m.addr(),
               live[i].addr
               ));
    case (m.hdr.opcode)
      OP_DMA_RDATA: begin
        if (live[i].write)
          tb_error($sformatf("DMA port %0d read data for write burst 0x%02x", port, live[i].tid));
        if (has_older(i))
          tb_error($sformatf(
                   "DMA port %0d stream %0d burst 0x%02x answered before an older one",
                   port,
                   live[i].stream,
                   live[i].tid
                   ));
        if (m.addr() >> 6 != live[i].next_line)
          tb_error($sformatf(
                   "DMA port %0d burst 0x%02x returned line 0x%010h, expected 0x%010h",
                   port,
                   live[i].tid,
                   m.addr(),
                   live[i].next_line << 6
                   ));
        lines_read++;
        if (m.hdr.poison) poisoned++;
        if (live[i].next_line == live[i].last_line) retire(i);
        else live[i].next_line++;
      end
      OP_DMA_WACK: begin
        if (!live[i].write)
          tb_error($sformatf("DMA port %0d write ack for read burst 0x%02x", port, live[i].tid));
        if (has_older(i))
          tb_error($sformatf(
                   "DMA port %0d stream %0d write 0x%02x acknowledged before an older one",
                   port,
                   live[i].stream,
                   live[i].tid
                   ));
        if (m.hdr.poison) poisoned++;
        retire(i);
      end
      OP_DMA_ERR: begin
        if (!expect_errors) tb_error($sformatf("DMA port %0d got %s", port, m.show()));
        retire(i);
      end
      default: tb_error($sformatf("DMA port %0d response plane carried %s", port, m.show()));
    endcase
  endfunction

  function void retire(int i);
    tid_busy[live[i].tid] = 0;
    live.delete(i);
    bursts_done++;
  endfunction

  task run_inbound();
    eyd_tb_msg r;
    forever begin
      rsp_box.get(r);
      on_response(r);
    end
  endtask

  task drain(int limit);
    int waited;
    waited = 0;
    while ((live.size() != 0 || tx.pending != 0) && waited < limit) begin
      @(negedge clk_vif.clk);
      waited++;
    end
    if (live.size() != 0)
      tb_error($sformatf(
               "DMA port %0d still has %0d bursts open after %0d cycles", port, live.size(), limit
               ));
  endtask
endclass
