// ============================================================================
// eyd_tb_tests_duplicate.svh : second live request of one agent to a line
// ============================================================================

  task run_duplicate(output bit found);
    found = 1;
    case (name)
      "duplicate_gets_miss_in_tracker":    duplicate_gets_miss_in_tracker();
      "duplicate_getm_owner_forward":      duplicate_getm_owner_forward();
      "duplicate_gets_data_in_egress":     duplicate_gets_data_in_egress();
      "duplicate_putm_put_ack_held":       duplicate_put_ack_held(OP_PUTM);
      "duplicate_gets_put_ack_held":       duplicate_put_ack_held(OP_GETS);
      "duplicate_gets_same_cycle_as_data": beside_last_data_beat(OP_GETS, 0);
      "gets_one_cycle_after_data":         beside_last_data_beat(OP_GETS, 1);
      "duplicate_putm_same_cycle_as_data": beside_last_data_beat(OP_PUTM, 0);
      "getm_one_cycle_after_put_ack":      getm_one_cycle_after_put_ack();
      default:                             found = 0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // Agent 9 is driven by the test. Its responses, forwards and request
  // headers are collected here, by tag.
  mailbox #(eyd_tb_msg) dup_rsp_box;
  mailbox #(eyd_tb_msg) dup_fwd_box;
  mailbox #(eyd_tb_msg) dup_req_box;
  eyd_tb_msg            dup_got   [int];
  eyd_tb_msg            dup_put_ack[int];
  eyd_tb_msg            dup_sent  [int];

  // A whole request plane beat is held for these tests, so the egress
  // timeout is raised out of reach.
  task dup_begin(bit own_forwards);
    dup_rsp_box = new();
    dup_fwd_box = new();
    dup_req_box = new();
    dup_got.delete();
    dup_put_ack.delete();
    dup_sent.delete();
    env.rsp_out_mon[9].out = dup_rsp_box;
    env.req_mon[9].out = dup_req_box;
    if (own_forwards) env.fwd_mon[9].out = dup_fwd_box;
    write_reg(REG_EGRESS_TIMEOUT, 32'hFFFF);
    wait_cycles(8);
  endtask

  task dup_send(int op, int tid, longint unsigned line);
    eyd_tb_msg m;
    m = make_msg(op, 9, tid, line << 6);
    if (op == OP_PUTM) begin
      for (int k = 0; k < 16; k++) m.line[32*k+:32] = $urandom;
      m.hdr.dirty = 1;
    end
    env.req_tx[9].send(m);
  endtask

  function void dup_sort();
    eyd_tb_msg m;
    while (dup_req_box.try_get(m)) dup_sent[int'(m.hdr.tid)] = m;
    while (dup_fwd_box.try_get(m)) begin
      if (m.hdr.opcode == OP_PUT_ACK && !dup_put_ack.exists(int'(m.hdr.tid)))
        dup_put_ack[int'(m.hdr.tid)] = m;
      else tb_error($sformatf("%s: agent 9 got %s at cycle %0d", phase, m.show(), cycle));
    end
    while (dup_rsp_box.try_get(m)) begin
      if (dup_got.exists(int'(m.hdr.tid)))
        tb_error($sformatf("%s: second response to tag 0x%02x: %s", phase, m.hdr.tid, m.show()));
      else dup_got[int'(m.hdr.tid)] = m;
    end
  endfunction

  // every tag answered with its opcode, and nothing else
  task dup_expect(int ops[$], int tids[$], int limit);
    int missing;
    for (int waited = 0; waited <= limit; waited++) begin
      dup_sort();
      missing = 0;
      foreach (tids[i]) if (!dup_got.exists(tids[i])) missing++;
      if (missing == 0) break;
      @(negedge env.clk_vif.clk);
    end
    foreach (tids[i]) begin
      if (!dup_got.exists(tids[i]))
        tb_error($sformatf("%s: no %s to tag 0x%02x within %0d cycles", phase, op_name(ops[i]),
                           tids[i], limit));
      else if (int'(dup_got[tids[i]].hdr.opcode) != ops[i])
        tb_error($sformatf("%s: tag 0x%02x got %s, expected %s", phase, tids[i],
                           dup_got[tids[i]].show(), op_name(ops[i])));
    end
    foreach (dup_got[t]) begin
      bit listed;
      listed = 0;
      foreach (tids[i]) if (tids[i] == t) listed = 1;
      if (!listed) tb_error($sformatf("%s: unexpected %s", phase, dup_got[t].show()));
    end
  endtask

  task dup_wait_put_ack(int tid, int limit);
    for (int waited = 0; waited < limit && !dup_put_ack.exists(tid); waited++) begin
      @(negedge env.clk_vif.clk);
      dup_sort();
    end
    if (!dup_put_ack.exists(tid))
      tb_error($sformatf("%s: no Put-Ack to tag 0x%02x within %0d cycles", phase, tid, limit));
  endtask

  task dup_wait_header(int tid, int limit);
    for (int waited = 0; waited < limit && !dup_sent.exists(tid); waited++) begin
      @(negedge env.clk_vif.clk);
      dup_sort();
    end
    if (!dup_sent.exists(tid))
      tb_error($sformatf("%s: request with tag 0x%02x not taken within %0d cycles", phase, tid,
                         limit));
  endtask

  task dup_wait_offered(virtual eyd_beat_if vif, int limit);
    int waited;
    waited = 0;
    while (!vif.valid && waited < limit) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (!vif.valid) tb_error($sformatf("%s: no beat offered within %0d cycles", phase, limit));
  endtask

  // the answer to tag first was taken after the header of tag second
  function void dup_check_after(int first, int second, bit put_ack);
    eyd_tb_msg answer;
    if (!dup_sent.exists(second)) return;
    if (put_ack ? !dup_put_ack.exists(first) : !dup_got.exists(first)) return;
    answer = put_ack ? dup_put_ack[first] : dup_got[first];
    if (answer.last_stamp <= dup_sent[second].stamp)
      tb_error($sformatf({"%s: the answer to tag 0x%02x was taken at cycle %0d, before the ",
                          "header of tag 0x%02x at cycle %0d"}, phase, first, answer.last_stamp,
                         second, dup_sent[second].stamp));
  endfunction

  // A clean run apart from the duplicates: ERR_COUNT, the first-error
  // capture and the log FIFO hold exactly one ERR_DUPLICATE event of agent 9
  // per tag in tids, with the line address and the tag as syndrome.
  task dup_check_log(longint unsigned line, int tids[$]);
    int          expected[NumErrClasses];
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] alo;
    logic [31:0] ahi;
    logic [31:0] synd;
    int          seen     [int];
    phase = "error counters and log";
    wait_cycles(40);
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_DUPLICATE] = tids.size();
    check_counts("duplicate requests", expected, 0);

    read_reg(REG_ERR_FIRST_INFO, info);
    if (tids.size() == 0 && info[31])
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h holds an event, none was injected", info));
    if (tids.size() != 0 && (!info[31] || info[4:0] != ERR_DUPLICATE || !info[12] ||
                             info[11:8] != 4'd9))
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h, expected ERR_DUPLICATE of source 9", info));

    read_reg(REG_ERR_LOG_STATUS, status);
    if (status[8]) tb_error("ERR_LOG_STATUS.OVERFLOW set");
    if (int'(status[4:0]) != tids.size())
      tb_error($sformatf("ERR_LOG_STATUS.COUNT %0d, expected %0d", status[4:0], tids.size()));
    for (int k = 0; k < int'(status[4:0]); k++) begin
      read_reg(REG_ERR_LOG_INFO, info);
      read_reg(REG_ERR_LOG_ALO, alo);
      read_reg(REG_ERR_LOG_AHI, ahi);
      read_reg(REG_ERR_LOG_SYND, synd);
      write_reg(REG_ERR_LOG_POP, 32'h1);
      if (!info[31] || info[4:0] != ERR_DUPLICATE || !info[12] || info[11:8] != 4'd9 ||
          {ahi[7:0], alo} != 40'(line << 6)) begin
        tb_error($sformatf({"log record INFO 0x%08h address 0x%02h%08h, expected ERR_DUPLICATE ",
                            "of source 9 at 0x%010h"}, info, ahi[7:0], alo, line << 6));
        continue;
      end
      seen[int'(synd[7:0])] = seen.exists(int'(synd[7:0])) ? seen[int'(synd[7:0])] + 1 : 1;
      tb_note($sformatf("log record ERR_DUPLICATE source 9 address 0x%02h%08h syndrome 0x%04h",
                        ahi[7:0], alo, synd[15:0]));
    end
    foreach (tids[i])
      if (!seen.exists(tids[i]) || seen[tids[i]] != 1)
        tb_error($sformatf("log holds %0d ERR_DUPLICATE records with syndrome tag 0x%02x, expected 1",
                           seen.exists(tids[i]) ? seen[tids[i]] : 0, tids[i]));
  endtask

  // a dirty line shared by cores 0 and 7, idle afterwards
  task dup_shared_line(longint unsigned line);
    phase = "dirty line shared by cores 0 and 7";
    env.agent[0].store(line);
    wait_state(0, line, L2_M, 2000);
    env.agent[7].load(line);
    wait_state(7, line, L2_S, 2000);
    wait_state(0, line, L2_S, 2000);
    wait_cycles(100);
  endtask

  // ==========================================================================
  // The first request inside its slice
  // ==========================================================================

  // The first GetS misses behind a 400-cycle memory, and the duplicate comes
  // while its tracker waits for the fill.
  task duplicate_gets_miss_in_tracker();
    longint unsigned l[$];
    slice_lines(1, 64'h9_8000, 1, l);
    bring_up();
    dup_begin(1);
    env.memory_latency(400, 400);

    phase = "GetS miss of agent 9 and a duplicate while it waits for memory";
    dup_send(OP_GETS, 'h31, l[0]);
    wait_cycles(60);
    dup_send(OP_GETS, 'h32, l[0]);
    dup_wait_header('h32, 100);
    dup_expect('{OP_DATA_RSP, OP_ERR_RSP}, '{'h31, 'h32}, 2000);
    dup_check_after('h31, 'h32, 0);
    dup_check_log(l[0], '{'h32});
    env.final_check();
  endtask

  // The first GetM waits for the Data of owner core 0, which holds the
  // forward, and the duplicate GetM comes meanwhile.
  task duplicate_getm_owner_forward();
    longint unsigned l[$];
    slice_lines(3, 64'h9_8000, 1, l);
    bring_up();
    dup_begin(1);

    phase = "core 0 takes the line in M";
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[0].hold_line[l[0]] = 1;

    phase = "GetM of agent 9 forwarded to core 0, then a duplicate GetM";
    dup_send(OP_GETM, 'h31, l[0]);
    for (int waited = 0; waited < 300 && env.agent[0].held.size() == 0; waited++) wait_cycles(1);
    if (env.agent[0].held.size() == 0) tb_error("no Fwd-GetM reached core 0 within 300 cycles");
    wait_cycles(40);
    dup_send(OP_GETM, 'h32, l[0]);
    dup_wait_header('h32, 100);
    wait_cycles(60);
    env.agent[0].release_line(l[0]);
    dup_expect('{OP_DATA_RSP, OP_ERR_RSP}, '{'h31, 'h32}, 2000);
    dup_check_after('h31, 'h32, 0);
    if (dup_got.exists('h31) && dup_got['h31].hdr.grant != GRANT_M)
      tb_error($sformatf("GetM answered with grant %0d", dup_got['h31].hdr.grant));
    wait_state(0, l[0], L2_I, 100);
    dup_check_log(l[0], '{'h32});
    env.final_check();
  endtask

  // ==========================================================================
  // The first request retired, its answer held at the port
  // ==========================================================================

  // The first GetS hits a shared line, and its Data(S) waits in the egress
  // for 200 cycles while agent 9 takes nothing on the response plane. The
  // slice has sent its last message, so its tracker has retired. The
  // duplicate comes then.
  task duplicate_gets_data_in_egress();
    longint unsigned l[$];
    slice_lines(1, 64'h5_8000, 1, l);
    bring_up();
    dup_shared_line(l[0]);
    dup_begin(1);

    phase = "GetS of agent 9 with its Data held on the response plane";
    env.rsp_rx[9].hold = 1;
    dup_send(OP_GETS, 'h31, l[0]);
    dup_wait_offered(vif_rsp_out[9], 300);
    wait_cycles(200);
    if (!vif_rsp_out[9].valid) tb_error("the Data of the first GetS is no longer offered");

    phase = "duplicate GetS while the Data waits";
    dup_send(OP_GETS, 'h32, l[0]);
    dup_wait_header('h32, 100);
    wait_cycles(100);
    env.rsp_rx[9].hold = 0;
    dup_expect('{OP_DATA_RSP, OP_ERR_RSP}, '{'h31, 'h32}, 2000);
    dup_check_after('h31, 'h32, 0);
    dup_check_log(l[0], '{'h32});
    env.final_check();
  endtask

  // Agent 9 writes a line back with PutM, and its Put-Ack waits on the
  // forward plane, which agent 9 does not take. A second PutM (or a GetS) of
  // the line comes while the Put-Ack waits.
  task duplicate_put_ack_held(int second_op);
    longint unsigned l[$];
    int              put_tid;
    slice_lines(2, 64'h5_8000, 1, l);
    bring_up();
    dup_begin(0);

    phase = "agent 9 takes the line in M";
    env.rsp_out_mon[9].out = env.agent[9].rsp_box;
    env.agent[9].store(l[0]);
    wait_state(9, l[0], L2_M, 2000);
    env.rsp_out_mon[9].out = dup_rsp_box;

    phase = "PutM of agent 9 with its Put-Ack held on the forward plane";
    env.fwd_rx[9].hold = 1;
    env.agent[9].evict(l[0]);
    put_tid = env.agent[9].lines[l[0]].tid;
    dup_wait_offered(vif_fwd[9], 300);
    wait_cycles(150);
    if (!vif_fwd[9].valid) tb_error("the Put-Ack is no longer offered");

    phase = $sformatf("%s of agent 9 while the Put-Ack waits", op_name(second_op));
    dup_send(second_op, 'hF2, l[0]);
    dup_wait_header('hF2, 100);
    dup_expect('{OP_ERR_RSP}, '{'hF2}, 1000);
    if (env.agent[9].state(l[0]) != L2_MI_A)
      tb_error($sformatf("agent 9 in %s before the Put-Ack was released",
                         env.agent[9].state(l[0]).name()));
    env.fwd_rx[9].hold = 0;
    wait_state(9, l[0], L2_I, 500);
    if (put_tid == 'hF2) tb_error("the agent's PutM used the duplicate's tag");
    dup_check_log(l[0], '{'hF2});
    env.final_check();
  endtask

  // ==========================================================================
  // Second header beside the last beat of the answer
  // ==========================================================================

  // Take the held beat of rx in the next cycle and send m so that its header
  // is taken offset cycles later. Both start one time unit after a falling
  // edge, so neither races the drivers' own updates at that edge.
  task dup_release_and_send(eyd_tb_rx rx, int op, int tid, longint unsigned line, int offset);
    @(negedge env.clk_vif.clk);
    #1;
    rx.allow = 1;
    repeat (offset) begin
      @(negedge env.clk_vif.clk);
      #1;
    end
    dup_send(op, tid, line);
  endtask

  // The first GetS hits a shared line. Agent 9 takes the first two beats of
  // its Data(S) and holds the last, then takes it in the cycle in which the
  // header of a second request is taken (offset 0) or one cycle before it
  // (offset 1). One cycle later the first request has ended, so a second
  // GetS is answered with Data(S). A PutM as the second request has its data
  // beats taken after the last Data beat, and its header cycle decides.
  task beside_last_data_beat(int second_op, int offset);
    longint unsigned l[$];
    int              none[$];
    bit              duplicate;
    slice_lines(0, 64'h5_8000, 1, l);
    duplicate = offset == 0;
    bring_up();
    dup_shared_line(l[0]);
    dup_begin(1);

    phase = "GetS of agent 9, last Data beat held";
    env.rsp_rx[9].hold = 1;
    env.rsp_rx[9].allow = 2;
    dup_send(OP_GETS, 'h31, l[0]);
    for (int waited = 0; waited < 300 && env.rsp_rx[9].allow != 0; waited++) wait_cycles(1);
    wait_cycles(20);
    if (!vif_rsp_out[9].valid || !vif_rsp_out[9].last)
      tb_error("the last beat of the first Data is not waiting at the port");

    phase = $sformatf("%s, header %0d cycles after the last Data beat", op_name(second_op), offset);
    dup_release_and_send(env.rsp_rx[9], second_op, 'h32, l[0], offset);
    dup_wait_header('h32, 50);
    wait_cycles(4);
    env.rsp_rx[9].hold = 0;
    if (second_op == OP_PUTM && !duplicate) begin
      dup_wait_put_ack('h32, 500);
      dup_expect('{OP_DATA_RSP}, '{'h31}, 2000);
    end else begin
      dup_expect('{OP_DATA_RSP, duplicate ? int'(OP_ERR_RSP) : int'(OP_DATA_RSP)}, '{'h31, 'h32},
                 2000);
    end
    if (dup_put_ack.exists('h32) && duplicate)
      tb_error($sformatf("%s: the duplicate PutM got a Put-Ack", phase));
    if (dup_got.exists('h31) && dup_sent.exists('h32) &&
        dup_got['h31].last_stamp + longint'(offset) != dup_sent['h32].stamp)
      tb_error($sformatf("stimulus missed its cycle: last Data beat at %0d, second header at %0d",
                         dup_got['h31].last_stamp, dup_sent['h32].stamp));
    if (duplicate) dup_check_log(l[0], '{'h32});
    else dup_check_log(l[0], none);
    env.final_check();
  endtask

  // Agent 9 writes a line back with PutM and sends a GetM of the line whose
  // header is taken one cycle after the Put-Ack. It is no duplicate.
  task getm_one_cycle_after_put_ack();
    longint unsigned l[$];
    int              none[$];
    slice_lines(2, 64'h9_8000, 1, l);
    bring_up();
    dup_begin(1);

    phase = "GetM of agent 9";
    dup_send(OP_GETM, 'h31, l[0]);
    dup_expect('{OP_DATA_RSP}, '{'h31}, 2000);

    phase = "PutM with its Put-Ack held";
    env.fwd_rx[9].hold = 1;
    dup_send(OP_PUTM, 'h33, l[0]);
    dup_wait_offered(vif_fwd[9], 300);
    wait_cycles(20);

    phase = "GetM one cycle after the Put-Ack";
    dup_release_and_send(env.fwd_rx[9], OP_GETM, 'h34, l[0], 1);
    dup_wait_header('h34, 50);
    wait_cycles(4);
    env.fwd_rx[9].hold = 0;
    dup_wait_put_ack('h33, 100);
    dup_expect('{OP_DATA_RSP, OP_DATA_RSP}, '{'h31, 'h34}, 2000);
    if (dup_put_ack.exists('h33) && dup_sent.exists('h34) &&
        dup_put_ack['h33].last_stamp + 1 != dup_sent['h34].stamp)
      tb_error($sformatf("stimulus missed its cycle: Put-Ack at %0d, GetM header at %0d",
                         dup_put_ack['h33].last_stamp, dup_sent['h34].stamp));
    dup_check_log(l[0], none);
    env.final_check();
  endtask
