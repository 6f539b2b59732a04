// ============================================================================
// slice_tb_fill.svh : parity errors in the fill buffer
// ============================================================================

  task automatic run_fill(output bit found);
    found = 1;
    case (test_name)
      "slice_fb_late_parity": run_fb_late_parity();
      "slice_fb_late_patch":  run_fb_late_patch();
      default:                found = 0;
    endcase
  endtask

  // ==========================================================================
  // Fill buffer row read again by the pipeline
  // ==========================================================================

  // One data bit of the fill buffer row of a merge fill is inverted in the
  // RAM model in the cycle after dispatch has checked the row at F1, before
  // stage P reads it again.
  localparam logic [AddrW-1:0] LineFbLate = AddrW'({26'd53, 8'd93, 6'd0});
  localparam logic [AddrW-1:0] LineFbLateOther = AddrW'({26'd54, 8'd93, 6'd0});

  // low beat, group 6, outside the bytes of the DMA write
  localparam int unsigned FbLateBit = 200;
  localparam logic [15:0] FbLateSyndrome = 16'h0040;

  logic [LineAddrW-1:0] fb_late_line;
  bit                   fb_late_armed;
  bit                   fb_late_due;
  logic [     TrkW-1:0] fb_late_trk;
  int unsigned          fb_late_flips;
  int unsigned          fb_late_reads;
  logic [         15:0] fb_late_syndromes[$];

  always @(posedge clk) begin
    if (rst_n && fb_late_armed && u_dut.u_axi_master.u_fill.f1_valid &&
        u_dut.u_axi_master.u_fill.f1_is_op &&
        (u_dut.u_axi_master.u_fill.meta_out.line == fb_late_line)) begin
      fb_late_trk   = u_dut.u_axi_master.u_fill.f1_trk;
      fb_late_due   = 1;
      fb_late_armed = 0;
    end
    if (rst_n && (fb_late_flips != 0) && u_dut.u_mem_if.fb_rd_valid &&
        (u_dut.u_mem_if.fb_rd_trk == fb_late_trk)) begin
      fb_late_reads++;
    end
    if (rst_n && err_valid && err_ready && (err_ev.cls == ERR_BUF_PARITY)) begin
      fb_late_syndromes.push_back(err_ev.syndrome);
    end
  end

`ifdef EYD_ASAP7_MACROS
  // one 64-bit column of register file macros per 64 bits of the row
  always @(negedge clk) begin
    if (fb_late_due) begin
      fb_late_due = 0;
      u_dut.u_axi_master.u_fill.u_fb_lo.u_ram.g_macro.g_row[0].g_col[FbLateBit/64].u_macro.flip(
          7'(fb_late_trk), 64'(1) << (FbLateBit % 64));
      fb_late_flips++;
      $display("[%0d] fill buffer row of tracker %0d: bit %0d inverted", cycle, fb_late_trk,
               FbLateBit);
    end
  end
`else
  always @(negedge clk) begin
    if (fb_late_due) begin
      fb_late_due = 0;
      u_dut.u_axi_master.u_fill.u_fb_lo.u_ram.g_model.mem[fb_late_trk][FbLateBit] =
          !u_dut.u_axi_master.u_fill.u_fb_lo.u_ram.g_model.mem[fb_late_trk][FbLateBit];
      fb_late_flips++;
      $display("[%0d] fill buffer row of tracker %0d: bit %0d inverted", cycle, fb_late_trk,
               FbLateBit);
    end
  end
