// ============================================================================
// slice_tb_tag.svh : set recalls and completions on an unreadable way
// ============================================================================

  task automatic run_tag(output bit found);
    found = 1;
    case (test_name)
      "slice_set_recall_data":       run_set_recall_data();
      "slice_set_recall_foreign":    run_set_recall_foreign();
      "slice_proto_err_port3":       run_proto_err_port3();
      "slice_cpl_tag_double":        run_cpl_tag_double();
      "slice_cpl_tag_double_peer":   run_cpl_tag_double_peer();
      "slice_lost_tag_double_peer":  run_lost_tag_double_peer();
      "slice_flush_tag_double":      run_flush_tag_double();
      "slice_merge_tag_double_peer": run_merge_tag_double_peer();
      default:                       found = 0;
    endcase
  endtask

  // ==========================================================================
  // Tag RAM rows
  // ==========================================================================

`ifdef EYD_ASAP7_MACROS
  // The macro build tiles the tag RAM from register file macros of 128
  // words by 64 bits, a row of them side by side for each 128 sets. Each
  // macro reads or flips its word through its own hook.
  localparam int unsigned TagRowBits = NumWays * DirCodeW;
  localparam int unsigned TagMacroCols = (TagRowBits + 63) / 64;
  localparam int unsigned TagMacroRows = (Sets + 127) / 128;

  logic [63:0] tag_macro_word[TagMacroCols];
  logic [63:0] tag_macro_bits[TagMacroCols];
  logic [SetW-1:0] tag_macro_set;
  event tag_macro_peek;
  event tag_macro_flip;

  for (genvar r = 0; r < TagMacroRows; r++) begin : g_tag_row
    for (genvar c = 0; c < TagMacroCols; c++) begin : g_tag_col
      always @(tag_macro_peek) begin
        if (int'(tag_macro_set) / 128 == r) begin
          tag_macro_word[c] =
              u_dut.u_tag_pipe.u_tag_ram.u_ram.g_macro.g_row[r].g_col[c].u_macro.peek(
              tag_macro_set[6:0]);
        end
      end
      always @(tag_macro_flip) begin
        if (int'(tag_macro_set) / 128 == r) begin
          u_dut.u_tag_pipe.u_tag_ram.u_ram.g_macro.g_row[r].g_col[c].u_macro.flip(
              tag_macro_set[6:0], tag_macro_bits[c]);
        end
      end
    end
  end
`endif

  // one row of the tag RAM, behavioral or macro
  task automatic tag_row_read(input logic [SetW-1:0] set,
                              output logic [NumWays*DirCodeW-1:0] row);
`ifdef EYD_ASAP7_MACROS
    logic [TagMacroCols*64-1:0] wide;
    tag_macro_set = set;
    ->tag_macro_peek;
    #1;
    for (int c = 0; c < TagMacroCols; c++) wide[c*64+:64] = tag_macro_word[c];
    row = wide[NumWays*DirCodeW-1:0];
`else
    row = u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]];
`endif
  endtask

  task automatic tag_row_flip(input logic [SetW-1:0] set, input logic [NumWays*DirCodeW-1:0] bits);
`ifdef EYD_ASAP7_MACROS
    logic [TagMacroCols*64-1:0] wide;
    wide                          = '0;
    wide[NumWays*DirCodeW-1:0]    = bits;
    for (int c = 0; c < TagMacroCols; c++) tag_macro_bits[c] = wide[c*64+:64];
    tag_macro_set = set;
    ->tag_macro_flip;
    #1;
