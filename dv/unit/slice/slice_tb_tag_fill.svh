// ============================================================================
// slice_tb_tag_fill.svh : fills and parks in a set with an unreadable way
// ============================================================================

  task automatic run_tag_fill(output bit found);
    found = 1;
    case (test_name)
      "slice_fill_tag_double":     run_fill_tag_double();
      "slice_fill_tag_double_dma": run_fill_tag_double_dma();
      "slice_cpl_park_recall":     run_cpl_park_recall();
      "slice_cpl_park_wb":         run_cpl_park_wb();
      "slice_fill_restart_recall": run_fill_restart_recall();
      "slice_fill_tag_double_peer": run_fill_peer_dma("fill_peer", 0);
      "slice_fill_tag_double_peer_poison": run_fill_peer_dma("fill_peer_poison", 1);
      "slice_fill_tag_double_wb_full": run_fill_peer_wb_full();
      default:                     found = 0;
    endcase
  endtask

  // ==========================================================================
  // Fill on an unreadable way
  // ==========================================================================

  // A fill that takes a pipeline slot finds its own directory way unreadable
  // at P, because the way took a double-bit error while the memory read was
  // held. The fill is dropped, the set is recalled by one Inv-Set, and the
  // request runs again after the recall as a new miss. Its second fill is
  // poisoned by the set loss flag, and the requester is answered once. The
  // GetS line is poisoned in memory, so that its first fill takes a slot.
  localparam logic [AddrW-1:0] LineFillAgent = AddrW'({26'd55, 8'd98, 6'd0});
  localparam logic [AddrW-1:0] LineFillDma = AddrW'({26'd59, 8'd100, 6'd0});
  localparam int unsigned FillHold = 20;
  localparam int unsigned FillSlot = 9;
  localparam logic [LineBytes-1:0] FillMask = 64'h00ff_0000_f00f_0ff0;

  // Memory holds every read of the line of the given address back, and the
  // slice answers from the watched line
  task automatic fill_setup(input logic [AddrW-1:0] addr);
    cpl_setup(addr);
    cpl_watch = 1;
  endtask

  // the first read of cpl_line is held in memory while its way is corrupted
  task automatic corrupt_under_fill(input string what, input logic [AddrW-1:0] addr);
    int unsigned waited;
    waited = 0;
    while ((cpl_reads == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (cpl_reads == 0) fail($sformatf("%s: no memory read of the line", what));
    idle(FillHold);
    corrupt_entry(addr, DirEntryW - 2);
    u_mem.read_hold = 1'b0;
  endtask

  // outcome of the recall and the rerun, once the slice is idle again
  task automatic check_fill_outcome(input string what, input int unsigned sets = 1);
    check_recall_done(what, sets);
    if (cpl_reads != 2)
      fail($sformatf("%s: %0d reads of the line, expected 2", what, cpl_reads));
    if (u_mem.write_count(cpl_line) != 0)
      fail($sformatf("%s: %0d writes of the line, expected none", what,
                     u_mem.write_count(cpl_line)));
  endtask

  // A GetS of a line poisoned in memory, whose read is held while its way
  // is corrupted; both reads of the line return the poison of memory
  task automatic poisoned_gets(input string what, output logic [TagIdW-1:0] tid,
                               output longint unsigned accepted);
    read_err_lines[cpl_line]   = 1;
    u_mem.mem_poison[cpl_line] = 1'b1;
    u_mem.read_hold            = 1'b1;
    request(OP_GETS, CplReader, '0, LineFillAgent, tid, accepted);
    corrupt_under_fill(what, LineFillAgent);
  endtask

  task automatic check_poisoned_reads(input string what);
    if (read_err_events != 2)
      fail($sformatf("%s: %0d ERR_AXI_READ events, expected 2", what, read_err_events));
  endtask

  task automatic run_fill_tag_double();
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    fill_setup(LineFillAgent);
    if (slice_of(LineFillAgent) != '0) fail("LineFillAgent maps to another slice");
    poisoned_gets("fill_gets", tid, accepted);

    take_poisoned("fill_gets", CplReader, tid, GRANT_E, seen);
    $display("[%0d] fill_gets: Data(E) poisoned in %0d cycles", cycle, seen - accepted);
    check_fill_outcome("fill_gets");
    check_poisoned_reads("fill_gets");
  endtask

  // The same for a coherent byte-masked DMA write, whose first fill merges
  // under its bytes. The write is acknowledged once, poisoned, and the line
  // it leaves in the LLC is poisoned.
  task automatic run_fill_tag_double_dma();
    logic            [ LineW-1:0] data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    dma_rsp_on = 1;
    fill_setup(LineFillDma);
    u_mem.read_hold = 1'b1;
    data            = agent_line(cpl_line, 41) ^ {LineW / 32{32'h0f0f_f0f0}};
    if (slice_of(LineFillDma) != '0) fail("LineFillDma maps to another slice");
    dma_send(dma_line(1'b1, 1, FillSlot, '0, cpl_line, FillMask, data));
    corrupt_under_fill("fill_dma", LineFillDma);

    check_dma_rsp("fill_dma", 1'b1, 1'b1, 1, FillSlot);
    check_fill_outcome("fill_dma");
    if (dma_rsp_q.size() != 0) fail($sformatf("fill_dma: %0d more DMA acks", dma_rsp_q.size()));

    // the line stays poisoned in the LLC
    request(OP_GETS, CplReader, '0, LineFillDma, tid, accepted);
    take_poisoned("fill_dma_read", CplReader, tid, GRANT_E, seen);
    idle(agent_turn);
  endtask

  // ==========================================================================
  // Parks and restarts in a set with an unreadable way
  // ==========================================================================

  // completions parked and fills restarted at P in a set with an unreadable way
  int unsigned park_recall_full;
  int unsigned park_wb_full;
  int unsigned fill_restart_full;
  int unsigned fill_drop_wb_full;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pipe_p.fire && u_dut.u_pipe_p.p_tag_double) begin
      if ((u_dut.u_pipe_p.p_op.kind == OPK_COMPLETE) &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_PARK_RES)) begin
        if (u_dut.u_pipe_p.pout.trk_resource == RES_VICTIM_TRK) park_recall_full++;
        if (u_dut.u_pipe_p.pout.trk_resource == RES_WB_ENTRY) park_wb_full++;
      end
      if ((u_dut.u_pipe_p.p_op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG}) &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_RESTART) && !u_dut.u_pipe_p.recall_ready) begin
        fill_restart_full++;
      end
      // a fill on a readable way dropped for want of a writeback entry
      if ((u_dut.u_pipe_p.p_op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG}) &&
          u_dut.u_pipe_p.hit && !u_dut.u_pipe_p.pin.wb_avail &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_RESTART) && !u_dut.u_pipe_p.pout.array_write &&
          !u_dut.u_pipe_p.pout.dir_write) begin
        fill_drop_wb_full++;
      end
    end
  end

  task automatic wait_count(input string what, ref int unsigned count);
    int unsigned waited;
    waited = 0;
    while ((count == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (count == 0) fail($sformatf("%s: never seen", what));
    else $display("[%0d] %s seen %0d times", cycle, what, count);
  endtask

  // the first line of this slice in a set, from a tag on
  function automatic logic [AddrW-1:0] own_line(int unsigned tag, int unsigned set);
    logic [AddrW-1:0] addr;
    for (int unsigned t = tag; t < tag + 64; t++) begin
      addr = AddrW'({26'(t), 8'(set), 6'd0});
      if (slice_of(addr) == '0) return addr;
    end
    return '0;
  endfunction

  // Four sets, as many as the recall queue holds, each keep a GetS waiting
  // on the held answer of an M owner and take a double-bit error in a clean
  // V way. A GetS to that way asks for the recall of its set, which then
  // waits in the queue while its set is busy.
  localparam int unsigned QueueSets = 4;
  localparam int unsigned QueueFirstSet = 100;
  localparam int unsigned QueueOwner = 7;
  localparam int unsigned QueueReader = 8;
  localparam int unsigned QueueProbe = 9;

  logic [AddrW-1:0]  queue_line     [QueueSets];
  logic [AddrW-1:0]  queue_peer     [QueueSets];
  logic [TagIdW-1:0] queue_read_tid [QueueSets];
  logic [TagIdW-1:0] queue_probe_tid[QueueSets];

  task automatic fill_recall_queue(input string what);
    int unsigned     latency;
    longint unsigned accepted;
    cpl_other_sets = 1;
    for (int unsigned i = 0; i < QueueSets; i++) begin
      queue_line[i] = own_line(60, QueueFirstSet + i);
      queue_peer[i] = own_line(int'(queue_line[i][AddrW-1:14]) + 1, QueueFirstSet + i);
      fill_clean({what, "_peer"}, QueueProbe, '0, queue_peer[i]);
      get({what, "_owner_getm"}, QueueOwner, OP_GETM, '0, queue_line[i], GRANT_M, latency);
    end
    hold_all[QueueOwner] = 1;
    for (int unsigned i = 0; i < QueueSets; i++) begin
      request(OP_GETS, QueueReader, '0, queue_line[i], queue_read_tid[i], accepted);
      wait_held(QueueOwner, i + 1, {what, "_fwd"});
      corrupt_entry(queue_peer[i], DirEntryW - 2);
      request(OP_GETS, QueueProbe, '0, queue_peer[i], queue_probe_tid[i], accepted);
    end
    idle(20);
    if (!u_dut.u_pipe_p.recall_ready) $display("[%0d] %s: recall queue full", cycle, what);
    else fail($sformatf("%s: the recall queue still takes sets", what));
  endtask

  // The owner answers, the four sets complete and are recalled. Each reader
  // gets the owner's clean data, and each GetS of a recalled way runs again
  // as a miss filled poisoned, because its set is marked lost.
  task automatic drain_recall_queue(input string what);
    longint unsigned seen;
    release_hold(QueueOwner);
    for (int unsigned i = 0; i < QueueSets; i++) begin
      take_data({what, "_queue_gets"}, QueueReader, queue_read_tid[i], queue_line[i], GRANT_S,
                seen);
      take_poisoned({what, "_queue_probe"}, QueueProbe, queue_probe_tid[i], GRANT_E, seen);
    end
  endtask

  // A completion whose own way is unreadable finds the recall queue full and
  // parks, then writes the owner's Data to memory and runs again once a
  // recall of the queue has finished.
  task automatic run_cpl_park_recall();
    logic            [ LineW-1:0] owner_data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    cpl_setup(LineCplAgent);
    owner_data = agent_line(cpl_line, 42);
    fill_recall_queue("park_recall");
    gets_behind_owner("park_recall", owner_data, LineCplAgent, tid, accepted);
    wait_count("park_recall: completion parked on the full recall queue", park_recall_full);
    idle(50);
    if (u_mem.write_count(cpl_line) != 0) fail("park_recall: line written while parked");

    drain_recall_queue("park_recall");
    take_poisoned("park_recall_gets", CplReader, tid, GRANT_E, seen);
    check_cpl_outcome("park_recall", owner_data, 1, QueueSets + 1);
  endtask

  // Every line after the first evicts the one before from the one-way
  // partition, dirty, and the writes of the victims are held, so all 48
  // writeback entries stay taken until write_hold is cleared.
  localparam int unsigned WbFillSet = 106;
  localparam int unsigned WbFillAgent = 10;

  logic [AddrW-1:0] wb_fill_lines[NumWbEntries + 1];

  task automatic hold_wb_entries(input string what);
    int unsigned latency;
    u_mem.write_hold = 1'b1;
    for (int unsigned i = 0; i <= NumWbEntries; i++) begin
      wb_fill_lines[i] = own_line(i == 0 ? 200 : int'(wb_fill_lines[i-1][AddrW-1:14]) + 1,
                                  WbFillSet);
      get({what, "_fill_getm"}, WbFillAgent, OP_GETM, 3'd1, wb_fill_lines[i], GRANT_M, latency);
      put_m({what, "_fill_putm"}, WbFillAgent, 3'd1, wb_fill_lines[i], 50 + i);
    end
    idle(20);
    if (wb_live != (WbIdW + 1)'(NumWbEntries))
      fail($sformatf("%s: %0d writeback entries live, expected %0d", what, wb_live,
                     NumWbEntries));
  endtask

  task automatic check_wb_entries_written(input string what);
    for (int unsigned i = 0; i < NumWbEntries; i++) begin
      check_written({what, "_evicted"}, line_of(wb_fill_lines[i]), expected(wb_fill_lines[i]));
    end
  endtask

  // The same completion finds every writeback entry taken by dirty victims
  // whose writes wait for their B response, and parks until one is freed.
  task automatic run_cpl_park_wb();
    logic            [ LineW-1:0] owner_data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    cpl_setup(LineCplAgent);
    owner_data = agent_line(cpl_line, 43);
    hold_wb_entries("park_wb");

    gets_behind_owner("park_wb", owner_data, LineCplAgent, tid, accepted);
    wait_count("park_wb: completion parked without a writeback entry", park_wb_full);
    idle(50);
    u_mem.write_hold = 1'b0;

    take_poisoned("park_wb_gets", CplReader, tid, GRANT_E, seen);
    check_cpl_outcome("park_wb", owner_data);
    check_wb_entries_written("park_wb");
  endtask

  // A GetS whose poisoned fill meets its own way made unreadable while the
  // read was held finds the recall queue full. The fill restarts the request
  // at once, which waits for room in the queue and then for the recall, and
  // is answered once from its second read.
  task automatic run_fill_restart_recall();
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    fill_setup(LineFillAgent);
    fill_recall_queue("fill_restart");
    poisoned_gets("fill_restart", tid, accepted);
    wait_count("fill_restart: fill restarted on the full recall queue", fill_restart_full);
    idle(50);

    drain_recall_queue("fill_restart");
    take_poisoned("fill_restart_gets", CplReader, tid, GRANT_E, seen);
    check_fill_outcome("fill_restart", QueueSets + 1);
    check_poisoned_reads("fill_restart");
  endtask

  // ==========================================================================
  // Fill on a readable way of a set with an unreadable way
  // ==========================================================================

  // A byte-masked DMA write misses, and while its memory read is held a
  // clean V line of the set takes a double-bit error. The fill merges the
  // DMA bytes in the readable way and completes, but the set keeps the copy
  // that the miss allocated until the recall. A GetS of a third line of the
  // set then waits for the recall and is filled poisoned. Memory must end
  // with the merged line as the completion left it: clean, or poisoned when
  // memory returned the line with ruser, so that a read after LOSS_CLEAR
  // returns the DMA bytes, or poison.
  localparam int unsigned PeerSet = 112;
  localparam int unsigned PeerSlot = 13;
  localparam int unsigned PeerHolder = 4;
  localparam int unsigned PeerReader = 3;
  localparam int unsigned PeerRereader = 6;

  task automatic run_fill_peer_dma(input string what, input bit poisoned);
    logic            [ AddrW-1:0] addr;
    logic            [ AddrW-1:0] peer;
    logic            [ AddrW-1:0] third;
    logic            [ LineW-1:0] data;
    logic            [ LineW-1:0] merged;
    dma_line_rsp_t                ack;
    bit                           got;
    int unsigned                  latency;
    int unsigned                  waited;
    string                        kept;
    addr  = own_line(80, PeerSet);
    peer  = own_line(int'(addr[AddrW-1:14]) + 1, PeerSet);
    third = own_line(int'(peer[AddrW-1:14]) + 1, PeerSet);
    dma_rsp_on = 1;
    fill_clean({what, "_peer"}, PeerHolder, '0, peer);

    fill_setup(addr);
    if (poisoned) begin
      read_err_lines[cpl_line]   = 1;
      u_mem.mem_poison[cpl_line] = 1'b1;
    end
    u_mem.read_hold = 1'b1;
    data            = agent_line(cpl_line, 46) ^ {LineW / 32{32'h0f0f_f0f0}};
    merged          = merge_bytes(expected(addr), data, FillMask);
    dma_send(dma_line(1'b1, 1, PeerSlot, '0, cpl_line, FillMask, data));
    waited = 0;
    while ((cpl_reads == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (cpl_reads == 0) fail($sformatf("%s: no memory read of the line", what));
    idle(FillHold);
    corrupt_entry(peer, DirEntryW - 2);
    u_mem.read_hold = 1'b0;

    // the write is acknowledged once, poisoned if its fill was
    next_dma_rsp(what, ack, got);
    $display("[%0d] %s: DMA ack poison %0d", cycle, what, ack.poison);
    if (got && (!ack.write || ack.error || (ack.port != 2'd1) ||
                (ack.slot != DmaSlotW'(PeerSlot))))
      fail($sformatf("%s: DMA ack write %0d error %0d port %0d slot %0d", what, ack.write,
                     ack.error, ack.port, ack.slot));
    if (got && poisoned && !ack.poison)
      fail($sformatf("%s: DMA ack of a poisoned fill clean", what));

    // a miss in the set waits for the recall and is filled poisoned
    get({what, "_third"}, PeerReader, OP_GETS, '0, third, GRANT_E, latency, 1);
    check_recall_done(what);
    if (u_mem.peek(cpl_line) == merged) kept = "the merged line";
    else if (u_mem.peek(cpl_line) == '0) kept = "zeros";
    else kept = "other data";
    $display("[%0d] %s: line written %0d times, memory holds %s, poison %0d", cycle, what,
             u_mem.write_count(cpl_line), kept, u_mem.peek_poison(cpl_line));
    if (poisoned) check_written_poisoned(what, cpl_line);
    else check_written(what, cpl_line, merged);
    if (u_mem.write_count(line_of(peer)) != 0)
      fail($sformatf("%s: %0d writes of the clean line", what, u_mem.write_count(line_of(peer))));

    // once the set loss flag is cleared, the line comes from memory
    maint_command({what, "_loss_clear"}, MNT_LOSS_CLEAR, addr, addr);
    expect_line[cpl_line] = merged;
    get({what, "_reread"}, PeerRereader, OP_GETS, '0, addr, GRANT_E, latency, poisoned);
    if (dma_rsp_q.size() != 0) fail($sformatf("%s: %0d more DMA acks", what, dma_rsp_q.size()));
  endtask

  // The same byte-masked DMA write, while 48 dirty victims of another set
  // hold every writeback entry. The fill cannot write its dirty merge to
  // memory, so it is dropped and the write runs again after the recall,
  // which waits for 16 free entries. The rerun misses, its fill is poisoned
  // by the set loss flag, and the write is acknowledged once, poisoned. The
  // line stays in the LLC dirty and poisoned, so its flush writes it to
  // memory with wuser.
  task automatic run_fill_peer_wb_full();
    string                        what;
    logic            [ AddrW-1:0] addr;
    logic            [ AddrW-1:0] peer;
    logic            [ LineW-1:0] data;
    dma_line_rsp_t                ack;
    bit                           got;
    int unsigned                  latency;
    int unsigned                  waited;
    what  = "fill_wb_full";
    addr  = own_line(80, PeerSet);
    peer  = own_line(int'(addr[AddrW-1:14]) + 1, PeerSet);
    dma_rsp_on = 1;
    fill_clean({what, "_peer"}, PeerHolder, '0, peer);
    hold_wb_entries(what);

    // the fill arrives while every writeback entry is taken
    fill_setup(addr);
    u_mem.read_hold = 1'b1;
    data            = agent_line(cpl_line, 47) ^ {LineW / 32{32'h0f0f_f0f0}};
    dma_send(dma_line(1'b1, 1, PeerSlot, '0, cpl_line, FillMask, data));
    waited = 0;
    while ((cpl_reads == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (cpl_reads == 0) fail($sformatf("%s: no memory read of the line", what));
    idle(FillHold);
    corrupt_entry(peer, DirEntryW - 2);
    u_mem.read_hold = 1'b0;
    wait_count({what, ": fill dropped without a writeback entry"}, fill_drop_wb_full);

    // nothing is answered, written or broadcast while the entries are held
    idle(50);
    if (dma_rsp_q.size() != 0) fail($sformatf("%s: DMA ack before the recall", what));
    if (cpl_inv_sets != 0) fail($sformatf("%s: Inv-Set sent without 16 free entries", what));
    if (u_mem.write_count(cpl_line) != 0) fail($sformatf("%s: line written while dropped", what));
    if (cpl_reads != 1) fail($sformatf("%s: %0d reads before the recall, expected 1", what,
                                       cpl_reads));
    u_mem.write_hold = 1'b0;

    // the rerun is acknowledged once, poisoned by the set loss flag
    next_dma_rsp(what, ack, got);
    $display("[%0d] %s: DMA ack poison %0d", cycle, what, ack.poison);
    if (got && (!ack.write || ack.error || !ack.poison || (ack.port != 2'd1) ||
                (ack.slot != DmaSlotW'(PeerSlot))))
      fail($sformatf("%s: DMA ack write %0d error %0d poison %0d port %0d slot %0d", what,
                     ack.write, ack.error, ack.poison, ack.port, ack.slot));
    check_recall_done(what);
    if (fill_drop_wb_full != 1)
      fail($sformatf("%s: fill dropped %0d times, expected once", what, fill_drop_wb_full));
    if (cpl_reads != 2) fail($sformatf("%s: %0d reads of the line, expected 2", what, cpl_reads));
    if (u_mem.write_count(cpl_line) != 0)
      fail($sformatf("%s: %0d writes of the line before its flush", what,
                     u_mem.write_count(cpl_line)));
    if (u_mem.write_count(line_of(peer)) != 0)
      fail($sformatf("%s: %0d writes of the clean line", what, u_mem.write_count(line_of(peer))));
    check_wb_entries_written(what);

    // the LLC copy is poisoned and dirty
    get({what, "_read"}, PeerReader, OP_GETS, '0, addr, GRANT_E, latency, 1);
    put_s({what, "_puts"}, PeerReader, addr);
    flush_range({what, "_flush"}, addr, addr);
    idle(50);
    check_written_poisoned({what, "_flush"}, cpl_line);
    if (dma_rsp_q.size() != 0) fail($sformatf("%s: %0d more DMA acks", what, dma_rsp_q.size()));
  endtask
