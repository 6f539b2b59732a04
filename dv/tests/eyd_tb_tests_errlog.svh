// ============================================================================
// eyd_tb_tests_errlog.svh : error log records of each class
// ============================================================================

  task run_errlog(output bit found);
    found = 1;
    case (name)
      "errlog_ingress":          errlog_ingress();
      "errlog_fenced":           errlog_fenced();
      "errlog_unexpected":       errlog_unexpected();
      "errlog_timeouts":         errlog_timeouts();
      "errlog_axi_read":         errlog_axi_read();
      "errlog_axi_write":        errlog_axi_write();
      "errlog_write_lost_merge": errlog_write_lost_merge();
      default:                   found = 0;
    endcase
  endtask

  // ==========================================================================
  // Expected records
  // ==========================================================================

  // A source or slice of -1 is one that the specification leaves open. An
  // event at an input port is the port's, and its SLICE is checked only
  // when SLICE_VALID is set.
  typedef struct {
    err_class_e      cls;
    int              source;
    int              slice;
    bit              slice_open;
    bit              addr_open;
    longint unsigned addr;
    logic [15:0]     syndrome;
  } el_record_t;

  int                   el_count   [NumErrClasses];  // events so far per class
  logic          [31:0] el_mask;  // ERR_MASK as last written
  int                   el_steps;
  mailbox #(eyd_tb_msg) el_rsp     [  NumAgents];
  mailbox #(eyd_tb_msg) el_fwd     [  NumAgents];
  mailbox #(eyd_tb_msg) el_dma     [NumDmaPorts];
  int                   el_none    [$];  // no agent sends raw messages

  function automatic el_record_t el_rec(err_class_e cls, int source, int slice,
                                        longint unsigned addr, int syndrome);
    el_record_t r;
    r.cls        = cls;
    r.source     = source;
    r.slice      = slice;
    r.slice_open = 0;
    r.addr_open  = 0;
    r.addr       = addr;
    r.syndrome   = 16'(syndrome);
    return r;
  endfunction

  function automatic el_record_t el_port(err_class_e cls, int source, longint unsigned addr,
                                         int syndrome);
    el_record_t r;
    r = el_rec(cls, source, slice_index(addr), addr, syndrome);
    r.slice_open = 1;
    return r;
  endfunction

  function automatic string el_show(el_record_t e);
    return $sformatf("%s source %0d slice %0d%s address %s syndrome 0x%04h", e.cls.name(), e.source,
                     e.slice, e.slice_open ? " (if valid)" : "",
                     e.addr_open ? "open" : $sformatf("0x%010h", e.addr), e.syndrome);
  endfunction

  // the fields of a record read back that differ from the expected ones
  function automatic string el_diff(el_record_t e, logic [31:0] info, logic [31:0] alo,
                                    logic [31:0] ahi, logic [31:0] synd);
    string d;
    d = "";
    if (!info[31]) d = {d, " VALID 0"};
    if (info[4:0] != 5'(e.cls)) d = {d, $sformatf(" class %0d", info[4:0])};
    if ((info & ~32'h8007_1F1F) != 0 || ahi[31:8] != 0 || synd[31:16] != 0)
      d = {d, " reserved bits set"};
    if (e.source >= 0 && (!info[12] || int'(info[11:8]) != e.source))
      d = {d, $sformatf(" source %0d (valid %0d)", info[11:8], info[12])};
    if (e.slice >= 0 && (info[18] || !e.slice_open) && (!info[18] || int'(info[17:16]) != e.slice))
      d = {d, $sformatf(" slice %0d (valid %0d)", info[17:16], info[18])};
    if (!e.addr_open && {ahi[7:0], alo} != 40'(e.addr))
      d = {d, $sformatf(" address 0x%02h%08h", ahi[7:0], alo)};
    if (synd[15:0] != e.syndrome) d = {d, $sformatf(" syndrome 0x%04h", synd[15:0])};
    return d;
  endfunction

  // ==========================================================================
  // Setup and stimulus
  // ==========================================================================

  // Agents in raw send messages that the test builds, and the outputs of
  // those agents and of every DMA port go to the test.
  task el_start(int raw[$]);
    bit [15:0] rogue;
    logic [31:0] value;
    rogue = '0;
    foreach (raw[i]) begin
      el_rsp[raw[i]] = new();
      el_fwd[raw[i]] = new();
      env.rsp_out_mon[raw[i]].out = el_rsp[raw[i]];
      env.fwd_mon[raw[i]].out = el_fwd[raw[i]];
      rogue[raw[i]] = 1;
    end
    void'(eyd_ref_config(CfgRogue, 0, longint'(rogue)));
    foreach (el_dma[p]) begin
      el_dma[p] = new();
      env.dma_rsp_mon[p].out = el_dma[p];
    end
    foreach (el_count[c]) el_count[c] = 0;
    el_mask  = 32'h0000_0A00;
    el_steps = 0;
    read_reg(REG_ERR_STATUS, value);
    if (value != 0) tb_error($sformatf("ERR_STATUS 0x%08h before the first event", value));
    check_irq(0, "before the first event");
  endtask

  task el_set_mask(logic [31:0] value);
    write_reg(REG_ERR_MASK, value);
    el_mask = value & 32'h0001_7FFF;
  endtask

  // one message into the block, until its last beat is taken
  task el_send(int plane, int port, eyd_tb_msg m);
    eyd_tb_tx tx;
    case (plane)
      PlReq:   tx = env.req_tx[port];
      PlRspIn: tx = env.rsp_tx[port];
      default: tx = env.dma_tx[port];
    endcase
    tx.send(m);
    while (tx.pending != 0) @(negedge env.clk_vif.clk);
  endtask

  function automatic eyd_tb_msg el_dma_msg(int op, int port, int tid, longint unsigned addr,
                                           int length);
    eyd_tb_msg m;
    m = make_msg(op, NumAgents + port, tid, addr);
    m.hdr.length = DmaLenW'(length);
    return m;
  endfunction

  // the next message of a tapped output is op with this tag and address
  task el_expect_out(mailbox #(eyd_tb_msg) box, int op, int tid, longint unsigned addr,
                     int limit, string what);
    eyd_tb_msg m;
    int        waited;
    waited = 0;
    while (box.num() == 0 && waited < limit) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (!box.try_get(m)) begin
      tb_error($sformatf("%s: no %s within %0d cycles", what, op_name(op), limit));
      return;
    end
    if (int'(m.hdr.opcode) != op || int'(m.hdr.tid) != tid || m.hdr.addr != AddrW'(addr))
      tb_error($sformatf("%s: got %s, expected %s tid 0x%02x addr 0x%010h", what, m.show(),
                         op_name(op), tid, addr));
  endtask

  task el_slices_idle(int limit, string what);
    logic [31:0] value;
    longint unsigned started;
    started = cycle;
    for (int s = 0; s < NumSlices; s++)
      do read_reg(REG_SLICE_STATUS + 16'(4 * s), value);
      while (value[6:0] != 0 && cycle - started < longint'(limit));
    if (value[6:0] != 0) tb_error($sformatf("%s: live trackers after %0d cycles", what, limit));
  endtask

  task el_expect_quiet(mailbox #(eyd_tb_msg) box, string what);
    eyd_tb_msg m;
    while (box.try_get(m)) tb_error($sformatf("%s: unexpected %s", what, m.show()));
  endtask

  // ==========================================================================
  // Checks of one stimulus
  // ==========================================================================

  // Waits for the events of one stimulus and checks every counter, the
  // status, each log record, the first-error capture and the interrupt with
  // its mask. The status and the capture are then cleared. Events of class
  // loose may exceed those expected by up to loose_extra, and their extra
  // records are skipped.
  task el_step(string what, el_record_t exp[$], int loose = -1, int loose_extra = 0);
    logic            [31:0] status;
    logic            [31:0] value;
    logic            [31:0] info      [$];
    logic            [31:0] alo       [$];
    logic            [31:0] ahi       [$];
    logic            [31:0] synd      [$];
    logic            [31:0] first     [4];
    logic            [31:0] maskable;
    bit                     matched   [$];
    bit                     reached;
    int                     count;
    int                     extra;
    int                     records;
    longint unsigned        started;
    string                  d;

    phase = what;
    el_steps++;
    status = '0;
    foreach (exp[i]) begin
      el_count[exp[i].cls]++;
      status[exp[i].cls] = 1'b1;
    end

    // every class of the step counted
    started = cycle;
    do begin
      reached = 1;
      foreach (exp[i]) begin
        read_count(exp[i].cls, count);
        if (count < el_count[exp[i].cls]) reached = 0;
      end
    end while (!reached && cycle - started < 5000);
    wait_cycles(40);

    extra = 0;
    for (int c = 0; c < NumErrClasses; c++) begin
      err_class_e cls;
      cls = err_class_e'(c);
      read_count(cls, count);
      if (c == loose && count >= el_count[c] && count <= el_count[c] + loose_extra) begin
        extra = count - el_count[c];
        el_count[c] = count;
        if (extra != 0) status[c] = 1'b1;
      end else if (count != el_count[c]) begin
        tb_error($sformatf("%s: ERR_COUNT[%s] reads %0d, expected %0d", what,
                           cls.name(), count, el_count[c]));
        el_count[c] = count;
      end
    end
    read_reg(REG_ERR_STATUS, value);
    if (value != status)
      tb_error($sformatf("%s: ERR_STATUS 0x%08h, expected 0x%08h", what, value, status));

    // the log holds the records of the step, in a free order
    read_reg(REG_ERR_LOG_STATUS, value);
    records = exp.size() + extra;
    if (value != 32'(records))
      tb_error($sformatf("%s: ERR_LOG_STATUS 0x%08h, expected COUNT %0d without OVERFLOW", what,
                         value, records));
    for (int k = 0; k < int'(value[4:0]); k++) begin
      info.push_back(0);
      alo.push_back(0);
      ahi.push_back(0);
      synd.push_back(0);
      read_reg(REG_ERR_LOG_INFO, info[k]);
      read_reg(REG_ERR_LOG_ALO, alo[k]);
      read_reg(REG_ERR_LOG_AHI, ahi[k]);
      read_reg(REG_ERR_LOG_SYND, synd[k]);
      write_reg(REG_ERR_LOG_POP, 32'h1);
    end
    foreach (exp[i]) matched.push_back(0);
    foreach (info[k])
      tb_note($sformatf("%s: record INFO 0x%08h address 0x%02h%08h SYND 0x%04h", what, info[k],
                        ahi[k][7:0], alo[k], synd[k][15:0]));
    foreach (info[k]) begin
      bit found;
      found = 0;
      foreach (exp[i])
        if (!found && !matched[i] && el_diff(exp[i], info[k], alo[k], ahi[k], synd[k]) == "") begin
          matched[i] = 1;
          found = 1;
        end
      if (!found && !(info[k][4:0] == 5'(loose) && extra != 0)) begin
        d = "";
        foreach (exp[i]) if (!matched[i]) d = el_diff(exp[i], info[k], alo[k], ahi[k], synd[k]);
        tb_error($sformatf("%s: log record INFO 0x%08h ALO 0x%08h AHI 0x%08h SYND 0x%08h matches no expected record:%s",
                           what, info[k], alo[k], ahi[k], synd[k], d));
      end
    end
    foreach (exp[i])
      if (!matched[i]) tb_error($sformatf("%s: no log record %s", what, el_show(exp[i])));
    read_reg(REG_ERR_LOG_STATUS, value);
    if (value != 0) tb_error($sformatf("%s: ERR_LOG_STATUS 0x%08h after the pops", what, value));
    expect_reg(REG_ERR_LOG_INFO, 32'h0, "ERR_LOG_INFO of the empty FIFO");
    expect_reg(REG_ERR_LOG_SYND, 32'h0, "ERR_LOG_SYND of the empty FIFO");

    // the capture holds the oldest record of the step, until it is re-armed
    read_reg(REG_ERR_FIRST_INFO, first[0]);
    read_reg(REG_ERR_FIRST_ALO, first[1]);
    read_reg(REG_ERR_FIRST_AHI, first[2]);
    read_reg(REG_ERR_FIRST_SYND, first[3]);
    if (info.size() != 0 && (first[0] != info[0] || first[1] != alo[0] || first[2] != ahi[0] ||
                             first[3] != synd[0]))
      tb_error($sformatf("%s: first-error capture 0x%08h 0x%08h 0x%08h 0x%08h, oldest log record 0x%08h 0x%08h 0x%08h 0x%08h",
                         what, first[0], first[1], first[2], first[3], info[0], alo[0], ahi[0],
                         synd[0]));
    write_reg(REG_ERR_FIRST_INFO, 32'h8000_0000);
    expect_reg(REG_ERR_FIRST_INFO, 32'h0, "ERR_FIRST_INFO re-armed");
    expect_reg(REG_ERR_FIRST_ALO, 32'h0, "ERR_FIRST_ALO re-armed");
    expect_reg(REG_ERR_FIRST_AHI, 32'h0, "ERR_FIRST_AHI re-armed");
    expect_reg(REG_ERR_FIRST_SYND, 32'h0, "ERR_FIRST_SYND re-armed");

    // Interrupt: every mask, none, the mask of the test, then the status
    // cleared. Classes 15 and 17 cannot be masked.
    maskable = 32'h0001_7FFF;
    check_irq(|(status & ~el_mask), {what, ", ERR_MASK of the test"});
    write_irq(REG_ERR_MASK, 32'h0003_FFFF, |(status & ~maskable), {what, ", every class masked"});
    write_irq(REG_ERR_MASK, 32'h0, |status, {what, ", no class masked"});
    write_irq(REG_ERR_MASK, el_mask, |(status & ~el_mask), {what, ", mask restored"});
    write_irq(REG_ERR_STATUS, status, 0, {what, ", ERR_STATUS cleared"});
    expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS after its clear");
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS after the clear");
  endtask

  // a message that is not an error: no counter, status or record moves
  task el_step_none(string what);
    el_record_t none[$];
    el_step(what, none);
  endtask

  // ==========================================================================
  // errlog_ingress
  // ==========================================================================

  // Format errors of each reason code, parity errors in the header and in a
  // data beat, source and partition errors, each on the request and response
  // planes of agents 2 and 3 and on DMA port 1 (source 13).
  task errlog_ingress();
    localparam int Req = 2;
    localparam int Rsp = 3;
    localparam int Dma = 1;
    longint unsigned l  [$];
    longint unsigned a;
    eyd_tb_msg       m;
    int              src;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h6_1000, 2, l);
    src = NumAgents + Dma;
    bring_up();
    el_start('{Req, Rsp});
    write_reg(REG_SRC_PARTS + 16'(4 * Req), 32'h0F);
    void'(eyd_ref_config(CfgSrcParts, Req, 64'h0F));
    write_reg(REG_SRC_PARTS + 16'(4 * src), 32'h3C);
    void'(eyd_ref_config(CfgSrcParts, src, 64'h3C));
    wait_cycles(8);

    // reason 1: opcode not defined on the plane
    a = l[0] << 6;
    m = make_msg(OP_FWD_GETS, Req, 8'h50, a);
    el_send(PlReq, Req, m);
    el_step("Fwd-GetS on the request plane", '{el_port(ERR_FORMAT, Req, a, 16'h0100 | OP_FWD_GETS)});
    m = make_msg(8'h7F, Req, 8'h51, a);
    el_send(PlReq, Req, m);
    el_step("undefined opcode 0x7F", '{el_port(ERR_FORMAT, Req, a, 16'h017F)});
    m = make_msg(OP_DMA_READ, Req, 8'h52, a);
    m.hdr.length = DmaLenW'(64);
    el_send(PlReq, Req, m);
    el_step("DMA read on the request plane", '{el_port(ERR_FORMAT, Req, a, 16'h0100 | OP_DMA_READ)});
    a = l[2] << 6;
    m = make_msg(OP_GETS, Rsp, 8'h40, a);
    el_send(PlRspIn, Rsp, m);
    el_step("GetS on the response plane", '{el_port(ERR_FORMAT, Rsp, a, 16'h0100 | OP_GETS)});
    a = l[4] << 6;
    m = el_dma_msg(OP_GETM, Dma, 8'h20, a, 64);
    el_send(PlDmaReq, Dma, m);
    el_step("GetM on a DMA port", '{el_port(ERR_FORMAT, src, a, 16'h0100 | OP_GETM)});

    // reason 2: length not that of the opcode
    a = l[6] << 6;
    m = make_msg(OP_PUTM, Req, 8'h53, a);
    m.force_beats = 1;
    el_send(PlReq, Req, m);
    el_step("PutM of one beat", '{el_port(ERR_FORMAT, Req, a, 16'h0200 | OP_PUTM)});
    a = l[3] << 6;
    m = make_msg(OP_DATA, Rsp, 8'h45, a);
    m.force_beats = 1;
    el_send(PlRspIn, Rsp, m);
    el_step("Data of one beat", '{el_port(ERR_FORMAT, Rsp, a, 16'h0200 | OP_DATA)});

    // reason 3: reserved header bit
    a = l[1] << 6;
    m = make_msg(OP_GETM, Req, 8'h54, a);
    m.hdr.reserved_12 = 4'h8;
    el_send(PlReq, Req, m);
    el_step("GetM with header bit 15 set", '{el_port(ERR_FORMAT, Req, a, 16'h0300 | OP_GETM)});
    m = make_msg(OP_GETS, Req, 8'h55, a);
    m.hdr.reserved_hi[200-HdrUsedW] = 1'b1;
    el_send(PlReq, Req, m);
    el_step("GetS with header bit 200 set", '{el_port(ERR_FORMAT, Req, a, 16'h0300 | OP_GETS)});
    a = l[5] << 6;
    m = make_msg(OP_INV_ACK, Rsp, 8'h81, a);
    m.hdr.reserved_31 = 1'b1;
    el_send(PlRspIn, Rsp, m);
    el_step("Inv-Ack with header bit 31 set", '{el_port(ERR_FORMAT, Rsp, a, 16'h0300 | OP_INV_ACK)});
    a = l[7] << 6;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h21, a, 64);
    m.hdr.reserved_12 = 4'h1;
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h21, a, 500, "DMA read with header bit 12 set");
    el_step("DMA read with header bit 12 set",
            '{el_port(ERR_FORMAT, src, a, 16'h0300 | OP_DMA_READ)});

    // reason 4: DMA length, or a burst past the top of the address space
    a = (l[0] << 6) + 24;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h22, a, 0);
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h22, a, 500, "DMA read of length 0");
    el_step("DMA read of length 0", '{el_port(ERR_FORMAT, src, a, 16'h0400 | OP_DMA_READ)});
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h23, a, DmaMaxLen + 1);
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h23, a, 500, "DMA read of 4,097 bytes");
    el_step("DMA read of 4,097 bytes", '{el_port(ERR_FORMAT, src, a, 16'h0400 | OP_DMA_READ)});
    m = el_dma_msg(OP_DMA_WRITE, Dma, 8'h24, l[1] << 6, 0);
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h24, l[1] << 6, 500, "DMA write of length 0");
    el_step("DMA write of length 0",
            '{el_port(ERR_FORMAT, src, l[1] << 6, 16'h0400 | OP_DMA_WRITE)});
    a = 64'hFF_FFFF_FFC0;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h25, a, 128);
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h25, a, 500, "DMA read past the address space");
    el_step("DMA read past the address space",
            '{el_port(ERR_FORMAT, src, a, 16'h0400 | OP_DMA_READ)});

    // reason 5: line address with bits 5:0 set
    a = (l[2] << 6) | 64'h10;
    m = make_msg(OP_GETS, Req, 8'h56, a);
    el_send(PlReq, Req, m);
    el_step("GetS at line offset 0x10", '{el_port(ERR_FORMAT, Req, a, 16'h0500 | OP_GETS)});
    a = (l[3] << 6) | 64'h01;
    m = make_msg(OP_PUTS, Req, 8'h57, a);
    el_send(PlReq, Req, m);
    el_step("PutS at line offset 0x01", '{el_port(ERR_FORMAT, Req, a, 16'h0500 | OP_PUTS)});
    a = (l[4] << 6) | 64'h20;
    m = make_msg(OP_INV_ACK, Rsp, 8'h02, a);
    el_send(PlRspIn, Rsp, m);
    el_step("Inv-Ack at line offset 0x20", '{el_port(ERR_FORMAT, Rsp, a, 16'h0500 | OP_INV_ACK)});

    // Parity: beat index and the one failing group. A header that fails
    // parity cannot be trusted, so its logged address is left open.
    a = l[5] << 6;
    m = make_msg(OP_GETM, Req, 8'h58, a);
    m.corrupt_beat  = 0;
    m.corrupt_group = 6;
    el_send(PlReq, Req, m);
    begin
      el_record_t r;
      r = el_port(ERR_PARITY, Req, a, 16'h0040);
      r.addr_open = 1;
      el_step("GetM header, parity group 6", '{r});
    end
    m = make_msg(OP_PUTM, Req, 8'h59, a);
    m.corrupt_beat  = 2;
    m.corrupt_group = 7;
    el_send(PlReq, Req, m);
    el_step("PutM beat 2, parity group 7", '{el_port(ERR_PARITY, Req, a, 16'h0280)});
    a = l[6] << 6;
    m = make_msg(OP_DATA, Rsp, 8'h03, a);
    m.corrupt_beat  = 1;
    m.corrupt_group = 0;
    el_send(PlRspIn, Rsp, m);
    el_step("Data beat 1, parity group 0", '{el_port(ERR_PARITY, Rsp, a, 16'h0101)});
    a = l[7] << 6;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h26, a, 64);
    m.corrupt_beat  = 0;
    m.corrupt_group = 3;
    el_send(PlDmaReq, Dma, m);
    begin
      el_record_t r;
      r = el_port(ERR_PARITY, src, a, 16'h0008);
      r.addr_open = 1;
      el_step("DMA read header, parity group 3", '{r});
    end

    // source field not the port's: the syndrome holds the field
    a = l[0] << 6;
    m = make_msg(OP_GETS, 9, 8'h5A, a);
    el_send(PlReq, Req, m);
    el_step("GetS naming source 9", '{el_port(ERR_SOURCE, Req, a, 16'h0009)});
    m = make_msg(OP_PUTM, 15, 8'h5B, a);
    el_send(PlReq, Req, m);
    el_step("PutM naming source 15", '{el_port(ERR_SOURCE, Req, a, 16'h000F)});
    a = l[1] << 6;
    m = make_msg(OP_INV_ACK, 11, 8'h44, a);
    el_send(PlRspIn, Rsp, m);
    el_step("Inv-Ack naming source 11", '{el_port(ERR_SOURCE, Rsp, a, 16'h000B)});
    a = l[2] << 6;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h27, a, 64);
    m.hdr.source = SourceW'(NumAgents);
    el_send(PlDmaReq, Dma, m);
    el_step("DMA read naming source 12", '{el_port(ERR_SOURCE, src, a, 16'h000C)});
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h28, a, 64);
    m.hdr.source = SourceW'(4);
    el_send(PlDmaReq, Dma, m);
    el_step("DMA read naming source 4", '{el_port(ERR_SOURCE, src, a, 16'h0004)});

    // partition not allowed: agent 2 may name 0 to 3, DMA port 1 2 to 5
    a = l[3] << 6;
    m = make_msg(OP_GETM, Req, 8'h5C, a);
    m.hdr.part = PartW'(6);
    el_send(PlReq, Req, m);
    el_step("GetM naming partition 6", '{el_port(ERR_PARTITION, Req, a, 16'h0006)});
    el_set_mask(el_mask | (32'h1 << ERR_PARTITION));
    m = make_msg(OP_GETS, Req, 8'h5D, a);
    m.hdr.part = PartW'(7);
    el_send(PlReq, Req, m);
    el_step("GetS naming partition 7, class masked", '{el_port(ERR_PARTITION, Req, a, 16'h0007)});
    el_set_mask(32'h0000_0A00);
    a = (l[4] << 6) + 8;
    m = el_dma_msg(OP_DMA_READ, Dma, 8'h29, a, 40);
    m.hdr.part = PartW'(1);
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h29, a, 500, "DMA read naming partition 1");
    el_step("DMA read naming partition 1", '{el_port(ERR_PARTITION, src, a, 16'h0001)});
    a = l[5] << 6;
    m = el_dma_msg(OP_DMA_WRITE, Dma, 8'h2A, a, 64);
    m.hdr.part = PartW'(6);
    m.payload.push_back({8{32'h1234_5678}});
    m.payload.push_back({8{32'h9ABC_DEF0}});
    el_send(PlDmaReq, Dma, m);
    el_expect_out(el_dma[Dma], OP_DMA_ERR, 8'h2A, a, 500, "DMA write naming partition 6");
    el_step("DMA write naming partition 6", '{el_port(ERR_PARTITION, src, a, 16'h0006)});

    // a PutS names no partition, so a forbidden one is ignored and the stale
    // Put gets its Put-Ack
    a = l[6] << 6;
    m = make_msg(OP_PUTS, Req, 8'h5E, a);
    m.hdr.part = PartW'(7);
    el_send(PlReq, Req, m);
    el_expect_out(el_fwd[Req], OP_PUT_ACK, 8'h5E, a, 500, "stale PutS naming partition 7");
    el_step_none("stale PutS naming partition 7");

    // none of the dropped messages was answered
    el_expect_quiet(el_rsp[Req], "request plane errors");
    el_expect_quiet(el_fwd[Req], "request plane errors");
    el_expect_quiet(el_rsp[Rsp], "response plane errors");
    el_expect_quiet(el_fwd[Rsp], "response plane errors");
    el_expect_quiet(el_dma[Dma], "DMA errors");
    finish(3000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_fenced
  // ==========================================================================

  // Agent 10 is fenced by software. Each of its requests gets an error
  // response and each response is dropped, all logged as ERR_FENCED with
  // the opcode. Parity, format and source checks come before the fence
  // check, and the fence check before the partition check.
  task errlog_fenced();
    localparam int Fenced = 10;
    longint unsigned l [$];
    longint unsigned a;
    eyd_tb_msg       m;
    logic     [31:0] value;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h6_3000, 2, l);
    bring_up();
    el_start('{Fenced});
    write_reg(REG_SRC_PARTS + 16'(4 * Fenced), 32'h01);
    void'(eyd_ref_config(CfgSrcParts, Fenced, 64'h01));
    write_reg(REG_FENCE_SET, 32'h1 << Fenced);
    env.golden.fence(Fenced);
    set_model_fences(16'h1 << Fenced);
    wait_cycles(10);
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'(1) << Fenced) tb_error($sformatf("FENCE 0x%08h after FENCE_SET", value));

    phase = "requests of the fenced agent";
    a = l[0] << 6;
    m = make_msg(OP_GETM, Fenced, 8'h61, a);
    el_send(PlReq, Fenced, m);
    el_expect_out(el_rsp[Fenced], OP_ERR_RSP, 8'h61, a, 500, "GetM of a fenced agent");
    el_step("GetM of a fenced agent", '{el_port(ERR_FENCED, Fenced, a, OP_GETM)});
    a = l[3] << 6;
    m = make_msg(OP_PUTM, Fenced, 8'h62, a);
    m.hdr.dirty = 1'b1;
    el_send(PlReq, Fenced, m);
    el_expect_out(el_rsp[Fenced], OP_ERR_RSP, 8'h62, a, 500, "PutM of a fenced agent");
    el_step("PutM of a fenced agent", '{el_port(ERR_FENCED, Fenced, a, OP_PUTM)});
    el_set_mask(el_mask | (32'h1 << ERR_FENCED));
    a = l[5] << 6;
    m = make_msg(OP_PUTS, Fenced, 8'h63, a);
    el_send(PlReq, Fenced, m);
    el_expect_out(el_rsp[Fenced], OP_ERR_RSP, 8'h63, a, 500, "PutS of a fenced agent");
    el_step("PutS of a fenced agent, class masked", '{el_port(ERR_FENCED, Fenced, a, OP_PUTS)});
    el_set_mask(32'h0000_0A00);

    phase = "responses of the fenced agent";
    a = l[2] << 6;
    m = make_msg(OP_INV_ACK, Fenced, (1 << 6) | 5, a);
    el_send(PlRspIn, Fenced, m);
    el_step("Inv-Ack of a fenced agent", '{el_port(ERR_FENCED, Fenced, a, OP_INV_ACK)});
    a = l[7] << 6;
    m = make_msg(OP_DATA, Fenced, (3 << 6) | 9, a);
    m.hdr.dirty = 1'b1;
    el_send(PlRspIn, Fenced, m);
    el_step("Data of a fenced agent", '{el_port(ERR_FENCED, Fenced, a, OP_DATA)});
    begin
      el_record_t r;
      m = make_msg(OP_INV_SET_ACK, Fenced, (2 << 6) | 11, 0);
      el_send(PlRspIn, Fenced, m);
      r = el_rec(ERR_FENCED, Fenced, -1, 0, OP_INV_SET_ACK);
      r.addr_open = 1;
      el_step("Inv-Set ack of a fenced agent", '{r});
    end

    phase = "order of the ingress checks";
    a = l[1] << 6;
    m = make_msg(OP_GETS, Fenced, 8'h64, a);
    m.hdr.part = PartW'(7);
    el_send(PlReq, Fenced, m);
    el_expect_out(el_rsp[Fenced], OP_ERR_RSP, 8'h64, a, 500, "GetS of a fenced agent, partition 7");
    el_step("GetS of a fenced agent naming a forbidden partition",
            '{el_port(ERR_FENCED, Fenced, a, OP_GETS)});
    m = make_msg(OP_GETS, 4, 8'h65, a);
    el_send(PlReq, Fenced, m);
    el_step("GetS of a fenced agent naming source 4", '{el_port(ERR_SOURCE, Fenced, a, 16'h0004)});
    m = make_msg(OP_GETS, Fenced, 8'h66, a);
    m.hdr.reserved_31 = 1'b1;
    el_send(PlReq, Fenced, m);
    el_step("GetS of a fenced agent with bit 31 set",
            '{el_port(ERR_FORMAT, Fenced, a, 16'h0300 | OP_GETS)});
    m = make_msg(OP_GETS, Fenced, 8'h67, a);
    m.corrupt_beat  = 0;
    m.corrupt_group = 1;
    el_send(PlReq, Fenced, m);
    begin
      el_record_t r;
      r = el_port(ERR_PARITY, Fenced, a, 16'h0002);
      r.addr_open = 1;
      el_step("GetS of a fenced agent, header parity group 1", '{r});
    end

    el_expect_quiet(el_rsp[Fenced], "messages of the fenced agent");
    el_expect_quiet(el_fwd[Fenced], "messages of the fenced agent");
    finish(3000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_unexpected
  // ==========================================================================

  // Responses that no tracker waits for, requests of the recorded owner, and
  // a duplicate request. The slice of each event is the slice of its line.
  task errlog_unexpected();
    localparam int Stray = 4;
    localparam int Owner = 6;
    localparam int Twice = 7;
    longint unsigned l [$];
    longint unsigned a;
    eyd_tb_msg       m;
    int              tid;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h6_5000, 2, l);
    bring_up();
    el_start('{Stray, Owner, Twice});

    phase = "responses to idle trackers";
    a = l[4] << 6;
    tid = (2 << 6) | 17;
    m = make_msg(OP_INV_ACK, Stray, tid, a);
    el_send(PlRspIn, Stray, m);
    el_step("Inv-Ack to idle tracker 17 of slice 2",
            '{el_rec(ERR_UNEXPECTED, Stray, 2, a, (tid << 8) | OP_INV_ACK)});
    a = l[6] << 6;
    tid = (3 << 6) | 40;
    m = make_msg(OP_DATA, Stray, tid, a);
    m.hdr.dirty = 1'b1;
    m.line = {16{32'hC0FF_EE00}};
    el_send(PlRspIn, Stray, m);
    el_step("Data to idle tracker 40 of slice 3",
            '{el_rec(ERR_UNEXPECTED, Stray, 3, a, (tid << 8) | OP_DATA)});

    phase = "requests of the recorded owner";
    a = l[2] << 6;
    m = make_msg(OP_GETS, Owner, 8'h11, a);
    el_send(PlReq, Owner, m);
    el_expect_out(el_rsp[Owner], OP_DATA_RSP, 8'h11, a, 1000, "GetS of agent 6");
    el_step_none("GetS of agent 6");
    m = make_msg(OP_GETS, Owner, 8'h12, a);
    el_send(PlReq, Owner, m);
    el_expect_out(el_rsp[Owner], OP_ERR_RSP, 8'h12, a, 1000, "GetS of the owner");
    el_step("GetS of the recorded owner", '{el_rec(ERR_UNEXPECTED, Owner, 1, a, 16'h1200 | OP_GETS)});
    m = make_msg(OP_GETM, Owner, 8'h13, a);
    el_send(PlReq, Owner, m);
    el_expect_out(el_rsp[Owner], OP_ERR_RSP, 8'h13, a, 1000, "GetM of the owner");
    el_step("GetM of the recorded owner", '{el_rec(ERR_UNEXPECTED, Owner, 1, a, 16'h1300 | OP_GETM)});
    a = l[0] << 6;
    m = make_msg(OP_GETM, Owner, 8'h14, a);
    el_send(PlReq, Owner, m);
    el_expect_out(el_rsp[Owner], OP_DATA_RSP, 8'h14, a, 1000, "GetM of agent 6");
    el_step_none("GetM of agent 6");
    el_set_mask(el_mask | (32'h1 << ERR_UNEXPECTED));
    m = make_msg(OP_PUTS, Owner, 8'h15, a);
    el_send(PlReq, Owner, m);
    el_expect_out(el_rsp[Owner], OP_ERR_RSP, 8'h15, a, 1000, "PutS of the M owner");
    el_step("PutS of the recorded owner in M, class masked",
            '{el_rec(ERR_UNEXPECTED, Owner, 0, a, 16'h1500 | OP_PUTS)});
    el_set_mask(32'h0000_0A00);

    // The second GetS is taken while the first waits for memory. Only the
    // duplicate's tag is in the syndrome.
    phase = "duplicate request";
    a = l[5] << 6;
    env.mem[2].fixed_latency(400);
    m = make_msg(OP_GETS, Twice, 8'h21, a);
    el_send(PlReq, Twice, m);
    wait_cycles(20);
    m = make_msg(OP_GETS, Twice, 8'h22, a);
    el_send(PlReq, Twice, m);
    el_expect_out(el_rsp[Twice], OP_ERR_RSP, 8'h22, a, 1000, "duplicate GetS");
    el_expect_out(el_rsp[Twice], OP_DATA_RSP, 8'h21, a, 1000, "first GetS");
    env.mem[2].lat_min = 40;
    env.mem[2].lat_max = 160;
    el_step("GetS while the same line's GetS is live", '{el_rec(ERR_DUPLICATE, Twice, 2, a, 16'h0022)});

    el_expect_quiet(el_rsp[Stray], "responses to idle trackers");
    el_expect_quiet(el_fwd[Stray], "responses to idle trackers");
    el_expect_quiet(el_rsp[Owner], "requests of the owner");
    el_expect_quiet(el_fwd[Owner], "requests of the owner");
    el_expect_quiet(el_rsp[Twice], "duplicate request");
    finish(3000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_timeouts
  // ==========================================================================

  // A forward timeout names the home tracker of the forward, the silent
  // agent and the slice and line of the tracker. An egress timeout names the
  // plane: agent 11 takes no forward-plane beat, agent 9 no response beat.
  task errlog_timeouts();
    localparam int Silent = 8;
    localparam int FwdStuck = 11;
    localparam int RspStuck = 9;
    longint unsigned      x     [$];
    longint unsigned      own   [$];
    longint unsigned      reads [$];
    mailbox #(eyd_tb_msg) tap;
    mailbox #(eyd_tb_msg) sink  [2];
    eyd_tb_msg            forward;
    logic          [31:0] value;
    longint unsigned      started;
    el_record_t           r;

    slice_lines(1, 64'h6_7000, 1, x);
    for (int s = 2; s < NumSlices; s++) slice_lines(s, 64'h6_7100, 6, own);
    slice_lines(0, 64'h6_7200, 12, reads);
    bring_up();
    el_start(el_none);
    write_reg(REG_FWD_TIMEOUT, 32'd300);
    write_reg(REG_EGRESS_TIMEOUT, 32'd100);
    wait_cycles(8);

    phase = "silent owner";
    env.agent[Silent].store(x[0]);
    wait_state(Silent, x[0], L2_M, 2000);
    tap = new();
    silence(Silent, tap);
    env.agent[0].load(x[0]);
    wait_message(tap, OP_FWD_GETS, 500, forward);
    set_model_fences(env.sb.fences | (16'(1) << Silent));
    wait_idle(0, 2000);
    if (!env.agent[0].lines[x[0]].poison) tb_error("GetS behind the silent owner got clean data");
    if (forward != null) begin
      if (int'(forward.hdr.tid[7:6]) != 1)
        tb_error($sformatf("Fwd-GetS of slice 1 carries tracker ID 0x%02x", forward.hdr.tid));
      el_step("forward timeout of the silent owner",
              '{el_rec(ERR_FWD_TIMEOUT, Silent, 1, x[0] << 6, int'(forward.hdr.tid))});
    end

    // Put-Acks pile up toward an agent that takes no forward-plane beat
    phase = "forward plane stopped";
    foreach (own[k]) env.agent[FwdStuck].load(own[k]);
    wait_idle(FwdStuck, 3000);
    env.sb.fence_expected[FwdStuck] = 1;
    env.agent[FwdStuck].expect_errors = 1;
    env.fwd_rx[FwdStuck].hold = 1;
    foreach (own[k]) env.agent[FwdStuck].evict(own[k]);
    started = cycle;
    do read_reg(REG_FENCE, value); while (!value[FwdStuck] && cycle - started < 3000);
    if (!value[FwdStuck]) tb_error("agent 11 not fenced with its forward plane stopped");
    env.agent[FwdStuck].stop = 1;
    sink[0] = new();
    env.fwd_mon[FwdStuck].out = sink[0];
    env.rsp_out_mon[FwdStuck].out = sink[0];
    env.agent[FwdStuck].silent = 1;
    env.golden.fence(FwdStuck);
    env.fwd_rx[FwdStuck].hold = 0;
    wait_cycles(50);
    set_model_fences(env.sb.fences | (16'(1) << FwdStuck));
    el_slices_idle(3000, phase);

    // A PutS that reaches its slice after the fence is dropped there with
    // ERR_FENCED, which is free for those still queued behind the Put-Acks.
    r = el_rec(ERR_EGRESS_TIMEOUT, FwdStuck, -1, 0, 16'h0000);
    r.addr_open = 1;
    el_step("egress timeout of the forward plane", '{r}, ERR_FENCED, own.size());

    // data responses pile up toward an agent that takes no response beat
    phase = "response plane stopped";
    env.sb.fence_expected[RspStuck] = 1;
    env.agent[RspStuck].expect_errors = 1;
    env.agent[RspStuck].max_outstanding = 16;
    env.rsp_rx[RspStuck].hold = 1;
    foreach (reads[k]) env.agent[RspStuck].load(reads[k]);
    started = cycle;
    do read_reg(REG_FENCE, value); while (!value[RspStuck] && cycle - started < 3000);
    if (!value[RspStuck]) tb_error("agent 9 not fenced with its response plane stopped");
    env.agent[RspStuck].stop = 1;
    sink[1] = new();
    env.fwd_mon[RspStuck].out = sink[1];
    env.rsp_out_mon[RspStuck].out = sink[1];
    env.agent[RspStuck].silent = 1;
    env.golden.fence(RspStuck);
    env.rsp_rx[RspStuck].hold = 0;
    while (env.req_tx[RspStuck].pending != 0) @(negedge env.clk_vif.clk);
    wait_cycles(50);
    set_model_fences(env.sb.fences | (16'(1) << RspStuck));
    el_slices_idle(3000, phase);
    r = el_rec(ERR_EGRESS_TIMEOUT, RspStuck, -1, 0, 16'h0001);
    r.addr_open = 1;
    el_step("egress timeout of the response plane", '{r}, ERR_FENCED, reads.size());

    read_reg(REG_FENCE, value);
    if (value[11:0] != ((12'(1) << Silent) | (12'(1) << FwdStuck) | (12'(1) << RspStuck)))
      tb_error($sformatf("FENCE.FENCED 0x%03h at the end", value[11:0]));
    finish(5000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_axi_read
  // ==========================================================================

  // One GetS miss per case, whose two R beats carry the given RRESP and
  // RUSER. The syndrome holds those of the first failing beat.
  task errlog_axi_read();
    longint unsigned l       [$];
    longint unsigned line;
    bit        [5:0] beats   [6];
    int              syndrome[6];
    int              slice;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h6_9000, 2, l);
    // {RUSER, RRESP} of beat 1, then of beat 0
    beats    = '{6'b000_010, 6'b011_000, 6'b100_000, 6'b110_011, 6'b010_100, 6'b000_110};
    syndrome = '{16'h0002, 16'h0003, 16'h0004, 16'h0003, 16'h0004, 16'h0006};
    bring_up();
    el_start(el_none);

    for (int k = 0; k < 6; k++) begin
      slice = k % NumSlices;
      line  = l[2*slice+k/NumSlices];
      if (k == 5) el_set_mask(el_mask | (32'h1 << ERR_AXI_READ));
      env.mem[slice].read_beats_forced.push_back(beats[k]);
      env.agent[0].load(line);
      wait_idle(0, 2000);
      if (env.mem[slice].read_beats_forced.size() != 0)
        tb_error($sformatf("case %0d: the read of slice %0d never came", k, slice));
      if (!env.agent[0].lines[line].poison)
        tb_error($sformatf("case %0d: fill with R beats 0x%02h read clean", k, beats[k]));
      el_step($sformatf("R beats 1 and 0 {RUSER, RRESP} %03b %03b%s", beats[k][5:3], beats[k][2:0],
                        k == 5 ? ", class masked" : ""),
              '{el_rec(ERR_AXI_READ, -1, slice, line << 6, syndrome[k])});
    end
    el_set_mask(32'h0000_0A00);
    finish(3000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_axi_write
  // ==========================================================================

  // a dirty line of agent 1 in the LLC
  task el_dirty_line(longint unsigned line);
    env.agent[1].store(line);
    wait_state(1, line, L2_M, 2000);
    env.agent[1].evict(line);
    wait_state(1, line, L2_I, 2000);
  endtask

  // flush one line and wait until its slice holds no writeback entry
  task el_flush_line(int slice, longint unsigned line);
    logic [31:0] value;
    int          polls;
    flush_range(slice, line, line);
    polls = 0;
    do begin
      read_reg(REG_SLICE_STATUS + 16'(4 * slice), value);
      polls++;
    end while (value[14:8] != 0 && polls < 2000);
    if (value[14:8] != 0) tb_error($sformatf("slice %0d keeps a writeback entry", slice));
    if (env.mem[slice].bresp_forced.size() != 0)
      tb_error($sformatf("slice %0d issued %0d fewer writes than forced", slice,
                         env.mem[slice].bresp_forced.size()));
  endtask

  // A write answered DECERR or SLVERR is repeated with WUSER and logged with
  // its BRESP. A write whose repeat fails too is lost, logged with the BRESP
  // and with bit 4 clear, as the lost-line table has room.
  task errlog_axi_write();
    longint unsigned l[$];
    el_record_t      r[$];

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h6_B000, 2, l);
    bring_up();
    el_start(el_none);

    el_dirty_line(l[6]);
    env.mem[3].bresp_forced = '{2'b11, 2'b00};
    el_flush_line(3, l[6]);
    if (!env.mem[3].poison.exists(l[6]) || !env.mem[3].poison[l[6]])
      tb_error("the repeated write left memory without poison");
    el_step("write answered DECERR, repeat OKAY", '{el_rec(ERR_AXI_WRITE, -1, 3, l[6] << 6, 16'h0003)});

    el_dirty_line(l[0]);
    env.mem[0].bresp_forced = '{2'b10, 2'b00};
    el_flush_line(0, l[0]);
    el_step("write answered SLVERR, repeat OKAY", '{el_rec(ERR_AXI_WRITE, -1, 0, l[0] << 6, 16'h0002)});

    // Whether the failed repeat also counts as ERR_AXI_WRITE is left open.
    el_dirty_line(l[4]);
    env.mem[2].bresp_forced = '{2'b11, 2'b11};
    el_flush_line(2, l[4]);
    r.push_back(el_rec(ERR_AXI_WRITE, -1, 2, l[4] << 6, 16'h0003));
    r.push_back(el_rec(ERR_AXI_WRITE_LOST, -1, 2, l[4] << 6, 16'h0003));
    el_step("write and repeat answered DECERR", r, ERR_AXI_WRITE, 1);

    // the lost line reads poisoned
    env.agent[2].load(l[4]);
    wait_idle(2, 2000);
    if (!env.agent[2].lines[l[4]].poison) tb_error("lost line re-read clean");
    finish(3000);
    figure = $sformatf("%0d stimuli, every record checked field by field", el_steps);
  endtask

  // ==========================================================================
  // errlog_write_lost_merge
  // ==========================================================================

  // Seventeen lines of slice 2 are lost one after the other, each record
  // placed before the next write. The first sixteen fill the lost-line
  // table, so only the seventeenth finds it full and has bit 4 set.
  task errlog_write_lost_merge();
    localparam int Lines = 17;
    longint unsigned l[$];
    el_record_t      r[$];

    slice_lines(2, 64'h6_D000, Lines, l);
    bring_up();
    el_start(el_none);
    env.agent[1].max_outstanding = 32;
    foreach (l[k]) env.agent[1].store(l[k]);
    wait_idle(1, 5000);
    foreach (l[k]) env.agent[1].evict(l[k]);
    wait_idle(1, 5000);

    foreach (l[k]) begin
      env.mem[2].bresp_forced = '{2'b10, 2'b10};
      el_flush_line(2, l[k]);
      r.delete();
      r.push_back(el_rec(ERR_AXI_WRITE, -1, 2, l[k] << 6, 16'h0002));
      r.push_back(el_rec(ERR_AXI_WRITE_LOST, -1, 2, l[k] << 6, k == Lines - 1 ? 16'h0012 : 16'h0002));
      el_step($sformatf("lost line %0d of %0d", k + 1, Lines), r, ERR_AXI_WRITE, 1);
    end
    finish(3000);
    figure = $sformatf("%0d lines lost, every record checked field by field", Lines);
  endtask