`endif

  // A masked DMA write misses, and its clean fill goes to the pipeline as a
  // merge op. The write ack must carry poison, one ERR_BUF_PARITY must name
  // the DMA port, the line and the group, a later GetS must get the line
  // poisoned, and its eviction must write it once with wuser high.
  task automatic run_fb_late_parity();
    int unsigned latency;
    dma_rsp_on      = 1;
    buf_err_on      = 1;
    buf_err_port_on = 1;
    buf_err_line    = line_of(LineFbLate);
    fb_late_line    = line_of(LineFbLate);
    fb_late_armed   = 1;
    dma_send(dma_line(1'b1, buf_err_port, 11, 3'd1, buf_err_line, 64'h0000_0000_0000_0ff0,
                      agent_line(buf_err_line, 11)));
    check_dma_rsp("fb_late_ack", 1'b1, 1'b1, buf_err_port, 11);
    idle(20);
    $display("[%0d] fb_late: %0d bits inverted, %0d pipeline reads after, %0d parity events",
             cycle, fb_late_flips, fb_late_reads, buf_err_events);
    if (fb_late_flips != 1) fail($sformatf("fb_late: %0d bits inverted, expected 1", fb_late_flips));
    else if (fb_late_reads != 1)
      fail($sformatf("fb_late: %0d pipeline reads of the row after the flip, expected 1",
                     fb_late_reads));
    if (buf_err_events != 1)
      fail($sformatf("fb_late: %0d ERR_BUF_PARITY events, expected 1", buf_err_events));
    else if (fb_late_syndromes[0] != FbLateSyndrome)
      fail($sformatf("fb_late: syndrome %h, expected %h", fb_late_syndromes[0], FbLateSyndrome));

    get("fb_late_read", 0, OP_GETS, 3'd1, LineFbLate, GRANT_E, latency, 1);
    put_s("fb_late_puts", 0, LineFbLate);
    get("fb_late_evict", 1, OP_GETS, 3'd1, LineFbLateOther, GRANT_E, latency);
    wait_mem_write(line_of(LineFbLate));
    check_written_poisoned("fb_late_evict", line_of(LineFbLate));
  endtask

  // ==========================================================================
  // Fill buffer error found in W while an op of the same set is in P
  // ==========================================================================

  localparam int unsigned FbPatchRounds = 6;

  function automatic logic [AddrW-1:0] fb_patch_line(int unsigned tag, int unsigned round);
    return AddrW'({26'(tag), 8'(140 + round), 6'd0});
  endfunction

  // A masked DMA write from port 1 misses into way 0 of partition 1, and a
  // bit of its fill buffer row flips after dispatch. A GetS of agent 1 to
  // another line of the set is sent delay cycles after the dispatch, so that
  // in some round it enters A right behind the merge fill. The write ack must
  // carry poison, a GetS of agent 0 must get the line poisoned, and its
  // eviction must write it to memory poisoned.
  task automatic fb_patch_round(input int unsigned round, input int unsigned delay,
                                output int unsigned meets);
    logic            [    AddrW-1:0] dma_addr;
    logic            [    AddrW-1:0] peer_addr;
    logic            [    AddrW-1:0] evict_addr;
    logic            [   TagIdW-1:0] tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    int unsigned                     latency;
    int unsigned                     waited;
    int unsigned                     flips_before;
    int unsigned                     meets_before;
    int unsigned                     events_before;
    string                           name;

    dma_addr      = fb_patch_line(63, round);
    peer_addr     = fb_patch_line(64, round);
    evict_addr    = fb_patch_line(65, round);
    name          = $sformatf("fb_late_patch[%0d] delay %0d", round, delay);
    flips_before  = fb_late_flips;
    meets_before  = patch_meets;
    events_before = buf_err_events;

    buf_err_line  = line_of(dma_addr);
    fb_late_line  = line_of(dma_addr);
    fb_late_armed = 1;
    dma_send(dma_line(1'b1, 1, 30 + round, 3'd1, line_of(dma_addr), 64'h0000_0000_0000_0ff0,
                      agent_line(line_of(dma_addr), 70 + round)));

    // dispatch of the fill disarms the flip, which is made at the next edge
    waited = 0;
    while (fb_late_armed && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (fb_late_armed) begin
      fail($sformatf("%s: no fill dispatched", name));
      fb_late_armed = 0;
      return;
    end
    idle(delay);
    request(OP_GETS, 1, '0, peer_addr, tid, accepted);

    check_dma_rsp({name, " ack"}, 1'b1, 1'b1, 1, 30 + round);
    take_data({name, " peer"}, 1, tid, peer_addr, GRANT_E, seen);
    idle(agent_turn);
    meets = patch_meets - meets_before;

    get({name, " read"}, 0, OP_GETS, 3'd1, dma_addr, GRANT_E, latency, 1);
    put_s({name, " puts"}, 0, dma_addr);
    get({name, " evict"}, 2, OP_GETS, 3'd1, evict_addr, GRANT_E, latency);
    wait_mem_write(line_of(dma_addr));
    check_written_poisoned({name, " evict"}, line_of(dma_addr));

    idle(10);
    if (fb_late_flips != flips_before + 1)
      fail($sformatf("%s: %0d fill buffer bits inverted, expected 1", name,
                     fb_late_flips - flips_before));
    if (buf_err_events != events_before + 1)
      fail($sformatf("%s: %0d ERR_BUF_PARITY events, expected 1", name,
                     buf_err_events - events_before));
    $display("[%0d] %s: %0d cycles with the poison patched into P", cycle, name, meets);
  endtask

  task automatic run_fb_late_patch();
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
    for (int unsigned round = 0; round < FbPatchRounds; round++) begin
      fb_patch_round(round, round, meets);
      if (meets != 0) rounds_met++;
    end
    $display("fb_late_patch: %0d of %0d rounds patched the set copy in P", rounds_met,
             FbPatchRounds);
    if (patch_meets == 0) fail("fb_late_patch: no set write in P took poison found in W");
  endtask
