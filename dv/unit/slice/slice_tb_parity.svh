// ============================================================================
// slice_tb_parity.svh : parity errors in the line buffer
// ============================================================================

  task automatic run_parity(output bit found);
    found = 1;
    case (test_name)
      "slice_buf_parity_poison": run_buf_parity_poison(1);
      // DMA port 3 has source 15, the value that home ops carry as no source
      "slice_buf_parity_port3":  run_buf_parity_poison(3);
      "slice_lb_owner_parity":   run_lb_owner_parity();
      "slice_lb_victim_parity":  run_lb_victim_parity();
      "slice_buf_parity_patch":  run_buf_parity_patch();
      default:                   found = 0;
    endcase
  endtask

  // ==========================================================================
  // DMA write groups that fail parity
  // ==========================================================================

  // array writes of the set of buf_err_line, and how many were poisoned
  int unsigned buf_line_writes;
  int unsigned buf_line_poisoned;

  // The array takes its controls a cycle ahead of the write data, so the
  // poison flag is read in the cycle after the controls.
  bit buf_line_write_next;

  always @(posedge clk) begin
    if (rst_n && buf_line_write_next) begin
      buf_line_writes++;
      if (u_dut.u_data_if.pipe_wpoison) buf_line_poisoned++;
    end
    buf_line_write_next = rst_n && u_dut.u_data_if.pipe_valid && u_dut.u_data_if.pipe_write &&
                          (u_dut.u_data_if.pipe_set[7:0] == buf_err_line[7:0]);
  end

  // A masked DMA write misses on a line whose memory read is clean, but one
  // whole group of the write fails parity in the line buffer. One
  // ERR_BUF_PARITY is expected.
  localparam logic [AddrW-1:0] LineBufParity = AddrW'({26'd51, 8'd92, 6'd0});
  localparam logic [AddrW-1:0] LineBufParityOther = AddrW'({26'd52, 8'd92, 6'd0});

  task automatic buf_parity_write();
    dma_line_t     msg;
    dma_line_rsp_t rsp;
    bit            got;
    buf_err_line  = line_of(LineBufParity);
    msg           = dma_line(1'b1, buf_err_port, 10, 3'd1, buf_err_line, 64'h0000_0000_0000_0ff0,
                             agent_line(buf_err_line, 10));
    msg.parity[2] = !msg.parity[2];
    dma_send(msg);
    next_dma_rsp("buf_parity", rsp, got);
    idle(20);
    $display("[%0d] buf_parity: %0d array writes of set %0d, %0d poisoned, %0d parity events",
             cycle, buf_line_writes, buf_err_line[7:0], buf_line_poisoned, buf_err_events);
    if (buf_err_events != 1)
      fail($sformatf("buf_parity: %0d ERR_BUF_PARITY events, expected 1", buf_err_events));
  endtask

  // The line is then read back and evicted. Both must carry the poison.
  task automatic run_buf_parity_poison(input int unsigned port);
    int unsigned latency;
    dma_rsp_on      = 1;
    buf_err_on      = 1;
    buf_err_port_on = 1;
    buf_err_port    = port;
    buf_parity_write();
    get("buf_parity_read", 0, OP_GETS, 3'd1, LineBufParity, GRANT_E, latency, 1);
    put_s("buf_parity_puts", 0, LineBufParity);
    get("buf_parity_evict", 1, OP_GETS, 3'd1, LineBufParityOther, GRANT_E, latency);
    wait_mem_write(line_of(LineBufParity));
    check_written_poisoned("buf_parity_evict", line_of(LineBufParity));
  endtask

  // ==========================================================================
  // Line buffer rows written whole by owner Data
  // ==========================================================================

  // One data bit of the tracker's line buffer row is inverted in the RAM
  // model in the cycle after owner Data for lb_flip_line is written there,
  // before the completion reads the row.
  logic [LineAddrW-1:0] lb_flip_line;
  bit                   lb_flip_armed;
  int unsigned          lb_flips;
  bit                   lb_flip_due;
  logic [     TrkW-1:0] lb_flip_trk;

  localparam int unsigned LbFlipBit = 9 * 5 + 2;

  always @(posedge clk) begin
    if (rst_n && lb_flip_armed && u_dut.u_trk_file.lb_wr_valid && u_dut.u_trk_file.rsp_data &&
        (u_dut.u_trk_file.line[u_dut.u_trk_file.lb_wr_id] == lb_flip_line)) begin
      lb_flip_trk   = u_dut.u_trk_file.lb_wr_id;
      lb_flip_due   = 1;
      lb_flip_armed = 0;
    end
  end

  always @(negedge clk) begin
    if (lb_flip_due) begin
      lb_flip_due = 0;
`ifdef EYD_ASAP7_MACROS
      fail("the line buffer of the macro build has no model to corrupt");
`else
      u_dut.u_trk_file.u_line_buf.u_ram.g_model.mem[lb_flip_trk][LbFlipBit] =
          !u_dut.u_trk_file.u_line_buf.u_ram.g_model.mem[lb_flip_trk][LbFlipBit];
`endif
      lb_flips++;
      $display("[%0d] line buffer row of tracker %0d: bit %0d inverted", cycle, lb_flip_trk,
               LbFlipBit);
    end
  end

  // An owner holds the line in M with dirty data, and the next owner Data
  // of the line has one bit inverted in the line buffer
  task automatic lb_flip_setup(input string what, input logic [AddrW-1:0] addr,
                               input logic [PartW-1:0] part, input int unsigned stamp);
    int unsigned latency;
    auto_copy    = 1;
    buf_err_on   = 1;
    buf_err_line = line_of(addr);
    lb_flip_line = line_of(addr);
    get({what, "_getm"}, 2, OP_GETM, part, addr, GRANT_M, latency);
    agent_writes(2, lb_flip_line, agent_line(lb_flip_line, stamp));
    lb_flip_armed = 1;
  endtask

  task automatic check_lb_flip(input string what);
    if (lb_flips != 1) fail($sformatf("%s: %0d line buffer bits inverted, expected 1", what,
                                      lb_flips));
    if (buf_err_events != 1)
      fail($sformatf("%s: %0d ERR_BUF_PARITY events, expected 1", what, buf_err_events));
  endtask

  // Agent 2 holds the line in M with its own dirty data. A GetS from agent
  // 1 gets that data through the line buffer, where one bit flips. The
  // reader, and a later reader of the LLC copy, must see the line poisoned.
  localparam logic [AddrW-1:0] LineLbOwner = AddrW'({26'd56, 8'd100, 6'd0});

  task automatic run_lb_owner_parity();
    int unsigned latency;
    lb_flip_setup("lb_owner", LineLbOwner, '0, 42);
    get("lb_owner_gets", 1, OP_GETS, '0, LineLbOwner, GRANT_S, latency, 1);
    get("lb_owner_reread", 3, OP_GETS, '0, LineLbOwner, GRANT_S, latency, 1);
    idle(20);
    check_lb_flip("lb_owner");
  endtask

  // Agent 2 holds a line of the one-way partition in M with dirty data. A
  // miss of agent 1 in that partition evicts it, and the victim tracker's
  // recall gets the owner's data, in whose line buffer row one bit flips.
  // Memory must be written once, poisoned.
  localparam logic [AddrW-1:0] LineLbVictim = AddrW'({26'd57, 8'd102, 6'd0});
  localparam logic [AddrW-1:0] LineLbVictimOther = AddrW'({26'd58, 8'd102, 6'd0});

  task automatic run_lb_victim_parity();
    int unsigned latency;
    lb_flip_setup("lb_victim", LineLbVictim, 3'd1, 43);
    get("lb_victim_miss", 1, OP_GETS, 3'd1, LineLbVictimOther, GRANT_E, latency);
    wait_mem_write(lb_flip_line);
    idle(20);
    check_written_poisoned("lb_victim", lb_flip_line);
    check_lb_flip("lb_victim");
  endtask

  // ==========================================================================
  // Poison found in W while an op of the same set is in P
  // ==========================================================================

  // Cycles in which W finds a line buffer or fill buffer error on a set
  // write while an op of the same set leaves P with a set write of its own
  // that keeps the poisoned way.
  bit          patch_watch;
  int unsigned patch_meets;

  always @(posedge clk) begin
    if (rst_n && patch_watch && u_dut.p_valid && u_dut.pipe_adv && u_dut.u_pipe_p.w_patch &&
        u_dut.u_pipe_p.tag_write && !u_dut.u_pipe_p.pout.set_invalidate &&
        !(u_dut.u_pipe_p.pout.dir_write &&
          (u_dut.u_pipe_p.pout.dir_way == u_dut.u_pipe_p.w_ctl.way))) begin
      patch_meets++;
      $display("[%0d] W poisons way %0d of set %0d while op %h of line %h leaves P", cycle,
               u_dut.u_pipe_p.w_ctl.way, u_dut.p_set, u_dut.p_op.opcode, u_dut.p_op.line);
    end
  end

  localparam int unsigned PatchRounds      = 8;
  localparam int          PatchFirstOffset = -2;

  function automatic logic [AddrW-1:0] patch_line(int unsigned tag, int unsigned round);
    return AddrW'({26'(tag), 8'(120 + round), 6'd0});
  endfunction

  // A full-line DMA write from port 1 misses into way 0 of partition 1, with
  // one group failing parity in the line buffer, and a GetS of agent 1 to
  // another line of the set enters A offset cycles after it (before it if
  // negative). The write ack must carry poison, a GetS of agent 0 must get
  // the line poisoned, and its eviction must write it to memory poisoned.
  task automatic patch_round(input int unsigned round, input int offset, output int unsigned meets);
    logic            [    AddrW-1:0] dma_addr;
    logic            [    AddrW-1:0] peer_addr;
    logic            [    AddrW-1:0] evict_addr;
    logic            [   TagIdW-1:0] tid;
    dma_line_t                       msg;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    int unsigned                     latency;
    int unsigned                     meets_before;
    int unsigned                     events_before;
    string                           name;

    dma_addr      = patch_line(60, round);
    peer_addr     = patch_line(61, round);
    evict_addr    = patch_line(62, round);
    name          = $sformatf("buf_parity_patch[%0d] offset %0d", round, offset);
    meets_before  = patch_meets;
    events_before = buf_err_events;

    buf_err_line  = line_of(dma_addr);
    msg           = dma_line(1'b1, 1, 20 + round, 3'd1, line_of(dma_addr), '1,
                             agent_line(line_of(dma_addr), 60 + round));
    msg.parity[5] = !msg.parity[5];

    fork
      begin
        if (offset < 0) idle(-offset);
        dma_send(msg);
      end
      begin
        if (offset > 0) idle(offset);
        request(OP_GETS, 1, '0, peer_addr, tid, accepted);
      end
    join

    check_dma_rsp({name, " ack"}, 1'b1, 1'b1, 1, 20 + round);
    take_data({name, " peer"}, 1, tid, peer_addr, GRANT_E, seen);
    idle(agent_turn);
    meets = patch_meets - meets_before;

    get({name, " read"}, 0, OP_GETS, 3'd1, dma_addr, GRANT_E, latency, 1);
    put_s({name, " puts"}, 0, dma_addr);
    get({name, " evict"}, 2, OP_GETS, 3'd1, evict_addr, GRANT_E, latency);
    wait_mem_write(line_of(dma_addr));
    check_written_poisoned({name, " evict"}, line_of(dma_addr));

    idle(10);
    if (buf_err_events != events_before + 1)
      fail($sformatf("%s: %0d ERR_BUF_PARITY events, expected 1", name,
                     buf_err_events - events_before));
    $display("[%0d] %s: %0d cycles with the poison patched into P", cycle, name, meets);
  endtask

  task automatic run_buf_parity_patch();
    int unsigned meets;
    int unsigned rounds_met;
    dma_rsp_on      = 1;
    buf_err_on      = 1;
    buf_err_port_on = 1;
    buf_err_port    = 1;
    auto_copy       = 1;
    patch_watch     = 1;
    patch_meets     = 0;
    rounds_met      = 0;
    for (int unsigned round = 0; round < PatchRounds; round++) begin
      patch_round(round, PatchFirstOffset + int'(round), meets);
      if (meets != 0) rounds_met++;
    end
    $display("buf_parity_patch: %0d of %0d rounds patched the set copy in P", rounds_met,
             PatchRounds);
    if (patch_meets == 0) fail("buf_parity_patch: no set write in P took poison found in W");
  endtask
