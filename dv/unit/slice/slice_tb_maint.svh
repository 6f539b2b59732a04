// ============================================================================
// slice_tb_maint.svh : maintenance flushes and arbiter starvation
// ============================================================================

  task automatic run_maint(output bit found);
    found = 1;
    case (test_name)
      "slice_maint_flush":    run_maint_flush();
      "slice_arb_aged_full":  run_arb_aged_full();
      "slice_arb_maint_full": run_arb_maint_full();
      default:                found = 0;
    endcase
  endtask

  // ==========================================================================
  // Range flush
  // ==========================================================================

  // three lines of slice 0 in one range: dirty in the LLC, held in M by
  // agent 3, and clean
  localparam logic [AddrW-1:0] LineFlushBase = AddrW'({26'd49, 8'd88, 6'd0});

  task automatic run_maint_flush();
    logic [AddrW-1:0] lines[3];
    logic [AddrW-1:0] addr;
    int unsigned      found;
    int unsigned      latency;
    auto_copy    = 1;
    fast_answers = 1;
    found        = 0;
    addr         = LineFlushBase;
    while (found < 3) begin
      if (slice_of(addr) == '0) begin
        lines[found] = addr;
        found++;
      end
      addr = addr + AddrW'(64);
    end

    get("flush_dirty_getm", 2, OP_GETM, '0, lines[0], GRANT_M, latency);
    put_m("flush_dirty_putm", 2, '0, lines[0], 21);
    get("flush_owned_getm", 3, OP_GETM, '0, lines[1], GRANT_M, latency);
    agent_writes(3, line_of(lines[1]), agent_line(line_of(lines[1]), 22));
    expect_line[line_of(lines[1])] = agent_line(line_of(lines[1]), 22);
    get("flush_clean_gets", 4, OP_GETS, '0, lines[2], GRANT_E, latency);

    flush_range("flush", lines[0], lines[2]);
    idle(50);
    for (int i = 0; i < 3; i++) begin
      int unsigned writes;
      writes = u_mem.write_count(line_of(lines[i]));
      if (writes != ((i < 2) ? 1 : 0))
        fail($sformatf("flush: %0d writes of line %0d (%h)", writes, i, lines[i]));
      else if ((i < 2) && (u_mem.peek(line_of(lines[i])) != expected(lines[i])))
        fail($sformatf("flush: line %0d (%h) written with the wrong data", i, lines[i]));
    end
    if (copy[3].exists(line_of(lines[1]))) fail("flush: owner kept its copy");

    // the lines read back from memory after the flush
    get("flush_reread_dirty", 5, OP_GETS, '0, lines[0], GRANT_E, latency);
    get("flush_reread_owned", 6, OP_GETS, '0, lines[1], GRANT_E, latency);
  endtask

  // ==========================================================================
  // Every request tracker held
  // ==========================================================================

  // Agents 0 to 3 own 60 lines in M and hold back their answers to the 60
  // forwards of GetS requests, so every request tracker waits. Agent 4 sends
  // 16 of them (its quota), all to lines of agent 0.
  localparam int unsigned AgedLines = NumReqTrk;
  localparam int unsigned AgedQuota = 16;

  function automatic logic [AddrW-1:0] aged_line(int unsigned i);
    return AddrW'({26'(60 + i / 64), 8'(128 + i % 64), 6'd0});
  endfunction

  function automatic int unsigned aged_owner(int unsigned i);
    return (i < AgedQuota) ? 0 : 1 + (i - AgedQuota) / 15;
  endfunction

  function automatic int unsigned aged_reader(int unsigned i);
    return (i < AgedQuota) ? 4 : 5 + (i - AgedQuota) % 7;
  endfunction

  // tags of the GetS requests that hold the request trackers
  logic [TagIdW-1:0] aged_tids[AgedLines];

  // every request tracker waits on a forward that its owner holds
  task automatic fill_request_trackers(input string what);
    longint unsigned accepted;
    longint unsigned seen;
    int unsigned     held;

    // owners take the lines in M, back to back
    for (int i = 0; i < AgedLines; i++) begin
      request(OP_GETM, aged_owner(i), '0, aged_line(i), aged_tids[i], accepted);
    end
    for (int i = 0; i < AgedLines; i++) begin
      take_data($sformatf("%s_getm[%0d]", what, i), aged_owner(i), aged_tids[i], aged_line(i),
                GRANT_M, seen);
    end
    idle(agent_turn);

    // one forward per request tracker, all held by the owners
    for (int a = 0; a < 4; a++) hold_all[a] = 1;
    for (int i = 0; i < AgedLines; i++) begin
      request(OP_GETS, aged_reader(i), '0, aged_line(i), aged_tids[i], accepted);
    end
    held = 0;
    for (int k = 0; k < RspWait && held < AgedLines; k++) begin
      idle(1);
      held = 0;
      for (int a = 0; a < 4; a++) held += held_count(a);
    end
    $display("[%0d] %s: %0d forwards held, %0d trackers live", cycle, what, held, trk_live);
    if (held != AgedLines)
      fail($sformatf("%s: %0d forwards held, expected %0d", what, held, AgedLines));
  endtask

  // the held GetS requests from the given one on, answered with Data(S)
  task automatic take_aged(input string what, input int unsigned first,
                           output longint unsigned last_seen);
    longint unsigned seen;
    last_seen = 0;
    for (int i = first; i < AgedLines; i++) begin
      take_data($sformatf("%s[%0d]", what, i), aged_reader(i), aged_tids[i], aged_line(i),
                GRANT_S, seen);
      if (seen > last_seen) last_seen = seen;
    end
  endtask

  // ==========================================================================
  // Aged request that cannot be taken
  // ==========================================================================

  // One more GetS of agent 4 then waits in A past the age limit. Agents 1 to
  // 3 let their 44 answers go first, and their completions must pass the
  // arbiter at the rate the answers arrive (one per three cycles, 132 cycles
  // for 44). Completions that each waited out the age limit of 15 cycles
  // would take at least 44 x 16 = 704 cycles. Agent 0 answers last, which
  // frees the quota of agent 4.
  localparam int unsigned AgedHold = 60;
  localparam int unsigned AgedBudget = 300;

  // cycles in which the request class of the arbiter (class 2) is at its age
  // limit (15) while its request is not taken
  int unsigned aged_blocked;

  always @(posedge clk) begin
    if (!rst_n) aged_blocked <= 0;
    else if ((u_dut.u_arb.age[2] == 4'd15) && req_valid && !req_ready)
      aged_blocked <= aged_blocked + 1;
  end

  task automatic run_arb_aged_full();
    logic            [TagIdW-1:0] extra_tid;
    longint unsigned              extra_accepted;
    longint unsigned              released;
    longint unsigned              seen;
    longint unsigned              last_seen;
    auto_copy = 1;
    fill_request_trackers("aged");

    extra_tid = next_tid;
    next_tid  = next_tid + 1;
    fork
      send(make_msg(OP_GETS, 4, extra_tid, '0, aged_line(AgedLines), 1'b0, 1'b0, '0),
           extra_accepted);
      begin
        idle(AgedHold);
        released = cycle;
        for (int a = 1; a < 4; a++) release_hold(a);
        take_aged("aged_gets", AgedQuota, last_seen);
        if (last_seen < released) last_seen = released;
        $display("[%0d] aged: %0d completions in %0d cycles, request aged and refused for %0d",
                 cycle, AgedLines - AgedQuota, last_seen - released, aged_blocked);
        if (last_seen - released > AgedBudget)
          fail($sformatf("aged: %0d completions took %0d cycles, budget %0d",
                         AgedLines - AgedQuota, last_seen - released, AgedBudget));
        release_hold(0);
      end
    join
    $display("[%0d] aged: extra GetS accepted", cycle);
    if (aged_blocked == 0) fail("aged: the extra GetS never reached the age limit");

    for (int i = 0; i < AgedQuota; i++) begin
      take_data($sformatf("aged_gets[%0d]", i), 4, aged_tids[i], aged_line(i), GRANT_S, seen);
    end
    take_data("aged_extra", 4, extra_tid, aged_line(AgedLines), GRANT_E, seen);
    idle(agent_turn);
  endtask

  // ==========================================================================
  // Maintenance step beside a refused request
  // ==========================================================================

  // Every request tracker waits as above, and a GetS of agent 5, which is
  // below its quota, waits in A for a request tracker. A flush of one line
  // that is dirty in the LLC then offers its step, which needs a reserved
  // tracker. The step must be taken within MaintBound cycles of its offer,
  // well inside the age limit of 15 cycles, while the GetS still waits and
  // before any request tracker frees.
  localparam int unsigned MaintBound = 2;
  localparam int unsigned MaintHold = 30;
  localparam logic [AddrW-1:0] LineMaintBase = AddrW'({26'd54, 8'd96, 6'd0});

  // maintenance steps at the arbiter, with the longest wait from offer to take
  bit              maint_waiting;
  longint unsigned maint_offered;
  int unsigned     maint_steps;
  int unsigned     maint_longest;
  int unsigned     maint_beside_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_waiting        = 0;
      maint_offered        = 0;
      maint_steps          = 0;
      maint_longest        = 0;
      maint_beside_request = 0;
    end else if (u_dut.u_mnt_chan.valid) begin
      if (!maint_waiting) maint_offered = cycle;
      if (u_dut.u_mnt_chan.ready) begin
        maint_steps++;
        if (int'(cycle - maint_offered) > maint_longest)
          maint_longest = int'(cycle - maint_offered);
        if (req_valid && !req_ready && !u_dut.u_trk_if.req_trk_free) maint_beside_request++;
        maint_waiting = 0;
      end else begin
        maint_waiting = 1;
      end
    end
  end

  task automatic run_arb_maint_full();
    logic            [ AddrW-1:0] flush_addr;
    logic            [TagIdW-1:0] extra_tid;
    longint unsigned              extra_accepted;
    longint unsigned              seen;
    longint unsigned              last_seen;
    int unsigned                  latency;
    int unsigned                  writes;
    auto_copy = 1;

    // a line of this slice, dirty in the LLC
    flush_addr = LineMaintBase;
    while (slice_of(flush_addr) != '0) flush_addr = flush_addr + AddrW'(64);
    get("maint_getm", 8, OP_GETM, '0, flush_addr, GRANT_M, latency);
    put_m("maint_putm", 8, '0, flush_addr, 41);

    fill_request_trackers("maint");

    extra_tid = next_tid;
    next_tid  = next_tid + 1;
    fork
      send(make_msg(OP_GETS, 5, extra_tid, '0, aged_line(AgedLines), 1'b0, 1'b0, '0),
           extra_accepted);
      begin
        idle(MaintHold);
        if (!req_valid || u_dut.u_trk_if.req_trk_free || src_full[5])
          fail("maint: the GetS of agent 5 does not wait for a request tracker");

        maint_longest        = 0;
        maint_beside_request = 0;
        flush_range("maint_flush", flush_addr, flush_addr);
        $display("[%0d] maint: %0d steps, longest wait %0d cycles (bound %0d), %0d beside the GetS",
                 cycle, maint_steps, maint_longest, MaintBound, maint_beside_request);
        if (maint_beside_request == 0)
          fail("maint: no maintenance step was taken while the GetS waited for a tracker");
        if (maint_longest > MaintBound)
          fail($sformatf("maint: a maintenance step waited %0d cycles, bound %0d", maint_longest,
                         MaintBound));
        if (!req_valid) fail("maint: the GetS was taken while every request tracker was held");
        writes = u_mem.write_count(line_of(flush_addr));
        if (writes != 1)
          fail($sformatf("maint: %0d writes of the flushed line, expected 1", writes));
        else if (u_mem.peek(line_of(flush_addr)) != expected(flush_addr))
          fail("maint: flushed line written with the wrong data");

        for (int a = 0; a < 4; a++) release_hold(a);
      end
    join
    $display("[%0d] maint: GetS of agent 5 accepted", cycle);

    take_aged("maint_gets", 0, last_seen);
    take_data("maint_extra", 5, extra_tid, aged_line(AgedLines), GRANT_E, seen);
    get("maint_reread", 9, OP_GETS, '0, flush_addr, GRANT_E, latency);
    idle(agent_turn);
  endtask
