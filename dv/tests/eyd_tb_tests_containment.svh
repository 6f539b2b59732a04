// ============================================================================
// eyd_tb_tests_containment.svh : timeouts, fences and error accounting
// ============================================================================

  task run_containment(output bit found);
    found = 1;
    case (name)
      "fwd_timeout_silent_owner":         fwd_timeout_silent_owner();
      "inv_timeout_silent_sharer":        inv_timeout_silent_sharer(0);
      "fenced_agent_messages":            inv_timeout_silent_sharer(1);
      "egress_drain_within_limit":        egress_drain(64, 16, 0, 0, 0);
      "egress_timeout_programmed":        egress_drain(2000, 100, 1, 2000, 6000);
      "dr18_early_inv_then_e_grant":      dr18_early_inv_then_e_grant();
      "dr19_fenced_requester_owner_data": dr19_fenced_requester_owner_data();
      "dr20_lost_copy_evict_reread":      dr20_lost_copy_evict_reread();
      "dr21_write_fails_twice":           dr21_write_fails_twice();
      "dr22_slow_drain":                  egress_drain(EgressTimeoutReset, EgressTimeoutReset - 1, 1,
                                                       EgressTimeoutReset, 3000);
      "error_burst_all_ports":            error_burst_all_ports();
      "victim_dirty_s_two_acks":          victim_dirty_s_two_acks();
      "duplicate_gets_shared_hit":        duplicate_gets_shared_hit();
      "duplicate_gets_valid_hit":         duplicate_gets_valid_hit();
      "duplicate_gets_behind_full_set":   duplicate_gets_behind_full_set();
      "duplicate_gets_at_quota":          duplicate_gets_at_quota();
      "duplicate_gets_crowded_slice":     duplicate_gets_crowded_slice();
      "fwd_gets_owner_inv_ack":           fwd_gets_owner_inv_ack();
      default:                            found = 0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // the agent stops answering, and its forwards go to the test instead
  function void silence(int agent_id, mailbox #(eyd_tb_msg) tap);
    env.fwd_mon[agent_id].out = tap;
    env.agent[agent_id].silent = 1;
    env.golden.fence(agent_id);
  endfunction

  task wait_message(mailbox #(eyd_tb_msg) box, int op, int limit, output eyd_tb_msg m);
    eyd_tb_msg got;
    m = null;
    for (int waited = 0; waited < limit && m == null; waited++) begin
      @(negedge env.clk_vif.clk);
      while (m == null && box.try_get(got)) if (int'(got.hdr.opcode) == op) m = got;
    end
    if (m == null) tb_error($sformatf("no %s seen within %0d cycles", op_name(op), limit));
  endtask

  // every class counter reads as expected; ERR_FENCED is skipped when free
  task check_counts(string what, input int expected[NumErrClasses], bit fenced_free);
    int         count;
    err_class_e cls;
    for (int c = 0; c < NumErrClasses; c++) begin
      cls = err_class_e'(c);
      read_count(cls, count);
      if (fenced_free && cls == ERR_FENCED) continue;
      if (count != expected[c])
        tb_error($sformatf("%s: ERR_COUNT[%s] reads %0d, expected %0d", what, cls.name(), count,
                           expected[c]));
    end
  endtask

  function automatic int logged_from(err_class_e cls, int source);
    int n;
    n = 0;
    foreach (log_records[i])
      if (log_records[i][4:0] == cls && log_records[i][12] && int'(log_records[i][11:8]) == source)
        n++;
    return n;
  endfunction

  // The home times out between FWD_TIMEOUT - 128 and FWD_TIMEOUT cycles
  // after the forward was offered; the response path adds a few more.
  function void check_timeout_window(string what, longint unsigned offered, longint unsigned done,
                                     int timeout);
    longint unsigned took;
    took = done - offered;
    if (took + 128 < longint'(timeout) || took > longint'(timeout) + 100)
      tb_error($sformatf(
               "%s completed %0d cycles after its forward, FWD_TIMEOUT is %0d", what, took, timeout));
  endfunction

  // ==========================================================================
  // Forward timeout on a silent owner
  // ==========================================================================

  // Two silent owners in M, each under its own programmed timeout: a GetM and
  // a GetS complete poisoned from the LLC copy and each owner is fenced.
  task fwd_timeout_silent_owner();
    longint unsigned             x        [$];
    mailbox #(eyd_tb_msg)        tap      [2];
    eyd_tb_msg                   forward  [2];
    int                          timeout  [2];
    int                          owner    [2];
    int                          requester[2];
    int                          expected [NumErrClasses];
    longint unsigned             done;
    logic                 [31:0] value;

    timeout   = '{300, 1600};
    owner     = '{8, 9};
    requester = '{0, 1};
    slice_lines(1, 64'h2_4000, 1, x);
    slice_lines(2, 64'h2_4000, 1, x);
    bring_up();

    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("silent owner %0d, FWD_TIMEOUT %0d", owner[k], timeout[k]);
      write_reg(REG_FWD_TIMEOUT, 32'(timeout[k]));
      read_reg(REG_FWD_TIMEOUT, value);
      if (value != 32'(timeout[k])) tb_error($sformatf("FWD_TIMEOUT reads %0d", value));
      wait_cycles(8);
      env.agent[owner[k]].store(x[k]);
      wait_state(owner[k], x[k], L2_M, 2000);

      tap[k] = new();
      silence(owner[k], tap[k]);
      if (k == 0) env.agent[requester[k]].store(x[k]);
      else env.agent[requester[k]].load(x[k]);
      wait_message(tap[k], k == 0 ? OP_FWD_GETM : OP_FWD_GETS, 500, forward[k]);
      set_model_fences(env.sb.fences | (16'(1) << owner[k]));
      wait_idle(requester[k], timeout[k] + 1000);
      done = cycle;
      if (forward[k] != null) check_timeout_window(phase, forward[k].stamp, done, timeout[k]);
      if (!env.agent[requester[k]].lines[x[k]].poison)
        tb_error($sformatf("%s: requester got clean data from the LLC copy", phase));
      read_reg(REG_FENCE, value);
      if (!value[owner[k]]) tb_error($sformatf("%s: FENCE 0x%08h", phase, value));
    end

    // the LLC copies stay poisoned for later readers
    phase = "later readers";
    for (int k = 0; k < 2; k++) begin
      env.agent[2].load(x[k]);
      wait_idle(2, 3000);
      if (!env.agent[2].lines[x[k]].poison)
        tb_error($sformatf("line 0x%010h read clean after its owner timed out", x[k] << 6));
    end

    phase = "error log";
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h300)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0x300", value[11:0]));
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_FWD_TIMEOUT] = 2;
    check_counts("silent owners", expected, 0);
    read_error_log();
    for (int k = 0; k < 2; k++) begin
      if (logged_from(ERR_FWD_TIMEOUT, owner[k]) != 1)
        tb_error($sformatf("error log holds %0d ERR_FWD_TIMEOUT records of agent %0d, expected 1",
                           logged_from(ERR_FWD_TIMEOUT, owner[k]), owner[k]));
      foreach (log_records[i])
        if (log_records[i][4:0] == ERR_FWD_TIMEOUT && int'(log_records[i][11:8]) == owner[k] &&
            forward[k] != null && log_records[i][23:16] != forward[k].hdr.tid)
          tb_error($sformatf(
                   "ERR_FWD_TIMEOUT of agent %0d names tracker 0x%02h, its forward had 0x%02h",
                   owner[k], log_records[i][23:16], forward[k].hdr.tid));
    end
    finish(5000);
  endtask

  // ==========================================================================
  // Invalidation timeout on a silent sharer, and the fenced agent's messages
  // ==========================================================================

  task inv_timeout_silent_sharer(bit messages);
    longint unsigned             x       [$];
    mailbox #(eyd_tb_msg)        tap;
    mailbox #(eyd_tb_msg)        seen;
    eyd_tb_msg                   inv;
    eyd_tb_msg                   m;
    int                          expected[NumErrClasses];
    int                          answered[4];
    logic                 [31:0] value;
    int                          timeout;

    timeout = 400;
    slice_lines(0, 64'h2_8000, 3, x);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'(timeout));
    wait_cycles(8);

    phase = "sharers 0 and 9";
    env.agent[0].load(x[0]);
    wait_state(0, x[0], L2_E, 2000);
    env.agent[9].load(x[0]);
    wait_state(9, x[0], L2_S, 2000);
    wait_state(0, x[0], L2_S, 2000);

    phase = "GetM invalidates a silent sharer";
    tap = new();
    silence(9, tap);
    env.agent[1].store(x[0]);
    wait_message(tap, OP_INV, 500, inv);
    set_model_fences(16'(1) << 9);
    wait_idle(1, timeout + 1000);
    if (inv != null) check_timeout_window(phase, inv.stamp, cycle, timeout);
    if (env.agent[1].state(x[0]) != L2_M || env.agent[1].lines[x[0]].poison)
      tb_error($sformatf("GetM ended in %s poison %0d, expected M with clean data",
                         env.agent[1].state(x[0]).name(), env.agent[1].lines[x[0]].poison));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h200)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0x200", value[11:0]));
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_FWD_TIMEOUT] = 1;

    if (messages) begin
      // requests of the fenced agent get error responses, its answers are dropped
      phase = "messages of the fenced agent";
      seen = new();
      env.rsp_out_mon[9].out = seen;
      m = make_msg(OP_GETS, 9, 8'hA0, x[2] << 6);
      env.req_tx[9].send(m);
      m = make_msg(OP_GETM, 9, 8'hA1, x[0] << 6);
      env.req_tx[9].send(m);
      m = make_msg(OP_PUTM, 9, 8'hA2, x[0] << 6);
      for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
      m.hdr.dirty = 1;
      env.req_tx[9].send(m);
      m = make_msg(OP_PUTS, 9, 8'hA3, x[1] << 6);
      env.req_tx[9].send(m);
      m = make_msg(OP_DATA, 9, inv != null ? int'(inv.hdr.tid) : 0, x[0] << 6);
      for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
      m.hdr.dirty = 1;
      env.rsp_tx[9].send(m);
      m = make_msg(OP_INV_ACK, 9, inv != null ? int'(inv.hdr.tid) : 0, x[0] << 6);
      env.rsp_tx[9].send(m);
      answered = '{0, 0, 0, 0};
      for (int waited = 0; waited < 2000; waited++) begin
        @(negedge env.clk_vif.clk);
        while (seen.try_get(m)) begin
          if (m.hdr.opcode == OP_ERR_RSP && m.hdr.tid >= 8'hA0 && m.hdr.tid <= 8'hA3)
            answered[m.hdr.tid-8'hA0]++;
          else tb_error($sformatf("fenced agent 9 got %s", m.show()));
        end
      end
      foreach (answered[k])
        if (answered[k] != 1)
          tb_error($sformatf(
                   "request 0x%02h of the fenced agent got %0d error responses, expected 1",
                   8'hA0 + k, answered[k]));
      expected[ERR_FENCED] = 6;

      // nothing the fenced agent sent reached a line
      env.agent[2].load(x[0]);
      wait_idle(2, 3000);
      env.agent[3].load(x[2]);
      wait_state(3, x[2], L2_E, 3000);
      if (env.agent[2].lines[x[0]].poison) tb_error("line read poisoned after fenced messages");
    end

    phase = "error counters";
    check_counts(messages ? "fenced agent messages" : "silent sharer", expected, 0);
    read_error_log();
    if (logged_from(ERR_FWD_TIMEOUT, 9) != 1)
      tb_error($sformatf("error log holds %0d ERR_FWD_TIMEOUT records of agent 9, expected 1",
                         logged_from(ERR_FWD_TIMEOUT, 9)));
    if (messages && logged_from(ERR_FENCED, 9) != 6)
      tb_error($sformatf("error log holds %0d ERR_FENCED records of agent 9, expected 6",
                         logged_from(ERR_FENCED, 9)));
    finish(5000);
  endtask

  // ==========================================================================
  // Owner answers a Fwd-GetS with an Inv-Ack
  // ==========================================================================

  // Agent 8 holds the line clean in E and gives it up when the Fwd-GetS of
  // agent 1 comes. The home answers from its own copy with Data(S) and
  // records agent 1 alone as sharer, so a later GetM invalidates only agent 1.
  task fwd_gets_owner_inv_ack();
    longint unsigned             x      [$];
    mailbox #(eyd_tb_msg)        tap;
    eyd_tb_msg                   forward;
    eyd_tb_msg                   ack;
    bit                          found;
    dir_entry_t                  entry;

    slice_lines(3, 64'h2_c000, 1, x);
    bring_up();

    phase = "owner 8 in E";
    env.agent[8].load(x[0]);
    wait_state(8, x[0], L2_E, 2000);
    dir_entry_of(x[0], found, entry);
    if (!found || entry.state != DIR_E || entry.owner != 4'd8)
      tb_error($sformatf("line 0x%010h reads %s owner %0d before the GetS", x[0] << 6,
                         entry.state.name(), entry.owner));

    phase = "Fwd-GetS answered with an Inv-Ack";
    tap = new();
    env.fwd_mon[8].out = tap;
    env.agent[1].load(x[0]);
    wait_message(tap, OP_FWD_GETS, 500, forward);
    env.fwd_mon[8].out = env.agent[8].fwd_box;
    if (forward != null) begin
      env.agent[8].set(x[0], L2_I);
      ack = make_msg(OP_INV_ACK, 8, int'(forward.hdr.tid), x[0] << 6);
      env.rsp_tx[8].send(ack);
    end
    wait_idle(1, 2000);
    if (env.agent[1].state(x[0]) != L2_S || env.agent[1].lines[x[0]].poison)
      tb_error($sformatf("GetS ended in %s poison %0d, expected S with clean data",
                         env.agent[1].state(x[0]).name(), env.agent[1].lines[x[0]].poison));
    wait_cycles(20);
    check_dir("after the Inv-Ack", x[0], DIR_S, 0, 12'h002, 0, 0);

    // an Inv to agent 8 here fails in the model, which has it out of the sharers
    phase = "GetM behind the Inv-Ack";
    env.agent[2].store(x[0]);
    wait_state(2, x[0], L2_M, 2000);
    if (env.agent[1].state(x[0]) != L2_I)
      tb_error($sformatf("agent 1 kept the line in %s after the GetM",
                         env.agent[1].state(x[0]).name()));
    wait_cycles(20);
    check_dir("after the GetM", x[0], DIR_M, 2, 12'h000, 0, 0);

    phase = "error counters";
    check_no_errors("Fwd-GetS answered with an Inv-Ack");
    finish(5000);
  endtask

  // ==========================================================================
  // Egress drain counter
  // ==========================================================================

  // Agent 4 takes one response beat every pace cycles while it keeps 16 misses
  // open in slice 2, and agent 5 works on other lines of that slice.
  task egress_drain(int limit, int pace, bit fence_expected, int fence_lo, int fence_hi);
    longint unsigned             own     [$];
    longint unsigned             shared  [$];
    mailbox #(eyd_tb_msg)        sink;
    logic                 [31:0] value;
    longint unsigned             started;
    longint unsigned             fenced_at;
    int                          expected[NumErrClasses];
    int                          slow;
    int                          partner;
    int                          longest;

    slow    = 4;
    partner = 5;
    slice_lines(2, 64'h3_0000, 64, own);
    slice_lines(2, 64'h3_8000, 12, shared);
    bring_up();
    if (limit != EgressTimeoutReset) begin
      write_reg(REG_EGRESS_TIMEOUT, 32'(limit));
      wait_cycles(8);
    end
    read_reg(REG_EGRESS_TIMEOUT, value);
    if (value != 32'(limit))
      tb_error($sformatf("EGRESS_TIMEOUT reads %0d, expected %0d", value, limit));

    env.sb.fence_expected[slow] = fence_expected;
    env.agent[slow].expect_errors = fence_expected;
    env.rsp_rx[slow].pace = pace;
    env.agent[partner].pool = shared;
    env.agent[partner].max_outstanding = 4;

    phase = $sformatf("agent %0d takes one beat in %0d cycles, EGRESS_TIMEOUT %0d", slow, pace,
                      limit);
    joined = 0;
    fork
      begin
        for (int k = 0; k < own.size() && !env.agent[slow].stop; k++) begin
          while (env.agent[slow].outstanding >= 16 && !env.agent[slow].stop)
            @(negedge env.clk_vif.clk);
          if (!env.agent[slow].stop) env.agent[slow].load(own[k]);
        end
        joined++;
      end
      begin
        env.agent[partner].run_random(150);
        joined++;
      end
    join_none

    started   = cycle;
    fenced_at = 0;
    while (fenced_at == 0 && (joined != 2 || env.agent[slow].outstanding != 0) &&
           cycle - started < 100000) begin
      read_reg(REG_FENCE, value);
      if (value[slow]) fenced_at = cycle;
    end

    // The fenced agent stops. The model has learnt of the fence from the
    // first error response to it, or learns of it once its requests are out.
    if (fenced_at != 0) begin
      env.agent[slow].stop = 1;
      sink = new();
      env.rsp_out_mon[slow].out = sink;
      env.agent[slow].silent = 1;
      env.golden.fence(slow);
      env.rsp_rx[slow].pace = 0;
      while (env.req_tx[slow].pending != 0) @(negedge env.clk_vif.clk);
      wait_cycles(50);
      set_model_fences(16'(1) << slow);
    end

    if (!fence_expected && fenced_at != 0)
      tb_error($sformatf(
               "agent %0d fenced %0d cycles into the run, although it took a beat in every %0d",
               slow, fenced_at - started, pace));
    if (fence_expected && fenced_at == 0) tb_error($sformatf("agent %0d never fenced", slow));
    if (fence_expected && fenced_at != 0 &&
        (fenced_at - started < longint'(fence_lo) || fenced_at - started > longint'(fence_hi)))
      tb_error($sformatf("agent %0d fenced %0d cycles into the run, expected %0d to %0d", slow,
                         fenced_at - started, fence_lo, fence_hi));

    phase = "conforming agent";
    while (joined != 2) @(negedge env.clk_vif.clk);
    finish(20000);
    longest = int'(env.agent[partner].latency_max);
    if (limit <= EgressTimeoutReset && longest > 4000)
      tb_error($sformatf("agent %0d waited %0d cycles for one request beside the slow agent",
                         partner, longest));

    phase = "error counters";
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_EGRESS_TIMEOUT] = fence_expected;
    check_counts(phase, expected, fence_expected);
    read_error_log();
    if (fence_expected) begin
      if (logged_from(ERR_EGRESS_TIMEOUT, slow) != 1)
        tb_error($sformatf("error log holds %0d ERR_EGRESS_TIMEOUT records of agent %0d",
                           logged_from(ERR_EGRESS_TIMEOUT, slow), slow));
      foreach (log_records[i])
        if (log_records[i][4:0] == ERR_EGRESS_TIMEOUT && !log_records[i][16])
          tb_error("ERR_EGRESS_TIMEOUT syndrome names the forward plane, the response plane was slow");
    end
    read_reg(REG_FENCE, value);
    if (value[11:0] != (fence_expected ? 12'(1) << slow : 12'h0))
      tb_error($sformatf("FENCE.FENCED 0x%03h at the end", value[11:0]));
    figure = $sformatf(
        "%s, longest request of agent %0d %0d cycles",
        fenced_at != 0 ? $sformatf("fenced %0d cycles into the run", fenced_at - started) :
                         "not fenced",
        partner,
        longest
    );
  endtask

  // ==========================================================================
  // Design review cases DR-18 to DR-22
  // ==========================================================================

  // DR-18: a stale sharer acks an eviction's Inv in IS_D_I and is then granted E
  task dr18_early_inv_then_e_grant();
    longint unsigned l[$];
    longint unsigned x;
    longint unsigned y;
    set_lines(1, 70, 1, 2, l);
    x = l[0];
    y = l[1];
    bring_up();
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0001);
    wait_cycles(8);
    env.agent[1].part = 1;

    phase = "cores 1 and 2 share X in way 0";
    env.agent[1].load(x);
    wait_state(1, x, L2_E, 2000);
    env.agent[2].load(x);
    wait_state(2, x, L2_S, 2000);
    wait_state(1, x, L2_S, 2000);
    env.agent[2].set(x, L2_I);

    // core 1's miss on Y evicts X, and the Inv to core 2 waits in the egress
    phase = "eviction Inv held, GetS of the stale sharer";
    env.fwd_rx[2].hold = 1;
    env.agent[1].load(y);
    wait_cycles(30);
    env.rsp_rx[2].hold = 1;
    env.agent[2].load(x);
    wait_cycles(30);
    env.fwd_rx[2].hold = 0;
    wait_state(2, x, L2_IS_D_I, 500);

    // the GetS misses and is granted E, and a Fwd-GetS overtakes that data
    phase = "Fwd-GetS overtakes the E grant";
    wait_cycles(200);
    env.agent[3].load(x);
    wait_cycles(40);
    env.rsp_rx[2].hold = 0;
    wait_idle(2, 3000);
    wait_state(3, x, L2_S, 3000);
    wait_idle(1, 3000);
    if (env.agent[2].state(x) != L2_I)
      tb_error($sformatf("core 2 ended in %s", env.agent[2].state(x).name()));
    if (env.agent[3].lines[x].poison) tb_error("core 3 read X poisoned");
    check_no_errors("early Inv, then E grant");
    finish(5000);
  endtask

  // DR-19: GetM and GetS requesters fenced while the owner's answer is held
  task dr19_fenced_requester_owner_data();
    longint unsigned x[$];
    slice_lines(2, 64'h2_c000, 2, x);
    bring_up();
    env.agent[0].store(x[0]);
    env.agent[0].store(x[1]);
    wait_state(0, x[0], L2_M, 2000);
    wait_state(0, x[1], L2_M, 2000);

    phase = "requesters wait on a held owner";
    env.fwd_rx[0].hold = 1;
    env.agent[9].expect_errors  = 1;
    env.agent[10].expect_errors = 1;
    env.agent[9].store(x[0]);
    env.agent[10].load(x[1]);
    wait_cycles(100);

    phase = "software fence of both requesters";
    write_reg(REG_FENCE_SET, (32'h1 << 9) | (32'h1 << 10));
    env.golden.fence(9);
    env.golden.fence(10);
    set_model_fences((16'h1 << 9) | (16'h1 << 10));
    wait_cycles(8);
    env.fwd_rx[0].hold = 0;
    wait_idle(9, 3000);
    wait_idle(10, 3000);
    wait_state(0, x[0], L2_I, 2000);
    wait_state(0, x[1], L2_S, 2000);
    if (env.agent[9].error_responses != 1 || env.agent[10].error_responses != 1)
      tb_error($sformatf("fenced requesters got %0d and %0d error responses, expected 1 each",
                         env.agent[9].error_responses, env.agent[10].error_responses));

    // the owner's data is kept: V dirty after the GetM, S with the owner after the GetS
    phase = "readers after the fence";
    env.agent[1].load(x[0]);
    wait_idle(1, 3000);
    env.agent[1].load(x[1]);
    wait_idle(1, 3000);
    if (env.agent[1].state(x[0]) != L2_E || env.agent[1].lines[x[0]].poison)
      tb_error($sformatf("line of the fenced GetM read in %s poison %0d, expected E clean",
                         env.agent[1].state(x[0]).name(), env.agent[1].lines[x[0]].poison));
    if (env.agent[1].state(x[1]) != L2_S || env.agent[1].lines[x[1]].poison)
      tb_error($sformatf("line of the fenced GetS read in %s poison %0d, expected S clean",
                         env.agent[1].state(x[1]).name(), env.agent[1].lines[x[1]].poison));
    finish(5000);
  endtask

  // DR-20: a clean E copy is lost, and its eviction writes the poison to memory
  task dr20_lost_copy_evict_reread();
    longint unsigned      l      [$];
    longint unsigned      x;
    mailbox #(eyd_tb_msg) tap;
    eyd_tb_msg            forward;
    set_lines(0, 45, 1, 17, l);
    x = l[0];
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'd300);
    wait_cycles(8);
    env.agent[8].load(x);
    wait_state(8, x, L2_E, 2000);

    phase = "owner of a clean E copy goes silent";
    tap = new();
    silence(8, tap);
    env.agent[0].pct_silent = 0;
    env.agent[0].load(x);
    wait_message(tap, OP_FWD_GETS, 500, forward);
    set_model_fences(16'h1 << 8);
    wait_state(0, x, L2_S, 2000);
    if (!env.agent[0].lines[x].poison) tb_error("GetS behind the silent owner got clean data");
    env.agent[0].evict(x);
    wait_state(0, x, L2_I, 2000);

    phase = "eviction of the poisoned line";
    env.agent[1].max_outstanding = 16;
    for (int k = 1; k <= 16; k++) env.agent[1].load(l[k]);
    wait_idle(1, 5000);
    wait_cycles(300);
    if (!env.mem[0].poison.exists(x) || !env.mem[0].poison[x])
      tb_error("eviction of a lost copy left memory without poison");

    phase = "re-read from memory";
    env.agent[2].load(x);
    wait_idle(2, 3000);
    if (!env.agent[2].lines[x].poison) tb_error("re-read of a lost copy returned clean data");
    finish(5000);
  endtask

  // DR-21: 50 dirty lines whose write and repeat both fail, then a normal one
  task dr21_write_fails_twice();
    longint unsigned        l    [$];
    longint unsigned        fresh[$];
    logic            [31:0] value;
    int                     count;
    int                     polls;
    slice_lines(3, 64'h8_0000, 50, l);
    slice_lines(3, 64'h90_0000, 1, fresh);
    bring_up();

    phase = "50 dirty lines";
    env.agent[0].max_outstanding = 64;
    foreach (l[k]) env.agent[0].store(l[k]);
    wait_idle(0, 10000);
    foreach (l[k]) env.agent[0].evict(l[k]);
    wait_idle(0, 10000);

    phase = "flush with every write failing twice";
    env.mem[3].force_write_err = 2 * l.size();
    flush_range(3, l[0], l[$]);
    polls = 0;
    do begin
      read_reg(REG_SLICE_STATUS + 16'(4 * 3), value);
      polls++;
    end while (value[14:8] != 0 && polls < 2000);
    if (value[14:8] != 0)
      tb_error($sformatf("slice 3 still holds %0d writeback entries", value[14:8]));
    if (env.mem[3].force_write_err != 0)
      tb_error($sformatf("%0d of the failing writes were never issued", env.mem[3].force_write_err));
    read_count(ERR_AXI_WRITE_LOST, count);
    if (count != l.size())
      tb_error($sformatf("ERR_COUNT[AXI_WRITE_LOST] reads %0d, expected %0d", count, l.size()));
    read_count(ERR_AXI_WRITE, count);
    if (count < l.size() || count > 2 * l.size())
      tb_error($sformatf("ERR_COUNT[AXI_WRITE] reads %0d, expected %0d to %0d", count, l.size(),
                         2 * l.size()));

    // a lost line raises the interrupt whatever the mask holds
    write_reg(REG_ERR_MASK, 32'h3_FFFF);
    read_reg(REG_ERR_MASK, value);
    if (value[15] || value[17])
      tb_error($sformatf("ERR_MASK reads 0x%08h, bits 15 and 17 are RO 0", value));
    read_reg(REG_IRQ_STATUS, value);
    if (!value[0]) tb_error("IRQ_STATUS.ERROR clear with every class masked after a lost write");

    phase = "re-reads of lost lines";
    env.agent[1].max_outstanding = 16;
    for (int k = 0; k < 8; k++) env.agent[1].load(l[6*k]);
    wait_idle(1, 5000);
    for (int k = 0; k < 8; k++)
      if (!env.agent[1].lines[l[6*k]].poison)
        tb_error($sformatf("lost line 0x%010h re-read clean", l[6*k] << 6));

    phase = "a later dirty line is written back";
    env.agent[2].store(fresh[0]);
    wait_state(2, fresh[0], L2_M, 2000);
    env.agent[2].evict(fresh[0]);
    wait_state(2, fresh[0], L2_I, 2000);
    flush_range(3, fresh[0], fresh[0]);
    wait_cycles(200);
    if (!env.mem[3].data.exists(fresh[0]))
      tb_error("dirty line flushed after the lost lines never reached memory");
    env.agent[3].load(fresh[0]);
    wait_idle(3, 3000);
    if (env.agent[3].lines[fresh[0]].poison)
      tb_error("line written back after the lost lines reads poisoned");
    finish(5000);
  endtask

  // flush a range of lines in one slice and wait for the command to end
  // The model learns of the command so that its writes are not taken for
  // evictions. Its check at DONE is left out, because a write that fails
  // may be repeated after DONE.
  task flush_range(int slice, longint unsigned first_line, longint unsigned last_line);
    logic [31:0] value;
    int          polls;
    write_reg(REG_MAINT_START_LO, 32'(first_line << 6));
    write_reg(REG_MAINT_START_HI, 32'((first_line << 6) >> 32));
    write_reg(REG_MAINT_END_LO, 32'(last_line << 6));
    write_reg(REG_MAINT_END_HI, 32'((last_line << 6) >> 32));
    if (eyd_ref_maint(int'(MNT_FLUSH), first_line, last_line, 0, 1 << slice) != 0)
      tb_error({"model maintenance: ", eyd_ref_error()});
    write_reg(REG_MAINT_CMD, 32'h1 << (8 + slice));
    polls = 0;
    do begin
      read_reg(REG_MAINT_STATUS, value);
      polls++;
    end while (!value[8+slice] && polls < 20000);
    if (!value[8+slice]) tb_error($sformatf("flush in slice %0d not done", slice));
    write_reg(REG_MAINT_STATUS, 32'h1 << (8 + slice));
  endtask

  // ==========================================================================
  // Error accounting under simultaneous bursts
  // ==========================================================================

  // Every request, response and DMA port sends bad messages in the same
  // cycles, and unexpected responses go to every slice. Agents 10 and 11 are
  // fenced. Each class counter must equal what was injected.
  task error_burst_all_ports();
    localparam int Rounds = 3;
    mailbox #(eyd_tb_msg)        rsp_seen       [  NumAgents];
    mailbox #(eyd_tb_msg)        dma_seen       [NumDmaPorts];
    longint unsigned             l              [          $];
    int                          expected       [NumErrClasses];
    eyd_tb_msg                   m;
    logic                 [31:0] value;
    logic                 [31:0] info;
    int                          errors_back;
    int                          dma_errors_back;
    int                          status_expected;
    int                          total;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h5_0000, 1, l);
    bring_up();

    phase = "setup";
    write_reg(REG_FENCE_SET, (32'h1 << 10) | (32'h1 << 11));
    env.golden.fence(10);
    env.golden.fence(11);
    set_model_fences((16'h1 << 10) | (16'h1 << 11));
    for (int src = 0; src < NumAgents + NumDmaPorts; src++) begin
      write_reg(REG_SRC_PARTS + 16'(4 * src), 32'h0F);
      void'(eyd_ref_config(CfgSrcParts, src, 64'h0F));
    end
    void'(eyd_ref_config(CfgRogue, 0, 64'hFFF));
    foreach (rsp_seen[a]) begin
      rsp_seen[a] = new();
      env.rsp_out_mon[a].out = rsp_seen[a];
    end
    foreach (dma_seen[p]) begin
      dma_seen[p] = new();
      env.dma_rsp_mon[p].out = dma_seen[p];
    end
    wait_cycles(8);
    foreach (expected[c]) expected[c] = 0;

    // exactly 16 events fill the log FIFO without overflow
    phase = "16 events from one port";
    for (int k = 0; k < 16; k++) begin
      m = make_msg(OP_GETS, 0, k, l[0] << 6);
      m.corrupt_beat = 0;
      env.req_tx[0].send(m);
    end
    expected[ERR_PARITY] += 16;
    wait_cycles(100);
    read_reg(REG_ERR_LOG_STATUS, value);
    if (value[4:0] != 16 || value[8])
      tb_error($sformatf(
               "ERR_LOG_STATUS 0x%08h after 16 events, expected COUNT 16 without OVERFLOW", value));

    phase = "burst on every port";
    for (int r = 0; r < Rounds; r++) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (a >= 10) begin
          m = make_msg(OP_GETS, a, 8'h40 + r, l[r%NumSlices] << 6);
          env.req_tx[a].send(m);
          m = make_msg(OP_INV_ACK, a, (r % NumSlices) << 6, l[r%NumSlices] << 6);
          env.rsp_tx[a].send(m);
          expected[ERR_FENCED] += 2;
          continue;
        end

        // request plane: parity, format, source, partition
        m = make_msg(OP_GETS, a, 8'h40 + 4 * r, l[0] << 6);
        m.corrupt_beat = 0;
        env.req_tx[a].send(m);
        m = make_msg(8'h7F, a, 8'h41 + 4 * r, l[1] << 6);
        env.req_tx[a].send(m);
        m = make_msg(OP_GETS, (a + 1 + r) % NumAgents, 8'h42 + 4 * r, l[2] << 6);
        env.req_tx[a].send(m);
        m = make_msg(OP_GETM, a, 8'h43 + 4 * r, l[3] << 6);
        m.hdr.part = 3'd5;
        env.req_tx[a].send(m);
        expected[ERR_PARITY]++;
        expected[ERR_FORMAT]++;
        expected[ERR_SOURCE]++;
        expected[ERR_PARTITION]++;

        // response plane: an unexpected Inv-Ack into each slice, parity, format
        for (int s = 0; s < NumSlices; s++) begin
          m = make_msg(OP_INV_ACK, a, (s << 6) | (63 - r), l[s] << 6);
          env.rsp_tx[a].send(m);
          expected[ERR_UNEXPECTED]++;
        end
        m = make_msg(OP_INV_ACK, a, 8'h3E, l[0] << 6);
        m.corrupt_beat = 0;
        env.rsp_tx[a].send(m);
        m = make_msg(OP_INV_ACK, a, 8'h3E, l[1] << 6);
        m.hdr.reserved_31 = 1'b1;
        env.rsp_tx[a].send(m);
        expected[ERR_PARITY]++;
        expected[ERR_FORMAT]++;
      end

      // DMA ports: parity, length 0, source, partition
      for (int p = 0; p < NumDmaPorts; p++) begin
        m = make_msg(OP_DMA_READ, NumAgents + p, 8'h10 + 4 * r, l[p] << 6);
        m.hdr.length   = DmaLenW'(64);
        m.corrupt_beat = 0;
        env.dma_tx[p].send(m);
        m = make_msg(OP_DMA_READ, NumAgents + p, 8'h11 + 4 * r, l[p] << 6);
        env.dma_tx[p].send(m);
        m = make_msg(OP_DMA_READ, NumAgents + (p + 1) % NumDmaPorts, 8'h12 + 4 * r, l[p] << 6);
        m.hdr.length = DmaLenW'(64);
        env.dma_tx[p].send(m);
        m = make_msg(OP_DMA_READ, NumAgents + p, 8'h13 + 4 * r, l[p] << 6);
        m.hdr.length = DmaLenW'(64);
        m.hdr.part   = 3'd6;
        env.dma_tx[p].send(m);
        expected[ERR_PARITY]++;
        expected[ERR_FORMAT]++;
        expected[ERR_SOURCE]++;
        expected[ERR_PARTITION]++;
      end
    end
    wait_cycles(1000);

    phase = "responses after the burst";
    errors_back = 0;
    for (int a = 0; a < NumAgents; a++)
      while (rsp_seen[a].try_get(m)) begin
        if (a >= 10 && m.hdr.opcode == OP_ERR_RSP) errors_back++;
        else tb_error($sformatf("agent %0d got %s", a, m.show()));
      end
    if (errors_back != 2 * Rounds)
      tb_error($sformatf("fenced agents got %0d error responses, expected %0d", errors_back,
                         2 * Rounds));
    dma_errors_back = 0;
    for (int p = 0; p < NumDmaPorts; p++)
      while (dma_seen[p].try_get(m)) begin
        if (m.hdr.opcode == OP_DMA_ERR && m.hdr.tid[0]) dma_errors_back++;
        else tb_error($sformatf("DMA port %0d got %s", p, m.show()));
      end
    if (dma_errors_back != 2 * Rounds * NumDmaPorts)
      tb_error($sformatf("refused DMA bursts got %0d DMA errors, expected %0d", dma_errors_back,
                         2 * Rounds * NumDmaPorts));

    phase = "counters after the burst";
    check_counts("simultaneous bursts", expected, 0);
    status_expected = 0;
    total = 0;
    foreach (expected[c]) begin
      if (expected[c] != 0) status_expected |= 1 << c;
      total += expected[c];
    end
    read_reg(REG_ERR_STATUS, value);
    if (value != 32'(status_expected))
      tb_error($sformatf("ERR_STATUS 0x%08h, expected 0x%08h", value, status_expected));
    read_reg(REG_ERR_LOG_STATUS, value);
    if (value[4:0] != 16 || !value[8])
      tb_error($sformatf("ERR_LOG_STATUS 0x%08h after %0d events, expected COUNT 16 and OVERFLOW",
                         value, total));
    read_reg(REG_ERR_FIRST_INFO, info);
    if (!info[31] || info[4:0] != ERR_PARITY || !info[12] || info[11:8] != 0)
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h, expected ERR_PARITY from source 0", info));
    read_error_log();
    if (log_records.size() != 16 || logged_from(ERR_PARITY, 0) != 16)
      tb_error($sformatf(
               "log FIFO held %0d records, %0d of them parity errors of source 0, expected the first 16",
               log_records.size(), logged_from(ERR_PARITY, 0)));
    figure = $sformatf("%0d events injected, %0d of them in %0d rounds on every port at once",
                       total, total - 16, Rounds);

    // the block still serves conforming traffic
    phase = "conforming traffic afterwards";
    void'(eyd_ref_config(CfgRogue, 0, 0));
    for (int a = 0; a < 10; a++) env.rsp_out_mon[a].out = env.agent[a].rsp_box;
    foreach (dma_seen[p]) env.dma_rsp_mon[p].out = env.dma[p].rsp_box;
    for (int s = 0; s < NumSlices; s++) begin
      env.agent[s].store(l[s]);
      wait_state(s, l[s], L2_M, 2000);
      env.agent[s+4].load(l[s]);
      wait_idle(s + 4, 2000);
    end
    finish(5000);
  endtask

  // ==========================================================================
  // Directed cases from the random runs
  // ==========================================================================

  // A dirty S victim whose two sharers ack its Inv in the same cycle, as in
  // mesi_random seed 7 (line 0xd40c0, cycle 489).
  task victim_dirty_s_two_acks();
    longint unsigned l[$];
    set_lines(0, 80, 1, 2, l);
    bring_up();
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0001);
    wait_cycles(8);
    for (int a = 0; a < 3; a++) env.agent[a].part = 1;

    phase = "dirty line shared by cores 0 and 1";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_S, 2000);
    wait_state(0, l[0], L2_S, 2000);

    phase = "miss in the one-way partition evicts it";
    env.agent[2].load(l[1]);
    wait_idle(2, 3000);
    wait_state(0, l[0], L2_I, 2000);
    wait_state(1, l[0], L2_I, 2000);
    wait_cycles(200);
    env.agent[3].load(l[0]);
    wait_idle(3, 3000);
    check_no_errors("dirty S victim");
    finish(5000);
  endtask

  // Agent 9 first sends GetS misses to the lines in others, which stay
  // open behind a slow memory, then a GetS and a duplicate of it one cycle
  // later to an idle line. The first is answered with Data, the duplicate
  // with an error.
  task duplicate_gets_pair(longint unsigned line, bit [1:0] grant, longint unsigned others[$]);
    eyd_tb_msg                   m;
    mailbox #(eyd_tb_msg)        seen;
    int                          got_data;
    int                          got_err;
    int                          got_other;
    logic                 [31:0] count_before;
    logic                 [31:0] count_after;
    read_reg(REG_ERR_COUNT + 16'(4 * ERR_DUPLICATE), count_before);
    seen = new();
    env.rsp_out_mon[9].out = seen;
    env.memory_latency(400, 400);
    foreach (others[k]) begin
      m = make_msg(OP_GETS, 9, 8'h21 + k, others[k] << 6);
      env.req_tx[9].send(m);
    end
    wait_cycles(20);
    m = make_msg(OP_GETS, 9, 8'h31, line << 6);
    env.req_tx[9].send(m);
    m = make_msg(OP_GETS, 9, 8'h32, line << 6);
    env.req_tx[9].send(m);

    got_data  = 0;
    got_err   = 0;
    got_other = 0;
    for (int waited = 0; waited < 3000 && got_data + got_err + got_other < 2 + others.size();
         waited++) begin
      @(negedge env.clk_vif.clk);
      while (seen.try_get(
          m
      )) begin
        if (m.hdr.opcode == OP_DATA_RSP && m.hdr.tid == 8'h31 && m.hdr.grant == grant) got_data++;
        else if (m.hdr.opcode == OP_ERR_RSP && m.hdr.tid == 8'h32) got_err++;
        else if (m.hdr.opcode == OP_DATA_RSP && m.hdr.tid >= 8'h21 &&
                 m.hdr.tid < 8'h21 + others.size())
          got_other++;
        else tb_error($sformatf("%s: agent 9 got %s at cycle %0d", phase, m.show(), cycle));
      end
    end
    if (got_data != 1 || got_err != 1 || got_other != others.size())
      tb_error($sformatf("%s: %0d data, %0d error and %0d other responses, expected 1, 1 and %0d",
                         phase, got_data, got_err, got_other, others.size()));
    read_reg(REG_ERR_COUNT + 16'(4 * ERR_DUPLICATE), count_after);
    if (count_after != count_before + 1)
      tb_error($sformatf("%s: ERR_COUNT[DUPLICATE] went from %0d to %0d", phase, count_before,
                         count_after));

    // the test owns agent 9's copies, so give them back
    env.fwd_mon[9].out = seen;
    m = make_msg(OP_PUTS, 9, 8'h33, line << 6);
    env.req_tx[9].send(m);
    foreach (others[k]) begin
      m = make_msg(OP_PUTS, 9, 8'h41 + k, others[k] << 6);
      env.req_tx[9].send(m);
    end
    wait_cycles(300);
    env.rsp_out_mon[9].out = env.agent[9].rsp_box;
    env.fwd_mon[9].out = env.agent[9].fwd_box;
  endtask

  // The pair on a dirty line shared by cores 0 and 7 and idle for 200
  // cycles, while two misses of agent 9 in the same slice are open, as in
  // rogue_agents seed 17 (line 0x1000980, cycle 3213), where the duplicate
  // got Data(S).
  task duplicate_gets_shared_hit();
    longint unsigned l[$];
    longint unsigned others[$];
    slice_lines(1, 64'h5_8000, 3, l);
    others = '{l[1], l[2]};
    bring_up();

    phase = "dirty line shared by cores 0 and 7";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[7].load(l[0]);
    wait_state(7, l[0], L2_S, 2000);
    wait_state(0, l[0], L2_S, 2000);
    wait_cycles(200);

    phase = "GetS of agent 9 and its duplicate on the shared line";
    duplicate_gets_pair(l[0], GRANT_S, others);
    env.final_check();
  endtask

  // The same pair while 16 misses of cores 0 to 7 hold every way of set 5 in
  // slice 0 and two GetS of agent 9 wait on that set, as in the set that
  // the rogue_agents pool fills.
  task duplicate_gets_behind_full_set();
    longint unsigned l[$];
    longint unsigned set_pool[$];
    longint unsigned others[$];
    set_lines(0, 5, 1, 18, set_pool);
    slice_lines(0, 64'h5_8000, 1, l);
    others = '{set_pool[16], set_pool[17]};
    bring_up();

    phase = "dirty line shared by cores 0 and 7";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[7].load(l[0]);
    wait_state(7, l[0], L2_S, 2000);
    wait_state(0, l[0], L2_S, 2000);
    wait_cycles(200);

    phase = "16 misses fill set 5";
    env.memory_latency(400, 400);
    for (int k = 0; k < 16; k++) env.agent[k / 2].load(set_pool[k]);
    wait_cycles(20);

    phase = "GetS of agent 9 and its duplicate beside misses waiting on the set";
    duplicate_gets_pair(l[0], GRANT_S, others);
    for (int a = 0; a < 8; a++) wait_idle(a, 3000);
    env.final_check();
  endtask

  // The same pair on a clean V line idle for 200 cycles
  task duplicate_gets_valid_hit();
    longint unsigned l[$];
    longint unsigned others[$];
    slice_lines(2, 64'h5_8000, 3, l);
    others = '{l[1], l[2]};
    bring_up();

    phase = "clean line given back by core 0";
    env.agent[0].load(l[0]);
    wait_state(0, l[0], L2_E, 2000);
    env.agent[0].evict(l[0]);
    wait_state(0, l[0], L2_I, 2000);
    wait_cycles(200);

    phase = "GetS of agent 9 and its duplicate on the V line";
    duplicate_gets_pair(l[0], GRANT_E, others);
    env.final_check();
  endtask

  // The pair on a shared line of slice 0 while 15 misses of agent 9 are open
  // in that slice, so the first GetS takes the last tracker of its quota of
  // 16 and the duplicate can only enter once a tracker of agent 9 retires.
  task duplicate_gets_at_quota();
    longint unsigned l[$];
    longint unsigned others[$];
    slice_lines(0, 64'h5_8000, 16, l);
    for (int k = 1; k < 16; k++) others.push_back(l[k]);
    bring_up();

    phase = "dirty line shared by cores 0 and 7";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[7].load(l[0]);
    wait_state(7, l[0], L2_S, 2000);
    wait_state(0, l[0], L2_S, 2000);
    wait_cycles(200);

    phase = "GetS of agent 9 and its duplicate with the quota of slice 0 reached";
    duplicate_gets_pair(l[0], GRANT_S, others);
    env.final_check();
  endtask

  // The pair on a shared line of slice 0 while the other eleven agents each
  // queue four misses to that slice, as in rogue_agents seed 52 (line
  // 0x1000400, cycle 1962), where the duplicate waited 19 cycles at the
  // crossbar and the first GetS retired four cycles after its allocation.
  task duplicate_gets_crowded_slice();
    longint unsigned l[$];
    longint unsigned crowd[$];
    longint unsigned none[$];
    slice_lines(0, 64'h5_8000, 1, l);
    slice_lines(0, 64'h6_8000, 44, crowd);
    bring_up();

    phase = "dirty line shared by cores 0 and 7";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[7].load(l[0]);
    wait_state(7, l[0], L2_S, 2000);
    wait_state(0, l[0], L2_S, 2000);
    wait_cycles(200);

    phase = "GetS of agent 9 and its duplicate behind eleven agents in slice 0";
    fork
      begin
        wait_cycles(18);
        for (int k = 0; k < 44; k++) env.agent[(k % 11 < 9) ? k % 11 : k % 11 + 1].load(crowd[k]);
      end
    join_none
    duplicate_gets_pair(l[0], GRANT_S, none);
    for (int a = 0; a < NumAgents; a++) if (a != 9) wait_idle(a, 3000);
    env.final_check();
  endtask
