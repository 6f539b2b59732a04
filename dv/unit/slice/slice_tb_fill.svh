// ============================================================================
// slice_tb_fill.svh : fill buffer tests of the slice testbench
// ============================================================================

  // ==========================================================================
  // Fill buffer row read again by the pipeline
  // ==========================================================================

  // With +fb_late, one data bit of the fill buffer row of a merge fill is
  // inverted in the RAM model in the cycle after dispatch has checked the
  // row at F1, before stage P reads it again. The run keeps the test name
  // slice_buf_parity_poison, whose DMA response and ERR_BUF_PARITY checks
  // (source, address) it shares.
  localparam logic [AddrW-1:0] LineFbLate = AddrW'({26'd53, 8'd93, 6'd0});
  localparam logic [AddrW-1:0] LineFbLateOther = AddrW'({26'd54, 8'd93, 6'd0});

  // low beat, group 6, outside the bytes of the DMA write
  localparam int unsigned FbLateBit = 200;
  localparam logic [15:0] FbLateSyndrome = 16'h0040;

  bit              fb_late_on;
  bit              fb_late_armed;
  bit              fb_late_due;
  logic [TrkW-1:0] fb_late_trk;
  int unsigned     fb_late_flips;
  int unsigned     fb_late_reads;
  logic [    15:0] fb_late_syndromes[$];

  initial fb_late_on = $test$plusargs("fb_late");

  always @(posedge clk) begin
    if (rst_n && fb_late_armed && u_dut.u_axi_master.f1_valid && u_dut.u_axi_master.f1_is_op &&
        (u_dut.u_axi_master.meta_out.line == line_of(LineFbLate))) begin
      fb_late_trk   = u_dut.u_axi_master.f1_trk;
      fb_late_due   = 1;
      fb_late_armed = 0;
    end
    if (rst_n && (fb_late_flips != 0) && u_dut.u_mem_if.fb_rd_valid &&
        (u_dut.u_mem_if.fb_rd_trk == fb_late_trk)) begin
      fb_late_reads++;
    end
    if (rst_n && fb_late_on && err_valid && err_ready && (err_ev.cls == ERR_BUF_PARITY)) begin
      fb_late_syndromes.push_back(err_ev.syndrome);
    end
  end

`ifdef EYD_ASAP7_MACROS
  // one 64-bit column of register file macros per 64 bits of the row
  always @(negedge clk) begin
    if (fb_late_due) begin
      fb_late_due = 0;
      u_dut.u_axi_master.u_fb_lo.u_ram.g_macro.g_row[0].g_col[FbLateBit/64].u_macro.flip(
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
      u_dut.u_axi_master.u_fb_lo.u_ram.g_model.mem[fb_late_trk][FbLateBit] =
          !u_dut.u_axi_master.u_fb_lo.u_ram.g_model.mem[fb_late_trk][FbLateBit];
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
    dma_line_t        msg;
    dma_line_rsp_t    ack;
    logic [LineW-1:0] data;
    int unsigned      latency;
    buf_err_line  = line_of(LineFbLate);
    data          = agent_line(buf_err_line, 11);
    msg           = '0;
    msg.write     = 1'b1;
    msg.coherent  = 1'b1;
    msg.port      = 2'(buf_err_port);
    msg.slot      = DmaSlotW'(11);
    msg.part      = 3'd1;
    msg.line      = buf_err_line;
    msg.mask      = 64'h0000_0000_0000_0ff0;
    msg.data      = data;
    msg.parity    = line_parity(data);
    fb_late_armed = 1;
    dma_send(msg);
    wait_dma_ack();
    if (dma_rsp_q.size() == 0) begin
      fail("fb_late: no DMA write ack");
    end else begin
      ack = dma_rsp_q.pop_front();
      if (!ack.write || !ack.poison) fail("fb_late: DMA write ack not poisoned");
    end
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
    if (u_mem.write_count(line_of(LineFbLate)) != 1)
      fail($sformatf("fb_late: %0d writes of the evicted line, expected 1",
                     u_mem.write_count(line_of(LineFbLate))));
    else if (!u_mem.peek_poison(line_of(LineFbLate)))
      fail("fb_late: evicted line written without poison");
  endtask
