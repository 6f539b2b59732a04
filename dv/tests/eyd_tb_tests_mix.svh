// ============================================================================
// eyd_tb_tests_mix.svh : mixed traffic beside maintenance and errors
// ============================================================================

  task run_mix(output bit found);
    found = 1;
    case (name)
      "mix_maint_range_traffic":  mix_maint_range_traffic();
      "mix_part_masks_traffic":   mix_part_masks_traffic();
      "mix_fence_release_dma":    mix_fence_release_dma();
      "mix_scrub_inject_traffic": mix_scrub_inject_traffic();
      "mix_backpressure_all":     mix_backpressure_all();
      "mix_all_at_once":          mix_all_at_once();
      default:                    found = 0;
    endcase
  endtask

  // ==========================================================================
  // Helpers
  // ==========================================================================

  int  mix_joined;
  bit  mix_stop;

  // random traffic of the listed agents until mix_stop is set
  task mix_start_agents(int agents[$]);
    mix_joined = 0;
    mix_stop   = 0;
    foreach (agents[i]) begin
      automatic int k = agents[i];
      env.agent[k].stop = 0;
      fork
        begin
          env.agent[k].run_random(1000000);
          mix_joined++;
        end
      join_none
    end
  endtask

  task mix_stop_agents(int agents[$]);
    foreach (agents[i]) env.agent[agents[i]].stop = 1;
    while (mix_joined != agents.size()) @(negedge env.clk_vif.clk);
    foreach (agents[i]) env.agent[agents[i]].stop = 0;
  endtask

  // short coherent bursts inside a span, until mix_stop is set
  task mix_dma_bursts(int port, longint unsigned first_byte, int span, int max_open);
    while (!mix_stop) begin
      longint unsigned addr;
      int              len;
      while (env.dma[port].outstanding() >= max_open && !mix_stop) @(negedge env.clk_vif.clk);
      if (mix_stop) break;
      addr = first_byte + longint'($urandom_range(span - 1));
      case ($urandom_range(3))
        0:       len = 1 + $urandom_range(15);
        1:       len = 64;
        2:       len = 64 - int'(addr & 63) + $urandom_range(63);
        default: len = 1 + $urandom_range(100);
      endcase
      if (len > int'(first_byte + longint'(span) - addr)) len = int'(first_byte + longint'(span) - addr);
      if (len > 64 && $urandom_range(1)) addr = addr & ~longint'(63);
      env.dma[port].burst($urandom_range(1), $urandom_range(3), addr, len, 1);
      wait_cycles($urandom_range(30));
    end
  endtask

  // every slice and set that holds one of the lines, compared with the model
  task mix_compare_sets(longint unsigned lines[$]);
    bit seen[int];
    foreach (lines[k]) begin
      int key;
      key = slice_index(lines[k] << 6) * 4096 + set_index(lines[k]);
      if (seen.exists(key)) continue;
      seen[key] = 1;
      dir_compare(slice_index(lines[k] << 6), set_index(lines[k]));
    end
  endtask

  // ==========================================================================
  // mix_maint_range_traffic
  // ==========================================================================

  // Range flushes and invalidates on lines that cores and coherent DMA keep
  // using. Every line of the range is used once before the first command, so
  // the model knows it when a command is written. The data of an invalidated
  // line is discarded, so the lines are checked by the model alone.
  task mix_maint_range_traffic();
    longint unsigned range_lines[$];
    longint unsigned pool       [$];
    longint unsigned first;
    longint unsigned took;
    longint unsigned longest;
    int              agents     [$];
    int              commands;
    bit        [3:0] masks      [6];

    first = 64'h50_0000 >> 6;
    for (int k = 0; k < 64; k++) range_lines.push_back(first + longint'(k));
    pool = range_lines;
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h58_0000 >> 6, 4, pool);
    agents = '{0, 1, 2, 3, 4, 5};
    masks  = '{4'hF, 4'h5, 4'hA, 4'h1, 4'h6, 4'h8};
    bring_up();
    watch_completion();
    env.backpressure(15);
    env.memory_latency(40, 160);

    phase = "first use of every line";
    foreach (range_lines[k]) begin
      int a;
      a = k % 4;
      while (env.agent[a].outstanding >= 4) @(negedge env.clk_vif.clk);
      if (k % 3 == 0) env.agent[a].store(range_lines[k]);
      else env.agent[a].load(range_lines[k]);
    end
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    foreach (range_lines[k]) env.golden.unchecked[range_lines[k]] = 1;

    foreach (agents[i]) begin
      env.agent[agents[i]].pool = pool;
      env.agent[agents[i]].max_outstanding = 1 + $urandom_range(3);
      env.agent[agents[i]].clean_ack = $urandom_range(1);
    end
    mix_start_agents(agents);
    for (int p = 0; p < 2; p++) begin
      automatic int k = p;
      fork
        mix_dma_bursts(k, first << 6, 64 * 64, 3);
      join_none
    end
    wait_cycles(300);

    commands = 6 * length;
    longest  = 0;
    for (int c = 0; c < commands && errors == 0; c++) begin
      longint unsigned low;
      longint unsigned high;
      maint_op_e       op;
      low  = first + longint'($urandom_range(40));
      high = low + longint'($urandom_range(int'(first + 63 - low)));
      op   = c % 2 == 0 ? MNT_FLUSH : MNT_INVALIDATE;
      phase = $sformatf("%s %0d of lines 0x%010h to 0x%010h on slices 0x%01h", op.name(), c,
                        low << 6, high << 6, masks[c%6]);
      maint_run(op, 1'b0, masks[c%6], low, high, 40000, took);
      if (took > longest) longest = took;
      // a command may follow the DONE of the one before at once
      if ($urandom_range(2) != 0) wait_cycles($urandom_range(400));
    end

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(agents);
    for (int p = 0; p < 2; p++) env.dma[p].drain(10000);
    finish(20000);

    phase = "directory at rest";
    mix_compare_sets(range_lines);
    check_no_errors("range maintenance under traffic");
    figure = $sformatf("%0d range commands under core and DMA traffic, longest %0d cycles, %0d model checks",
                       commands, longest, env.sb.calls);
  endtask

  // ==========================================================================
  // mix_part_masks_traffic
  // ==========================================================================

  // a random nonzero mask inside a zone, a single way in one draw of three
  function automatic bit [15:0] mix_way_mask(bit [15:0] zone);
    bit [15:0] mask;
    int        ways[$];
    do mask = 16'($urandom) & zone; while (mask == 0);
    if ($urandom_range(2) == 0) begin
      for (int w = 0; w < NumWays; w++) if (zone[w]) ways.push_back(w);
      mask = 16'h1 << ways[$urandom_range(ways.size() - 1)];
    end
    return mask;
  endfunction

  // Three partitions share three sets with loads, stores and coherent DMA,
  // and one mask changes every few hundred cycles, down to single ways. Each
  // partition draws its masks inside a zone of eight ways, and the zones
  // overlap. At rest every line must lie in a way that its partition's masks
  // allowed since the start, and lines first used after the last change must
  // take a way of the final mask.
  task mix_part_masks_traffic();
    longint unsigned         fresh  [$];
    longint unsigned         lines  [$];
    bit              [ 15:0] masks  [3];
    bit              [ 15:0] union_masks[3];
    bit              [ 15:0] zones  [3];
    int                      agents [$];
    int                      slices [3];
    int                      test_sets[3];
    int                      changes;

    slices    = '{0, 2, 3};
    test_sets = '{5, 9 % sets, 40 % sets};
    foreach (part_pools[p]) part_pools[p].delete();
    foreach (slices[i]) begin
      set_lines(slices[i], test_sets[i], 1, 26, lines);
      for (int k = 0; k < 24; k++) part_pools[k%3].push_back(lines[lines.size()-26+k]);
      fresh.push_back(lines[lines.size()-2]);
      fresh.push_back(lines[lines.size()-1]);
    end
    masks   = '{16'h000F, 16'h00F0, 16'hF000};
    zones   = '{16'h00FF, 16'h0FF0, 16'hF00F};
    agents  = '{0, 1, 2, 3, 4, 5};
    bring_up();
    watch_completion();
    env.backpressure(15);
    env.memory_latency(40, 160);
    for (int p = 0; p < 3; p++) begin
      write_reg(REG_PART_WAYS + 16'(4 * (p + 1)), 32'(masks[p]));
      union_masks[p] = masks[p];
    end
    wait_cycles(8);

    foreach (agents[i]) begin
      int a;
      a = agents[i];
      env.agent[a].part = 1 + a % 3;
      env.agent[a].pool = part_pools[a%3];
      env.agent[a].max_outstanding = 1 + $urandom_range(3);
    end
    env.dma[0].part = 1;
    env.dma[1].part = 2;

    phase = "traffic with mask changes";
    mix_start_agents(agents);
    for (int p = 0; p < 2; p++) begin
      automatic int k = p;
      fork
        while (!mix_stop) begin
          longint unsigned line;
          while (env.dma[k].outstanding() >= 2 && !mix_stop) @(negedge env.clk_vif.clk);
          if (mix_stop) break;
          line = part_pools[k][$urandom_range(part_pools[k].size() - 1)];
          env.dma[k].burst($urandom_range(1), $urandom_range(3),
                           (line << 6) + longint'($urandom_range(1) ? 0 : $urandom_range(40)),
                           $urandom_range(1) ? 64 : 1 + $urandom_range(23), 1);
          wait_cycles($urandom_range(60));
        end
      join_none
    end

    changes = 12 * length;
    for (int c = 0; c < changes && errors == 0; c++) begin
      int p;
      wait_cycles(250 + $urandom_range(250));
      p = $urandom_range(2);
      masks[p] = mix_way_mask(zones[p]);
      union_masks[p] |= masks[p];
      write_reg(REG_PART_WAYS + 16'(4 * (p + 1)), 32'(masks[p]));
    end

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(agents);
    for (int p = 0; p < 2; p++) env.dma[p].drain(10000);
    foreach (agents[i]) wait_idle(agents[i], 5000);
    foreach (slices[i])
      check_partition_ways(slices[i], test_sets[i], union_masks, "after the mask changes");

    // one partition 1 agent loads fresh lines under the final mask
    phase = "allocation under the final mask";
    foreach (fresh[i]) begin
      int w;
      env.agent[0].load(fresh[i]);
      wait_idle(0, 3000);
      dir_compare(slice_index(fresh[i] << 6), set_index(fresh[i]));
      w = dir_way_of(fresh[i]);
      if (w < 0)
        tb_error($sformatf("line 0x%010h loaded under the final mask is not in its set",
                           fresh[i] << 6));
      else if (!masks[0][w])
        tb_error($sformatf("line 0x%010h of partition 1 allocated in way %0d, mask 0x%04h",
                           fresh[i] << 6, w, masks[0]));
    end
    check_no_errors("partition mask changes under traffic");
    finish(5000);
    figure = $sformatf("%0d mask changes, final masks 0x%04h 0x%04h 0x%04h, %0d model checks",
                       changes, masks[0], masks[1], masks[2], env.sb.calls);
  endtask

  // ==========================================================================
  // mix_fence_release_dma
  // ==========================================================================

  int mix_dma_done;

  // coherent writes, full and partial, to the lines of one list
  task mix_dma_writes(int port, longint unsigned lines[$], int count);
    for (int i = 0; i < count; i++) begin
      longint unsigned line;
      int              offset;
      while (env.dma[port].outstanding() >= 3) @(negedge env.clk_vif.clk);
      line = lines[$urandom_range(lines.size() - 1)];
      case ($urandom_range(2))
        0:       env.dma[port].burst(1, $urandom_range(3), line << 6, 64, 1);
        1: begin
          offset = $urandom_range(60);
          env.dma[port].burst(1, $urandom_range(3), (line << 6) + longint'(offset),
                              1 + $urandom_range(63 - offset), 1);
        end
        default: env.dma[port].burst(1, $urandom_range(3), (line << 6) + 32, 64, 1);
      endcase
      wait_cycles($urandom_range(40));
    end
    mix_dma_done++;
  endtask

  // Accelerator 8 takes lines into M, E and S and is fenced by software.
  // Coherent DMA writes hit those lines around the fence and during the
  // release sweep, every other round a range flush or invalidate covers them
  // while the fence holds, and cores and DMA read every line after the
  // release.
  task mix_fence_release_dma();
    longint unsigned        lines   [$];
    longint unsigned        others  [$];
    longint unsigned        started;
    longint unsigned        released_at;
    longint unsigned        longest;
    longint unsigned        low;
    longint unsigned        high;
    logic            [31:0] value;
    bit              [NumAgents-1:0] done;
    int                     accel;
    int                     rounds;
    int                     background[$];
    int                     waited;
    int                     in_window;
    int                     after_fence;
    eyd_tb_msg              dropped_message;
    eyd_tb_msg              answer;
    mailbox #(eyd_tb_msg)   answers;

    accel = 8;
    in_window = 0;
    after_fence = 0;
    answers = new();
    env.rsp_in_mon[accel].out = answers;
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h60_0000 >> 6, 3, lines);
    low  = lines[0];
    high = lines[0];
    foreach (lines[k]) begin
      if (lines[k] < low) low = lines[k];
      if (lines[k] > high) high = lines[k];
    end
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h68_0000 >> 6, 4, others);
    background = '{4, 5};
    bring_up();
    watch_completion();
    env.backpressure(10);
    env.memory_latency(40, 160);
    log_running = 1;
    fork
      log_reader();
    join_none
    foreach (background[i]) begin
      env.agent[background[i]].pool = others;
      env.agent[background[i]].max_outstanding = 2;
    end
    mix_start_agents(background);

    rounds  = 4 * length;
    longest = 0;
    for (int r = 0; r < rounds && errors == 0; r++) begin
      int writes_before;
      phase = $sformatf("round %0d: lines of agent %0d", r, accel);
      env.agent[accel].max_outstanding = 4;
      foreach (lines[k]) begin
        while (env.agent[accel].outstanding >= 4) @(negedge env.clk_vif.clk);
        case ((k + r) % 4)
          0, 1:    env.agent[accel].store(lines[k]);
          2:       env.agent[accel].load(lines[k]);
          default: begin
            env.agent[accel].load(lines[k]);
            wait_idle(accel, 3000);
            env.agent[1].load(lines[k]);
            wait_idle(1, 3000);
          end
        endcase
      end
      wait_idle(accel, 5000);
      foreach (lines[k]) env.golden.unchecked[lines[k]] = 1;

      // DMA writes start before or after the fence
      writes_before = $urandom_range(1);
      mix_dma_done  = 0;
      if (writes_before)
        for (int p = 0; p < 2; p++) begin
          automatic int k = p;
          fork
            mix_dma_writes(k, lines, 6);
          join_none
        end
      wait_cycles($urandom_range(150));

      // The agent keeps answering forwards up to its reset, so its answers
      // to the DMA writes can be taken in the window before the fence is in
      // force, where they may be used or dropped, and after it.
      phase = $sformatf("round %0d: software fence of agent %0d", r, accel);
      while (answers.try_get(answer));
      write_reg(REG_FENCE_SET, 32'h1 << accel);
      tb_note($sformatf("agent %0d fenced, DMA writes %s", accel, writes_before ? "running" : "next"));
      env.golden.fence(accel);
      fork
        begin
          longint unsigned in_force;
          in_force = env.apb.last_edge + longint'(FenceIngressEdges);
          wait_cycles(200);
          while (answers.try_get(answer)) begin
            if (answer.last_stamp >= in_force) after_fence++;
            else if (answer.last_stamp + longint'(FenceWindow) >= in_force) in_window++;
          end
        end
      join_none
      if (!writes_before)
        for (int p = 0; p < 2; p++) begin
          automatic int k = p;
          fork
            mix_dma_writes(k, lines, 6);
          join_none
        end
      waited = 0;
      while ((env.req_tx[accel].pending != 0 || env.rsp_tx[accel].pending != 0) && waited < 3000) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      wait_cycles(50 + $urandom_range(200));

      // every other round a range command meets the lost copies and the writes
      if (r % 2 == 1) begin
        longint unsigned took;
        phase = $sformatf("round %0d: range %s beside the fence", r,
                          r % 4 == 1 ? "flush" : "invalidate");
        maint_run(r % 4 == 1 ? MNT_FLUSH : MNT_INVALIDATE, 1'b0, 4'hF, low, high, 20000, took);
      end

      // more writes run through the release sweep
      phase = $sformatf("round %0d: reset and release of agent %0d", r, accel);
      rel_tap(accel);
      while (env.agent[accel].fwd_box.try_get(dropped_message)) rel_seen.push_back(dropped_message);
      while (env.agent[accel].rsp_box.try_get(dropped_message)) rel_seen.push_back(dropped_message);
      rel_reset_agent(accel);
      for (int p = 2; p < 4; p++) begin
        automatic int k = p;
        fork
          mix_dma_writes(k, lines, 4);
        join_none
      end
      wait_cycles($urandom_range(20));
      write_reg(REG_FENCE_RELEASE, 32'h1 << accel);
      tb_note($sformatf("release of agent %0d written", accel));
      started = cycle;
      rel_poll(12'h1 << accel, 20000, done, released_at);
      rel_untap(accel);
      if (!done[accel]) begin
        tb_error($sformatf("release %0d of agent %0d still running 20000 cycles after the write", r,
                           accel));
        break;
      end
      rel_check_none_after(accel, released_at);
      if (released_at - started > longest) longest = released_at - started;
      set_model_fences(env.sb.fences & ~(16'h1 << accel));
      write_reg(REG_FENCE, 32'h1 << (16 + accel));

      phase = $sformatf("round %0d: DMA writes ending", r);
      waited = 0;
      while (mix_dma_done != 4 && waited < 20000) begin
        @(negedge env.clk_vif.clk);
        waited++;
      end
      for (int p = 0; p < 4; p++) env.dma[p].drain(10000);

      // every line read back by a core and by DMA
      phase = $sformatf("round %0d: read back", r);
      foreach (lines[k]) begin
        env.agent[2 + k % 2].load(lines[k]);
        env.dma[k%4].burst(0, 0, lines[k] << 6, 64, 1);
      end
      wait_idle(2, 5000);
      wait_idle(3, 5000);
      for (int p = 0; p < 4; p++) env.dma[p].drain(5000);
      foreach (lines[k]) begin
        env.agent[2 + k % 2].evict(lines[k]);
        env.agent[1].evict(lines[k]);
      end
      wait_idle(1, 5000);
      wait_idle(2, 5000);
      wait_idle(3, 5000);
    end

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(background);
    finish(20000);
    log_running = 0;
    wait_cycles(250);
    read_error_log();

    phase = "error log check";
    read_reg(REG_ERR_STATUS, value);
    if ((value & ~((32'h1 << ERR_FENCED) | (32'h1 << ERR_AXI_READ))) != 0)
      tb_error($sformatf("ERR_STATUS 0x%08h, only ERR_FENCED and ERR_AXI_READ expected", value));
    foreach (log_records[i])
      if (log_records[i][12] && log_records[i][11:8] != accel)
        tb_error($sformatf("error log blames source %0d with class %0d", log_records[i][11:8],
                           log_records[i][4:0]));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h at the end", value[11:0]));
    env.rsp_in_mon[accel].out = null;
    figure = $sformatf("%0d fence and release rounds with DMA writes, longest release %0d cycles, answers of agent %0d in the window before its fence %0d and after it %0d, %0d model checks",
                       rounds, longest, accel, in_window, after_fence, env.sb.calls);
  endtask

  // ==========================================================================
  // mix_scrub_inject_traffic
  // ==========================================================================

  int mix_log_epoch;

  // error log records into ecc_log until stopped or a newer reader starts
  task mix_log_loop(int epoch);
    while (log_running && epoch == mix_log_epoch) begin
      wait_cycles(150);
      if (log_running && epoch == mix_log_epoch) ecc_read_log(1);
    end
  endtask

  // Single-bit errors go into idle lines and into lines that cores only
  // read, while the scrubber runs at its shortest interval beside stores and
  // coherent DMA on other lines. Every error must be corrected in the array,
  // every idle line logged once, and nothing may be poisoned.
  task mix_scrub_inject_traffic();
    longint unsigned             idle    [$];
    longint unsigned             hot     [$];
    longint unsigned             busy    [$];
    longint unsigned             injected[$];
    bit              [LineW-1:0] values  [$];
    array_place_t                place;
    bit                          ok;
    bit              [LineW-1:0] value;
    ecc_record_t                 records [$];
    logic            [     31:0] reg_value;
    int                          count;
    int                          readers [$];
    int                          writers [$];
    int                          all     [$];
    longint unsigned             pass;

    for (int s = 0; s < NumSlices; s++) begin
      set_lines(s, 200 + s, 64'h3C00, 2, idle);
      slice_lines(s, 64'h2B_0000 >> 6, 5, hot);
      slice_lines(s, 64'h2C_0000 >> 6, 6, busy);
    end
    readers = '{0, 1, 2, 3};
    writers = '{4, 5, 6, 7};
    all     = '{0, 1, 2, 3, 4, 5, 6, 7};
    bring_up();
    watch_completion();
    env.backpressure(15);
    env.memory_latency(40, 160);

    // idle lines in V, one clean and one dirty per slice, hot lines in V
    phase = "lines for injection";
    foreach (idle[k]) begin
      if (k % 2 == 0) begin
        ecc_clean_line(0, idle[k]);
        value = env.mem[slice_index(idle[k] << 6)].read_line(idle[k] << 6);
      end else begin
        ecc_dirty_line(0, idle[k], value);
      end
      injected.push_back(idle[k]);
      values.push_back(value);
    end
    foreach (hot[k]) begin
      ecc_clean_line(1, hot[k]);
      injected.push_back(hot[k]);
      values.push_back(env.mem[slice_index(hot[k] << 6)].read_line(hot[k] << 6));
    end

    foreach (readers[i]) begin
      env.agent[readers[i]].pool = hot;
      env.agent[readers[i]].max_outstanding = 3;
      env.agent[readers[i]].pct_load = 70;
      env.agent[readers[i]].pct_store = 0;
      env.agent[readers[i]].pct_evict = 30;
    end
    foreach (writers[i]) begin
      env.agent[writers[i]].pool = busy;
      env.agent[writers[i]].max_outstanding = 1 + $urandom_range(3);
    end
    mix_start_agents(all);
    log_running = 1;
    fork
      mix_log_loop(mix_log_epoch);
    join_none
    fork
      mix_dma_bursts(0, busy[0] << 6, 2048, 3);
      // coherent DMA reads of the hot lines take the corrected data too
      while (!mix_stop) begin
        while (env.dma[1].outstanding() >= 2 && !mix_stop) @(negedge env.clk_vif.clk);
        if (mix_stop) break;
        env.dma[1].burst(0, $urandom_range(3), hot[$urandom_range(hot.size() - 1)] << 6, 64, 1);
        wait_cycles($urandom_range(40));
      end
    join_none
    write_reg(REG_SCRUB_CTRL, (32'd16 << 16) | 32'h1);
    wait_cycles(200);

    // Idle lines first, so that each of their errors is logged exactly once
    // while no other error is open. Hits on a hot line may log its error
    // again until the scrubber writes it back, so hot lines are counted only
    // in ERR_COUNT.
    pass = longint'(sets) * 16 + 64 * 16;
    for (int group = 0; group < 2; group++) begin
      phase = group == 0 ? "errors in idle lines" : "errors in hot lines";
      foreach (injected[k]) begin
        if ((k < idle.size()) != (group == 0)) continue;
        ecc_locate(injected[k], values[k], place, ok);
        if (!ok) continue;
        inject.flip_data(place, k % LineWords, (7 * k + 3) % DataWordW);
        wait_cycles($urandom_range(100));
      end
      // two scrub passes of a nearly empty slice
      wait_cycles(int'(2 * pass) * length);
      if (group == 0) begin
        log_running = 0;
        wait_cycles(400);
        ecc_read_log(0);
        ecc_records(ERR_DATA_CORRECTED, records);
        foreach (idle[k]) begin
          int n;
          n = 0;
          foreach (records[i]) if (records[i].addr == 40'(idle[k] << 6)) n++;
          if (n != 1)
            tb_error($sformatf("idle line 0x%010h has %0d ERR_DATA_CORRECTED records, expected 1",
                               idle[k] << 6, n));
        end
        if (records.size() != idle.size())
          tb_error($sformatf("%0d ERR_DATA_CORRECTED records for %0d errors in idle lines",
                             records.size(), idle.size()));
        log_running = 1;
        mix_log_epoch++;
        fork
          mix_log_loop(mix_log_epoch);
        join_none
      end
    end

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(all);
    env.dma[0].drain(10000);
    env.dma[1].drain(10000);
    finish(20000);

    // A hit may leave the write-back to the scrubber, which skips a way in a
    // transient state, so a hot line may keep its error through the busy
    // passes. Two quiet passes must correct it.
    phase = "quiet scrub passes";
    wait_cycles(int'(2 * pass));
    write_reg(REG_SCRUB_CTRL, 32'd16 << 16);
    wait_cycles(40);

    // the arrays hold every line as written, so each flip was corrected
    phase = "array contents";
    foreach (injected[k]) begin
      array_place_t found_place;
      inject.locate(injected[k], values[k], found_place, ok);
      if (!ok)
        tb_error($sformatf("line 0x%010h not found intact in the data array after two quiet scrub passes",
                           injected[k] << 6));
    end

    phase = "error log";
    log_running = 0;
    wait_cycles(400);
    read_count(ERR_DATA_CORRECTED, count);
    if (count < injected.size())
      tb_error($sformatf("ERR_COUNT[DATA_CORRECTED] reads %0d after %0d injected errors", count,
                         injected.size()));
    ecc_expect_count(ERR_DATA_DOUBLE, 0);
    ecc_expect_status(32'h1 << ERR_DATA_CORRECTED);
    for (int s = 0; s < NumSlices; s++) begin
      read_reg(REG_SCRUB_COUNT + 16'(4 * s), reg_value);
      if (reg_value == 0) tb_error($sformatf("SCRUB_COUNT[%0d] did not advance", s));
    end
    figure = $sformatf("%0d single-bit errors under traffic, ERR_COUNT[DATA_CORRECTED] %0d%s, %0d model checks",
                       injected.size(), count, ecc_overflow ? ", log overflowed" : "", env.sb.calls);
  endtask

  // ==========================================================================
  // mix_backpressure_all
  // ==========================================================================

  // Every output plane stalls often, with runs of up to 12 cycles, and every
  // AXI ready the memory drives stalls as often, while cores, accelerators
  // and all DMA ports run in every slice. Input planes leave gaps as well.
  // An agent still takes a beat within 13 cycles, so no egress timeout may
  // fire.
  task mix_backpressure_all();
    longint unsigned pool [$];
    int              agents[$];
    int              pct;

    for (int s = 0; s < NumSlices; s++) begin
      set_lines(s, 11 + 3 * s, 1, 20, pool);
      slice_lines(s, 64'h4A_0000 >> 6, 6, pool);
    end
    agents = '{0, 1, 2, 3, 4, 5, 6, 7, 8, 9};
    bring_up();
    watch_completion();
    pct = 55 + $urandom_range(20);
    foreach (env.fwd_rx[a]) begin
      env.fwd_rx[a].stall_pct = pct;
      env.fwd_rx[a].max_stall = 12;
      env.rsp_rx[a].stall_pct = pct;
      env.rsp_rx[a].max_stall = 12;
      env.req_tx[a].gap_pct = 30;
      env.rsp_tx[a].gap_pct = 30;
    end
    foreach (env.dma_rx[p]) begin
      env.dma_rx[p].stall_pct = pct;
      env.dma_rx[p].max_stall = 12;
      env.dma_tx[p].gap_pct = 30;
    end
    foreach (env.mem[s]) begin
      env.mem[s].stall_pct = pct;
      env.mem[s].write_lat_min = 40;
      env.mem[s].write_lat_max = 160;
    end
    env.memory_latency(40, 160);

    foreach (agents[i]) begin
      env.agent[agents[i]].pool = pool;
      env.agent[agents[i]].max_outstanding = 1 + $urandom_range(4);
      env.agent[agents[i]].clean_ack = $urandom_range(1);
    end
    phase = $sformatf("traffic with %0d%% stalls on every output", pct);
    mix_start_agents(agents);
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        mix_dma_bursts(k, 64'h4A_0000, 24 * 64, 3);
      join_none
    end
    wait_cycles(12000 * length);

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(agents);
    for (int p = 0; p < NumDmaPorts; p++) env.dma[p].drain(20000);
    finish(30000);
    check_no_errors("back-pressure on every output");
    figure = $sformatf("%0d%% stalls for 12000 cycles, %0d requests done, %0d DMA bursts, %0d model checks",
                       pct, env.agent[0].completed + env.agent[1].completed + env.agent[2].completed +
                       env.agent[3].completed + env.agent[4].completed + env.agent[5].completed +
                       env.agent[6].completed + env.agent[7].completed + env.agent[8].completed +
                       env.agent[9].completed,
                       env.dma[0].bursts_done + env.dma[1].bursts_done + env.dma[2].bursts_done +
                       env.dma[3].bursts_done, env.sb.calls);
  endtask

  // ==========================================================================
  // mix_all_at_once
  // ==========================================================================

  // Range commands, partition mask changes, the scrubber at its shortest
  // interval, coherent DMA and stalls on every output, all on one set of
  // lines at once.
  task mix_all_at_once();
    longint unsigned range_lines[$];
    longint unsigned pool       [$];
    longint unsigned first;
    longint unsigned took;
    int              agents     [$];
    int              pct;
    int              commands;
    int              changes;

    first = 64'h70_0000 >> 6;
    for (int k = 0; k < 48; k++) range_lines.push_back(first + longint'(k));
    pool = range_lines;
    for (int s = 0; s < NumSlices; s++) set_lines(s, 7 + s, 64'h3C1, 18, pool);
    agents = '{0, 1, 2, 3, 4, 5, 8, 9};
    bring_up();
    watch_completion();
    pct = 30 + $urandom_range(20);
    foreach (env.fwd_rx[a]) begin
      env.fwd_rx[a].stall_pct = pct;
      env.fwd_rx[a].max_stall = 12;
      env.rsp_rx[a].stall_pct = pct;
      env.rsp_rx[a].max_stall = 12;
    end
    foreach (env.dma_rx[p]) begin
      env.dma_rx[p].stall_pct = pct;
      env.dma_rx[p].max_stall = 12;
    end
    foreach (env.mem[s]) env.mem[s].stall_pct = pct;
    env.memory_latency(40, 160);

    phase = "first use of every line";
    foreach (pool[k]) begin
      int a;
      a = k % 4;
      while (env.agent[a].outstanding >= 4) @(negedge env.clk_vif.clk);
      if (k % 3 == 0) env.agent[a].store(pool[k]);
      else env.agent[a].load(pool[k]);
    end
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    foreach (pool[k]) env.golden.unchecked[pool[k]] = 1;

    write_reg(REG_SCRUB_CTRL, (32'd16 << 16) | 32'h1);
    foreach (agents[i]) begin
      int a;
      a = agents[i];
      env.agent[a].part = 1 + i % 3;
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 1 + $urandom_range(3);
      env.agent[a].clean_ack = $urandom_range(1);
    end
    phase = $sformatf("everything at once, %0d%% stalls", pct);
    mix_start_agents(agents);
    for (int p = 0; p < 3; p++) begin
      automatic int k = p;
      env.dma[k].part = 1 + k;
      fork
        mix_dma_bursts(k, first << 6, 48 * 64, 3);
      join_none
    end

    commands = 0;
    changes  = 0;
    for (int step = 0; step < 16 * length && errors == 0; step++) begin
      if (step % 2 == 0) begin
        longint unsigned low;
        longint unsigned high;
        low  = first + longint'($urandom_range(30));
        high = low + longint'($urandom_range(int'(first + 47 - low)));
        maint_run($urandom_range(1) ? MNT_FLUSH : MNT_INVALIDATE, 1'b0, 4'($urandom_range(14) + 1),
                  low, high, 40000, took);
        commands++;
      end else begin
        write_reg(REG_PART_WAYS + 16'(4 * (1 + $urandom_range(2))), 32'(mix_way_mask(16'hFFFF)));
        changes++;
      end
      wait_cycles($urandom_range(300));
    end

    phase    = "traffic stopping";
    mix_stop = 1;
    mix_stop_agents(agents);
    for (int p = 0; p < 3; p++) env.dma[p].drain(20000);
    finish(30000);
    write_reg(REG_SCRUB_CTRL, 32'd16 << 16);

    phase = "directory at rest";
    mix_compare_sets(pool);
    check_no_errors("everything at once");
    figure = $sformatf("%0d%% stalls, %0d range commands, %0d mask changes, scrubber on, %0d model checks",
                       pct, commands, changes, env.sb.calls);
  endtask
