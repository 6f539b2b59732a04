// ============================================================================
// slice_tb_victim.svh : victim heads, recalls and writebacks
// ============================================================================

  task automatic run_victim(output bit found);
    found = 1;
    case (test_name)
      "slice_victim_replay":     run_victim_replay();
      "slice_victim_stale_park": run_victim_stale_park();
      "slice_victim_recall_wb":  run_victim_recall_wb();
      default:                   found = 0;
    endcase
  endtask

  // Lines Z, L0 and L1 share one set per round, and partition 2 has two ways.
  localparam logic [PartW-1:0] PartTwo = 3'd2;

  function automatic logic [AddrW-1:0] round_line(int unsigned tag, int unsigned round);
    return AddrW'({26'(tag), 8'(100 + round), 6'd0});
  endfunction

  // Agent 0 takes Z in M and holds its answer to the GetM Z of the given
  // agent, so the way of Z stays busy
  task automatic hold_z(input string what, input logic [AddrW-1:0] z, input int unsigned agent,
                        output logic [TagIdW-1:0] tid);
    longint unsigned accepted;
    hold_answers(0, line_of(z));
    request(OP_GETM, agent, PartTwo, z, tid, accepted);
    wait_held(0, 1, what);
  endtask

  // ==========================================================================
  // Replay woken beside a new victim
  // ==========================================================================

  // A woken GetM L0 enters A around the cycle in which a miss on L1 picks
  // L0 as its victim. The GetM must wait for the victim recall.
  task automatic victim_replay_round(input int unsigned round, input int offset,
                                     inout int unsigned delta);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_a;
    logic            [  TagIdW-1:0] tid_b;
    logic            [  TagIdW-1:0] tid_c;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    string                          name;

    z    = round_line(20, round);
    l0   = round_line(21, round);
    l1   = round_line(22, round);
    name = $sformatf("victim_replay[%0d] offset %0d", round, offset);

    // ways 0 and 1 hold Z and L0
    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l0"}, 1, OP_GETM, PartTwo, l0, GRANT_M, latency);

    // agent 0 withholds Z, so way 0 stays busy
    hold_z(name, z, 2, tid_z);

    // agent 2 then agent 0 ask for L0, agent 2 writes L0 and will hold the
    // victim recall, so a copy of L0 read from memory would be stale
    write_on_grant[2][line_of(l0)] = agent_line(line_of(l0), 200 + round);
    hold_answers(2, line_of(l0));
    tid_a = next_tid++;
    tid_b = next_tid++;
    tid_c = next_tid++;
    send(make_msg(OP_GETM, 2, tid_a, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    send(make_msg(OP_GETM, 0, tid_b, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    start = accepted;

    // The miss on L1 goes around the Data(M) L0 to agent 2, with a masked
    // DMA write to another set in the same cycle. The DMA write enters A
    // right after the miss, and its merge slots hold the woken GetM L0 back
    // by two cycles, so in some round the replay enters A just after the
    // miss chose L0 as its victim in P.
    if (round != 0) begin
      fork
        begin
          longint unsigned issued;
          while (cycle + 1 < start + longint'(int'(delta) + offset)) idle(1);
          send(make_msg(OP_GETM, 1, tid_c, PartTwo, l1, 1'b0, 1'b0, '0), issued);
        end
        begin
          while (cycle + 1 < start + longint'(int'(delta) + offset)) idle(1);
          dma_write({name, " dma"}, '0, round_line(23, round + 60), 64'h0000_0000_0000_ff00,
                    round + 60);
        end
      join_none
    end
    take_data({name, " l0 to agent 2"}, 2, tid_a, l0, GRANT_M, seen);
    expect_line[line_of(l0)] = agent_line(line_of(l0), 200 + round);
    if (round == 0) begin
      delta = int'(seen - start);
      send(make_msg(OP_GETM, 1, tid_c, PartTwo, l1, 1'b0, 1'b0, '0), accepted);
    end

    // Agent 0 then gives up Z, so that a way is free again, while agent 2
    // keeps the victim recall of L0 for RecallHold cycles. A GetM L0 that
    // missed the victim would be served from memory in that time.
    wait_held(2, 1, name);
    release_hold(0);
    take_data({name, " z to agent 2"}, 2, tid_z, z, GRANT_M, seen);
    idle(RecallHold);
    release_hold(2);
    take_data({name, " l1 to agent 1"}, 1, tid_c, l1, GRANT_M, seen);
    take_data({name, " l0 to agent 0"}, 0, tid_b, l0, GRANT_M, seen);
    if (!answered[2].exists(line_of(l0)) || (seen <= answered[2][line_of(l0)])) begin
      fail($sformatf("%s: Data(M) L0 to agent 0 before agent 2 answered the recall", name));
    end
    wait fork;
    idle(20);
    $display("[%0d] %s: done, recall answered at %0d, L0 to agent 0 at %0d", cycle, name,
             answered[2][line_of(l0)], seen);
  endtask

  task automatic run_victim_replay();
    int unsigned delta;
    auto_copy  = 1;
    dma_rsp_on = 1;

    // each round holds a recall for RecallHold cycles
    watchdog_limit = 4 * Watchdog;
    delta          = 0;
    victim_replay_round(0, 0, delta);
    $display("Data(M) L0 to agent 2 came %0d cycles after the second GetM L0", delta);
    if (delta < 12) fail($sformatf("calibration too short (%0d cycles)", delta));
    for (int offset = -10; offset <= 10; offset++) begin
      victim_replay_round(int'(offset + 11), offset, delta);
    end
  endtask

  // ==========================================================================
  // Op at P beside a retiring victim
  // ==========================================================================

  // An op that may start a transaction fires at P in the cycle in which a
  // victim tracker of its line retires.
  int unsigned stale_meets;

  always @(posedge clk) begin
    if (rst_n && u_dut.p_valid && u_dut.pipe_adv && u_dut.p_op.trk_valid &&
        (u_dut.p_op.kind inside {OPK_REQ, OPK_DMA, OPK_REPLAY, OPK_MAINT})) begin
      for (int i = 0; i < NumTrackers; i++) begin
        if (u_dut.u_trk_file.valid_q[i] && u_dut.u_trk_file.victim_q[i] &&
            u_dut.u_trk_file.freeing[i] && (u_dut.u_trk_file.line[i] == u_dut.p_op.line) &&
            (u_dut.p_op.trk != TrkW'(i))) begin
          stale_meets++;
          $display("[%0d] op of tracker %0d on line %h at P while victim tracker %0d retires",
                   cycle, u_dut.p_op.trk, u_dut.p_op.line, i);
        end
      end
    end
  end

  // Data(M) of L1 to its requester, only after the owner answered the recall
  task automatic check_after_recall(input string what, input int unsigned owner,
                                    input logic [AddrW-1:0] l1, input longint unsigned start,
                                    input longint unsigned seen);
    if (!answered[owner].exists(line_of(l1)) || (seen <= answered[owner][line_of(l1)])) begin
      fail($sformatf("%s: Data(M) L1 before agent %0d answered the recall", what, owner));
    end
    if (seen - start > 4000) fail($sformatf("%s: L1 took %0d cycles", what, seen - start));
  endtask

  // Agent 0 gives up Z, which goes to agent 1
  task automatic release_z(input string what, input logic [AddrW-1:0] z,
                           input logic [TagIdW-1:0] tid);
    longint unsigned seen;
    release_hold(0);
    take_data({what, " z"}, 1, tid, z, GRANT_M, seen);
    idle(20);
  endtask

  // An op for L1 sees the victim tag of L1 in the bypass, but the owner
  // answers the recall at once. The op must not wait for a retired victim.
  task automatic victim_stale_park_round(input int unsigned round, input int unsigned gap);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_a;
    logic            [  TagIdW-1:0] tid_b;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    string                          name;

    z    = round_line(30, round + 40);
    l0   = round_line(31, round + 40);
    l1   = round_line(32, round + 40);
    name = $sformatf("victim_stale_park gap %0d", gap);

    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l1"}, 0, OP_GETM, PartTwo, l1, GRANT_M, latency);
    hold_z(name, z, 1, tid_z);

    tid_a = next_tid++;
    tid_b = next_tid++;
    send(make_msg(OP_GETM, 1, tid_a, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    start = accepted;
    idle(gap);
    send(make_msg(OP_GETM, 1, tid_b, PartTwo, l1, 1'b0, 1'b0, '0), accepted);

    take_data({name, " l0"}, 1, tid_a, l0, GRANT_M, seen);
    take_data({name, " l1"}, 1, tid_b, l1, GRANT_M, seen);
    check_after_recall(name, 0, l1, start, seen);
    release_z(name, z, tid_z);
    $display("[%0d] %s: done", cycle, name);
  endtask

  localparam int unsigned RunLines = 21;

  function automatic int unsigned run_reader(int unsigned k);
    return 5 + k % 3;
  endfunction

  function automatic int unsigned run_follower(int unsigned k);
    return 5 + (k + 1) % 3;
  endfunction

  // Agent 4 takes L1 from agent 3, and the GetM L1 of agent 1 waits behind
  // it. Each line of a run is read by one agent while its owner holds the
  // answer, and again by a second agent that waits behind the first. The
  // GetM L1 is sent last, so its tracker number is above those of the run.
  // Held answers then release the run, and each completion wakes its second
  // reader. The wake queue takes replays in rotating order of tracker number
  // and ages a replay past completions only, so the GetM L1 stays queued
  // behind the second readers. The miss on L0 enters once it has aged in A
  // and picks L1 as its victim, which links the GetM L1 behind the victim
  // tracker. Agent 4 answers the recall some cycles after the run, and in
  // one round the completion of the victim is taken right before the replay
  // of L1.
  task automatic victim_stale_park_run(input int unsigned round, input int unsigned delay);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [   AddrW-1:0] run_line     [RunLines];
    logic            [  TagIdW-1:0] run_tid      [RunLines];
    logic            [  TagIdW-1:0] follower_tid [RunLines];
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_take;
    logic            [  TagIdW-1:0] tid_wait;
    logic            [  TagIdW-1:0] tid_miss;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    int unsigned                    meets;
    int unsigned                    waited;
    string                          name;

    z    = round_line(30, round + 60);
    l0   = round_line(31, round + 60);
    l1   = round_line(32, round + 60);
    name = $sformatf("victim_stale_park delay %0d", delay);

    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l1"}, 3, OP_GETM, PartTwo, l1, GRANT_M, latency);

    // agents 8 to 11 own the lines of the run, one set each
    for (int k = 0; k < RunLines; k++) begin
      run_line[k] = AddrW'({26'(60 + round), 8'(10 + k), 6'd0});
      request(OP_GETM, 8 + k % 4, '0, run_line[k], run_tid[k], accepted);
    end
    for (int k = 0; k < RunLines; k++) begin
      take_data($sformatf("%s run %0d", name, k), 8 + k % 4, run_tid[k], run_line[k], GRANT_M,
                seen);
    end
    idle(agent_turn);

    // agent 0 withholds Z, so the partition offers the miss no other way
    hold_z(name, z, 1, tid_z);

    // agent 4 takes L1 from agent 3
    hold_answers(3, line_of(l1));
    request(OP_GETM, 4, PartTwo, l1, tid_take, accepted);
    wait_held(3, 1, name);

    // agents 5 to 7 read the lines of the run twice, and the owners hold every answer
    for (int a = 8; a < 12; a++) hold_all[a] = 1;
    for (int k = 0; k < RunLines; k++) begin
      request(OP_GETS, run_reader(k), '0, run_line[k], run_tid[k], accepted);
    end
    for (int a = 8; a < 12; a++) wait_held(a, (RunLines + 3 - (a - 8)) / 4, name);
    for (int k = 0; k < RunLines; k++) begin
      request(OP_GETS, run_follower(k), '0, run_line[k], follower_tid[k], accepted);
    end

    // agent 1 waits behind agent 4
    request(OP_GETM, 1, PartTwo, l1, tid_wait, accepted);

    // the answer of agent 3 first, then the run
    hold_answers(4, line_of(l1));
    meets = stale_meets;
    release_hold(3);
    for (int a = 8; a < 12; a++) release_hold(a);
    idle(3);
    request(OP_GETM, 2, PartTwo, l0, tid_miss, accepted);
    start = accepted;
    wait_held(4, 1, name);
    waited = 0;
    while ((answer_q.size() != 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    idle(delay);
    release_hold(4);

    take_data({name, " l1 to agent 4"}, 4, tid_take, l1, GRANT_M, seen);
    for (int k = 0; k < RunLines; k++) begin
      take_data($sformatf("%s run %0d to agent %0d", name, k, run_reader(k)), run_reader(k),
                run_tid[k], run_line[k], GRANT_S, seen);
      take_data($sformatf("%s run %0d to agent %0d", name, k, run_follower(k)),
                run_follower(k), follower_tid[k], run_line[k], GRANT_S, seen);
    end
    take_data({name, " l0"}, 2, tid_miss, l0, GRANT_M, seen);
    take_data({name, " l1 to agent 1"}, 1, tid_wait, l1, GRANT_M, seen);
    check_after_recall({name, " to agent 1"}, 4, l1, start, seen);
    release_z(name, z, tid_z);
    $display("[%0d] %s: done, %0d ops at P while a victim of their line retired", cycle, name,
             stale_meets - meets);
  endtask

  task automatic run_victim_stale_park();
    auto_copy    = 1;
    fast_answers = 1;
    for (int unsigned gap = 0; gap <= 6; gap++) victim_stale_park_round(gap, gap);
    for (int unsigned delay = 0; delay <= 24; delay++) victim_stale_park_run(delay, delay);
    $display("ops at P while a victim of their line retired: %0d", stale_meets);
    if (stale_meets == 0) fail("no op reached P in the cycle in which a victim of its line retired");
  endtask

  // ==========================================================================
  // Dirty victim held in M
  // ==========================================================================

  // An owner holds a dirty victim in M. The line goes to memory once, after
  // the owner answers the recall, with the LLC copy because the owner's copy
  // is clean.
  localparam logic [AddrW-1:0] LineRecall = AddrW'({26'd46, 8'd84, 6'd0});
  localparam logic [AddrW-1:0] LineRecallOther = AddrW'({26'd47, 8'd84, 6'd0});

  task automatic run_victim_recall_wb();
    int unsigned       latency;
    logic [TagIdW-1:0] tid;
    longint unsigned   accepted;
    longint unsigned   seen;
    auto_copy = 1;
    get("recall_getm", 2, OP_GETM, 3'd1, LineRecall, GRANT_M, latency);
    put_m("recall_putm", 2, 3'd1, LineRecall, 11);
    get("recall_getm_again", 2, OP_GETM, 3'd1, LineRecall, GRANT_M, latency);

    hold_answers(2, line_of(LineRecall));
    request(OP_GETS, 1, 3'd1, LineRecallOther, tid, accepted);
    wait_held(2, 1, "recall_fwd");
    idle(40);
    if (u_mem.write_count(line_of(LineRecall)) != 0)
      fail("victim written before the owner answered its recall");
    release_hold(2);
    take_data("recall_miss", 1, tid, LineRecallOther, GRANT_E, seen);
    idle(100);
    check_written("recall_wb", line_of(LineRecall), expected(LineRecall));
  endtask
