// ============================================================================
// eyd_tb_tests_fence.svh : fence ordering against waiting requests
// ============================================================================

  task run_fence(output bit found);
    found = 1;
    case (name)
      "gets_behind_fenced_miss":          gets_behind_fenced_miss();
      "gets_fenced_requester_owner_data": gets_fenced_requester_owner_data();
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
