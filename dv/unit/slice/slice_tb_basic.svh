// ============================================================================
// slice_tb_basic.svh : directed sequence, read error and configuration reset
// ============================================================================

  task automatic run_basic(output bit found);
    found = 1;
    case (test_name)
      "slice_smoke", "slice_stall", "slice_put_race": run_directed();
      "slice_axi_err":                                run_axi_err();
      "slice_cfg_reset":                              run_cfg_reset();
      default:                                        found = 0;
    endcase
  endtask

  // ==========================================================================
  // Directed sequence
  // ==========================================================================

  // lines in distinct sets, and two lines that share set 17
  localparam logic [AddrW-1:0] LineY = AddrW'({26'd2, 8'd9, 6'd0});
  localparam logic [AddrW-1:0] LineZ1 = AddrW'({26'd3, 8'd17, 6'd0});
  localparam logic [AddrW-1:0] LineZ2 = AddrW'({26'd4, 8'd17, 6'd0});
  localparam logic [AddrW-1:0] LineBurst = AddrW'({26'd8, 8'd33, 6'd0});
  localparam logic [AddrW-1:0] LineRotate2 = AddrW'({26'd8, 8'd41, 6'd0});
  localparam logic [AddrW-1:0] LineRotate3 = AddrW'({26'd8, 8'd61, 6'd0});

  // Requests from several agents back to back, answers collected after.
  // Line i of a burst: consecutive ops rotate over the given number of sets,
  // so an op meets the write of its set from one, two or three slots ahead.
  function automatic logic [AddrW-1:0] burst_addr(logic [AddrW-1:0] base, int unsigned i,
                                                  int unsigned sets);
    return base + AddrW'((i / sets) << 14) + AddrW'((i % sets) << 6);
  endfunction

  task automatic burst_get(input string what, input int unsigned first_agent,
                           input int unsigned count, input logic [OpcodeW-1:0] opcode,
                           input logic [AddrW-1:0] base, input grant_e grant,
                           input int unsigned sets = 1);
    logic            [TagIdW-1:0] tids     [NumAgents];
    longint unsigned              accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    for (int i = 0; i < count; i++) begin
      request(opcode, first_agent + i, '0, burst_addr(base, i, sets), tids[i], accepted);
    end
    for (int i = 0; i < count; i++) begin
      logic [AddrW-1:0] addr;
      addr = burst_addr(base, i, sets);
      wait_rsp(first_agent + i, tids[i], rsp, seen);
      check_data($sformatf("%s[%0d]", what, i), rsp, grant, expected(addr));
      copy[first_agent+i][addr[AddrW-1:LineOffW]]       = rsp.data;
      copy_dirty[first_agent+i][addr[AddrW-1:LineOffW]] = 1'b0;
    end
    idle(agent_turn);
    $display("[%0d] %s: %0d agents done", cycle, what, count);
  endtask

  task automatic burst_put_s(input string what, input int unsigned first_agent,
                             input int unsigned count, input logic [AddrW-1:0] base,
                             input int unsigned sets = 1);
    longint unsigned accepted;
    for (int i = 0; i < count; i++) begin
      logic [AddrW-1:0] addr;
      addr = burst_addr(base, i, sets);
      send(make_msg(OP_PUTS, first_agent + i, next_tid, '0, addr, 1'b0, 1'b0, '0), accepted);
      next_tid = next_tid + 1;
      copy[first_agent+i].delete(addr[AddrW-1:LineOffW]);
      copy_dirty[first_agent+i].delete(addr[AddrW-1:LineOffW]);
    end
    for (int i = 0; i < count; i++) wait_put_ack(first_agent + i, burst_addr(base, i, sets));
    idle(agent_turn);
    $display("[%0d] %s: %0d Put-Acks", cycle, what, count);
  endtask

  // a burst of misses into a set, their PutS and a burst of hits
  task automatic burst_set(input string what, input int unsigned count,
                           input logic [AddrW-1:0] base, input int unsigned sets,
                           input int unsigned hit_agent);
    burst_get({what, "_miss"}, 0, count, OP_GETS, base, GRANT_E, sets);
    burst_put_s({what, "_puts"}, 0, count, base, sets);
    burst_get({what, "_hit"}, hit_agent, count, OP_GETS, base, GRANT_E, sets);
  endtask

  task automatic run_directed();
    int unsigned latency;
    int unsigned hit_latency;
    set_bypass_need = 1;

    // GetS miss, then PutS of the clean E copy leaves X in V
    fill_clean("x", 0, '0, LineX);

    // unloaded GetS hit on the LLC copy
    idle(20);
    get("gets_hit", 1, OP_GETS, '0, LineX, GRANT_E, hit_latency);
    $display("GetS hit latency A to O: %0d cycles (budget %0d)", hit_latency, HitBudget);
    if (!stall_on && hit_latency > HitBudget)
      fail($sformatf("GetS hit took %0d cycles", hit_latency));

    // GetS on an E line recalls the owner's data and shares it
    get("gets_fwd", 2, OP_GETS, '0, LineX, GRANT_S, latency);

    // GetM on S invalidates both sharers
    get("getm_inv", 3, OP_GETM, '0, LineX, GRANT_M, latency);

    // PutM leaves dirty V, and the next GetS hit returns the written line
    put_m("putm", 3, '0, LineX, 1);
    get("gets_dirty_hit", 4, OP_GETS, '0, LineX, GRANT_E, latency);
    if (!stall_on && latency > HitBudget)
      fail($sformatf("second GetS hit took %0d cycles", latency));
    put_s("puts_after_hit", 4, LineX);
    put_s("puts_stale", 9, LineX);

    // GetM miss and PutM
    get("getm_miss", 5, OP_GETM, '0, LineY, GRANT_M, latency);
    put_m("putm_y", 5, '0, LineY, 2);

    // one-way partition: a dirty victim is written back and read again
    get("getm_z1", 6, OP_GETM, 3'd1, LineZ1, GRANT_M, latency);
    put_m("putm_z1", 6, 3'd1, LineZ1, 3);
    get("gets_z2_evicts", 6, OP_GETS, 3'd1, LineZ2, GRANT_E, latency);
    wait_mem_write(line_of(LineZ1));
    if (u_mem.peek(line_of(LineZ1)) != expected(LineZ1)) begin
      fail("dirty victim Z1 not written back with its PutM data");
    end
    get("gets_z1_recalls", 7, OP_GETS, 3'd1, LineZ1, GRANT_E, latency);

    // eight misses into one set back to back must take eight different ways
    burst_set("burst", 8, LineBurst, 1, 4);

    // the same with one and two other sets between writes of a set
    burst_set("rotate2", 8, LineRotate2, 2, 4);
    burst_set("rotate3", 9, LineRotate3, 3, 3);
  endtask

  // ==========================================================================
  // Memory read error
  // ==========================================================================

  // a read error poisons the fill, and the line stays poisoned in the LLC
  task automatic run_axi_err();
    int unsigned latency;
    if (!axi_err_on) fail("run with +axi_err");
    get("gets_slverr", 0, OP_GETS, '0, {u_mem.err_line, 6'd0}, GRANT_E, latency, 1);
    put_s("puts_poisoned", 0, {u_mem.err_line, 6'd0});
    get("gets_poisoned_hit", 1, OP_GETS, '0, {u_mem.err_line, 6'd0}, GRANT_E, latency, 1);
    idle(50);
    if (axi_err_events != 1)
      fail($sformatf("%0d AXI read error events, expected 1", axi_err_events));
  endtask

  // ==========================================================================
  // Configuration register reset
  // ==========================================================================

  // The register file and the slice share rst_n. One edge with rst_n low
  // must leave the slice's copy of the configuration at the register
  // file's reset values, whatever it held before.
  task automatic run_cfg_reset();
    cfg_t want;
    want       = '0;
    want.way_mask      = '1;
    want.allowed_parts = '1;
    for (int n = 0; n < NumSources; n++) want.quota[n] = (TrkW + 1)'(QuotaReset);
    want.fwd_timeout    = TimeoutW'(FwdTimeoutReset);
    want.egress_timeout = TimeoutW'(EgressTimeoutReset);
    want.scrub_interval = TimeoutW'(256);

    cfg_over                = cfg;
    cfg_over.fence          = NumAgents'(12'h0a5);
    cfg_over.way_mask[0]    = 16'h00f0;
    cfg_over.quota[3]       = (TrkW + 1)'(2);
    cfg_over.fwd_timeout    = 16'd77;
    cfg_over.scrub_enable   = 1'b1;
    cfg_over.scrub_interval = 16'd40;
    cfg_over_on             = 1;
    idle(4);

    // the register file resets at the same edge, so its outputs change after it
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    cfg_over = want;
    if (u_dut.cfg_q !== want)
      fail($sformatf("configuration after a one-edge reset: fence %h scrub %0d/%0d fwd %0d",
                     u_dut.cfg_q.fence, u_dut.cfg_q.scrub_enable, u_dut.cfg_q.scrub_interval,
                     u_dut.cfg_q.fwd_timeout));
    @(negedge clk);
    rst_n = 1'b1;
    cfg_over_on = 0;
    while (sweep_busy) idle(1);
    fill_clean("cfg_reset", 0, '0, LineX);
  endtask
