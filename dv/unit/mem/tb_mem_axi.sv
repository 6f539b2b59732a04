// ============================================================================
// tb_mem_axi.sv : AXI master, fill path and writeback testbench
// ============================================================================

module tb_mem_axi;
  import eyd_pkg::*;

  localparam int unsigned Sets = SetsLayout;
  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam longint Watchdog = 400_000;

  string                         test_name;
  string                         test_kind;

  logic                          clk;
  logic                          rst_n;

  // ==========================================================================
  // DUT signals
  // ==========================================================================

  logic                          pipe_valid;
  logic                          pipe_write;
  logic          [     SetW-1:0] pipe_set;
  logic          [     WayW-1:0] pipe_way;
  logic          [    LineW-1:0] pipe_wdata;
  logic                          pipe_wpoison;
  logic                          rd_valid;
  logic          [    LineW-1:0] rd_data;
  logic                          rd_corrected;
  logic                          rd_double;
  logic          [         15:0] rd_syndrome;
  logic                          fill_starved;

  logic                          wb_alloc_valid;
  logic          [LineAddrW-1:0] wb_alloc_line;
  logic                          wb_alloc_avail;
  logic          [    WbIdW-1:0] wb_alloc_id;
  logic                          wb_data_valid;
  logic          [    WbIdW-1:0] wb_data_id;
  logic          [    LineW-1:0] wb_data;
  logic                          wb_data_poison;
  logic                          wb_any_pending;
  logic                          wb_free_valid;
  logic                          lost_clear;
  logic                          wb_reserve_valid;
  logic                          wb_recall_avail;
  logic                          wb_set_valid;
  logic          [LineAddrW-1:0] wb_set_line;
  logic          [  SourceW-1:0] wb_set_source;
  logic          [    LineW-1:0] wb_set_data;
  logic                          wb_set_stall;
  logic          [      WbIdW:0] wb_live;

  logic [LostCountW-1:0] lost_count;

  logic                          mem_rd_valid;
  logic                          mem_rd_avail;
  logic          [     TrkW-1:0] mem_rd_trk;
  logic          [LineAddrW-1:0] mem_rd_line;
  logic          [     SetW-1:0] mem_rd_set;
  logic          [     WayW-1:0] mem_rd_way;
  logic                          mem_rd_to_dma;
  rsp_t                          mem_rd_rsp;
  dma_line_rsp_t                 mem_rd_dma_rsp;
  logic                          mem_rd_needs_op;
  logic                          mem_rd_dma_full;
  logic                          fb_rd_valid;
  logic          [     TrkW-1:0] fb_rd_trk;
  logic          [    LineW-1:0] fb_rd_data;
  logic                          fb_rd_poison;
  logic                          fb_rd_bad;
  logic                          op_valid;
  logic                          op_ready;
  op_t                           op;
  logic                          op_done_valid;
  logic          [     TrkW-1:0] op_done_trk;

  logic          [NumAgents-1:0] fence;
  logic                          fill_done_valid;
  logic          [     TrkW-1:0] fill_done_id;
  logic                          read_free;
  logic                          wb_free;
  logic          [       TrkW:0] reads_live;

  logic                          rsp_valid;
  logic                          rsp_ready;
  rsp_t                          rsp_msg;
  logic                          dma_rsp_valid;
  logic                          dma_rsp_ready;
  dma_line_rsp_t                 dma_rsp_msg;

  logic                          rd_err_valid;
  logic                          rd_err_ready;
  err_event_t                    rd_err_ev;
  logic                          wr_err_valid;
  logic                          wr_err_ready;
  err_event_t                    wr_err_ev;

  logic                          m_axi_arvalid;
  logic                          m_axi_arready;
  logic          [   AxiIdW-1:0] m_axi_arid;
  logic          [    AddrW-1:0] m_axi_araddr;
  logic          [          7:0] m_axi_arlen;
  logic          [          2:0] m_axi_arsize;
  logic          [          1:0] m_axi_arburst;
  logic                          m_axi_rvalid;
  logic                          m_axi_rready;
  logic          [   AxiIdW-1:0] m_axi_rid;
  logic          [ AxiDataW-1:0] m_axi_rdata;
  logic          [          1:0] m_axi_rresp;
  logic                          m_axi_rlast;
  logic                          m_axi_ruser;
  logic                          m_axi_awvalid;
  logic                          m_axi_awready;
  logic          [   AxiIdW-1:0] m_axi_awid;
  logic          [    AddrW-1:0] m_axi_awaddr;
  logic          [          7:0] m_axi_awlen;
  logic          [          2:0] m_axi_awsize;
  logic          [          1:0] m_axi_awburst;
  logic                          m_axi_wvalid;
  logic                          m_axi_wready;
  logic          [ AxiDataW-1:0] m_axi_wdata;
  logic          [ AxiStrbW-1:0] m_axi_wstrb;
  logic                          m_axi_wlast;
  logic                          m_axi_wuser;
  logic                          m_axi_bvalid;
  logic                          m_axi_bready;
  logic          [   AxiIdW-1:0] m_axi_bid;
  logic          [          1:0] m_axi_bresp;

  eyd_mem_dut #(
      .Sets   (Sets),
      .SliceId(2'd1)
  ) dut (
      .*
  );

  eyd_tb_axi_mem u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .arvalid(m_axi_arvalid),
      .arready(m_axi_arready),
      .arid   (m_axi_arid),
      .araddr (m_axi_araddr),
      .arlen  (m_axi_arlen),
      .rvalid (m_axi_rvalid),
      .rready (m_axi_rready),
      .rid    (m_axi_rid),
      .rdata  (m_axi_rdata),
      .rresp  (m_axi_rresp),
      .rlast  (m_axi_rlast),
      .ruser  (m_axi_ruser),
      .awvalid(m_axi_awvalid),
      .awready(m_axi_awready),
      .awaddr (m_axi_awaddr),
      .awlen  (m_axi_awlen),
      .wvalid (m_axi_wvalid),
      .wready (m_axi_wready),
      .wdata  (m_axi_wdata),
      .wlast  (m_axi_wlast),
      .wuser  (m_axi_wuser),
      .bvalid (m_axi_bvalid),
      .bready (m_axi_bready),
      .bid    (m_axi_bid),
      .bresp  (m_axi_bresp)
  );

  // ==========================================================================
  // Clock, reset, watchdog, failures
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint cycles = 0;
  int     errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", test_name, cycles);
      $fatal(1);
    end
  end

  function automatic void fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycles, msg);
    if (errors > 20) begin
      $display("TEST FAILED %s: too many errors", test_name);
      $fatal(1);
    end
  endfunction

  // ==========================================================================
  // Expected memory
  // ==========================================================================

  // same pattern the memory model returns for a line never written
  function automatic logic [LineW-1:0] pattern(logic [LineAddrW-1:0] line);
    logic [LineW-1:0] p;
    for (int w = 0; w < LineW / 32; w++)
    p[32*w+:32] = 32'(line) * 32'h9e37_79b9 + 32'(w) * 32'h0101_0101;
    return p;
  endfunction

  function automatic logic [LineW-1:0] rand_line();
    logic [LineW-1:0] l;
    for (int i = 0; i < LineW / 32; i++) l[32*i+:32] = $urandom();
    return l;
  endfunction

  logic [LineW-1:0] exp_mem        [logic [LineAddrW-1:0]];
  bit               exp_poison     [logic [LineAddrW-1:0]];
  bit               wb_pending_line[logic [LineAddrW-1:0]];

  function automatic logic [LineW-1:0] exp_data(logic [LineAddrW-1:0] line);
    return exp_mem.exists(line) ? exp_mem[line] : pattern(line);
  endfunction

  // ==========================================================================
  // Lost-line reference
  // ==========================================================================

  // Written from the table rule: a free record takes the line, a full table
  // widens the record with the nearest base to the smallest aligned block
  // holding both.
  logic        [LineAddrW-1:0] ref_base                 [$];
  int unsigned                 ref_size                 [$];
  longint                      lost_last_change = -1000;

  function automatic bit ref_covers(logic [LineAddrW-1:0] line);
    foreach (ref_base[i]) begin
      if ((line >> ref_size[i]) == (ref_base[i] >> ref_size[i])) return 1;
    end
    return 0;
  endfunction

  function automatic void ref_insert(logic [LineAddrW-1:0] line);
    longint      best_dist;
    int          best;
    int unsigned size;
    lost_last_change = cycles;
    if (ref_covers(line)) return;
    if (ref_base.size() < 16) begin
      ref_base.push_back(line);
      ref_size.push_back(0);
      return;
    end
    best_dist = -1;
    best      = 0;
    foreach (ref_base[i]) begin
      longint d;
      d = (ref_base[i] > line) ? longint'(ref_base[i] - line) : longint'(line - ref_base[i]);
      if (best_dist < 0 || d < best_dist) begin
        best_dist = d;
        best      = i;
      end
    end
    size = ref_size[best];
    while ((line >> size) != (ref_base[best] >> size)) size++;
    ref_size[best] = size;
    ref_base[best] = (ref_base[best] >> size) << size;
  endfunction

  // ==========================================================================
  // Trackers
  // ==========================================================================

  typedef enum {
    K_AGENT,
    K_DMA_READ,
    K_DMA_WRITE_FULL,
    K_DMA_WRITE_PART
  } kind_e;

  typedef struct {
    bit                   busy;
    kind_e                kind;
    logic [LineAddrW-1:0] line;
    logic [SetW-1:0]      set;
    logic [WayW-1:0]      way;
    logic [AgentW-1:0]    dest;
    logic [1:0]           grant;
    bit                   ar_seen;
    bit                   rsp_seen;
    bit                   op_seen;
    bit                   must_be_lost;
    bit                   loss;
    longint               issued;
  } trk_t;

  trk_t trk                    [NumTrackers];

  // fills whose buffer line had a bit inverted before dispatch, and after
  // it (with the bits inverted in the line as the pipeline reads it)
  bit               fb_flipped      [NumTrackers];
  bit               fb_late_flipped [NumTrackers];
  logic [LineW-1:0] fb_late_bits    [NumTrackers];

  int   n_issued = 0;
  int   n_fill_done = 0;
  int   n_ops = 0;
  int   n_err_ops = 0;
  int   n_mrg_ops = 0;
  int   n_rsp = 0;
  int   n_dma = 0;
  int   n_read_free = 0;
  int   n_readback = 0;
  int   n_expect_readback = 0;
  int   n_rd_events = 0;
  int   n_wr_events = 0;
  int   n_lost_events = 0;
  int   peak_live = 0;
  bit   avail_low_seen = 0;
  int   n_expect_rd_events = 0;

  // expected ERR_AXI_READ records, in order: the line and the response and
  // poison of its first failing beat
  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [2:0]           syndrome;
  } rd_ev_t;

  rd_ev_t      rd_err_exp  [$];
  logic [15:0] rd_err_seen [logic [LineAddrW-1:0]];
  int   n_fenced_ops = 0;
  int   n_dirty_ops = 0;
  int   n_full_loss_ops = 0;
  int   n_buf_events = 0;
  int   n_unexpected_events = 0;
  int   n_fb_bad_reads = 0;
  logic [15:0] wr_err_syndrome = '0;

  // Expected ERR_AXI_WRITE and ERR_AXI_WRITE_LOST records, one per failed
  // response in response order: its bresp, and whether the reference table
  // held 16 records when it came. The table in the design cannot hold more
  // records than the reference, so bit 4 is wrong when the reference had
  // fewer. That holds while no clear meets more than one insert in flight,
  // which no test does.
  typedef struct {
    logic [1:0] resp;
    bit         ref_full;
  } wr_ev_t;

  wr_ev_t      wr_err_exp      [$];
  logic [15:0] lost_syndromes  [$];

  // expected ERR_BUF_PARITY records, in order
  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [SourceW-1:0]   source;
    logic [15:0]          syndrome;
  } buf_ev_t;

  buf_ev_t buf_err_exp[$];

  function automatic bit any_free_trk();
    foreach (trk[t]) if (!trk[t].busy) return 1;
    return 0;
  endfunction

  // ==========================================================================
  // Read issue, stage P
  // ==========================================================================

  // A set loss flag reaches the fill path as a poisoned response template.
  task automatic issue_read(logic [LineAddrW-1:0] line, kind_e kind, bit must_be_lost = 0,
                            bit loss = 0);
    int t;
    // wait for a free tracker and a read credit
    forever begin
      if (mem_rd_avail && any_free_trk()) break;
      if (!mem_rd_avail) avail_low_seen = 1;
      @(negedge clk);
    end
    do t = $urandom_range(NumTrackers - 1); while (trk[t].busy);

    trk[t].busy           = 1;
    trk[t].kind           = kind;
    trk[t].line           = line;
    trk[t].set            = SetW'({2'b10, 6'(t)});
    trk[t].way            = WayW'($urandom());
    trk[t].dest           = AgentW'($urandom_range(NumAgents - 1));
    trk[t].grant          = 2'($urandom_range(3));
    trk[t].ar_seen        = 0;
    trk[t].rsp_seen       = 0;
    trk[t].op_seen        = 0;
    trk[t].must_be_lost   = must_be_lost;
    trk[t].loss           = loss;
    trk[t].issued         = cycles;
    fb_flipped[t]         = 0;
    fb_late_flipped[t]    = 0;
    fb_late_bits[t]       = '0;

    mem_rd_valid          = 1'b1;
    mem_rd_trk            = TrkW'(t);
    mem_rd_line           = line;
    mem_rd_set            = trk[t].set;
    mem_rd_way            = trk[t].way;
    mem_rd_to_dma         = (kind != K_AGENT);
    mem_rd_needs_op       = (kind == K_DMA_WRITE_PART) || (kind == K_DMA_WRITE_FULL);
    mem_rd_dma_full       = (kind == K_DMA_WRITE_FULL);
    mem_rd_rsp            = '0;
    mem_rd_rsp.opcode     = OP_DATA_RSP;
    mem_rd_rsp.dest       = trk[t].dest;
    mem_rd_rsp.tid        = TagIdW'(t);
    mem_rd_rsp.grant      = trk[t].grant;
    mem_rd_rsp.addr       = {line, 6'b0};
    mem_rd_rsp.has_data   = 1'b1;
    mem_rd_rsp.poison     = loss && (kind == K_AGENT);
    mem_rd_rsp.data       = rand_line();
    mem_rd_dma_rsp        = '0;
    mem_rd_dma_rsp.write  = (kind == K_DMA_WRITE_FULL) || (kind == K_DMA_WRITE_PART);
    mem_rd_dma_rsp.port   = 2'(t >> 4);
    mem_rd_dma_rsp.slot   = DmaSlotW'(t);
    mem_rd_dma_rsp.poison = loss && (kind != K_AGENT);
    @(negedge clk);
    mem_rd_valid = 1'b0;
    n_issued++;
  endtask

  // expected outcome, decided when the data comes back
  typedef enum {
    P_CLEAN,
    P_POISON,
    P_EITHER
  } pexp_e;

  function automatic pexp_e poison_expect(int t);
    logic [LineAddrW-1:0] line;
    line = trk[t].line;
    if (trk[t].must_be_lost) return P_POISON;
    if (fb_flipped[t]) return P_POISON;
    if (trk[t].loss) return P_POISON;
    if (u_mem.rd_injected.exists(
            AxiIdW'(t)
        ) && u_mem.rd_injected[AxiIdW'(t)] != 0 && trk[t].ar_seen)
      return P_POISON;
    if (exp_poison.exists(line) && exp_poison[line]) return P_POISON;
    if (ref_covers(line)) begin
      return (lost_last_change > trk[t].issued - 40) ? P_EITHER : P_POISON;
    end
    if (lost_last_change > trk[t].issued - 40) return P_EITHER;
    return P_CLEAN;
  endfunction

  // the testbench changes the fence only while no fill of the agent can leave
  function automatic bit exp_fenced(int t);
    return (trk[t].kind == K_AGENT) && fence[trk[t].dest];
  endfunction

  // Poison from the lost-line table or the loss flag makes the LLC copy
  // dirty, poison from memory alone does not.
  function automatic bit lost_poison(int t);
    return trk[t].must_be_lost || trk[t].loss;
  endfunction

  function automatic bit memory_poison_only(int t);
    return !lost_poison(t) && !ref_covers(trk[t].line) && (lost_last_change <= trk[t].issued - 40);
  endfunction

  // ==========================================================================
  // Pipeline traffic and read-back of fills
  // ==========================================================================

  typedef struct {
    logic [SetW-1:0]  set;
    logic [WayW-1:0]  way;
    logic [LineW-1:0] data;
    bit               check;
    int               t;
  } rb_t;

  rb_t                     rb_wait       [$];
  rb_t                     rb_flight     [$];
  logic        [LineW-1:0] pipe_ref      [logic [SetIdxW+WayW-1:0]];
  int unsigned             pipe_pct = 70;

  always @(negedge clk) begin
    pipe_valid   = 1'b0;
    pipe_write   = 1'b0;
    pipe_wpoison = 1'b0;
    if (rst_n && !fill_starved && $urandom_range(99) < pipe_pct) begin
      rb_t r;
      if (rb_wait.size() != 0) begin
        r          = rb_wait.pop_front();
        pipe_valid = 1'b1;
        pipe_set   = r.set;
        pipe_way   = r.way;
        rb_flight.push_back(r);
      end else if ($urandom_range(1) == 0) begin
        pipe_valid = 1'b1;
        pipe_write = 1'b1;
        pipe_set = SetW'($urandom_range(127));
        pipe_way = WayW'($urandom());
        pipe_wdata = rand_line();
        pipe_ref[{pipe_set[SetIdxW-1:0], pipe_way}] = pipe_wdata;
      end else begin
        r.set      = SetW'($urandom_range(127));
        r.way      = WayW'($urandom());
        r.check    = pipe_ref.exists({r.set[SetIdxW-1:0], r.way});
        r.data     = r.check ? pipe_ref[{r.set[SetIdxW-1:0], r.way}] : '0;
        r.t        = -1;
        pipe_valid = 1'b1;
        pipe_set   = r.set;
        pipe_way   = r.way;
        rb_flight.push_back(r);
      end
    end
  end

  // read data is sampled one cycle after the access
  always @(posedge clk) begin
    if (rst_n && rd_valid) begin
      rb_t r;
      r = rb_flight.pop_front();
      if (r.check && (rd_data !== r.data || rd_double || rd_corrected)) begin
        fail($sformatf("array read set %0d way %0d mismatch (fill of trk %0d)", r.set, r.way, r.t));
      end
      if (r.t >= 0) begin
        n_readback++;
        trk[r.t].busy = 0;
      end
    end
  end

  // ==========================================================================
  // Response channels
  // ==========================================================================

  int unsigned rsp_ready_pct = 70;
  int unsigned wr_err_ready_pct = 90;

  always @(negedge clk) begin
    rsp_ready     = ($urandom_range(99) < rsp_ready_pct);
    dma_rsp_ready = ($urandom_range(99) < rsp_ready_pct);
    rd_err_ready  = 1'b1;  // read error events are pulses and are never held
    wr_err_ready  = ($urandom_range(99) < wr_err_ready_pct);
  end

  always @(posedge clk) begin
    if (rst_n && rsp_valid && rsp_ready) begin
      int t;
      t = int'(rsp_msg.tid);
      n_rsp++;
      if (t >= NumTrackers || !trk[t].busy || trk[t].kind != K_AGENT || trk[t].rsp_seen) begin
        fail($sformatf("unexpected agent response tid %0d", t));
      end else begin
        trk[t].rsp_seen = 1;
        if (poison_expect(t) == P_POISON) fail($sformatf("trk %0d answered without poison", t));
        if (exp_fenced(t)) fail($sformatf("trk %0d answered its fenced requester", t));
        if (rsp_msg.data !== exp_data(trk[t].line)) fail($sformatf("trk %0d response data", t));
        if (rsp_msg.parity !== line_parity(rsp_msg.data))
          fail($sformatf("trk %0d response parity", t));
        if (rsp_msg.dest != trk[t].dest || rsp_msg.grant != trk[t].grant ||
            rsp_msg.addr != {trk[t].line, 6'b0} || rsp_msg.opcode != OP_DATA_RSP || !rsp_msg.has_data) begin
          fail($sformatf("trk %0d response header", t));
        end
      end
    end

    if (rst_n && dma_rsp_valid && dma_rsp_ready) begin
      int t;
      t = int'({dma_rsp_msg.port, dma_rsp_msg.slot});
      n_dma++;
      // every DMA write that reads memory leaves as a merge op
      if (!trk[t].busy || trk[t].kind != K_DMA_READ || trk[t].rsp_seen) begin
        fail($sformatf("unexpected DMA response for trk %0d", t));
      end else begin
        trk[t].rsp_seen = 1;
        if (poison_expect(t) == P_POISON) fail($sformatf("trk %0d DMA answered without poison", t));
        if (dma_rsp_msg.write || dma_rsp_msg.poison || dma_rsp_msg.error)
          fail($sformatf("trk %0d DMA read answer flags", t));
        if (dma_rsp_msg.data !== exp_data(trk[t].line)) fail($sformatf("trk %0d DMA data", t));
        if (dma_rsp_msg.parity !== line_parity(dma_rsp_msg.data)) fail("DMA parity");
      end
    end

    check_fill_done();
  end

  // ==========================================================================
  // Fill completion
  // ==========================================================================

  // The tracker is freed in the cycle its response is taken, so this runs
  // after the response checks of the same edge.
  function automatic void check_fill_done();
    if (rst_n && fill_done_valid) begin
      int t;
      t = int'(fill_done_id);
      n_fill_done++;
      if (!trk[t].busy || !trk[t].rsp_seen || trk[t].op_seen) begin
        fail($sformatf("fill_done for trk %0d busy %0d rsp %0d", t, trk[t].busy, trk[t].rsp_seen));
      end else begin
        rb_t r;
        r.set   = trk[t].set;
        r.way   = trk[t].way;
        r.data  = exp_data(trk[t].line);
        r.check = 1;
        r.t     = t;
        rb_wait.push_back(r);
        n_expect_readback++;
      end
    end
  endfunction

  // ==========================================================================
  // Fill ops: accept, read the fill buffer in P, check in W, done later
  // ==========================================================================

  int unsigned op_ready_pct = 70;
  op_t         op_q              [$];

  always @(posedge clk) begin
    if (rst_n && op_valid && op_ready) begin
      int t;
      t = int'(op.trk);
      n_ops++;
      if (!trk[t].busy || trk[t].rsp_seen || trk[t].op_seen)
        fail($sformatf("unexpected op for trk %0d", t));
      trk[t].op_seen = 1;
      op_q.push_back(op);
    end
  end

  initial begin
    op_ready      = 1'b0;
    fb_rd_valid   = 1'b0;
    fb_rd_trk     = '0;
    op_done_valid = 1'b0;
    op_done_trk   = '0;
    forever begin
      @(negedge clk);
      op_ready = ($urandom_range(99) < op_ready_pct);
      if (rst_n && op_q.size() != 0 && $urandom_range(3) == 0) begin
        op_t   o;
        int    t;
        pexp_e pe;
        int    ep;
        o = op_q.pop_front();
        t = int'(o.trk);
        pe = poison_expect(t);
        ep = epoch;
        fb_rd_valid = 1'b1;
        fb_rd_trk = o.trk;
        @(negedge clk);
        op_ready    = ($urandom_range(99) < op_ready_pct);
        fb_rd_valid = 1'b0;
        // a reset during the read empties the fill buffer and drops the op
        if (ep == epoch) begin
          if (fb_rd_bad) n_fb_bad_reads++;
          if (fb_rd_bad !== (fb_flipped[t] || fb_late_flipped[t]))
            fail($sformatf("trk %0d fill buffer read parity flag %0d, expected %0d", t, fb_rd_bad,
                           fb_flipped[t] || fb_late_flipped[t]));
          if (o.kind == OPK_FILL_ERR) n_err_ops++;
          if (o.kind == OPK_FILL_MRG) n_mrg_ops++;
          if (o.line != trk[t].line || !o.trk_valid)
            fail($sformatf("op for trk %0d names the wrong line", t));
          if (!o.has_data || !o.rsp.data_valid)
            fail($sformatf("op for trk %0d does not carry its fill data", t));
          if (o.rsp.requester_fenced) n_fenced_ops++;
          if (o.dma_write != (trk[t].kind inside {K_DMA_WRITE_FULL, K_DMA_WRITE_PART}))
            fail($sformatf("trk %0d op dma_write %0d", t, o.dma_write));
          if (o.opcode != OP_DATA_RSP || o.tid != TagIdW'(t) || o.way != trk[t].way)
            fail($sformatf("trk %0d op opcode, tid or way", t));
          if (o.dma_full_mask != (trk[t].kind == K_DMA_WRITE_FULL))
            fail($sformatf("trk %0d op dma_full_mask %0d", t, o.dma_full_mask));
          if (o.rsp.data_dirty) n_dirty_ops++;
          if (o.rsp.data_dirty && trk[t].loss && trk[t].kind == K_DMA_WRITE_FULL) n_full_loss_ops++;
          if (o.rsp.requester_fenced != exp_fenced(t))
            fail($sformatf(
                 "trk %0d op requester_fenced %0d, expected %0d",
                 t,
                 o.rsp.requester_fenced,
                 exp_fenced(
                     t
                 )
                 ));
          if (o.kind == OPK_FILL_ERR) begin
            if (!fb_rd_poison) fail($sformatf("trk %0d error op without fill buffer poison", t));
            if (!o.rsp.data_poison) fail($sformatf("trk %0d error op without data_poison", t));
            if (pe == P_CLEAN)
              fail($sformatf("trk %0d poisoned, none expected (line %h)", t, trk[t].line));
            if (lost_poison(t) && !o.rsp.data_dirty)
              fail($sformatf(
                   "trk %0d (kind %s) lost or loss-flag poison without data_dirty",
                   t,
                   trk[t].kind.name()
                   ));
            if (memory_poison_only(t) && o.rsp.data_dirty)
              fail($sformatf("trk %0d memory poison marked dirty", t));
          end else if (o.kind == OPK_FILL_MRG) begin
            if (o.rsp.data_dirty || o.rsp.data_poison)
              fail($sformatf("trk %0d merge op flagged dirty or poisoned", t));
            if (trk[t].kind inside {K_AGENT, K_DMA_READ} && !exp_fenced(t))
              fail($sformatf("trk %0d merge op for a plain read", t));
            if (fb_rd_poison) fail($sformatf("trk %0d merge op with poison", t));
            if (pe == P_POISON) fail($sformatf("trk %0d merge op, poison expected", t));
            if (fb_rd_data !== (exp_data(trk[t].line) ^ fb_late_bits[t]))
              fail($sformatf("trk %0d fill buffer data", t));
          end else begin
            fail($sformatf("op kind %0d", o.kind));
          end
          if (trk[t].must_be_lost && !trk[t].ar_seen)
            fail($sformatf("lost line of trk %0d completed without a memory read", t));
        end
        repeat ($urandom_range(3)) @(negedge clk);
        // an op caught by a reset is dropped with everything else
        if (ep == epoch) begin
          op_done_valid = 1'b1;
          op_done_trk   = o.trk;
          @(negedge clk);
          op_done_valid = 1'b0;
          trk[t].busy   = 0;
        end
      end else if (!rst_n) begin
        op_q.delete();
      end
    end
  end

  // ==========================================================================
  // AXI and credit monitors
  // ==========================================================================

  int tb_live = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (m_axi_arvalid && m_axi_arready) begin
        int t;
        t = int'(m_axi_arid);
        if (!trk[t].busy || trk[t].ar_seen) fail($sformatf("AR for idle trk %0d", t));
        if (m_axi_araddr[AddrW-1:LineOffW] != trk[t].line)
          fail($sformatf("AR address of trk %0d", t));
        if (wb_pending_line.exists(trk[t].line))
          fail($sformatf("AR for line %h with a writeback pending", trk[t].line));
        trk[t].ar_seen = 1;
      end
      tb_live = tb_live + int'(mem_rd_valid && mem_rd_avail) - int'(read_free);
      if (read_free) n_read_free++;
      if (int'(reads_live) > peak_live) peak_live = int'(reads_live);
      if (rd_err_valid && rd_err_ready && (rd_err_ev.cls == ERR_BUF_PARITY)) begin
        n_buf_events++;
        if (rd_err_ev.slice != 2'd1 || !rd_err_ev.slice_valid || !rd_err_ev.source_valid)
          fail("buffer parity event fields");
        if (buf_err_exp.size() == 0) begin
          fail("buffer parity event without an inverted bit");
        end else begin
          buf_ev_t e;
          e = buf_err_exp.pop_front();
          if (rd_err_ev.addr != {e.line, LineOffW'(0)} || rd_err_ev.source != e.source ||
              rd_err_ev.syndrome != e.syndrome)
            fail($sformatf("buffer parity event addr %h source %0d syndrome %h, expected %h %0d %h",
                           rd_err_ev.addr, rd_err_ev.source, rd_err_ev.syndrome,
                           {e.line, LineOffW'(0)}, e.source, e.syndrome));
        end
      end else if (rd_err_valid && rd_err_ready) begin
        n_rd_events++;
        if (rd_err_ev.cls != ERR_AXI_READ || rd_err_ev.slice != 2'd1 || !rd_err_ev.slice_valid)
          fail("read event fields");
        rd_err_seen[rd_err_ev.addr[AddrW-1:LineOffW]] = rd_err_ev.syndrome;
        if (rd_err_exp.size() == 0) begin
          fail("read event without a failed read");
        end else begin
          rd_ev_t e;
          e = rd_err_exp.pop_front();
          if (rd_err_ev.addr != {e.line, LineOffW'(0)} || rd_err_ev.syndrome != 16'(e.syndrome))
            fail($sformatf("read event addr %h syndrome %h, expected %h %h", rd_err_ev.addr,
                           rd_err_ev.syndrome, {e.line, LineOffW'(0)}, e.syndrome));
        end
      end
      if (wr_err_valid && wr_err_ready &&
          (wr_err_ev.cls == ERR_AXI_WRITE || wr_err_ev.cls == ERR_AXI_WRITE_LOST)) begin
        wr_ev_t e;
        if (wr_err_exp.size() == 0) begin
          fail("write event without a failed response");
        end else begin
          e = wr_err_exp.pop_front();
          if (wr_err_ev.syndrome[1:0] != e.resp || wr_err_ev.syndrome[15:5] != '0 ||
              wr_err_ev.syndrome[3:2] != '0)
            fail($sformatf("write event syndrome %h, bresp %b", wr_err_ev.syndrome, e.resp));
          if (wr_err_ev.syndrome[4] && (wr_err_ev.cls == ERR_AXI_WRITE || !e.ref_full))
            fail($sformatf("write event class %0d syndrome %h with the reference table not full",
                           wr_err_ev.cls, wr_err_ev.syndrome));
        end
        if (wr_err_ev.cls == ERR_AXI_WRITE_LOST) lost_syndromes.push_back(wr_err_ev.syndrome);
      end
      if (wr_err_valid && wr_err_ready) begin
        if (wr_err_ev.cls == ERR_AXI_WRITE) begin
          n_wr_events++;
          wr_err_syndrome = wr_err_ev.syndrome;
        end
        else if (wr_err_ev.cls == ERR_AXI_WRITE_LOST) n_lost_events++;
        else if (wr_err_ev.cls == ERR_UNEXPECTED) begin
          n_unexpected_events++;
          if (!wr_err_ev.source_valid || wr_err_ev.source != SetSource ||
              wr_err_ev.syndrome != 16'(OP_INV_SET_DATA))
            fail("Inv-Set drop event fields");
        end else fail("write event class");
      end
    end
  end

  // The R side counts the reads that should raise an event. A beat fails
  // with SLVERR or DECERR (rresp[1]) or with ruser, and the event of a line
  // holds {ruser, rresp} of its first failing beat.
  bit         r_first_bad [NumTrackers];
  logic [2:0] r_first_resp[NumTrackers];

  always @(posedge clk) begin
    if (rst_n && m_axi_rvalid && m_axi_rready) begin
      int         t;
      bit         bad;
      logic [2:0] beat;
      t    = int'(m_axi_rid);
      beat = {m_axi_ruser, m_axi_rresp};
      bad  = m_axi_rresp[1] || m_axi_ruser;
      if (!m_axi_rlast) begin
        r_first_bad[t]  = bad;
        r_first_resp[t] = beat;
      end else if (r_first_bad[t] || bad) begin
        n_expect_rd_events++;
        rd_err_exp.push_back('{line: trk[t].line, syndrome: r_first_bad[t] ? r_first_resp[t] : beat});
      end
    end
  end

  // ==========================================================================
  // Writebacks
  // ==========================================================================

  typedef struct {
    logic [WbIdW-1:0]     id;
    logic [LineAddrW-1:0] line;
    logic [LineW-1:0]     data;
    bit                   poison;
    longint               due;
  } wbd_t;

  wbd_t                 wb_data_q [           $];
  logic [LineAddrW-1:0] data_order[           $];
  logic [LineAddrW-1:0] wb_line_of[NumWbEntries];

  task automatic alloc_wb(logic [LineAddrW-1:0] line, int delay, bit poison = 0);
    wbd_t d;
    while (!wb_alloc_avail) @(negedge clk);
    wb_alloc_valid        = 1'b1;
    wb_alloc_line         = line;
    d.id                  = wb_alloc_id;
    d.line                = line;
    d.data                = rand_line();
    d.poison              = poison;
    d.due                 = cycles + 2 + delay;
    wb_line_of[d.id]      = line;
    wb_pending_line[line] = 1;
    exp_mem[line]         = d.data;
    exp_poison[line]      = poison;
    wb_data_q.push_back(d);
    @(negedge clk);
    wb_alloc_valid = 1'b0;
  endtask

  // data follows its allocation, possibly out of allocation order
  always @(negedge clk) begin
    wb_data_valid = 1'b0;
    if (rst_n) begin
      foreach (wb_data_q[i]) begin
        if (wb_data_q[i].due <= cycles) begin
          wb_data_valid  = 1'b1;
          wb_data_id     = wb_data_q[i].id;
          wb_data        = wb_data_q[i].data;
          wb_data_poison = wb_data_q[i].poison;
          data_order.push_back(wb_data_q[i].line);
          wb_data_q.delete(i);
          break;
        end
      end
    end
  end

  // A line stays pending until its write is answered OKAY or its retry
  // fails, which makes the line lost. A first failure poisons the expected
  // line. A retry carries wuser, and so does the first write of a poisoned
  // line, so a write with wuser counts as a retry only while an earlier
  // failed write of its line has not been repeated.
  int unsigned b_seen = 0;
  int unsigned retry_due[logic [LineAddrW-1:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      while (u_mem.b_line_log.size() > b_seen) begin
        logic [LineAddrW-1:0] l;
        bit                   failed;
        bit                   retry;
        l      = u_mem.b_line_log[b_seen];
        failed = u_mem.b_fail_log[b_seen];
        retry  = u_mem.b_user_log[b_seen] && retry_due.exists(l) && (retry_due[l] != 0);
        if (retry) retry_due[l]--;
        else if (failed) retry_due[l] = retry_due.exists(l) ? retry_due[l] + 1 : 1;
        if (failed) wr_err_exp.push_back('{u_mem.b_resp_log[b_seen], ref_base.size() >= 16});
        if (failed && retry) ref_insert(l);
        if (!failed || retry) wb_pending_line.delete(l);
        if (failed) exp_poison[l] = 1;
        b_seen++;
      end
    end
  end

  task automatic wait_wb_idle(int limit = 5000);
    int n;
    n = 0;
    while ((wb_any_pending || wb_data_q.size() != 0) && n < limit) begin
      @(negedge clk);
      n++;
    end
    if (n >= limit) fail("writebacks did not drain");
  endtask

  task automatic wait_reads_idle(int limit = 20000);
    int n;
    bit busy;
    n = 0;
    do begin
      busy = 0;
      foreach (trk[t]) if (trk[t].busy) busy = 1;
      if (busy) @(negedge clk);
      n++;
    end while (busy && n < limit);
    if (n >= limit) fail("reads did not drain");
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  int unsigned line_base = 32'h0010_0000;
  int          epoch = 0;

  function automatic logic [LineAddrW-1:0] fresh_line();
    logic [LineAddrW-1:0] l;
    bit clash;
    do begin
      l     = LineAddrW'(line_base + $urandom_range(8191));
      clash = wb_pending_line.exists(l);
      foreach (trk[t]) if (trk[t].busy && trk[t].line == l) clash = 1;
    end while (clash);
    return l;
  endfunction

  function automatic kind_e rand_kind();
    int r;
    r = $urandom_range(99);
    if (r < 60) return K_AGENT;
    if (r < 80) return K_DMA_READ;
    if (r < 90) return K_DMA_WRITE_FULL;
    return K_DMA_WRITE_PART;
  endfunction

  // With the op queue held, two merge fills fill it to its depth of two, the
  // second after an idle cycle, and an ordinary fill behind them still leaves.
  task automatic t_op_queue();
    logic [LineAddrW-1:0] line;
    int                   agent_trk;
    int                   waited;
    op_ready_pct = 0;
    issue_read(fresh_line(), K_DMA_WRITE_PART);
    repeat (400) @(negedge clk);
    issue_read(fresh_line(), K_DMA_WRITE_PART);
    repeat (400) @(negedge clk);
    line = fresh_line();
    issue_read(line, K_AGENT);
    agent_trk = -1;
    foreach (trk[t]) if (trk[t].busy && trk[t].line == line) agent_trk = t;
    waited = 0;
    while (!trk[agent_trk].rsp_seen && waited < 400) begin
      @(negedge clk);
      waited++;
    end
    if (!trk[agent_trk].rsp_seen)
      fail("an ordinary fill waited behind merge fills while the op queue had room");
    if (n_ops != 0) fail($sformatf("%0d ops taken while the op queue was held", n_ops));
    op_ready_pct = 70;
    wait_reads_idle();
    if (n_mrg_ops != 2) fail($sformatf("%0d merge ops, expected 2", n_mrg_ops));
  endtask

  // ==========================================================================
  // Fill buffer parity
  // ==========================================================================

  // One data bit of the low beat of an armed tracker's fill buffer line is
  // inverted in the RAM model in the cycle after the beat is written, before
  // the fill is dispatched.
  localparam int unsigned FbFlipBit = 37;

  // the record of an inverted bit of a buffer row, beat 0 or 1
  function automatic buf_ev_t exp_buf_ev(int t, int beat, int unsigned bit_index);
    buf_ev_t e;
    int      group;
    group      = (bit_index < AxiDataW) ? (beat * BeatParW + int'(bit_index) / 32) :
                                          (beat * BeatParW + int'(bit_index) - AxiDataW);
    e.line     = trk[t].line;
    e.source   = (trk[t].kind == K_AGENT) ? SourceW'(trk[t].dest) :
                                            SourceW'(NumAgents + (t >> 4));
    e.syndrome = 16'(1) << group;
    return e;
  endfunction

  int  fb_flip_trk = -1;
  bit  fb_flip_due;

  always @(posedge clk) begin
    if (rst_n && fb_flip_trk >= 0 && dut.u_axi.r_valid_q && !dut.u_axi.u_fill.r_beat &&
        int'(dut.u_axi.r_id) == fb_flip_trk) begin
      fb_flip_due = 1;
    end
  end

  always @(negedge clk) begin
    if (fb_flip_due) begin
      fb_flip_due = 0;
`ifdef EYD_ASAP7_MACROS
      fail("the fill buffer of the macro build has no model to corrupt");
`else
      dut.u_axi.u_fill.u_fb_lo.u_ram.g_model.mem[fb_flip_trk][FbFlipBit] =
          !dut.u_axi.u_fill.u_fb_lo.u_ram.g_model.mem[fb_flip_trk][FbFlipBit];
`endif
      fb_flipped[fb_flip_trk] = 1;
      buf_err_exp.push_back(exp_buf_ev(fb_flip_trk, 0, FbFlipBit));
      fb_flip_trk = -1;
    end
  end

  // an ordinary agent fill, a DMA read fill and a merge fill, one at a time
  task automatic t_fb_parity();
    kind_e kinds[3] = '{K_AGENT, K_DMA_READ, K_DMA_WRITE_PART};
    foreach (kinds[k]) begin
      logic [LineAddrW-1:0] line;
      line = fresh_line();
      issue_read(line, kinds[k]);
      foreach (trk[t]) if (trk[t].busy && trk[t].line == line) fb_flip_trk = t;
      wait_reads_idle();
      if (fb_flip_trk >= 0) fail($sformatf("fill of line %h never reached the buffer", line));
      fb_flip_trk = -1;
    end
    $display("fb_parity: %0d error ops, %0d ERR_BUF_PARITY events", n_err_ops, n_buf_events);
    if (n_err_ops != 3) fail($sformatf("%0d error ops, expected 3", n_err_ops));
    if (n_buf_events != 3) fail($sformatf("%0d ERR_BUF_PARITY events, expected 3", n_buf_events));
  endtask

  // One bit of an op's fill buffer row is inverted in the RAM model in the
  // cycle after dispatch checked the row at F1, before the pipeline reads it.
  int          fb_late_trk = -1;
  int          fb_late_beat;
  int unsigned fb_late_bit;
  bit          fb_late_due;

  always @(posedge clk) begin
    if (rst_n && fb_late_trk >= 0 && dut.u_axi.u_fill.f1_valid && dut.u_axi.u_fill.f1_is_op &&
        int'(dut.u_axi.u_fill.f1_trk) == fb_late_trk) begin
      fb_late_due = 1;
    end
  end

  always @(negedge clk) begin
    if (fb_late_due) begin
      fb_late_due = 0;
`ifdef EYD_ASAP7_MACROS
      fail("the fill buffer of the macro build has no model to corrupt");
`else
      if (fb_late_beat == 0) begin
        dut.u_axi.u_fill.u_fb_lo.u_ram.g_model.mem[fb_late_trk][fb_late_bit] =
            !dut.u_axi.u_fill.u_fb_lo.u_ram.g_model.mem[fb_late_trk][fb_late_bit];
      end else begin
        dut.u_axi.u_fill.u_fb_hi.u_ram.g_model.mem[fb_late_trk][fb_late_bit] =
            !dut.u_axi.u_fill.u_fb_hi.u_ram.g_model.mem[fb_late_trk][fb_late_bit];
      end
`endif
      fb_late_flipped[fb_late_trk] = 1;
      if (fb_late_bit < AxiDataW) fb_late_bits[fb_late_trk][fb_late_beat*AxiDataW+fb_late_bit] = 1;
      buf_err_exp.push_back(exp_buf_ev(fb_late_trk, fb_late_beat, fb_late_bit));
      fb_late_trk = -1;
    end
  end

  // A merge op, an op of a fenced requester, and two poisoned ops of a set
  // with the loss flag, one at a time. The last inverts a parity bit.
  task automatic t_fb_late_parity();
    kind_e       kinds[4] = '{K_DMA_WRITE_PART, K_AGENT, K_AGENT, K_DMA_READ};
    int          beats[4] = '{0, 1, 0, 1};
    int unsigned bits[4] = '{200, 5, 255, AxiDataW + 4};
    foreach (kinds[k]) begin
      logic [LineAddrW-1:0] line;
      line  = fresh_line();
      fence = (k == 1) ? '1 : '0;
      issue_read(line, kinds[k], 0, k >= 2);
      fb_late_beat = beats[k];
      fb_late_bit  = bits[k];
      foreach (trk[t]) if (trk[t].busy && trk[t].line == line) fb_late_trk = t;
      wait_reads_idle();
      if (fb_late_trk >= 0) fail($sformatf("op of line %h never left dispatch", line));
      fb_late_trk = -1;
    end
    fence = '0;
    // the last event leaves after its op is done
    repeat (10) @(negedge clk);
    $display("fb_late_parity: %0d merge ops, %0d error ops, %0d fenced, %0d flagged reads, %0d events",
             n_mrg_ops, n_err_ops, n_fenced_ops, n_fb_bad_reads, n_buf_events);
    if (n_mrg_ops != 2 || n_err_ops != 2 || n_fenced_ops != 1)
      fail($sformatf("%0d merge, %0d error and %0d fenced ops, expected 2, 2 and 1", n_mrg_ops,
                     n_err_ops, n_fenced_ops));
    if (n_fb_bad_reads != 4)
      fail($sformatf("%0d fill buffer reads flagged, expected 4", n_fb_bad_reads));
    if (n_buf_events != 4) fail($sformatf("%0d ERR_BUF_PARITY events, expected 4", n_buf_events));
    if (buf_err_exp.size() != 0) fail($sformatf("%0d parity records missing", buf_err_exp.size()));
  endtask

  // ==========================================================================
  // Inv-Set data beyond a recall's reservation
  // ==========================================================================

  // A write fails once with SLVERR. Its response is held at the memory until
  // the recall's 16 reserved lines are in, and the 17th line is sent in the
  // cycle in which the error response is taken, so that line is dropped in
  // that cycle. Every dropped line must leave its own ERR_UNEXPECTED record.
  localparam logic [SourceW-1:0] SetSource = SourceW'(5);
  localparam int unsigned SetStream = 400;
  localparam int unsigned SetTakeWait = 2000;

  int unsigned                 n_set_collisions = 0;
  logic        [LineAddrW-1:0] set_collision_line;

  always @(posedge clk) begin
    if (rst_n && dut.u_wb.b_take && dut.u_wb.b_error && dut.u_wb.set_drop) begin
      if (n_set_collisions == 0) set_collision_line = wb_set_line;
      n_set_collisions++;
    end
  end

  task automatic t_set_drop();
    logic [LineAddrW-1:0] a;
    logic [LineAddrW-1:0] base;
    int                   dropped;
    int                   waited;
    wr_err_ready_pct = 100;
    a = LineAddrW'(32'h0030_0040);
    base = LineAddrW'(32'h0031_0000);
    u_mem.force_wr_err[a] = 1;
    u_mem.b_hold = 1;
    alloc_wb(a, 0);
    repeat (4) @(negedge clk);
    waited = 0;
    while (!wb_recall_avail && waited < 1000) begin
      @(negedge clk);
      waited++;
    end
    wb_reserve_valid = 1'b1;
    @(negedge clk);
    wb_reserve_valid = 1'b0;
    dropped = 0;
    for (int i = 0; i < SetStream; i++) begin
      logic [LineAddrW-1:0] l;

      // first line beyond the reservation waits for the error response
      if (i == NumWays) begin
        wb_set_valid = 1'b0;
        u_mem.b_hold = 0;
        waited = 0;
        while (!(dut.u_wb.b_take && dut.u_wb.b_error) && waited < SetTakeWait) begin
          @(negedge clk);
          waited++;
        end
        if (waited >= SetTakeWait) fail("the write error response was never taken");
      end

      l             = base + LineAddrW'(i);
      wb_set_valid  = 1'b1;
      wb_set_line   = l;
      wb_set_source = SetSource;
      wb_set_data   = rand_line();
      if (i < NumWays) begin
        exp_mem[l]    = wb_set_data;
        exp_poison[l] = 0;
      end else begin
        dropped++;
      end
      @(negedge clk);
    end
    wb_set_valid = 1'b0;
    wait_wb_idle();
    repeat (20) @(negedge clk);
    $display("set_drop: %0d lines dropped, %0d ERR_UNEXPECTED, %0d ERR_AXI_WRITE, %0d collisions",
             dropped, n_unexpected_events, n_wr_events, n_set_collisions);
    if (n_set_collisions == 0) fail("no write error response met a dropped line");
    else if (set_collision_line != base + LineAddrW'(NumWays))
      fail($sformatf("the error response met dropped line %h, not the 17th line %h",
                     set_collision_line, base + LineAddrW'(NumWays)));
    if (n_unexpected_events != dropped)
      fail($sformatf("%0d ERR_UNEXPECTED records for %0d dropped lines", n_unexpected_events,
                     dropped));
    if (n_wr_events != 1 || n_lost_events != 0)
      fail($sformatf("%0d ERR_AXI_WRITE and %0d ERR_AXI_WRITE_LOST, expected 1 and 0",
                     n_wr_events, n_lost_events));
    foreach (exp_mem[l]) begin
      if (u_mem.line_data[l] !== exp_mem[l]) fail($sformatf("memory line %h", l));
    end
  endtask

  // random reads with read errors and poison, credits up to the limit
  task automatic t_axi();
    u_mem.rd_err_pct = 3;
    u_mem.ruser_pct  = 2;
    for (int i = 0; i < 3000; i++) issue_read(fresh_line(), rand_kind());
    wait_reads_idle();
    $display("reads %0d, fills %0d, ops %0d (error %0d, merge %0d), peak in flight %0d, %0d cycles",
             n_issued, n_fill_done, n_ops, n_err_ops, n_mrg_ops, peak_live, cycles);
    if (peak_live != NumReads)
      fail($sformatf("peak reads in flight %0d, limit %0d never reached", peak_live, NumReads));
    if (!avail_low_seen) fail("rd_avail never dropped");
    if (n_err_ops == 0 || n_mrg_ops == 0) fail("no error or merge ops seen");
    if (n_rd_events != n_expect_rd_events)
      fail($sformatf("read events %0d, expected %0d", n_rd_events, n_expect_rd_events));
  endtask

  // ==========================================================================
  // Read errors per beat
  // ==========================================================================

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  int n_answer_events = 0;

  // One read of a fresh line with the given rresp and ruser on each beat.
  // A logged read must leave one ERR_AXI_READ with the given syndrome.
  task automatic read_answer(string what, logic [1:0] resp0, bit user0, logic [1:0] resp1,
                             bit user1, kind_e kind, bit logged, logic [2:0] syndrome);
    logic [LineAddrW-1:0] line;
    int                   events;
    line                 = fresh_line();
    u_mem.force_rd[line] = '{resp: {resp1, resp0}, user: {user1, user0}};
    events               = n_rd_events;
    issue_read(line, kind);
    wait_reads_idle();
    repeat (4) @(negedge clk);
    if (u_mem.force_rd.exists(line)) fail($sformatf("%s: line never read", what));
    if (!logged) begin
      if (n_rd_events != events || rd_err_seen.exists(line))
        fail($sformatf("%s: ERR_AXI_READ logged", what));
    end else begin
      n_answer_events++;
      if (n_rd_events != events + 1) fail($sformatf("%s: %0d events", what, n_rd_events - events));
      else if (rd_err_seen[line] != 16'(syndrome))
        fail($sformatf("%s: syndrome %h, expected %h", what, rd_err_seen[line], syndrome));
    end
  endtask

  // An error or poison on one beat alone, and on both beats with different
  // answers. The syndrome is {ruser, rresp} of the first failing beat.
  task automatic t_rd_err_beat();
    read_answer("slverr_first", RespSlvErr, 0, RespOkay, 0, K_AGENT, 1, 3'b010);
    read_answer("ruser_first", RespOkay, 1, RespOkay, 0, K_DMA_READ, 1, 3'b100);
    read_answer("decerr_first", RespDecErr, 0, RespSlvErr, 1, K_DMA_WRITE_PART, 1, 3'b011);
    read_answer("ruser_slverr_first", RespSlvErr, 1, RespOkay, 0, K_AGENT, 1, 3'b110);
    read_answer("decerr_last", RespOkay, 0, RespDecErr, 1, K_AGENT, 1, 3'b111);
    read_answer("slverr_last", RespOkay, 0, RespSlvErr, 0, K_DMA_READ, 1, 3'b010);
    $display("rd_err_beat: %0d read events, %0d error ops, %0d fills", n_rd_events, n_err_ops,
             n_fill_done);
    if (n_rd_events != n_answer_events || n_rd_events != n_expect_rd_events)
      fail($sformatf("%0d read events, expected %0d", n_rd_events, n_answer_events));
    if (n_err_ops != n_answer_events)
      fail($sformatf("%0d error ops, expected %0d", n_err_ops, n_answer_events));
  endtask

  // EXOKAY is no error on R or B: reads answered EXOKAY on one or both
  // beats fill clean unless the other beat fails, and a write answered
  // EXOKAY is neither repeated nor logged, unlike one answered DECERR.
  task automatic t_exokay();
    logic [LineAddrW-1:0] line;
    int unsigned          n_aw;
    read_answer("exokay_first", RespExOkay, 0, RespOkay, 0, K_AGENT, 0, '0);
    read_answer("exokay_both", RespExOkay, 0, RespExOkay, 0, K_DMA_WRITE_PART, 0, '0);
    read_answer("exokay_last", RespOkay, 0, RespExOkay, 0, K_DMA_READ, 0, '0);
    read_answer("exokay_then_slverr", RespExOkay, 0, RespSlvErr, 0, K_AGENT, 1, 3'b010);
    read_answer("exokay_ruser", RespExOkay, 1, RespOkay, 0, K_DMA_READ, 1, 3'b101);

    line = fresh_line();
    n_aw = u_mem.aw_log.size();
    u_mem.force_wr_resp[line] = RespExOkay;
    alloc_wb(line, 0);
    wait_wb_idle();
    if (u_mem.aw_log.size() != n_aw + 1) fail("write answered EXOKAY was repeated");
    if (n_wr_events != 0 || n_lost_events != 0) fail("write answered EXOKAY was logged");
    if (u_mem.line_data[line] !== exp_mem[line] || u_mem.line_poison[line] != 2'b00)
      fail("write answered EXOKAY did not keep its line");
    issue_read(line, K_AGENT);
    wait_reads_idle();

    line = fresh_line();
    u_mem.force_wr_resp[line] = RespDecErr;
    alloc_wb(line, 0);
    wait_wb_idle();
    if (u_mem.aw_log.size() != n_aw + 3) fail("write answered DECERR not repeated once");
    if (n_wr_events != 1 || wr_err_syndrome != 16'(RespDecErr))
      fail($sformatf("%0d ERR_AXI_WRITE with syndrome %h for a DECERR write", n_wr_events,
                     wr_err_syndrome));
    if (u_mem.line_poison[line] != 2'b11) fail("repeated write without poison");

    $display("exokay: %0d read events, %0d error ops, %0d merge ops, %0d fills, %0d writes",
             n_rd_events, n_err_ops, n_mrg_ops, n_fill_done, u_mem.aw_log.size() - n_aw);
    if (n_rd_events != 2 || n_err_ops != 2 || n_mrg_ops != 1 || n_fill_done != 3)
      fail("EXOKAY reads: events, error ops, merge ops or fills differ from 2, 2, 1 and 3");
  endtask

  // streaming reads with the fixed 80-cycle memory, all fills ordinary
  task automatic t_stream();
    longint start;
    int     first;
    u_mem.fixed_lat = 80;
    u_mem.ready_pct = 100;
    rsp_ready_pct   = 100;
    pipe_pct        = 80;
    start           = cycles;
    first           = n_fill_done;
    for (int i = 0; i < 2000; i++) issue_read(fresh_line(), K_AGENT);
    wait_reads_idle();
    $display("stream: %0d fills in %0d cycles, %0.3f lines per cycle", n_fill_done - first,
             cycles - start, real'(n_fill_done - first) / real'(cycles - start));
    // the slice streaming target, which the memory side alone must carry
    if (real'(n_fill_done - first) / real'(cycles - start) < 0.4)
      fail("streaming fills below 0.4 lines per cycle");
  endtask

  // writebacks: order without errors, then random write errors
  task automatic t_wb();
    int n_aw;
    for (int i = 0; i < 600; i++) begin
      alloc_wb(fresh_line(), $urandom_range(30), $urandom_range(19) == 0);
      if ($urandom_range(3) == 0) @(negedge clk);
    end
    wait_wb_idle();
    n_aw = u_mem.aw_log.size();
    if (n_aw != data_order.size())
      fail($sformatf("%0d writes for %0d lines", n_aw, data_order.size()));
    foreach (data_order[i]) begin
      if (i < n_aw && u_mem.aw_log[i] != data_order[i]) begin
        fail($sformatf("write %0d to line %h, expected %h", i, u_mem.aw_log[i], data_order[i]));
        break;
      end
    end
    foreach (exp_mem[l]) begin
      if (u_mem.line_data[l] !== exp_mem[l]) fail($sformatf("memory line %h", l));
      if ((u_mem.line_poison[l] != 2'b00) != exp_poison[l])
        fail($sformatf("memory poison line %h", l));
    end

    // reads of lines just written back, with write errors
    u_mem.wr_err_pct = 4;
    for (int i = 0; i < 800; i++) begin
      logic [LineAddrW-1:0] l;
      l = fresh_line();
      alloc_wb(l, $urandom_range(40), $urandom_range(19) == 0);
      if ($urandom_range(1) == 0) issue_read(l, rand_kind());
    end
    wait_wb_idle();
    wait_reads_idle();
    $display("writebacks: %0d writes, %0d write errors, %0d write events, %0d lost",
             u_mem.aw_log.size(), u_mem.b_err_count, n_wr_events, n_lost_events);
    if (n_wr_events + n_lost_events != int'(u_mem.b_err_count))
      fail("write events do not match errors");
  endtask

  // DR-08: a read right behind the writeback of its line sees the new data
  task automatic t_dr08();
    u_mem.b_lat_min = 120;
    u_mem.b_lat_max = 200;
    for (int i = 0; i < 60; i++) begin
      logic [LineAddrW-1:0] l;
      l = fresh_line();
      alloc_wb(l, (i % 3 == 0) ? 25 : 0);
      issue_read(l, (i % 2 == 0) ? K_AGENT : K_DMA_READ);
      if (i % 4 == 0) wait_reads_idle();
    end
    wait_reads_idle();
    wait_wb_idle();
  endtask

  // one failed write: retried with poison, later reads return poison
  task automatic t_retry();
    logic [LineAddrW-1:0] a;
    int n_aw;
    a = LineAddrW'(32'h0020_0040);
    u_mem.force_wr_err[a] = 1;
    n_aw = u_mem.aw_log.size();
    alloc_wb(a, 3);
    wait_wb_idle();
    if (u_mem.aw_log.size() != n_aw + 2) fail("failed write not repeated once");
    if (u_mem.aw_user_log[n_aw] != 2'b00 || u_mem.aw_user_log[n_aw+1] != 2'b11)
      fail("retry without poison on both beats");
    if (u_mem.line_poison[a] != 2'b11) fail("memory not poisoned by the retry");
    if (n_wr_events != 1 || n_lost_events != 0 || lost_count != 0) fail("retry events");
    issue_read(a, K_AGENT);
    wait_reads_idle();
    if (n_err_ops != 1) fail("read after a retried write not poisoned");

    // a clean write heals the line
    alloc_wb(a, 0);
    wait_wb_idle();
    issue_read(a, K_AGENT);
    wait_reads_idle();
    if (n_err_ops != 1 || n_fill_done != 1) fail("healed line not served clean");
  endtask

  // Fifteen lines 4,096 lines apart lose both writes, which fills a table
  // that holds one record.
  task automatic fill_lost_table(logic [LineAddrW-1:0] base);
    for (int i = 1; i < 16; i++) begin
      logic [LineAddrW-1:0] l;
      l = base + LineAddrW'(i << 12);
      u_mem.force_wr_err[l] = 2;
      alloc_wb(l, 0);
    end
    wait_wb_idle();
    repeat (20) @(negedge clk);
    if (lost_count != 16) fail($sformatf("lost count %0d after 16 lines", lost_count));
  endtask

  // ERR_AXI_WRITE_LOST syndrome: bit 4 when the table held 16 records as
  // the failed retry was answered, bits 1:0 the bresp of the retry
  function automatic logic [15:0] lost_syndrome(bit full, logic [1:0] resp);
    return {11'd0, full, 2'b00, resp};
  endfunction

  task automatic check_lost_syndromes(int first, int count, bit full, logic [1:0] resp,
                                      string what);
    if (lost_syndromes.size() != first + count) begin
      fail($sformatf("%s: %0d ERR_AXI_WRITE_LOST records, expected %0d", what,
                     lost_syndromes.size(), first + count));
      return;
    end
    for (int i = first; i < first + count; i++) begin
      if (lost_syndromes[i] != lost_syndrome(full, resp))
        fail($sformatf("%s: ERR_AXI_WRITE_LOST %0d syndrome %h, expected %h", what, i,
                       lost_syndromes[i], lost_syndrome(full, resp)));
    end
  endtask

  // two failed writes: lost-line record, merge when full, software clear
  task automatic t_lost();
    logic [LineAddrW-1:0] b;
    logic [LineAddrW-1:0] base5;
    int unsigned          n_w;
    b = LineAddrW'(32'h0030_0000);

    // the write fails with SLVERR and its retry with DECERR
    u_mem.force_wr_err[b] = 1;
    n_w = u_mem.aw_user_log.size();
    alloc_wb(b, 0);
    while (u_mem.aw_user_log.size() == n_w) @(negedge clk);
    u_mem.force_wr_resp[b] = RespDecErr;
    wait_wb_idle();
    if (n_wr_events != 1 || n_lost_events != 1 || lost_count != 1)
      fail("lost-line events or count");
    if (wr_err_syndrome != 16'(RespSlvErr))
      fail($sformatf("ERR_AXI_WRITE syndrome %h", wr_err_syndrome));
    check_lost_syndromes(0, 1, 0, RespDecErr, "empty table");
    issue_read(b, K_AGENT, 1);
    wait_reads_idle();
    if (n_err_ops != 1) fail("read of a lost line not poisoned");

    fill_lost_table(LineAddrW'(32'h0040_0000));
    check_lost_syndromes(1, 15, 0, RespSlvErr, "table filling");

    // a 17th line widens the nearest record to an aligned block of four
    base5 = LineAddrW'(32'h0040_0000 + (5 << 12));
    u_mem.force_wr_err[base5+3] = 2;
    alloc_wb(base5 + 3, 0);
    wait_wb_idle();
    repeat (40) @(negedge clk);
    if (lost_count != 16) fail($sformatf("lost count %0d after merge", lost_count));
    check_lost_syndromes(16, 1, 1, RespSlvErr, "full table");
    if (!ref_covers(base5 + 1) || ref_covers(base5 + 4)) fail("reference merge");
    issue_read(base5 + 1, K_AGENT, 1);
    issue_read(base5 + 2, K_DMA_READ, 1);
    issue_read(base5 + 4, K_AGENT);
    issue_read(LineAddrW'(32'h0040_0000 + (7 << 12) + 1), K_AGENT);
    wait_reads_idle();
    if (n_err_ops != 3 || n_fill_done != 2)
      fail($sformatf("merged block reads: %0d poisoned, %0d clean", n_err_ops, n_fill_done));

    // software clear
    @(negedge clk);
    lost_clear = 1'b1;
    @(negedge clk);
    lost_clear = 1'b0;
    ref_base.delete();
    ref_size.delete();
    lost_last_change = -1000;
    if (lost_count != 0) fail("lost table not cleared");
    issue_read(base5 + 1, K_AGENT);
    wait_reads_idle();
    if (n_err_ops != 3 || n_fill_done != 3) fail("read after clear not served clean");
  endtask

  // A software clear in the cycle in which the table holds the insert of a
  // lost line in the given state. The line must stay recorded, and it must
  // be the only record left.
  task automatic clear_during_insert(logic [LineAddrW-1:0] line, logic [2:0] insert_state);
    int unsigned waited;
    u_mem.force_wr_err[line] = 2;
    alloc_wb(line, 0);
    waited = 0;
    while (dut.u_wb.u_lost.state != insert_state) begin
      @(negedge clk);
      waited++;
      if (waited > 2000) begin
        fail($sformatf("insert of %h never reached state %0d", line, insert_state));
        return;
      end
    end
    lost_clear = 1'b1;
    @(negedge clk);
    lost_clear = 1'b0;
    ref_base.delete();
    ref_size.delete();
    ref_base.push_back(line);
    ref_size.push_back(0);
    lost_last_change = cycles;
    wait_wb_idle();
    repeat (40) @(negedge clk);
    if (lost_count != 1)
      fail($sformatf("lost count %0d after a clear in insert state %0d", lost_count, insert_state));
    issue_read(line, K_AGENT, 1);
    wait_reads_idle();
  endtask

  // a clear meets an insert that places, scans a full table and finishes
  task automatic t_lost_clear();
    logic [LineAddrW-1:0] far;
    far = LineAddrW'(32'h0070_0000);

    clear_during_insert(far, 3'd1);
    if (n_err_ops != 1) fail("line placed in the clear's cycle read clean");
    check_lost_syndromes(0, 1, 0, RespSlvErr, "empty table");

    fill_lost_table(LineAddrW'(32'h0050_0000));
    check_lost_syndromes(1, 15, 0, RespSlvErr, "table filling");
    clear_during_insert(far + 1, 3'd2);
    if (n_err_ops != 2) fail("line scanned in the clear's cycle read clean");
    check_lost_syndromes(16, 1, 1, RespSlvErr, "full table");

    clear_during_insert(far + 2, 3'd4);
    if (n_err_ops != 3) fail("finished line read clean after the clear");
    check_lost_syndromes(17, 1, 0, RespSlvErr, "table cleared");
  endtask

  // Reset in mid-traffic, then an access in the first cycle after it. The
  // testbench drops its own state with the reset and moves to fresh lines,
  // because writes caught by the reset leave memory undefined for theirs.
  task automatic t_reset();
    for (int round = 0; round < 3; round++) begin
      fork
        begin : traffic
          u_mem.wr_err_pct = 3;
          u_mem.rd_err_pct = 2;
          forever begin
            logic [LineAddrW-1:0] l;
            l = fresh_line();
            if ($urandom_range(2) == 0) alloc_wb(l, $urandom_range(30));
            else issue_read(l, rand_kind());
          end
        end
        begin
          repeat (300 + $urandom_range(400)) @(negedge clk);
        end
      join_any
      disable fork;

      // reset for a few cycles with everything in flight
      mem_rd_valid   = 1'b0;
      wb_alloc_valid = 1'b0;
      rst_n          = 1'b0;
      epoch++;
      $display("[%0d] reset with %0d reads and %0d writebacks live", cycles, reads_live, wb_live);
      repeat (3 + $urandom_range(5)) @(negedge clk);
      foreach (trk[t]) trk[t].busy = 0;
      n_expect_readback = n_readback;
      rb_wait.delete();
      rb_flight.delete();
      wb_data_q.delete();
      wb_pending_line.delete();
      op_q.delete();
      rd_err_exp.delete();
      exp_mem.delete();
      exp_poison.delete();
      ref_base.delete();
      ref_size.delete();
      retry_due.delete();
      wr_err_exp.delete();
      b_seen    = u_mem.b_line_log.size();
      tb_live   = 0;
      line_base += 32'h0001_0000;

      // First cycle out of reset: every port is still closed. The next
      // cycle takes a writeback and a read at once.
      rst_n = 1'b1;
      if (mem_rd_avail || wb_alloc_avail || m_axi_rready)
        fail("a port is open in the first cycle after reset");
      @(negedge clk);
      if (!mem_rd_avail || !wb_alloc_avail)
        fail("ports still closed in the second cycle after reset");
      if (op_valid || rsp_valid || dma_rsp_valid || fill_done_valid || m_axi_arvalid || m_axi_awvalid)
        fail("outputs active after reset");
      begin
        logic [LineAddrW-1:0] l;
        l = fresh_line();
        alloc_wb(l, 0);
        issue_read(l, K_AGENT);
        issue_read(fresh_line(), K_DMA_READ);
      end

      // ordinary work afterwards
      u_mem.wr_err_pct = 0;
      u_mem.rd_err_pct = 0;
      for (int i = 0; i < 300; i++) begin
        logic [LineAddrW-1:0] l;
        l = fresh_line();
        if (i % 3 == 0) alloc_wb(l, $urandom_range(10));
        issue_read(l, rand_kind());
      end
      wait_reads_idle();
      wait_wb_idle();
    end
  endtask

  // Fenced requesters: fenced before the miss, then while the reads are in
  // flight. Every fill of a fenced agent must come back as an op naming the
  // fence, and none as a Data response.
  task automatic t_fence();
    int unsigned seen_fenced;
    u_mem.rd_err_pct = 2;
    u_mem.ruser_pct  = 1;
    fence            = 12'b0100_0010_0101;
    for (int i = 0; i < 400; i++) issue_read(fresh_line(), rand_kind());
    wait_reads_idle();
    if (n_fenced_ops == 0) fail("no fenced fill before the miss");
    seen_fenced     = n_fenced_ops;

    // memory slower than the issue loop, so every read is still out
    fence           = '0;
    u_mem.fixed_lat = 300;
    for (int i = 0; i < 40; i++) issue_read(fresh_line(), (i % 4 == 3) ? K_DMA_READ : K_AGENT);
    fence = 12'b1010_1100_1010;
    wait_reads_idle();
    if (n_fenced_ops == seen_fenced) fail("no fenced fill for a fence set during the miss");

    // released agents are answered as usual
    fence           = '0;
    u_mem.fixed_lat = 0;
    seen_fenced     = n_fenced_ops;
    for (int i = 0; i < 200; i++) issue_read(fresh_line(), K_AGENT);
    wait_reads_idle();
    if (n_fenced_ops != seen_fenced) fail("fenced fill after the release");
    $display("fence: %0d fenced fills, %0d ops, %0d responses", n_fenced_ops, n_ops, n_rsp);
  endtask

  // Fills of a set with the loss flag, mixed with AXI errors: poisoned and
  // dirty ops, also for a full-mask DMA write, which the pipeline ends clean.
  task automatic t_loss();
    u_mem.rd_err_pct = 3;
    u_mem.ruser_pct  = 2;
    for (int i = 0; i < 600; i++) issue_read(fresh_line(), rand_kind(), 0, $urandom_range(2) == 0);
    wait_reads_idle();
    $display("loss: %0d dirty ops, %0d error ops, %0d of full-mask writes", n_dirty_ops, n_err_ops,
             n_full_loss_ops);
    if (n_dirty_ops == 0 || n_full_loss_ops == 0) fail("loss-flag fills not exercised");
    if (n_dirty_ops >= n_err_ops) fail("no clean error op from an AXI error");
  endtask

  // A second writeback of a line that still has an entry. The newer data
  // must be what memory keeps, whatever happens to the older write.
  task automatic wb_twice(logic [LineAddrW-1:0] line, int unsigned errors, bit wait_aw,
                          int first_delay, bit exp_poisoned);
    int unsigned aw_before;
    int unsigned lost_before;
    logic [LineW-1:0] newer;
    aw_before   = u_mem.aw_log.size();
    lost_before = lost_count;
    if (errors != 0) u_mem.force_wr_err[line] = errors;
    alloc_wb(line, first_delay);
    if (wait_aw) begin
      while (u_mem.aw_log.size() == aw_before) @(negedge clk);
    end
    alloc_wb(line, 0);
    newer = exp_mem[line];
    wait_wb_idle();
    if (u_mem.line_data[line] !== newer) fail($sformatf("line %h: older data won", line));
    if ((u_mem.line_poison[line] != 2'b00) != exp_poisoned)
      fail($sformatf("line %h: memory poison %b", line, u_mem.line_poison[line]));
    if (lost_count != lost_before) fail($sformatf("line %h recorded lost", line));

    // a read of the line now sees the newer data
    exp_poison[line] = exp_poisoned;
    issue_read(line, K_AGENT);
    wait_reads_idle();
  endtask

  task automatic t_wb_order();
    u_mem.b_lat_min = 150;
    u_mem.b_lat_max = 200;
    // older write fails after the newer one is on its way
    wb_twice(LineAddrW'(32'h0050_0000), 1, 1, 0, 0);
    // older data lands last and must not be written
    begin
      int unsigned aw_before;
      aw_before = u_mem.aw_log.size();
      wb_twice(LineAddrW'(32'h0050_0040), 0, 0, 40, 0);
      if (u_mem.aw_log.size() != aw_before + 1) fail("older entry written after the newer one");
    end
    // both first writes fail: the older retry is dropped, the newer retry
    // poisons memory, and no line is recorded lost
    wb_twice(LineAddrW'(32'h0050_0080), 2, 1, 0, 1);
    // mixed traffic on a few lines, each written back again while pending
    u_mem.b_lat_min  = 5;
    u_mem.b_lat_max  = 80;
    u_mem.wr_err_pct = 10;
    for (int i = 0; i < 300; i++) begin
      logic [LineAddrW-1:0] l;
      l = LineAddrW'(32'h0060_0000 + $urandom_range(7));
      alloc_wb(l, $urandom_range(3));
    end
    wait_wb_idle();
    for (int i = 0; i < 8; i++) begin
      logic [LineAddrW-1:0] l;
      l = LineAddrW'(32'h0060_0000 + i);
      if (exp_mem.exists(l) && !ref_covers(l) && u_mem.line_data[l] !== exp_mem[l])
        fail($sformatf("line %h: memory does not hold the last writeback", l));
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "mem_axi";
    if (!$value$plusargs("test=%s", test_kind)) test_kind = "mem_axi";
    if ($value$plusargs("name=%s", test_name)) $display("running %s as %s", test_kind, test_name);
    rst_n           = 1'b0;
    pipe_set        = '0;
    pipe_way        = '0;
    pipe_wdata      = '0;
    wb_alloc_valid  = 1'b0;
    wb_alloc_line   = '0;
    wb_data_valid   = 1'b0;
    wb_data_id      = '0;
    wb_data         = '0;
    wb_data_poison  = 1'b0;
    lost_clear      = 1'b0;
    wb_reserve_valid = 1'b0;
    wb_set_valid    = 1'b0;
    wb_set_line     = '0;
    wb_set_source   = '0;
    wb_set_data     = '0;
    fence           = '0;
    mem_rd_valid    = 1'b0;
    mem_rd_trk      = '0;
    mem_rd_line     = '0;
    mem_rd_set      = '0;
    mem_rd_way      = '0;
    mem_rd_to_dma   = 1'b0;
    mem_rd_rsp      = '0;
    mem_rd_dma_rsp  = '0;
    mem_rd_needs_op = 1'b0;
    mem_rd_dma_full = 1'b0;
    foreach (trk[t]) trk[t].busy = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    case (test_kind)
      "mem_axi":      t_axi();
      "mem_stream":   t_stream();
      "mem_wb":       t_wb();
      "mem_dr08":     t_dr08();
      "mem_retry":    t_retry();
      "mem_lost":     t_lost();
      "mem_lost_clear": t_lost_clear();
      "mem_reset":    t_reset();
      "mem_fence":    t_fence();
      "mem_loss":     t_loss();
      "mem_wb_order": t_wb_order();
      "mem_op_queue": t_op_queue();
      "mem_fb_parity": t_fb_parity();
      "mem_fb_late_parity": t_fb_late_parity();
      "mem_set_drop": t_set_drop();
      "mem_rd_err_beat": t_rd_err_beat();
      "mem_exokay":   t_exokay();
      default:        fail($sformatf("unknown test %s", test_name));
    endcase

    repeat (20) @(negedge clk);
    if (tb_live != 0 || reads_live != 0)
      fail($sformatf("credits not returned: %0d / %0d", tb_live, reads_live));
    if (n_readback != n_expect_readback)
      fail($sformatf("%0d fills read back, %0d expected", n_readback, n_expect_readback));

    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", test_name, errors);
      $fatal(1);
    end
  end

endmodule
