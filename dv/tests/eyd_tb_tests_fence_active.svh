// ============================================================================
// eyd_tb_tests_fence_active.svh : software fence of an agent in traffic
// ============================================================================

  task run_fence_active(output bit found);
    found = 1;
    case (name)
      "fence_active_random":    fence_active_random(8, 0);
      "fence_stalled_random":   fence_active_random(11, 1);
      "fence_gets_behind_miss": fence_gets_behind_miss();
      default:                  found = 0;
    endcase
  endtask

  // ==========================================================================
  // Requests and responses of the fenced agent
  // ==========================================================================

  typedef struct {
    longint unsigned header;
    longint unsigned last;
    longint unsigned addr;
    int              opcode;
    bit              must;  // answered with an error response while the agent takes beats
    bit              late;
  } fa_request_t;

  typedef struct {
    longint unsigned at;
    string           text;
  } fa_trace_t;

  // The specification sets no bound of its own on the error response to a
  // request of a fenced agent that takes every beat. The test holds it to
  // the 4,000 cycles within which a conforming agent's request is answered.
  int                   fa_limit = 4000;
  int                   fa_agent_id;

  mailbox #(eyd_tb_msg) fa_req_box;
  mailbox #(eyd_tb_msg) fa_rsp_box;
  mailbox #(eyd_tb_msg) fa_fwd_box;
  fa_request_t          fa_open      [int];  // by tid, requests taken after the takeover
  bit                   fa_reserved  [256];  // tids the test has sent and not seen answered
  bit                   fa_checking;
  bit                   fa_detached;
  bit                   fa_stalled;
  longint unsigned      fa_edge;  // edge that ended the FENCE_SET access phase
  longint unsigned      fa_in_force;  // first edge of the fence at the ingress
  int                   fa_tid_next;
  int                   fa_traffic_joined;
  fa_trace_t            fa_trace     [$];
  bit                   fa_tracing;
  bit                   fa_trace_shown;
  bit                   fa_trace_live;  // +FA_TRACE prints each header as it is taken

  // counts over the whole test
  int                   fa_fenced_taken;  // requests taken with the fence in force
  int                   fa_answered;
  int                   fa_earlier;  // answers to requests taken before the fence
  longint unsigned      fa_longest;

  // ==========================================================================
  // Port trace of the fenced agent
  // ==========================================================================

  // Headers taken on one plane, sampled at the port itself, so that the
  // report of a missing answer shows every message around it.
  task fa_watch(virtual eyd_beat_if vif, string label);
    bit   head;
    hdr_t h;
    head = 1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        head = 1;
        continue;
      end
      if (!(vif.valid && vif.ready)) continue;
      if (head && fa_tracing) begin
        h = hdr_t'(vif.data);
        fa_trace.push_back('{at: cycle, text: $sformatf(
                             "%s %s tid 0x%02x addr 0x%010h slice %0d", label,
                             op_name(int'(h.opcode)), h.tid, h.addr, slice_index(h.addr))});
        if (fa_trace_live) tb_note({"agent port ", fa_trace[$].text});
      end
      head = vif.last;
    end
  endtask

  function void fa_show_trace(longint unsigned first, longint unsigned last);
    int shown;
    if (fa_trace_shown) return;
    fa_trace_shown = 1;
    tb_note($sformatf("agent %0d ports from cycle %0d to %0d (FENCE_SET edge %0d, in force from %0d):",
                      fa_agent_id, first, last, fa_edge, fa_in_force));
    shown = 0;
    foreach (fa_trace[i])
      if (fa_trace[i].at >= first && fa_trace[i].at <= last && shown < 160) begin
        $display("  cycle %0d: %s", fa_trace[i].at, fa_trace[i].text);
        shown++;
      end
  endfunction

  // ==========================================================================
  // Checker
  // ==========================================================================

  function string fa_describe(int tid, fa_request_t q);
    return $sformatf("agent %0d %s tid 0x%02x addr 0x%010h, header taken at cycle %0d",
                     fa_agent_id, op_name(q.opcode), tid, q.addr, q.header);
  endfunction

  // Every request whose last beat is taken from the second edge after the
  // FENCE_SET edge on gets exactly one error response, within fa_limit, while
  // the agent takes every beat. An agent that has stopped taking response
  // beats may lose them.
  task fa_check();
    eyd_tb_msg       m;
    fa_request_t     q;
    int              t;
    longint unsigned took;
    while (fa_checking) begin
      @(negedge env.clk_vif.clk);

      while (fa_req_box.try_get(m)) begin
        t = int'(m.hdr.tid);
        if (fa_open.exists(t))
          tb_error($sformatf("%s: tid 0x%02x sent again while its request of cycle %0d is open",
                             phase, t, fa_open[t].header));
        q.header = m.stamp;
        q.last   = m.last_stamp;
        q.addr   = m.addr();
        q.opcode = int'(m.hdr.opcode);
        q.must   = !fa_stalled && m.last_stamp >= fa_in_force;
        q.late   = 0;
        fa_open[t] = q;
        if (m.last_stamp >= fa_in_force) fa_fenced_taken++;
      end

      // a Put taken with the fence in force gets an error response, never a Put-Ack
      while (fa_fwd_box.try_get(m)) begin
        t = int'(m.hdr.tid);
        if (m.hdr.opcode == OP_PUT_ACK && fa_open.exists(t) && fa_open[t].must)
          tb_error($sformatf("%s: expected an error response, seen %s at cycle %0d",
                             fa_describe(t, fa_open[t]), m.show(), m.last_stamp));
      end

      while (fa_rsp_box.try_get(m)) begin
        t = int'(m.hdr.tid);
        if (!fa_open.exists(t)) begin
          fa_earlier++;
          continue;
        end
        q = fa_open[t];
        fa_open.delete(t);
        fa_reserved[t] = 0;
        if (!q.must) begin
          fa_earlier++;
          continue;
        end
        took = m.last_stamp - q.header;
        if (m.hdr.opcode != OP_ERR_RSP) begin
          tb_error($sformatf("%s: expected an error response, seen %s at cycle %0d",
                             fa_describe(t, q), m.show(), m.last_stamp));
        end else if (took > longint'(fa_limit) && !q.late) begin
          tb_error($sformatf("%s: expected its error response within %0d cycles, seen after %0d",
                             fa_describe(t, q), fa_limit, took));
        end
        if (q.late)
          tb_note($sformatf("%s: error response reported missing came at cycle %0d",
                            fa_describe(t, q), m.last_stamp));
        fa_answered++;
        if (took > fa_longest) fa_longest = took;
      end

      foreach (fa_open[k]) begin
        if (!fa_open[k].must || fa_open[k].late ||
            cycle - fa_open[k].header <= longint'(fa_limit))
          continue;
        fa_open[k].late = 1;
        tb_error($sformatf(
                 "%s, fence in force at the ingress from edge %0d: expected one error response within %0d cycles, seen none by cycle %0d",
                 fa_describe(k, fa_open[k]), fa_in_force, fa_limit, cycle));
        fa_show_trace(fa_edge - 40, fa_open[k].header + 60);
      end
    end
  endtask

  function int fa_free_tid();
    for (int k = 0; k < 256; k++) begin
      int t;
      t = (fa_tid_next + k) % 256;
      if (!fa_reserved[t] && !env.agent[fa_agent_id].tid_busy[t] && !fa_open.exists(t)) begin
        fa_tid_next = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  // ==========================================================================
  // Traffic of the fenced agent
  // ==========================================================================

  // The agent goes on as if it did not know of its fence: GetS, GetM, PutS
  // and PutM on the shared lines, up to 16 open. An agent that no longer
  // takes response beats sends one-beat requests, one at a time on its plane
  // and up to 96 unanswered.
  task fa_traffic(longint unsigned pool[$], int cycles);
    eyd_tb_msg       m;
    longint unsigned stop_at;
    longint unsigned line;
    int              open;
    int              op;
    int              tid;
    int              r;
    stop_at = cycle + longint'(cycles);
    while (cycle < stop_at) begin
      @(negedge env.clk_vif.clk);
      if (fa_stalled && env.req_tx[fa_agent_id].pending != 0) continue;
      open = 0;
      foreach (fa_open[k]) if (!fa_open[k].late) open++;
      if (open + env.req_tx[fa_agent_id].pending >= (fa_stalled ? 96 : 16)) continue;
      tid = fa_free_tid();
      if (tid < 0) continue;
      r = $urandom_range(99);
      if (r < 40) op = OP_GETS;
      else if (r < 80) op = OP_GETM;
      else if (r < 90 || fa_stalled) op = OP_PUTS;
      else op = OP_PUTM;
      line = pool[$urandom_range(pool.size() - 1)];
      m = make_msg(op, fa_agent_id, tid, line << 6);
      m.hdr.part = PartW'(env.agent[fa_agent_id].part);
      if (op == OP_PUTM) begin
        for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
        m.hdr.dirty = 1;
      end
      fa_reserved[tid] = 1;
      env.req_tx[fa_agent_id].send(m);
      repeat ($urandom_range(6)) @(negedge env.clk_vif.clk);
    end
    fa_traffic_joined = 1;
  endtask

  // The agent runs its own traffic, and a burst of GetS to lines it does not
  // hold leaves Data responses on their way when its FENCE_SET write ends.
  task fa_burst(longint unsigned pool[$], int delay, int count);
    longint unsigned idle[$];
    wait_cycles(delay);
    foreach (pool[i]) if (env.agent[fa_agent_id].state(pool[i]) == L2_I) idle.push_back(pool[i]);
    idle.shuffle();
    for (int k = 0; k < count && k < idle.size() && !fa_detached; k++) begin
      if (env.agent[fa_agent_id].state(idle[k]) == L2_I) env.agent[fa_agent_id].load(idle[k]);
      wait_cycles($urandom_range(1));
    end
  endtask

  // From the falling edge after the FENCE_SET edge the test speaks for the
  // agent, whose model knows only the lines it held. Messages that the model
  // has not handled yet answer requests taken before the fence.
  task fa_takeover();
    eyd_tb_msg m;
    fa_edge     = env.apb.last_edge;
    fa_in_force = fa_edge + longint'(FenceIngressEdges);
    if (fa_trace_live) tb_note($sformatf("FENCE_SET of agent %0d ended its access phase at edge %0d",
                                         fa_agent_id, fa_edge));
    env.agent[fa_agent_id].stop = 1;
    env.golden.fence(fa_agent_id);
    set_model_fences(env.sb.fences | (16'h1 << fa_agent_id));
    fa_req_box = new();
    fa_rsp_box = new();
    fa_fwd_box = new();
    env.req_mon[fa_agent_id].out     = fa_req_box;
    env.rsp_out_mon[fa_agent_id].out = fa_rsp_box;
    env.fwd_mon[fa_agent_id].out     = fa_fwd_box;
    while (env.agent[fa_agent_id].rsp_box.try_get(m)) fa_earlier++;
    while (env.agent[fa_agent_id].fwd_box.try_get(m));
    fa_detached = 1;
    fa_checking = 1;
    fork
      fa_check();
    join_none
  endtask

  // ==========================================================================
  // fence_active_random, fence_stalled_random
  // ==========================================================================

  int fa_agent_joined;

  // Cores 0 to 7 and accelerator 9 run random traffic on lines of every
  // slice. Accelerator agent_id runs the same traffic, with a burst of GetS
  // about the time software fences it, and goes on sending requests after
  // its fence. It takes every beat on rsp_out and fwd, and every request
  // taken with its fence in force must get its error response. With stalled
  // set, the agent stops taking rsp_out beats some time before its fence,
  // and only the conforming agents are judged: no stale data, no error, and
  // every request answered within 4,000 cycles. The agent is then reset and
  // released, and the next round starts.
  task fence_active_random(int agent_id, bit stalled);
    longint unsigned        pool      [$];
    longint unsigned        base;
    longint unsigned        ops;
    longint unsigned        started;
    longint unsigned        released_at;
    longint unsigned        longest;
    logic            [31:0] value;
    logic            [31:0] allowed;
    bit              [NumAgents-1:0] done;
    int                     conforming [$];
    int                     rounds;
    int                     requests;
    int                     waited;
    int                     count;
    string                  text;

    fa_agent_id = agent_id;
    fa_stalled  = stalled;
    conforming  = '{0, 1, 2, 3, 4, 5, 6, 7, 9};
    base = 64'h28_0000 >> 6;
    for (int k = 0; k < 48; k++) pool.push_back(base + longint'(k));
    set_lines(1, 9, 1, 20, pool);
    bring_up();
    env.backpressure(15);
    if (!stalled) begin
      env.rsp_rx[agent_id].stall_pct = 0;
      env.fwd_rx[agent_id].stall_pct = 0;
    end
    env.memory_latency(40, 160);
    watch_completion();

    ops = (400 + $urandom_range(200)) * length;
    foreach (conforming[i]) begin
      env.agent[conforming[i]].pool = pool;
      env.agent[conforming[i]].max_outstanding = 1 + $urandom_range(3);
      env.agent[conforming[i]].clean_ack = $urandom_range(1);
    end
    env.agent[agent_id].pool = pool;
    env.agent[agent_id].max_outstanding = 4 + $urandom_range(4);
    env.agent[agent_id].max_gap = 2;
    env.agent[agent_id].expect_errors = 1;

    // An agent that stops taking beats holds up the slices until its fence,
    // which no wait of the life checker's derivation covers.
    if (!stalled) begin
      requests = env.agent[agent_id].max_outstanding + 16;
      foreach (conforming[i]) requests += env.agent[conforming[i]].max_outstanding;
      watch_trackers(requests, conforming.size() + 1, 0, 0);
    end

    foreach (fa_reserved[t]) fa_reserved[t] = 0;
    fa_tid_next = 0;
    fa_fenced_taken = 0;
    fa_answered = 0;
    fa_earlier = 0;
    fa_longest = 0;
    fa_trace_shown = 0;
    fa_trace_live = $test$plusargs("FA_TRACE");
    fork
      fa_watch(env.req_mon[agent_id].vif, "req");
      fa_watch(env.rsp_out_mon[agent_id].vif, "rsp_out");
    join_none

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

    rounds  = 0;
    longest = 0;
    while (joined != conforming.size() && errors == 0) begin
      // traffic of the agent before its fence
      phase = $sformatf("traffic of agent %0d before fence %0d", agent_id, rounds);
      fa_trace.delete();
      fa_tracing = 1;
      fa_detached = 0;
      fa_agent_joined = 0;
      env.agent[agent_id].stop = 0;
      fork
        begin
          env.agent[agent_id].run_random(100000);
          fa_agent_joined = 1;
        end
      join_none
      wait_cycles(300 + $urandom_range(900));
      if (stalled) begin
        env.rsp_rx[agent_id].hold  = 1;
        env.rsp_rx[agent_id].allow = 0;
        wait_cycles($urandom_range(300));
      end

      // The write waits FenceWindow cycles before its setup phase, and the
      // burst starts somewhere in that wait.
      phase = $sformatf("software fence %0d of agent %0d", rounds, agent_id);
      fork
        begin
          write_reg(REG_FENCE_SET, 32'h1 << agent_id);
          fa_takeover();
        end
        if (!stalled) fa_burst(pool, $urandom_range(FenceWindow), 4 + $urandom_range(12));
      join

      phase = $sformatf("requests of agent %0d after fence %0d", agent_id, rounds);
      fa_traffic_joined = 0;
      fork
        fa_traffic(pool, 1000 + $urandom_range(2000));
      join_none
      while (!fa_traffic_joined || !fa_agent_joined) @(negedge env.clk_vif.clk);

      // every request sent is taken, and every one that must be answered is
      // answered or reported missing
      phase = $sformatf("answers to agent %0d after fence %0d", agent_id, rounds);
      waited = 0;
      while (env.req_tx[agent_id].pending != 0 && waited < fa_limit) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      if (env.req_tx[agent_id].pending != 0)
        tb_error($sformatf("fenced agent %0d still has %0d requests to send %0d cycles after its last",
                           agent_id, env.req_tx[agent_id].pending, fa_limit));
      do begin
        count = 0;
        foreach (fa_open[k]) if (fa_open[k].must && !fa_open[k].late) count++;
        if (count != 0) @(negedge env.clk_vif.clk);
      end while (count != 0);
      wait_cycles(2);
      fa_checking = 0;
      fa_tracing  = 0;
      wait_cycles(1);

      // reset and release: the agent takes every beat again
      phase = $sformatf("reset and release %0d of agent %0d", rounds, agent_id);
      rel_tap(agent_id);
      env.req_mon[agent_id].out = null;
      env.rsp_rx[agent_id].hold = 0;
      rel_reset_agent(agent_id);
      fa_open.delete();
      foreach (fa_reserved[t]) fa_reserved[t] = 0;
      write_reg(REG_FENCE_RELEASE, 32'h1 << agent_id);
      started = cycle;
      rel_poll(12'h1 << agent_id, release_bound() + 20000, done, released_at);
      rel_untap(agent_id);
      if (!done[agent_id]) begin
        tb_error($sformatf("release %0d of agent %0d still running %0d cycles after the write",
                           rounds, agent_id, release_bound() + 20000));
        break;
      end
      rel_check_none_after(agent_id, released_at);
      if (released_at - started > longest) longest = released_at - started;
      set_model_fences(env.sb.fences & ~(16'h1 << agent_id));
      write_reg(REG_FENCE, 32'h1 << (16 + agent_id));
      rounds++;
    end
    env.agent[agent_id].stop = 1;
    if (errors != 0) begin
      foreach (conforming[i]) env.agent[conforming[i]].stop = 1;
      return;
    end
    while (joined != conforming.size()) @(negedge env.clk_vif.clk);
    env.agent[agent_id].stop = 0;

    finish(20000);
    log_running = 0;
    wait_cycles(250);
    read_error_log();

    // Lost copies are written back poisoned and log ERR_AXI_READ when
    // filled again. A stalled agent may also reach its egress timeout.
    phase = "error log check";
    allowed = (32'h1 << ERR_FENCED) | (32'h1 << ERR_AXI_READ);
    if (stalled) allowed |= 32'h1 << ERR_EGRESS_TIMEOUT;
    read_reg(REG_ERR_STATUS, value);
    if ((value & ~allowed) != 0) begin
      text = "";
      foreach (log_records[i])
        if (!allowed[log_records[i][4:0]])
          text = {text, $sformatf(" class %0d source %0d syndrome 0x%04h;", log_records[i][4:0],
                                  log_records[i][11:8], log_records[i][31:16])};
      tb_error($sformatf("ERR_STATUS 0x%08h, expected only 0x%08h, log:%s", value, allowed, text));
    end
    foreach (log_records[i])
      if (log_records[i][12] && int'(log_records[i][11:8]) != agent_id)
        tb_error($sformatf("error log blames conforming source %0d with class %0d",
                           log_records[i][11:8], log_records[i][4:0]));
    read_count(ERR_FENCED, count);
    if (count < fa_fenced_taken)
      tb_error($sformatf("ERR_COUNT[ERR_FENCED] reads %0d, expected at least the %0d requests taken from fenced agent %0d",
                         count, fa_fenced_taken, agent_id));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h at the end", value[11:0]));
    if (rounds == 0) tb_error("no fence and release round ran");
    if (fa_fenced_taken == 0) tb_error($sformatf("no request of agent %0d was taken while fenced", agent_id));
    if (!stalled && fa_answered == 0) tb_error("no request of the fenced agent was answered");

    read_count(ERR_EGRESS_TIMEOUT, count);
    if (stalled)
      figure = $sformatf(
          "%0d rounds, %0d requests of agent %0d taken while fenced and stalled, %0d egress timeouts, longest release %0d cycles, %0d model checks",
          rounds, fa_fenced_taken, agent_id, count, longest, env.sb.calls);
    else
      figure = $sformatf(
          "%0d rounds, %0d requests of agent %0d taken while fenced, %0d error responses, longest %0d cycles (limit %0d), %0d answers to earlier requests, longest release %0d cycles",
          rounds, fa_fenced_taken, agent_id, fa_answered, fa_longest, fa_limit, fa_earlier,
          longest);
  endtask

  // ==========================================================================
  // fence_gets_behind_miss
  // ==========================================================================

  // Agent 4 misses on a line of slice 1, and a GetS of agent 8 to the same
  // line is taken while the memory read is out, at an edge from 6 before to
  // 2 after the FENCE_SET edge of agent 8. Agent 4 gets clean Data(E) when
  // the read returns, agent 8 never gets Data, and the release of agent 8
  // ends. One round, with its release, for each edge.
  task fence_gets_behind_miss();
    longint unsigned        x       [$];
    longint unsigned        released_at;
    longint unsigned        header;
    bit              [NumAgents-1:0] done;
    int                     waited;
    int                     tid;
    int                     count;
    slice_lines(1, 64'h2_A000, 9, x);
    bring_up();
    env.memory_latency(300, 300);
    env.agent[8].expect_errors = 1;

    for (int offset = -6; offset <= 2 && errors == 0; offset++) begin
      automatic int k = offset + 6;
      phase = $sformatf("miss of agent 4 on 0x%010h, GetS of agent 8 at the fence edge %0d",
                        x[k] << 6, offset);
      env.agent[4].load(x[k]);
      waited = 0;
      while (env.mem[1].reads_live == 0 && waited < 200) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      if (env.mem[1].reads_live == 0) tb_error("memory read of the miss never issued");

      // The write ends its access phase 28 edges after it is called, and a
      // request sent at a falling edge is taken two edges later.
      rel_tap(8);
      count = env.req_mon[8].messages;
      fork
        write_reg(REG_FENCE_SET, 32'h1 << 8);
        begin
          wait_cycles(26 + offset);
          env.agent[8].load(x[k]);
          tid = env.agent[8].lines[x[k]].tid;
        end
      join
      rel_wait_headers(8, count + 1, 20);
      header = env.req_mon[8].last_header;
      env.golden.fence(8);
      set_model_fences(env.sb.fences | (16'h1 << 8));
      tb_note($sformatf("GetS of agent 8 taken at edge %0d, FENCE_SET edge %0d", header,
                        env.apb.last_edge));
      wait_cycles(FenceSettleCycles + 1);
      if (env.mem[1].reads_live == 0)
        tb_error("fill taken before the fence was in force, the case was not driven");

      wait_idle(4, 3000);
      if (env.agent[4].state(x[k]) != L2_E || env.agent[4].lines[x[k]].poison)
        tb_error($sformatf("agent 4 holds line 0x%010h in %s, poison %0d, expected clean E",
                           x[k] << 6, env.agent[4].state(x[k]).name(),
                           env.agent[4].lines[x[k]].poison));
      wait_cycles(200);
      if (rel_count(OP_DATA_RSP, tid) != 0)
        tb_error($sformatf("fenced agent 8 got Data for its GetS behind the miss, offset %0d",
                           offset));

      rel_reset_agent(8);
      write_reg(REG_FENCE_RELEASE, 32'h1 << 8);
      rel_poll(12'h1 << 8, release_bound() + 2000, done, released_at);
      rel_untap(8);
      if (!done[8]) tb_error("release of agent 8 did not end");
      rel_check_none_after(8, released_at);
      set_model_fences(env.sb.fences & ~(16'h1 << 8));
      write_reg(REG_FENCE, 32'h1 << (16 + 8));
    end
    finish(5000);
  endtask
