// ============================================================================
// maint_tb.sv : maintenance sequencer walks against a directory model
// ============================================================================

module maint_tb;

  import eyd_pkg::*;

  localparam int unsigned Sets = 16;
  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam logic [SliceW-1:0] SliceId = 2'd2;
  localparam int unsigned Watchdog = 200000;
  localparam logic [OpcodeW-1:0] OpHome = 8'h00;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  cfg_t                       cfg;
  logic                       mnt_valid;
  logic                       mnt_ready;
  maint_op_e                  mnt_op;
  logic                       mnt_all;
  logic       [LineAddrW-1:0] mnt_start;
  logic       [LineAddrW-1:0] mnt_end;
  logic       [NumAgents-1:0] mnt_agents;
  logic       [     SetW-1:0] mnt_set;
  logic                       mnt_done;
  logic                       op_done;
  logic                       op_retry;
  logic                       scrub_read;
  logic                       dir_valid;
  logic       [     WayW-1:0] dir_way;
  dir_entry_t                 dir_entry;
  logic                       sw_dir_valid;
  logic                       recall_valid;
  logic       [     SetW-1:0] recall_set;
  logic                       recall_ready;
  logic       [NumAgents-1:0] names_agent;
  logic                       drained;
  logic       [         31:0] scrub_count;

  eyd_chan_if #(
      .T(op_t)
  ) op_ch (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_maint #(
      .Sets   (Sets),
      .SliceId(SliceId)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .mnt_valid   (mnt_valid),
      .mnt_ready   (mnt_ready),
      .mnt_op      (mnt_op),
      .mnt_all     (mnt_all),
      .mnt_start   (mnt_start),
      .mnt_end     (mnt_end),
      .mnt_agents  (mnt_agents),
      .mnt_set     (mnt_set),
      .mnt_done    (mnt_done),
      .op_o        (op_ch),
      .op_done     (op_done),
      .op_retry    (op_retry),
      .scrub_read  (scrub_read),
      .dir_valid   (dir_valid),
      .dir_way     (dir_way),
      .dir_entry   (dir_entry),
      .sw_dir_valid(sw_dir_valid),
      .recall_valid(recall_valid),
      .recall_set  (recall_set),
      .recall_ready(recall_ready),
      .names_agent (names_agent),
      .drained     (drained),
      .scrub_count (scrub_count)
  );

  // ==========================================================================
  // Directory model and pipeline stand-in
  // ==========================================================================

  dir_entry_t  model     [Sets] [NumWays];
  op_t         done_ops  [   $];
  int unsigned scrub_reads;
  int unsigned retry_pct;
  int unsigned sw_beats;
  string       test_name;
  int unsigned failures;
  int unsigned cycles;

  function automatic logic [LineAddrW-1:0] line_of(logic [TagW-1:0] tag, int unsigned set);
    return (LineAddrW'(tag) << SetIdxW) | LineAddrW'(set);
  endfunction

  task automatic fail(string what);
    failures++;
    $display("check failed: %s", what);
  endtask

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED %s: watchdog after %0d cycles", test_name, cycles);
      $finish;
    end
  end

  // The stand-in takes an op, answers it a few cycles later at "stage P" and
  // streams the directory of the set after a directory read. One scrub in
  // four finds its line changed since the scan and reads nothing.
  initial begin
    op_ch.ready = 1'b0;
    op_done     = 1'b0;
    op_retry    = 1'b0;
    scrub_read  = 1'b0;
    dir_valid   = 1'b0;
    dir_way     = '0;
    dir_entry   = '0;
    forever begin
      op_t op;
      @(negedge clk);
      op_ch.ready = ($urandom_range(0, 99) < 70);
      @(posedge clk);
      if (rst_n && op_ch.valid && op_ch.ready) begin
        op = op_ch.msg;
        @(negedge clk);
        op_ch.ready = 1'b0;
        repeat ($urandom_range(1, 5)) @(negedge clk);
        if (!(op.kind == OPK_MAINT && op.maint_op == MNT_DIR_READ) && $urandom_range(
                0, 99
            ) < retry_pct) begin
          op_retry = 1'b1;
          @(negedge clk);
          op_retry = 1'b0;
        end else begin
          op_done    = 1'b1;
          scrub_read = (op.kind == OPK_SCRUB) && ($urandom_range(0, 3) != 0);
          if (scrub_read) scrub_reads++;
          done_ops.push_back(op);
          @(negedge clk);
          op_done    = 1'b0;
          scrub_read = 1'b0;
          if (op.kind == OPK_MAINT && op.maint_op == MNT_DIR_READ) begin
            for (int w = 0; w < NumWays; w++) begin
              dir_valid = 1'b1;
              dir_way   = WayW'(w);
              dir_entry = model[op.line[SetIdxW-1:0]][w];
              @(negedge clk);
            end
            dir_valid = 1'b0;
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) sw_beats <= 0;
    else if (sw_dir_valid) sw_beats <= sw_beats + 1;
  end

  // ==========================================================================
  // Command driver
  // ==========================================================================

  task automatic run_cmd(maint_op_e op, logic all, logic [LineAddrW-1:0] start,
                         logic [LineAddrW-1:0] last, logic [NumAgents-1:0] agents,
                         int unsigned set);
    int unsigned waited;
    @(negedge clk);
    mnt_valid  = 1'b1;
    mnt_op     = op;
    mnt_all    = all;
    mnt_start  = start;
    mnt_end    = last;
    mnt_agents = agents;
    mnt_set    = SetW'(set);
    do @(posedge clk); while (!mnt_ready);
    @(negedge clk);
    mnt_valid = 1'b0;
    waited = 0;
    while (!mnt_done) begin
      @(posedge clk);
      waited++;
      if (waited > 100000) begin
        fail("command never finished");
        break;
      end
    end
    @(negedge clk);
  endtask

  function automatic bit same_op(op_t got, op_kind_e kind, maint_op_e mop,
                                 logic [LineAddrW-1:0] line);
    if (got.kind != kind || got.line != line || got.opcode != OpHome) return 0;
    if (kind == OPK_MAINT && got.maint_op != mop) return 0;
    return 1;
  endfunction

  task automatic expect_ops(string what, op_t want[$]);
    $display("%s: %0d ops expected, %0d completed", what, want.size(), done_ops.size());
    if (done_ops.size() != want.size()) begin
      fail($sformatf("%s: %0d ops, expected %0d", what, done_ops.size(), want.size()));
    end
    for (int i = 0; i < want.size() && i < done_ops.size(); i++) begin
      if (!same_op(done_ops[i], want[i].kind, want[i].maint_op, want[i].line)) begin
        fail($sformatf(
             "%s: op %0d is %s/%s line %h, expected %s/%s line %h",
             what,
             i,
             done_ops[i].kind.name(),
             done_ops[i].maint_op.name(),
             done_ops[i].line,
             want[i].kind.name(),
             want[i].maint_op.name(),
             want[i].line
             ));
        break;
      end
    end
  endtask

  function automatic op_t mk(op_kind_e kind, maint_op_e mop, logic [LineAddrW-1:0] line);
    op_t o;
    o          = '0;
    o.kind     = kind;
    o.maint_op = mop;
    o.line     = line;
    return o;
  endfunction

  // ==========================================================================
  // Walks
  // ==========================================================================

  task automatic test_range();
    op_t want[$];
    logic [LineAddrW-1:0] first;
    int unsigned done_cycle;
    int unsigned drained_cycle;
    first = 34'h0_0010_0000;
    for (int i = 0; i < 64; i++) begin
      logic [LineAddrW-1:0] line;
      line = first + LineAddrW'(i);
      if (slice_of({line, LineOffW'(0)}) == SliceId) want.push_back(mk(OPK_MAINT, MNT_FLUSH, line));
    end
    done_ops.delete();
    retry_pct = 20;
    fork
      begin
        drained = 1'b0;
        repeat (400) @(posedge clk);
        drained_cycle = cycles;
        drained = 1'b1;
      end
      begin
        run_cmd(MNT_FLUSH, 1'b0, first, first + 63, '0, 0);
        done_cycle = cycles;
      end
    join
    expect_ops("range flush", want);
    if (done_cycle < drained_cycle) fail("range flush finished before the writebacks drained");

    done_ops.delete();
    run_cmd(MNT_INVALIDATE, 1'b0, first + 10, first, '0, 0);
    want.delete();
    expect_ops("empty range", want);
  endtask

  task automatic test_whole();
    op_t want[$];
    for (int s = 0; s < Sets; s++) begin
      want.push_back(mk(OPK_MAINT, MNT_DIR_READ, LineAddrW'(s)));
      for (int w = 0; w < NumWays; w++) begin
        if (model[s][w].state != DIR_I) begin
          want.push_back(mk(OPK_MAINT, MNT_INVALIDATE, line_of(model[s][w].tag, s)));
        end
      end
    end
    done_ops.delete();
    retry_pct = 10;
    run_cmd(MNT_INVALIDATE, 1'b1, '0, '0, '0, 0);
    expect_ops("whole invalidate", want);
  endtask

  task automatic test_release();
    op_t want[$];
    logic [NumAgents-1:0] agents;
    agents = NumAgents'(1) << 3;
    for (int s = 0; s < Sets; s++) begin
      want.push_back(mk(OPK_MAINT, MNT_DIR_READ, LineAddrW'(s)));
      for (int w = 0; w < NumWays; w++) begin
        dir_entry_t e;
        e = model[s][w];
        if ((e.sharers & agents) != '0
            || ((e.state inside {DIR_E, DIR_M}) && e.owner == AgentW'(3))) begin
          want.push_back(mk(OPK_MAINT, MNT_RELEASE, line_of(e.tag, s)));
        end
      end
    end
    done_ops.delete();
    retry_pct = 0;
    fork
      begin
        names_agent = agents;
        repeat (300) @(posedge clk);
        if (done_ops.size() != 0) fail("release sweep started while a tracker named the agent");
        names_agent = '0;
      end
      run_cmd(MNT_RELEASE, 1'b0, '0, '0, agents, 0);
    join
    expect_ops("release sweep", want);
    foreach (done_ops[i]) begin
      if (done_ops[i].maint_op == MNT_RELEASE && done_ops[i].rsp.missing != agents)
        fail($sformatf("release op %0d names agents %h, expected %h", i, done_ops[i].rsp.missing,
                       agents));
    end
  endtask

  task automatic test_dir_read();
    op_t want[$];
    int unsigned beats_before;
    want.push_back(mk(OPK_MAINT, MNT_DIR_READ, LineAddrW'(5)));
    done_ops.delete();
    beats_before = sw_beats;
    run_cmd(MNT_DIR_READ, 1'b0, '0, '0, '0, 5);
    expect_ops("directory read", want);
    if (sw_beats - beats_before != NumWays) begin
      fail($sformatf("directory read gave %0d beats to software", sw_beats - beats_before));
    end
    if (sw_beats != NumWays) fail("scans of other walks reached software");
  endtask

  task automatic test_loss_clear();
    op_t want[$];
    for (int s = 0; s < Sets; s++) want.push_back(mk(OPK_MAINT, MNT_LOSS_CLEAR, LineAddrW'(s)));
    done_ops.delete();
    retry_pct = 0;
    run_cmd(MNT_LOSS_CLEAR, 1'b1, '0, '0, '0, 0);
    expect_ops("loss clear", want);
  endtask

  task automatic test_recall();
    int unsigned recalls;
    int unsigned steps;
    logic [LineAddrW-1:0] recall_line;
    recall_line = (LineAddrW'({TagW{1'b1}}) << SetIdxW) | LineAddrW'(7);
    done_ops.delete();
    retry_pct = 10;
    fork
      run_cmd(MNT_FLUSH, 1'b1, '0, '0, '0, 0);
      begin
        repeat (50) @(posedge clk);
        for (int k = 0; k < 2; k++) begin
          @(negedge clk);
          recall_valid = 1'b1;
          recall_set   = SetW'(7);
          @(posedge clk);
          if (!recall_ready) fail("recall queue refused a request");
          @(negedge clk);
          recall_valid = 1'b0;
        end
      end
    join
    recalls = 0;
    steps   = 0;
    foreach (done_ops[i]) begin
      if (done_ops[i].kind == OPK_MAINT && done_ops[i].maint_op == MNT_RECALL_WAY) begin
        if (done_ops[i].line != recall_line) fail("recall step names the wrong set");
        if (done_ops[i].way != WayW'(steps)) fail("recall steps out of way order");
        if (recalls != 0) fail("recall step after the broadcast");
        steps++;
      end
      if (done_ops[i].kind == OPK_MAINT && done_ops[i].maint_op == MNT_SET_RECALL) begin
        recalls++;
        if (done_ops[i].line != recall_line) fail("set recall names the wrong set");
        if (steps != NumWays) fail($sformatf("broadcast after %0d way steps", steps));
      end
    end
    $display("recall: %0d way steps, %0d broadcasts", steps, recalls);
    if (recalls != 1) fail($sformatf("%0d set recalls for one requested set", recalls));
  endtask

  task automatic test_scrub();
    int unsigned scrubs;
    int unsigned first_count;
    int          set;
    done_ops.delete();
    retry_pct   = 0;
    first_count = scrub_count;
    scrub_reads = 0;
    @(negedge clk);
    cfg.scrub_enable   = 1'b1;
    cfg.scrub_interval = 16'd8;
    repeat (3000) @(posedge clk);
    @(negedge clk);
    cfg.scrub_enable = 1'b0;
    repeat (40) @(posedge clk);
    scrubs = 0;
    set    = -1;
    foreach (done_ops[i]) begin
      op_t o;
      o = done_ops[i];
      if (o.kind == OPK_MAINT && o.maint_op == MNT_DIR_READ) begin
        set = int'(o.line[SetIdxW-1:0]);
      end else if (o.kind == OPK_SCRUB) begin
        scrubs++;
        if (set < 0) begin
          fail("scrub before any directory read");
        end else if (!(model[set][o.way].state inside {DIR_V, DIR_S, DIR_E, DIR_M})
                     || o.line != line_of(
                model[set][o.way].tag, set
            )) begin
          fail($sformatf("scrub of set %0d way %0d does not name a valid line", set, o.way));
        end
      end else begin
        fail("scrubber issued an op that is neither a scrub nor a directory read");
      end
    end
    $display("scrub: %0d scrubs, %0d of them read, %0d ops", scrubs, scrub_reads,
             done_ops.size());
    if (scrubs < 50) fail($sformatf("only %0d scrubs in 3000 cycles", scrubs));
    if (scrub_reads == scrubs) fail("every scrub read its line, so the count was not tested");
    if (scrub_count - first_count != scrub_reads)
      fail($sformatf("scrub counter moved by %0d for %0d scrub reads",
                     scrub_count - first_count, scrub_reads));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    int unsigned seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "proto_maint";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    failures     = 0;
    cycles       = 0;
    rst_n        = 1'b0;
    cfg          = '0;
    mnt_valid    = 1'b0;
    mnt_op       = MNT_FLUSH;
    mnt_all      = 1'b0;
    mnt_start    = '0;
    mnt_end      = '0;
    mnt_agents   = '0;
    mnt_set      = '0;
    recall_valid = 1'b0;
    recall_set   = '0;
    names_agent  = '0;
    drained      = 1'b1;
    retry_pct    = 0;
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < NumWays; w++) begin
        dir_entry_t e;
        e         = '0;
        e.tag     = TagW'($urandom());
        e.sharers = NumAgents'($urandom());
        e.owner   = AgentW'($urandom_range(0, NumAgents - 1));
        unique case ($urandom_range(
            0, 5
        ))
          0, 1: e.state = DIR_I;
          2: e.state = DIR_V;
          3: e.state = DIR_S;
          4: e.state = DIR_M;
          default: e.state = DIR_SD;
        endcase
        if (e.state != DIR_S) e.sharers = '0;
        model[s][w] = e;
      end
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    test_range();
    test_whole();
    test_release();
    test_dir_read();
    test_loss_clear();
    test_recall();
    test_scrub();

    if (failures != 0) $display("TEST FAILED %s: %0d checks failed", test_name, failures);
    else $display("TEST PASSED %s", test_name);
    $finish;
  end

endmodule
