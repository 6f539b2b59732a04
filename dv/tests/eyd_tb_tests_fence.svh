// ============================================================================
// eyd_tb_tests_fence.svh : fence ordering against waiting requests
// ============================================================================

  task run_fence(output bit found);
    found = 1;
    case (name)
      "gets_behind_fenced_miss":          gets_behind_fenced_miss();
      "gets_fenced_requester_owner_data": gets_fenced_requester_owner_data();
      "owner_data_before_fence":          owner_data_before_fence();
      "fence_answer_before_window":       answer_fence_rounds('{FenceWindow + 1, FenceWindow + 2});
      "fence_answer_in_window":           answer_fence_rounds('{FenceWindow, FenceWindow / 2, 1});
      "fence_answer_after_fence":         answer_fence_rounds('{0, -1, -4});
      "release_queued_request":           release_queued_request();
      "release_queued_response":          release_queued_response();
      "release_duplicate_response":       release_duplicate_response();
      "release_partial_putm":             release_partial_putm();
      "fence_release_random":             fence_release_random();
      "fence_rsp_under_load":             fence_rsp_under_load(OP_GETS, 0);
      "fence_getm_rsp_under_load":        fence_rsp_under_load(OP_GETM, 1);
      default:                            found = 0;
    endcase
  endtask

  // ==========================================================================
  // gets_behind_fenced_miss
  // ==========================================================================

  // A GetM miss records agent 2 as owner of the line when it issues its
  // memory read, and a GetS of agent 0 waits behind it on the line. Agent 2
  // is fenced while the read is out, so the fence is in force before the
  // last R beat. The miss ends in V with the memory data and an error
  // response, and the GetS then runs on V: a clean Data(E). A poisoned
  // Data(S), as for a GetS that had forwarded before the fence, or a
  // poisoned Data(E) after a lost copy, is a failure.
  task gets_behind_fenced_miss();
    longint unsigned l[$];
    int              waited;
    slice_lines(1, 64'h2_8000, 1, l);
    bring_up();
    env.memory_latency(150, 160);
    env.agent[2].expect_errors = 1;

    phase = "miss of agent 2 with a GetS of agent 0 behind it";
    env.agent[2].store(l[0]);
    waited = 0;
    while (env.mem[1].reads_live == 0 && waited < 200) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (env.mem[1].reads_live == 0) tb_error("memory read of the miss never issued");
    env.agent[0].load(l[0]);
    wait_cycles(24);

    phase = "software fence of agent 2 while the read is out";
    write_reg(REG_FENCE_SET, 32'h0000_0004);
    env.golden.fence(2);
    set_model_fences(16'h0004);
    wait_cycles(FenceSettleCycles + 1);
    if (env.mem[1].reads_live == 0)
      tb_error("fill taken before the fence counted as in force, the case was not driven");

    phase = "error response to agent 2, Data to agent 0";
    wait_idle(2, 3000);
    wait_idle(0, 3000);
    if (env.agent[2].error_responses != 1)
      tb_error($sformatf("fenced agent 2 got %0d error responses, expected 1",
                         env.agent[2].error_responses));
    if (env.agent[2].state(l[0]) != L2_I)
      tb_error($sformatf("fenced agent 2 holds line 0x%010h in %s", l[0] << 6,
                         env.agent[2].state(l[0]).name()));
    if (env.agent[0].state(l[0]) != L2_E || env.agent[0].lines[l[0]].poison)
      tb_error($sformatf("agent 0 holds line 0x%010h in %s, poison %0d, expected clean E",
                         l[0] << 6, env.agent[0].state(l[0]).name(),
                         env.agent[0].lines[l[0]].poison));

    phase = "directory";
    check_dir("after the GetS behind the fenced miss", l[0], DIR_E, 0, '0, 0, 0);
    finish(5000);
  endtask

  // ==========================================================================
  // gets_fenced_requester_owner_data
  // ==========================================================================

  // Agent 1 holds the line in M and keeps the Fwd-GetS of agent 3's GetS
  // unanswered until agent 3 is fenced and the fence is in force. The tracker
  // still takes the owner's dirty Data, writes it to the LLC and leaves the
  // requester out: agent 3 gets an error response, and the line ends in S
  // with agent 1 alone as sharer, dirty and without poison.
  task gets_fenced_requester_owner_data();
    longint unsigned l[$];
    int              waited;
    slice_lines(2, 64'h2_c000, 1, l);
    bring_up();
    env.agent[3].expect_errors = 1;

    phase = "line in M at agent 1";
    env.agent[1].store(l[0]);
    wait_state(1, l[0], L2_M, 2000);

    phase = "GetS of agent 3 with its forward held at agent 1";
    env.agent[1].hold_line[l[0]] = 1;
    env.agent[3].load(l[0]);
    waited = 0;
    while (env.agent[1].held.size() == 0 && waited < 2000) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (env.agent[1].held.size() == 0) tb_error("Fwd-GetS never reached agent 1");

    phase = "software fence of agent 3, then the owner's Data";
    write_reg(REG_FENCE_SET, 32'h0000_0008);
    env.golden.fence(3);
    set_model_fences(16'h0008);
    wait_cycles(FenceSettleCycles + 1);
    env.agent[1].release_line(l[0]);
    wait_idle(3, 3000);
    wait_idle(1, 3000);
    if (env.agent[3].error_responses != 1)
      tb_error($sformatf("fenced agent 3 got %0d error responses, expected 1",
                         env.agent[3].error_responses));
    if (env.agent[1].state(l[0]) != L2_S)
      tb_error($sformatf("agent 1 holds line 0x%010h in %s after its Data, expected S", l[0] << 6,
                         env.agent[1].state(l[0]).name()));

    phase = "directory";
    check_dir("after the fenced requester's Fwd-GetS", l[0], DIR_S, 0, 12'h002, 1, 0);
    finish(5000);
  endtask

  // ==========================================================================
  // owner_data_before_fence, fence_answer_before_window,
  // fence_answer_in_window, fence_answer_after_fence
  // ==========================================================================

  // In each round an owner in M holds the Fwd-GetS of a GetS of agent 0,
  // and its dirty Data is taken at a chosen number of edges before the
  // edge F at which its FENCE_SET write is in force at the ingress. Data
  // taken more than FenceWindow edges before F is used: the GetS gets Data(S)
  // with the owner's data, and nothing is logged. Data taken at F or later
  // is dropped with ERR_FENCED, and the GetS completes as after a timeout
  // with a poisoned Data(S). In between either outcome is correct, but a
  // dropped Data is logged as ERR_FENCED all the same. Each round fences
  // another owner, and the offsets of the rounds are given as F minus the
  // edge of the last Data beat.
  task answer_fence_rounds(int offsets[$]);
    longint unsigned l         [$];
    int              owners    [$];
    int              owner;
    int              waited;
    int              judged;
    int              gap;
    int              offset;
    longint unsigned data_edge;
    longint unsigned fence_edge;
    bit      [511:0] owner_data;
    bit              dropped   [$];
    string           rounds;

    owners = '{1, 2, 4, 5, 6, 7, 9, 10, 11};
    if (offsets.size() > owners.size()) begin
      tb_error($sformatf("%0d rounds asked, %0d owners", offsets.size(), owners.size()));
      return;
    end
    slice_lines(0, 64'h3_4000, offsets.size(), l);
    bring_up();
    judged = 0;
    rounds = "";

    foreach (offsets[k]) begin
      owner = owners[k];
      env.agent[owner].expect_errors = 1;

      phase = $sformatf("round %0d: line in M at agent %0d", k, owner);
      env.agent[owner].store(l[k]);
      wait_state(owner, l[k], L2_M, 2000);
      owner_data = env.agent[owner].lines[l[k]].data;

      phase = $sformatf("round %0d: GetS of agent 0 with its forward held", k);
      env.agent[owner].hold_line[l[k]] = 1;
      env.agent[0].load(l[k]);
      waited = 0;
      while (env.agent[owner].held.size() == 0 && waited < 2000) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      if (env.agent[owner].held.size() == 0) begin
        tb_error($sformatf("Fwd-GetS of line 0x%010h never reached agent %0d", l[k] << 6, owner));
        break;
      end
      wait_cycles(4);

      // The write ends its access phase FenceWindow + 2 edges after it is
      // started and the Data's last beat is taken 3 edges after its release.
      phase = $sformatf("round %0d: Data of agent %0d aimed %0d edges before its fence", k, owner,
                        offsets[k]);
      gap = FenceWindow + 2 + FenceIngressEdges - 3 - offsets[k];
      fork
        begin
          if (gap < 0) wait_cycles(-gap);
          write_reg(REG_FENCE_SET, 32'h1 << owner);
        end
        begin
          if (gap > 0) wait_cycles(gap);
          env.agent[owner].release_line(l[k]);
        end
      join
      fence_edge = env.apb.last_edge + longint'(FenceIngressEdges);
      env.golden.fence(owner);
      wait_idle(0, 3000);
      data_edge = env.rsp_in_mon[owner].last_end;
      offset = int'(fence_edge) - int'(data_edge);
      rounds = {rounds, $sformatf(" %0d", offset)};
      if (offset != offsets[k]) begin
        tb_error($sformatf("round %0d: Data of agent %0d taken %0d edges before its fence, aimed at %0d",
                           k, owner, offset, offsets[k]));
        break;
      end

      phase = $sformatf("round %0d: Data(S) to agent 0", k);
      if (env.agent[0].state(l[k]) != L2_S) begin
        tb_error($sformatf("agent 0 holds line 0x%010h in %s, expected S", l[k] << 6,
                           env.agent[0].state(l[k]).name()));
        break;
      end
      dropped.push_back(env.agent[0].lines[l[k]].poison);
      rounds = {rounds, dropped[k] ? " dropped," : " used,"};
      judged++;
      if (!dropped[k] && env.agent[0].lines[l[k]].data != owner_data)
        tb_error($sformatf("clean Data(S) for line 0x%010h lacks the data of agent %0d", l[k] << 6,
                           owner));
      if (offset > FenceWindow && dropped[k])
        tb_error($sformatf("Data of agent %0d taken %0d edges before its fence, yet Data(S) poisoned",
                           owner, offset));
      if (offset <= 0 && !dropped[k])
        tb_error($sformatf("Data of agent %0d taken %0d edges after its fence was in force, yet used",
                           owner, -offset));
    end

    // a dropped Data is logged once as ERR_FENCED, a used one never
    phase = "error log";
    read_error_log();
    foreach (dropped[k]) begin
      int fenced_logs;
      int other_logs;
      fenced_logs = 0;
      other_logs  = 0;
      foreach (log_records[i])
        if (log_records[i][12] && int'(log_records[i][11:8]) == owners[k]) begin
          if (log_records[i][4:0] == ERR_FENCED && log_records[i][23:16] == OP_DATA) fenced_logs++;
          else other_logs++;
        end
      if (fenced_logs != int'(dropped[k]) || other_logs != 0)
        tb_error($sformatf("%s Data of agent %0d logged %0d times as ERR_FENCED and %0d times otherwise",
                           dropped[k] ? "dropped" : "used", owners[k], fenced_logs, other_logs));
    end
    if (judged != offsets.size()) tb_error($sformatf("only %0d of %0d rounds ran", judged, offsets.size()));
    figure = $sformatf("fence edge minus Data edge, and Data used or dropped, per round:%s", rounds);
    finish(5000);
  endtask

  // Rounds on both sides of the window and at both of its ends.
  task owner_data_before_fence();
    answer_fence_rounds('{40, FenceWindow + 1, FenceWindow, 12, 1, 0, -2});
  endtask

  // ==========================================================================
  // Release helpers
  // ==========================================================================

  // Messages taken on the response plane of a reset agent. It takes and
  // drops every beat until FENCE.RELEASED is set, so its model is detached.
  mailbox #(eyd_tb_msg) dropped_box;
  eyd_tb_msg            dropped       [$];
  bit                   dropping;

  task drop_for_agent(int agent_id);
    eyd_tb_msg m;
    dropped_box = new();
    dropped.delete();
    dropping = 1;
    env.agent[agent_id].clear();
    env.golden.fenced[agent_id] = 0;
    env.rsp_out_mon[agent_id].out = dropped_box;
    fork
      while (dropping) begin
        @(negedge env.clk_vif.clk);
        while (dropped_box.try_get(m)) dropped.push_back(m);
      end
    join_none
  endtask

  task stop_dropping(int agent_id);
    eyd_tb_msg m;
    while (dropped_box.try_get(m)) dropped.push_back(m);
    dropping = 0;
    env.rsp_out_mon[agent_id].out = env.agent[agent_id].rsp_box;
  endtask

  function automatic int dropped_of(int opcode, longint unsigned line);
    int n;
    n = 0;
    foreach (dropped[i])
      if (int'(dropped[i].hdr.opcode) == opcode && (dropped[i].addr() >> 6) == line) n++;
    return n;
  endfunction

  // Polls FENCE_RELEASE and FENCE until the release of the agent ends or the
  // cycle limit passes. The fence must hold while the sweep runs.
  task poll_release(int agent_id, int limit, output bit done, output longint unsigned at);
    logic [31:0] value;
    logic [31:0] fence;
    longint unsigned start;
    start = cycle;
    done  = 0;
    at    = 0;
    while (!done && cycle - start < longint'(limit)) begin
      // FENCE first, so a sweep that ends between the two reads is not a failure
      read_reg(REG_FENCE, fence);
      read_reg(REG_FENCE_RELEASE, value);
      if (value[agent_id] && !fence[agent_id])
        tb_error($sformatf("FENCE 0x%08h clears agent %0d while FENCE_RELEASE 0x%08h still runs",
                           fence, agent_id, value));
      if (!value[agent_id]) begin
        done = 1;
        at   = cycle;
      end
    end
  endtask

  // ERR_FENCED records of a source and line, popped from the log FIFO
  task count_fenced_records(int source, longint unsigned line, output int n);
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] alo;
    logic [31:0] ahi;
    n = 0;
    read_reg(REG_ERR_LOG_STATUS, status);
    for (int k = 0; k < int'(status[4:0]); k++) begin
      read_reg(REG_ERR_LOG_INFO, info);
      read_reg(REG_ERR_LOG_ALO, alo);
      read_reg(REG_ERR_LOG_AHI, ahi);
      write_reg(REG_ERR_LOG_POP, 32'h1);
      if (info[4:0] == ERR_FENCED && info[12] && int'(info[11:8]) == source &&
          ({ahi[7:0], alo} >> 6) == line)
        n++;
    end
  endtask

  // ==========================================================================
  // release_queued_request
  // ==========================================================================

  // Agent 6 owns 60 lines of slice 1 and holds the forwards that agents 2 to
  // 5 cause, so every request tracker of the slice is busy. A GetS of agent 1
  // waits for a tracker when agent 1 is fenced, reset and released. The
  // release must wait until the GetS has had its ERR_FENCED response, which
  // the egress of the released agent may discard, and the reset agent must
  // never be offered Data for it.
  // Note that the release cannot end while the GetS waits for its tracker.
  // A request left waiting ages out at the slice arbiter and then wins every
  // slot over the sweep steps, so the sweep of slice 1 stands still until the
  // GetS has its tracker. The case therefore also passes without the ingress
  // and crossbar terms of the release wait, and the release ends about 5,700
  // cycles after the forwards are answered, with 10,000 and with 30,000
  // cycles of hold alike.
  task release_queued_request();
    longint unsigned a      [$];
    longint unsigned x;
    longint unsigned write_at;
    longint unsigned done_at;
    logic   [31:0]   value;
    bit              done;
    int              records;
    bit              found;
    dir_entry_t      entry;
    slice_lines(1, 64'h4_0000, 61, a);
    x = a.pop_back();
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'd40000);
    for (int s = 2; s <= 5; s++) write_reg(REG_SRC_QUOTA + 16'(4 * s), 32'd15);

    phase = "agent 6 owns 60 lines";
    foreach (a[i]) env.agent[6].store(a[i]);
    foreach (a[i]) wait_state(6, a[i], L2_M, 4000);
    foreach (a[i]) env.agent[6].hold_line[a[i]] = 1;

    phase = "agents 2 to 5 take every request tracker";
    foreach (a[i]) env.agent[2+i/15].store(a[i]);
    begin
      int waited;
      waited = 0;
      while (env.agent[6].held.size() < 60 && waited < 4000) begin
        wait_cycles(1);
        waited++;
      end
      if (env.agent[6].held.size() != 60)
        tb_error($sformatf("agent 6 holds %0d forwards, expected 60", env.agent[6].held.size()));
    end

    phase = "GetS of agent 1 waits for a tracker";
    begin
      int headers;
      int waited;
      headers = env.req_mon[1].messages;
      env.agent[1].load(x);
      waited = 0;
      while (env.req_mon[1].messages == headers && waited < 200) begin
        wait_cycles(1);
        waited++;
      end
      if (env.req_mon[1].messages == headers) tb_error("header of the GetS of agent 1 not taken");
    end
    wait_cycles(50);

    phase = "fence and reset of agent 1";
    write_reg(REG_FENCE_SET, 32'h0000_0002);
    env.golden.fence(1);
    set_model_fences(16'h0002);
    drop_for_agent(1);
    wait_cycles(FenceSettleCycles + 1);

    phase = "release of agent 1";
    write_reg(REG_FENCE_RELEASE, 32'h0000_0002);
    write_at = cycle;
    // answered 30,000 cycles after the release rather than the case's 10,000
    fork
      begin
        wait_cycles(30000);
        foreach (a[i]) env.agent[6].release_line(a[i]);
      end
    join_none
    poll_release(1, 60000, done, done_at);
    if (!done) tb_error("release of agent 1 still running 60000 cycles after FENCE_RELEASE");
    tb_note($sformatf("release of agent 1 took %0d cycles", done_at - write_at));
    foreach (dropped[i])
      tb_note($sformatf("agent 1 dropped %s %0d cycles after FENCE_RELEASE", dropped[i].show(),
                        dropped[i].stamp - write_at));
    // The GetS has a tracker only once the forwards are answered, after the
    // sweep has started, so the egress may discard its error response.
    if (done_at < write_at + 30000)
      tb_error($sformatf("release ended %0d cycles after FENCE_RELEASE, before the GetS of agent 1 could have a tracker",
                         done_at - write_at));
    if (dropped_of(OP_ERR_RSP, x) > 1)
      tb_error($sformatf("%0d error responses for the GetS of agent 1 taken, expected at most 1",
                         dropped_of(OP_ERR_RSP, x)));
    read_reg(REG_FENCE, value);
    if (value[1] || !value[16+1])
      tb_error($sformatf("FENCE 0x%08h after the release of agent 1", value));
    stop_dropping(1);
    set_model_fences(16'h0);

    phase = "old requests of agents 2 to 5 complete";
    for (int s = 2; s <= 5; s++) wait_idle(s, 20000);
    wait_cycles(200);
    if (dropped_of(OP_DATA_RSP, x) != 0)
      tb_error($sformatf("Data for line 0x%010h offered to reset agent 1 while it dropped beats",
                         x << 6));

    phase = "error log and directory";
    count_fenced_records(1, x, records);
    if (records != 1)
      tb_error($sformatf("%0d ERR_FENCED records of source 1 for line 0x%010h, expected 1",
                         records, x << 6));
    dir_entry_of(x, found, entry);
    if (eyd_ref_dir_check(x << 6, int'(found), int'(entry.state), int'(entry.owner),
                          int'(entry.sharers), int'(entry.dirty), int'(entry.poison)) != 0)
      tb_error({"directory of the queued line: ", eyd_ref_error()});
    if (found && entry.state != DIR_I)
      tb_error($sformatf("line 0x%010h reads %s after the fenced GetS, expected I", x << 6,
                         entry.state.name()));

    phase = "first access after the release";
    env.agent[1].load(x);
    wait_state(1, x, L2_E, 3000);
    if (env.agent[1].lines[x].poison)
      tb_error($sformatf("Data(E) for line 0x%010h poisoned", x << 6));
    finish(20000);
  endtask

  // ==========================================================================
  // release_queued_response
  // ==========================================================================

  // Data(E) for a GetS of agent 1 waits at the head of its rsp_out queue
  // with ready low while agent 1 is fenced, reset and released. The fence
  // must hold until the agent has taken that Data.
  task release_queued_response();
    longint unsigned l       [$];
    longint unsigned x;
    longint unsigned done_at;
    logic   [31:0]   value;
    bit              done;
    bit              found;
    dir_entry_t      entry;
    slice_lines(1, 64'h4_8000, 1, l);
    x = l[0];
    bring_up();

    phase = "Data(E) offered to agent 1 and not taken";
    env.rsp_rx[1].hold = 1;
    env.agent[1].load(x);
    begin
      int waited;
      waited = 0;
      while (!env.rsp_rx[1].vif.valid && waited < 2000) begin
        wait_cycles(1);
        waited++;
      end
      if (!env.rsp_rx[1].vif.valid) tb_error("no response offered to agent 1");
    end

    phase = "fence and reset of agent 1";
    write_reg(REG_FENCE_SET, 32'h0000_0002);
    env.golden.fence(1);
    set_model_fences(16'h0002);
    drop_for_agent(1);
    wait_cycles(FenceSettleCycles + 1);

    phase = "release of agent 1 with the Data still queued";
    write_reg(REG_FENCE_RELEASE, 32'h0000_0002);
    poll_release(1, 10000, done, done_at);
    if (done)
      tb_error($sformatf("release of agent 1 ended at cycle %0d with Data(E) for 0x%010h queued",
                         done_at, x << 6));

    phase = "agent 1 takes and drops the Data";
    env.rsp_rx[1].hold = 0;
    if (!done) poll_release(1, 4000, done, done_at);
    if (!done) tb_error("release of agent 1 still running after its queue drained");
    read_reg(REG_FENCE, value);
    if (value[1] || !value[16+1])
      tb_error($sformatf("FENCE 0x%08h after the release of agent 1", value));
    stop_dropping(1);
    if (dropped_of(OP_DATA_RSP, x) != 1)
      tb_error($sformatf("agent 1 took %0d Data responses for 0x%010h while reset, expected 1",
                         dropped_of(OP_DATA_RSP, x), x << 6));
    set_model_fences(16'h0);

    phase = "directory after the sweep";
    check_dir("lost E copy of agent 1", x, DIR_V, 0, '0, 1, 1);

    phase = "first access after the release";
    env.agent[1].load(x);
    wait_state(1, x, L2_E, 3000);
    if (!env.agent[1].lines[x].poison)
      tb_error($sformatf("Data(E) for line 0x%010h after the lost copy not poisoned", x << 6));
    dir_entry_of(x, found, entry);
    if (!found || entry.state != DIR_E || entry.owner != 4'd1)
      tb_error($sformatf("line 0x%010h reads %s owner %0d, expected E owner 1", x << 6,
                         found ? entry.state.name() : "absent", entry.owner));
    finish(5000);
  endtask

  // ==========================================================================
  // release_duplicate_response
  // ==========================================================================

  // Agent 9 has the Data(E) of a GetS waiting in its egress queue when it
  // sends the same GetS again. The duplicate takes no tracker, and its
  // ERR_DUPLICATE waits in the output queue of slice 1, because agent 3 takes
  // nothing on its response plane and four Data(E) for agent 3 fill its
  // egress queue and the slice's boundary queue. Agent 9 is then fenced,
  // reset and released. Every sweep ends while the error response still waits
  // in the slice, and the release must wait for it until agent 3 takes its
  // Data and the ERR_DUPLICATE has left the block, delivered to the reset
  // agent before FENCE.RELEASED or discarded by its egress.
  task release_duplicate_response();
    longint unsigned l        [$];
    longint unsigned x;
    longint unsigned fresh;
    longint unsigned write_at;
    longint unsigned done_at;
    logic   [31:0]   value;
    bit              done;
    int              count;
    slice_lines(1, 64'h6_8000, 6, l);
    x     = l.pop_front();
    fresh = l.pop_back();
    bring_up();
    dup_begin(1);

    phase = "four lines of slice 1 valid in the LLC";
    foreach (l[i]) env.agent[3].load(l[i]);
    foreach (l[i]) wait_state(3, l[i], L2_E, 3000);
    foreach (l[i]) env.agent[3].evict(l[i]);
    foreach (l[i]) wait_state(3, l[i], L2_I, 3000);
    wait_idle(3, 2000);

    phase = "Data(E) of agent 9 held in its egress queue";
    env.rsp_rx[9].hold = 1;
    dup_send(OP_GETS, 'h31, x);
    dup_wait_offered(vif_rsp_out[9], 2000);

    phase = "agent 3 fills the response boundary queue of slice 1";
    env.rsp_rx[3].hold = 1;
    foreach (l[i]) env.agent[3].load(l[i]);
    dup_wait_offered(vif_rsp_out[3], 2000);
    wait_cycles(200);

    phase = "duplicate GetS of agent 9";
    dup_send(OP_GETS, 'h32, x);
    dup_wait_header('h32, 200);
    wait_cycles(200);
    dup_sort();
    if (dup_got.size() != 0) tb_error("agent 9 took a response while its port was held");

    phase = "fence and reset of agent 9";
    write_reg(REG_FENCE_SET, 32'h1 << 9);
    env.golden.fence(9);
    set_model_fences(16'h1 << 9);
    env.rsp_rx[9].hold = 0;
    wait_cycles(FenceSettleCycles + 1);

    phase = "release of agent 9 with its ERR_DUPLICATE in slice 1";
    write_reg(REG_FENCE_RELEASE, 32'h1 << 9);
    write_at = cycle;
    poll_release(9, 20000, done, done_at);
    dup_sort();
    if (done)
      tb_error($sformatf("release of agent 9 ended %0d cycles after FENCE_RELEASE with %s",
                         done_at - write_at, dup_got.exists('h32) ?
                         "its ERR_DUPLICATE taken" : "its ERR_DUPLICATE still in the block"));
    if (dup_got.exists('h32)) tb_error("ERR_DUPLICATE passed agent 3's full queues");

    phase = "agent 3 takes its Data";
    env.rsp_rx[3].hold = 0;
    if (!done) poll_release(9, 4000, done, done_at);
    if (!done) tb_error("release of agent 9 still running after the queues drained");
    wait_cycles(100);
    dup_sort();
    // an ERR_DUPLICATE not yet offered when the sweep starts may be discarded
    if (dup_got.exists('h32)) begin
      if (dup_got['h32].hdr.opcode != OP_ERR_RSP)
        tb_error($sformatf("second GetS answered with %s", dup_got['h32].show()));
      if (dup_got['h32].last_stamp >= done_at)
        tb_error($sformatf("ERR_DUPLICATE taken by agent 9 at cycle %0d, after its release at %0d",
                           dup_got['h32].last_stamp, done_at));
    end
    tb_note($sformatf("release of agent 9 took %0d cycles", done_at - write_at));
    read_reg(REG_FENCE, value);
    if (value[9] || !value[16+9])
      tb_error($sformatf("FENCE 0x%08h after the release of agent 9", value));
    set_model_fences(16'h0);
    wait_idle(3, 3000);

    // the Data queued before the fence may be delivered or not
    phase = "first request of agent 9 after the release";
    if (dup_got.exists('h31)) dup_got.delete('h31);
    dup_send(OP_GETS, 'h40, fresh);
    if (dup_got.exists('h32)) dup_expect('{OP_DATA_RSP, OP_ERR_RSP}, '{'h40, 'h32}, 3000);
    else dup_expect('{OP_DATA_RSP}, '{'h40}, 3000);
    read_count(ERR_DUPLICATE, count);
    if (count != 1) tb_error($sformatf("ERR_COUNT[DUPLICATE] %0d, expected 1", count));
    env.final_check();
  endtask

  // ==========================================================================
  // release_partial_putm
  // ==========================================================================

  // Agent 1 holds a line in M and is reset after two of the three beats of
  // its PutM. It is fenced and released. The release must drop the partly
  // taken PutM and end, and the first request of the agent afterwards must
  // be served. The line the agent owned reads as a lost copy.
  task release_partial_putm();
    longint unsigned l       [$];
    longint unsigned write_at;
    longint unsigned done_at;
    logic   [31:0]   value;
    bit              done;
    eyd_tb_msg       m;
    slice_lines(2, 64'h6_c000, 2, l);
    bring_up();

    phase = "line in M at agent 1";
    env.agent[1].store(l[0]);
    wait_state(1, l[0], L2_M, 3000);
    wait_idle(1, 2000);

    phase = "header and first data beat of a PutM, then the agent's reset";
    m = make_msg(OP_PUTM, 1, 'h5A, l[0] << 6);
    m.hdr.dirty = 1;
    for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
    for (int k = 0; k < 2; k++) begin
      @(negedge env.clk_vif.clk);
      vif_req[1].valid  = 1'b1;
      vif_req[1].data   = m.beat(k);
      vif_req[1].parity = beat_parity(m.beat(k));
      vif_req[1].last   = 1'b0;
      do @(posedge env.clk_vif.clk); while (!vif_req[1].ready);
    end
    @(negedge env.clk_vif.clk);
    vif_req[1].valid = 1'b0;

    phase = "fence of agent 1";
    write_reg(REG_FENCE_SET, 32'h0000_0002);
    env.golden.fence(1);
    set_model_fences(16'h0002);
    drop_for_agent(1);
    wait_cycles(FenceSettleCycles + 1);

    phase = "release of agent 1 with two beats of its PutM taken";
    env.req_mon[1].cut = 1;
    write_reg(REG_FENCE_RELEASE, 32'h0000_0002);
    write_at = cycle;
    poll_release(1, 20000, done, done_at);
    stop_dropping(1);
    if (!done) begin
      tb_error("release of agent 1 still running 20000 cycles after FENCE_RELEASE");
      return;
    end
    tb_note($sformatf("release of agent 1 took %0d cycles", done_at - write_at));
    if (dropped.size() != 0)
      tb_error($sformatf("reset agent 1 was offered %s", dropped[0].show()));
    read_reg(REG_FENCE, value);
    if (value[1] || !value[16+1])
      tb_error($sformatf("FENCE 0x%08h after the release of agent 1", value));
    set_model_fences(16'h0);

    phase = "first requests of agent 1 after the release";
    env.agent[1].load(l[1]);
    wait_state(1, l[1], L2_E, 3000);
    if (env.agent[1].lines[l[1]].poison)
      tb_error($sformatf("Data(E) for line 0x%010h poisoned", l[1] << 6));
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    if (!env.agent[1].lines[l[0]].poison)
      tb_error($sformatf("Data(E) for the lost line 0x%010h not poisoned", l[0] << 6));
    write_reg(REG_FENCE, 32'h1 << (16 + 1));
    check_no_errors("partial PutM and release");
    finish(5000);
  endtask

  // ==========================================================================
  // fence_release_random
  // ==========================================================================

  int churn_joined;

  // Cores 0 to 7 and accelerator 9 run random traffic on lines of every
  // slice while DMA ports 0 and 1 run coherent bursts over the same lines.
  // Accelerator 8 runs the same traffic and is fenced by software, reset
  // and released again and again. Before each reset every request it sent
  // has been answered and its transmit queues are empty, so no partly sent
  // message is left behind. Conforming agents must see no error and no
  // stale data, every release must end, and the reset agent must be offered
  // nothing after its release.
  task fence_release_random();
    longint unsigned        pool    [$];
    longint unsigned        base;
    longint unsigned        ops;
    longint unsigned        started;
    longint unsigned        released_at;
    longint unsigned        longest;
    logic            [31:0] value;
    bit              [NumAgents-1:0] done;
    int                     rounds;
    int                     requests;
    int                     waited;
    int                     churn;
    int                     unanswered;
    eyd_tb_msg              dropped_message;
    int                     conforming [$];
    string                  text;

    churn = 8;
    conforming = '{0, 1, 2, 3, 4, 5, 6, 7, 9};
    base = 64'h20_0000 >> 6;
    for (int k = 0; k < 48; k++) pool.push_back(base + longint'(k));
    set_lines(0, 3, 1, 20, pool);
    bring_up();
    env.backpressure(15);
    env.memory_latency(40, 160);
    watch_completion();

    ops = (400 + $urandom_range(200)) * length;
    foreach (conforming[i]) begin
      env.agent[conforming[i]].pool = pool;
      env.agent[conforming[i]].max_outstanding = 1 + $urandom_range(3);
      env.agent[conforming[i]].clean_ack = $urandom_range(1);
    end
    env.agent[churn].pool = pool;
    env.agent[churn].max_outstanding = 4;
    env.agent[churn].expect_errors = 1;
    requests = env.agent[churn].max_outstanding;
    foreach (conforming[i]) requests += env.agent[conforming[i]].max_outstanding;
    watch_trackers(requests, conforming.size() + 1, 2, 6);

    log_running = 1;
    fork
      log_reader();
    join_none

    phase  = "random traffic";
    joined = 0;
    foreach (conforming[i]) begin
      automatic int k = conforming[i];
      fork
        begin
          env.agent[k].run_random(ops);
          joined++;
        end
      join_none
    end
    dma_stop = 0;
    for (int p = 0; p < 2; p++) begin
      automatic int k = p;
      fork
        dma_random_bursts(k, 100000, base << 6, 48 * 64, 1);
      join_none
    end

    // fence, reset and release of the churning agent while the others run
    rounds     = 0;
    longest    = 0;
    unanswered = 0;
    while (joined != conforming.size() && errors == 0) begin
      phase = $sformatf("traffic of agent %0d before fence %0d", churn, rounds);
      churn_joined = 0;
      env.agent[churn].stop = 0;
      fork
        begin
          env.agent[churn].run_random(100000);
          churn_joined = 1;
        end
      join_none
      wait_cycles(300 + $urandom_range(900));

      phase = $sformatf("software fence %0d of agent %0d", rounds, churn);
      write_reg(REG_FENCE_SET, 32'h1 << churn);
      env.golden.fence(churn);
      set_model_fences(env.sb.fences | (16'h1 << churn));
      env.agent[churn].stop = 1;
      while (!churn_joined) @(negedge env.clk_vif.clk);
      // A response queued before the fence may be discarded, so a request
      // can stay unanswered. The transmit queues must empty, though.
      waited = 0;
      while ((env.agent[churn].outstanding != 0 || env.req_tx[churn].pending != 0 ||
              env.rsp_tx[churn].pending != 0) && waited < 3000) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      if (env.req_tx[churn].pending != 0 || env.rsp_tx[churn].pending != 0) begin
        tb_error($sformatf("fenced agent %0d still has %0d requests and %0d responses to send",
                           churn, env.req_tx[churn].pending, env.rsp_tx[churn].pending));
        break;
      end
      unanswered += env.agent[churn].outstanding;
      wait_cycles($urandom_range(200));

      phase = $sformatf("reset and release %0d of agent %0d", rounds, churn);
      // Messages the agent model has not yet handled go with its reset.
      rel_tap(churn);
      while (env.agent[churn].fwd_box.try_get(dropped_message)) rel_seen.push_back(dropped_message);
      while (env.agent[churn].rsp_box.try_get(dropped_message)) rel_seen.push_back(dropped_message);
      rel_reset_agent(churn);
      write_reg(REG_FENCE_RELEASE, 32'h1 << churn);
      started = cycle;
      rel_poll(12'h1 << churn, 20000, done, released_at);
      rel_untap(churn);
      if (!done[churn]) begin
        tb_error($sformatf("release %0d of agent %0d still running 20000 cycles after the write",
                           rounds, churn));
        break;
      end
      rel_check_none_after(churn, released_at);
      if (released_at - started > longest) longest = released_at - started;
      set_model_fences(env.sb.fences & ~(16'h1 << churn));
      write_reg(REG_FENCE, 32'h1 << (16 + churn));
      rounds++;
    end
    env.agent[churn].stop = 1;
    // The run has failed, and the traffic left behind a mismatch only keeps
    // the model busy until the watchdog.
    if (errors != 0) return;
    while (joined != conforming.size()) @(negedge env.clk_vif.clk);
    while (!churn_joined) @(negedge env.clk_vif.clk);
    env.agent[churn].stop = 0;
    dma_stop = 1;

    finish(20000);
    log_running = 0;
    wait_cycles(250);
    read_error_log();

    phase = "error log check";
    // A lost copy is written back to memory poisoned, and its next fill then
    // logs ERR_AXI_READ for ruser.
    read_reg(REG_ERR_STATUS, value);
    if ((value & ~((32'h1 << ERR_FENCED) | (32'h1 << ERR_AXI_READ))) != 0) begin
      text = "";
      foreach (log_records[i])
        if (log_records[i][4:0] != ERR_FENCED && log_records[i][4:0] != ERR_AXI_READ)
          text = {text, $sformatf(" class %0d source %0d syndrome 0x%04h;", log_records[i][4:0],
                                  log_records[i][11:8], log_records[i][31:16])};
      tb_error($sformatf("ERR_STATUS 0x%08h, only ERR_FENCED and ERR_AXI_READ expected, log:%s",
                         value, text));
    end
    foreach (log_records[i])
      if (log_records[i][12] && log_records[i][11:8] != churn)
        tb_error($sformatf("error log blames conforming source %0d with class %0d",
                           log_records[i][11:8], log_records[i][4:0]));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h at the end", value[11:0]));
    if (rounds == 0) tb_error("no fence and release round ran");
    figure = $sformatf(
        "%0d fence and release rounds, longest release %0d cycles, %0d requests of agent %0d unanswered at its resets, %0d model checks",
        rounds, longest, unanswered, churn, env.sb.calls);
  endtask

  // ==========================================================================
  // fence_rsp_under_load, fence_getm_rsp_under_load
  // ==========================================================================

  typedef struct {
    logic [31:0] info;
    logic [31:0] alo;
    logic [31:0] ahi;
    logic [31:0] synd;
  } fenced_record_t;

  // requests and responses of the agent that the test drives, by tag
  mailbox #(eyd_tb_msg) fenced_req_box;
  mailbox #(eyd_tb_msg) fenced_rsp_box;
  eyd_tb_msg            fenced_sent    [int];
  eyd_tb_msg            fenced_got     [$];
  longint unsigned      fenced_line    [int];
  int                   fenced_op      [int];
  fenced_record_t       fenced_records [$];
  bit                   fenced_log_on;
  bit                   fenced_log_done;
  bit                   fenced_log_lost;
  int                   fenced_log_peak;  // most records the FIFO was seen to hold

  function void fenced_send(int agent_id, int op, longint unsigned line);
    eyd_tb_msg m;
    int        tid;
    tid = fenced_line.size();
    fenced_line[tid] = line;
    fenced_op[tid] = op;
    m = make_msg(op, agent_id, tid, line << 6);
    env.req_tx[agent_id].send(m);
  endfunction

  function void fenced_sort();
    eyd_tb_msg m;
    while (fenced_req_box.try_get(m)) fenced_sent[int'(m.hdr.tid)] = m;
    while (fenced_rsp_box.try_get(m)) fenced_got.push_back(m);
  endfunction

  function automatic int fenced_answers(int tid);
    int n;
    n = 0;
    foreach (fenced_got[i]) if (int'(fenced_got[i].hdr.tid) == tid) n++;
    return n;
  endfunction

  function automatic eyd_tb_msg fenced_answer(int tid);
    foreach (fenced_got[i]) if (int'(fenced_got[i].hdr.tid) == tid) return fenced_got[i];
    return null;
  endfunction

  function automatic string fenced_show(int tid);
    return $sformatf("%s tag 0x%02x line 0x%010h taken at edge %0d", op_name(fenced_op[tid]), tid,
                     fenced_line[tid] << 6, fenced_sent[tid].stamp);
  endfunction

  // every record the log FIFO holds, popped
  task fenced_log_pass();
    logic           [31:0] status;
    fenced_record_t        r;
    read_reg(REG_ERR_LOG_STATUS, status);
    if (status[8]) fenced_log_lost = 1;
    if (int'(status[4:0]) > fenced_log_peak) fenced_log_peak = int'(status[4:0]);
    for (int k = 0; k < int'(status[4:0]); k++) begin
      read_reg(REG_ERR_LOG_INFO, r.info);
      read_reg(REG_ERR_LOG_ALO, r.alo);
      read_reg(REG_ERR_LOG_AHI, r.ahi);
      read_reg(REG_ERR_LOG_SYND, r.synd);
      write_reg(REG_ERR_LOG_POP, 32'h1);
      fenced_records.push_back(r);
    end
  endtask

  // The FIFO holds 16 records, so it is emptied without a pause while the
  // refusals come in.
  task fenced_log_reader();
    while (fenced_log_on) fenced_log_pass();
    fenced_log_done = 1;
  endtask

  // Agent 8 holds 24 lines of the four slices in V, having loaded each and
  // given it back with PutS, and takes every rsp_out beat from then on. The
  // test sends a request for each line, one header per cycle, and a
  // FENCE_SET write for agent 8 ends its access phase while their Data
  // responses still come out. Agent 8 goes on with requests to other lines,
  // back to back and then about one every six cycles. Every request whose
  // header is taken from the second edge after the write on must get exactly
  // one error response, and one ERR_FENCED record unless the log lost
  // records. A request taken earlier may get its Data, an error response or
  // nothing, and Data must carry the line unchanged. Cores 0 to 3 run random
  // traffic on other lines meanwhile, and with busy set agents 9 and 10 take
  // Data responses of their own hits in the same slices while the fence
  // comes. op is the opcode of every request of agent 8.
  task fence_rsp_under_load(int op, bit busy);
    localparam int Fenced = 8;
    localparam int PerSlice = 6;
    localparam int Fresh = 8;
    // header of the held lines taken at the edge that ends the write
    localparam int AtFence = 18;
    // The specification bounds the answer to a request of a conforming agent
    // (4,000 cycles from its header). A refusal at the ingress waits for no
    // tracker, and the agent takes every beat, so it is held to the same bound.
    localparam int AnswerBound = 4000;
    longint unsigned        held       [$];
    longint unsigned        fresh      [$];
    longint unsigned        pool       [$];
    longint unsigned        busy_lines [$];
    int                     busy_owner [$];
    longint unsigned        per_slice  [NumSlices][$];
    longint unsigned        fence_at;
    longint unsigned        first_after;
    longint unsigned        last_header;
    longint unsigned        longest;
    longint unsigned        now;
    int                     tid_of     [longint unsigned];
    int                     records    [int];
    int                     busy_agents[$];
    int                     cores      [$];
    int                     total;
    int                     after;
    int                     answered;
    int                     in_flight;
    int                     datas;
    int                     errs;
    int                     silent_before;
    int                     missing;
    int                     first_missing;
    int                     count;
    int                     low;
    int                     high;
    int                     events;
    string                  lost;
    bit                     at_first;
    bit                     at_second;
    logic            [31:0] value;

    // lines, taken from every slice in turn
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h8_0000, PerSlice, per_slice[s]);
    for (int k = 0; k < PerSlice; k++)
      for (int s = 0; s < NumSlices; s++) held.push_back(per_slice[s][k]);
    for (int s = 0; s < NumSlices; s++) per_slice[s].delete();
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'hA_0000, Fresh / NumSlices, per_slice[s]);
    for (int k = 0; k < Fresh / NumSlices; k++)
      for (int s = 0; s < NumSlices; s++) fresh.push_back(per_slice[s][k]);
    busy_agents = busy ? '{9, 10} : '{};
    foreach (busy_agents[i]) begin
      for (int s = 0; s < NumSlices; s++) per_slice[s].delete();
      for (int s = 0; s < NumSlices; s++)
        slice_lines(s, 64'hC_0000 + 64'h1000 * longint'(i), 2, per_slice[s]);
      for (int s = 0; s < NumSlices; s++)
        for (int k = 0; k < 2; k++) begin
          busy_lines.push_back(per_slice[s][k]);
          busy_owner.push_back(busy_agents[i]);
        end
    end
    for (int k = 0; k < 32; k++) pool.push_back((64'hE_0000 >> 6) + longint'(k));
    cores = '{0, 1, 2, 3};
    bring_up();

    phase = "held lines loaded and given back with PutS";
    foreach (held[i]) env.agent[Fenced].load(held[i]);
    foreach (held[i]) wait_state(Fenced, held[i], L2_E, 3000);
    foreach (held[i]) env.agent[Fenced].evict(held[i]);
    foreach (held[i]) wait_state(Fenced, held[i], L2_I, 3000);
    wait_idle(Fenced, 2000);
    foreach (busy_lines[i]) env.agent[busy_owner[i]].load(busy_lines[i]);
    foreach (busy_lines[i]) wait_state(busy_owner[i], busy_lines[i], L2_E, 3000);
    foreach (busy_lines[i]) env.agent[busy_owner[i]].evict(busy_lines[i]);
    foreach (busy_lines[i]) wait_state(busy_owner[i], busy_lines[i], L2_I, 3000);
    foreach (busy_agents[i]) wait_idle(busy_agents[i], 2000);
    check_no_errors("lines held in V");
    if (errors != 0) return;

    // agent 8 is driven by the test from here on
    env.agent[Fenced].expect_errors = 1;
    fenced_req_box = new();
    fenced_rsp_box = new();
    fenced_sent.delete();
    fenced_got.delete();
    fenced_line.delete();
    fenced_op.delete();
    fenced_records.delete();
    fenced_log_lost = 0;
    fenced_log_peak = 0;
    env.req_mon[Fenced].out = fenced_req_box;
    env.rsp_out_mon[Fenced].out = fenced_rsp_box;

    phase = "traffic of cores 0 to 3";
    watch_completion();
    joined = 0;
    foreach (cores[i]) begin
      automatic int c = cores[i];
      env.agent[c].pool = pool;
      env.agent[c].max_outstanding = 2;
      fork
        begin
          env.agent[c].run_random(120);
          joined++;
        end
      join_none
    end
    wait_cycles(50);

    // The write ends its access phase FenceWindow + 2 edges after it starts,
    // and the first request is sent so that header AtFence is taken there.
    phase = "requests of agent 8 with the FENCE_SET write";
    fork
      begin
        wait_cycles(FenceWindow + 1 - AtFence);
        foreach (held[i]) fenced_send(Fenced, op, held[i]);
        for (int k = 0; k < 2; k++) fenced_send(Fenced, op, fresh[k]);
        foreach (busy_lines[i]) env.agent[busy_owner[i]].load(busy_lines[i]);
      end
    join_none
    write_reg(REG_FENCE_SET, 32'h1 << Fenced);
    fence_at = env.apb.last_edge;
    env.golden.fence(Fenced);
    fenced_log_on = 1;
    fenced_log_done = 0;
    fork
      fenced_log_reader();
    join_none

    phase = "requests of agent 8 after the fence";
    while (fenced_line.size() < held.size() + 2 || env.req_tx[Fenced].pending != 0)
      @(negedge env.clk_vif.clk);
    for (int k = 2; k < Fresh; k++) begin
      // one pair back to back
      if (k != Fresh - 2) wait_cycles(6);
      fenced_send(Fenced, op, fresh[k]);
    end
    total = fenced_line.size();
    now = cycle;
    while (env.req_tx[Fenced].pending != 0 && cycle - now < 2000) @(negedge env.clk_vif.clk);
    wait_cycles(2);
    fenced_sort();
    if (fenced_sent.size() != total) begin
      tb_error($sformatf("%0d of %0d requests of agent %0d taken", fenced_sent.size(), total,
                         Fenced));
      return;
    end

    // headers at both edges around the ingress fence, with Data still due
    first_after = fence_at + longint'(FenceIngressEdges);
    at_first = 0;
    at_second = 0;
    after = 0;
    last_header = 0;
    in_flight = 0;
    foreach (fenced_sent[t]) begin
      eyd_tb_msg m;
      if (fenced_sent[t].stamp == first_after - 1) at_first = 1;
      if (fenced_sent[t].stamp == first_after) at_second = 1;
      if (fenced_sent[t].stamp >= first_after) after++;
      if (fenced_sent[t].stamp > last_header) last_header = fenced_sent[t].stamp;
      tid_of[fenced_line[t]] = t;
      m = fenced_answer(t);
      if (fenced_sent[t].stamp < first_after && (m == null || m.last_stamp > fence_at)) in_flight++;
    end
    tb_note($sformatf("FENCE_SET edge %0d, %0d requests before edge %0d (%0d not answered at the fence), %0d from it on",
                      fence_at, total - after, first_after, in_flight, after));
    if (!at_first || !at_second || in_flight < held.size() / 2)
      tb_error($sformatf("case not driven: headers at edges %0d and %0d: %0d and %0d, requests unanswered at the fence %0d",
                         first_after - 1, first_after, at_first, at_second, in_flight));

    // every request after the fence answered, or the bound passed
    phase = "error responses to agent 8";
    do begin
      @(negedge env.clk_vif.clk);
      fenced_sort();
      missing = 0;
      foreach (fenced_sent[t])
        if (fenced_sent[t].stamp >= first_after && fenced_answers(t) == 0) missing++;
    end while (missing != 0 && cycle <= last_header + longint'(AnswerBound));
    // a second answer would come close behind the first
    wait_cycles(200);
    fenced_sort();
    now = cycle;

    // ========================================================================
    // Responses
    // ========================================================================

    foreach (fenced_got[i])
      if (!fenced_sent.exists(int'(fenced_got[i].hdr.tid)))
        tb_error($sformatf("agent %0d took %s at edge %0d for a tag it never sent", Fenced,
                           fenced_got[i].show(), fenced_got[i].last_stamp));

    missing = 0;
    first_missing = -1;
    foreach (fenced_sent[t])
      if (fenced_sent[t].stamp >= first_after && fenced_answers(t) == 0) begin
        missing++;
        if (first_missing < 0) first_missing = t;
      end
    if (missing != 0)
      tb_error($sformatf({"agent %0d took every rsp_out beat, yet %0d of the %0d requests taken from ",
                          "edge %0d (2 after the FENCE_SET edge %0d) on got no error response by ",
                          "edge %0d; first: %s, expected an error response within %0d cycles"},
                         Fenced, missing, after, first_after, fence_at, now,
                         fenced_show(first_missing), AnswerBound));

    answered = 0;
    longest = 0;
    datas = 0;
    errs = 0;
    silent_before = 0;
    foreach (fenced_sent[t]) begin
      eyd_tb_msg m;
      eyd_tb_msg want;
      bit        late;
      late = fenced_sent[t].stamp >= first_after;
      m = fenced_answer(t);
      if (fenced_answers(t) > 1)
        tb_error($sformatf("%s: %0d responses, expected at most one", fenced_show(t),
                           fenced_answers(t)));
      if (m == null) begin
        if (late)
          tb_error($sformatf("%s, after the fence: no error response by edge %0d", fenced_show(t),
                             now));
        else silent_before++;
        continue;
      end
      if (late && m.hdr.opcode != OP_ERR_RSP) begin
        tb_error($sformatf("%s, after the fence: got %s, expected an error response",
                           fenced_show(t), m.show()));
        continue;
      end
      want = make_msg(int'(m.hdr.opcode), 0, t, fenced_line[t] << 6);
      if (m.hdr.opcode == OP_DATA_RSP) begin
        datas++;
        want.hdr.grant = op == OP_GETS ? GRANT_E : GRANT_M;
        if (m.line != env.golden.current(fenced_line[t]))
          tb_error($sformatf("%s: Data carries %h, the line holds %h", fenced_show(t), m.line,
                             env.golden.current(fenced_line[t])));
      end else if (m.hdr.opcode == OP_ERR_RSP) begin
        if (!late) errs++;
      end else begin
        tb_error($sformatf("%s: got %s on rsp_out", fenced_show(t), m.show()));
        continue;
      end
      if (m.hdr != want.hdr)
        tb_error($sformatf("%s: header %h, expected %h", fenced_show(t), m.hdr, want.hdr));
      if (late) begin
        answered++;
        if (m.last_stamp - fenced_sent[t].stamp > longest)
          longest = m.last_stamp - fenced_sent[t].stamp;
        if (m.last_stamp - fenced_sent[t].stamp > longint'(AnswerBound))
          tb_error($sformatf("%s: error response taken at edge %0d, %0d cycles after the header, limit %0d",
                             fenced_show(t), m.last_stamp, m.last_stamp - fenced_sent[t].stamp,
                             AnswerBound));
      end
    end

    // ========================================================================
    // Error log and counters
    // ========================================================================

    // A record can be lost only with OVERFLOW set, and the counter still
    // counts its event. Each request has one event at most, and every
    // request after the fence has one, so without OVERFLOW each of them
    // has its record.
    phase = "ERR_FENCED records";
    fenced_log_on = 0;
    while (!fenced_log_done) @(negedge env.clk_vif.clk);
    wait_cycles(16);
    fenced_log_pass();
    foreach (fenced_records[i]) begin
      fenced_record_t  r;
      longint unsigned line;
      int              t;
      r = fenced_records[i];
      line = {r.ahi[7:0], r.alo} >> 6;
      if (r.info[4:0] != ERR_FENCED || !r.info[12] || int'(r.info[11:8]) != Fenced ||
          !tid_of.exists(line) || r.alo[5:0] != '0) begin
        tb_error($sformatf("log record INFO 0x%08h address 0x%02h%08h SYND 0x%04h is no ERR_FENCED of agent %0d at a line it requested",
                           r.info, r.ahi[7:0], r.alo, r.synd[15:0], Fenced));
        continue;
      end
      t = tid_of[line];
      records[t] = records.exists(t) ? records[t] + 1 : 1;
      // a miss taken before the fence may end on its memory read instead
      if (r.synd[15:0] != 16'(fenced_op[t]) &&
          !(r.synd[15:0] == 16'(OP_DATA_RSP) && t >= held.size() && fenced_sent[t].stamp < first_after))
        tb_error($sformatf("ERR_FENCED record of %s has syndrome 0x%04h, expected the opcode 0x%02h",
                           fenced_show(t), r.synd[15:0], fenced_op[t]));
    end
    foreach (fenced_sent[t]) begin
      eyd_tb_msg m;
      int        n;
      n = records.exists(t) ? records[t] : 0;
      m = fenced_answer(t);
      if (n > 1 || fenced_sent[t].stamp >= first_after && n != 1 && !fenced_log_lost)
        tb_error($sformatf("%s: %0d ERR_FENCED records, expected %0d", fenced_show(t), n,
                           fenced_sent[t].stamp >= first_after || n > 1 ? 1 : 0));
      else if (m != null && m.hdr.opcode == OP_DATA_RSP && n != 0)
        tb_error($sformatf("%s: answered with Data, yet logged as ERR_FENCED", fenced_show(t)));
      else if (m != null && m.hdr.opcode == OP_ERR_RSP && n != 1 && !fenced_log_lost)
        tb_error($sformatf("%s: answered with an error response, yet no ERR_FENCED record",
                           fenced_show(t)));
    end

    // one event for each request after the fence and each one refused before it
    low  = after + errs;
    high = total - datas;
    for (int c = 0; c < NumErrClasses; c++) begin
      err_class_e cls;
      cls = err_class_e'(c);
      read_count(cls, count);
      if (cls != ERR_FENCED && count != 0)
        tb_error($sformatf("ERR_COUNT[%s] reads %0d, expected 0", cls.name(), count));
      else if (cls == ERR_FENCED && (count < low || count > high ||
                                     !fenced_log_lost && count != fenced_records.size()))
        tb_error($sformatf("ERR_COUNT[ERR_FENCED] reads %0d, expected %0d to %0d, %0d records read, OVERFLOW %0d",
                           count, low, high, fenced_records.size(), fenced_log_lost));
      if (cls == ERR_FENCED) events = count;
    end
    read_reg(REG_ERR_STATUS, value);
    if (value != 32'h1 << ERR_FENCED)
      tb_error($sformatf("ERR_STATUS 0x%08h, expected ERR_FENCED alone", value));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'(1) << Fenced)
      tb_error($sformatf("FENCE 0x%08h, expected agent %0d fenced", value, Fenced));

    phase = "traffic of the other agents";
    now = cycle;
    while (joined != cores.size() && cycle - now < 20000) @(negedge env.clk_vif.clk);
    if (joined != cores.size()) tb_error("random traffic of cores 0 to 3 did not end");
    lost = "";
    if (fenced_log_lost) lost = " (OVERFLOW set)";
    figure = $sformatf(
        "FENCE_SET edge %0d; %0d of %0d requests of agent %0d from edge %0d on answered with an error response, longest %0d cycles; before it %0d Data, %0d error responses, %0d unanswered; ERR_COUNT[ERR_FENCED] %0d, %0d records read%s, at most %0d held in the log",
        fence_at, answered, after, Fenced, first_after, longest, datas, errs, silent_before,
        events, fenced_records.size(), lost, fenced_log_peak);
    finish(5000);
  endtask
