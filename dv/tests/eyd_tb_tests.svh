// ============================================================================
// eyd_tb_tests.svh : top-level tests of eyd_llc
// ============================================================================

class eyd_tb_tests;
  string name;
  int seed;
  eyd_tb_env env;
  string figure;  // measured result printed before the verdict
  string known;  // measured value that misses its target
  bit dma_stop;
  // Flags shared with forked processes live in the object. A forked process
  // here did not see later writes to a task local that it only reads.
  int joined;
  longint unsigned stream_stop;
  int stream_next;
  bit log_running;
  bit log_overflow;
  bit [31:0] log_records[$];  // syndrome in 31:16, ERR_LOG_INFO 15:0
  int length;  // +LENGTH=n runs the random tests n times longer

  function new(string name, int seed);
    this.name = name;
    this.seed = seed;
    figure = "";
    known = "";
    env = new();
    if (!$value$plusargs("LENGTH=%d", length) || length < 1) length = 1;
    if ($test$plusargs("SB_VERBOSE")) env.sb.verbose = 1;
    if ($test$plusargs("PUT_ACK_HOME_TID")) begin
      put_ack_home_tid = 1;
      void'(eyd_ref_config(3, 0, 1));
    end
  endfunction

  // ==========================================================================
  // Address helpers
  // ==========================================================================

  // n line addresses of one slice, starting the search at base
  function automatic void slice_lines(int slice, longint unsigned base, int n,
                                      ref longint unsigned out[$]);
    longint unsigned l;
    l = base;
    while (n > 0) begin
      if (slice_index(l << 6) == slice) begin
        out.push_back(l);
        n--;
      end
      l++;
    end
  endfunction

  // n line addresses of one slice that fall in one set
  function automatic void set_lines(int slice, int set, longint unsigned tag_base, int n,
                                    ref longint unsigned out[$]);
    longint unsigned l;
    longint unsigned t;
    t = tag_base;
    while (n > 0) begin
      l = (t << $clog2(sets)) | longint'(set);
      if (slice_index(l << 6) == slice) begin
        out.push_back(l);
        n--;
      end
      t++;
    end
  endfunction

  // ==========================================================================
  // Common steps
  // ==========================================================================

  task bring_up();
    phase = "reset and tag sweep";
    env.start();
    reset_request = 1'b1;
    repeat (10) @(negedge env.clk_vif.clk);
    reset_request = 1'b0;
    env.wait_sweep(2 * sets + 100);
  endtask

  task finish(int limit);
    phase = "drain";
    env.drain(limit);
    env.final_check();
    if (errors != 0) dump_error_log();
  endtask

  // the block's own view of what went wrong, for the failure report
  task dump_error_log();
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] alo;
    logic [31:0] ahi;
    err_class_e cls;
    read_reg(REG_ERR_STATUS, status);
    read_reg(REG_ERR_FIRST_INFO, info);
    read_reg(REG_ERR_FIRST_ALO, alo);
    read_reg(REG_ERR_FIRST_AHI, ahi);
    cls = err_class_e'(info[4:0]);
    tb_note($sformatf(
            "block error log: ERR_STATUS 0x%08h, first %s%s%s address 0x%02h%08h",
            status,
            info[31] ? cls.name() : "none",
            info[12] ? $sformatf(
                " source %0d", info[11:8]
            ) : "",
            info[18] ? $sformatf(
                " slice %0d", info[17:16]
            ) : "",
            ahi[7:0],
            alo
            ));
  endtask

  // every request of a conforming agent must complete within the
  // specification's 4,000 cycles
  function void watch_completion();
    env.latency.enabled = 1;
    env.latency.limit   = 4000;
  endfunction

  // The tracker life checker of every slice with the waits of the test's
  // models (Tracker Progress). Requests is the most the agents keep open in
  // one slice, agents the number that share its lines, and each of dma_ports
  // keeps up to dma_bursts bursts open.
  function void watch_trackers(int requests, int agents, int dma_ports, int dma_bursts);
    longint unsigned stall;
    longint unsigned queue;
    longint unsigned ar_wait;
    life_waits_t     w;

    // A full output queue stalls the slice pipeline until its head message
    // has gone out behind one three-beat message of each other slice, of the
    // ingress and of the egress queue, each beat taken within max_stall + 1
    // cycles at the port.
    stall = longint'((NumSlices + 2) * 3 * (env.rsp_rx[0].max_stall + 1));

    // the arbiter takes a waiting wake op by the 16th cycle in which the
    // pipeline advances (ageing limit 15), with a stall before each
    w.g = 16 * (stall + 1);

    // T1, T2 and P, with a stall before each
    w.p = 3 * (stall + 1);

    // ARREADY is low at random, so 16 cycles in a row stand for its limit
    // (a chance of 10^-16 at 10 %). The read then returns within lat_max,
    // behind the R beats of every other read in any order, and the fill op
    // goes through the arbiter and the pipeline.
    ar_wait = 16;
    w.f = ar_wait + longint'(env.mem[0].lat_max) + 2 * NumReads + w.g + w.p;

    // a DMA port keeps up to DmaRobLines line ops open, and victims and
    // maintenance take the reserved trackers
    w.l = longint'(requests + dma_ports * DmaRobLines + NumRsvTrk);
    if (w.l > NumTrackers) w.l = NumTrackers;

    // one live request per agent and line, a burst touches a line once
    w.n = longint'(agents + dma_ports * dma_bursts);

    // The first visit, the completion, a replay after a park on a resource
    // or a restart, and one after each park on the set, which repeats when
    // another op takes the way that freed, allowed once for each live tracker
    w.v = w.l + 3;

    // A read slot or writeback entry frees within F. A victim tracker or a
    // way of the set frees when the tracker holding it retires: its wait for
    // answers or the fill, a pass through the wake queue (Q at the ageing
    // limit 2) and one through P.
    queue = (w.l * (2 + 1) + 1) * (w.g + 1) - 1;
    w.r = (FwdTimeoutReset > w.f ? FwdTimeoutReset : w.f) + queue + w.p + 4;

    life_waits = w;
    life_on = 1;
  endfunction

  task wait_cycles(int n);
    repeat (n) @(negedge env.clk_vif.clk);
  endtask

  task wait_idle(int agent_id, int limit);
    int waited;
    waited = 0;
    while (env.agent[agent_id].outstanding != 0 && waited < limit) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (env.agent[agent_id].outstanding != 0)
      tb_error($sformatf("agent %0d request not answered within %0d cycles", agent_id, limit));
  endtask

  task wait_state(int agent_id, longint unsigned line, l2_state_e st, int limit);
    int waited;
    waited = 0;
    while (env.agent[agent_id].state(
        line
    ) != st && waited < limit) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (env.agent[agent_id].state(line) != st)
      tb_error($sformatf(
               "agent %0d line 0x%010h in %s, expected %s after %0d cycles",
               agent_id,
               line << 6,
               env.agent[agent_id].state(
                   line
               ).name(),
               st.name(),
               limit
               ));
  endtask

  // The model takes a victim only from a set that can be full, so it learns
  // every way mask. A mask of 0 is refused by the block.
  task write_reg(logic [ApbAddrW-1:0] addr, logic [31:0] value);
    env.apb.write(addr, value);
    if (addr >= REG_PART_WAYS && addr < REG_PART_WAYS + 16'd32 && addr[1:0] == 2'b00 &&
        value[15:0] != 16'h0)
      void'(eyd_ref_config(CfgPartWays, int'((addr - REG_PART_WAYS) >> 2), longint'(value[15:0])));
  endtask

  task read_reg(logic [ApbAddrW-1:0] addr, output logic [31:0] value);
    env.apb.read(addr, value);
  endtask

  // ==========================================================================
  // Dispatch
  // ==========================================================================

  task run();
    tb_note($sformatf("test %s seed %0d sets %0d", name, seed, sets));
    case (name)
      "smoke_reset":                         smoke_reset();
      "mesi_random":                         mesi_random();
      "dma_modes":                           dma_modes();
      "reset_mid_traffic":                   reset_mid_traffic();
      "putm_races_fwd_getm":                 putm_races_fwd_getm();
      "evict_m_with_putm_in_flight":         evict_m_with_putm_in_flight();
      "miss_all_ways_transient":             miss_all_ways_transient();
      "dr05_write_slverr_reread":            dr05_write_slverr_reread();
      "dr07_inv_overtakes_data":             dr07_inv_overtakes_data();
      "dr08_dirty_victim_reread":            dr08_dirty_victim_reread();
      "dr09_masked_dma_to_m":                dr09_masked_dma_to_m();
      "dr15_duplicate_request":              dr15_duplicate_request();
      "dr16_forbidden_partition":            dr16_forbidden_partition();
      "perf_hit_latency":                    perf_hit_latency();
      "perf_hit_throughput":                 perf_hit_throughput();
      "perf_stream_miss":                    perf_stream(0);
      "perf_stream_warm":                    perf_stream(1);
      "perf_stream_dirty":                   perf_stream_dirty();
      "rogue_agents":                        rogue_agents();
      "dr01_two_forwards_silent_owner":      dr01_two_forwards_silent_owner();
      "dr02_data_from_sharer":               dr02_data_from_sharer();
      "dr03_masked_write_one_way_partition": dr03_masked_write_one_way_partition();
      "dr04_fence_release_first_access":     dr04_fence_release_first_access();
      "dr06_bypass_under_stall":             bypass_stall(4, 0, 12, 3, 3);
      "dr14_putm_and_owner_data_same_cycle": dr14_putm_and_owner_data_same_cycle();
      "dr17_full_load_no_timeout":           dr17_full_load_no_timeout();
      "model_bypass_stall":                  bypass_stall(4, 0, 8, 1, 4);
      "model_isdi_second_inv":               model_isdi_second_inv();
      "model_victim_replay":                 model_victim_replay();
      "model_victim_stale_park":             model_victim_stale_park();
      default: begin
        bit found;
        found = 0;
        if (!found) run_containment(found);
        if (!found) run_ecc(found);
        if (!found) run_maint_regs(found);
        if (!found) run_dma(found);
        if (!found) run_duplicate(found);
        if (!found) run_fence(found);
        if (!found) run_release(found);
        if (!found) run_fence_active(found);
        if (!found) run_mix(found);
        if (!found) run_review(found);
        if (!found) run_timer(found);
        if (!found) run_errlog(found);
        if (!found) tb_error($sformatf("unknown test %s", name));
      end
    endcase
  endtask

  function void report();
    longint requests;
    longint checks;
    longint max_hyps;
    longint dropped;
    eyd_ref_stats(requests, checks, max_hyps, dropped);
    $display("model: %0d requests, %0d checks, at most %0d orders open on one line, %0d dropped",
             requests, checks, max_hyps, dropped);
    if (figure != "") $display("RESULT %s: %s", name, figure);
    if (env.latency.enabled)
      $display(
          "RESULT %s: %0d requests of conforming agents, longest %0d cycles (%s), limit %0d",
          name,
          env.latency.requests,
          env.latency.longest,
          env.latency.longest_text,
          env.latency.limit
      );
    if (errors == 0 && known == "") begin
      $display("TEST PASSED %s", name);
    end else begin
      $display("TEST FAILED %s: %s", name, errors != 0 ? first_error : known);
      $fatal(1);
    end
  endfunction

  // ==========================================================================
  // smoke_reset
  // ==========================================================================

  task smoke_reset();
    logic            [31:0] value;
    longint unsigned        released;
    longint unsigned        last_busy;
    longint unsigned        x;
    longint unsigned        lines     [$];
    int                     polls;

    env.start();
    slice_lines(1, 64'h1000, 2, lines);
    x = lines[0];

    for (int round = 0; round < 2; round++) begin
      reset_request = 1'b1;
      repeat (round == 0 ? 10 : 3) @(negedge env.clk_vif.clk);
      reset_request = 1'b0;
      released = cycle;

      // an access in the first cycle after reset, and a request waiting for the sweep
      env.agent[0].load(x);
      read_reg(REG_ID, value);
      if (value != IdValue) tb_error($sformatf("ID read 0x%08h right after reset", value));
      read_reg(REG_CONFIG, value);
      if (value != (sets == SetsLayout ? 32'h0C44_1008 : 32'h0C44_100B))
        tb_error($sformatf("CONFIG reads 0x%08h", value));

      // the sweep takes one set per cycle and closes every port
      polls = 0;
      last_busy = 0;
      do begin
        read_reg(REG_STATUS, value);
        polls++;
        if (value[4] && cycle - released < longint'(sets))
          tb_error($sformatf(
                   "STATUS.READY %0d cycles after reset, sweep of %0d sets", cycle - released, sets
                   ));
        if (value[4] && (first_open_cycle == 0 || first_open_cycle > cycle))
          tb_error("STATUS.READY read as 1 before the ports opened");
        if (!value[4]) begin
          last_busy = cycle;
          if (value[3:0] == 4'h0) tb_error("STATUS shows no sweep and no READY");
          if (first_open_cycle != 0)
            tb_error($sformatf(
                     "a port took a beat in cycle %0d while STATUS.READY was 0", first_open_cycle));
        end
      end while (!value[4] && polls < 4 * sets);
      if (!value[4]) tb_error("STATUS.READY never set");
      if (value[3:0] != 4'h0) tb_error($sformatf("STATUS.SWEEP 0x%01h with READY set", value[3:0]));

      // the waiting request goes in as soon as the ports open, and completes
      wait_state(0, x, L2_E, 2000);
      if (first_open_cycle == 0 || first_open_cycle < last_busy)
        tb_error(
            $sformatf(
            "first beat accepted in cycle %0d, STATUS busy until %0d", first_open_cycle, last_busy
            ));
      if (first_open_cycle > released + longint'(sets) + 32)
        tb_error(
            $sformatf(
            "ports opened %0d cycles after reset, limit %0d", first_open_cycle - released, sets + 32
            ));
      tb_note($sformatf(
              "round %0d: sweep busy until %0d cycles after reset, first beat at %0d",
              round,
              last_busy - released,
              first_open_cycle - released
              ));

      // an access in the first cycle after the sweep was seen done
      env.agent[1].store(lines[1]);
      wait_state(1, lines[1], L2_M, 2000);
      env.drain(2000);
      env.final_check();
      if (round == 0) begin
        env.reset_block(0);
        reset_request = 1'b1;
      end
    end
  endtask

  // ==========================================================================
  // mesi_random
  // ==========================================================================

  task mesi_random();
    longint unsigned pool     [$];
    longint unsigned ops;
    int              requests;

    // slice 0 only: 20 lines in set 3 force evictions, 16 more spread out
    set_lines(0, 3, 1, 20, pool);
    slice_lines(0, 64'h4_0000, 16, pool);
    bring_up();
    env.backpressure(20);
    env.memory_latency(40, 160);
    watch_completion();
    ops = (300 + $urandom_range(200)) * length;
    joined = 0;
    requests = 0;
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 1 + $urandom_range(5);
      env.agent[a].clean_ack = $urandom_range(1);
      requests += env.agent[a].max_outstanding;
    end
    watch_trackers(requests, NumCores, 0, 0);
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(ops);
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    finish(20000);
    check_no_errors("conforming traffic");
    figure = $sformatf("%0d operations per agent, %0d model checks", ops, env.sb.calls);
  endtask

  // ==========================================================================
  // dma_modes
  // ==========================================================================

  task dma_random_bursts(int port, int count, longint unsigned first_byte, int span, bit coherent);
    for (int i = 0; i < count && !dma_stop; i++) begin
      longint unsigned addr;
      int              len;
      while (env.dma[port].outstanding() >= 6) @(negedge env.clk_vif.clk);
      addr = first_byte + longint'($urandom_range(span - 1));
      case ($urandom_range(
          3
      ))
        0: len = 1 + $urandom_range(15);
        1: len = 1 + $urandom_range(127);
        2: len = 64 * (1 + $urandom_range(3));
        default: len = 1 + $urandom_range(700);
      endcase
      env.dma[port].burst($urandom_range(1), $urandom_range(3), addr, len, coherent);
      wait_cycles($urandom_range(20));
    end
  endtask

  task dma_modes();
    longint unsigned shared_lines[$];
    longint unsigned base;

    bring_up();
    env.backpressure(15);
    watch_completion();
    // a flush sends a Put for every line it holds, up to the quota per slice
    watch_trackers(4 * QuotaReset, 4, NumDmaPorts, 6);

    // coherent DMA against agents holding the same lines, all slices
    phase = "coherent DMA";
    base  = 64'h20_0000 >> 6;
    for (int k = 0; k < 48; k++) shared_lines.push_back(base + longint'(k));
    for (int a = 0; a < 4; a++) begin
      env.agent[a].pool = shared_lines;
      env.agent[a].max_outstanding = 3;
    end
    joined = 0;
    for (int a = 0; a < 4; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(150 * length);
          joined++;
        end
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        begin
          dma_random_bursts(k, 25 * length, base << 6, 48 * 64, 1);
          joined++;
        end
      join_none
    end
    while (joined != 4 + NumDmaPorts) @(negedge env.clk_vif.clk);
    env.drain(20000);

    // software-flushed DMA: agents flush the range, DMA works in the LLC,
    // agents keep working elsewhere meanwhile
    phase  = "flush for LLC-coherent DMA";
    joined = 0;
    for (int a = 0; a < 4; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].flush_range(base, base + 47);
          joined++;
        end
      join_none
    end
    while (joined != 4) @(negedge env.clk_vif.clk);
    phase = "LLC-coherent DMA";
    for (int a = 0; a < 4; a++) begin
      env.agent[a].pool.delete();
      for (int k = 0; k < 16; k++) env.agent[a].pool.push_back(base + 64 + longint'(k));
    end
    joined = 0;
    for (int a = 0; a < 4; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(100 * length);
          joined++;
        end
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        begin
          dma_random_bursts(k, 25 * length, base << 6, 48 * 64, 0);
          joined++;
        end
      join_none
    end
    while (joined != 4 + NumDmaPorts) @(negedge env.clk_vif.clk);
    env.drain(20000);

    // agents read back what DMA left
    phase = "read back";
    for (int a = 0; a < 4; a++) env.agent[a].pool = shared_lines;
    joined = 0;
    for (int a = 0; a < 4; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(60);
          joined++;
        end
      join_none
    end
    while (joined != 4) @(negedge env.clk_vif.clk);
    finish(20000);
    figure = $sformatf(
        "%0d DMA bursts, %0d DMA lines read, %0d model checks",
        env.dma[0].bursts_done + env.dma[1].bursts_done + env.dma[2].bursts_done +
                       env.dma[3].bursts_done,
        env.dma[0].lines_read + env.dma[1].lines_read + env.dma[2].lines_read +
                       env.dma[3].lines_read,
        env.sb.calls
    );
  endtask

  // ==========================================================================
  // reset_mid_traffic
  // ==========================================================================

  task reset_mid_traffic();
    longint unsigned        pool  [$];
    logic            [31:0] value;

    slice_lines(0, 64'h8000, 12, pool);
    slice_lines(2, 64'h8000, 12, pool);
    bring_up();
    watch_completion();
    env.backpressure(20);
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 4;
    end

    for (int round = 0; round < 2; round++) begin
      phase  = $sformatf("traffic round %0d", round);
      joined = 0;
      for (int a = 0; a < NumCores; a++) begin
        automatic int k = a;
        fork
          begin
            env.agent[k].run_random(100000);
            joined++;
          end
        join_none
      end
      fork
        dma_random_bursts(0, 1000, pool[0] << 6, 1024, 1);
      join_none
      wait_cycles(1500 + $urandom_range(1500));

      // reset under traffic: every queue starts empty, memory stays
      foreach (env.agent[a]) env.agent[a].stop = 1;
      dma_stop = 1;
      phase = $sformatf("reset in round %0d", round);
      env.reset_block(5);
      foreach (pool[i]) env.golden.unchecked[pool[i]] = 1;
      read_reg(REG_ID, value);
      if (value != IdValue) tb_error($sformatf("ID read 0x%08h right after reset", value));
      env.agent[0].load(pool[1]);
      phase = $sformatf("tag sweep after reset in round %0d", round);
      env.wait_sweep(2 * sets + 100);
      env.agent[1].store(pool[2]);
      phase = $sformatf("agents stopping in round %0d", round);
      while (joined != NumCores) @(negedge env.clk_vif.clk);
      for (int a = 0; a < NumCores; a++) env.agent[a].stop = 0;
      dma_stop = 0;
    end

    phase  = "traffic after the resets";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(200);
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    finish(20000);
  endtask

  // ==========================================================================
  // Directed protocol races
  // ==========================================================================

  // core 0 owns X in M; core 1's GetM forwards to 0 while 0's PutM is on its way
  task putm_races_fwd_getm();
    longint unsigned l[$];
    slice_lines(2, 64'h1_0000, 1, l);
    bring_up();
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.fwd_rx[0].hold = 1;
    env.agent[1].store(l[0]);
    wait_cycles(60);
    env.agent[0].evict(l[0]);
    wait_cycles(60);
    env.fwd_rx[0].hold = 0;
    wait_state(1, l[0], L2_M, 3000);
    wait_state(0, l[0], L2_I, 3000);
    env.agent[2].load(l[0]);
    wait_idle(2, 3000);
    finish(5000);
  endtask

  // the 16 M lines of a set are put back while a miss in that set recalls one
  task evict_m_with_putm_in_flight();
    longint unsigned l[$];
    set_lines(1, 9, 1, 17, l);
    bring_up();
    env.agent[0].max_outstanding = 16;
    for (int k = 0; k < 16; k++) env.agent[0].store(l[k]);
    wait_idle(0, 5000);
    env.agent[1].load(l[16]);
    for (int k = 0; k < 16; k++) env.agent[0].evict(l[k]);
    wait_idle(1, 5000);
    wait_idle(0, 5000);
    for (int k = 0; k < 16; k++) env.agent[2].load(l[k]);
    finish(10000);
  endtask

  // every way of a set is busy with a miss when a 17th miss arrives
  task miss_all_ways_transient();
    longint unsigned l[$];
    set_lines(3, 17, 1, 17, l);
    bring_up();
    env.memory_latency(160, 160);
    for (int k = 0; k < 16; k++) env.agent[k%8].load(l[k]);
    wait_cycles(30);
    env.agent[8].load(l[16]);
    wait_idle(8, 5000);
    finish(10000);
  endtask

  // ==========================================================================
  // Directed design review cases
  // ==========================================================================

  // DR-05: a dirty victim's write fails; the repeat carries poison and a later read sees it
  task dr05_write_slverr_reread();
    longint unsigned l[$];
    set_lines(0, 21, 1, 17, l);
    bring_up();
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[0].evict(l[0]);
    wait_state(0, l[0], L2_I, 2000);
    env.mem[0].force_write_err   = 1;
    env.agent[1].max_outstanding = 16;
    for (int k = 1; k <= 16; k++) env.agent[1].load(l[k]);
    wait_idle(1, 5000);
    wait_cycles(300);
    env.agent[2].load(l[0]);
    wait_idle(2, 3000);
    if (!env.agent[2].lines[l[0]].poison)
      tb_error("read after a failed writeback returned clean data");
    finish(5000);
  endtask

  // DR-07: an Inv overtakes the data of a GetS, which then serves one load only
  task dr07_inv_overtakes_data();
    longint unsigned l[$];
    slice_lines(1, 64'h2_0000, 1, l);
    bring_up();
    env.agent[0].load(l[0]);
    wait_state(0, l[0], L2_E, 2000);
    env.agent[3].load(l[0]);
    wait_state(3, l[0], L2_S, 2000);
    env.rsp_rx[1].hold = 1;
    env.agent[1].load(l[0]);
    wait_cycles(80);
    env.agent[2].store(l[0]);
    wait_state(2, l[0], L2_M, 3000);
    env.rsp_rx[1].hold = 0;
    wait_idle(1, 2000);
    if (env.agent[1].state(l[0]) != L2_I)
      tb_error($sformatf(
               "agent 1 kept the line in %s after acking an Inv during IS_D",
               env.agent[1].state(
                   l[0]
               ).name()
               ));
    finish(5000);
  endtask

  // DR-08: a dirty victim is re-read at once while its write is slow
  task dr08_dirty_victim_reread();
    longint unsigned l[$];
    set_lines(2, 33, 1, 17, l);
    bring_up();
    foreach (env.mem[s]) begin
      env.mem[s].write_lat_min = 150;
      env.mem[s].write_lat_max = 200;
    end
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[0].evict(l[0]);
    wait_state(0, l[0], L2_I, 2000);
    env.agent[1].max_outstanding = 16;
    for (int k = 1; k <= 16; k++) env.agent[1].load(l[k]);
    wait_cycles(40);
    env.agent[2].load(l[0]);
    wait_idle(1, 5000);
    wait_idle(2, 5000);
    finish(5000);
  endtask

  // DR-09: a byte-masked coherent DMA write to a line a core holds in M
  task dr09_masked_dma_to_m();
    longint unsigned l[$];
    slice_lines(3, 64'h3_0000, 1, l);
    bring_up();
    env.agent[0].store(l[0]);
    wait_state(0, l[0], L2_M, 2000);
    env.agent[0].store(l[0]);
    env.dma[0].burst(1, 0, (l[0] << 6) + 8, 16, 1);
    env.dma[0].drain(3000);
    if (env.agent[0].state(l[0]) != L2_I)
      tb_error(
          $sformatf(
          "core 0 kept the line in %s after a coherent DMA write", env.agent[0].state(l[0]).name()
          ));
    env.agent[1].load(l[0]);
    wait_idle(1, 2000);
    env.dma[1].burst(0, 1, l[0] << 6, 64, 1);
    finish(5000);
  endtask

  // DR-15: a second live request of one agent to one line gets an error response
  task dr15_duplicate_request();
    longint unsigned      l        [$];
    eyd_tb_msg            m;
    mailbox #(eyd_tb_msg) seen;
    int                   got_data;
    int                   got_err;
    slice_lines(0, 64'h5_0000, 1, l);
    bring_up();
    seen = new();
    env.rsp_out_mon[4].out = seen;
    env.memory_latency(160, 160);
    m = make_msg(OP_GETS, 4, 8'h11, l[0] << 6);
    env.req_tx[4].send(m);
    m = make_msg(OP_GETS, 4, 8'h12, l[0] << 6);
    env.req_tx[4].send(m);
    got_data = 0;
    got_err  = 0;
    for (int waited = 0; waited < 3000 && got_data + got_err < 2; waited++) begin
      @(negedge env.clk_vif.clk);
      while (seen.try_get(
          m
      )) begin
        if (m.hdr.opcode == OP_DATA_RSP && m.hdr.tid == 8'h11) got_data++;
        else if (m.hdr.opcode == OP_ERR_RSP && m.hdr.tid == 8'h12) got_err++;
        else tb_error($sformatf("agent 4 got %s", m.show()));
      end
    end
    if (got_data != 1 || got_err != 1)
      tb_error(
          $sformatf(
          "duplicate GetS: %0d data and %0d error responses, expected 1 and 1", got_data, got_err));
    // the test owns agent 4's line, so give it back before the final check
    m = make_msg(OP_PUTS, 4, 8'h13, l[0] << 6);
    env.fwd_mon[4].out = seen;
    env.req_tx[4].send(m);
    wait_cycles(300);
    env.final_check();
  endtask

  // DR-16: a request naming a partition its source may not use is dropped and logged
  task dr16_forbidden_partition();
    longint unsigned             l     [$];
    logic                 [31:0] value;
    eyd_tb_msg                   m;
    mailbox #(eyd_tb_msg)        seen;
    slice_lines(1, 64'h6_0000, 2, l);
    bring_up();
    write_reg(REG_SRC_PARTS + 16'(4 * 5), 32'h01);
    void'(eyd_ref_config(CfgSrcParts, 5, 1));
    wait_cycles(8);
    seen = new();
    env.rsp_out_mon[5].out = seen;
    m = make_msg(OP_GETM, 5, 8'h21, l[0] << 6);
    m.hdr.part = 3'd3;
    env.req_tx[5].send(m);
    wait_cycles(1500);
    if (seen.num() != 0) tb_error("request naming a forbidden partition was answered");
    read_reg(REG_ERR_STATUS, value);
    if (!value[ERR_PARTITION]) tb_error($sformatf("ERR_STATUS 0x%08h lacks ERR_PARTITION", value));
    read_reg(REG_ERR_COUNT + 16'(4 * ERR_PARTITION), value);
    if (value != 1) tb_error($sformatf("ERR_COUNT[PARTITION] reads %0d, expected 1", value));
    env.rsp_out_mon[5].out = env.agent[5].rsp_box;
    env.agent[5].store(l[1]);
    wait_state(5, l[1], L2_M, 2000);
    finish(5000);
  endtask

  // ==========================================================================
  // Measurements
  // ==========================================================================

  // unloaded GetS hit: request header accepted to first data beat of the answer
  task perf_hit_latency();
    longint unsigned      l         [$];
    longint unsigned      lat_best;
    longint unsigned      lat_worst;
    eyd_tb_msg            m;
    mailbox #(eyd_tb_msg) seen;
    slice_lines(0, 64'h7_0000, 4, l);
    bring_up();
    foreach (l[k]) begin
      env.agent[1].load(l[k]);
      wait_state(1, l[k], L2_E, 2000);
      env.agent[1].evict(l[k]);
      wait_state(1, l[k], L2_I, 2000);
    end
    wait_cycles(50);
    seen = new();
    env.rsp_out_mon[0].out = seen;
    lat_best = 0;
    lat_worst = 0;
    foreach (l[k]) begin
      longint unsigned sent;
      longint unsigned took;
      env.agent[0].load(l[k]);
      // header accept seen by the request monitor, first data beat by the response one
      for (int waited = 0; waited < 500 && seen.num() == 0; waited++) @(negedge env.clk_vif.clk);
      if (!seen.try_get(m)) begin
        tb_error("unloaded GetS hit got no answer in 500 cycles");
        break;
      end
      env.agent[0].on_response(m);
      sent = env.req_mon[0].last_header;
      took = m.data_stamp - sent;
      if (k == 0 || took < lat_best) lat_best = took;
      if (took > lat_worst) lat_worst = took;
      env.agent[0].evict(l[k]);
      wait_cycles(40);
    end
    env.rsp_out_mon[0].out = env.agent[0].rsp_box;
    figure = $sformatf(
        "first data beat %0d cycles after the request header (worst of %0d hits, best %0d), target 12",
        lat_worst,
        l.size(),
        lat_best
    );
    if (lat_worst > 12) known = $sformatf("GetS hit latency %0d cycles exceeds 12", lat_worst);
    finish(3000);
  endtask

  // random GetS hits from eight agents on lines every agent shares
  task perf_hit_throughput();
    longint unsigned l           [$];
    longint unsigned start_lines;
    longint unsigned start_cycle;
    int              window;
    real             rate;
    slice_lines(0, 64'h9_0000, 64, l);
    bring_up();
    watch_completion();
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = l;
      env.agent[a].max_outstanding = 16;
      env.agent[a].max_gap = 0;
      env.agent[a].pct_load = 50;
      env.agent[a].pct_store = 0;
      env.agent[a].pct_evict = 50;
      env.agent[a].pct_silent = 100;
    end
    // warm: every agent reads every line once, so all are S in the LLC
    phase = "warming the LLC";
    foreach (l[k]) for (int a = 0; a < NumCores; a++) env.agent[a].load(l[k]);
    for (int a = 0; a < NumCores; a++) wait_idle(a, 20000);
    window = 4000;
    phase  = "hit throughput";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(100000);
          joined++;
        end
      join_none
    end
    wait_cycles(500);
    start_lines = env.sb.lines_out[0];
    start_cycle = cycle;
    wait_cycles(window);
    rate = real'(env.sb.lines_out[0] - start_lines) / real'(cycle - start_cycle);
    foreach (env.agent[a]) env.agent[a].stop = 1;
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    figure =
        $sformatf("%0.3f lines per cycle in slice 0 over %0d cycles, target 0.45", rate, window);
    if (rate < 0.45)
      known = $sformatf("GetS hit throughput %0.3f lines per cycle below 0.45", rate);
    finish(20000);
  endtask

  // streaming GetS misses on distinct lines of slice 0, 80-cycle memory
  task perf_stream(bit warm);
    longint unsigned next_line   [NumCores];
    longint unsigned held        [NumCores] [$];
    longint unsigned start_lines;
    longint unsigned start_cycle;
    int              capacity;
    int              window;
    real             rate;

    bring_up();
    env.memory_latency(80, 80);
    capacity = 48;
    window   = 3000;
    for (int a = 0; a < NumCores; a++) begin
      next_line[a] = (64'h100_0000 + longint'(a) * 64'h10_0000) >> 6;
      env.agent[a].max_outstanding = 16;
    end

    joined = 0;
    stream_stop = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          while (stream_stop == 0 || cycle < stream_stop) begin
            @(negedge env.clk_vif.clk);
            if (env.agent[k].outstanding < env.agent[k].max_outstanding) begin
              while (slice_index(next_line[k] << 6) != 0) next_line[k]++;
              env.agent[k].load(next_line[k]);
              held[k].push_back(next_line[k]);
              next_line[k]++;
              // a warm private cache gives back its oldest line for every new one
              if (warm && held[k].size() > capacity) begin
                longint unsigned old;
                old = held[k][0];
                if (!env.agent[k].transient(old)) begin
                  void'(held[k].pop_front());
                  env.agent[k].evict(old);
                end
              end
            end
          end
          joined++;
        end
      join_none
    end

    // warm runs are measured only once every cache is full
    phase = "stream start";
    wait_cycles(warm ? 3000 : 300);
    phase = "stream measurement";
    start_lines = env.sb.lines_out[0];
    start_cycle = cycle;
    wait_cycles(window);
    rate = real'(env.sb.lines_out[0] - start_lines) / real'(cycle - start_cycle);
    stream_stop = cycle;
    phase = "stream stopping";
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    figure = $sformatf(
        "%0.3f lines per cycle in slice 0 over %0d cycles (%s private caches), target 0.4",
        rate,
        window,
        warm ? "warm" : "cold"
    );
    if (rate < 0.4)
      known = $sformatf("streaming miss throughput %0.3f lines per cycle below 0.4", rate);
    finish(20000);
  endtask

  // streaming GetS misses of slice 0 whose every victim is a dirty LLC line
  task perf_stream_dirty();
    longint unsigned fill          [$];
    longint unsigned stream        [$];
    longint unsigned per_set       [$];
    longint unsigned mine          [$];
    longint unsigned start_lines;
    longint unsigned start_cycle;
    longint unsigned start_writes;
    longint unsigned stream_reads;
    longint unsigned stream_writes;
    longint unsigned window_reads;
    longint unsigned window_writes;
    int              ways;
    int              window;
    longint unsigned read_back;
    int              open_peak;
    int              waited;
    real             rate;
    real             write_rate;

    ways   = 16;
    window = 3000;

    // Fill lines take every way of every set. Stream lines use other tags of
    // the same sets, visited set by set, so no set gets more than 16 of them.
    for (int s = 0; s < sets; s++) begin
      per_set.delete();
      set_lines(0, s, 64'h100, ways, per_set);
      foreach (per_set[k]) fill.push_back(per_set[k]);
    end
    for (int s = 0; s < sets; s++) begin
      per_set.delete();
      set_lines(0, s, 64'h4000, ways, per_set);
      foreach (per_set[k]) stream.push_back(per_set[k]);
    end
    // set-major lists, reordered so that consecutive lines fall in consecutive sets
    mine = fill;
    fill.delete();
    for (int k = 0; k < ways; k++) begin
      for (int s = 0; s < sets; s++) fill.push_back(mine[s*ways+k]);
    end
    mine = stream;
    stream.delete();
    for (int k = 0; k < ways; k++) begin
      for (int s = 0; s < sets; s++) stream.push_back(mine[s*ways+k]);
    end

    bring_up();
    env.memory_latency(40, 40);
    for (int a = 0; a < NumCores; a++) env.agent[a].max_outstanding = 16;

    // dirty fill: GetM and a store, then PutM of every line
    phase  = "dirty fill, GetM";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          for (int i = k; i < fill.size(); i += NumCores) begin
            while (env.agent[k].outstanding >= env.agent[k].max_outstanding)
              @(negedge env.clk_vif.clk);
            env.agent[k].store(fill[i]);
            @(negedge env.clk_vif.clk);
          end
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    for (int a = 0; a < NumCores; a++) wait_idle(a, 20000);

    phase  = "dirty fill, PutM";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          for (int i = k; i < fill.size(); i += NumCores) begin
            while (env.agent[k].outstanding >= env.agent[k].max_outstanding)
              @(negedge env.clk_vif.clk);
            if (env.agent[k].state(fill[i]) != L2_M)
              tb_error($sformatf(
                       "agent %0d fill line 0x%010h in %s before its PutM",
                       k,
                       fill[i] << 6,
                       env.agent[k].state(
                           fill[i]
                       ).name()
                       ));
            env.agent[k].evict(fill[i]);
            @(negedge env.clk_vif.clk);
          end
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    for (int a = 0; a < NumCores; a++) wait_idle(a, 20000);
    if (env.mem[0].writes_done != 0)
      tb_error($sformatf("dirty fill wrote %0d lines to memory, expected none",
                         env.mem[0].writes_done));

    // The stream runs against the 80-cycle memory for reads and writes alike,
    // because a writeback entry is held until its write response.
    env.memory_latency(80, 80);
    foreach (env.mem[s]) begin
      env.mem[s].write_lat_min = 80;
      env.mem[s].write_lat_max = 80;
    end
    wait_cycles(200);
    env.mem[0].writes_peak = 0;
    start_writes = env.mem[0].writes_done;
    stream_reads = env.mem[0].reads_done;
    stream_next  = 0;
    stream_stop  = 0;
    joined       = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          while (stream_stop == 0 || cycle < stream_stop) begin
            @(negedge env.clk_vif.clk);
            if (env.agent[k].outstanding < env.agent[k].max_outstanding) begin
              if (stream_next >= stream.size()) begin
                tb_error("stream used every line of its sets before the window closed");
                break;
              end
              env.agent[k].load(stream[stream_next]);
              stream_next++;
            end
          end
          joined++;
        end
      join_none
    end

    phase = "dirty stream start";
    wait_cycles(300);
    phase = "dirty stream measurement";
    start_lines = env.sb.lines_out[0];
    start_cycle = cycle;
    window_reads = env.mem[0].reads_done;
    window_writes = env.mem[0].writes_done;
    wait_cycles(window);
    rate = real'(env.sb.lines_out[0] - start_lines) / real'(cycle - start_cycle);
    window_writes = env.mem[0].writes_done - window_writes;
    window_reads = env.mem[0].reads_done - window_reads;
    write_rate = real'(window_writes) / real'(cycle - start_cycle);
    stream_stop = cycle;
    phase = "dirty stream stopping";
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    for (int a = 0; a < NumCores; a++) wait_idle(a, 20000);

    // Every stream miss must have evicted one dirty line. The last writes may
    // still wait for their responses once the loads are answered.
    stream_reads = env.mem[0].reads_done - stream_reads;
    waited = 0;
    while (env.mem[0].writes_done - start_writes < stream_reads && waited < 2000) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    stream_writes = env.mem[0].writes_done - start_writes;
    if (stream_writes == 0) tb_error("no dirty victim was written back during the stream");
    else if (stream_writes != stream_reads)
      tb_error($sformatf(
               "%0d stream misses of slice 0 wrote back %0d dirty victims, expected one each",
               stream_reads,
               stream_writes
               ));

    open_peak = env.mem[0].writes_peak;

    // Fill lines of the first two ways are read again, most of them from
    // memory, so the agents and the model check the written-back data.
    phase = "dirty stream read back";
    read_back = env.mem[0].reads_done;
    for (int i = 0; i < 2 * sets; i++) begin
      while (env.agent[i%NumCores].outstanding >= env.agent[i%NumCores].max_outstanding)
        @(negedge env.clk_vif.clk);
      env.agent[i%NumCores].load(fill[i]);
      @(negedge env.clk_vif.clk);
    end
    for (int a = 0; a < NumCores; a++) wait_idle(a, 20000);
    read_back = env.mem[0].reads_done - read_back;

    figure = $sformatf(
        {
          "%0.3f lines per cycle in slice 0 over %0d cycles, %0d AXI reads and %0d dirty ",
          "writebacks in the window (%0.3f per cycle), %0d of %0d misses wrote a victim, ",
          "at most %0d writes awaiting a response, %0d of %0d fill lines read back from ",
          "memory, target 0.4"
        },
        rate,
        window,
        window_reads,
        window_writes,
        write_rate,
        stream_writes,
        stream_reads,
        open_peak,
        read_back,
        2 * sets
    );
    if (rate < 0.4)
      known = $sformatf(
          "streaming miss throughput with dirty victims %0.3f lines per cycle below 0.4", rate);
    finish(20000);
  endtask
  // ==========================================================================
  // Error log and fences
  // ==========================================================================

  // pop every record of the log FIFO into log_records
  task read_error_log();
    logic [31:0] status;
    logic [31:0] info;
    logic [31:0] synd;
    read_reg(REG_ERR_LOG_STATUS, status);
    if (status[8]) log_overflow = 1;
    for (int k = 0; k < int'(status[4:0]); k++) begin
      read_reg(REG_ERR_LOG_INFO, info);
      read_reg(REG_ERR_LOG_SYND, synd);
      if (!info[31]) begin
        tb_error($sformatf(
                 "ERR_LOG_INFO 0x%08h without VALID while COUNT was %0d", info, status[4:0]));
        break;
      end
      log_records.push_back({synd[15:0], info[15:0]});
      write_reg(REG_ERR_LOG_POP, 32'h1);
    end
  endtask

  task log_reader();
    while (log_running) begin
      wait_cycles(200);
      read_error_log();
    end
  endtask

  function automatic int logged(err_class_e cls);
    int n;
    n = 0;
    foreach (log_records[i]) if (log_records[i][4:0] == cls) n++;
    return n;
  endfunction

  task read_count(err_class_e cls, output int value);
    logic [31:0] v;
    read_reg(REG_ERR_COUNT + 16'(4 * int'(cls)), v);
    value = int'(v);
  endtask

  // every event of a conforming run is a failure
  task check_no_errors(string what);
    logic [31:0] value;
    read_reg(REG_ERR_STATUS, value);
    if (value != 0) begin
      tb_error($sformatf("%s: ERR_STATUS 0x%08h, expected 0", what, value));
      dump_error_log();
    end
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0)
      tb_error($sformatf("%s: FENCE.FENCED 0x%03h, expected 0", what, value[11:0]));
  endtask

  task wait_fenced(int agent_id, int limit);
    logic [31:0] value;
    int          waited;
    waited = 0;
    do begin
      read_reg(REG_FENCE, value);
      waited += 4;
    end while (!value[agent_id] && waited < limit);
    if (!value[agent_id])
      tb_error($sformatf("agent %0d not fenced %0d cycles after it went silent", agent_id, limit));
  endtask

  // The model learns of the fence once the silent agent's queues are empty,
  // because an answer it sent earlier is still taken by the home. The block
  // fences the agent only when a forward to it times out, so the fence counts
  // as in force once FENCE.FENCED shows it.
  task model_fence_when_silent(int agent_id);
    logic [31:0] value;
    while (!env.agent[agent_id].silent) @(negedge env.clk_vif.clk);
    // The agent may still start one request at the falling edge at which it
    // fell silent, so its queues are checked from the next edge on.
    @(negedge env.clk_vif.clk);
    while (env.rsp_tx[agent_id].pending != 0 || env.req_tx[agent_id].pending != 0)
      @(negedge env.clk_vif.clk);
    wait_cycles(2);
    env.sb.set_fences(env.sb.fences | (16'(1) << agent_id), 0);

    do begin
      wait_cycles(16);
      read_reg(REG_FENCE, value);
    end while (!value[agent_id]);
    env.sb.settle_fence(agent_id, FenceSettleCycles);
  endtask

  // a fence added here counts as in force in every slice a few cycles later
  function void set_model_fences(bit [15:0] value);
    env.sb.set_fences(value, FenceSettleCycles);
  endfunction

  // ==========================================================================
  // rogue_agents
  // ==========================================================================

  task rogue_agents();
    longint unsigned             pool        [        $];
    longint unsigned             junk        [        $];
    longint unsigned             fresh       [        $];
    longint unsigned             ops;
    eyd_tb_msg                   m;
    mailbox #(eyd_tb_msg)        seen;
    logic                 [31:0] value;
    int                          count;
    int                          injected    [NumFaults];
    int                          errors_back;
    string                       text;
    int                          rogue       [        2];

    rogue = '{9, 10};
    set_lines(0, 5, 1, 18, pool);
    slice_lines(0, 64'h4_0000, 10, pool);
    slice_lines(1, 64'h4_0000, 10, pool);
    slice_lines(2, 64'h70_0000, 1, junk);
    slice_lines(3, 64'h71_0000, 3, fresh);
    bring_up();
    env.backpressure(20);
    env.memory_latency(40, 160);
    watch_completion();

    // rogue agents may name partitions 0 to 3 only
    foreach (rogue[i]) begin
      write_reg(REG_SRC_PARTS + 16'(4 * rogue[i]), 32'h0F);
      void'(eyd_ref_config(CfgSrcParts, rogue[i], 64'h0F));
    end
    void'(eyd_ref_config(CfgRogue, 0, (64'h1 << 9) | (64'h1 << 10)));
    wait_cycles(8);

    ops   = (250 + $urandom_range(100)) * length;
    count = 0;
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 1 + $urandom_range(3);
      env.agent[a].clean_ack = $urandom_range(1);
      count += env.agent[a].max_outstanding;
    end
    foreach (rogue[i]) begin
      eyd_tb_agent g;
      g = env.agent[rogue[i]];
      g.pool = pool;
      g.max_outstanding = 4;
      g.expect_errors = 1;
      g.pct_fault = 5;
      g.bad_part = 4 + $urandom_range(3);
      g.junk_line = junk[0];
    end
    env.agent[10].pct_silence = 1;
    watch_trackers(count + 2 * 4, NumCores + 2, 0, 0);

    log_running = 1;
    fork
      log_reader();
      model_fence_when_silent(10);
    join_none

    phase  = "rogue traffic";
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(ops);
          joined++;
        end
      join_none
    end
    foreach (rogue[i]) begin
      automatic int k = rogue[i];
      fork
        begin
          env.agent[k].run_random(ops);
          joined++;
        end
      join_none
    end
    while (joined != NumCores + 2) @(negedge env.clk_vif.clk);

    // A short run can miss a class of bad request, so agent 9 sends one
    // GetS with a bad copy of each class that was not drawn.
    phase = "bad request classes not drawn";
    for (int f = 0; f <= int'(FAULT_DUPLICATE); f++) begin
      longint unsigned free_line;
      bit              found;
      if (env.agent[9].injected[f] + env.agent[10].injected[f] != 0) continue;
      found = 0;
      foreach (pool[i])
        if (!found && env.agent[9].state(pool[i]) == L2_I) begin
          free_line = pool[i];
          found = 1;
        end
      if (!found) begin
        tb_error($sformatf("no line in I for agent 9 to carry bad request class %0d", f));
        continue;
      end
      env.agent[9].force_fault = f;
      env.agent[9].load(free_line);
      wait_idle(9, 4000);
    end

    // agent 10 must have been silent once: make it own a line and forward to it
    if (!env.agent[10].silent) begin
      phase = "forcing a silent owner";
      env.agent[10].pct_fault = 0;
      env.agent[10].store(fresh[0]);
      wait_state(10, fresh[0], L2_M, 4000);
      env.agent[10].pct_silence = 100;
      env.agent[0].load(fresh[0]);
    end
    phase = "waiting for the fence of agent 10";
    wait_fenced(10, 8000);

    // requests of a fenced agent get error responses
    phase = "requests of the fenced agent";
    seen = new();
    env.rsp_out_mon[10].out = seen;
    for (int k = 1; k < 3; k++) begin
      m = make_msg(OP_GETS, 10, 8'hE0 + k, fresh[k] << 6);
      env.req_tx[10].send(m);
    end
    errors_back = 0;
    for (int waited = 0; waited < 3000 && errors_back < 2; waited++) begin
      @(negedge env.clk_vif.clk);
      while (seen.try_get(
          m
      )) begin
        if (m.hdr.opcode == OP_ERR_RSP && m.hdr.tid >= 8'hE1) errors_back++;
      end
    end
    if (errors_back != 2)
      tb_error($sformatf("fenced agent 10 got %0d error responses for 2 requests", errors_back));

    finish(20000);
    log_running = 0;
    wait_cycles(250);
    read_error_log();

    // every fault class that was injected is in the counters and the log
    phase = "error log check";
    foreach (injected[f]) injected[f] = env.agent[9].injected[f] + env.agent[10].injected[f];
    check_class("parity flips", ERR_PARITY, injected[FAULT_PARITY], 1);
    check_class("bad opcodes and reserved bits", ERR_FORMAT,
                injected[FAULT_OPCODE] + injected[FAULT_RESERVED], 1);
    check_class("wrong sources", ERR_SOURCE, injected[FAULT_SOURCE], 1);
    check_class("forbidden partitions", ERR_PARTITION, injected[FAULT_PARTITION], 1);
    check_class("duplicate requests", ERR_DUPLICATE, injected[FAULT_DUPLICATE], 0);
    read_count(ERR_DUPLICATE, count);
    if (count != int'(eyd_ref_duplicates()))
      tb_error($sformatf("ERR_COUNT[DUPLICATE] reads %0d, the model found %0d duplicates", count,
                         eyd_ref_duplicates()));
    check_class("unexpected Inv-Acks and Data", ERR_UNEXPECTED,
                injected[FAULT_UNEXPECTED_ACK] + injected[FAULT_UNEXPECTED_DATA] +
                injected[FAULT_SHARER_DATA],
                0);
    check_class("silence on forwards", ERR_FWD_TIMEOUT, injected[FAULT_SILENCE], 0);
    check_class("requests while fenced", ERR_FENCED, 2, 0);
    read_count(ERR_EGRESS_TIMEOUT, count);
    if (count != 0) tb_error($sformatf("ERR_COUNT[EGRESS_TIMEOUT] reads %0d, expected 0", count));
    foreach (log_records[i]) begin
      if (log_records[i][12] && log_records[i][11:8] < NumCores &&
          log_records[i][4:0] != ERR_SOURCE)
        tb_error($sformatf(
                 "error log blames conforming agent %0d with class %0d",
                 log_records[i][11:8],
                 log_records[i][4:0]
                 ));
    end
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h400)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected only agent 10", value[11:0]));

    // conforming agents' requests are held to 4,000 cycles by env.latency
    text = "";
    foreach (injected[f]) begin
      fault_e fault;
      fault = fault_e'(f);
      text  = {text, $sformatf(" %s %0d", fault.name(), injected[f])};
    end
    if (log_overflow) text = {" (log FIFO overflowed)", text};
    figure = $sformatf("%0d log records, injected:%s", log_records.size(), text);
  endtask

  // Counter must hold at least the injected count (exactly, where only the
  // rogue agents can cause the class), and the FIFO must show the class.
  task check_class(string what, err_class_e cls, int injected, bit exact);
    int count;
    if (injected == 0) begin
      tb_error($sformatf("no %s were injected, so %s is not tested", what, cls.name()));
      return;
    end
    read_count(cls, count);
    if (exact ? count != injected : count < injected)
      tb_error($sformatf(
               "%0d %s injected, ERR_COUNT[%s] reads %0d", injected, what, cls.name(), count));
    if (logged(cls) == 0 && !log_overflow)
      tb_error($sformatf("%s missing from the error log FIFO", cls.name()));
  endtask

  // ==========================================================================
  // Directed design review cases, continued
  // ==========================================================================

  // DR-01: two trackers wait for one silent owner; both complete poisoned
  task dr01_two_forwards_silent_owner();
    longint unsigned        x     [$];
    longint unsigned        y     [$];
    int                     count;
    logic            [31:0] value;
    slice_lines(1, 64'h1_2000, 1, x);
    slice_lines(2, 64'h1_2000, 1, y);
    bring_up();
    write_reg(REG_FWD_TIMEOUT, 32'd256);
    wait_cycles(8);
    env.agent[8].store(x[0]);
    env.agent[8].store(y[0]);
    wait_state(8, x[0], L2_M, 2000);
    wait_state(8, y[0], L2_M, 2000);
    env.agent[8].pct_silence = 100;
    fork
      model_fence_when_silent(8);
    join_none
    env.agent[0].store(x[0]);
    env.agent[1].store(y[0]);
    wait_state(0, x[0], L2_M, 3000);
    wait_state(1, y[0], L2_M, 3000);
    if (env.agent[0].state(x[0]) == L2_M && !env.agent[0].lines[x[0]].poison)
      tb_error("GetM behind the silent owner got clean data");
    if (env.agent[1].state(y[0]) == L2_M && !env.agent[1].lines[y[0]].poison)
      tb_error("second GetM waiting on the fenced owner got clean data");
    read_reg(REG_FENCE, value);
    if (value[11:0] != 12'h100)
      tb_error($sformatf("FENCE.FENCED 0x%03h, expected agent 8", value[11:0]));
    read_count(ERR_FWD_TIMEOUT, count);
    if (count < 1 || count > 2)
      tb_error($sformatf("ERR_COUNT[FWD_TIMEOUT] reads %0d, expected 1 or 2", count));
    finish(5000);
  endtask

  // DR-02: a sharer answers an Inv with Data ahead of its Inv-Ack
  task dr02_data_from_sharer();
    longint unsigned        x     [$];
    int                     count;
    logic            [31:0] value;
    slice_lines(0, 64'h1_4000, 2, x);
    bring_up();
    void'(eyd_ref_config(CfgRogue, 0, 64'h1 << 9));

    // the same write with a conforming sharer first, to tell the two apart
    phase = "masked DMA write to a shared line";
    env.agent[0].load(x[1]);
    wait_state(0, x[1], L2_E, 2000);
    env.agent[9].load(x[1]);
    wait_state(9, x[1], L2_S, 2000);
    env.dma[0].burst(1, 0, (x[1] << 6) + 8, 16, 1);
    env.dma[0].drain(3000);
    env.agent[1].load(x[1]);
    wait_idle(1, 2000);

    phase = "Data from a sharer";
    env.agent[0].load(x[0]);
    wait_state(0, x[0], L2_E, 2000);
    env.agent[9].load(x[0]);
    wait_state(9, x[0], L2_S, 2000);
    wait_state(0, x[0], L2_S, 2000);
    env.agent[9].pct_fault = 100;
    env.dma[0].burst(1, 0, (x[0] << 6) + 8, 16, 1);
    env.dma[0].drain(3000);
    env.agent[9].pct_fault = 0;
    if (env.agent[9].injected[FAULT_SHARER_DATA] != 1)
      tb_error(
          $sformatf(
          "agent 9 sent %0d Data as a sharer, expected 1", env.agent[9].injected[FAULT_SHARER_DATA]
          ));
    env.agent[1].load(x[0]);
    wait_idle(1, 2000);
    read_count(ERR_UNEXPECTED, count);
    if (count != 1) tb_error($sformatf("ERR_COUNT[UNEXPECTED] reads %0d, expected 1", count));
    read_reg(REG_ERR_FIRST_INFO, value);
    if (!value[31] || value[4:0] != ERR_UNEXPECTED || !value[12] || value[11:8] != 9)
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h, expected ERR_UNEXPECTED from source 9", value));
    read_reg(REG_ERR_FIRST_SYND, value);
    if (value[7:0] != OP_DATA)
      tb_error($sformatf("ERR_FIRST_SYND 0x%08h, expected the Data opcode in bits 7:0", value));
    read_reg(REG_FENCE, value);
    if (value[11:0] != 0) tb_error($sformatf("FENCE.FENCED 0x%03h, expected 0", value[11:0]));
    finish(5000);
  endtask

  // DR-03: a masked DMA write and a miss that may only take the written way
  task dr03_masked_write_one_way_partition();
    longint unsigned l[$];
    bring_up();
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0008);
    wait_cycles(8);
    env.agent[0].part = 1;
    env.agent[1].part = 1;
    for (int offset = 0; offset < 8; offset++) begin
      l.delete();
      set_lines(2, 40 + offset, 1, 2, l);
      env.agent[0].load(l[0]);
      wait_state(0, l[0], L2_E, 2000);
      env.agent[0].evict(l[0]);
      wait_state(0, l[0], L2_I, 2000);
      env.dma[0].burst(1, 0, (l[0] << 6) + 4 * offset, 12, 0);
      wait_cycles(offset);
      env.agent[1].load(l[1]);
      env.dma[0].drain(3000);
      wait_idle(1, 3000);
      env.agent[2].load(l[0]);
      wait_idle(2, 3000);
    end
    finish(5000);
  endtask

  // DR-04: software fences a sharer, a core writes, the release comes first
  task dr04_fence_release_first_access();
    longint unsigned        x     [$];
    logic            [31:0] value;
    int                     polls;
    slice_lines(3, 64'h1_6000, 1, x);
    bring_up();
    env.agent[0].load(x[0]);
    wait_state(0, x[0], L2_E, 2000);
    env.agent[9].load(x[0]);
    wait_state(9, x[0], L2_S, 2000);

    phase = "software fence";
    write_reg(REG_FENCE_SET, 32'h1 << 9);
    env.golden.fence(9);
    set_model_fences(16'h1 << 9);
    wait_cycles(8);
    read_reg(REG_FENCE, value);
    if (!value[9]) tb_error($sformatf("FENCE 0x%08h after FENCE_SET of agent 9", value));
    env.agent[1].store(x[0]);
    wait_state(1, x[0], L2_M, 3000);

    // the agent is reset with an empty cache before its release
    phase = "release";
    env.agent[9].clear();
    env.golden.fenced[9] = 0;
    write_reg(REG_FENCE_RELEASE, 32'h1 << 9);
    polls = 0;
    do begin
      read_reg(REG_FENCE_RELEASE, value);
      polls++;
    end while (value[9] && polls < 2000);
    read_reg(REG_FENCE, value);
    if (value[9] || !value[16+9])
      tb_error($sformatf("FENCE 0x%08h after the release sweep of agent 9", value));
    set_model_fences(16'h0);

    phase = "first access after release";
    env.agent[9].load(x[0]);
    wait_state(9, x[0], L2_S, 3000);
    write_reg(REG_FENCE, 32'h1 << (16 + 9));
    read_reg(REG_FENCE, value);
    if (value[16+9]) tb_error("FENCE.RELEASED of agent 9 not cleared by W1C");
    check_no_errors("fence and release");
    finish(5000);
  endtask

  // DR-06 and the pipeline model's case: a same-set write lands while an op stalls
  task bypass_stall(int max_gap, int first_start, int last_start, int min_len, int max_len);
    longint unsigned l    [$];
    int              set;
    int              runs;
    bring_up();
    set  = 0;
    runs = 0;
    for (int gap = 1; gap <= max_gap; gap++)
      for (int start = first_start; start <= last_start; start += 2)
        for (int len = min_len; len <= max_len; len++) begin
          l.delete();
          set_lines(0, set, 1, 2, l);
          set = (set + 1) % sets;
          env.agent[0].store(l[0]);
          wait_cycles(gap);
          env.agent[0].store(l[1]);
          wait_cycles(start);
          env.fwd_rx[0].hold = 1;
          env.rsp_rx[0].hold = 1;
          wait_cycles(len);
          env.fwd_rx[0].hold = 0;
          env.rsp_rx[0].hold = 0;
          wait_state(0, l[0], L2_M, 2000);
          wait_state(0, l[1], L2_M, 2000);
          env.agent[1].load(l[0]);
          wait_state(1, l[0], L2_S, 2000);
          runs++;
          if (errors != 0) break;
        end
    figure = $sformatf("%0d gap, stall start and length combinations", runs);
    finish(5000);
  endtask

  // DR-14: a PutM header and an owner Data header arrive in the same cycle
  task dr14_putm_and_owner_data_same_cycle();
    longint unsigned l       [$];
    longint unsigned x;
    longint unsigned y;
    int              same;
    longint unsigned put_at;
    longint unsigned data_at;
    bring_up();
    slice_lines(1, 64'h1_8000, 16, l);
    same = 0;
    for (int offset = 0; offset < 8; offset++) begin
      x = l[2*offset];
      y = l[2*offset+1];
      env.agent[0].store(x);
      env.agent[2].store(y);
      wait_state(0, x, L2_M, 2000);
      wait_state(2, y, L2_M, 2000);
      env.fwd_rx[0].hold = 1;
      env.agent[1].store(x);
      wait_cycles(40);
      env.fwd_rx[0].hold = 0;
      wait_cycles(offset);
      env.agent[2].evict(y);
      wait_state(1, x, L2_M, 2000);
      wait_state(2, y, L2_I, 2000);
      put_at  = env.req_mon[2].last_header;
      data_at = env.rsp_in_mon[0].last_header;
      if (put_at == data_at) same++;
    end
    if (same == 0) tb_error("no offset brought the PutM and the owner Data in one cycle");
    figure = $sformatf("PutM and owner Data headers taken in one cycle in %0d of 8 offsets", same);
    finish(5000);
  endtask

  // DR-17: every core at full load, no conforming agent may time out
  task dr17_full_load_no_timeout();
    longint unsigned pool[$];
    set_lines(0, 7, 1, 20, pool);
    slice_lines(0, 64'h5_0000, 16, pool);
    bring_up();
    env.backpressure(20);
    env.memory_latency(40, 160);
    watch_completion();
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 8;
      env.agent[a].max_gap = 0;
      env.agent[a].clean_ack = a % 2;
    end
    watch_trackers(NumCores * 8, NumCores, 0, 0);
    for (int a = 0; a < NumCores; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(400);
          joined++;
        end
      join_none
    end
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    finish(20000);
    check_no_errors("full load");
  endtask

  // ==========================================================================
  // Protocol and pipeline model counterexamples
  // ==========================================================================

  // a second Inv reaches an agent still in IS_D_I
  task model_isdi_second_inv();
    longint unsigned x[$];
    slice_lines(1, 64'h1_a000, 1, x);
    bring_up();
    env.agent[1].store(x[0]);
    wait_state(1, x[0], L2_M, 2000);
    env.agent[2].load(x[0]);
    wait_state(2, x[0], L2_S, 2000);
    env.agent[2].set(x[0], L2_I);

    env.rsp_rx[2].hold = 1;
    env.agent[1].store(x[0]);
    wait_cycles(1);
    env.agent[2].load(x[0]);
    wait_state(2, x[0], L2_IS_D_I, 2000);
    wait_state(1, x[0], L2_M, 2000);
    wait_state(1, x[0], L2_S, 2000);

    env.dma[0].burst(0, 0, x[0] << 6, 64, 1);
    wait_state(1, x[0], L2_I, 2000);
    env.dma[0].drain(3000);
    env.rsp_rx[2].hold = 0;
    wait_idle(2, 2000);
    if (env.agent[2].state(x[0]) != L2_I)
      tb_error($sformatf("agent 2 ended in %s", env.agent[2].state(x[0]).name()));
    check_no_errors("second Inv in IS_D_I");
    finish(5000);
  endtask

  // a woken op meets a victim chosen one cycle earlier
  task model_victim_replay();
    longint unsigned l  [$];
    longint unsigned z;
    longint unsigned l0;
    longint unsigned l1;
    bring_up();
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0003);
    wait_cycles(8);
    for (int a = 0; a < 3; a++) env.agent[a].part = 1;
    for (int offset = 0; offset <= 20; offset += 2) begin
      l.delete();
      set_lines(2, 60 + offset, 1, 3, l);
      z  = l[0];
      l0 = l[1];
      l1 = l[2];
      env.agent[0].store(z);
      env.agent[1].store(l0);
      wait_state(0, z, L2_M, 2000);
      wait_state(1, l0, L2_M, 2000);

      env.agent[0].hold_line[z] = 1;
      env.agent[2].store(z);
      wait_cycles(20);
      env.agent[2].hold_line[l0] = 1;
      env.agent[2].store(l0);
      env.agent[0].store(l0);
      wait_state(1, l0, L2_I, 2000);
      wait_cycles(offset);
      env.agent[1].store(l1);
      wait_cycles(100);
      env.agent[2].release_line(l0);
      env.agent[0].release_line(z);
      wait_idle(0, 4000);
      wait_idle(1, 4000);
      wait_idle(2, 4000);
      if (errors != 0) break;
    end
    check_no_errors("victim replay");
    finish(5000);
  endtask

  // an op parks behind a victim whose tracker has already retired
  task model_victim_stale_park();
    longint unsigned        l     [$];
    longint unsigned        z;
    longint unsigned        l0;
    longint unsigned        l1;
    logic            [31:0] value;
    bring_up();
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0003);
    wait_cycles(8);
    for (int a = 0; a < 2; a++) env.agent[a].part = 1;
    for (int gap = 0; gap <= 6; gap++) begin
      l.delete();
      set_lines(3, 90 + gap, 1, 3, l);
      z  = l[0];
      l0 = l[1];
      l1 = l[2];
      env.agent[0].store(z);
      env.agent[0].store(l1);
      wait_state(0, z, L2_M, 2000);
      wait_state(0, l1, L2_M, 2000);

      env.agent[0].hold_line[z] = 1;
      env.agent[1].store(z);
      wait_cycles(20);
      env.agent[1].store(l0);
      wait_cycles(gap);
      env.agent[1].store(l1);
      wait_state(1, l0, L2_M, 4000);
      wait_state(1, l1, L2_M, 4000);
      env.agent[0].release_line(z);
      wait_state(1, z, L2_M, 4000);
      wait_cycles(20);
      for (int s = 0; s < NumSlices; s++) begin
        read_reg(REG_SLICE_STATUS + 16'(4 * s), value);
        if (value[6:0] != 0)
          tb_error($sformatf("gap %0d: slice %0d still has %0d live trackers", gap, s, value[6:0]));
      end
      if (errors != 0) break;
    end
    check_no_errors("stale victim park");
    finish(5000);
  endtask
  // ==========================================================================
  // Test groups
  // ==========================================================================

  `include "eyd_tb_tests_containment.svh"
  `include "eyd_tb_tests_ecc.svh"
  `include "eyd_tb_tests_maint_regs.svh"
  `include "eyd_tb_tests_dma.svh"
  `include "eyd_tb_tests_duplicate.svh"
  `include "eyd_tb_tests_fence.svh"
  `include "eyd_tb_tests_release.svh"
  `include "eyd_tb_tests_fence_active.svh"
  `include "eyd_tb_tests_mix.svh"
  `include "eyd_tb_tests_review.svh"
  `include "eyd_tb_tests_timer.svh"
  `include "eyd_tb_tests_errlog.svh"
endclass
