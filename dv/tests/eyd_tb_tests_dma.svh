// ============================================================================
// eyd_tb_tests_dma.svh : DMA, fence release and fill fence cases
// ============================================================================

  task run_dma(output bit found);
    found = 1;
    case (name)
      "dma_write_line_before_burst_end":  dma_write_line_before_burst_end();
      "fence_release_keeps_other_fenced": fence_release_keeps_other_fenced();
      "fence_after_fill_left_buffer":     fence_after_fill_left_buffer();
      "dma_full_write_dirty_victim":      dma_full_write_dirty_victim();
      "dma_inv_timeout_silent_sharer":    dma_inv_timeout_silent_sharer();
      "dma_recall_owner_inv_ack":         dma_recall_owner_inv_ack();
      "dma_recall_timeout_silent_owner":  dma_recall_timeout_silent_owner();
      default:                            found = 0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // directory entry of a line through DIR_READ, found = 0 when no way holds it
  task dir_entry_of(longint unsigned line, output bit found, output dir_entry_t entry);
    logic [31:0] value;
    logic [31:0] tag_word;
    int          polls;
    found = 0;
    entry = '0;
    write_reg(REG_DIR_READ_STAT, 32'h2);
    write_reg(REG_DIR_READ_CTRL, (32'(slice_index(line << 6)) << 12) |
                                 32'(line & longint'(sets - 1)));
    polls = 0;
    do begin
      read_reg(REG_DIR_READ_STAT, value);
      polls++;
    end while (!value[1] && polls < 500);
    if (!value[1]) begin
      tb_error($sformatf("directory read of line 0x%010h never done", line << 6));
      return;
    end
    for (int w = 0; w < NumWays; w++) begin
      read_reg(REG_DIR_READ_DATA + 16'(8 * w), tag_word);
      read_reg(REG_DIR_READ_DATA + 16'(8 * w + 4), value);
      if (value[3:0] != 4'(DIR_I) && longint'(tag_word[25:0]) == (line >> $clog2(sets))) begin
        found         = 1;
        entry.state   = dir_state_e'(value[3:0]);
        entry.owner   = value[7:4];
        entry.sharers = value[19:8];
        entry.dirty   = value[20];
        entry.poison  = value[21];
      end
    end
  endtask

  // DIR_READ of a line against the reference model and the expected entry
  task check_dir(string what, longint unsigned line, dir_state_e state, int owner,
                 bit [NumAgents-1:0] sharers, bit dirty, bit poison);
    bit         found;
    dir_entry_t entry;
    dir_entry_of(line, found, entry);
    if (eyd_ref_dir_check(line << 6, int'(found), int'(entry.state), int'(entry.owner),
                          int'(entry.sharers), int'(entry.dirty), int'(entry.poison)) != 0)
      tb_error($sformatf("%s: %s", what, eyd_ref_error()));
    if (!found || entry.state != state || entry.sharers != sharers || entry.dirty != dirty ||
        entry.poison != poison ||
        ((state == DIR_E || state == DIR_M) && int'(entry.owner) != owner))
      tb_error({
               $sformatf("%s: line 0x%010h reads %s owner %0d sharers 0x%03h dirty %0d poison %0d",
                         what, line << 6, found ? entry.state.name() : "absent", entry.owner,
                         entry.sharers, entry.dirty, entry.poison),
               $sformatf(", expected %s owner %0d sharers 0x%03h dirty %0d poison %0d",
                         state.name(), owner, sharers, dirty, poison)
               });
  endtask

  // one ERR_FWD_TIMEOUT record of the agent, naming the tracker of its forward
  function void check_timeout_record(int agent_id, eyd_tb_msg forward);
    if (logged_from(ERR_FWD_TIMEOUT, agent_id) != 1)
      tb_error($sformatf("error log holds %0d ERR_FWD_TIMEOUT records of agent %0d, expected 1",
                         logged_from(ERR_FWD_TIMEOUT, agent_id), agent_id));
    if (forward == null) return;
    foreach (log_records[i])
      if (log_records[i][4:0] == ERR_FWD_TIMEOUT && int'(log_records[i][11:8]) == agent_id &&
          log_records[i][23:16] != forward.hdr.tid)
        tb_error($sformatf(
                 "ERR_FWD_TIMEOUT of agent %0d names tracker 0x%02h, its forward had 0x%02h",
                 agent_id, log_records[i][23:16], forward.hdr.tid));
  endfunction

  task release_agents(bit [NumAgents-1:0] agents);
    logic [31:0] value;
    int          polls;
    write_reg(REG_FENCE_RELEASE, 32'(agents));
    polls = 0;
    do begin
      read_reg(REG_FENCE_RELEASE, value);
      polls++;
    end while ((value[NumAgents-1:0] & agents) != '0 && polls < 4000);
    if ((value[NumAgents-1:0] & agents) != '0)
      tb_error($sformatf("release sweep of agents 0x%03h still running", agents));
  endtask

  // ==========================================================================
  // dma_write_line_before_burst_end
  // ==========================================================================

  // A long coherent write recalls the owner of its first line and writes it
  // while later beats of the burst are still arriving. A core then reads that
  // line before the burst ends.
  task dma_write_line_before_burst_end();
    longint unsigned first;
    first = 64'h30_0000 >> 6;
    bring_up();

    phase = "owner of the first lines";
    env.agent[1].store(first);
    wait_state(1, first, L2_M, 2000);
    env.agent[1].store(first + 1);
    wait_state(1, first + 1, L2_M, 2000);

    phase = "long write burst and a read behind its first line";
    env.dma[0].burst(1, 0, (first << 6) + 8, 4000, 1);
    wait_cycles(40);
    env.agent[2].load(first);
    env.dma[0].drain(20000);
    wait_idle(2, 5000);

    phase = "LLC-coherent write burst";
    env.dma[1].burst(1, 1, (first << 6) + 4200, 3000, 0);
    wait_cycles(30);
    env.agent[3].load(((first << 6) + 4224) >> 6);
    env.dma[1].drain(20000);
    wait_idle(3, 5000);
    finish(20000);
    check_no_errors("DMA write read back before the burst ended");
  endtask

  // ==========================================================================
  // fence_release_keeps_other_fenced
  // ==========================================================================

  // Agents 2 and 3 are fenced and only 3 is released. The sweep must leave
  // the lines of agent 2 alone, so its M line still reads as a lost copy.
  task fence_release_keeps_other_fenced();
    longint unsigned        l       [$];
    logic            [31:0] value;
    bit                     found;
    dir_entry_t             entry;
    slice_lines(1, 64'h1_8000, 3, l);
    bring_up();

    phase = "owners and sharers";
    env.agent[2].store(l[0]);
    wait_state(2, l[0], L2_M, 2000);
    env.agent[3].load(l[1]);
    wait_state(3, l[1], L2_E, 2000);
    env.agent[2].load(l[2]);
    wait_state(2, l[2], L2_E, 2000);
    env.agent[3].load(l[2]);
    wait_state(3, l[2], L2_S, 2000);
    wait_state(2, l[2], L2_S, 2000);

    phase = "software fence of agents 2 and 3";
    write_reg(REG_FENCE_SET, 32'h0000_000C);
    env.golden.fence(2);
    env.golden.fence(3);
    set_model_fences(16'h000C);
    wait_cycles(8);

    phase = "release of agent 3 alone";
    env.agent[3].clear();
    env.golden.fenced[3] = 0;
    release_agents(12'h008);
    read_reg(REG_FENCE, value);
    if (!value[2] || value[3] || !value[16+3])
      tb_error($sformatf("FENCE 0x%08h after the release sweep of agent 3", value));
    set_model_fences(16'h0004);

    phase = "directory after the sweep";
    dir_entry_of(l[0], found, entry);
    if (!found || entry.state != DIR_M || entry.owner != 4'd2 || entry.poison)
      tb_error($sformatf(
               "line 0x%010h of fenced agent 2 reads %s owner %0d poison %0d after the release of 3",
               l[0] << 6,
               entry.state.name(),
               entry.owner,
               entry.poison
               ));
    dir_entry_of(l[1], found, entry);
    if (!found || entry.state != DIR_V || !entry.dirty || !entry.poison)
      tb_error($sformatf(
               "line 0x%010h of released agent 3 reads %s dirty %0d poison %0d",
               l[1] << 6,
               entry.state.name(),
               entry.dirty,
               entry.poison
               ));
    dir_entry_of(l[2], found, entry);
    if (!found || entry.state != DIR_S || entry.sharers != 12'h004)
      tb_error($sformatf(
               "shared line 0x%010h reads %s sharers 0x%03h",
               l[2] << 6,
               entry.state.name(),
               entry.sharers
               ));

    // an LLC-coherent read leaves the owner alone and sees the clean LLC copy
    phase = "LLC-coherent read of the fenced owner's line";
    env.dma[0].burst(0, 0, l[0] << 6, 64, 0);
    env.dma[0].drain(3000);

    phase = "request to the line of the agent still fenced";
    env.agent[0].load(l[0]);
    wait_state(0, l[0], L2_E, 3000);
    if (!env.agent[0].lines[l[0]].poison)
      tb_error($sformatf("Data for line 0x%010h of fenced agent 2 not poisoned", l[0] << 6));
    dir_entry_of(l[0], found, entry);
    if (!found || entry.state != DIR_E || entry.owner != 4'd0 || !entry.poison || !entry.dirty)
      tb_error($sformatf(
               "line 0x%010h reads %s owner %0d dirty %0d poison %0d after the lost copy",
               l[0] << 6,
               entry.state.name(),
               entry.owner,
               entry.dirty,
               entry.poison
               ));
    finish(5000);
  endtask

  // ==========================================================================
  // fence_after_fill_left_buffer
  // ==========================================================================

  // A miss whose Data response is already offered on rsp_out when its
  // requester is fenced still delivers it. The line stays owned by the
  // fenced agent, so the next request finds a lost copy.
  task fence_after_fill_left_buffer();
    longint unsigned        l       [$];
    bit                     found;
    dir_entry_t             entry;
    int                     waited;
    slice_lines(2, 64'h2_4000, 1, l);
    bring_up();

    phase = "miss with its Data response held";
    env.rsp_rx[0].hold = 1;
    env.agent[0].load(l[0]);
    waited = 0;
    while (!env.rsp_rx[0].vif.valid && waited < 2000) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (!env.rsp_rx[0].vif.valid) tb_error("Data response of the miss never offered");

    phase = "software fence with the Data response offered";
    write_reg(REG_FENCE_SET, 32'h0000_0001);
    env.golden.fence(0);
    set_model_fences(16'h0001);
    wait_cycles(8);
    env.rsp_rx[0].hold = 0;
    wait_idle(0, 3000);
    if (env.agent[0].state(l[0]) != L2_E)
      tb_error($sformatf(
               "fenced agent 0 holds line 0x%010h in %s, its offered Data(E) was expected",
               l[0] << 6,
               env.agent[0].state(
                   l[0]
               ).name()
               ));

    phase = "directory and next request";
    dir_entry_of(l[0], found, entry);
    if (!found || entry.state != DIR_E || entry.owner != 4'd0)
      tb_error($sformatf(
               "line 0x%010h reads %s owner %0d with the Data delivered to fenced agent 0",
               l[0] << 6,
               entry.state.name(),
               entry.owner
               ));
    env.agent[1].load(l[0]);
    wait_state(1, l[0], L2_E, 3000);
    if (!env.agent[1].lines[l[0]].poison)
      tb_error($sformatf("line 0x%010h of fenced owner 0 not poisoned for agent 1", l[0] << 6));
    finish(5000);
  endtask

  // ==========================================================================
  // dma_full_write_dirty_victim
  // ==========================================================================

  // Set 9 of slice 0 holds 16 dirty lines written back by cores 0 to 7. A
  // full-mask coherent DMA write to a 17th line of the set evicts one of them,
  // and memory answers the next read of the slice with SLVERR. The block may
  // read memory for the DMA line and must drop that data and its error: the
  // line holds the DMA bytes unpoisoned, each AXI read error is logged as
  // ERR_AXI_READ, and the victim's data reaches memory.
  task dma_full_write_dirty_victim();
    longint unsigned l[$];
    longint unsigned target;
    int              read_errors;
    int              count;
    int              state;
    int              owner;
    int              sharers;
    int              dirty;
    int              poison;
    int              evicted;
    set_lines(0, 9, 1, 17, l);
    target = l[16];
    bring_up();

    phase = "16 dirty lines in set 9";
    for (int k = 0; k < 16; k++) env.agent[k / 2].store(l[k]);
    for (int k = 0; k < 16; k++) wait_state(k / 2, l[k], L2_M, 3000);
    for (int k = 0; k < 16; k++) env.agent[k / 2].evict(l[k]);
    for (int a = 0; a < 8; a++) wait_idle(a, 3000);
    wait_cycles(50);

    phase = "full-mask coherent DMA write to a 17th line of the set";
    env.mem[0].force_read_err = 1;
    env.dma[0].burst(1, 0, target << 6, 64, 1);
    env.dma[0].drain(5000);
    wait_cycles(50);
    read_errors = 1 - env.mem[0].force_read_err;
    env.mem[0].force_read_err = 0;
    tb_note($sformatf("the write miss %s memory", read_errors != 0 ? "read" : "did not read"));

    phase = "the DMA line read back by DMA and by a core";
    env.dma[1].burst(0, 0, target << 6, 64, 1);
    env.dma[1].drain(5000);
    env.agent[3].load(target);
    wait_idle(3, 3000);
    if (env.agent[3].lines[target].poison)
      tb_error($sformatf("line 0x%010h poisoned after a full-mask DMA write", target << 6));

    phase = "victim data in memory";
    evicted = 0;
    for (int k = 0; k < 16; k++) begin
      if (eyd_ref_dir(l[k] << 6, state, owner, sharers, dirty, poison) != 0) continue;
      if (state != DIR_I) continue;
      evicted++;
      if (!env.mem[0].data.exists(l[k]) || env.mem[0].data[l[k]] != env.golden.current(l[k]))
        tb_error($sformatf("victim line 0x%010h: memory does not hold its last written data",
                           l[k] << 6));
    end
    if (evicted == 0) tb_error("no line of set 9 was evicted by the DMA write");

    phase = "error counters";
    read_count(ERR_AXI_READ, count);
    if (count != read_errors)
      tb_error($sformatf("ERR_COUNT[AXI_READ] reads %0d, %0d reads were answered with SLVERR", count,
                         read_errors));
    finish(5000);
  endtask

  // ==========================================================================
  // dma_inv_timeout_silent_sharer
  // ==========================================================================

  // A coherent DMA read and a masked coherent DMA write each find their line
  // in S with one sharer that never answers its Inv. The invalidation times
  // out under a programmed FWD_TIMEOUT, the silent sharer is fenced, and the
  // DMA line completes from the clean LLC copy.
  task dma_inv_timeout_silent_sharer();
    longint unsigned             x       [$];
    mailbox #(eyd_tb_msg)        tap     [2];
    eyd_tb_msg                   inv     [2];
    int                          sharer  [2];
    int                          other   [2];
    string                       access  [2];
    int                          expected[NumErrClasses];
    int                          timeout;
    logic                 [31:0] value;

    timeout = 400;
    sharer  = '{9, 10};
    other   = '{0, 1};
    access  = '{"read", "masked write"};
    slice_lines(1, 64'h3_4000, 2, x);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'(timeout));
    wait_cycles(8);

    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("sharers %0d and %0d", other[k], sharer[k]);
      env.agent[other[k]].load(x[k]);
      wait_state(other[k], x[k], L2_E, 2000);
      env.agent[sharer[k]].load(x[k]);
      wait_state(sharer[k], x[k], L2_S, 2000);
      wait_state(other[k], x[k], L2_S, 2000);

      phase = $sformatf("coherent DMA %s, sharer %0d silent", access[k], sharer[k]);
      tap[k] = new();
      silence(sharer[k], tap[k]);
      if (k == 0) env.dma[k].burst(0, 0, x[k] << 6, 64, 1);
      else env.dma[k].burst(1, 0, (x[k] << 6) + 8, 24, 1);
      wait_message(tap[k], OP_INV, 500, inv[k]);
      set_model_fences(env.sb.fences | (16'(1) << sharer[k]));
      env.dma[k].drain(timeout + 1000);
      if (inv[k] != null) check_timeout_window(phase, inv[k].stamp, cycle, timeout);
      if (env.agent[other[k]].state(x[k]) != L2_I)
        tb_error($sformatf("%s: agent %0d kept the line in %s", phase, other[k],
                           env.agent[other[k]].state(x[k]).name()));
      if (env.dma[k].poisoned != 0)
        tb_error($sformatf("%s: DMA port %0d got %0d poisoned responses", phase, k,
                           env.dma[k].poisoned));
      read_reg(REG_FENCE, value);
      if (!value[sharer[k]]) tb_error($sformatf("%s: FENCE 0x%08h", phase, value));
      wait_cycles(20);
      check_dir(phase, x[k], DIR_V, 0, '0, k == 1, 0);
    end

    phase = "later readers";
    env.dma[2].burst(0, 0, x[1] << 6, 64, 1);
    env.dma[2].drain(2000);
    env.agent[2].load(x[0]);
    wait_state(2, x[0], L2_E, 2000);
    if (env.dma[2].poisoned != 0 || env.agent[2].lines[x[0]].poison)
      tb_error("a line read poisoned after its silent sharer timed out");

    phase = "error log";
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h600)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0x600", value[11:0]));
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_FWD_TIMEOUT] = 2;
    check_counts("silent sharers", expected, 0);
    read_error_log();
    for (int k = 0; k < 2; k++) check_timeout_record(sharer[k], inv[k]);
    finish(5000);
  endtask

  // ==========================================================================
  // dma_recall_owner_inv_ack
  // ==========================================================================

  // Agents 8 and 9 hold their lines clean in E and answer the Fwd-GetM of a
  // coherent DMA read and of a masked coherent DMA write with an Inv-Ack.
  // Each DMA line completes from the LLC copy and nothing is logged.
  task dma_recall_owner_inv_ack();
    longint unsigned x    [$];
    int              owner [2];
    string           access[2];

    owner  = '{8, 9};
    access = '{"read", "masked write"};
    slice_lines(2, 64'h3_8000, 2, x);
    bring_up();

    for (int k = 0; k < 2; k++) begin
      phase = $sformatf("owner %0d in E", owner[k]);
      env.agent[owner[k]].load(x[k]);
      wait_state(owner[k], x[k], L2_E, 2000);

      phase = $sformatf("coherent DMA %s, owner %0d answers with an Inv-Ack", access[k], owner[k]);
      env.agent[owner[k]].clean_ack = 1;
      if (k == 0) env.dma[k].burst(0, 0, x[k] << 6, 64, 1);
      else env.dma[k].burst(1, 0, (x[k] << 6) + 32, 8, 1);
      env.dma[k].drain(2000);
      env.agent[owner[k]].clean_ack = 0;
      if (env.agent[owner[k]].state(x[k]) != L2_I)
        tb_error($sformatf("%s: owner kept the line in %s", phase,
                           env.agent[owner[k]].state(x[k]).name()));
      if (env.dma[k].poisoned != 0)
        tb_error($sformatf("%s: DMA port %0d got %0d poisoned responses", phase, k,
                           env.dma[k].poisoned));
      wait_cycles(20);
      check_dir(phase, x[k], DIR_V, 0, '0, k == 1, 0);
    end

    phase = "later readers";
    env.agent[2].load(x[1]);
    wait_state(2, x[1], L2_E, 2000);
    env.dma[2].burst(0, 0, x[0] << 6, 64, 1);
    env.dma[2].drain(2000);
    if (env.dma[2].poisoned != 0 || env.agent[2].lines[x[1]].poison)
      tb_error("a line read poisoned after its owner answered with an Inv-Ack");
    check_no_errors("DMA recalls answered with Inv-Acks");
    finish(5000);
  endtask

  // ==========================================================================
  // dma_recall_timeout_silent_owner
  // ==========================================================================

  // Three lines are owned by agents that never answer the Fwd-GetM of a
  // coherent DMA access: M under a read, E under a masked write and M under a
  // full-mask write. Each owner is fenced at the programmed timeout and its
  // copy counts as lost, so the line ends in V with d set, and poisoned
  // except after the full-mask write, which replaces every byte.
  task dma_recall_timeout_silent_owner();
    longint unsigned             x       [$];
    mailbox #(eyd_tb_msg)        tap     [3];
    eyd_tb_msg                   forward [3];
    int                          owner   [3];
    bit                          poison  [3];
    string                       access  [3];
    int                          expected[NumErrClasses];
    int                          timeout;
    logic                 [31:0] value;

    timeout = 500;
    owner   = '{8, 9, 10};
    poison  = '{1, 1, 0};
    access  = '{"read", "masked write", "full-mask write"};
    slice_lines(3, 64'h3_c000, 3, x);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'(timeout));
    wait_cycles(8);

    for (int k = 0; k < 3; k++) begin
      phase = $sformatf("owner %0d", owner[k]);
      if (k == 1) begin
        env.agent[owner[k]].load(x[k]);
        wait_state(owner[k], x[k], L2_E, 2000);
      end else begin
        env.agent[owner[k]].store(x[k]);
        wait_state(owner[k], x[k], L2_M, 2000);
      end

      phase = $sformatf("coherent DMA %s, owner %0d silent", access[k], owner[k]);
      tap[k] = new();
      silence(owner[k], tap[k]);
      case (k)
        0:       env.dma[k].burst(0, 0, x[k] << 6, 64, 1);
        1:       env.dma[k].burst(1, 0, (x[k] << 6) + 16, 8, 1);
        default: env.dma[k].burst(1, 0, x[k] << 6, 64, 1);
      endcase
      wait_message(tap[k], OP_FWD_GETM, 500, forward[k]);
      set_model_fences(env.sb.fences | (16'(1) << owner[k]));
      env.dma[k].drain(timeout + 1000);
      if (forward[k] != null) check_timeout_window(phase, forward[k].stamp, cycle, timeout);
      if (k == 0 && env.dma[k].poisoned != 1)
        tb_error($sformatf("%s: DMA read data of the lost copy not poisoned", phase));
      read_reg(REG_FENCE, value);
      if (!value[owner[k]]) tb_error($sformatf("%s: FENCE 0x%08h", phase, value));
      wait_cycles(20);
      check_dir(phase, x[k], DIR_V, 0, '0, 1, poison[k]);
    end

    phase = "later readers";
    for (int k = 0; k < 3; k++) begin
      env.agent[3].load(x[k]);
      wait_state(3, x[k], L2_E, 2000);
      if (env.agent[3].lines[x[k]].poison != poison[k])
        tb_error($sformatf("line 0x%010h read with poison %0d, expected %0d", x[k] << 6,
                           env.agent[3].lines[x[k]].poison, poison[k]));
    end

    phase = "error log";
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h700)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0x700", value[11:0]));
    foreach (expected[c]) expected[c] = 0;
    expected[ERR_FWD_TIMEOUT] = 3;
    check_counts("silent owners", expected, 0);
    read_error_log();
    for (int k = 0; k < 3; k++) check_timeout_record(owner[k], forward[k]);
    finish(5000);
  endtask
