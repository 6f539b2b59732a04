// ============================================================================
// eyd_tb_tests_maint_regs.svh : maintenance, registers and reset
// ============================================================================

  task run_maint_regs(output bit found);
    found = 1;
    case (name)
      "maint_flush_range":      maint_range(MNT_FLUSH);
      "maint_invalidate_range": maint_range(MNT_INVALIDATE);
      "maint_flush_all":        maint_whole(MNT_FLUSH);
      "maint_invalidate_all":   maint_whole(MNT_INVALIDATE);
      "maint_all_cycles":       maint_all_cycles();
      "maint_flush_all_installs":      maint_whole_installs(MNT_FLUSH);
      "maint_invalidate_all_installs": maint_whole_installs(MNT_INVALIDATE);
      "dir_read_compare":       dir_read_compare();
      "part_way_masks":         part_way_masks();
      "src_quota_parts":        src_quota_parts();
      "regs_reset_access":      regs_reset_access();
      "err_log_irq":            err_log_irq();
      "reset_all_traffic":      reset_all_traffic();
      default:                  found = 0;
    endcase
  endtask

  // ==========================================================================
  // Raw APB transfers
  // ==========================================================================

  // Strobes and protection chosen by the caller; waits counts access cycles
  // with pready low.
  task apb_raw(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
               logic [2:0] prot, output logic [31:0] rdata, output bit slverr, output int waits);
    virtual eyd_apb_if vif;
    vif = env.apb.vif;
    env.apb.lock.get(1);
    @(negedge vif.clk);
    vif.psel    = 1'b1;
    vif.penable = 1'b0;
    vif.pwrite  = write;
    vif.paddr   = addr;
    vif.pwdata  = wdata;
    vif.pstrb   = strb;
    vif.pprot   = prot;
    @(negedge vif.clk);
    vif.penable = 1'b1;
    waits = -1;
    do begin
      @(posedge vif.clk);
      waits++;
    end while (!vif.pready && waits < 64);
    rdata  = vif.prdata;
    slverr = vif.pslverr;
    @(negedge vif.clk);
    env.apb.idle();
    env.apb.lock.put(1);
  endtask

  // a transfer that must be refused with PSLVERR and leave the register as it was
  task expect_slverr(bit write, logic [ApbAddrW-1:0] addr, logic [31:0] wdata, logic [3:0] strb,
                     logic [2:0] prot, string what);
    logic [31:0] rdata;
    logic [31:0] prior;
    logic [31:0] latest;
    bit          slverr;
    int          waits;
    bit          readable;
    readable = addr[1:0] == 2'b00 && addr < 16'h0400 && register_mapped(addr);
    if (write && readable) apb_raw(1'b0, addr, '0, 4'h0, 3'b001, prior, slverr, waits);
    apb_raw(write, addr, wdata, strb, prot, rdata, slverr, waits);
    if (!slverr) tb_error($sformatf("%s at 0x%04h: no PSLVERR", what, addr));
    if (!write && rdata != 0)
      tb_error($sformatf("%s at 0x%04h: refused read returned 0x%08h", what, addr, rdata));
    if (write && readable) begin
      apb_raw(1'b0, addr, '0, 4'h0, 3'b001, latest, slverr, waits);
      if (latest != prior)
        tb_error($sformatf(
                 "%s at 0x%04h changed the register from 0x%08h to 0x%08h", what, addr, prior, latest
                 ));
    end
  endtask

  function automatic bit register_mapped(logic [ApbAddrW-1:0] addr);
    int a;
    a = int'(addr);
    if (a <= 'h08) return 1;
    if (a >= 'h20 && a < 'hC0) return 1;
    if (a == 'hC0 || a == 'hC4) return 1;
    if (a >= 'hD0 && a <= 'hD8) return 1;
    if (a == 'hE0 || a == 'hE4) return 1;
    if (a >= 'hF0 && a <= 'h114) return 1;
    if (a == 'h120 || a == 'h124) return 1;
    if (a >= 'h180 && a < 'h200) return 1;
    if (a >= 'h200 && a <= 'h234) return 1;
    if (a >= 'h280 && a < 'h300) return 1;
    if (a >= 'h300 && a < 'h310) return 1;
    return 0;
  endfunction

  task expect_reg(logic [ApbAddrW-1:0] addr, logic [31:0] want, string what);
    logic [31:0] value;
    read_reg(addr, value);
    if (value !== want)
      tb_error($sformatf("%s (0x%04h) reads 0x%08h, expected 0x%08h", what, addr, value, want));
  endtask

  // ==========================================================================
  // Maintenance commands
  // ==========================================================================

  // Starts a command after telling the model which lines it covers, waits for
  // DONE of every selected slice and checks that the model agrees.
  task maint_run(maint_op_e op, bit all, bit [3:0] slices, longint unsigned first_line,
                 longint unsigned last_line, longint unsigned limit, output longint unsigned took);
    logic            [31:0] value;
    longint unsigned        start;
    longint unsigned        first_addr;
    longint unsigned        last_addr;
    first_addr = first_line << 6;
    last_addr  = last_line << 6;
    write_reg(REG_MAINT_START_LO, first_addr[31:0]);
    write_reg(REG_MAINT_START_HI, 32'(first_addr[39:32]));
    write_reg(REG_MAINT_END_LO, last_addr[31:0]);
    write_reg(REG_MAINT_END_HI, 32'(last_addr[39:32]));
    if (eyd_ref_maint(int'(op), first_line, last_line, int'(all), int'(slices)) != 0)
      tb_error({"model maintenance: ", eyd_ref_error()});
    write_reg(REG_MAINT_CMD, {20'h0, slices, 3'b000, all, 1'b0, op});
    start = cycle;
    do read_reg(REG_MAINT_STATUS, value);
    while ((value[3:0] != 4'h0 || value[11:8] != slices) && cycle - start < limit);
    took = cycle - start;
    if (value[3:0] != 4'h0 || value[11:8] != slices) begin
      tb_error($sformatf(
               "%s on slices 0x%01h: MAINT_STATUS 0x%08h after %0d cycles", op.name(), slices, value,
               took));
      return;
    end
    wait_cycles(4);
    if (eyd_ref_maint_done() != 0) tb_error({"model at DONE: ", eyd_ref_error()});
    write_reg(REG_MAINT_STATUS, 32'(slices) << 8);
    read_reg(REG_MAINT_STATUS, value);
    if (value[11:8] != 4'h0) tb_error($sformatf("MAINT_STATUS.DONE 0x%01h after W1C", value[11:8]));
  endtask

  // ==========================================================================
  // Directory read
  // ==========================================================================

  longint unsigned dir_line [NumWays];
  logic     [31:0] dir_entry[NumWays];
  int              dir_state[NumWays];
  int              dir_rrip [NumWays];

  task dir_read(int slice, int set);
    logic            [31:0] value;
    logic            [31:0] tag_word;
    logic            [31:0] entry;
    int                     polls;
    write_reg(REG_DIR_READ_CTRL, (32'(slice) << 12) | 32'(set));
    polls = 0;
    do begin
      read_reg(REG_DIR_READ_STAT, value);
      polls++;
    end while ((value[0] || !value[1]) && polls < 4000);
    if (value[0] || !value[1]) begin
      tb_error($sformatf("directory read of slice %0d set %0d: DIR_READ_STAT 0x%08h", slice, set,
                         value));
      return;
    end
    for (int w = 0; w < NumWays; w++) begin
      read_reg(REG_DIR_READ_DATA + 16'(8 * w), tag_word);
      read_reg(REG_DIR_READ_DATA + 16'(8 * w + 4), entry);
      dir_entry[w] = entry;
      dir_state[w] = int'(entry[3:0]);
      dir_rrip[w]  = int'(entry[25:24]);
      dir_line[w]  = (longint'(tag_word[25:0]) << $clog2(sets)) | longint'(set);
      if (entry[31:26] != 0 || entry[23:22] != 0 || tag_word[31:26] != 0)
        tb_error($sformatf("directory way %0d reserved bits set: 0x%08h 0x%08h", w, tag_word, entry));
    end
    write_reg(REG_DIR_READ_STAT, 32'h2);
  endtask

  // Every way against the model, and every line the model holds in the set
  // against the ways. A transient way is allowed only where the caller says.
  task dir_compare(int slice, int set, int allow_transient_way = -1);
    logic [31:0] entry;
    bit [NumWays-1:0] valid;
    dir_read(slice, set);
    valid = '0;
    for (int w = 0; w < NumWays; w++) begin
      if (dir_state[w] == DIR_I) continue;
      valid[w] = 1'b1;
      if (slice_index(dir_line[w] << 6) != slice)
        tb_error($sformatf(
                 "slice %0d set %0d way %0d holds line 0x%010h of slice %0d",
                 slice,
                 set,
                 w,
                 dir_line[w] << 6,
                 slice_index(
                     dir_line[w] << 6
                 )
                 ));
      for (int v = 0; v < w; v++)
        if (valid[v] && dir_line[v] == dir_line[w])
          tb_error($sformatf("line 0x%010h in ways %0d and %0d", dir_line[w] << 6, v, w));
      if (dir_state[w] > DIR_M) begin
        if (w != allow_transient_way)
          tb_error($sformatf(
                   "slice %0d set %0d way %0d in transient state %0d at rest", slice, set, w,
                   dir_state[w]));
        continue;
      end
      entry = dir_entry[w];
      if (eyd_ref_dir_check(
              dir_line[w] << 6,
              1,
              dir_state[w],
              int'(entry[7:4]),
              int'(entry[19:8]),
              int'(entry[20]),
              int'(entry[21])
          ) != 0)
        tb_error($sformatf("slice %0d set %0d way %0d: %s", slice, set, w, eyd_ref_error()));
    end
    for (int k = 0; k < 64; k++) begin
      longint l;
      bit     seen;
      l = eyd_ref_set_line(slice, set, k);
      if (l < 0) break;
      seen = 0;
      for (int w = 0; w < NumWays; w++) if (valid[w] && dir_line[w] == longint'(l)) seen = 1;
      if (!seen && eyd_ref_dir_check(longint'(l) << 6, 0, 0, 0, 0, 0, 0) != 0)
        tb_error($sformatf("slice %0d set %0d: %s", slice, set, eyd_ref_error()));
    end
  endtask

  function automatic int dir_way_of(longint unsigned line);
    for (int w = 0; w < NumWays; w++) if (dir_state[w] != DIR_I && dir_line[w] == line) return w;
    return -1;
  endfunction

  function automatic int set_index(longint unsigned line);
    return int'(line % longint'(sets));
  endfunction

  // ==========================================================================
  // Lines in every stable state
  // ==========================================================================

  // Line k of the list is left in one of six states by agents 0 to 3:
  // E, S with two sharers, M, V dirty, V clean, or untouched.
  task prepare_states(longint unsigned lines[$]);
    foreach (lines[k]) begin
      int a;
      int b;
      a = k % 4;
      b = (k + 1) % 4;
      case (k % 6)
        0: env.agent[a].load(lines[k]);
        1: begin
          env.agent[a].load(lines[k]);
          wait_idle(a, 3000);
          env.agent[b].load(lines[k]);
        end
        2: env.agent[a].store(lines[k]);
        3: begin
          env.agent[a].store(lines[k]);
          wait_state(a, lines[k], L2_M, 3000);
          env.agent[a].evict(lines[k]);
        end
        4: begin
          env.agent[a].load(lines[k]);
          wait_state(a, lines[k], L2_E, 3000);
          env.agent[a].evict(lines[k]);
        end
        default: ;
      endcase
      wait_idle(a, 3000);
      wait_idle(b, 3000);
    end
  endtask

  // background traffic of agents 4 to 7 on their own lines
  task start_background(longint unsigned pool[$], bit stores, int ops);
    joined = 0;
    for (int a = 4; a < 8; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 3;
      if (!stores) begin
        env.agent[a].pct_load  = 70;
        env.agent[a].pct_store = 0;
        env.agent[a].pct_evict = 30;
      end
    end
    for (int a = 4; a < 8; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(ops);
          joined++;
        end
      join_none
    end
  endtask

  task stop_background();
    for (int a = 4; a < 8; a++) env.agent[a].stop = 1;
    while (joined != 4) @(negedge env.clk_vif.clk);
    for (int a = 4; a < 8; a++) begin
      env.agent[a].stop = 0;
      wait_idle(a, 5000);
    end
  endtask

  // After a flush memory holds the newest value, after an invalidate the
  // value it held before. Private copies are gone either way.
  task check_after_maint(maint_op_e op, longint unsigned lines[$], bit [511:0] prior[$],
                         bit [3:0] slices);
    foreach (lines[k]) begin
      bit     [511:0] seen;
      bit     [511:0] want;
      int             s;
      s = slice_index(lines[k] << 6);
      if (!slices[s]) continue;
      for (int a = 0; a < 4; a++)
        if (env.agent[a].state(lines[k]) != L2_I)
          tb_error($sformatf(
                   "%s left agent %0d with line 0x%010h in %s",
                   op.name(),
                   a,
                   lines[k] << 6,
                   env.agent[a].state(
                       lines[k]
                   ).name()
                   ));
      seen = env.mem[s].read_line(lines[k] << 6);
      want = op == MNT_FLUSH ? env.golden.current(lines[k]) : prior[k];
      if (seen != want)
        tb_error($sformatf(
                 "%s: memory of line 0x%010h (state case %0d) holds %h, expected %h",
                 op.name(),
                 lines[k] << 6,
                 k % 6,
                 seen,
                 want
                 ));
      // the discarded value is no longer one a read may return
      if (op == MNT_INVALIDATE) env.golden.wrote(lines[k], prior[k]);
    end
  endtask

  // ==========================================================================
  // maint_flush_range, maint_invalidate_range
  // ==========================================================================

  task maint_range(maint_op_e op);
    longint unsigned         lines     [$];
    longint unsigned         others    [$];
    bit              [511:0] prior    [$];
    longint unsigned         took;
    longint unsigned         first;
    longint unsigned         last;
    bit              [  3:0] slices    [2];

    first = 64'h10_0000 >> 6;
    last  = first + 47;
    for (longint unsigned l = first; l <= last; l++) lines.push_back(l);
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h30_0000 >> 6, 6, others);
    bring_up();
    watch_completion();
    env.backpressure(10);

    phase = "lines into every state";
    prepare_states(lines);
    foreach (lines[k]) prior.push_back(env.mem[slice_index(lines[k] << 6)].read_line(lines[k] << 6));

    // two commands over the same range, each on half of the slices
    slices = '{4'b0101, 4'b1010};
    phase = $sformatf("%s with traffic on other lines", op.name());
    start_background(others, 1, 100000);
    wait_cycles(200);
    for (int c = 0; c < 2; c++) begin
      maint_run(op, 1'b0, slices[c], first, last, 20000, took);
      tb_note($sformatf("%s of %0d lines on slices 0x%01h took %0d cycles", op.name(), lines.size(),
                        slices[c], took));
      if (c == 0)
        foreach (lines[k])
          if (!slices[0][slice_index(lines[k] << 6)] && k % 6 == 2 &&
              env.agent[k % 4].state(lines[k]) != L2_M)
            tb_error($sformatf(
                     "line 0x%010h of an unselected slice lost its M copy", lines[k] << 6));
      check_after_maint(op, lines, prior, slices[c]);
    end
    wait_cycles(300);
    stop_background();

    // the directory ends without any line of the range
    phase = "directory after the command";
    foreach (lines[k]) begin
      dir_compare(slice_index(lines[k] << 6), set_index(lines[k]));
      if (dir_way_of(lines[k]) >= 0)
        tb_error($sformatf("line 0x%010h still in way %0d after %s", lines[k] << 6,
                           dir_way_of(lines[k]), op.name()));
    end

    // agents read back what memory now holds
    phase = "read back";
    foreach (lines[k]) env.agent[k%4].load(lines[k]);
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    check_no_errors(op.name());
    finish(5000);
    figure = $sformatf("%0d lines in six states, two commands of %s", lines.size(), op.name());
  endtask

  // ==========================================================================
  // maint_flush_all, maint_invalidate_all
  // ==========================================================================

  // Background traffic only loads, because its lines are covered too and an
  // invalidate may meet them before or after a fill.
  task maint_whole(maint_op_e op);
    longint unsigned         lines [$];
    longint unsigned         others[$];
    bit              [511:0] prior[$];
    longint unsigned         took;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h18_0000 >> 6, 9, lines);
    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h38_0000 >> 6, 4, others);
    bring_up();
    watch_completion();
    env.backpressure(10);

    phase = "lines into every state";
    prepare_states(lines);
    foreach (lines[k]) prior.push_back(env.mem[slice_index(lines[k] << 6)].read_line(lines[k] << 6));

    phase = $sformatf("whole-cache %s with loads on other lines", op.name());
    start_background(others, 0, 100000);
    wait_cycles(200);
    maint_run(op, 1'b1, 4'hF, 0, 0, 64 * longint'(sets) * NumWays, took);
    check_after_maint(op, lines, prior, 4'hF);
    wait_cycles(300);
    stop_background();

    phase = "directory after the command";
    foreach (lines[k]) begin
      dir_compare(slice_index(lines[k] << 6), set_index(lines[k]));
      if (dir_way_of(lines[k]) >= 0)
        tb_error($sformatf("line 0x%010h still in way %0d after %s", lines[k] << 6,
                           dir_way_of(lines[k]), op.name()));
    end

    phase = "read back";
    foreach (lines[k]) env.agent[k%4].load(lines[k]);
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    check_no_errors(op.name());
    finish(5000);
    figure = $sformatf("whole-cache %s of %0d sets x %0d ways x 4 slices under loads: %0d cycles",
                       op.name(), sets, NumWays, took);
  endtask

  // ==========================================================================
  // maint_flush_all_installs, maint_invalidate_all_installs
  // ==========================================================================

  // Agents 4 to 7 keep installing lines in the sets that hold the prepared
  // lines while the whole-cache command walks them, so some sets gain lines
  // after the walk has read them. At DONE no prepared line may be left in
  // the directory or a private cache, and every set must agree with the
  // model. The flush runs with stores, the invalidate with loads only,
  // because an invalidate discards the data of a background store.
  task maint_whole_installs(maint_op_e op);
    longint unsigned         lines    [$];
    longint unsigned         pool     [$];
    bit              [511:0] prior    [$];
    int                      test_sets[4];
    longint unsigned         took;
    longint unsigned         done_before;
    longint unsigned         done_during;
    int                      written_back;

    written_back = 0;
    test_sets = '{3, sets / 4 + 5, sets / 2 + 7, sets - 2};
    for (int s = 0; s < NumSlices; s++) begin
      foreach (test_sets[k]) begin
        set_lines(s, test_sets[k], 64'h40 + 64'(16 * k), 6, lines);
        set_lines(s, test_sets[k], 64'h400 + 64'(64 * k), 20, pool);
      end
    end
    bring_up();
    watch_completion();
    env.backpressure(10);

    phase = "lines into every state";
    prepare_states(lines);
    foreach (lines[k]) prior.push_back(env.mem[slice_index(lines[k] << 6)].read_line(lines[k] << 6));

    phase = $sformatf("whole-cache %s with installs in the same sets", op.name());
    start_background(pool, op == MNT_FLUSH, 100000);
    for (int a = 4; a < 8; a++) env.agent[a].max_outstanding = 6;
    wait_cycles(300);
    done_before = 0;
    for (int a = 4; a < 8; a++) done_before += env.agent[a].completed;
    maint_run(op, 1'b1, 4'hF, 0, 0, 64 * longint'(sets) * NumWays, took);
    done_during = 0;
    for (int a = 4; a < 8; a++) done_during += env.agent[a].completed;
    done_during -= done_before;
    if (done_during == 0) tb_error("no background request completed during the command");

    // An install may evict a prepared line before the invalidate reaches it,
    // and that eviction writes a dirty line back, so memory may hold either
    // value after an invalidate.
    if (op == MNT_FLUSH) begin
      check_after_maint(op, lines, prior, 4'hF);
    end else begin
      foreach (lines[k]) begin
        bit [511:0] seen;
        for (int a = 0; a < 4; a++)
          if (env.agent[a].state(lines[k]) != L2_I)
            tb_error($sformatf("%s left agent %0d with line 0x%010h", op.name(), a,
                               lines[k] << 6));
        seen = env.mem[slice_index(lines[k] << 6)].read_line(lines[k] << 6);
        if (seen == prior[k]) begin
          env.golden.wrote(lines[k], prior[k]);
        end else if (seen == env.golden.current(lines[k])) begin
          written_back++;
        end else begin
          tb_error($sformatf("%s: memory of line 0x%010h (state case %0d) holds %h", op.name(),
                             lines[k] << 6, k % 6, seen));
        end
      end
    end
    wait_cycles(300);
    stop_background();

    phase = "directory after the command";
    for (int s = 0; s < NumSlices; s++) foreach (test_sets[k]) dir_compare(s, test_sets[k]);
    foreach (lines[k]) begin
      dir_read(slice_index(lines[k] << 6), set_index(lines[k]));
      if (dir_way_of(lines[k]) >= 0)
        tb_error($sformatf("line 0x%010h still in way %0d after %s", lines[k] << 6,
                           dir_way_of(lines[k]), op.name()));
    end

    phase = "read back";
    foreach (lines[k]) env.agent[k%4].load(lines[k]);
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    check_no_errors(op.name());
    finish(5000);
    figure = $sformatf(
        "whole-cache %s under installs in its sets: %0d cycles, %0d background requests done during it",
        op.name(), took, done_during);
    if (op == MNT_INVALIDATE)
      figure = {figure, $sformatf(", %0d prepared lines evicted dirty first", written_back)};
  endtask

  // ==========================================================================
  // maint_all_cycles
  // ==========================================================================

  // Whole-cache flush and invalidate of an idle block, from the command write
  // to DONE of all four slices, read by back-to-back polling (3 cycles).
  task maint_all_cycles();
    longint unsigned         lines [$];
    bit              [511:0] prior[$];
    longint unsigned         flush_cycles;
    longint unsigned         inval_cycles;

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h28_0000 >> 6, 6, lines);
    bring_up();
    prepare_states(lines);
    foreach (lines[k]) prior.push_back(env.mem[slice_index(lines[k] << 6)].read_line(lines[k] << 6));

    phase = "whole-cache flush";
    maint_run(MNT_FLUSH, 1'b1, 4'hF, 0, 0, 64 * longint'(sets) * NumWays, flush_cycles);
    check_after_maint(MNT_FLUSH, lines, prior, 4'hF);

    phase = "whole-cache invalidate";
    foreach (lines[k]) env.agent[k%4].load(lines[k]);
    for (int a = 0; a < 4; a++) wait_idle(a, 5000);
    maint_run(MNT_INVALIDATE, 1'b1, 4'hF, 0, 0, 64 * longint'(sets) * NumWays, inval_cycles);
    finish(5000);
    check_no_errors("whole-cache commands");
    figure = $sformatf(
        "whole-cache flush %0d cycles, invalidate %0d cycles, %0d sets x %0d ways per slice, 4 slices in parallel",
        flush_cycles,
        inval_cycles,
        sets,
        NumWays
    );
  endtask

  // ==========================================================================
  // dir_read_compare
  // ==========================================================================

  // Misses one at a time into an empty set fill ways 0, 1, 2 and so on, each
  // with RRIP 2, and a later GetS, GetM or DMA hit sets RRIP 0.
  task dir_read_compare();
    longint unsigned l      [$];
    int              rrip   [$];
    int              slice;
    int              set;
    logic     [31:0] value;

    slice = 2;
    set   = 77 % sets;
    set_lines(slice, set, 1, 12, l);
    bring_up();

    phase = "empty set";
    dir_compare(slice, set);
    for (int w = 0; w < NumWays; w++)
      if (dir_state[w] != DIR_I) tb_error($sformatf("way %0d of a swept set in state %0d", w,
                                                    dir_state[w]));

    phase = "one miss per way";
    // 0: E of agent 0
    env.agent[0].load(l[0]);
    wait_idle(0, 3000);
    rrip.push_back(2);
    // 1: M of agent 1
    env.agent[1].store(l[1]);
    wait_idle(1, 3000);
    rrip.push_back(2);
    // 2: S of agents 0 and 2, the second GetS hits
    env.agent[0].load(l[2]);
    wait_idle(0, 3000);
    env.agent[2].load(l[2]);
    wait_idle(2, 3000);
    rrip.push_back(0);
    // 3: V dirty, PutM leaves RRIP alone
    env.agent[3].store(l[3]);
    wait_state(3, l[3], L2_M, 3000);
    env.agent[3].evict(l[3]);
    wait_idle(3, 3000);
    rrip.push_back(2);
    // 4: V clean
    env.agent[3].load(l[4]);
    wait_state(3, l[4], L2_E, 3000);
    env.agent[3].evict(l[4]);
    wait_idle(3, 3000);
    rrip.push_back(2);
    // 5: full-line LLC-coherent DMA write miss
    env.dma[0].burst(1, 0, l[5] << 6, 64, 0);
    env.dma[0].drain(3000);
    rrip.push_back(2);
    // 6: DMA read miss, then a coherent DMA read hit
    env.dma[1].burst(0, 0, l[6] << 6, 64, 1);
    env.dma[1].drain(3000);
    env.dma[1].burst(0, 1, (l[6] << 6) + 16, 8, 1);
    env.dma[1].drain(3000);
    rrip.push_back(0);
    // 7: S of three agents
    for (int a = 4; a < 7; a++) begin
      env.agent[a].load(l[7]);
      wait_idle(a, 3000);
    end
    rrip.push_back(0);
    // 8: E of agent 7, then a GetM of agent 8 moves it
    env.agent[7].load(l[8]);
    wait_idle(7, 3000);
    env.agent[8].store(l[8]);
    wait_idle(8, 3000);
    rrip.push_back(0);
    dir_compare(slice, set);
    foreach (rrip[k]) begin
      if (dir_state[k] == DIR_I || dir_line[k] != l[k])
        tb_error($sformatf(
                 "way %0d holds line 0x%010h in state %0d, expected miss %0d (line 0x%010h)",
                 k,
                 dir_line[k] << 6,
                 dir_state[k],
                 k,
                 l[k] << 6
                 ));
      else if (dir_rrip[k] != rrip[k])
        tb_error($sformatf("way %0d RRIP %0d, expected %0d", k, dir_rrip[k], rrip[k]));
    end
    for (int w = rrip.size(); w < NumWays; w++)
      if (dir_state[w] != DIR_I) tb_error($sformatf("way %0d in state %0d, expected I", w,
                                                    dir_state[w]));

    // a GetM waiting for the owner's Data shows MD in the owner's way
    phase = "transient state";
    env.fwd_rx[1].hold = 1;
    env.agent[9].store(l[1]);
    wait_cycles(40);
    dir_compare(slice, set, 1);
    if (dir_state[1] != DIR_MD)
      tb_error($sformatf("way 1 in state %0d while its GetM waits for the owner, expected MD (%0d)",
                         dir_state[1], DIR_MD));
    env.fwd_rx[1].hold = 0;
    wait_idle(9, 3000);
    dir_compare(slice, set);

    // a second set of another slice, and the done interrupt cause
    phase = "other slices";
    for (int s = 0; s < NumSlices; s++) dir_compare(s, (set + 1) % sets);
    read_reg(REG_IRQ_STATUS, value);
    if (value[3]) tb_error("IRQ_STATUS.DIR_DONE set after DONE was cleared");
    check_no_errors("directory reads");
    finish(5000);
    figure = $sformatf("%0d ways of slice %0d set %0d against the model and the fill order",
                       rrip.size(), slice, set);
  endtask

  // ==========================================================================
  // part_way_masks
  // ==========================================================================

  longint unsigned part_pools[3][$];

  task check_partition_ways(int slice, int set, bit [15:0] masks[3], string when);
    dir_compare(slice, set);
    for (int w = 0; w < NumWays; w++) begin
      if (dir_state[w] == DIR_I) continue;
      for (int p = 0; p < 3; p++)
        foreach (part_pools[p][i])
          if (part_pools[p][i] == dir_line[w] && !masks[p][w])
            tb_error($sformatf(
                     "%s: line 0x%010h of partition %0d in way %0d, mask 0x%04h",
                     when,
                     dir_line[w] << 6,
                     p + 1,
                     w,
                     masks[p]
                     ));
    end
  endtask

  // Partitions 1 to 3 share one set with disjoint way masks. Loads only, so
  // every eviction is of a clean line.
  task part_way_masks();
    longint unsigned         all      [$];
    longint unsigned         fresh    [$];
    bit              [ 15:0] masks    [3];
    bit              [ 15:0] allowed  [3];
    int                      slice;
    int                      set;

    slice = 1;
    set   = 33 % sets;
    set_lines(slice, set, 1, 34, all);
    for (int k = 0; k < 30; k++) part_pools[k%3].push_back(all[k]);
    for (int k = 30; k < 34; k++) fresh.push_back(all[k]);
    masks = '{16'h000F, 16'h00F0, 16'hFF00};
    bring_up();
    watch_completion();
    for (int p = 0; p < 3; p++) write_reg(REG_PART_WAYS + 16'(4 * (p + 1)), 32'(masks[p]));
    wait_cycles(8);
    for (int a = 0; a < 6; a++) begin
      env.agent[a].part = 1 + a / 2;
      env.agent[a].pool = part_pools[a/2];
      env.agent[a].max_outstanding = 3;
      env.agent[a].pct_load = 70;
      env.agent[a].pct_store = 0;
      env.agent[a].pct_evict = 30;
    end

    phase  = "three partitions in one set";
    joined = 0;
    for (int a = 0; a < 6; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(200);
          joined++;
        end
      join_none
    end
    while (joined != 6) @(negedge env.clk_vif.clk);
    for (int a = 0; a < 6; a++) wait_idle(a, 5000);
    check_partition_ways(slice, set, masks, "first phase");

    // partition 1 moves to ways 8 to 11 while all three keep going
    phase  = "mask change in mid-traffic";
    joined = 0;
    for (int a = 0; a < 6; a++) begin
      automatic int k = a;
      fork
        begin
          env.agent[k].run_random(200);
          joined++;
        end
      join_none
    end
    wait_cycles(300);
    write_reg(REG_PART_WAYS + 16'(4 * 1), 32'h0F00);
    while (joined != 6) @(negedge env.clk_vif.clk);
    for (int a = 0; a < 6; a++) wait_idle(a, 5000);
    allowed = '{16'h0F0F, 16'h00F0, 16'hFF00};
    check_partition_ways(slice, set, allowed, "after the change");

    // lines first used after the change take only the new ways
    phase = "allocation after the change";
    foreach (fresh[i]) begin
      int w;
      env.agent[0].load(fresh[i]);
      wait_idle(0, 3000);
      dir_compare(slice, set);
      w = dir_way_of(fresh[i]);
      if (w < 0) tb_error($sformatf("line 0x%010h loaded after the change is not in the set",
                                    fresh[i] << 6));
      else if (w < 8 || w > 11)
        tb_error($sformatf("line 0x%010h allocated after the change in way %0d, mask 0x0F00",
                           fresh[i] << 6, w));
    end
    check_no_errors("partition masks");
    finish(5000);
    figure = "three partitions in one set, one mask changed in mid-traffic";
  endtask

  // ==========================================================================
  // src_quota_parts
  // ==========================================================================

  int quota_peak[NumSlices];
  bit quota_watch;

  task watch_reads();
    foreach (quota_peak[s]) quota_peak[s] = 0;
    while (quota_watch) begin
      @(negedge env.clk_vif.clk);
      foreach (quota_peak[s]) if (env.mem[s].reads_live > quota_peak[s]) quota_peak[s] = env.mem[s].reads_live;
    end
  endtask

  // peak reads in flight in slice 0 while agent 0 misses on n lines of it
  task quota_run(longint unsigned lines[$], output int peak);
    quota_watch = 1;
    fork
      watch_reads();
    join_none
    foreach (lines[k]) env.agent[0].load(lines[k]);
    wait_idle(0, 20000);
    quota_watch = 0;
    wait_cycles(2);
    peak = quota_peak[0];
    foreach (lines[k]) env.agent[0].evict(lines[k]);
    wait_idle(0, 5000);
  endtask

  task src_quota_parts();
    longint unsigned             l       [$];
    longint unsigned             batch   [$];
    longint unsigned             extra   [$];
    int                          quotas  [3];
    int                          want    [3];
    int                          peak;
    eyd_tb_msg                   m;
    mailbox #(eyd_tb_msg)        seen;
    logic                 [31:0] value;
    int                          dma_peak[2];
    string                       text;

    slice_lines(0, 64'h50_0000 >> 6, 24, l);
    slice_lines(3, 64'h58_0000 >> 6, 2, extra);
    bring_up();
    env.memory_latency(150, 150);
    env.agent[0].max_outstanding = 8;

    // quotas: the misses of one source in one slice never exceed them
    quotas = '{1, 3, 16};
    want   = '{1, 3, 8};
    text   = "";
    for (int q = 0; q < 3; q++) begin
      phase = $sformatf("quota %0d", quotas[q]);
      write_reg(REG_SRC_QUOTA, 32'(quotas[q]));
      expect_reg(REG_SRC_QUOTA, 32'(quotas[q]), "SRC_QUOTA[0]");
      wait_cycles(8);
      batch.delete();
      for (int k = 0; k < 8; k++) batch.push_back(l[8*q+k]);
      quota_run(batch, peak);
      text = {text, $sformatf(" quota %0d: %0d reads", quotas[q], peak)};
      if (peak != want[q])
        tb_error($sformatf("SRC_QUOTA[0] = %0d: %0d reads of agent 0 in flight in slice 0, expected %0d",
                           quotas[q], peak, want[q]));
    end

    // the DMA port's source has a quota too: 16 lines over four slices
    phase = "DMA quota";
    env.memory_latency(150, 150);
    for (int q = 0; q < 2; q++) begin
      write_reg(REG_SRC_QUOTA + 16'(4 * 12), q == 0 ? 32'd1 : 32'd16);
      wait_cycles(8);
      quota_watch = 1;
      fork
        watch_reads();
      join_none
      env.dma[0].burst(0, 0, 64'h60_0000 + 64'(q) * 64'h1000, 1024, 1);
      env.dma[0].drain(20000);
      quota_watch = 0;
      wait_cycles(2);
      dma_peak[q] = 0;
      foreach (quota_peak[s]) if (quota_peak[s] > dma_peak[q]) dma_peak[q] = quota_peak[s];
    end
    text = {text, $sformatf(", DMA port 0 quota 1: %0d, quota 16: %0d", dma_peak[0], dma_peak[1])};
    if (dma_peak[0] != 1)
      tb_error($sformatf("SRC_QUOTA[12] = 1: %0d DMA reads in flight in one slice", dma_peak[0]));
    if (dma_peak[1] <= 1)
      tb_error($sformatf("SRC_QUOTA[12] = 16: only %0d DMA read in flight per slice, so quota 1 showed nothing",
                         dma_peak[1]));

    // allowed partitions: agent 2 may name partition 2 only, DMA port 1 none
    phase = "allowed partitions";
    write_reg(REG_SRC_PARTS + 16'(4 * 2), 32'h04);
    void'(eyd_ref_config(CfgSrcParts, 2, 64'h04));
    write_reg(REG_SRC_PARTS + 16'(4 * 13), 32'h00);
    void'(eyd_ref_config(CfgSrcParts, 13, 64'h00));
    wait_cycles(8);
    seen = new();
    env.rsp_out_mon[2].out = seen;
    m = make_msg(OP_GETS, 2, 8'h31, extra[0] << 6);
    m.hdr.part = 3'd0;
    env.req_tx[2].send(m);
    wait_cycles(1000);
    if (seen.num() != 0) tb_error("GetS naming a partition outside SRC_PARTS was answered");
    env.rsp_out_mon[2].out = env.agent[2].rsp_box;
    env.agent[2].part = 2;
    env.agent[2].load(extra[1]);
    wait_state(2, extra[1], L2_E, 3000);
    env.dma[1].expect_errors = 1;
    env.dma[1].burst(0, 0, extra[0] << 6, 64, 1);
    env.dma[1].drain(3000);
    read_count(ERR_PARTITION, peak);
    if (peak != 2) tb_error($sformatf("ERR_COUNT[PARTITION] reads %0d, expected 2", peak));
    read_reg(REG_ERR_FIRST_INFO, value);
    if (!value[31] || value[4:0] != ERR_PARTITION || !value[12] || value[11:8] != 2)
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h, expected ERR_PARTITION of source 2", value));
    read_reg(REG_ERR_FIRST_SYND, value);
    if (value != 0) tb_error($sformatf("ERR_FIRST_SYND 0x%08h, expected partition 0", value));
    finish(5000);
    figure = {"peak reads in flight per slice:", text};
  endtask

  // ==========================================================================
  // regs_reset_access
  // ==========================================================================

  task regs_reset_access();
    logic [31:0] value;
    logic [31:0] rdata;
    bit          slverr;
    int          waits;
    int          unmapped;
    longint unsigned took;
    logic [15:0] outside[4];
    logic [15:0] ro[12];
    int          bad[3];
    int          ops[4];

    // reset values while the sweep runs, with an access in the first cycle
    phase = "first cycle after reset";
    env.start();
    reset_request = 1'b1;
    repeat (10) @(negedge env.clk_vif.clk);
    reset_request = 1'b0;
    do @(posedge env.clk_vif.clk); while (!env.clk_vif.rst_n);
    apb_raw(1'b0, REG_STATUS, '0, 4'h0, 3'b001, value, slverr, waits);
    if (waits != 0 || slverr)
      tb_error($sformatf("STATUS read in the first cycle after reset: %0d wait states, PSLVERR %0d",
                         waits, slverr));
    if (value != 32'h0000_000F) tb_error($sformatf("STATUS reads 0x%08h during the sweep", value));
    for (int s = 0; s < NumSlices; s++)
      expect_reg(REG_SLICE_STATUS + 16'(4 * s), 32'h0100_0000, $sformatf("SLICE_STATUS[%0d] in the sweep", s));
    env.wait_sweep(2 * sets + 100);
    if (sweep_violations != 0)
      tb_error($sformatf("%0d port checks failed in reset and sweep, first: %s", sweep_violations,
                         first_sweep_violation));

    phase = "reset values";
    expect_reg(REG_ID, 32'h4559_4401, "ID");
    expect_reg(REG_CONFIG, sets == SetsLayout ? 32'h0C44_1008 : 32'h0C44_100B, "CONFIG");
    expect_reg(REG_STATUS, 32'h0000_0010, "STATUS after the sweep");
    for (int p = 0; p < NumPartitions; p++)
      expect_reg(REG_PART_WAYS + 16'(4 * p), 32'h0000_FFFF, $sformatf("PART_WAYS[%0d]", p));
    for (int n = 0; n < NumSources; n++) begin
      expect_reg(REG_SRC_PARTS + 16'(4 * n), 32'h0000_00FF, $sformatf("SRC_PARTS[%0d]", n));
      expect_reg(REG_SRC_QUOTA + 16'(4 * n), 32'd16, $sformatf("SRC_QUOTA[%0d]", n));
    end
    expect_reg(REG_FWD_TIMEOUT, 32'd1024, "FWD_TIMEOUT");
    expect_reg(REG_EGRESS_TIMEOUT, 32'd512, "EGRESS_TIMEOUT");
    expect_reg(REG_FENCE, 32'h0, "FENCE");
    expect_reg(REG_FENCE_SET, 32'h0, "FENCE_SET");
    expect_reg(REG_FENCE_RELEASE, 32'h0, "FENCE_RELEASE");
    expect_reg(REG_SCRUB_CTRL, 32'h0100_0000, "SCRUB_CTRL");
    expect_reg(REG_SCRUB_STATUS, 32'h0, "SCRUB_STATUS");
    for (int s = 0; s < NumSlices; s++) begin
      expect_reg(REG_SCRUB_COUNT + 16'(4 * s), 32'h0, $sformatf("SCRUB_COUNT[%0d]", s));
      expect_reg(REG_SLICE_STATUS + 16'(4 * s), 32'h0, $sformatf("SLICE_STATUS[%0d] idle", s));
    end
    expect_reg(REG_MAINT_CMD, 32'h0, "MAINT_CMD");
    expect_reg(REG_MAINT_START_LO, 32'h0, "MAINT_START_LO");
    expect_reg(REG_MAINT_START_HI, 32'h0, "MAINT_START_HI");
    expect_reg(REG_MAINT_END_LO, 32'h0, "MAINT_END_LO");
    expect_reg(REG_MAINT_END_HI, 32'h0, "MAINT_END_HI");
    expect_reg(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS");
    expect_reg(REG_DIR_READ_CTRL, 32'h0, "DIR_READ_CTRL");
    expect_reg(REG_DIR_READ_STAT, 32'h0, "DIR_READ_STAT");
    for (int w = 0; w < 32; w++)
      expect_reg(REG_DIR_READ_DATA + 16'(4 * w), 32'h0, $sformatf("DIR_READ_DATA word %0d", w));
    expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS");
    expect_reg(REG_ERR_MASK, 32'h0000_0A00, "ERR_MASK");
    expect_reg(REG_ERR_FIRST_INFO, 32'h0, "ERR_FIRST_INFO");
    expect_reg(REG_ERR_FIRST_ALO, 32'h0, "ERR_FIRST_ALO");
    expect_reg(REG_ERR_FIRST_AHI, 32'h0, "ERR_FIRST_AHI");
    expect_reg(REG_ERR_FIRST_SYND, 32'h0, "ERR_FIRST_SYND");
    expect_reg(REG_ERR_LOG_STATUS, 32'h0, "ERR_LOG_STATUS");
    expect_reg(REG_ERR_LOG_POP, 32'h0, "ERR_LOG_POP");
    expect_reg(REG_ERR_LOG_INFO, 32'h0, "ERR_LOG_INFO");
    expect_reg(REG_ERR_LOG_ALO, 32'h0, "ERR_LOG_ALO");
    expect_reg(REG_ERR_LOG_AHI, 32'h0, "ERR_LOG_AHI");
    expect_reg(REG_ERR_LOG_SYND, 32'h0, "ERR_LOG_SYND");
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    expect_reg(REG_IRQ_ENABLE, 32'h1, "IRQ_ENABLE");
    for (int c = 0; c < 32; c++)
      expect_reg(REG_ERR_COUNT + 16'(4 * c), 32'h0, $sformatf("ERR_COUNT[%0d]", c));

    // every transfer completes without a wait state from now on
    phase = "zero wait states";
    apb_raw(1'b0, REG_ID, '0, 4'h0, 3'b000, value, slverr, waits);
    if (waits != 0 || slverr || value != 32'h4559_4401)
      tb_error($sformatf("unprivileged ID read: 0x%08h, %0d waits, PSLVERR %0d", value, waits, slverr));

    // writable fields read back, reserved bits read zero
    phase = "read back";
    write_reg(REG_PART_WAYS + 16'(4 * 3), 32'hFFFF_5A5A);
    expect_reg(REG_PART_WAYS + 16'(4 * 3), 32'h0000_5A5A, "PART_WAYS[3]");
    write_reg(REG_PART_WAYS + 16'(4 * 3), 32'h0000_FFFF);
    write_reg(REG_SRC_PARTS + 16'(4 * 7), 32'hFFFF_FF55);
    expect_reg(REG_SRC_PARTS + 16'(4 * 7), 32'h0000_0055, "SRC_PARTS[7]");
    write_reg(REG_SRC_PARTS + 16'(4 * 7), 32'h0000_00FF);
    write_reg(REG_SRC_QUOTA + 16'(4 * 9), 32'd60);
    expect_reg(REG_SRC_QUOTA + 16'(4 * 9), 32'd60, "SRC_QUOTA[9] at 60");
    write_reg(REG_SRC_QUOTA + 16'(4 * 9), 32'hFFFF_FF81);
    expect_reg(REG_SRC_QUOTA + 16'(4 * 9), 32'd1, "SRC_QUOTA[9] with reserved bits");
    write_reg(REG_SRC_QUOTA + 16'(4 * 9), 32'd16);
    write_reg(REG_FWD_TIMEOUT, 32'h1234_ABCD);
    expect_reg(REG_FWD_TIMEOUT, 32'h0000_ABCD, "FWD_TIMEOUT");
    write_reg(REG_FWD_TIMEOUT, 32'd1024);
    write_reg(REG_EGRESS_TIMEOUT, 32'hFFFF_0007);
    expect_reg(REG_EGRESS_TIMEOUT, 32'h0000_0007, "EGRESS_TIMEOUT");
    write_reg(REG_EGRESS_TIMEOUT, 32'd512);
    write_reg(REG_SCRUB_CTRL, 32'h0040_FFFE);
    expect_reg(REG_SCRUB_CTRL, 32'h0040_0000, "SCRUB_CTRL");
    write_reg(REG_SCRUB_CTRL, 32'h0100_0000);
    write_reg(REG_MAINT_START_LO, 32'hDEAD_BEEF);
    expect_reg(REG_MAINT_START_LO, 32'hDEAD_BEEF, "MAINT_START_LO");
    write_reg(REG_MAINT_START_HI, 32'hFFFF_FFAB);
    expect_reg(REG_MAINT_START_HI, 32'h0000_00AB, "MAINT_START_HI");
    write_reg(REG_MAINT_END_LO, 32'h1234_5678);
    expect_reg(REG_MAINT_END_LO, 32'h1234_5678, "MAINT_END_LO");
    write_reg(REG_MAINT_END_HI, 32'h0000_0001);
    expect_reg(REG_MAINT_END_HI, 32'h0000_0001, "MAINT_END_HI");
    write_reg(REG_ERR_MASK, 32'hFFFF_FFFF);
    expect_reg(REG_ERR_MASK, 32'h0001_7FFF, "ERR_MASK with 15 and 17 read-only");
    write_reg(REG_ERR_MASK, 32'h0000_0A00);
    write_reg(REG_IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(REG_IRQ_ENABLE, 32'h0000_000F, "IRQ_ENABLE");
    write_reg(REG_IRQ_ENABLE, 32'h1);
    write_reg(REG_ERR_COUNT + 16'(4 * 20), 32'hFFFF_FFFF);
    expect_reg(REG_ERR_COUNT + 16'(4 * 20), 32'h0, "ERR_COUNT[20], reserved");

    // a range that ends below its start completes at once
    write_reg(REG_MAINT_START_HI, 32'h0);
    write_reg(REG_MAINT_START_LO, 32'h0000_1000);
    write_reg(REG_MAINT_END_HI, 32'h0);
    write_reg(REG_MAINT_END_LO, 32'h0000_0000);
    write_reg(REG_MAINT_CMD, 32'h0000_0301);
    wait_cycles(20);
    expect_reg(REG_MAINT_CMD, 32'h0000_0301, "MAINT_CMD");
    expect_reg(REG_MAINT_STATUS, 32'h0000_0300, "MAINT_STATUS after an empty range");
    write_reg(REG_MAINT_STATUS, 32'h0000_0F00);
    expect_reg(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after W1C");
    write_reg(REG_DIR_READ_CTRL, 32'h0000_3000 | 32'(sets - 1));
    wait_cycles(100);
    expect_reg(REG_DIR_READ_CTRL, 32'h0000_3000 | 32'(sets - 1), "DIR_READ_CTRL");
    expect_reg(REG_DIR_READ_STAT, 32'h2, "DIR_READ_STAT after a read");
    write_reg(REG_DIR_READ_STAT, 32'h2);
    expect_reg(REG_DIR_READ_STAT, 32'h0, "DIR_READ_STAT after W1C");

    // PSLVERR: misaligned, unmapped, read-only, strobes, protection, refused values
    phase = "transfer errors";
    for (int b = 1; b < 4; b++) begin
      expect_slverr(1'b0, 16'(b), '0, 4'h0, 3'b001, "misaligned read");
      expect_slverr(1'b1, REG_PART_WAYS + 16'(b), 32'h1, 4'hF, 3'b001, "misaligned write");
    end
    unmapped = 0;
    for (int a = 0; a < 'h400; a += 4)
      if (!register_mapped(16'(a))) begin
        unmapped++;
        expect_slverr(1'b0, 16'(a), '0, 4'h0, 3'b001, "unmapped read");
        expect_slverr(1'b1, 16'(a), 32'hFFFF_FFFF, 4'hF, 3'b001, "unmapped write");
      end
    outside = '{16'h0400, 16'h1000, 16'h8000, 16'hFFFC};
    for (int i = 0; i < 4; i++) begin
      expect_slverr(1'b0, outside[i], '0, 4'h0, 3'b001, "read outside the map");
      expect_slverr(1'b1, outside[i], 32'h1, 4'hF, 3'b001, "write outside the map");
    end
    ro = '{REG_ID, REG_CONFIG, REG_STATUS, REG_SCRUB_STATUS, REG_ERR_FIRST_ALO,
           REG_ERR_FIRST_AHI, REG_ERR_FIRST_SYND, REG_ERR_LOG_INFO, REG_ERR_LOG_ALO,
           REG_ERR_LOG_AHI, REG_ERR_LOG_SYND, REG_IRQ_STATUS};
    for (int i = 0; i < 12; i++) begin
      expect_slverr(1'b1, ro[i], 32'hFFFF_FFFF, 4'hF, 3'b001, "write to a read-only register");
    end
    for (int s = 0; s < NumSlices; s++) begin
      expect_slverr(1'b1, REG_SCRUB_COUNT + 16'(4 * s), 32'h1, 4'hF, 3'b001, "write to SCRUB_COUNT");
      expect_slverr(1'b1, REG_SLICE_STATUS + 16'(4 * s), 32'h1, 4'hF, 3'b001,
                    "write to SLICE_STATUS");
    end
    expect_slverr(1'b1, REG_DIR_READ_DATA + 16'h14, 32'h1, 4'hF, 3'b001, "write to DIR_READ_DATA");
    expect_slverr(1'b1, REG_PART_WAYS + 16'h8, 32'h0000_1234, 4'h3, 3'b001, "write with PSTRB 0x3");
    expect_slverr(1'b1, REG_FWD_TIMEOUT, 32'd77, 4'h0, 3'b001, "write with PSTRB 0");
    expect_slverr(1'b1, REG_PART_WAYS + 16'h8, 32'h0000_1234, 4'hF, 3'b000, "unprivileged write");
    expect_slverr(1'b1, REG_ERR_MASK, 32'h0, 4'hF, 3'b110, "unprivileged write");
    expect_slverr(1'b1, REG_PART_WAYS + 16'h8, 32'h0, 4'hF, 3'b001, "PART_WAYS = 0");
    expect_slverr(1'b1, REG_PART_WAYS + 16'h8, 32'hFFFF_0000, 4'hF, 3'b001, "PART_WAYS = 0 in its field");
    bad = '{0, 61, 127};
    for (int i = 0; i < 3; i++) begin
      expect_slverr(1'b1, REG_SRC_QUOTA + 16'h4, 32'(bad[i]), 4'hF, 3'b001,
                    $sformatf("SRC_QUOTA = %0d", bad[i]));
    end
    expect_slverr(1'b1, REG_FWD_TIMEOUT, 32'h0, 4'hF, 3'b001, "FWD_TIMEOUT = 0");
    expect_slverr(1'b1, REG_EGRESS_TIMEOUT, 32'hFFFF_0000, 4'hF, 3'b001, "EGRESS_TIMEOUT = 0");
    ops = '{2, 3, 4, 7};
    for (int i = 0; i < 4; i++) begin
      expect_slverr(1'b1, REG_MAINT_CMD, 32'h0000_0F00 | 32'(ops[i]), 4'hF, 3'b001,
                    $sformatf("MAINT_CMD with OP %0d", ops[i]));
    end
    expect_slverr(1'b1, REG_MAINT_CMD, 32'h0000_0010, 4'hF, 3'b001, "MAINT_CMD with SLICES 0");
    expect_reg(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after refused commands");

    // commands refused while one runs, and a directory read held behind it
    phase = "busy refusals";
    write_reg(REG_MAINT_CMD, 32'h0000_0F10);
    read_reg(REG_MAINT_STATUS, value);
    if (value[3:0] != 4'hF) tb_error($sformatf("MAINT_STATUS 0x%08h just after a whole-cache flush", value));
    write_reg(REG_DIR_READ_CTRL, 32'h0000_1005);
    expect_slverr(1'b1, REG_MAINT_CMD, 32'h0000_0F01, 4'hF, 3'b001, "MAINT_CMD while busy");
    expect_slverr(1'b1, REG_DIR_READ_CTRL, 32'h0000_2006, 4'hF, 3'b001, "DIR_READ_CTRL while busy");
    took = cycle;
    do read_reg(REG_MAINT_STATUS, value);
    while (value[3:0] != 0 && cycle - took < 64 * longint'(sets) * NumWays);
    if (value != 32'h0000_0F00) tb_error($sformatf("MAINT_STATUS 0x%08h after the flush", value));
    took = cycle;
    do read_reg(REG_DIR_READ_STAT, value);
    while (value[0] && cycle - took < 4000);
    if (value != 32'h2) tb_error($sformatf("DIR_READ_STAT 0x%08h after the held read", value));
    expect_reg(REG_DIR_READ_CTRL, 32'h0000_1005, "DIR_READ_CTRL of the held read");
    write_reg(REG_MAINT_STATUS, 32'h0000_0F00);
    write_reg(REG_DIR_READ_STAT, 32'h2);

    check_no_errors("register accesses");
    figure = $sformatf("reset values of every register, %0d unmapped words refused", unmapped);
  endtask

  // ==========================================================================
  // err_log_irq
  // ==========================================================================

  // one bad request of a known class from agent a; returns its address
  task bad_request(int kind, int a, longint unsigned line);
    eyd_tb_msg m;
    m = make_msg(OP_GETS, a, 8'h40 + kind, line << 6);
    case (kind)
      0: m.corrupt_beat = 0;
      1: m.hdr.reserved_31 = 1'b1;
      default: m.hdr.source = SourceW'((a + 1) % NumAgents);
    endcase
    env.req_tx[a].send(m);
    wait_cycles(30);
  endtask

  // irq follows IRQ_STATUS and IRQ_ENABLE one cycle late
  task check_irq(bit want, string when);
    logic [31:0] status;
    logic [31:0] enable;
    read_reg(REG_IRQ_STATUS, status);
    read_reg(REG_IRQ_ENABLE, enable);
    if ((|(status & enable)) != want)
      tb_error($sformatf("%s: IRQ_STATUS 0x%01h IRQ_ENABLE 0x%01h", when, status[3:0], enable[3:0]));
    if (irq_level !== want) tb_error($sformatf("%s: irq is %b", when, irq_level));
  endtask

  // a write that changes irq: unchanged at the edge ending the access, changed one edge later
  task write_irq(logic [ApbAddrW-1:0] addr, logic [31:0] data, bit want, string what);
    bit prior;
    prior = irq_level;
    write_reg(addr, data);
    if (want != prior && irq_level !== prior)
      tb_error($sformatf("%s: irq changed in the cycle of the write, not registered", what));
    @(negedge env.clk_vif.clk);
    if (irq_level !== want) tb_error($sformatf("%s: irq %b one cycle after the write", what, irq_level));
  endtask

  task err_log_irq();
    longint unsigned             l      [$];
    logic                 [31:0] value;
    logic                 [31:0] info;
    int                          kinds  [$];
    int                          count  [3];
    int                          classes[3];
    int                          agents [3];
    int                          got;
    int                          polls;

    slice_lines(1, 64'h70_0000 >> 6, 24, l);
    bring_up();
    classes = '{ERR_PARITY, ERR_FORMAT, ERR_SOURCE};
    agents  = '{3, 4, 5};
    count   = '{0, 0, 0};
    check_irq(0, "after reset");

    // first event: status, counter, capture, log, interrupt
    phase = "first event";
    bad_request(2, 5, l[0]);
    kinds.push_back(2);
    count[2]++;
    expect_reg(REG_ERR_STATUS, 32'h1 << ERR_SOURCE, "ERR_STATUS after one source error");
    expect_reg(REG_ERR_COUNT + 16'(4 * ERR_SOURCE), 32'd1, "ERR_COUNT[SOURCE]");
    read_reg(REG_ERR_FIRST_INFO, info);
    if (!info[31] || info[4:0] != ERR_SOURCE)
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h, expected ERR_SOURCE", info));
    expect_reg(REG_ERR_FIRST_ALO, 32'(l[0] << 6), "ERR_FIRST_ALO");
    expect_reg(REG_ERR_FIRST_AHI, 32'((l[0] << 6) >> 32), "ERR_FIRST_AHI");
    expect_reg(REG_ERR_FIRST_SYND, 32'((5 + 1) % NumAgents), "ERR_FIRST_SYND of ERR_SOURCE");
    expect_reg(REG_ERR_LOG_STATUS, 32'd1, "ERR_LOG_STATUS");
    read_reg(REG_ERR_LOG_INFO, value);
    if (value != info) tb_error($sformatf("ERR_LOG_INFO 0x%08h, first capture 0x%08h", value, info));
    check_irq(1, "source error, class unmasked");

    // mask, unmask, clear and disable the error cause
    phase = "interrupt control";
    write_irq(REG_ERR_MASK, 32'h0000_0A00 | (32'h1 << ERR_SOURCE), 0, "masking the class");
    check_irq(0, "class masked");
    read_reg(REG_ERR_STATUS, value);
    if (!value[ERR_SOURCE]) tb_error("the mask cleared ERR_STATUS");
    write_irq(REG_ERR_MASK, 32'h0000_0A00, 1, "unmasking the class");
    write_irq(REG_IRQ_ENABLE, 32'h0, 0, "disabling the cause");
    write_irq(REG_IRQ_ENABLE, 32'h1, 1, "enabling the cause");
    write_irq(REG_ERR_STATUS, 32'h1 << ERR_SOURCE, 0, "clearing ERR_STATUS");
    check_irq(0, "status cleared");
    expect_reg(REG_ERR_COUNT + 16'(4 * ERR_SOURCE), 32'd1, "ERR_COUNT after the status clear");

    // later events keep the first capture, until it is re-armed
    phase = "capture and log order";
    bad_request(0, 3, l[1]);
    kinds.push_back(0);
    count[0]++;
    bad_request(1, 4, l[2]);
    kinds.push_back(1);
    count[1]++;
    read_reg(REG_ERR_FIRST_INFO, value);
    if (value != info) tb_error($sformatf("ERR_FIRST_INFO changed to 0x%08h while VALID", value));
    expect_reg(REG_ERR_FIRST_ALO, 32'(l[0] << 6), "ERR_FIRST_ALO while VALID");
    write_reg(REG_ERR_FIRST_INFO, 32'h8000_0000);
    expect_reg(REG_ERR_FIRST_INFO, 32'h0, "ERR_FIRST_INFO re-armed");
    expect_reg(REG_ERR_FIRST_ALO, 32'h0, "ERR_FIRST_ALO re-armed");
    bad_request(1, 4, l[3]);
    kinds.push_back(1);
    count[1]++;
    read_reg(REG_ERR_FIRST_INFO, value);
    if (!value[31] || value[4:0] != ERR_FORMAT || !value[12] || value[11:8] != 4)
      tb_error($sformatf("ERR_FIRST_INFO 0x%08h after re-arm, expected ERR_FORMAT of source 4", value));
    expect_reg(REG_ERR_FIRST_ALO, 32'(l[3] << 6), "ERR_FIRST_ALO after re-arm");
    expect_reg(REG_ERR_FIRST_SYND, 32'h0300 | OP_GETS, "ERR_FIRST_SYND of a reserved bit");
    check_irq(1, "new events");

    // fill the FIFO past 16 and drop the rest
    phase = "log overflow";
    for (int k = 4; k < 20; k++) begin
      bad_request(k % 3, agents[k%3], l[k]);
      kinds.push_back(k % 3);
      count[k%3]++;
    end
    expect_reg(REG_ERR_LOG_STATUS, 32'h0000_0110, "ERR_LOG_STATUS after 20 events");
    for (int c = 0; c < 3; c++)
      expect_reg(REG_ERR_COUNT + 16'(4 * classes[c]), 32'(count[c]),
                 $sformatf("ERR_COUNT[%0d]", classes[c]));
    got = 0;
    for (int k = 0; k < 16; k++) begin
      logic [31:0] alo;
      logic [31:0] synd;
      read_reg(REG_ERR_LOG_INFO, value);
      read_reg(REG_ERR_LOG_ALO, alo);
      read_reg(REG_ERR_LOG_SYND, synd);
      if (!value[31] || value[4:0] != classes[kinds[k]] || (kinds[k] != 0 && alo != 32'(l[k] << 6)))
        tb_error($sformatf(
                 "log record %0d: INFO 0x%08h ALO 0x%08h, expected class %0d address 0x%08h",
                 k,
                 value,
                 alo,
                 classes[kinds[k]],
                 32'(l[k] << 6)
                 ));
      else got++;
      if (kinds[k] == 0 && (synd[15:8] != 0 || $countones(synd[7:0]) != 1))
        tb_error($sformatf("parity record %0d syndrome 0x%04h, expected header beat, one group", k,
                           synd[15:0]));
      write_reg(REG_ERR_LOG_POP, 32'h1);
      expect_reg(REG_ERR_LOG_STATUS, 32'h0000_0100 | 32'(15 - k), "ERR_LOG_STATUS after a pop");
    end
    expect_reg(REG_ERR_LOG_INFO, 32'h0, "ERR_LOG_INFO of the empty FIFO");
    expect_reg(REG_ERR_LOG_SYND, 32'h0, "ERR_LOG_SYND of the empty FIFO");
    write_reg(REG_ERR_LOG_POP, 32'h1);
    expect_reg(REG_ERR_LOG_STATUS, 32'h0000_0100, "pop of an empty FIFO");
    write_reg(REG_ERR_LOG_STATUS, 32'h0000_0100);
    expect_reg(REG_ERR_LOG_STATUS, 32'h0, "ERR_LOG_STATUS after W1C of OVERFLOW");

    // counters clear on any write
    write_reg(REG_ERR_COUNT + 16'(4 * ERR_PARITY), 32'h0);
    expect_reg(REG_ERR_COUNT + 16'(4 * ERR_PARITY), 32'h0, "ERR_COUNT[PARITY] after WC");
    expect_reg(REG_ERR_COUNT + 16'(4 * ERR_FORMAT), 32'(count[1]), "ERR_COUNT[FORMAT] untouched");
    write_irq(REG_ERR_STATUS, 32'h3_FFFF, 0, "clearing every class");

    // the other causes: maintenance, directory read and release done
    phase = "other interrupt causes";
    write_reg(REG_IRQ_ENABLE, 32'hE);
    write_reg(REG_MAINT_START_LO, 32'h0000_1000);
    write_reg(REG_MAINT_END_LO, 32'h0);
    write_reg(REG_MAINT_CMD, 32'h0000_0200);
    wait_cycles(20);
    check_irq(1, "maintenance done");
    write_irq(REG_MAINT_STATUS, 32'h0000_0F00, 0, "clearing MAINT_STATUS.DONE");
    write_reg(REG_DIR_READ_CTRL, 32'h0000_0003);
    wait_cycles(200);
    check_irq(1, "directory read done");
    write_irq(REG_DIR_READ_STAT, 32'h2, 0, "clearing DIR_READ_STAT.DONE");
    write_reg(REG_FENCE_SET, 32'h1 << 11);
    set_model_fences(16'h1 << 11);
    env.golden.fence(11);
    wait_cycles(8);
    write_reg(REG_FENCE_RELEASE, 32'h1 << 11);
    polls = 0;
    do begin
      read_reg(REG_FENCE_RELEASE, value);
      polls++;
    end while (value[11] && polls < 40 * sets * NumWays);
    env.golden.fenced[11] = 0;
    read_reg(REG_FENCE, value);
    if (value[11] || !value[16+11]) tb_error($sformatf("FENCE 0x%08h after the release of agent 11", value));
    set_model_fences(16'h0);
    check_irq(1, "release done");
    write_irq(REG_FENCE, 32'h1 << (16 + 11), 0, "clearing FENCE.RELEASED");
    write_reg(REG_IRQ_ENABLE, 32'h1);
    expect_reg(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS at the end");
    finish(3000);
    figure = $sformatf("%0d events, %0d log records checked in order", kinds.size(), got);
  endtask

  // ==========================================================================
  // reset_all_traffic
  // ==========================================================================

  // DMA bursts on ports 0 and 1 until dma_stop
  task dma_traffic(int port, longint unsigned first_byte, int span);
    while (!dma_stop) begin
      longint unsigned addr;
      int              len;
      while (env.dma[port].outstanding() >= 4 && !dma_stop) @(negedge env.clk_vif.clk);
      if (dma_stop) break;
      addr = first_byte + longint'($urandom_range(span - 1));
      len  = 1 + $urandom_range(200);
      env.dma[port].burst($urandom_range(1), $urandom_range(3), addr, len, port == 0);
      wait_cycles($urandom_range(30));
    end
  endtask

  task reset_all_traffic();
    longint unsigned             pool        [$];
    logic                 [31:0] value;
    bit                          slverr;
    int                          waits;
    longint unsigned             released;
    int                          open_at     [2];
    int                          busy_before [2];

    for (int s = 0; s < NumSlices; s++) slice_lines(s, 64'h40_0000 >> 6, 8, pool);
    bring_up();
    watch_completion();
    env.backpressure(15);
    for (int a = 0; a < NumCores; a++) begin
      env.agent[a].pool = pool;
      env.agent[a].max_outstanding = 4;
    end

    for (int round = 0; round < 2; round++) begin
      // every kind of work at once: agents, DMA, a whole-cache flush, scrubbing
      phase = $sformatf("traffic round %0d", round);
      write_reg(REG_SCRUB_CTRL, 32'h0010_0001);
      write_reg(REG_PART_WAYS + 16'(4 * 5), 32'h00FF);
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
      dma_stop = 0;
      fork
        dma_traffic(0, 64'h48_0000, 4096);
        dma_traffic(1, 64'h4C_0000, 4096);
      join_none
      wait_cycles(600 + $urandom_range(400));
      if (eyd_ref_maint(int'(MNT_FLUSH), 0, 0, 1, 15) != 0)
        tb_error({"model maintenance: ", eyd_ref_error()});
      write_reg(REG_MAINT_CMD, 32'h0000_0F10);
      wait_cycles(100 + $urandom_range(300 * round));
      read_reg(REG_MAINT_STATUS, value);
      busy_before[round] = int'(value[3:0]);
      read_reg(REG_SCRUB_STATUS, value);
      if (value[3:0] != 4'hF) tb_error($sformatf("SCRUB_STATUS 0x%08h before the reset", value));
      if (busy_before[round] == 0) tb_error("maintenance not running when the reset came");
      if (env.dma[0].outstanding() == 0 && env.dma[1].outstanding() == 0)
        tb_error("no DMA burst in flight when the reset came");

      // reset, then an APB access and agent and DMA requests in the first cycle
      phase = $sformatf("reset in round %0d", round);
      foreach (env.agent[a]) env.agent[a].stop = 1;
      dma_stop = 1;
      sweep_violations = 0;
      env.reset_block(5);

      // data lost with the reset no longer binds, memory is the truth again
      foreach (pool[i]) begin
        env.golden.unchecked.delete(pool[i]);
        env.golden.wrote(pool[i], env.mem[slice_index(pool[i] << 6)].read_line(pool[i] << 6));
      end
      do @(posedge env.clk_vif.clk); while (!env.clk_vif.rst_n);
      released = cycle;
      env.agent[0].load(pool[1]);
      env.agent[1].store(pool[6]);
      env.dma[2].burst(1, 0, 64'h4E_0000, 96, 1);
      apb_raw(1'b0, REG_SCRUB_CTRL, '0, 4'h0, 3'b001, value, slverr, waits);
      if (waits != 0 || slverr)
        tb_error($sformatf("APB read in the first cycle after reset: %0d waits, PSLVERR %0d", waits,
                           slverr));
      if (value != 32'h0100_0000) tb_error($sformatf("SCRUB_CTRL 0x%08h after reset", value));
      expect_reg(REG_MAINT_STATUS, 32'h0, "MAINT_STATUS after reset");
      expect_reg(REG_PART_WAYS + 16'(4 * 5), 32'h0000_FFFF, "PART_WAYS[5] after reset");
      expect_reg(REG_SCRUB_STATUS, 32'h0, "SCRUB_STATUS after reset");
      expect_reg(REG_ERR_STATUS, 32'h0, "ERR_STATUS after reset");

      // the requests offered since reset are taken in the cycle the ports open
      phase = $sformatf("tag sweep after reset in round %0d", round);
      env.wait_sweep(2 * sets + 100);
      wait_state(0, pool[1], L2_E, 3000);
      env.dma[2].drain(3000);
      if (env.req_mon[0].last_header != first_open_cycle ||
          env.req_mon[1].last_header != first_open_cycle ||
          env.dma_req_mon[2].last_header != first_open_cycle)
        tb_error($sformatf(
                 "requests waiting since reset taken in cycles %0d, %0d and %0d, ports opened in %0d",
                 env.req_mon[0].last_header,
                 env.req_mon[1].last_header,
                 env.dma_req_mon[2].last_header,
                 first_open_cycle
                 ));
      open_at[round] = int'(first_open_cycle - released);
      if (sweep_violations != 0)
        tb_error($sformatf("%0d port checks failed in reset and sweep, first: %s", sweep_violations,
                           first_sweep_violation));

      // and an access in the first cycle after the sweep was seen done
      env.agent[2].store(pool[11]);
      env.dma[3].burst(0, 1, 64'h4F_0000, 64, 0);
      phase = $sformatf("agents stopping in round %0d", round);
      while (joined != NumCores) @(negedge env.clk_vif.clk);
      foreach (env.agent[a]) env.agent[a].stop = 0;
      env.dma[3].drain(3000);
      for (int a = 0; a < NumCores; a++) wait_idle(a, 3000);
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
    dma_stop = 0;
    fork
      dma_traffic(0, 64'h48_0000, 4096);
    join_none
    while (joined != NumCores) @(negedge env.clk_vif.clk);
    dma_stop = 1;
    finish(20000);
    figure = $sformatf("ports opened %0d and %0d cycles after reset, maintenance busy 0x%01h and 0x%01h at reset",
                       open_at[0], open_at[1], busy_before[0], busy_before[1]);
  endtask
