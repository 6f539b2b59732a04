// ============================================================================
// eyd_tb_tests_timer.svh : forward timer start against held outputs
// ============================================================================

  task run_timer(output bit found);
    found = 1;
    case (name)
      "timer_start_rsp_stall": timer_start_rsp_stall();
      "timer_start_fwd_hold":  timer_start_fwd_hold();
      default:                 found = 0;
    endcase
  endtask

  // ==========================================================================
  // Forward held in the slice behind a full response queue
  // ==========================================================================

  // Agent 10 takes one rsp_out beat in every Pace cycles while twelve GetS
  // hits of its own wait for their data, so the response queues of slice 1
  // stay full and its pipeline moves one step for each response that agent
  // 10 takes. Agent 0's GetM enters behind them, and its Fwd-GetM to owner 1
  // waits in stage W or D2 for at least one such step, longer than
  // FWD_TIMEOUT.
  // Every agent takes its forward-plane beats, so an answer taken within
  // FWD_TIMEOUT - 128 cycles of the offer is in time however long the forward
  // waited in the slice. Owner 1 answers at once: its Data is used and no
  // agent is fenced, agent 10 included, whose drain counter stays below
  // EGRESS_TIMEOUT.
  task timer_start_rsp_stall();
    localparam int Hits = 12;
    localparam int Pace = 100;
    longint unsigned        x     [$];
    logic            [31:0] value;
    longint unsigned        header;
    longint unsigned        offered;
    int                     seen;
    int                     timeout;

    timeout = 200;
    slice_lines(1, 64'h2_6000, Hits + 1, x);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'(timeout));
    write_reg(REG_EGRESS_TIMEOUT, 32'd10000);
    wait_cycles(8);

    phase = "owner 1 in M, the lines of agent 10 in V";
    env.agent[1].store(x[0]);
    wait_state(1, x[0], L2_M, 2000);
    for (int k = 1; k <= Hits; k++) env.agent[10].load(x[k]);
    wait_idle(10, 3000);
    for (int k = 1; k <= Hits; k++) env.agent[10].evict(x[k]);
    wait_idle(10, 3000);

    phase = "GetS hits of agent 10 on a slow rsp_out, GetM of agent 0 behind them";
    env.rsp_rx[10].pace = Pace;
    for (int k = 1; k <= Hits; k++) env.agent[10].load(x[k]);
    wait_cycles(40);
    seen = env.fwd_mon[1].messages;
    env.agent[0].store(x[0]);
    while (env.req_tx[0].pending != 0) @(negedge env.clk_vif.clk);
    header = env.req_mon[0].last_header;

    phase = "owner 1 answers the forward as soon as it is offered";
    offered = 0;
    for (int waited = 0; waited < 20 * Pace * 3 && offered == 0; waited++) begin
      @(negedge env.clk_vif.clk);
      if (env.fwd_mon[1].messages != seen) offered = env.fwd_mon[1].last_header;
    end
    if (offered == 0) tb_error("Fwd-GetM never reached owner 1");
    else if (offered - header < longint'(timeout) + 128)
      tb_error($sformatf("Fwd-GetM offered %0d cycles after the GetM, %s", offered - header,
                         "so it was not held in the slice for longer than FWD_TIMEOUT"));
    wait_idle(0, 20 * Pace * 3);
    wait_idle(10, 20 * Pace * 3);
    env.rsp_rx[10].pace = 0;
    if (env.agent[0].state(x[0]) != L2_M || env.agent[0].lines[x[0]].poison)
      tb_error($sformatf("GetM ended in %s poison %0d, expected M with the owner's data",
                         env.agent[0].state(x[0]).name(), env.agent[0].lines[x[0]].poison));

    phase = "no agent fenced";
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0", value[11:0]));
    check_no_errors("forward held in the slice");
    finish(5000);
    if (offered != 0)
      figure = $sformatf("Fwd-GetM offered %0d cycles after the GetM header, FWD_TIMEOUT %0d",
                         offered - header, timeout);
  endtask

  // ==========================================================================
  // Forward held at the top behind a copy for a stuck agent
  // ==========================================================================

  // Agent 10 stops taking forward-plane beats with three Put-Acks on their
  // way to it, so the third waits at the top of slice 1 and the Fwd-GetM of
  // agent 0's GetM to owner 1 waits behind it after leaving the slice, until
  // the egress timeout fences agent 10. FWD_TIMEOUT is programmed at the
  // least that Forward Timeout allows for an answer time of AnswerTime, and
  // owner 1 takes that long to answer: its Data is used, and only agent 10
  // is fenced, by its egress timeout.
  task timer_start_fwd_hold();
    localparam int EgressLimit = 600;
    localparam int AnswerTime = 100;
    longint unsigned             x       [$];
    mailbox #(eyd_tb_msg)        sink;
    logic                 [31:0] value;
    longint unsigned             header;
    longint unsigned             offered;
    int                          timeout;
    int                          expected[NumErrClasses];

    timeout = EgressLimit + 256 + AnswerTime;
    slice_lines(1, 64'h2_7000, 4, x);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'(timeout));
    write_reg(REG_EGRESS_TIMEOUT, 32'(EgressLimit));
    wait_cycles(8);

    phase = "owner 1 in M, three lines of agent 10 in E";
    env.agent[1].store(x[0]);
    wait_state(1, x[0], L2_M, 2000);
    for (int k = 1; k <= 3; k++) env.agent[10].load(x[k]);
    wait_idle(10, 3000);

    phase = "agent 10 holds its forward plane, Put-Acks to it, then the GetM";
    env.sb.fence_expected[10] = 1;
    env.agent[10].expect_errors = 1;
    env.fwd_rx[10].hold = 1;
    for (int k = 1; k <= 3; k++) env.agent[10].evict(x[k]);
    wait_cycles(40);
    env.agent[1].hold_line[x[0]] = 1;
    env.agent[0].store(x[0]);
    while (env.req_tx[0].pending != 0) @(negedge env.clk_vif.clk);
    header = env.req_mon[0].last_header;

    offered = 0;
    for (int waited = 0; waited < EgressLimit + 1000 && offered == 0; waited++) begin
      @(negedge env.clk_vif.clk);
      if (env.agent[1].held.size() != 0) offered = env.fwd_mon[1].last_header;
    end
    if (offered == 0) tb_error("Fwd-GetM never reached owner 1");
    if (offered - header < longint'(EgressLimit) - 150)
      tb_error($sformatf("Fwd-GetM offered %0d cycles after the GetM, %s", offered - header,
                         "so it never waited behind agent 10"));

    phase = "owner 1 answers AnswerTime cycles after the offer";
    while (cycle < offered + longint'(AnswerTime)) @(negedge env.clk_vif.clk);
    env.agent[1].release_line(x[0]);

    // agent 10 is fenced by now and drops whatever the home still sends it
    read_reg(REG_FENCE, value);
    if (!value[10]) tb_error("agent 10 not fenced after its egress timeout");
    env.agent[10].stop = 1;
    sink = new();
    env.fwd_mon[10].out = sink;
    env.agent[10].silent = 1;
    env.golden.fence(10);
    env.fwd_rx[10].hold = 0;
    while (env.req_tx[10].pending != 0) @(negedge env.clk_vif.clk);
    wait_cycles(50);
    set_model_fences(16'(1) << 10);

    wait_idle(0, 3000);
    if (env.agent[0].state(x[0]) != L2_M || env.agent[0].lines[x[0]].poison)
      tb_error($sformatf("GetM ended in %s poison %0d, expected M with the owner's data",
                         env.agent[0].state(x[0]).name(), env.agent[0].lines[x[0]].poison));

    phase = "only agent 10 fenced, by its egress timeout";
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h400)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected only agent 10", value[11:0]));
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_EGRESS_TIMEOUT] = 1;
    check_counts(phase, expected, 1);
    read_error_log();
    if (logged_from(ERR_EGRESS_TIMEOUT, 10) != 1)
      tb_error($sformatf("error log holds %0d ERR_EGRESS_TIMEOUT records of agent 10",
                         logged_from(ERR_EGRESS_TIMEOUT, 10)));
    foreach (log_records[i])
      if (log_records[i][4:0] == ERR_EGRESS_TIMEOUT && log_records[i][16])
        tb_error("ERR_EGRESS_TIMEOUT syndrome names the response plane, the forward plane stopped");
    finish(5000);
    if (offered != 0)
      figure = $sformatf(
          "Fwd-GetM offered %0d cycles after the GetM header, EGRESS_TIMEOUT %0d, FWD_TIMEOUT %0d",
          offered - header, EgressLimit, timeout);
  endtask
