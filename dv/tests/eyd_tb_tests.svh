// ============================================================================
// eyd_tb_tests.svh : top-level tests of eyd_llc
// ============================================================================

class eyd_tb_tests;
  string     name;
  int        seed;
  eyd_tb_env env;
  string     figure;   // measured result printed before the verdict
  string     known;    // measured value that misses its target
  bit        dma_stop;
  // Flags shared with forked processes live in the object. A forked process
  // here did not see later writes to a task local that it only reads.
  int        joined;
  longint unsigned stream_stop;

  function new(string name, int seed);
    this.name = name;
    this.seed = seed;
    figure = "";
    known = "";
    env = new();
    if ($test$plusargs("SB_VERBOSE")) env.sb.verbose = 1;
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
    err_class_e  cls;
    read_reg(REG_ERR_STATUS, status);
    read_reg(REG_ERR_FIRST_INFO, info);
    read_reg(REG_ERR_FIRST_ALO, alo);
    read_reg(REG_ERR_FIRST_AHI, ahi);
    cls = err_class_e'(info[4:0]);
    tb_note($sformatf("block error log: ERR_STATUS 0x%08h, first %s%s%s address 0x%02h%08h",
                      status, info[31] ? cls.name() : "none",
                      info[12] ? $sformatf(" source %0d", info[11:8]) : "",
                      info[18] ? $sformatf(" slice %0d", info[17:16]) : "", ahi[7:0], alo));
  endtask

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
    while (env.agent[agent_id].state(line) != st && waited < limit) begin
      @(negedge env.clk_vif.clk);
      waited++;
    end
    if (env.agent[agent_id].state(line) != st)
      tb_error($sformatf("agent %0d line 0x%010h in %s, expected %s after %0d cycles", agent_id,
                         line << 6, env.agent[agent_id].state(line).name(), st.name(), limit));
  endtask

  task write_reg(logic [ApbAddrW-1:0] addr, logic [31:0] value);
    env.apb.write(addr, value);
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
      "smoke_reset":                 smoke_reset();
      "mesi_random":                 mesi_random();
      "dma_modes":                   dma_modes();
      "reset_mid_traffic":           reset_mid_traffic();
      "putm_races_fwd_getm":         putm_races_fwd_getm();
      "evict_m_with_putm_in_flight": evict_m_with_putm_in_flight();
      "miss_all_ways_transient":     miss_all_ways_transient();
      "dr05_write_slverr_reread":    dr05_write_slverr_reread();
      "dr07_inv_overtakes_data":     dr07_inv_overtakes_data();
      "dr08_dirty_victim_reread":    dr08_dirty_victim_reread();
      "dr09_masked_dma_to_m":        dr09_masked_dma_to_m();
      "dr15_duplicate_request":      dr15_duplicate_request();
      "dr16_forbidden_partition":    dr16_forbidden_partition();
      "perf_hit_latency":            perf_hit_latency();
      "perf_hit_throughput":         perf_hit_throughput();
      "perf_stream_miss":            perf_stream(0);
      "perf_stream_warm":            perf_stream(1);
      default: tb_error($sformatf("unknown test %s", name));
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
    logic [31:0]     value;
    longint unsigned released;
    longint unsigned last_busy;
    longint unsigned x;
    longint unsigned lines[$];
    int              polls;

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
          tb_error($sformatf("STATUS.READY %0d cycles after reset, sweep of %0d sets",
                             cycle - released, sets));
        if (value[4] && (first_open_cycle == 0 || first_open_cycle > cycle))
          tb_error("STATUS.READY read as 1 before the ports opened");
        if (!value[4]) begin
          last_busy = cycle;
          if (value[3:0] == 4'h0) tb_error("STATUS shows no sweep and no READY");
          if (first_open_cycle != 0)
            tb_error($sformatf("a port took a beat in cycle %0d while STATUS.READY was 0",
                               first_open_cycle));
        end
      end while (!value[4] && polls < 4 * sets);
      if (!value[4]) tb_error("STATUS.READY never set");
      if (value[3:0] != 4'h0) tb_error($sformatf("STATUS.SWEEP 0x%01h with READY set", value[3:0]));

      // the waiting request goes in as soon as the ports open, and completes
      wait_state(0, x, L2_E, 2000);
      if (first_open_cycle == 0 || first_open_cycle < last_busy)
        tb_error($sformatf("first beat accepted in cycle %0d, STATUS busy until %0d",
                           first_open_cycle, last_busy));
      if (first_open_cycle > released + longint'(sets) + 32)
        tb_error($sformatf("ports opened %0d cycles after reset, limit %0d",
                           first_open_cycle - released, sets + 32));
      tb_note($sformatf("round %0d: sweep busy until %0d cycles after reset, first beat at %0d",
                        round, last_busy - released, first_open_cycle - released));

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
    longint unsigned pool[$];
    longint unsigned ops;

    // slice 0 only: 20 lines in set 3 force evictions, 16 more spread out
    set_lines(0, 3, 1, 20, pool);
    slice_lines(0, 64'h4_0000, 16, pool);
    bring_up();
    env.backpressure(20);
    env.memory_latency(40, 160);
    ops = 300 + $urandom_range(200);
    joined = 0;
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 1 + $urandom_range(5);
      env.agent[a].clean_ack = $urandom_range(1);
    end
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
      case ($urandom_range(3))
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

    // coherent DMA against agents holding the same lines, all slices
    phase = "coherent DMA";
    base = 64'h20_0000 >> 6;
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
          env.agent[k].run_random(150);
          joined++;
        end
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        begin
          dma_random_bursts(k, 25, base << 6, 48 * 64, 1);
          joined++;
        end
      join_none
    end
    while (joined != 4 + NumDmaPorts) @(negedge env.clk_vif.clk);
    env.drain(20000);

    // software-flushed DMA: agents flush the range, DMA works in the LLC,
    // agents keep working elsewhere meanwhile
    phase = "flush for LLC-coherent DMA";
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
          env.agent[k].run_random(100);
          joined++;
        end
      join_none
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      automatic int k = p;
      fork
        begin
          dma_random_bursts(k, 25, base << 6, 48 * 64, 0);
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
    figure = $sformatf("%0d DMA bursts, %0d DMA lines read, %0d model checks",
                       env.dma[0].bursts_done + env.dma[1].bursts_done + env.dma[2].bursts_done +
                       env.dma[3].bursts_done,
                       env.dma[0].lines_read + env.dma[1].lines_read + env.dma[2].lines_read +
                       env.dma[3].lines_read, env.sb.calls);
  endtask

  // ==========================================================================
  // reset_mid_traffic
  // ==========================================================================

  task reset_mid_traffic();
    longint unsigned pool[$];
    logic [31:0]     value;

    slice_lines(0, 64'h8000, 12, pool);
    slice_lines(2, 64'h8000, 12, pool);
    bring_up();
    env.backpressure(20);
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 4;
    end

    for (int round = 0; round < 2; round++) begin
      phase = $sformatf("traffic round %0d", round);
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

    phase = "traffic after the resets";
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
    for (int k = 0; k < 16; k++) env.agent[k % 8].load(l[k]);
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
    env.mem[0].force_write_err = 1;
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
      tb_error($sformatf("agent 1 kept the line in %s after acking an Inv during IS_D",
                         env.agent[1].state(l[0]).name()));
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
      tb_error($sformatf("core 0 kept the line in %s after a coherent DMA write",
                         env.agent[0].state(l[0]).name()));
    env.agent[1].load(l[0]);
    wait_idle(1, 2000);
    env.dma[1].burst(0, 1, l[0] << 6, 64, 1);
    finish(5000);
  endtask

  // DR-15: a second live request of one agent to one line gets an error response
  task dr15_duplicate_request();
    longint unsigned l[$];
    eyd_tb_msg       m;
    mailbox #(eyd_tb_msg) seen;
    int              got_data;
    int              got_err;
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
    got_err = 0;
    for (int waited = 0; waited < 3000 && got_data + got_err < 2; waited++) begin
      @(negedge env.clk_vif.clk);
      while (seen.try_get(m)) begin
        if (m.hdr.opcode == OP_DATA_RSP && m.hdr.tid == 8'h11) got_data++;
        else if (m.hdr.opcode == OP_ERR_RSP && m.hdr.tid == 8'h12) got_err++;
        else tb_error($sformatf("agent 4 got %s", m.show()));
      end
    end
    if (got_data != 1 || got_err != 1)
      tb_error($sformatf("duplicate GetS: %0d data and %0d error responses, expected 1 and 1",
                         got_data, got_err));
    // the test owns agent 4's line, so give it back before the final check
    m = make_msg(OP_PUTS, 4, 8'h13, l[0] << 6);
    env.fwd_mon[4].out = seen;
    env.req_tx[4].send(m);
    wait_cycles(300);
    env.final_check();
  endtask

  // DR-16: a request naming a partition its source may not use is dropped and logged
  task dr16_forbidden_partition();
    longint unsigned l[$];
    logic [31:0]     value;
    eyd_tb_msg       m;
    mailbox #(eyd_tb_msg) seen;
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
    longint unsigned l[$];
    longint unsigned lat_best;
    longint unsigned lat_worst;
    eyd_tb_msg       m;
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
    figure = $sformatf("first data beat %0d cycles after the request header (worst of %0d hits, best %0d), target 12",
                       lat_worst, l.size(), lat_best);
    if (lat_worst > 12) known = $sformatf("GetS hit latency %0d cycles exceeds 12", lat_worst);
    finish(3000);
  endtask

  // random GetS hits from eight agents on lines every agent shares
  task perf_hit_throughput();
    longint unsigned l[$];
    longint unsigned start_lines;
    longint unsigned start_cycle;
    int              window;
    real             rate;
    slice_lines(0, 64'h9_0000, 64, l);
    bring_up();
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
    phase = "hit throughput";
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
    figure = $sformatf("%0.3f lines per cycle in slice 0 over %0d cycles, target 0.45", rate,
                       window);
    if (rate < 0.45) known = $sformatf("GetS hit throughput %0.3f lines per cycle below 0.45", rate);
    finish(20000);
  endtask

  // streaming GetS misses on distinct lines of slice 0, 80-cycle memory
  task perf_stream(bit warm);
    longint unsigned next_line[NumCores];
    longint unsigned held[NumCores][$];
    longint unsigned start_lines;
    longint unsigned start_cycle;
    int              capacity;
    int              window;
    real             rate;

    bring_up();
    env.memory_latency(80, 80);
    capacity = 48;
    window = 3000;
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
    figure = $sformatf("%0.3f lines per cycle in slice 0 over %0d cycles (%s private caches), target 0.4",
                       rate, window, warm ? "warm" : "cold");
    if (rate < 0.4) known = $sformatf("streaming miss throughput %0.3f lines per cycle below 0.4", rate);
    finish(20000);
  endtask
endclass