`else
    u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]] =
        u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]] ^ bits;
`endif
  endtask

  // Flips bits first and first + 1 of the directory entry that holds a
  // line, in the tag RAM model, so that its check bits see a double error.
  task automatic corrupt_entry(input logic [AddrW-1:0] addr, input int unsigned first);
    logic       [NumWays*DirCodeW-1:0] row;
    logic       [NumWays*DirCodeW-1:0] bits;
    dir_entry_t                        entry;
    bit                                found;
    @(negedge clk);
    tag_row_read(SetW'(addr[13:6]), row);
    bits  = '0;
    found = 0;
    for (int w = 0; w < NumWays; w++) begin
      entry = row[w*DirCodeW+:DirEntryW];
      if ((entry.state != DIR_I) && (entry.tag == TagW'(addr[AddrW-1:14]))) begin
        bits[w*DirCodeW+first]   = 1'b1;
        bits[w*DirCodeW+first+1] = 1'b1;
        found                    = 1;
      end
    end
    if (!found) fail($sformatf("no directory way holds %h", addr));
    tag_row_flip(SetW'(addr[13:6]), bits);
  endtask

  // ==========================================================================
  // Set recall of an M line
  // ==========================================================================

  // An agent holds a line in M whose directory way then fails with a
  // double-bit error. The set recall gets the line back as Inv-Set data,
  // which must reach memory unpoisoned, once.
  // LineSetData maps to this slice (0) and LineSetForeign, of the same set
  // index, to slice 3.
  localparam logic [AddrW-1:0] LineSetData = AddrW'({26'd51, 8'd90, 6'd0});
  localparam logic [AddrW-1:0] LineSetForeign = AddrW'({26'd48, 8'd90, 6'd0});
  localparam logic [AddrW-1:0] LineSetPeer = AddrW'({26'd49, 8'd90, 6'd0});

  task automatic run_set_recall_data();
    int unsigned          latency;
    logic [LineAddrW-1:0] line;
    logic [    LineW-1:0] data;
    auto_copy  = 1;
    tag_err_on = 1;
    line       = line_of(LineSetData);
    get("set_data_getm", 2, OP_GETM, 3'd0, LineSetData, GRANT_M, latency);

    // agent 2 writes its copy, then the way of the line becomes unreadable
    data = agent_line(line, 33);
    agent_writes(2, line, data);
    corrupt_entry(LineSetData, 0);

    // a miss in the set finds the error, waits for the recall and is then
    // filled poisoned because the set is marked lost
    get("set_data_peer", 1, OP_GETS, 3'd0, LineSetPeer, GRANT_E, latency, 1);
    idle(200);
    if (set_loss_events != 1) fail($sformatf("%0d set loss events", set_loss_events));
    if (tag_double_events == 0) fail("no double-bit tag error logged");
    check_written("set_data", line, data);
    expect_line[line] = data;
  endtask

  // As above, but agent 2 also returns Inv-Set data for a line of the set
  // index that maps to another slice. It is outside the recalled set, so it
  // is dropped and logged, and memory is not written.
  task automatic run_set_recall_foreign();
    foreign_on   = 1;
    foreign_addr = LineSetForeign;
    run_set_recall_data();
    if (slice_of(LineSetForeign) == '0) fail("LineSetForeign maps to this slice");
    if (u_mem.write_count(line_of(LineSetForeign)) != 0)
      fail($sformatf("%0d writes of the other slice's line, expected 0",
                     u_mem.write_count(line_of(LineSetForeign))));
    if (foreign_events != 1)
      fail($sformatf("%0d ERR_UNEXPECTED events for the other slice's line, expected 1",
                     foreign_events));
  endtask

  // ==========================================================================
  // Completion on an unreadable way
  // ==========================================================================

  // An owner holds a line in M with data of its own, and a request waits on
  // the owner's answer. The directory way of the line then takes a
  // double-bit error in its tag, so the completion misses at P. The owner's
  // Data must reach memory once, the set is recalled by one Inv-Set to every
  // agent, and the request runs again after the recall as a miss whose read
  // finds the owner's data in memory. Its fill is poisoned, because the
  // recall leaves the set loss flag set. Port 3 has source 15, the value
  // that home ops carry as no source. LineCplAgent maps to this slice, so
  // the owner's S copy is dropped by the Inv-Set.
  localparam logic [AddrW-1:0] LineProtoErr = AddrW'({26'd53, 8'd94, 6'd0});
  localparam logic [AddrW-1:0] LineCplAgent = AddrW'({26'd53, 8'd96, 6'd0});
  localparam logic [AddrW-1:0] LineCplPeer = AddrW'({26'd54, 8'd96, 6'd0});
  localparam int unsigned ProtoErrSlot = 12;
  localparam int unsigned CplOwner = 2;
  localparam int unsigned CplReader = 1;

  // Inv-Set broadcasts and memory reads of the line once the request is sent
  logic        [LineAddrW-1:0] cpl_line;
  bit                          cpl_watch;
  int unsigned                 cpl_inv_sets;
  int unsigned                 cpl_reads;
  int unsigned                 cpl_read_writes;
  bit                          cpl_other_sets;
  int unsigned                 other_inv_sets;

  always @(posedge clk) begin
    if (rst_n && cpl_watch) begin
      if (fwd_valid && fwd_ready && (fwd_msg.opcode == OP_INV_SET) && cpl_other_sets &&
          (fwd_msg.inv_set[7:0] != cpl_line[7:0])) begin
        other_inv_sets++;
      end else if (fwd_valid && fwd_ready && (fwd_msg.opcode == OP_INV_SET)) begin
        cpl_inv_sets++;
        if ((fwd_msg.dest != ~fence) || (fwd_msg.inv_set[7:0] != cpl_line[7:0]))
          fail($sformatf("Inv-Set to agents %h for set %0d, expected agents %h and set %0d",
                         fwd_msg.dest, fwd_msg.inv_set, ~fence, cpl_line[7:0]));
      end
      if (arvalid && arready && (araddr[AddrW-1:LineOffW] == cpl_line)) begin
        if (cpl_reads == 0) cpl_read_writes = u_mem.write_count(cpl_line);
        cpl_reads++;
      end
    end
  end

  // A test of this group watches the line of the given address
  task automatic cpl_setup(input logic [AddrW-1:0] addr);
    auto_copy  = 1;
    tag_err_on = 1;
    cpl_line   = line_of(addr);
  endtask

  // The recall can still run after the request has its answer, so the
  // slice is let run idle first. Then exactly one recall must have run.
  task automatic check_recall_done(input string what, input int unsigned sets = 1);
    int unsigned waited;
    waited = 0;
    while (((cpl_inv_sets == 0) || (trk_live != '0) || (wb_live != '0)) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    idle(20);
    $display("[%0d] %s: %0d Inv-Set, %0d ERR_TAG_DOUBLE, %0d ERR_SET_LOSS, %0d writes, %0d reads",
             cycle, what, cpl_inv_sets, tag_double_events, set_loss_events,
             u_mem.write_count(cpl_line), cpl_reads);
    if (cpl_inv_sets != 1) fail($sformatf("%s: %0d Inv-Set broadcasts, expected 1", what,
                                          cpl_inv_sets));
    if (tag_double_events == 0) fail($sformatf("%s: no ERR_TAG_DOUBLE", what));
    if (set_loss_events != sets)
      fail($sformatf("%s: %0d ERR_SET_LOSS events, expected %0d", what, set_loss_events, sets));
    if (other_inv_sets != sets - 1)
      fail($sformatf("%s: %0d Inv-Set broadcasts for other sets, expected %0d", what,
                     other_inv_sets, sets - 1));
  endtask

  task automatic check_cpl_outcome(input string what, input logic [LineW-1:0] owner_data,
                                   input int unsigned reads = 1, input int unsigned sets = 1);
    check_recall_done(what, sets);
    check_written(what, cpl_line, owner_data);
    if (cpl_reads != reads)
      fail($sformatf("%s: %0d reads of the line, expected %0d", what, cpl_reads, reads));
    else if ((reads != 0) && (cpl_read_writes != 1))
      fail($sformatf("%s: line read before the owner's data was written", what));
  endtask

  // The owner takes the line in M with the given data and holds its answer
  // to the next forward of the line.
  task automatic owner_holds_m(input string what, input logic [AddrW-1:0] addr,
                               input logic [LineW-1:0] owner_data);
    int unsigned latency;
    get({what, "_getm"}, CplOwner, OP_GETM, '0, addr, GRANT_M, latency);
    agent_writes(CplOwner, cpl_line, owner_data);
    hold_answers(CplOwner, cpl_line);
    cpl_watch = 1;
  endtask

  // The owner takes the line in M and the reader's GetS waits on the
  // owner's held answer, while the entry of bad_line is corrupted. The owner
  // then answers, or is fenced and never answers.
  task automatic gets_behind_owner(input string what, input logic [LineW-1:0] owner_data,
                                   input logic [AddrW-1:0] bad_line,
                                   output logic [TagIdW-1:0] tid,
                                   output longint unsigned accepted,
                                   input bit fence_owner = 0);
    owner_holds_m(what, LineCplAgent, owner_data);
    request(OP_GETS, CplReader, '0, LineCplAgent, tid, accepted);
    wait_held(CplOwner, 1, {what, "_fwd"});
    corrupt_entry(bad_line, DirEntryW - 2);
    if (fence_owner) begin
      drop_held(CplOwner);
      fence[CplOwner] = 1'b1;
    end else begin
      release_hold(CplOwner);
    end
  endtask

  task automatic run_proto_err_port3();
    logic [LineW-1:0] owner_data;
    dma_rsp_on = 1;
    cpl_setup(LineProtoErr);
    owner_data = agent_line(cpl_line, 36);
    owner_holds_m("proto_err", LineProtoErr, owner_data);
    dma_send(dma_line(1'b0, 3, ProtoErrSlot, '0, cpl_line, '1, '0));
    wait_held(CplOwner, 1, "proto_err_fwd");
    corrupt_entry(LineProtoErr, DirEntryW - 2);
    release_hold(CplOwner);

    check_dma_rsp("proto_err", 1'b0, 1'b1, 3, ProtoErrSlot);
    check_cpl_outcome("proto_err", owner_data);
    if (dma_rsp_q.size() != 0)
      fail($sformatf("proto_err: %0d more DMA responses", dma_rsp_q.size()));
  endtask

  // The same with a GetS from an agent, whose Fwd-GetS leaves the owner a
  // clean S copy
  task automatic run_cpl_tag_double();
    logic            [ LineW-1:0] owner_data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    cpl_setup(LineCplAgent);
    owner_data = agent_line(cpl_line, 37);
    if (slice_of(LineCplAgent) != '0) fail("LineCplAgent maps to another slice");
    gets_behind_owner("cpl", owner_data, LineCplAgent, tid, accepted);

    take_poisoned("cpl_gets", CplReader, tid, GRANT_E, seen);
    $display("[%0d] cpl_gets: Data(E) poisoned in %0d cycles", cycle, seen - accepted);
    check_cpl_outcome("cpl_gets", owner_data);
    if (copy[CplOwner].exists(cpl_line)) fail("cpl_gets: the owner kept its copy after the Inv-Set");
  endtask

  // The same GetS, but the way of a clean V line of the set takes the error.
  // The completion still hits and answers with the owner's data, which also
  // goes to memory, because the set keeps its old copy until the recall.
  task automatic run_cpl_tag_double_peer();
    logic            [ LineW-1:0] owner_data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    cpl_setup(LineCplAgent);
    owner_data = agent_line(cpl_line, 39);
    fill_clean("peer", 4, '0, LineCplPeer);
    gets_behind_owner("peer", owner_data, LineCplPeer, tid, accepted);

    wait_rsp(CplReader, tid, rsp, seen);
    check_data("peer_gets_shared", rsp, GRANT_S, owner_data);
    check_cpl_outcome("peer_gets_shared", owner_data, 0);
    if (u_mem.write_count(line_of(LineCplPeer)) != 0)
      fail($sformatf("peer_gets_shared: %0d writes of the clean line",
                     u_mem.write_count(line_of(LineCplPeer))));
    if (copy[CplOwner].exists(cpl_line) || copy[CplReader].exists(cpl_line))
      fail("peer_gets_shared: a copy was kept after the Inv-Set");
  endtask

  // The line is dirty and clean of poison in the LLC when the owner takes
  // it in M and writes it. A GetS then waits on the owner's held answer, a
  // clean V line of the set takes the double-bit error, and the owner is
  // fenced. The completion hits and finds the owner's copy lost, so memory
  // must end with the line poisoned, not with the older LLC copy. A read
  // after LOSS_CLEAR takes the line from memory and must be poisoned. So
  // must a read of a second line that the owner held in M, because the
  // recall finds that copy lost too.
  localparam int unsigned LostWriter = 5;
  localparam int unsigned LostReader = 6;
  localparam logic [AddrW-1:0] LineLostSecond = AddrW'({26'd58, 8'd96, 6'd0});

  task automatic run_lost_tag_double_peer();
    int unsigned                  latency;
    logic            [ LineW-1:0] owner_data;
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    cpl_setup(LineCplAgent);
    read_err_lines[cpl_line]                 = 1;
    read_err_lines[line_of(LineLostSecond)] = 1;
    owner_data = agent_line(cpl_line, 41);
    fill_clean("lost_peer", 4, '0, LineCplPeer);
    get("lost_writer_getm", LostWriter, OP_GETM, '0, LineCplAgent, GRANT_M, latency);
    put_m("lost_writer_putm", LostWriter, '0, LineCplAgent, 40);

    // the owner also holds a second line of the set in M, which the recall
    // finds as a lost copy once the owner is fenced
    get("lost_second_getm", CplOwner, OP_GETM, '0, LineLostSecond, GRANT_M, latency);
    agent_writes(CplOwner, line_of(LineLostSecond), agent_line(line_of(LineLostSecond), 44));

    // the owner is fenced while the GetS waits on its answer
    gets_behind_owner("lost", owner_data, LineCplPeer, tid, accepted, 1);
    copy[CplOwner].delete(cpl_line);
    copy_dirty[CplOwner].delete(cpl_line);
    copy[CplOwner].delete(line_of(LineLostSecond));
    copy_dirty[CplOwner].delete(line_of(LineLostSecond));

    take_poisoned("lost_gets", CplReader, tid, GRANT_S, seen);
    check_recall_done("lost");
    $display("[%0d] lost: memory poison %0d after %0d writes", cycle,
             u_mem.peek_poison(cpl_line), u_mem.write_count(cpl_line));
    if (!u_mem.peek_poison(cpl_line))
      fail("lost: memory holds the line unpoisoned after the recall");
    check_written_poisoned("lost_second", line_of(LineLostSecond));
    if (copy[CplReader].exists(cpl_line)) fail("lost: the reader kept its copy after the Inv-Set");

    // the fill comes from memory once the set loss flag is cleared
    maint_command("lost_loss_clear", MNT_LOSS_CLEAR, LineCplAgent, LineCplAgent);
    get("lost_reread", LostReader, OP_GETS, '0, LineCplAgent, GRANT_E, latency, 1);
    get("lost_second_reread", LostReader, OP_GETS, '0, LineLostSecond, GRANT_E, latency, 1);
    if (read_err_events != 2)
      fail($sformatf("lost: %0d ERR_AXI_READ events for the rereads, expected 2",
                     read_err_events));
  endtask

  // A flush of the line waits on the owner's Fwd-GetM answer. The step is
  // issued again after the recall, finds the line gone and ends the flush
  // without reading memory.
  task automatic run_flush_tag_double();
    logic [LineW-1:0] owner_data;
    cpl_setup(LineCplAgent);
    owner_data = agent_line(cpl_line, 38);
    owner_holds_m("flush_tag", LineCplAgent, owner_data);
    fork
      flush_range("flush_tag", LineCplAgent, LineCplAgent);
      begin
        wait_held(CplOwner, 1, "flush_tag_fwd");
        corrupt_entry(LineCplAgent, DirEntryW - 2);
        release_hold(CplOwner);
      end
    join
    check_cpl_outcome("flush_tag", owner_data, 0);
    if (copy[CplOwner].exists(cpl_line)) fail("flush_tag: the owner kept its copy");
  endtask

  // A coherent byte-masked DMA write to a line two agents share waits on
  // their Inv-Acks while the way of a clean V line of the set takes the
  // error. The completion merges the DMA bytes over the LLC copy, and that
  // merged line must also reach memory once, unpoisoned, because the set
  // keeps its old clean copy until the recall.
  localparam logic [LineBytes-1:0] MergeMask = 64'h0ff0_0000_00ff_f000;
  localparam int unsigned MergeSlot = 11;

  task automatic run_merge_tag_double_peer();
    int unsigned      latency;
    logic [LineW-1:0] data;
    logic [LineW-1:0] merged;
    dma_rsp_on = 1;
    cpl_setup(LineCplAgent);
    fill_clean("merge_peer", 4, '0, LineCplPeer);
    get("merge_gets_owner", 5, OP_GETS, '0, LineCplAgent, GRANT_E, latency);
    get("merge_gets_shared", 6, OP_GETS, '0, LineCplAgent, GRANT_S, latency);

    data   = agent_line(cpl_line, 42) ^ {LineW / 32{32'h0f0f_f0f0}};
    merged = merge_bytes(expected(LineCplAgent), data, MergeMask);
    hold_answers(6, cpl_line);
    cpl_watch = 1;
    dma_send(dma_line(1'b1, 1, MergeSlot, '0, cpl_line, MergeMask, data));
    wait_held(6, 1, "merge_inv");
    corrupt_entry(LineCplPeer, DirEntryW - 2);
    release_hold(6);

    check_dma_rsp("merge_peer", 1'b1, 1'b0, 1, MergeSlot);
    check_cpl_outcome("merge_peer", merged, 0);
    if (u_mem.write_count(line_of(LineCplPeer)) != 0)
      fail($sformatf("merge_peer: %0d writes of the clean line",
                     u_mem.write_count(line_of(LineCplPeer))));
    if (dma_rsp_q.size() != 0) fail($sformatf("merge_peer: %0d more DMA acks", dma_rsp_q.size()));
    expect_line[cpl_line] = merged;
  endtask
