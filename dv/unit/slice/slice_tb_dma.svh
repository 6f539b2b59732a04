// ============================================================================
// slice_tb_dma.svh : byte-masked DMA writes
// ============================================================================

  task automatic run_dma(output bit found);
    found = 1;
    case (test_name)
      "slice_dma_mask":   run_dma_mask();
      "slice_dma_shared": run_dma_shared();
      "slice_dma_evict":  run_dma_evict();
      "slice_dma_poison": run_dma_poison();
      default:            found = 0;
    endcase
  endtask

  localparam logic [AddrW-1:0] LineDma = AddrW'({26'd40, 8'd77, 6'd0});
  localparam logic [AddrW-1:0] LineDmaMiss = AddrW'({26'd41, 8'd78, 6'd0});
  localparam logic [AddrW-1:0] LineDmaOther = AddrW'({26'd42, 8'd78, 6'd0});

  task automatic run_dma_mask();
    int unsigned      latency;
    logic [LineW-1:0] written;
    dma_rsp_on = 1;

    // a core holds the line in M with its own data, the DMA writes two ranges
    get("dma_getm", 0, OP_GETM, '0, LineDma, GRANT_M, latency);
    written = agent_line(line_of(LineDma), 9);
    agent_writes(0, line_of(LineDma), written);
    expect_line[line_of(LineDma)] = written;
    dma_write("dma_over_m", '0, LineDma, 64'h0000_ff00_0000_00ff, 3);
    get("dma_read_back", 1, OP_GETS, '0, LineDma, GRANT_E, latency);

    // a masked write miss in a one-way partition, then a miss that evicts it
    dma_write("dma_miss", 3'd1, LineDmaMiss, 64'hf000_0000_0ff0_0001, 4);
    get("dma_evict", 2, OP_GETS, 3'd1, LineDmaOther, GRANT_E, latency);
    wait_mem_write(line_of(LineDmaMiss));
    if (u_mem.peek(line_of(LineDmaMiss)) != expected(LineDmaMiss))
      fail("masked DMA line not written back with its merged bytes");
    get("dma_miss_back", 3, OP_GETS, 3'd1, LineDmaMiss, GRANT_E, latency);
  endtask

  // A coherent masked DMA write to a line two agents share in S
  localparam logic [AddrW-1:0] LineDmaShared = AddrW'({26'd43, 8'd80, 6'd0});

  task automatic run_dma_shared();
    int unsigned latency;
    auto_copy  = 1;
    dma_rsp_on = 1;
    get("shared_gets_owner", 0, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
    get("shared_gets_fwd", 9, OP_GETS, '0, LineDmaShared, GRANT_S, latency);
    dma_write("dma_over_s", '0, LineDmaShared, 64'h0000_0000_00ff_ff00, 5);
    get("shared_read_back", 1, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
    put_s("shared_puts", 1, LineDmaShared);
    dma_write("dma_over_v", '0, LineDmaShared, 64'h00ff_0000_0000_00f0, 6);
    get("shared_read_v", 2, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
  endtask

  // A masked DMA write at offset 16 of a V line, then a miss in its one-way
  // partition evicts the line four cycles after the write is accepted
  localparam logic [AddrW-1:0] LineDmaEvict = AddrW'({26'd44, 8'd82, 6'd0});
  localparam logic [AddrW-1:0] LineDmaEvictOther = AddrW'({26'd45, 8'd82, 6'd0});

  task automatic run_dma_evict();
    logic [TagIdW-1:0] tid;
    longint unsigned   accepted;
    longint unsigned   seen;
    auto_copy  = 1;
    dma_rsp_on = 1;
    fill_clean("evict", 0, 3'd1, LineDmaEvict);
    tid      = next_tid;
    next_tid = next_tid + 1;
    fork
      dma_write("dma_offset16", 3'd1, LineDmaEvict, 64'h0000_0000_0fff_0000, 7, 1'b0);
      begin
        idle(5);
        send(make_msg(OP_GETS, 1, tid, 3'd1, LineDmaEvictOther, 1'b0, 1'b0, '0), accepted);
      end
    join
    take_data("evict_miss", 1, tid, LineDmaEvictOther, GRANT_E, seen);
    wait_mem_write(line_of(LineDmaEvict));
    if (u_mem.write_count(line_of(LineDmaEvict)) != 1)
      fail($sformatf("%0d writes of the evicted DMA line", u_mem.write_count(line_of(LineDmaEvict))));
    if (u_mem.peek(line_of(LineDmaEvict)) != expected(LineDmaEvict))
      fail("evicted DMA line not written with the bytes at offset 16");
  endtask

  // A masked DMA write misses on a line whose memory read returns SLVERR.
  // The merged line is poisoned, and a later GetS hit returns it poisoned.
  localparam logic [AddrW-1:0] LineDmaPoison = AddrW'({26'd48, 8'd86, 6'd0});
  localparam logic [AddrW-1:0] LineDmaPoisonOther = AddrW'({26'd50, 8'd86, 6'd0});

  task automatic run_dma_poison();
    dma_line_rsp_t rsp;
    bit            got;
    int unsigned   latency;
    dma_rsp_on      = 1;
    buf_err_on      = 1;
    buf_err_port_on = 1;
    if (line_of(LineDmaPoison) != u_mem.err_line) fail("run with +rd_err_line=3056");
    dma_send(dma_line(1'b1, 1, 9, 3'd1, line_of(LineDmaPoison), 64'h0000_0000_00ff_0000,
                      agent_line(line_of(LineDmaPoison), 9)));
    next_dma_rsp("dma_poison", rsp, got);
    get("dma_poison_read", 0, OP_GETS, 3'd1, LineDmaPoison, GRANT_E, latency, 1);
    put_s("dma_poison_puts", 0, LineDmaPoison);
    get("dma_poison_reread", 1, OP_GETS, 3'd1, LineDmaPoison, GRANT_E, latency, 1);
    put_s("dma_poison_puts_again", 1, LineDmaPoison);

    // a miss in the one-way partition evicts the dirty line, poisoned in memory
    get("dma_poison_evict", 2, OP_GETS, 3'd1, LineDmaPoisonOther, GRANT_E, latency);
    wait_mem_write(line_of(LineDmaPoison));
    check_written_poisoned("dma_poison_evict", line_of(LineDmaPoison));
    idle(50);
    if (axi_err_events != 1)
      fail($sformatf("%0d AXI read error events, expected 1", axi_err_events));

    // a clean fill merged under a bad line buffer group
    buf_parity_write();
    if (buf_line_writes != 1)
      fail($sformatf("buf_parity: %0d array writes of the merged line, expected 1",
                     buf_line_writes));
    else if (buf_line_poisoned != 1) fail("buf_parity: merged line written without poison");
  endtask
