// ============================================================================
// slice_tb.sv : directed slice test against a simple memory model
// ============================================================================

module slice_tb;

  import eyd_pkg::*;
  import slice_tb_pkg::*;

  localparam int unsigned Sets = 256;
  localparam int unsigned Watchdog = 30000;
  localparam int unsigned HitBudget = 7;
  localparam int unsigned RspWait = 3000;
  localparam int unsigned RecallHold = 800;

  // Egress, ingress and the crossbar put at least three cycles between a
  // response leaving the slice and the same agent's next request. The
  // +turn=<n> plusarg shortens this to probe the tracker release.
  int unsigned agent_turn;

  initial begin
    if (!$value$plusargs("turn=%d", agent_turn)) agent_turn = 3;
  end

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                           req_valid;
  logic                           req_ready;
  msg_t                           req_msg;
  logic          [NumSources-1:0] src_full;
  logic                           rsp_in_valid;
  msg_t                           rsp_in_msg;
  logic                           dma_valid;
  logic                           dma_ready;
  dma_line_t                      dma_msg;
  logic                           fwd_valid;
  logic                           fwd_ready;
  fwd_t                           fwd_msg;
  logic                           rsp_valid;
  logic                           rsp_ready;
  rsp_t                           rsp_msg;
  logic                           dma_rsp_valid;
  logic                           dma_rsp_ready;
  dma_line_rsp_t                  dma_rsp_msg;

  logic                           arvalid;
  logic                           arready;
  logic          [    AxiIdW-1:0] arid;
  logic          [     AddrW-1:0] araddr;
  logic          [           7:0] arlen;
  logic          [           2:0] arsize;
  logic          [           1:0] arburst;
  logic                           rvalid;
  logic                           rready;
  logic          [    AxiIdW-1:0] rid;
  logic          [  AxiDataW-1:0] rdata;
  logic          [           1:0] rresp;
  logic                           rlast;
  logic                           ruser;
  logic                           awvalid;
  logic                           awready;
  logic          [    AxiIdW-1:0] awid;
  logic          [     AddrW-1:0] awaddr;
  logic          [           7:0] awlen;
  logic          [           2:0] awsize;
  logic          [           1:0] awburst;
  logic                           wvalid;
  logic                           wready;
  logic          [  AxiDataW-1:0] wdata;
  logic          [  AxiStrbW-1:0] wstrb;
  logic                           wlast;
  logic                           wuser;
  logic                           bvalid;
  logic                           bready;
  logic          [    AxiIdW-1:0] bid;
  logic          [           1:0] bresp;

  cfg_t                           cfg;
  logic                           mnt_valid;
  maint_op_e                      mnt_op;
  logic          [ LineAddrW-1:0] mnt_start;
  logic          [ LineAddrW-1:0] mnt_end;
  logic          [      SetW-1:0] mnt_set;
  logic                           mnt_ready;
  logic                           mnt_done;
  logic                           dir_valid;
  logic          [      WayW-1:0] dir_way;
  dir_entry_t                     dir_entry;
  logic          [     RripW-1:0] dir_rrip;
  logic          [ NumAgents-1:0] fence_req;
  logic                           sweep_busy;
  logic          [        TrkW:0] trk_live;
  logic          [       WbIdW:0] wb_live;
  logic          [        TrkW:0] reads_live;
  logic          [          31:0] scrub_count;
  logic                           err_valid;
  logic                           err_ready;
  err_event_t                     err_ev;

  eyd_slice #(
    .Sets   (Sets),
    .SliceId('0)
  ) u_dut (
    .clk          (clk),
    .rst_n        (rst_n),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_msg      (req_msg),
    .req_dup      (1'b0),
    .src_full     (src_full),
    .rsp_in_valid (rsp_in_valid),
    .rsp_in_msg   (rsp_in_msg),
    .dma_valid    (dma_valid),
    .dma_ready    (dma_ready),
    .dma_msg      (dma_msg),
    .fwd_valid    (fwd_valid),
    .fwd_ready    (fwd_ready),
    .fwd_msg      (fwd_msg),
    .rsp_valid    (rsp_valid),
    .rsp_ready    (rsp_ready),
    .rsp_msg      (rsp_msg),
    .dma_rsp_valid(dma_rsp_valid),
    .dma_rsp_ready(dma_rsp_ready),
    .dma_rsp_msg  (dma_rsp_msg),
    .m_axi_arvalid(arvalid),
    .m_axi_arready(arready),
    .m_axi_arid   (arid),
    .m_axi_araddr (araddr),
    .m_axi_arlen  (arlen),
    .m_axi_arsize (arsize),
    .m_axi_arburst(arburst),
    .m_axi_rvalid (rvalid),
    .m_axi_rready (rready),
    .m_axi_rid    (rid),
    .m_axi_rdata  (rdata),
    .m_axi_rresp  (rresp),
    .m_axi_rlast  (rlast),
    .m_axi_ruser  (ruser),
    .m_axi_awvalid(awvalid),
    .m_axi_awready(awready),
    .m_axi_awid   (awid),
    .m_axi_awaddr (awaddr),
    .m_axi_awlen  (awlen),
    .m_axi_awsize (awsize),
    .m_axi_awburst(awburst),
    .m_axi_wvalid (wvalid),
    .m_axi_wready (wready),
    .m_axi_wdata  (wdata),
    .m_axi_wstrb  (wstrb),
    .m_axi_wlast  (wlast),
    .m_axi_wuser  (wuser),
    .m_axi_bvalid (bvalid),
    .m_axi_bready (bready),
    .m_axi_bid    (bid),
    .m_axi_bresp  (bresp),
    .cfg          (cfg),
    .mnt_valid    (mnt_valid),
    .mnt_ready    (mnt_ready),
    .mnt_op       (mnt_op),
    .mnt_all      (1'b0),
    .mnt_start    (mnt_start),
    .mnt_end      (mnt_end),
    .mnt_agents   ('0),
    .mnt_set      (mnt_set),
    .mnt_done     (mnt_done),
    .dir_valid    (dir_valid),
    .dir_way      (dir_way),
    .dir_entry    (dir_entry),
    .dir_rrip     (dir_rrip),
    .fence_req    (fence_req),
    .sweep_busy   (sweep_busy),
    .trk_live     (trk_live),
    .wb_live      (wb_live),
    .reads_live   (reads_live),
    .scrub_count  (scrub_count),
    .err_valid    (err_valid),
    .err_ready    (err_ready),
    .err_ev       (err_ev)
  );

  slice_axi_mem u_mem (
    .clk    (clk),
    .rst_n  (rst_n),
    .arvalid(arvalid),
    .arready(arready),
    .arid   (arid),
    .araddr (araddr),
    .arlen  (arlen),
    .arsize (arsize),
    .arburst(arburst),
    .rvalid (rvalid),
    .rready (rready),
    .rid    (rid),
    .rdata  (rdata),
    .rresp  (rresp),
    .rlast  (rlast),
    .ruser  (ruser),
    .awvalid(awvalid),
    .awready(awready),
    .awid   (awid),
    .awaddr (awaddr),
    .awlen  (awlen),
    .awsize (awsize),
    .awburst(awburst),
    .wvalid (wvalid),
    .wready (wready),
    .wdata  (wdata),
    .wstrb  (wstrb),
    .wlast  (wlast),
    .wuser  (wuser),
    .bvalid (bvalid),
    .bready (bready),
    .bid    (bid),
    .bresp  (bresp)
  );

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // a test can drive the whole configuration, as the register file would
  cfg_t                 cfg_over;
  bit                   cfg_over_on;

  // fences written by a test, as the register block would
  logic [NumAgents-1:0] fence;

  always_comb begin
    cfg                = '0;
    cfg.way_mask       = {NumPartitions{16'hffff}};
    cfg.way_mask[1]    = 16'h0001;
    cfg.way_mask[2]    = 16'h0003;
    cfg.allowed_parts  = {NumSources{8'hff}};
    cfg.quota          = {NumSources{7'(QuotaReset)}};
    cfg.fwd_timeout    = 16'(FwdTimeoutReset);
    cfg.egress_timeout = 16'(EgressTimeoutReset);
    cfg.fence          = fence;
    if (cfg_over_on) cfg = cfg_over;
  end

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  int unsigned errors;
  string       first_error;
  string       test_name;

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "slice_smoke";
  end

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
  endfunction

  // ==========================================================================
  // Agent models: private copies and answers to forwards
  // ==========================================================================

  logic            [LineW-1:0] copy         [NumAgents] [logic [LineAddrW-1:0]];
  logic                        copy_dirty   [NumAgents] [logic [LineAddrW-1:0]];
  msg_t                        answer_q     [        $];
  rsp_t                        rsp_q        [        $];
  longint unsigned             rsp_cycle_q  [        $];
  fwd_t                        ack_q        [        $];
  int unsigned                 answers_sent;

  // answers of an agent for one line can be held back and released later
  bit                          hold_on      [NumAgents];
  logic            [LineAddrW-1:0] hold_line [NumAgents];
  bit                          hold_all     [NumAgents];
  msg_t                        held_q       [        $];
  longint unsigned             answered     [NumAgents] [logic [LineAddrW-1:0]];
  longint unsigned             data_seen    [NumAgents] [logic [LineAddrW-1:0]];
  bit                          fast_answers;
  bit                          auto_copy;

  // an agent that is granted one of these lines writes it at once
  logic            [LineW-1:0] write_on_grant [NumAgents] [logic [LineAddrW-1:0]];

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid && rsp_ready) begin
        rsp_q.push_back(rsp_msg);
        rsp_cycle_q.push_back(cycle);
        if (auto_copy && (rsp_msg.opcode == OP_DATA_RSP)) begin
          logic [LineAddrW-1:0] line;
          line                       = rsp_msg.addr[AddrW-1:LineOffW];
          copy[rsp_msg.dest][line]       = rsp_msg.data;
          copy_dirty[rsp_msg.dest][line] = 1'b0;
          data_seen[rsp_msg.dest][line]  = cycle;
          if (write_on_grant[rsp_msg.dest].exists(line) && (rsp_msg.grant == GRANT_M)) begin
            copy[rsp_msg.dest][line]       = write_on_grant[rsp_msg.dest][line];
            copy_dirty[rsp_msg.dest][line] = 1'b1;
            write_on_grant[rsp_msg.dest].delete(line);
          end
        end
      end

      if (dma_rsp_valid && dma_rsp_ready) begin
        if (test_name inside {"slice_dma_mask", "slice_dma_shared", "slice_dma_evict",
                              "slice_dma_poison", "slice_buf_parity_poison",
                              "slice_buf_parity_port3", "slice_victim_replay",
                              "slice_proto_err_port3", "slice_fill_tag_double_dma",
                              "slice_merge_tag_double_peer"})
          dma_rsp_q.push_back(dma_rsp_msg);
        else fail("unexpected DMA response");
      end

      if (err_valid && err_ready) begin
        if (axi_err_on && (err_ev.cls == ERR_AXI_READ) &&
            (err_ev.addr[AddrW-1:LineOffW] == u_mem.err_line)) begin
          axi_err_events++;
        end else if ((test_name inside {"slice_dma_poison", "slice_buf_parity_poison",
                                        "slice_buf_parity_port3"}) &&
                     (err_ev.cls == ERR_BUF_PARITY) &&
                     (err_ev.addr[AddrW-1:LineOffW] == buf_err_line)) begin
          buf_err_events++;
          // the event names the DMA port of the write as its source
          if (!err_ev.source_valid || (err_ev.source != SourceW'(NumAgents + buf_err_port)))
            fail($sformatf("ERR_BUF_PARITY source %0d valid %0d, expected DMA port %0d",
                           err_ev.source, err_ev.source_valid, buf_err_port));
        end else if ((test_name inside {"slice_lb_owner_parity", "slice_lb_victim_parity"}) &&
                     (err_ev.cls == ERR_BUF_PARITY) &&
                     (err_ev.addr[AddrW-1:LineOffW] == buf_err_line)) begin
          buf_err_events++;
        end else if ((test_name inside {"slice_set_recall_data", "slice_set_recall_foreign",
                                        "slice_proto_err_port3", "slice_cpl_tag_double",
                                        "slice_flush_tag_double", "slice_cpl_tag_double_peer",
                                        "slice_fill_tag_double", "slice_fill_tag_double_dma",
                                        "slice_merge_tag_double_peer",
                                        "slice_lost_tag_double_peer", "slice_cpl_park_recall",
                                        "slice_cpl_park_wb", "slice_fill_restart_recall"}) &&
                     (err_ev.cls inside {ERR_TAG_DOUBLE, ERR_SET_LOSS})) begin
          if (err_ev.cls == ERR_SET_LOSS) set_loss_events++;
          else tag_double_events++;
        end else if ((test_name inside {"slice_fill_tag_double", "slice_fill_restart_recall"}) &&
                     (err_ev.cls == ERR_AXI_READ) &&
                     (err_ev.addr[AddrW-1:LineOffW] == cpl_line)) begin
          fill_axi_events++;
        end else if ((test_name == "slice_lost_tag_double_peer") &&
                     (err_ev.cls == ERR_AXI_READ) &&
                     ((err_ev.addr[AddrW-1:LineOffW] == cpl_line) ||
                      (err_ev.addr[AddrW-1:LineOffW] == line_of(LineLostSecond)))) begin
          lost_axi_events++;
        end else if ((test_name == "slice_set_recall_foreign") &&
                     (err_ev.cls == ERR_UNEXPECTED) &&
                     (err_ev.addr == LineSetForeign)) begin
          foreign_events++;
        end else begin
          fail($sformatf("error event class %0d addr %h source %0d syndrome %h", err_ev.cls,
                         err_ev.addr, err_ev.source, err_ev.syndrome));
        end
      end

      if (!u_dut.pipe_adv && !sweep_busy) stall_cycles++;
      if (u_dut.pipe_adv && u_dut.u_tag_pipe.t2_valid && u_dut.u_tag_pipe.t2_tag_ovr) begin
        set_bypasses++;
      end

      if (fwd_valid && fwd_ready) begin
        logic [LineAddrW-1:0] line;
        line = fwd_msg.addr[AddrW-1:LineOffW];
        for (int a = 0; a < NumAgents; a++) begin
          if (fwd_msg.dest[a]) begin
            case (fwd_msg.opcode)
              OP_PUT_ACK: ack_q.push_back(fwd_msg);
              OP_INV: begin
                queue_answer(make_msg(
                             OP_INV_ACK, a, fwd_msg.tid, '0, fwd_msg.addr, 1'b0, 1'b0, '0));
                copy[a].delete(line);
                copy_dirty[a].delete(line);
              end
              OP_FWD_GETS, OP_FWD_GETM: begin
                if (!copy[a].exists(line)) begin
                  fail($sformatf("forward %h to agent %0d without a copy", fwd_msg.addr, a));
                end else begin
                  queue_answer(make_msg(
                                     OP_DATA,
                                     a,
                                     fwd_msg.tid,
                                     '0,
                                     fwd_msg.addr,
                                     1'b1,
                                     copy_dirty[a][line],
                                     copy[a][line]
                                     ));
                  if (fwd_msg.opcode == OP_FWD_GETM) begin
                    copy[a].delete(line);
                    copy_dirty[a].delete(line);
                  end else begin
                    copy_dirty[a][line] = 1'b0;
                  end
                end
              end
              OP_INV_SET: begin
                logic [LineAddrW-1:0] recalled[$];
                // the queue is static in this block, so it is emptied for every agent
                recalled.delete();
                foreach (copy[a][l]) begin
                  if ((l[7:0] == fwd_msg.inv_set[7:0]) &&
                      (slice_of({l, 6'd0}) == fwd_msg.inv_slice)) begin
                    recalled.push_back(l);
                  end
                end
                // a line of the set index that belongs to another slice
                if ((test_name == "slice_set_recall_foreign") && (a == 2)) begin
                  queue_answer(make_msg(OP_INV_SET_DATA, a, fwd_msg.tid, '0, LineSetForeign,
                                        1'b1, 1'b1, agent_line(line_of(LineSetForeign), 34)));
                end
                foreach (recalled[i]) begin
                  if (copy_dirty[a][recalled[i]]) begin
                    queue_answer(make_msg(OP_INV_SET_DATA, a, fwd_msg.tid, '0,
                                          {recalled[i], 6'd0}, 1'b1, 1'b1,
                                          copy[a][recalled[i]]));
                  end
                  copy[a].delete(recalled[i]);
                  copy_dirty[a].delete(recalled[i]);
                end
                queue_answer(make_msg(OP_INV_SET_ACK, a, fwd_msg.tid, '0, fwd_msg.addr, 1'b0,
                                      1'b0, '0));
              end
              default:    fail($sformatf("unexpected forward opcode %h", fwd_msg.opcode));
            endcase
          end
        end
      end
    end
  end

  function automatic void queue_answer(msg_t msg);
    int unsigned a;
    a = int'(msg.source);
    if (hold_all[a] || (hold_on[a] && (hold_line[a] == msg.addr[AddrW-1:LineOffW]))) begin
      held_q.push_back(msg);
    end else begin
      answer_q.push_back(msg);
    end
  endfunction

  function automatic void release_hold(int unsigned agent);
    hold_on[agent]  = 0;
    hold_all[agent] = 0;
    for (int i = 0; i < held_q.size(); i++) begin
      if (int'(held_q[i].source) == agent) begin
        answer_q.push_back(held_q[i]);
        held_q.delete(i);
        i--;
      end
    end
  endfunction

  // the held answers of a fenced agent are never sent
  function automatic void drop_held(int unsigned agent);
    hold_on[agent]  = 0;
    hold_all[agent] = 0;
    for (int i = 0; i < held_q.size(); i++) begin
      if (int'(held_q[i].source) == agent) begin
        held_q.delete(i);
        i--;
      end
    end
  endfunction

  function automatic int unsigned held_count(int unsigned agent);
    int unsigned n;
    n = 0;
    foreach (held_q[i]) if (int'(held_q[i].source) == agent) n++;
    return n;
  endfunction

  // one answer per cycle, a few cycles after its forward
  always @(negedge clk) begin
    rsp_in_valid = 1'b0;
    rsp_in_msg   = '0;
    if (rst_n && answer_q.size() != 0 && (fast_answers || (cycle % 3 == 0))) begin
      rsp_in_valid = 1'b1;
      rsp_in_msg   = answer_q.pop_front();
      answered[rsp_in_msg.source][rsp_in_msg.addr[AddrW-1:LineOffW]] = cycle;
      answers_sent++;
    end
  end

  // pipeline trace at P, with +trace
  bit trace_on;

  initial trace_on = $test$plusargs("trace");

  // +axi_err runs the memory read error sequence instead
  bit          axi_err_on;
  int unsigned axi_err_events;
  int unsigned fill_axi_events;
  int unsigned tag_double_events;
  int unsigned set_loss_events;
  int unsigned foreign_events;
  int unsigned buf_err_events;

  // array writes of the set of buf_err_line, and how many were poisoned
  logic [LineAddrW-1:0] buf_err_line;
  int unsigned          buf_err_port;
  int unsigned          buf_line_writes;
  int unsigned          buf_line_poisoned;

  // The array takes its controls a cycle ahead of the write data, so the
  // poison flag is read in the cycle after the controls.
  bit buf_line_write_next;

  always @(posedge clk) begin
    if (rst_n && buf_line_write_next) begin
      buf_line_writes++;
      if (u_dut.u_data_if.pipe_wpoison) buf_line_poisoned++;
    end
    buf_line_write_next = rst_n && u_dut.u_data_if.pipe_valid && u_dut.u_data_if.pipe_write &&
                          (u_dut.u_data_if.pipe_set[7:0] == buf_err_line[7:0]);
  end
  int unsigned stall_cycles;
  int unsigned set_bypasses;

  initial axi_err_on = $test$plusargs("axi_err");

  // with +stall the forward and response planes refuse at random
  bit          stall_on;
  int unsigned stall_seed;
  int unsigned ready_pct;

  initial begin
    stall_on = $test$plusargs("stall");
    if (!$value$plusargs("seed=%d", stall_seed)) stall_seed = 1;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 30;
    void'($urandom(stall_seed));
  end

  always @(negedge clk) begin
    if (stall_on) begin
      rsp_ready = ($urandom_range(0, 99) < ready_pct);
      fwd_ready = ($urandom_range(0, 99) < ready_pct);
    end
  end

  always @(posedge clk) begin
    if (trace_on && rst_n && u_dut.p_valid && u_dut.pipe_adv) begin
      $display(
          "[%0d] P kind %0d trk %0d/%0d op %h src %0d line %h hit %0d way %0d act %0d dir_wr %0d vic %0d mem %0d fwd %0d rsp %0d",
          cycle, u_dut.p_op.kind, u_dut.p_op.trk_valid, u_dut.p_op.trk, u_dut.p_op.opcode,
          u_dut.p_op.source, u_dut.p_op.line, u_dut.u_pipe_p.hit, u_dut.u_pipe_p.hit_way,
          u_dut.u_pipe_p.pout.trk_action, u_dut.u_pipe_p.pout.dir_write,
          u_dut.u_pipe_p.pout.vic_trk_alloc, u_dut.u_pipe_p.pout.mem_read,
          u_dut.u_pipe_p.pout.fwd_valid, u_dut.u_pipe_p.pout.rsp_valid);
    end
  end

  // ==========================================================================
  // Victim head check at P
  // ==========================================================================

  // A victim tracker chosen at P heads its line until its own completion
  // retires at P. An op that may start a transaction on that line and
  // reaches P in between must park behind the victim. The op in P in the
  // cycle after the retirement is free to proceed.
  logic [TrkW-1:0] victim_trk [logic [LineAddrW-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      victim_trk.delete();
    end else if (u_dut.p_valid && u_dut.pipe_adv) begin
      op_t                  op;
      logic [LineAddrW-1:0] retired[$];
      op = u_dut.p_op;
      if (op.trk_valid && (op.kind inside {OPK_REQ, OPK_DMA, OPK_REPLAY}) &&
          victim_trk.exists(op.line) && (victim_trk[op.line] != op.trk) &&
          (u_dut.u_pipe_p.pout.trk_action != TRK_PARK_HEAD)) begin
        fail($sformatf("op of tracker %0d on line %h passed P while victim tracker %0d heads it",
                       op.trk, op.line, victim_trk[op.line]));
      end
      if (op.trk_valid && (op.kind == OPK_COMPLETE) &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_RETIRE)) begin
        foreach (victim_trk[line]) if (victim_trk[line] == op.trk) retired.push_back(line);
        foreach (retired[i]) victim_trk.delete(retired[i]);
      end
      if (u_dut.u_pipe_p.pout.vic_trk_alloc) begin
        victim_trk[u_dut.u_pipe_p.vic_line] = u_dut.u_trk_if.vic_id;
      end
    end
  end

  // An op that may start a transaction fires at P in the cycle in which a
  // victim tracker of its line retires.
  int unsigned stale_meets;

  always @(posedge clk) begin
    if (rst_n && u_dut.p_valid && u_dut.pipe_adv && u_dut.p_op.trk_valid &&
        (u_dut.p_op.kind inside {OPK_REQ, OPK_DMA, OPK_REPLAY, OPK_MAINT})) begin
      for (int i = 0; i < NumTrackers; i++) begin
        if (u_dut.u_trk_file.valid_q[i] && u_dut.u_trk_file.victim_q[i] &&
            u_dut.u_trk_file.freeing[i] && (u_dut.u_trk_file.line[i] == u_dut.p_op.line) &&
            (u_dut.p_op.trk != TrkW'(i))) begin
          stale_meets++;
          $display("[%0d] op of tracker %0d on line %h at P while victim tracker %0d retires",
                   cycle, u_dut.p_op.trk, u_dut.p_op.line, i);
        end
      end
    end
  end

  // ==========================================================================
  // Request and response tasks
  // ==========================================================================

  task automatic send(input msg_t msg, output longint unsigned accepted);
    @(negedge clk);
    req_valid = 1'b1;
    req_msg   = msg;
    #1;
    while (!req_ready) begin
      @(negedge clk);
      #1;
    end
    accepted = cycle;
    @(posedge clk);
    #1;
    req_valid = 1'b0;
    req_msg   = '0;
  endtask

  task automatic wait_rsp(input int unsigned agent, input logic [TagIdW-1:0] tid, output rsp_t rsp,
                          output longint unsigned seen);
    int unsigned waited;
    bit          found;
    waited = 0;
    found  = 0;
    while (!found) begin
      for (int i = 0; i < rsp_q.size(); i++) begin
        if (!found && rsp_q[i].dest == AgentW'(agent) && rsp_q[i].tid == tid) begin
          rsp   = rsp_q[i];
          seen  = rsp_cycle_q[i];
          found = 1;
          rsp_q.delete(i);
          rsp_cycle_q.delete(i);
        end
      end
      if (!found) begin
        @(posedge clk);
        #1;
        waited++;
        if (waited > RspWait) begin
          fail($sformatf("no response for agent %0d tid %h", agent, tid));
          rsp = '0;
          return;
        end
      end
    end
  endtask

  task automatic wait_put_ack(input int unsigned agent, input logic [AddrW-1:0] addr);
    int unsigned waited;
    bit          found;
    waited = 0;
    found  = 0;
    while (!found) begin
      for (int i = 0; i < ack_q.size(); i++) begin
        if (!found && ack_q[i].dest[agent] && ack_q[i].addr == addr) begin
          found = 1;
          ack_q.delete(i);
        end
      end
      if (!found) begin
        @(posedge clk);
        #1;
        waited++;
        if (waited > RspWait) begin
          fail($sformatf("no Put-Ack for agent %0d addr %h", agent, addr));
          return;
        end
      end
    end
  endtask

  // a data response with the granted state and the expected line
  task automatic check_data(input string what, input rsp_t rsp, input grant_e grant,
                            input logic [LineW-1:0] data);
    if (rsp.opcode != OP_DATA_RSP) fail($sformatf("%s: opcode %h", what, rsp.opcode));
    else if (rsp.grant != grant)
      fail($sformatf("%s: grant %0d, expected %0d", what, rsp.grant, grant));
    else if (rsp.poison) fail($sformatf("%s: poisoned", what));
    else if (!rsp.has_data || rsp.data != data) fail($sformatf("%s: data mismatch", what));
    else if (rsp.parity != line_parity(rsp.data)) fail($sformatf("%s: parity", what));
  endtask

  task automatic check_poisoned(input string what, input rsp_t rsp, input grant_e grant);
    if (rsp.opcode != OP_DATA_RSP) fail($sformatf("%s: opcode %h", what, rsp.opcode));
    else if (rsp.grant != grant)
      fail($sformatf("%s: grant %0d, expected %0d", what, rsp.grant, grant));
    else if (!rsp.poison) fail($sformatf("%s: not poisoned", what));
  endtask

  // ==========================================================================
  // Agent operations
  // ==========================================================================

  logic [ LineW-1:0] expect_line[logic [LineAddrW-1:0]];
  logic [TagIdW-1:0] next_tid;

  function automatic logic [LineW-1:0] expected(logic [AddrW-1:0] addr);
    logic [LineAddrW-1:0] line;
    line = addr[AddrW-1:LineOffW];
    return expect_line.exists(line) ? expect_line[line] : init_line(line);
  endfunction

  task automatic get(input string what, input int unsigned agent, input logic [OpcodeW-1:0] opcode,
                     input logic [PartW-1:0] part, input logic [AddrW-1:0] addr,
                     input grant_e grant, output int unsigned latency, input bit poisoned = 0);
    rsp_t                         rsp;
    longint unsigned              accepted;
    longint unsigned              seen;
    logic            [TagIdW-1:0] tid;
    tid      = next_tid;
    next_tid = next_tid + 1;
    send(make_msg(opcode, agent, tid, part, addr, 1'b0, 1'b0, '0), accepted);
    wait_rsp(agent, tid, rsp, seen);
    latency = int'(seen - accepted) + 1;
    while (cycle < seen + longint'(agent_turn)) idle(1);
    if (poisoned) check_poisoned(what, rsp, grant);
    else check_data(what, rsp, grant, expected(addr));
    copy[agent][addr[AddrW-1:LineOffW]]       = rsp.data;
    copy_dirty[agent][addr[AddrW-1:LineOffW]] = 1'b0;
    $display("[%0d] %s: agent %0d %s %h grant %0d in %0d cycles", cycle, what, agent,
             (opcode == OP_GETS) ? "GetS" : "GetM", addr, rsp.grant, latency);
  endtask

  task automatic put_m(input string what, input int unsigned agent, input logic [PartW-1:0] part,
                       input logic [AddrW-1:0] addr, input int unsigned stamp);
    longint unsigned                 accepted;
    logic            [LineAddrW-1:0] line;
    logic            [    LineW-1:0] data;
    line = addr[AddrW-1:LineOffW];
    data = agent_line(line, stamp);
    send(make_msg(OP_PUTM, agent, next_tid, part, addr, 1'b1, 1'b1, data), accepted);
    next_tid          = next_tid + 1;
    expect_line[line] = data;
    copy[agent].delete(line);
    copy_dirty[agent].delete(line);
    wait_put_ack(agent, addr);
    $display("[%0d] %s: agent %0d PutM %h acknowledged", cycle, what, agent, addr);
  endtask

  task automatic put_s(input string what, input int unsigned agent, input logic [AddrW-1:0] addr);
    longint unsigned accepted;
    send(make_msg(OP_PUTS, agent, next_tid, '0, addr, 1'b0, 1'b0, '0), accepted);
    next_tid = next_tid + 1;
    copy[agent].delete(addr[AddrW-1:LineOffW]);
    copy_dirty[agent].delete(addr[AddrW-1:LineOffW]);
    wait_put_ack(agent, addr);
    $display("[%0d] %s: agent %0d PutS %h acknowledged", cycle, what, agent, addr);
  endtask

  // Requests from several agents back to back, answers collected after.
  // Line i of a burst: consecutive ops rotate over the given number of sets,
  // so an op meets the write of its set from one, two or three slots ahead.
  function automatic logic [AddrW-1:0] burst_addr(logic [AddrW-1:0] base, int unsigned i,
                                                  int unsigned sets);
    return base + AddrW'((i / sets) << 14) + AddrW'((i % sets) << 6);
  endfunction

  task automatic burst_get(input string what, input int unsigned first_agent,
                           input int unsigned count, input logic [OpcodeW-1:0] opcode,
                           input logic [AddrW-1:0] base, input grant_e grant,
                           input int unsigned sets = 1);
    logic            [TagIdW-1:0] tids     [NumAgents];
    longint unsigned              accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    for (int i = 0; i < count; i++) begin
      tids[i]  = next_tid;
      next_tid = next_tid + 1;
      send(make_msg(opcode, first_agent + i, tids[i], '0, burst_addr(base, i, sets), 1'b0, 1'b0, '0
           ), accepted);
    end
    for (int i = 0; i < count; i++) begin
      logic [AddrW-1:0] addr;
      addr = burst_addr(base, i, sets);
      wait_rsp(first_agent + i, tids[i], rsp, seen);
      check_data($sformatf("%s[%0d]", what, i), rsp, grant, expected(addr));
      copy[first_agent+i][addr[AddrW-1:LineOffW]]       = rsp.data;
      copy_dirty[first_agent+i][addr[AddrW-1:LineOffW]] = 1'b0;
    end
    idle(agent_turn);
    $display("[%0d] %s: %0d agents done", cycle, what, count);
  endtask

  task automatic burst_put_s(input string what, input int unsigned first_agent,
                             input int unsigned count, input logic [AddrW-1:0] base,
                             input int unsigned sets = 1);
    longint unsigned accepted;
    for (int i = 0; i < count; i++) begin
      logic [AddrW-1:0] addr;
      addr = burst_addr(base, i, sets);
      send(make_msg(OP_PUTS, first_agent + i, next_tid, '0, addr, 1'b0, 1'b0, '0), accepted);
      next_tid = next_tid + 1;
      copy[first_agent+i].delete(addr[AddrW-1:LineOffW]);
      copy_dirty[first_agent+i].delete(addr[AddrW-1:LineOffW]);
    end
    for (int i = 0; i < count; i++) wait_put_ack(first_agent + i, burst_addr(base, i, sets));
    idle(agent_turn);
    $display("[%0d] %s: %0d Put-Acks", cycle, what, count);
  endtask

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  // waits of at most RspWait cycles
  task automatic wait_dma_ack();
    int unsigned waited;
    waited = 0;
    while (dma_rsp_q.size() == 0 && waited < RspWait) begin
      idle(1);
      waited++;
    end
  endtask

  task automatic wait_mem_write(input logic [LineAddrW-1:0] line);
    int unsigned waited;
    waited = 0;
    while (u_mem.write_count(line) == 0 && waited < RspWait) begin
      idle(1);
      waited++;
    end
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  // the victim replay rounds each hold a recall for RecallHold cycles
  initial begin
    int unsigned limit;
    #1;
    limit = (test_name == "slice_victim_replay") ? 4 * Watchdog : Watchdog;
    repeat (limit) @(posedge clk);
    errors++;
    $display("TEST FAILED %s: watchdog after %0d cycles", test_name, limit);
    $finish;
  end

  // ==========================================================================
  // Directed sequence
  // ==========================================================================

  // lines in distinct sets, and two lines that share set 17
  localparam logic [AddrW-1:0] LineX = AddrW'({26'd1, 8'd5, 6'd0});
  localparam logic [AddrW-1:0] LineY = AddrW'({26'd2, 8'd9, 6'd0});
  localparam logic [AddrW-1:0] LineZ1 = AddrW'({26'd3, 8'd17, 6'd0});
  localparam logic [AddrW-1:0] LineZ2 = AddrW'({26'd4, 8'd17, 6'd0});
  localparam logic [AddrW-1:0] LineBurst = AddrW'({26'd8, 8'd33, 6'd0});
  localparam logic [AddrW-1:0] LineRotate2 = AddrW'({26'd8, 8'd41, 6'd0});
  localparam logic [AddrW-1:0] LineRotate3 = AddrW'({26'd8, 8'd61, 6'd0});

  task automatic run_directed();
    int unsigned latency;
    int unsigned hit_latency;

    // GetS miss, then PutS of the clean E copy leaves X in V
    get("gets_miss", 0, OP_GETS, '0, LineX, GRANT_E, latency);
    put_s("puts_owner", 0, LineX);

    // unloaded GetS hit on the LLC copy
    idle(20);
    get("gets_hit", 1, OP_GETS, '0, LineX, GRANT_E, hit_latency);
    $display("GetS hit latency A to O: %0d cycles (budget %0d)", hit_latency, HitBudget);
    if (!stall_on && hit_latency > HitBudget)
      fail($sformatf("GetS hit took %0d cycles", hit_latency));

    // GetS on an E line recalls the owner's data and shares it
    get("gets_fwd", 2, OP_GETS, '0, LineX, GRANT_S, latency);

    // GetM on S invalidates both sharers
    get("getm_inv", 3, OP_GETM, '0, LineX, GRANT_M, latency);

    // PutM leaves dirty V, and the next GetS hit returns the written line
    put_m("putm", 3, '0, LineX, 1);
    get("gets_dirty_hit", 4, OP_GETS, '0, LineX, GRANT_E, latency);
    if (!stall_on && latency > HitBudget)
      fail($sformatf("second GetS hit took %0d cycles", latency));
    put_s("puts_after_hit", 4, LineX);
    put_s("puts_stale", 9, LineX);

    // GetM miss and PutM
    get("getm_miss", 5, OP_GETM, '0, LineY, GRANT_M, latency);
    put_m("putm_y", 5, '0, LineY, 2);

    // one-way partition: a dirty victim is written back and read again
    get("getm_z1", 6, OP_GETM, 3'd1, LineZ1, GRANT_M, latency);
    put_m("putm_z1", 6, 3'd1, LineZ1, 3);
    get("gets_z2_evicts", 6, OP_GETS, 3'd1, LineZ2, GRANT_E, latency);
    wait_mem_write(LineZ1[AddrW-1:LineOffW]);
    if (u_mem.peek(LineZ1[AddrW-1:LineOffW]) != expected(LineZ1)) begin
      fail("dirty victim Z1 not written back with its PutM data");
    end
    get("gets_z1_recalls", 7, OP_GETS, 3'd1, LineZ1, GRANT_E, latency);

    // eight misses into one set back to back must take eight different ways
    burst_get("burst_miss", 0, 8, OP_GETS, LineBurst, GRANT_E);
    burst_put_s("burst_puts", 0, 8, LineBurst);
    burst_get("burst_hit", 4, 8, OP_GETS, LineBurst, GRANT_E);

    // the same with one and two other sets between writes of a set
    burst_get("rotate2_miss", 0, 8, OP_GETS, LineRotate2, GRANT_E, 2);
    burst_put_s("rotate2_puts", 0, 8, LineRotate2, 2);
    burst_get("rotate2_hit", 4, 8, OP_GETS, LineRotate2, GRANT_E, 2);
    burst_get("rotate3_miss", 0, 9, OP_GETS, LineRotate3, GRANT_E, 3);
    burst_put_s("rotate3_puts", 0, 9, LineRotate3, 3);
    burst_get("rotate3_hit", 3, 9, OP_GETS, LineRotate3, GRANT_E, 3);

  endtask



  // ==========================================================================
  // Byte-masked DMA writes
  // ==========================================================================

  dma_line_rsp_t dma_rsp_q[$];

  task automatic dma_send(input dma_line_t msg);
    @(negedge clk);
    dma_valid = 1'b1;
    dma_msg   = msg;
    #1;
    while (!dma_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    dma_valid = 1'b0;
    dma_msg   = '0;
  endtask

  function automatic logic [LineW-1:0] merge_bytes(logic [LineW-1:0] old, logic [LineW-1:0] data,
                                                   logic [LineBytes-1:0] mask);
    logic [LineW-1:0] line;
    line = old;
    for (int b = 0; b < LineBytes; b++) if (mask[b]) line[8*b+:8] = data[8*b+:8];
    return line;
  endfunction

  task automatic dma_write(input string what, input logic [PartW-1:0] part,
                           input logic [AddrW-1:0] addr, input logic [LineBytes-1:0] mask,
                           input int unsigned stamp, input bit coherent = 1'b1);
    dma_line_t        msg;
    logic [LineW-1:0] data;
    data         = agent_line(addr[AddrW-1:LineOffW], stamp) ^ {LineW / 32{32'h0f0f_f0f0}};
    msg          = '0;
    msg.write    = 1'b1;
    msg.coherent = coherent;
    msg.port     = 2'd1;
    msg.slot     = DmaSlotW'(stamp);
    msg.part     = part;
    msg.line     = addr[AddrW-1:LineOffW];
    msg.mask     = mask;
    msg.data     = data;
    msg.parity   = line_parity(data);
    dma_send(msg);
    wait_dma_ack();
    if (dma_rsp_q.size() == 0) begin
      fail($sformatf("%s: no DMA write ack", what));
      return;
    end
    begin
      dma_line_rsp_t rsp;
      rsp = dma_rsp_q.pop_front();
      if (!rsp.write || rsp.error || rsp.poison || rsp.port != 2'd1 || rsp.slot != msg.slot)
        fail($sformatf("%s: bad DMA ack (write %0d error %0d poison %0d)", what, rsp.write,
                       rsp.error, rsp.poison));
    end
    expect_line[msg.line] = merge_bytes(expected(addr), data, mask);
    $display("[%0d] %s: DMA write %h acknowledged", cycle, what, addr);
  endtask

  localparam logic [AddrW-1:0] LineDma = AddrW'({26'd40, 8'd77, 6'd0});
  localparam logic [AddrW-1:0] LineDmaMiss = AddrW'({26'd41, 8'd78, 6'd0});
  localparam logic [AddrW-1:0] LineDmaOther = AddrW'({26'd42, 8'd78, 6'd0});

  task automatic run_dma_mask();
    int unsigned      latency;
    logic [LineW-1:0] written;

    // a core holds the line in M with its own data, the DMA writes two ranges
    get("dma_getm", 0, OP_GETM, '0, LineDma, GRANT_M, latency);
    written                                 = agent_line(LineDma[AddrW-1:LineOffW], 9);
    copy[0][LineDma[AddrW-1:LineOffW]]       = written;
    copy_dirty[0][LineDma[AddrW-1:LineOffW]] = 1'b1;
    expect_line[LineDma[AddrW-1:LineOffW]]   = written;
    dma_write("dma_over_m", '0, LineDma, 64'h0000_ff00_0000_00ff, 3);
    get("dma_read_back", 1, OP_GETS, '0, LineDma, GRANT_E, latency);

    // a masked write miss in a one-way partition, then a miss that evicts it
    dma_write("dma_miss", 3'd1, LineDmaMiss, 64'hf000_0000_0ff0_0001, 4);
    get("dma_evict", 2, OP_GETS, 3'd1, LineDmaOther, GRANT_E, latency);
    wait_mem_write(LineDmaMiss[AddrW-1:LineOffW]);
    if (u_mem.peek(LineDmaMiss[AddrW-1:LineOffW]) != expected(LineDmaMiss))
      fail("masked DMA line not written back with its merged bytes");
    get("dma_miss_back", 3, OP_GETS, 3'd1, LineDmaMiss, GRANT_E, latency);
  endtask

  // A coherent masked DMA write to a line two agents share in S
  localparam logic [AddrW-1:0] LineDmaShared = AddrW'({26'd43, 8'd80, 6'd0});

  task automatic run_dma_shared();
    int unsigned latency;
    auto_copy = 1;
    get("shared_gets_owner", 0, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
    get("shared_gets_fwd", 9, OP_GETS, '0, LineDmaShared, GRANT_S, latency);
    dma_write("dma_over_s", '0, LineDmaShared, 64'h0000_0000_00ff_ff00, 5);
    get("shared_read_back", 1, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
    put_s("shared_puts", 1, LineDmaShared);
    dma_write("dma_over_v", '0, LineDmaShared, 64'h00ff_0000_0000_00f0, 6);
    get("shared_read_v", 2, OP_GETS, '0, LineDmaShared, GRANT_E, latency);
  endtask

  // A masked DMA write at offset 16 of a V line, then a miss in its one-way
  // partition evicts the line four cycles after the write is accepted
  localparam logic [AddrW-1:0] LineDmaEvict = AddrW'({26'd44, 8'd82, 6'd0});
  localparam logic [AddrW-1:0] LineDmaEvictOther = AddrW'({26'd45, 8'd82, 6'd0});

  task automatic run_dma_evict();
    int unsigned      latency;
    logic [TagIdW-1:0] tid;
    longint unsigned  accepted;
    longint unsigned  seen;
    auto_copy = 1;
    get("evict_fill", 0, OP_GETS, 3'd1, LineDmaEvict, GRANT_E, latency);
    put_s("evict_puts", 0, LineDmaEvict);
    tid      = next_tid;
    next_tid = next_tid + 1;
    fork
      dma_write("dma_offset16", 3'd1, LineDmaEvict, 64'h0000_0000_0fff_0000, 7, 1'b0);
      begin
        idle(5);
        send(make_msg(OP_GETS, 1, tid, 3'd1, LineDmaEvictOther, 1'b0, 1'b0, '0), accepted);
      end
    join
    begin
      rsp_t rsp;
      wait_rsp(1, tid, rsp, seen);
      check_data("evict_miss", rsp, GRANT_E, expected(LineDmaEvictOther));
    end
    wait_mem_write(line_of(LineDmaEvict));
    if (u_mem.write_count(line_of(LineDmaEvict)) != 1)
      fail($sformatf("%0d writes of the evicted DMA line", u_mem.write_count(line_of(LineDmaEvict))));
    if (u_mem.peek(line_of(LineDmaEvict)) != expected(LineDmaEvict))
      fail("evicted DMA line not written with the bytes at offset 16");
  endtask

  // An owner holds a dirty victim in M. The line goes to memory once, after
  // the owner answers the recall, with the LLC copy because the owner's copy
  // is clean.
  localparam logic [AddrW-1:0] LineRecall = AddrW'({26'd46, 8'd84, 6'd0});
  localparam logic [AddrW-1:0] LineRecallOther = AddrW'({26'd47, 8'd84, 6'd0});

  task automatic run_victim_recall_wb();
    int unsigned      latency;
    logic [TagIdW-1:0] tid;
    longint unsigned  accepted;
    longint unsigned  seen;
    auto_copy = 1;
    get("recall_getm", 2, OP_GETM, 3'd1, LineRecall, GRANT_M, latency);
    put_m("recall_putm", 2, 3'd1, LineRecall, 11);
    get("recall_getm_again", 2, OP_GETM, 3'd1, LineRecall, GRANT_M, latency);

    hold_on[2]   = 1;
    hold_line[2] = line_of(LineRecall);
    tid          = next_tid;
    next_tid     = next_tid + 1;
    send(make_msg(OP_GETS, 1, tid, 3'd1, LineRecallOther, 1'b0, 1'b0, '0), accepted);
    wait_held(2, 1, "recall_fwd");
    idle(40);
    if (u_mem.write_count(line_of(LineRecall)) != 0)
      fail("victim written before the owner answered its recall");
    release_hold(2);
    begin
      rsp_t rsp;
      wait_rsp(1, tid, rsp, seen);
      check_data("recall_miss", rsp, GRANT_E, expected(LineRecallOther));
    end
    idle(100);
    if (u_mem.write_count(line_of(LineRecall)) != 1)
      fail($sformatf("%0d writes of the recalled victim, expected 1",
                     u_mem.write_count(line_of(LineRecall))));
    else if (u_mem.peek(line_of(LineRecall)) != expected(LineRecall))
      fail("recalled victim not written with the LLC copy");
  endtask

  // An agent holds a line in M whose directory way then fails with a
  // double-bit error. The set recall gets the line back as Inv-Set data,
  // which must reach memory unpoisoned, once.
  // LineSetData maps to this slice (0) and LineSetForeign, of the same set
  // index, to slice 3.
  localparam logic [AddrW-1:0] LineSetData = AddrW'({26'd51, 8'd90, 6'd0});
  localparam logic [AddrW-1:0] LineSetForeign = AddrW'({26'd48, 8'd90, 6'd0});
  localparam logic [AddrW-1:0] LineSetPeer = AddrW'({26'd49, 8'd90, 6'd0});

`ifdef EYD_ASAP7_MACROS
  // The macro build tiles the tag RAM from register file macros of 128
  // words by 64 bits, a row of them side by side for each 128 sets. Each
  // macro reads or flips its word through its own hook.
  localparam int unsigned TagRowBits = NumWays * DirCodeW;
  localparam int unsigned TagMacroCols = (TagRowBits + 63) / 64;
  localparam int unsigned TagMacroRows = (Sets + 127) / 128;

  logic [63:0] tag_macro_word[TagMacroCols];
  logic [63:0] tag_macro_bits[TagMacroCols];
  logic [SetW-1:0] tag_macro_set;
  event tag_macro_peek;
  event tag_macro_flip;

  for (genvar r = 0; r < TagMacroRows; r++) begin : g_tag_row
    for (genvar c = 0; c < TagMacroCols; c++) begin : g_tag_col
      always @(tag_macro_peek) begin
        if (int'(tag_macro_set) / 128 == r) begin
          tag_macro_word[c] =
              u_dut.u_tag_pipe.u_tag_ram.u_ram.g_macro.g_row[r].g_col[c].u_macro.peek(
              tag_macro_set[6:0]);
        end
      end
      always @(tag_macro_flip) begin
        if (int'(tag_macro_set) / 128 == r) begin
          u_dut.u_tag_pipe.u_tag_ram.u_ram.g_macro.g_row[r].g_col[c].u_macro.flip(
              tag_macro_set[6:0], tag_macro_bits[c]);
        end
      end
    end
  end
`endif

  // one row of the tag RAM, behavioral or macro
  task automatic tag_row_read(input logic [SetW-1:0] set,
                              output logic [NumWays*DirCodeW-1:0] row);
`ifdef EYD_ASAP7_MACROS
    logic [TagMacroCols*64-1:0] wide;
    tag_macro_set = set;
    ->tag_macro_peek;
    #1;
    for (int c = 0; c < TagMacroCols; c++) wide[c*64+:64] = tag_macro_word[c];
    row = wide[NumWays*DirCodeW-1:0];
`else
    row = u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]];
`endif
  endtask

  task automatic tag_row_flip(input logic [SetW-1:0] set, input logic [NumWays*DirCodeW-1:0] bits);
`ifdef EYD_ASAP7_MACROS
    logic [TagMacroCols*64-1:0] wide;
    wide                          = '0;
    wide[NumWays*DirCodeW-1:0]    = bits;
    for (int c = 0; c < TagMacroCols; c++) tag_macro_bits[c] = wide[c*64+:64];
    tag_macro_set = set;
    ->tag_macro_flip;
    #1;
`else
    u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]] =
        u_dut.u_tag_pipe.u_tag_ram.u_ram.g_model.mem[set[7:0]] ^ bits;
`endif
  endtask

  // Flips bits first and first + 1 of the directory entry that holds a
  // line, in the tag RAM model, so that its check bits see a double error.
  task automatic corrupt_entry(input logic [AddrW-1:0] addr, input int unsigned first);
    logic       [NumWays*DirCodeW-1:0] row;
    logic       [NumWays*DirCodeW-1:0] bits;
    dir_entry_t                        entry;
    bit                                found;
    @(negedge clk);
    tag_row_read(SetW'(addr[13:6]), row);
    bits  = '0;
    found = 0;
    for (int w = 0; w < NumWays; w++) begin
      entry = row[w*DirCodeW+:DirEntryW];
      if ((entry.state != DIR_I) && (entry.tag == TagW'(addr[AddrW-1:14]))) begin
        bits[w*DirCodeW+first]   = 1'b1;
        bits[w*DirCodeW+first+1] = 1'b1;
        found                    = 1;
      end
    end
    if (!found) fail($sformatf("no directory way holds %h", addr));
    tag_row_flip(SetW'(addr[13:6]), bits);
  endtask

  task automatic run_set_recall_data();
    int unsigned          latency;
    logic [LineAddrW-1:0] line;
    logic [    LineW-1:0] data;
    auto_copy = 1;
    line      = line_of(LineSetData);
    get("set_data_getm", 2, OP_GETM, 3'd0, LineSetData, GRANT_M, latency);

    // agent 2 writes its copy, then the way of the line becomes unreadable
    data                = agent_line(line, 33);
    copy[2][line]       = data;
    copy_dirty[2][line] = 1'b1;
    corrupt_entry(LineSetData, 0);

    // a miss in the set finds the error, waits for the recall and is then
    // filled poisoned because the set is marked lost
    get("set_data_peer", 1, OP_GETS, 3'd0, LineSetPeer, GRANT_E, latency, 1);
    idle(200);
    if (set_loss_events != 1) fail($sformatf("%0d set loss events", set_loss_events));
    if (tag_double_events == 0) fail("no double-bit tag error logged");
    if (u_mem.write_count(line) != 1)
      fail($sformatf("%0d writes of the recalled line, expected 1", u_mem.write_count(line)));
    else if (u_mem.peek(line) != data)
      fail("recalled line not written with the agent's data");
    else if (u_mem.peek_poison(line))
      fail("recalled line written poisoned");
    expect_line[line] = data;
  endtask

  // As above, but agent 2 also returns Inv-Set data for a line of the set
  // index that maps to another slice. It is outside the recalled set, so it
  // is dropped and logged, and memory is not written.
  task automatic run_set_recall_foreign();
    run_set_recall_data();
    if (slice_of(LineSetForeign) == '0) fail("LineSetForeign maps to this slice");
    if (u_mem.write_count(line_of(LineSetForeign)) != 0)
      fail($sformatf("%0d writes of the other slice's line, expected 0",
                     u_mem.write_count(line_of(LineSetForeign))));
    if (foreign_events != 1)
      fail($sformatf("%0d ERR_UNEXPECTED events for the other slice's line, expected 1",
                     foreign_events));
  endtask

  // A masked DMA write misses on a line whose memory read returns SLVERR.
  // The merged line is poisoned, and a later GetS hit returns it poisoned.
  localparam logic [AddrW-1:0] LineDmaPoison = AddrW'({26'd48, 8'd86, 6'd0});
  localparam logic [AddrW-1:0] LineDmaPoisonOther = AddrW'({26'd50, 8'd86, 6'd0});

  task automatic run_dma_poison();
    dma_line_t        msg;
    logic [LineW-1:0] data;
    int unsigned      latency;
    if (line_of(LineDmaPoison) != u_mem.err_line) fail("run with +rd_err_line=3056");
    data         = agent_line(line_of(LineDmaPoison), 9);
    msg          = '0;
    msg.write    = 1'b1;
    msg.coherent = 1'b1;
    msg.port     = 2'd1;
    msg.slot     = DmaSlotW'(9);
    msg.part     = 3'd1;
    msg.line     = line_of(LineDmaPoison);
    msg.mask     = 64'h0000_0000_00ff_0000;
    msg.data     = data;
    msg.parity   = line_parity(data);
    dma_send(msg);
    wait_dma_ack();
    if (dma_rsp_q.size() == 0) fail("dma_poison: no DMA write ack");
    else void'(dma_rsp_q.pop_front());
    get("dma_poison_read", 0, OP_GETS, 3'd1, LineDmaPoison, GRANT_E, latency, 1);
    put_s("dma_poison_puts", 0, LineDmaPoison);
    get("dma_poison_reread", 1, OP_GETS, 3'd1, LineDmaPoison, GRANT_E, latency, 1);
    put_s("dma_poison_puts_again", 1, LineDmaPoison);

    // a miss in the one-way partition evicts the dirty line, poisoned in memory
    get("dma_poison_evict", 2, OP_GETS, 3'd1, LineDmaPoisonOther, GRANT_E, latency);
    wait_mem_write(line_of(LineDmaPoison));
    if (u_mem.write_count(line_of(LineDmaPoison)) != 1)
      fail($sformatf("%0d writes of the evicted poisoned line, expected 1",
                     u_mem.write_count(line_of(LineDmaPoison))));
    else if (!u_mem.peek_poison(line_of(LineDmaPoison)))
      fail("evicted line written without poison");
    idle(50);
    if (axi_err_events != 1)
      fail($sformatf("%0d AXI read error events, expected 1", axi_err_events));

    // a clean fill merged under a bad line buffer group
    buf_parity_write();
    if (buf_line_writes != 1)
      fail($sformatf("buf_parity: %0d array writes of the merged line, expected 1",
                     buf_line_writes));
    else if (buf_line_poisoned != 1) fail("buf_parity: merged line written without poison");
  endtask

  // A masked DMA write misses on a line whose memory read is clean, but one
  // whole group of the write fails parity in the line buffer. One
  // ERR_BUF_PARITY is expected.
  localparam logic [AddrW-1:0] LineBufParity = AddrW'({26'd51, 8'd92, 6'd0});
  localparam logic [AddrW-1:0] LineBufParityOther = AddrW'({26'd52, 8'd92, 6'd0});

  task automatic buf_parity_write();
    dma_line_t        msg;
    logic [LineW-1:0] data;
    buf_err_line  = line_of(LineBufParity);
    data          = agent_line(buf_err_line, 10);
    msg           = '0;
    msg.write     = 1'b1;
    msg.coherent  = 1'b1;
    msg.port      = 2'(buf_err_port);
    msg.slot      = DmaSlotW'(10);
    msg.part      = 3'd1;
    msg.line      = buf_err_line;
    msg.mask      = 64'h0000_0000_0000_0ff0;
    msg.data      = data;
    msg.parity    = line_parity(data);
    msg.parity[2] = !msg.parity[2];
    dma_send(msg);
    wait_dma_ack();
    if (dma_rsp_q.size() == 0) fail("buf_parity: no DMA write ack");
    else void'(dma_rsp_q.pop_front());
    idle(20);
    $display("[%0d] buf_parity: %0d array writes of set %0d, %0d poisoned, %0d parity events",
             cycle, buf_line_writes, buf_err_line[7:0], buf_line_poisoned, buf_err_events);
    if (buf_err_events != 1)
      fail($sformatf("buf_parity: %0d ERR_BUF_PARITY events, expected 1", buf_err_events));
  endtask

  // The line is then read back and evicted. Both must carry the poison.
  task automatic run_buf_parity_poison();
    int unsigned latency;
    buf_parity_write();
    get("buf_parity_read", 0, OP_GETS, 3'd1, LineBufParity, GRANT_E, latency, 1);
    put_s("buf_parity_puts", 0, LineBufParity);
    get("buf_parity_evict", 1, OP_GETS, 3'd1, LineBufParityOther, GRANT_E, latency);
    wait_mem_write(line_of(LineBufParity));
    if (u_mem.write_count(line_of(LineBufParity)) != 1)
      fail($sformatf("buf_parity: %0d writes of the evicted line, expected 1",
                     u_mem.write_count(line_of(LineBufParity))));
    else if (!u_mem.peek_poison(line_of(LineBufParity)))
      fail("buf_parity: evicted line written without poison");
  endtask

  // ==========================================================================
  // Line buffer rows written whole by owner Data
  // ==========================================================================

  // One data bit of the tracker's line buffer row is inverted in the RAM
  // model in the cycle after owner Data for lb_flip_line is written there,
  // before the completion reads the row.
  logic [LineAddrW-1:0] lb_flip_line;
  bit                   lb_flip_armed;
  int unsigned          lb_flips;
  bit                   lb_flip_due;
  logic [     TrkW-1:0] lb_flip_trk;

  localparam int unsigned LbFlipBit = 9 * 5 + 2;

  always @(posedge clk) begin
    if (rst_n && lb_flip_armed && u_dut.u_trk_file.lb_wr_valid && u_dut.u_trk_file.rsp_data &&
        (u_dut.u_trk_file.line[u_dut.u_trk_file.lb_wr_id] == lb_flip_line)) begin
      lb_flip_trk   = u_dut.u_trk_file.lb_wr_id;
      lb_flip_due   = 1;
      lb_flip_armed = 0;
    end
  end

  always @(negedge clk) begin
    if (lb_flip_due) begin
      lb_flip_due = 0;
`ifdef EYD_ASAP7_MACROS
      fail("the line buffer of the macro build has no model to corrupt");
`else
      u_dut.u_trk_file.u_line_buf.u_ram.g_model.mem[lb_flip_trk][LbFlipBit] =
          !u_dut.u_trk_file.u_line_buf.u_ram.g_model.mem[lb_flip_trk][LbFlipBit];
`endif
      lb_flips++;
      $display("[%0d] line buffer row of tracker %0d: bit %0d inverted", cycle, lb_flip_trk,
               LbFlipBit);
    end
  end

  task automatic check_lb_flip(input string what);
    if (lb_flips != 1) fail($sformatf("%s: %0d line buffer bits inverted, expected 1", what,
                                      lb_flips));
    if (buf_err_events != 1)
      fail($sformatf("%s: %0d ERR_BUF_PARITY events, expected 1", what, buf_err_events));
  endtask

  // Agent 2 holds the line in M with its own dirty data. A GetS from agent
  // 1 gets that data through the line buffer, where one bit flips. The
  // reader, and a later reader of the LLC copy, must see the line poisoned.
  localparam logic [AddrW-1:0] LineLbOwner = AddrW'({26'd56, 8'd100, 6'd0});

  task automatic run_lb_owner_parity();
    int unsigned      latency;
    logic [LineW-1:0] owner_data;
    auto_copy    = 1;
    buf_err_line = line_of(LineLbOwner);
    lb_flip_line = line_of(LineLbOwner);
    owner_data   = agent_line(lb_flip_line, 42);
    get("lb_owner_getm", 2, OP_GETM, '0, LineLbOwner, GRANT_M, latency);
    copy[2][lb_flip_line]       = owner_data;
    copy_dirty[2][lb_flip_line] = 1'b1;
    lb_flip_armed               = 1;
    get("lb_owner_gets", 1, OP_GETS, '0, LineLbOwner, GRANT_S, latency, 1);
    get("lb_owner_reread", 3, OP_GETS, '0, LineLbOwner, GRANT_S, latency, 1);
    idle(20);
    check_lb_flip("lb_owner");
  endtask

  // Agent 2 holds a line of the one-way partition in M with dirty data. A
  // miss of agent 1 in that partition evicts it, and the victim tracker's
  // recall gets the owner's data, in whose line buffer row one bit flips.
  // Memory must be written once, poisoned.
  localparam logic [AddrW-1:0] LineLbVictim = AddrW'({26'd57, 8'd102, 6'd0});
  localparam logic [AddrW-1:0] LineLbVictimOther = AddrW'({26'd58, 8'd102, 6'd0});

  task automatic run_lb_victim_parity();
    int unsigned      latency;
    logic [LineW-1:0] owner_data;
    auto_copy    = 1;
    buf_err_line = line_of(LineLbVictim);
    lb_flip_line = line_of(LineLbVictim);
    owner_data   = agent_line(lb_flip_line, 43);
    get("lb_victim_getm", 2, OP_GETM, 3'd1, LineLbVictim, GRANT_M, latency);
    copy[2][lb_flip_line]       = owner_data;
    copy_dirty[2][lb_flip_line] = 1'b1;
    lb_flip_armed               = 1;
    get("lb_victim_miss", 1, OP_GETS, 3'd1, LineLbVictimOther, GRANT_E, latency);
    wait_mem_write(lb_flip_line);
    idle(20);
    if (u_mem.write_count(lb_flip_line) != 1)
      fail($sformatf("lb_victim: %0d writes of the victim, expected 1",
                     u_mem.write_count(lb_flip_line)));
    else if (!u_mem.peek_poison(lb_flip_line)) fail("lb_victim: victim written without poison");
    check_lb_flip("lb_victim");
  endtask

`include "slice_tb_fill.svh"

  // ==========================================================================
  // Configuration register reset
  // ==========================================================================

  // The register file and the slice share rst_n. One edge with rst_n low
  // must leave the slice's copy of the configuration at the register
  // file's reset values, whatever it held before.
  task automatic run_cfg_reset();
    cfg_t want;
    int unsigned latency;
    want       = '0;
    want.way_mask      = '1;
    want.allowed_parts = '1;
    for (int n = 0; n < NumSources; n++) want.quota[n] = (TrkW + 1)'(QuotaReset);
    want.fwd_timeout    = TimeoutW'(FwdTimeoutReset);
    want.egress_timeout = TimeoutW'(EgressTimeoutReset);
    want.scrub_interval = TimeoutW'(256);

    cfg_over                = cfg;
    cfg_over.fence          = NumAgents'(12'h0a5);
    cfg_over.way_mask[0]    = 16'h00f0;
    cfg_over.quota[3]       = (TrkW + 1)'(2);
    cfg_over.fwd_timeout    = 16'd77;
    cfg_over.scrub_enable   = 1'b1;
    cfg_over.scrub_interval = 16'd40;
    cfg_over_on             = 1;
    idle(4);

    // the register file resets at the same edge, so its outputs change after it
    @(negedge clk);
    rst_n = 1'b0;
    @(posedge clk);
    #1;
    cfg_over = want;
    if (u_dut.cfg_q !== want)
      fail($sformatf("configuration after a one-edge reset: fence %h scrub %0d/%0d fwd %0d",
                     u_dut.cfg_q.fence, u_dut.cfg_q.scrub_enable, u_dut.cfg_q.scrub_interval,
                     u_dut.cfg_q.fwd_timeout));
    @(negedge clk);
    rst_n = 1'b1;
    cfg_over_on = 0;
    while (sweep_busy) idle(1);
    get("cfg_reset_gets", 0, OP_GETS, '0, LineX, GRANT_E, latency);
    put_s("cfg_reset_puts", 0, LineX);
  endtask

  // Line flushes of a range, run through the maintenance port
  task automatic flush_range(input string what, input logic [AddrW-1:0] first,
                             input logic [AddrW-1:0] last);
    maint_command(what, MNT_FLUSH, first, last);
  endtask

  // A command of the maintenance port. A per-set command takes the set of
  // the first address.
  task automatic maint_command(input string what, input maint_op_e op,
                               input logic [AddrW-1:0] first, input logic [AddrW-1:0] last);
    int unsigned waited;
    @(negedge clk);
    mnt_op    = op;
    mnt_start = line_of(first);
    mnt_end   = line_of(last);
    mnt_set   = SetW'(first[13:6]);
    mnt_valid = 1'b1;
    #1;
    while (!mnt_ready) begin
      @(negedge clk);
      #1;
    end
    @(posedge clk);
    #1;
    mnt_valid = 1'b0;
    waited    = 0;
    while (!mnt_done && waited < RspWait) begin
      idle(1);
      waited++;
    end
    if (!mnt_done) fail($sformatf("%s: command %0d not done", what, op));
    $display("[%0d] %s: command %0d on %h to %h done after %0d cycles", cycle, what, op, first,
             last, waited);
  endtask

  // three lines of slice 0 in one range: dirty in the LLC, held in M by
  // agent 3, and clean
  localparam logic [AddrW-1:0] LineFlushBase = AddrW'({26'd49, 8'd88, 6'd0});

  task automatic run_maint_flush();
    logic [AddrW-1:0] lines[3];
    logic [AddrW-1:0] addr;
    int unsigned      found;
    int unsigned      latency;
    auto_copy    = 1;
    fast_answers = 1;
    found        = 0;
    addr         = LineFlushBase;
    while (found < 3) begin
      if (slice_of(addr) == '0) begin
        lines[found] = addr;
        found++;
      end
      addr = addr + AddrW'(64);
    end

    get("flush_dirty_getm", 2, OP_GETM, '0, lines[0], GRANT_M, latency);
    put_m("flush_dirty_putm", 2, '0, lines[0], 21);
    get("flush_owned_getm", 3, OP_GETM, '0, lines[1], GRANT_M, latency);
    copy_dirty[3][line_of(lines[1])] = 1'b1;
    copy[3][line_of(lines[1])]       = agent_line(line_of(lines[1]), 22);
    expect_line[line_of(lines[1])]   = agent_line(line_of(lines[1]), 22);
    get("flush_clean_gets", 4, OP_GETS, '0, lines[2], GRANT_E, latency);

    flush_range("flush", lines[0], lines[2]);
    idle(50);
    for (int i = 0; i < 3; i++) begin
      int unsigned writes;
      writes = u_mem.write_count(line_of(lines[i]));
      if (writes != ((i < 2) ? 1 : 0))
        fail($sformatf("flush: %0d writes of line %0d (%h)", writes, i, lines[i]));
      else if ((i < 2) && (u_mem.peek(line_of(lines[i])) != expected(lines[i])))
        fail($sformatf("flush: line %0d (%h) written with the wrong data", i, lines[i]));
    end
    if (copy[3].exists(line_of(lines[1]))) fail("flush: owner kept its copy");

    // the lines read back from memory after the flush
    get("flush_reread_dirty", 5, OP_GETS, '0, lines[0], GRANT_E, latency);
    get("flush_reread_owned", 6, OP_GETS, '0, lines[1], GRANT_E, latency);
  endtask

  // ==========================================================================
  // Victim head tests
  // ==========================================================================

  // Lines Z, L0 and L1 share one set per round, and partition 2 has two ways.
  localparam logic [PartW-1:0] PartTwo = 3'd2;

  function automatic logic [AddrW-1:0] round_line(int unsigned tag, int unsigned round);
    return AddrW'({26'(tag), 8'(100 + round), 6'd0});
  endfunction

  function automatic logic [LineAddrW-1:0] line_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:LineOffW];
  endfunction

  task automatic wait_held(input int unsigned agent, input int unsigned count, input string what);
    int unsigned waited;
    waited = 0;
    while (held_count(agent) < count) begin
      idle(1);
      waited++;
      if (waited > RspWait) begin
        fail($sformatf("%s: no forward reached agent %0d", what, agent));
        return;
      end
    end
  endtask

  task automatic take_data(input string what, input int unsigned agent,
                           input logic [TagIdW-1:0] tid, input logic [AddrW-1:0] addr,
                           input grant_e grant, output longint unsigned seen);
    rsp_t rsp;
    wait_rsp(agent, tid, rsp, seen);
    check_data(what, rsp, grant, expected(addr));
  endtask

  // A woken GetM L0 enters A around the cycle in which a miss on L1 picks
  // L0 as its victim. The GetM must wait for the victim recall.
  task automatic victim_replay_round(input int unsigned round, input int offset,
                                     inout int unsigned delta);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_a;
    logic            [  TagIdW-1:0] tid_b;
    logic            [  TagIdW-1:0] tid_c;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    string                          name;

    z    = round_line(20, round);
    l0   = round_line(21, round);
    l1   = round_line(22, round);
    name = $sformatf("victim_replay[%0d] offset %0d", round, offset);

    // ways 0 and 1 hold Z and L0
    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l0"}, 1, OP_GETM, PartTwo, l0, GRANT_M, latency);

    // agent 0 withholds Z, so way 0 stays busy
    hold_on[0]   = 1;
    hold_line[0] = line_of(z);
    tid_z        = next_tid++;
    send(make_msg(OP_GETM, 2, tid_z, PartTwo, z, 1'b0, 1'b0, '0), accepted);
    wait_held(0, 1, name);

    // agent 2 then agent 0 ask for L0, agent 2 writes L0 and will hold the
    // victim recall, so a copy of L0 read from memory would be stale
    write_on_grant[2][line_of(l0)] = agent_line(line_of(l0), 200 + round);
    hold_on[2]   = 1;
    hold_line[2] = line_of(l0);
    tid_a        = next_tid++;
    tid_b        = next_tid++;
    tid_c        = next_tid++;
    send(make_msg(OP_GETM, 2, tid_a, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    send(make_msg(OP_GETM, 0, tid_b, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    start = accepted;

    // The miss on L1 goes around the Data(M) L0 to agent 2, with a masked
    // DMA write to another set in the same cycle. The DMA write enters A
    // right after the miss, and its merge slots hold the woken GetM L0 back
    // by two cycles, so in some round the replay enters A just after the
    // miss chose L0 as its victim in P.
    if (round != 0) begin
      fork
        begin
          longint unsigned issued;
          while (cycle + 1 < start + longint'(int'(delta) + offset)) idle(1);
          send(make_msg(OP_GETM, 1, tid_c, PartTwo, l1, 1'b0, 1'b0, '0), issued);
        end
        begin
          while (cycle + 1 < start + longint'(int'(delta) + offset)) idle(1);
          dma_write({name, " dma"}, '0, round_line(23, round + 60), 64'h0000_0000_0000_ff00,
                    round + 60);
        end
      join_none
    end
    take_data({name, " l0 to agent 2"}, 2, tid_a, l0, GRANT_M, seen);
    expect_line[line_of(l0)] = agent_line(line_of(l0), 200 + round);
    if (round == 0) begin
      delta = int'(seen - start);
      send(make_msg(OP_GETM, 1, tid_c, PartTwo, l1, 1'b0, 1'b0, '0), accepted);
    end

    // Agent 0 then gives up Z, so that a way is free again, while agent 2
    // keeps the victim recall of L0 for RecallHold cycles. A GetM L0 that
    // missed the victim would be served from memory in that time.
    wait_held(2, 1, name);
    release_hold(0);
    take_data({name, " z to agent 2"}, 2, tid_z, z, GRANT_M, seen);
    idle(RecallHold);
    release_hold(2);
    take_data({name, " l1 to agent 1"}, 1, tid_c, l1, GRANT_M, seen);
    take_data({name, " l0 to agent 0"}, 0, tid_b, l0, GRANT_M, seen);
    if (!answered[2].exists(line_of(l0)) || (seen <= answered[2][line_of(l0)])) begin
      fail($sformatf("%s: Data(M) L0 to agent 0 before agent 2 answered the recall", name));
    end
    wait fork;
    idle(20);
    $display("[%0d] %s: done, recall answered at %0d, L0 to agent 0 at %0d", cycle, name,
             answered[2][line_of(l0)], seen);
  endtask

  task automatic run_victim_replay();
    int unsigned delta;
    auto_copy = 1;
    delta     = 0;
    victim_replay_round(0, 0, delta);
    $display("Data(M) L0 to agent 2 came %0d cycles after the second GetM L0", delta);
    if (delta < 12) fail($sformatf("calibration too short (%0d cycles)", delta));
    for (int offset = -10; offset <= 10; offset++) begin
      victim_replay_round(int'(offset + 11), offset, delta);
    end
  endtask

  // An op for L1 sees the victim tag of L1 in the bypass, but the owner
  // answers the recall at once. The op must not wait for a retired victim.
  task automatic victim_stale_park_round(input int unsigned round, input int unsigned gap);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_a;
    logic            [  TagIdW-1:0] tid_b;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    string                          name;

    z    = round_line(30, round + 40);
    l0   = round_line(31, round + 40);
    l1   = round_line(32, round + 40);
    name = $sformatf("victim_stale_park gap %0d", gap);

    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l1"}, 0, OP_GETM, PartTwo, l1, GRANT_M, latency);

    hold_on[0]   = 1;
    hold_line[0] = line_of(z);
    tid_z        = next_tid++;
    send(make_msg(OP_GETM, 1, tid_z, PartTwo, z, 1'b0, 1'b0, '0), accepted);
    wait_held(0, 1, name);

    tid_a = next_tid++;
    tid_b = next_tid++;
    send(make_msg(OP_GETM, 1, tid_a, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    start = accepted;
    idle(gap);
    send(make_msg(OP_GETM, 1, tid_b, PartTwo, l1, 1'b0, 1'b0, '0), accepted);

    take_data({name, " l0"}, 1, tid_a, l0, GRANT_M, seen);
    take_data({name, " l1"}, 1, tid_b, l1, GRANT_M, seen);
    if (!answered[0].exists(line_of(l1)) || (seen <= answered[0][line_of(l1)])) begin
      fail($sformatf("%s: Data(M) L1 before agent 0 answered the recall", name));
    end
    if (seen - start > 4000) fail($sformatf("%s: L1 took %0d cycles", name, seen - start));
    release_hold(0);
    take_data({name, " z"}, 1, tid_z, z, GRANT_M, seen);
    idle(20);
    $display("[%0d] %s: done", cycle, name);
  endtask

  localparam int unsigned RunLines = 32;

  // Agent 4 takes L1 from agent 3, and the GetM L1 of agent 1 waits behind it.
  // Held answers then release a run of completions, which go ahead of every
  // replay, so the GetM L1 stays in the replay queue, and the miss on L0
  // enters only once it has aged out. The miss picks L1 as its victim. Agent
  // 4 answers the recall some cycles after the run, and in some round the
  // replay of L1 enters A right behind the completion of the victim.
  task automatic victim_stale_park_run(input int unsigned round, input int unsigned delay);
    logic            [   AddrW-1:0] z;
    logic            [   AddrW-1:0] l0;
    logic            [   AddrW-1:0] l1;
    logic            [   AddrW-1:0] run_line [RunLines];
    logic            [  TagIdW-1:0] run_tid  [RunLines];
    logic            [  TagIdW-1:0] tid_z;
    logic            [  TagIdW-1:0] tid_take;
    logic            [  TagIdW-1:0] tid_wait;
    logic            [  TagIdW-1:0] tid_miss;
    longint unsigned                accepted;
    longint unsigned                start;
    longint unsigned                seen;
    int unsigned                    latency;
    int unsigned                    meets;
    int unsigned                    waited;
    string                          name;

    z    = round_line(30, round + 60);
    l0   = round_line(31, round + 60);
    l1   = round_line(32, round + 60);
    name = $sformatf("victim_stale_park delay %0d", delay);

    get({name, " z"}, 0, OP_GETM, PartTwo, z, GRANT_M, latency);
    get({name, " l1"}, 3, OP_GETM, PartTwo, l1, GRANT_M, latency);

    // agents 8 to 11 own the lines of the run, one set each
    for (int k = 0; k < RunLines; k++) begin
      run_line[k] = AddrW'({26'(60 + round), 8'(10 + k), 6'd0});
      run_tid[k]  = next_tid++;
      send(make_msg(OP_GETM, 8 + k % 4, run_tid[k], '0, run_line[k], 1'b0, 1'b0, '0),
           accepted);
    end
    for (int k = 0; k < RunLines; k++) begin
      take_data($sformatf("%s run %0d", name, k), 8 + k % 4, run_tid[k], run_line[k], GRANT_M,
                seen);
    end
    idle(agent_turn);

    // agent 0 withholds Z, so the partition offers the miss no other way
    hold_on[0]   = 1;
    hold_line[0] = line_of(z);
    tid_z        = next_tid++;
    send(make_msg(OP_GETM, 1, tid_z, PartTwo, z, 1'b0, 1'b0, '0), accepted);
    wait_held(0, 1, name);

    // agent 4 takes L1 from agent 3, agent 1 waits behind it
    hold_on[3]   = 1;
    hold_line[3] = line_of(l1);
    tid_take     = next_tid++;
    send(make_msg(OP_GETM, 4, tid_take, PartTwo, l1, 1'b0, 1'b0, '0), accepted);
    wait_held(3, 1, name);
    tid_wait = next_tid++;
    send(make_msg(OP_GETM, 1, tid_wait, PartTwo, l1, 1'b0, 1'b0, '0), accepted);

    // agents 5 to 7 read the lines of the run, and the owners hold every answer
    for (int a = 8; a < 12; a++) hold_all[a] = 1;
    for (int k = 0; k < RunLines; k++) begin
      run_tid[k] = next_tid++;
      send(make_msg(OP_GETS, 5 + k % 3, run_tid[k], '0, run_line[k], 1'b0, 1'b0, '0), accepted);
    end
    for (int a = 8; a < 12; a++) wait_held(a, RunLines / 4, name);

    // the answer of agent 3 first, then the run
    hold_on[4]   = 1;
    hold_line[4] = line_of(l1);
    meets        = stale_meets;
    release_hold(3);
    for (int a = 8; a < 12; a++) release_hold(a);
    idle(3);
    tid_miss = next_tid++;
    send(make_msg(OP_GETM, 2, tid_miss, PartTwo, l0, 1'b0, 1'b0, '0), accepted);
    start = accepted;
    wait_held(4, 1, name);
    waited = 0;
    while ((answer_q.size() != 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    idle(delay);
    release_hold(4);

    take_data({name, " l1 to agent 4"}, 4, tid_take, l1, GRANT_M, seen);
    for (int k = 0; k < RunLines; k++) begin
      take_data($sformatf("%s run %0d to agent %0d", name, k, 5 + k % 3), 5 + k % 3, run_tid[k],
                run_line[k], GRANT_S, seen);
    end
    take_data({name, " l0"}, 2, tid_miss, l0, GRANT_M, seen);
    take_data({name, " l1 to agent 1"}, 1, tid_wait, l1, GRANT_M, seen);
    if (!answered[4].exists(line_of(l1)) || (seen <= answered[4][line_of(l1)])) begin
      fail($sformatf("%s: Data(M) L1 to agent 1 before agent 4 answered the recall", name));
    end
    if (seen - start > 4000) fail($sformatf("%s: L1 took %0d cycles", name, seen - start));
    release_hold(0);
    take_data({name, " z"}, 1, tid_z, z, GRANT_M, seen);
    idle(20);
    $display("[%0d] %s: done, %0d ops at P while a victim of their line retired", cycle, name,
             stale_meets - meets);
  endtask

  task automatic run_victim_stale_park();
    auto_copy    = 1;
    fast_answers = 1;
    for (int unsigned gap = 0; gap <= 6; gap++) victim_stale_park_round(gap, gap);
    for (int unsigned delay = 0; delay <= 4; delay++) victim_stale_park_run(delay, delay);
    $display("ops at P while a victim of their line retired: %0d", stale_meets);
    if (stale_meets == 0) fail("no op reached P in the cycle in which a victim of its line retired");
  endtask

  // ==========================================================================
  // Completion on an unreadable way
  // ==========================================================================

  // An owner holds a line in M with data of its own, and a request waits on
  // the owner's answer. The directory way of the line then takes a
  // double-bit error in its tag, so the completion misses at P. The owner's
  // Data must reach memory once, the set is recalled by one Inv-Set to every
  // agent, and the request runs again after the recall as a miss whose read
  // finds the owner's data in memory. Its fill is poisoned, because the
  // recall leaves the set loss flag set. Port 3 has source 15, the value
  // that home ops carry as no source. LineCplAgent maps to this slice, so
  // the owner's S copy is dropped by the Inv-Set.
  localparam logic [AddrW-1:0] LineProtoErr = AddrW'({26'd53, 8'd94, 6'd0});
  localparam logic [AddrW-1:0] LineCplAgent = AddrW'({26'd53, 8'd96, 6'd0});
  localparam int unsigned ProtoErrSlot = 12;
  localparam int unsigned CplOwner = 2;
  localparam int unsigned CplReader = 1;

  // Inv-Set broadcasts and memory reads of the line once the request is sent
  logic        [LineAddrW-1:0] cpl_line;
  bit                          cpl_watch;
  int unsigned                 cpl_inv_sets;
  int unsigned                 cpl_reads;
  int unsigned                 cpl_read_writes;
  bit                          cpl_other_sets;
  int unsigned                 other_inv_sets;

  always @(posedge clk) begin
    if (rst_n && cpl_watch) begin
      if (fwd_valid && fwd_ready && (fwd_msg.opcode == OP_INV_SET) && cpl_other_sets &&
          (fwd_msg.inv_set[7:0] != cpl_line[7:0])) begin
        other_inv_sets++;
      end else if (fwd_valid && fwd_ready && (fwd_msg.opcode == OP_INV_SET)) begin
        cpl_inv_sets++;
        if ((fwd_msg.dest != ~fence) || (fwd_msg.inv_set[7:0] != cpl_line[7:0]))
          fail($sformatf("Inv-Set to agents %h for set %0d, expected agents %h and set %0d",
                         fwd_msg.dest, fwd_msg.inv_set, ~fence, cpl_line[7:0]));
      end
      if (arvalid && arready && (araddr[AddrW-1:LineOffW] == cpl_line)) begin
        if (cpl_reads == 0) cpl_read_writes = u_mem.write_count(cpl_line);
        cpl_reads++;
      end
    end
  end

  // The recall can still run after the request has its answer, so the
  // slice is let run idle first. Then exactly one recall must have run.
  task automatic check_recall_done(input string what, input int unsigned sets = 1);
    int unsigned waited;
    waited = 0;
    while (((cpl_inv_sets == 0) || (trk_live != '0) || (wb_live != '0)) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    idle(20);
    $display("[%0d] %s: %0d Inv-Set, %0d ERR_TAG_DOUBLE, %0d ERR_SET_LOSS, %0d writes, %0d reads",
             cycle, what, cpl_inv_sets, tag_double_events, set_loss_events,
             u_mem.write_count(cpl_line), cpl_reads);
    if (cpl_inv_sets != 1) fail($sformatf("%s: %0d Inv-Set broadcasts, expected 1", what,
                                          cpl_inv_sets));
    if (tag_double_events == 0) fail($sformatf("%s: no ERR_TAG_DOUBLE", what));
    if (set_loss_events != sets)
      fail($sformatf("%s: %0d ERR_SET_LOSS events, expected %0d", what, set_loss_events, sets));
    if (other_inv_sets != sets - 1)
      fail($sformatf("%s: %0d Inv-Set broadcasts for other sets, expected %0d", what,
                     other_inv_sets, sets - 1));
  endtask

  task automatic check_cpl_outcome(input string what, input logic [LineW-1:0] owner_data,
                                   input int unsigned reads = 1, input int unsigned sets = 1);
    check_recall_done(what, sets);
    if (u_mem.write_count(cpl_line) != 1)
      fail($sformatf("%s: %0d writes of the line, expected 1", what, u_mem.write_count(cpl_line)));
    else if (u_mem.peek(cpl_line) != owner_data)
      fail($sformatf("%s: memory does not hold the owner's data", what));
    else if (u_mem.peek_poison(cpl_line)) fail($sformatf("%s: owner's data written poisoned", what));
    if (cpl_reads != reads)
      fail($sformatf("%s: %0d reads of the line, expected %0d", what, cpl_reads, reads));
    else if ((reads != 0) && (cpl_read_writes != 1))
      fail($sformatf("%s: line read before the owner's data was written", what));
  endtask

  // The owner takes the line in M with the given data and holds its answer
  // to the next forward of the line.
  task automatic owner_holds_m(input string what, input logic [AddrW-1:0] addr,
                               input logic [LineW-1:0] owner_data);
    int unsigned latency;
    get({what, "_getm"}, CplOwner, OP_GETM, '0, addr, GRANT_M, latency);
    copy[CplOwner][cpl_line]       = owner_data;
    copy_dirty[CplOwner][cpl_line] = 1'b1;

    hold_on[CplOwner]   = 1;
    hold_line[CplOwner] = cpl_line;
    cpl_watch           = 1;
  endtask

  task automatic run_proto_err_port3();
    logic [    LineW-1:0] owner_data;
    dma_line_t            msg;
    dma_line_rsp_t        rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineProtoErr);
    owner_data = agent_line(cpl_line, 36);
    owner_holds_m("proto_err", LineProtoErr, owner_data);
    msg                 = '0;
    msg.coherent        = 1'b1;
    msg.port            = 2'd3;
    msg.slot            = DmaSlotW'(ProtoErrSlot);
    msg.line            = cpl_line;
    msg.mask            = '1;
    dma_send(msg);
    wait_held(CplOwner, 1, "proto_err_fwd");
    corrupt_entry(LineProtoErr, DirEntryW - 2);
    release_hold(CplOwner);

    wait_dma_ack();
    if (dma_rsp_q.size() == 0) begin
      fail("proto_err: no DMA response");
    end else begin
      rsp = dma_rsp_q.pop_front();
      if (rsp.write || rsp.error || !rsp.poison || (rsp.port != 2'd3) ||
          (rsp.slot != DmaSlotW'(ProtoErrSlot)))
        fail($sformatf("proto_err: DMA response write %0d error %0d poison %0d port %0d slot %0d",
                       rsp.write, rsp.error, rsp.poison, rsp.port, rsp.slot));
    end
    check_cpl_outcome("proto_err", owner_data);
    if (dma_rsp_q.size() != 0)
      fail($sformatf("proto_err: %0d more DMA responses", dma_rsp_q.size()));
  endtask

  // The same with a GetS from an agent, whose Fwd-GetS leaves the owner a
  // clean S copy
  // The owner takes the line in M and the reader's GetS waits on the
  // owner's held answer, while the entry of bad_line is corrupted.
  task automatic gets_behind_owner(input string what, input logic [LineW-1:0] owner_data,
                                   input logic [AddrW-1:0] bad_line,
                                   output logic [TagIdW-1:0] tid,
                                   output longint unsigned accepted);
    owner_holds_m(what, LineCplAgent, owner_data);
    tid                 = next_tid;
    next_tid            = next_tid + 1;
    send(make_msg(OP_GETS, CplReader, tid, '0, LineCplAgent, 1'b0, 1'b0, '0), accepted);
    wait_held(CplOwner, 1, {what, "_fwd"});
    corrupt_entry(bad_line, DirEntryW - 2);
    release_hold(CplOwner);
  endtask

  task automatic run_cpl_tag_double();
    logic            [    LineW-1:0] owner_data;
    logic            [ TagIdW-1:0]   tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    rsp_t                            rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 37);
    if (slice_of(LineCplAgent) != '0) fail("LineCplAgent maps to another slice");
    gets_behind_owner("cpl", owner_data, LineCplAgent, tid, accepted);

    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("cpl_gets", rsp, GRANT_E);
    $display("[%0d] cpl_gets: Data(E) poisoned %0d in %0d cycles", cycle, rsp.poison,
             seen - accepted);
    check_cpl_outcome("cpl_gets", owner_data);
    if (copy[CplOwner].exists(cpl_line)) fail("cpl_gets: the owner kept its copy after the Inv-Set");
  endtask

  // The same GetS, but the way of a clean V line of the set takes the error.
  // The completion still hits and answers with the owner's data, which also
  // goes to memory, because the set keeps its old copy until the recall.
  localparam logic [AddrW-1:0] LineCplPeer = AddrW'({26'd54, 8'd96, 6'd0});

  task automatic run_cpl_tag_double_peer();
    int unsigned                     latency;
    logic            [    LineW-1:0] owner_data;
    logic            [ TagIdW-1:0]   tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    rsp_t                            rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 39);
    get("peer_gets", 4, OP_GETS, '0, LineCplPeer, GRANT_E, latency);
    put_s("peer_puts", 4, LineCplPeer);
    gets_behind_owner("peer", owner_data, LineCplPeer, tid, accepted);

    wait_rsp(CplReader, tid, rsp, seen);
    check_data("peer_gets_shared", rsp, GRANT_S, owner_data);
    check_cpl_outcome("peer_gets_shared", owner_data, 0);
    if (u_mem.write_count(line_of(LineCplPeer)) != 0)
      fail($sformatf("peer_gets_shared: %0d writes of the clean line",
                     u_mem.write_count(line_of(LineCplPeer))));
    if (copy[CplOwner].exists(cpl_line) || copy[CplReader].exists(cpl_line))
      fail("peer_gets_shared: a copy was kept after the Inv-Set");
  endtask

  // The line is dirty and clean of poison in the LLC when the owner takes
  // it in M and writes it. A GetS then waits on the owner's held answer, a
  // clean V line of the set takes the double-bit error, and the owner is
  // fenced. The completion hits and finds the owner's copy lost, so memory
  // must end with the line poisoned, not with the older LLC copy. A read
  // after LOSS_CLEAR takes the line from memory and must be poisoned. So
  // must a read of a second line that the owner held in M, because the
  // recall finds that copy lost too.
  localparam int unsigned LostWriter = 5;
  localparam int unsigned LostReader = 6;
  localparam logic [AddrW-1:0] LineLostSecond = AddrW'({26'd58, 8'd96, 6'd0});

  int unsigned lost_axi_events;

  task automatic run_lost_tag_double_peer();
    int unsigned                     latency;
    logic            [    LineW-1:0] owner_data;
    logic            [ TagIdW-1:0]   tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    rsp_t                            rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 41);
    get("lost_peer_gets", 4, OP_GETS, '0, LineCplPeer, GRANT_E, latency);
    put_s("lost_peer_puts", 4, LineCplPeer);
    get("lost_writer_getm", LostWriter, OP_GETM, '0, LineCplAgent, GRANT_M, latency);
    put_m("lost_writer_putm", LostWriter, '0, LineCplAgent, 40);

    // the owner also holds a second line of the set in M, which the recall
    // finds as a lost copy once the owner is fenced
    get("lost_second_getm", CplOwner, OP_GETM, '0, LineLostSecond, GRANT_M, latency);
    copy[CplOwner][line_of(LineLostSecond)]       = agent_line(line_of(LineLostSecond), 44);
    copy_dirty[CplOwner][line_of(LineLostSecond)] = 1'b1;

    // the owner is fenced while the GetS waits on its answer
    owner_holds_m("lost", LineCplAgent, owner_data);
    tid      = next_tid;
    next_tid = next_tid + 1;
    send(make_msg(OP_GETS, CplReader, tid, '0, LineCplAgent, 1'b0, 1'b0, '0), accepted);
    wait_held(CplOwner, 1, "lost_fwd");
    corrupt_entry(LineCplPeer, DirEntryW - 2);
    drop_held(CplOwner);
    fence[CplOwner] = 1'b1;
    copy[CplOwner].delete(cpl_line);
    copy_dirty[CplOwner].delete(cpl_line);
    copy[CplOwner].delete(line_of(LineLostSecond));
    copy_dirty[CplOwner].delete(line_of(LineLostSecond));

    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("lost_gets", rsp, GRANT_S);
    check_recall_done("lost");
    $display("[%0d] lost: memory poison %0d after %0d writes", cycle,
             u_mem.peek_poison(cpl_line), u_mem.write_count(cpl_line));
    if (!u_mem.peek_poison(cpl_line))
      fail("lost: memory holds the line unpoisoned after the recall");
    if ((u_mem.write_count(line_of(LineLostSecond)) != 1) ||
        !u_mem.peek_poison(line_of(LineLostSecond)))
      fail($sformatf("lost: %0d writes of the fenced owner's second line, poison %0d",
                     u_mem.write_count(line_of(LineLostSecond)),
                     u_mem.peek_poison(line_of(LineLostSecond))));
    if (copy[CplReader].exists(cpl_line)) fail("lost: the reader kept its copy after the Inv-Set");

    // the fill comes from memory once the set loss flag is cleared
    maint_command("lost_loss_clear", MNT_LOSS_CLEAR, LineCplAgent, LineCplAgent);
    get("lost_reread", LostReader, OP_GETS, '0, LineCplAgent, GRANT_E, latency, 1);
    get("lost_second_reread", LostReader, OP_GETS, '0, LineLostSecond, GRANT_E, latency, 1);
    if (lost_axi_events != 2)
      fail($sformatf("lost: %0d ERR_AXI_READ events for the rereads, expected 2",
                     lost_axi_events));
  endtask

  // A flush of the line waits on the owner's Fwd-GetM answer. The step is
  // issued again after the recall, finds the line gone and ends the flush
  // without reading memory.
  task automatic run_flush_tag_double();
    logic [LineW-1:0] owner_data;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 38);
    owner_holds_m("flush_tag", LineCplAgent, owner_data);
    fork
      flush_range("flush_tag", LineCplAgent, LineCplAgent);
      begin
        wait_held(CplOwner, 1, "flush_tag_fwd");
        corrupt_entry(LineCplAgent, DirEntryW - 2);
        release_hold(CplOwner);
      end
    join
    check_cpl_outcome("flush_tag", owner_data, 0);
    if (copy[CplOwner].exists(cpl_line)) fail("flush_tag: the owner kept its copy");
  endtask

  // A coherent byte-masked DMA write to a line two agents share waits on
  // their Inv-Acks while the way of a clean V line of the set takes the
  // error. The completion merges the DMA bytes over the LLC copy, and that
  // merged line must also reach memory once, unpoisoned, because the set
  // keeps its old clean copy until the recall.
  localparam logic [LineBytes-1:0] MergeMask = 64'h0ff0_0000_00ff_f000;
  localparam int unsigned MergeSlot = 11;

  task automatic run_merge_tag_double_peer();
    int unsigned      latency;
    logic [LineW-1:0] data;
    logic [LineW-1:0] merged;
    dma_line_t        msg;
    dma_line_rsp_t    rsp;
    auto_copy = 1;
    cpl_line  = line_of(LineCplAgent);
    get("merge_peer_gets", 4, OP_GETS, '0, LineCplPeer, GRANT_E, latency);
    put_s("merge_peer_puts", 4, LineCplPeer);
    get("merge_gets_owner", 5, OP_GETS, '0, LineCplAgent, GRANT_E, latency);
    get("merge_gets_shared", 6, OP_GETS, '0, LineCplAgent, GRANT_S, latency);

    data         = agent_line(cpl_line, 42) ^ {LineW / 32{32'h0f0f_f0f0}};
    merged       = merge_bytes(expected(LineCplAgent), data, MergeMask);
    msg          = '0;
    msg.write    = 1'b1;
    msg.coherent = 1'b1;
    msg.port     = 2'd1;
    msg.slot     = DmaSlotW'(MergeSlot);
    msg.line     = cpl_line;
    msg.mask     = MergeMask;
    msg.data     = data;
    msg.parity   = line_parity(data);
    hold_on[6]   = 1;
    hold_line[6] = cpl_line;
    cpl_watch    = 1;
    dma_send(msg);
    wait_held(6, 1, "merge_inv");
    corrupt_entry(LineCplPeer, DirEntryW - 2);
    release_hold(6);

    wait_dma_ack();
    if (dma_rsp_q.size() == 0) begin
      fail("merge_peer: no DMA write ack");
    end else begin
      rsp = dma_rsp_q.pop_front();
      if (!rsp.write || rsp.error || rsp.poison || (rsp.port != 2'd1) ||
          (rsp.slot != DmaSlotW'(MergeSlot)))
        fail($sformatf("merge_peer: DMA ack write %0d error %0d poison %0d port %0d slot %0d",
                       rsp.write, rsp.error, rsp.poison, rsp.port, rsp.slot));
    end
    check_cpl_outcome("merge_peer", merged, 0);
    if (u_mem.write_count(line_of(LineCplPeer)) != 0)
      fail($sformatf("merge_peer: %0d writes of the clean line",
                     u_mem.write_count(line_of(LineCplPeer))));
    if (dma_rsp_q.size() != 0) fail($sformatf("merge_peer: %0d more DMA acks", dma_rsp_q.size()));
    expect_line[cpl_line] = merged;
  endtask

  // ==========================================================================
  // Fill on an unreadable way
  // ==========================================================================

  // A fill that takes a pipeline slot finds its own directory way unreadable
  // at P, because the way took a double-bit error while the memory read was
  // held. The fill is dropped, the set is recalled by one Inv-Set, and the
  // request runs again after the recall as a new miss. Its second fill is
  // poisoned by the set loss flag, and the requester is answered once. The
  // GetS line is poisoned in memory, so that its first fill takes a slot.
  localparam logic [AddrW-1:0] LineFillAgent = AddrW'({26'd55, 8'd98, 6'd0});
  localparam logic [AddrW-1:0] LineFillDma = AddrW'({26'd59, 8'd100, 6'd0});
  localparam int unsigned FillHold = 20;
  localparam int unsigned FillSlot = 9;
  localparam logic [LineBytes-1:0] FillMask = 64'h00ff_0000_f00f_0ff0;

  // the first read of cpl_line is held in memory while its way is corrupted
  task automatic corrupt_under_fill(input string what, input logic [AddrW-1:0] addr);
    int unsigned waited;
    waited = 0;
    while ((cpl_reads == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (cpl_reads == 0) fail($sformatf("%s: no memory read of the line", what));
    idle(FillHold);
    corrupt_entry(addr, DirEntryW - 2);
    u_mem.read_hold = 1'b0;
  endtask

  // outcome of the recall and the rerun, once the slice is idle again
  task automatic check_fill_outcome(input string what, input int unsigned sets = 1);
    check_recall_done(what, sets);
    if (cpl_reads != 2)
      fail($sformatf("%s: %0d reads of the line, expected 2", what, cpl_reads));
    if (u_mem.write_count(cpl_line) != 0)
      fail($sformatf("%s: %0d writes of the line, expected none", what,
                     u_mem.write_count(cpl_line)));
  endtask

  task automatic run_fill_tag_double();
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    auto_copy                      = 1;
    cpl_line                       = line_of(LineFillAgent);
    cpl_watch                      = 1;
    u_mem.mem_poison[cpl_line]     = 1'b1;
    u_mem.read_hold                = 1'b1;
    tid                            = next_tid;
    next_tid                       = next_tid + 1;
    if (slice_of(LineFillAgent) != '0) fail("LineFillAgent maps to another slice");
    send(make_msg(OP_GETS, CplReader, tid, '0, LineFillAgent, 1'b0, 1'b0, '0), accepted);
    corrupt_under_fill("fill_gets", LineFillAgent);

    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("fill_gets", rsp, GRANT_E);
    $display("[%0d] fill_gets: Data(E) poisoned %0d in %0d cycles", cycle, rsp.poison,
             seen - accepted);
    check_fill_outcome("fill_gets");

    // both reads return the poison of memory
    if (fill_axi_events != 2)
      fail($sformatf("fill_gets: %0d ERR_AXI_READ events, expected 2", fill_axi_events));
  endtask

  // The same for a coherent byte-masked DMA write, whose first fill merges
  // under its bytes. The write is acknowledged once, poisoned, and the line
  // it leaves in the LLC is poisoned.
  task automatic run_fill_tag_double_dma();
    logic [LineW-1:0] data;
    dma_line_t        msg;
    dma_line_rsp_t    rsp;
    auto_copy       = 1;
    cpl_line        = line_of(LineFillDma);
    cpl_watch       = 1;
    u_mem.read_hold = 1'b1;
    data            = agent_line(cpl_line, 41) ^ {LineW / 32{32'h0f0f_f0f0}};
    msg             = '0;
    msg.write       = 1'b1;
    msg.coherent    = 1'b1;
    msg.port        = 2'd1;
    msg.slot        = DmaSlotW'(FillSlot);
    msg.line        = cpl_line;
    msg.mask        = FillMask;
    msg.data        = data;
    msg.parity      = line_parity(data);
    if (slice_of(LineFillDma) != '0) fail("LineFillDma maps to another slice");
    dma_send(msg);
    corrupt_under_fill("fill_dma", LineFillDma);

    wait_dma_ack();
    if (dma_rsp_q.size() == 0) begin
      fail("fill_dma: no DMA write ack");
    end else begin
      rsp = dma_rsp_q.pop_front();
      if (!rsp.write || rsp.error || !rsp.poison || (rsp.port != 2'd1) ||
          (rsp.slot != DmaSlotW'(FillSlot)))
        fail($sformatf("fill_dma: DMA ack write %0d error %0d poison %0d port %0d slot %0d",
                       rsp.write, rsp.error, rsp.poison, rsp.port, rsp.slot));
    end
    check_fill_outcome("fill_dma");
    if (dma_rsp_q.size() != 0) fail($sformatf("fill_dma: %0d more DMA acks", dma_rsp_q.size()));

    // the line stays poisoned in the LLC
    begin
      rsp_t              line_rsp;
      logic [TagIdW-1:0] tid;
      longint unsigned   accepted;
      longint unsigned   seen;
      tid      = next_tid;
      next_tid = next_tid + 1;
      send(make_msg(OP_GETS, CplReader, tid, '0, LineFillDma, 1'b0, 1'b0, '0), accepted);
      wait_rsp(CplReader, tid, line_rsp, seen);
      check_poisoned("fill_dma_read", line_rsp, GRANT_E);
      idle(agent_turn);
    end
  endtask

  // ==========================================================================
  // Parks and restarts in a set with an unreadable way
  // ==========================================================================

  // completions parked and fills restarted at P in a set with an unreadable way
  int unsigned park_recall_full;
  int unsigned park_wb_full;
  int unsigned fill_restart_full;

  always @(posedge clk) begin
    if (rst_n && u_dut.u_pipe_p.fire && u_dut.u_pipe_p.p_tag_double) begin
      if ((u_dut.u_pipe_p.p_op.kind == OPK_COMPLETE) &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_PARK_RES)) begin
        if (u_dut.u_pipe_p.pout.trk_resource == RES_VICTIM_TRK) park_recall_full++;
        if (u_dut.u_pipe_p.pout.trk_resource == RES_WB_ENTRY) park_wb_full++;
      end
      if ((u_dut.u_pipe_p.p_op.kind inside {OPK_FILL_ERR, OPK_FILL_MRG}) &&
          (u_dut.u_pipe_p.pout.trk_action == TRK_RESTART) && !u_dut.u_pipe_p.recall_ready) begin
        fill_restart_full++;
      end
    end
  end

  task automatic wait_count(input string what, ref int unsigned count);
    int unsigned waited;
    waited = 0;
    while ((count == 0) && (waited < RspWait)) begin
      idle(1);
      waited++;
    end
    if (count == 0) fail($sformatf("%s: never seen", what));
    else $display("[%0d] %s seen %0d times", cycle, what, count);
  endtask

  // the first line of this slice in a set, from a tag on
  function automatic logic [AddrW-1:0] own_line(int unsigned tag, int unsigned set);
    logic [AddrW-1:0] addr;
    for (int unsigned t = tag; t < tag + 64; t++) begin
      addr = AddrW'({26'(t), 8'(set), 6'd0});
      if (slice_of(addr) == '0) return addr;
    end
    return '0;
  endfunction

  // Four sets, as many as the recall queue holds, each keep a GetS waiting
  // on the held answer of an M owner and take a double-bit error in a clean
  // V way. A GetS to that way asks for the recall of its set, which then
  // waits in the queue while its set is busy.
  localparam int unsigned QueueSets = 4;
  localparam int unsigned QueueFirstSet = 100;
  localparam int unsigned QueueOwner = 7;
  localparam int unsigned QueueReader = 8;
  localparam int unsigned QueueProbe = 9;

  logic [AddrW-1:0]  queue_line     [QueueSets];
  logic [AddrW-1:0]  queue_peer     [QueueSets];
  logic [TagIdW-1:0] queue_read_tid [QueueSets];
  logic [TagIdW-1:0] queue_probe_tid[QueueSets];

  task automatic fill_recall_queue(input string what);
    int unsigned     latency;
    longint unsigned accepted;
    cpl_other_sets = 1;
    for (int unsigned i = 0; i < QueueSets; i++) begin
      queue_line[i] = own_line(60, QueueFirstSet + i);
      queue_peer[i] = own_line(int'(queue_line[i][AddrW-1:14]) + 1, QueueFirstSet + i);
      get({what, "_peer_gets"}, QueueProbe, OP_GETS, '0, queue_peer[i], GRANT_E, latency);
      put_s({what, "_peer_puts"}, QueueProbe, queue_peer[i]);
      get({what, "_owner_getm"}, QueueOwner, OP_GETM, '0, queue_line[i], GRANT_M, latency);
    end
    hold_all[QueueOwner] = 1;
    for (int unsigned i = 0; i < QueueSets; i++) begin
      queue_read_tid[i] = next_tid;
      next_tid          = next_tid + 1;
      send(make_msg(OP_GETS, QueueReader, queue_read_tid[i], '0, queue_line[i], 1'b0, 1'b0, '0),
           accepted);
      wait_held(QueueOwner, i + 1, {what, "_fwd"});
      corrupt_entry(queue_peer[i], DirEntryW - 2);
      queue_probe_tid[i] = next_tid;
      next_tid           = next_tid + 1;
      send(make_msg(OP_GETS, QueueProbe, queue_probe_tid[i], '0, queue_peer[i], 1'b0, 1'b0, '0),
           accepted);
    end
    idle(20);
    if (!u_dut.u_pipe_p.recall_ready) $display("[%0d] %s: recall queue full", cycle, what);
    else fail($sformatf("%s: the recall queue still takes sets", what));
  endtask

  // The owner answers, the four sets complete and are recalled. Each reader
  // gets the owner's clean data, and each GetS of a recalled way runs again
  // as a miss filled poisoned, because its set is marked lost.
  task automatic drain_recall_queue(input string what);
    rsp_t            rsp;
    longint unsigned seen;
    release_hold(QueueOwner);
    for (int unsigned i = 0; i < QueueSets; i++) begin
      wait_rsp(QueueReader, queue_read_tid[i], rsp, seen);
      check_data({what, "_queue_gets"}, rsp, GRANT_S, expected(queue_line[i]));
      wait_rsp(QueueProbe, queue_probe_tid[i], rsp, seen);
      check_poisoned({what, "_queue_probe"}, rsp, GRANT_E);
    end
  endtask

  // A completion whose own way is unreadable finds the recall queue full and
  // parks, then writes the owner's Data to memory and runs again once a
  // recall of the queue has finished.
  task automatic run_cpl_park_recall();
    logic            [    LineW-1:0] owner_data;
    logic            [ TagIdW-1:0]   tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    rsp_t                            rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 42);
    fill_recall_queue("park_recall");
    gets_behind_owner("park_recall", owner_data, LineCplAgent, tid, accepted);
    wait_count("park_recall: completion parked on the full recall queue", park_recall_full);
    idle(50);
    if (u_mem.write_count(cpl_line) != 0) fail("park_recall: line written while parked");

    drain_recall_queue("park_recall");
    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("park_recall_gets", rsp, GRANT_E);
    check_cpl_outcome("park_recall", owner_data, 1, QueueSets + 1);
  endtask

  // The same completion finds every writeback entry taken by dirty victims
  // whose writes wait for their B response, and parks until one is freed.
  localparam int unsigned WbFillSet = 106;
  localparam int unsigned WbFillAgent = 10;

  task automatic run_cpl_park_wb();
    logic            [    LineW-1:0] owner_data;
    logic            [    AddrW-1:0] lines[NumWbEntries + 1];
    logic            [ TagIdW-1:0]   tid;
    longint unsigned                 accepted;
    longint unsigned                 seen;
    int unsigned                     latency;
    rsp_t                            rsp;
    auto_copy  = 1;
    cpl_line   = line_of(LineCplAgent);
    owner_data = agent_line(cpl_line, 43);

    // every line after the first evicts the one before from the one-way
    // partition, dirty, and its write is held
    u_mem.write_hold = 1'b1;
    for (int unsigned i = 0; i <= NumWbEntries; i++) begin
      lines[i] = own_line(i == 0 ? 200 : int'(lines[i-1][AddrW-1:14]) + 1, WbFillSet);
      get("park_wb_fill_getm", WbFillAgent, OP_GETM, 3'd1, lines[i], GRANT_M, latency);
      put_m("park_wb_fill_putm", WbFillAgent, 3'd1, lines[i], 50 + i);
    end
    idle(20);
    if (wb_live != (WbIdW + 1)'(NumWbEntries))
      fail($sformatf("park_wb: %0d writeback entries live, expected %0d", wb_live, NumWbEntries));

    owner_holds_m("park_wb", LineCplAgent, owner_data);
    tid      = next_tid;
    next_tid = next_tid + 1;
    send(make_msg(OP_GETS, CplReader, tid, '0, LineCplAgent, 1'b0, 1'b0, '0), accepted);
    wait_held(CplOwner, 1, "park_wb_fwd");
    corrupt_entry(LineCplAgent, DirEntryW - 2);
    release_hold(CplOwner);
    wait_count("park_wb: completion parked without a writeback entry", park_wb_full);
    idle(50);
    u_mem.write_hold = 1'b0;

    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("park_wb_gets", rsp, GRANT_E);
    check_cpl_outcome("park_wb", owner_data);
    for (int unsigned i = 0; i < NumWbEntries; i++) begin
      if ((u_mem.write_count(line_of(lines[i])) != 1) ||
          (u_mem.peek(line_of(lines[i])) != expected(lines[i])))
        fail($sformatf("park_wb: evicted line %h not written once with its data", lines[i]));
    end
  endtask

  // A GetS whose poisoned fill meets its own way made unreadable while the
  // read was held finds the recall queue full. The fill restarts the request
  // at once, which waits for room in the queue and then for the recall, and
  // is answered once from its second read.
  task automatic run_fill_restart_recall();
    logic            [TagIdW-1:0] tid;
    longint unsigned              accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    auto_copy                  = 1;
    cpl_line                   = line_of(LineFillAgent);
    cpl_watch                  = 1;
    fill_recall_queue("fill_restart");
    u_mem.mem_poison[cpl_line] = 1'b1;
    u_mem.read_hold            = 1'b1;
    tid                        = next_tid;
    next_tid                   = next_tid + 1;
    send(make_msg(OP_GETS, CplReader, tid, '0, LineFillAgent, 1'b0, 1'b0, '0), accepted);
    corrupt_under_fill("fill_restart", LineFillAgent);
    wait_count("fill_restart: fill restarted on the full recall queue", fill_restart_full);
    idle(50);

    drain_recall_queue("fill_restart");
    wait_rsp(CplReader, tid, rsp, seen);
    check_poisoned("fill_restart_gets", rsp, GRANT_E);
    check_fill_outcome("fill_restart", QueueSets + 1);
    if (fill_axi_events != 2)
      fail($sformatf("fill_restart: %0d ERR_AXI_READ events, expected 2", fill_axi_events));
  endtask

  // ==========================================================================
  // Aged request that cannot be taken
  // ==========================================================================

  // Agents 0 to 3 own 60 lines in M and hold back their answers to the 60
  // forwards of GetS requests, so every request tracker waits. Agent 4 sends
  // 16 of them (its quota), all to lines of agent 0. One more GetS of agent 4
  // then waits in A past the age limit. Agents 1 to 3 let their 44 answers
  // go first, and their completions must pass the arbiter at the rate the
  // answers arrive (one per three cycles, 132 cycles for 44). Completions
  // that each waited out the age limit of 15 cycles would take at least
  // 44 x 16 = 704 cycles. Agent 0 answers last, which frees the quota of
  // agent 4.
  localparam int unsigned AgedLines = NumReqTrk;
  localparam int unsigned AgedQuota = 16;
  localparam int unsigned AgedHold = 60;
  localparam int unsigned AgedBudget = 300;

  // cycles in which the request class of the arbiter (class 2) is at its age
  // limit (15) while its request is not taken
  int unsigned aged_blocked;

  always @(posedge clk) begin
    if (!rst_n) aged_blocked <= 0;
    else if ((u_dut.u_arb.age[2] == 4'd15) && req_valid && !req_ready)
      aged_blocked <= aged_blocked + 1;
  end

  function automatic logic [AddrW-1:0] aged_line(int unsigned i);
    return AddrW'({26'(60 + i / 64), 8'(128 + i % 64), 6'd0});
  endfunction

  function automatic int unsigned aged_owner(int unsigned i);
    return (i < AgedQuota) ? 0 : 1 + (i - AgedQuota) / 15;
  endfunction

  function automatic int unsigned aged_reader(int unsigned i);
    return (i < AgedQuota) ? 4 : 5 + (i - AgedQuota) % 7;
  endfunction

  // tags of the GetS requests that hold the request trackers
  logic [TagIdW-1:0] aged_tids[AgedLines];

  // every request tracker waits on a forward that its owner holds
  task automatic fill_request_trackers(input string what);
    longint unsigned accepted;
    longint unsigned seen;
    rsp_t            rsp;
    int unsigned     held;

    // owners take the lines in M, back to back
    for (int i = 0; i < AgedLines; i++) begin
      aged_tids[i] = next_tid;
      next_tid     = next_tid + 1;
      send(make_msg(OP_GETM, aged_owner(i), aged_tids[i], '0, aged_line(i), 1'b0, 1'b0, '0),
           accepted);
    end
    for (int i = 0; i < AgedLines; i++) begin
      wait_rsp(aged_owner(i), aged_tids[i], rsp, seen);
      check_data($sformatf("%s_getm[%0d]", what, i), rsp, GRANT_M, expected(aged_line(i)));
    end
    idle(agent_turn);

    // one forward per request tracker, all held by the owners
    for (int a = 0; a < 4; a++) hold_all[a] = 1;
    for (int i = 0; i < AgedLines; i++) begin
      aged_tids[i] = next_tid;
      next_tid     = next_tid + 1;
      send(make_msg(OP_GETS, aged_reader(i), aged_tids[i], '0, aged_line(i), 1'b0, 1'b0, '0),
           accepted);
    end
    held = 0;
    for (int k = 0; k < RspWait && held < AgedLines; k++) begin
      idle(1);
      held = 0;
      for (int a = 0; a < 4; a++) held += held_count(a);
    end
    $display("[%0d] %s: %0d forwards held, %0d trackers live", cycle, what, held, trk_live);
    if (held != AgedLines)
      fail($sformatf("%s: %0d forwards held, expected %0d", what, held, AgedLines));
  endtask

  task automatic run_arb_aged_full();
    logic            [TagIdW-1:0] extra_tid;
    longint unsigned              extra_accepted;
    longint unsigned              released;
    longint unsigned              seen;
    longint unsigned              last_seen;
    rsp_t                         rsp;
    auto_copy = 1;
    fill_request_trackers("aged");

    extra_tid = next_tid;
    next_tid  = next_tid + 1;
    fork
      send(make_msg(OP_GETS, 4, extra_tid, '0, aged_line(AgedLines), 1'b0, 1'b0, '0),
           extra_accepted);
      begin
        idle(AgedHold);
        released  = cycle;
        last_seen = cycle;
        for (int a = 1; a < 4; a++) release_hold(a);
        for (int i = AgedQuota; i < AgedLines; i++) begin
          wait_rsp(aged_reader(i), aged_tids[i], rsp, seen);
          check_data($sformatf("aged_gets[%0d]", i), rsp, GRANT_S, expected(aged_line(i)));
          if (seen > last_seen) last_seen = seen;
        end
        $display("[%0d] aged: %0d completions in %0d cycles, request aged and refused for %0d",
                 cycle, AgedLines - AgedQuota, last_seen - released, aged_blocked);
        if (last_seen - released > AgedBudget)
          fail($sformatf("aged: %0d completions took %0d cycles, budget %0d",
                         AgedLines - AgedQuota, last_seen - released, AgedBudget));
        release_hold(0);
      end
    join
    $display("[%0d] aged: extra GetS accepted", cycle);
    if (aged_blocked == 0) fail("aged: the extra GetS never reached the age limit");

    for (int i = 0; i < AgedQuota; i++) begin
      wait_rsp(4, aged_tids[i], rsp, seen);
      check_data($sformatf("aged_gets[%0d]", i), rsp, GRANT_S, expected(aged_line(i)));
    end
    wait_rsp(4, extra_tid, rsp, seen);
    check_data("aged_extra", rsp, GRANT_E, expected(aged_line(AgedLines)));
    idle(agent_turn);
  endtask

  // ==========================================================================
  // Maintenance step beside a refused request
  // ==========================================================================

  // Every request tracker waits as above, and a GetS of agent 5, which is
  // below its quota, waits in A for a request tracker. A flush of one line
  // that is dirty in the LLC then offers its step, which needs a reserved
  // tracker. The step must be taken within MaintBound cycles of its offer,
  // well inside the age limit of 15 cycles, while the GetS still waits and
  // before any request tracker frees.
  localparam int unsigned MaintBound = 2;
  localparam int unsigned MaintHold = 30;
  localparam logic [AddrW-1:0] LineMaintBase = AddrW'({26'd54, 8'd96, 6'd0});

  // maintenance steps at the arbiter, with the longest wait from offer to take
  bit              maint_waiting;
  longint unsigned maint_offered;
  int unsigned     maint_steps;
  int unsigned     maint_longest;
  int unsigned     maint_beside_request;

  always @(posedge clk) begin
    if (!rst_n) begin
      maint_waiting        = 0;
      maint_offered        = 0;
      maint_steps          = 0;
      maint_longest        = 0;
      maint_beside_request = 0;
    end else if (u_dut.u_mnt_chan.valid) begin
      if (!maint_waiting) maint_offered = cycle;
      if (u_dut.u_mnt_chan.ready) begin
        maint_steps++;
        if (int'(cycle - maint_offered) > maint_longest)
          maint_longest = int'(cycle - maint_offered);
        if (req_valid && !req_ready && !u_dut.u_trk_if.req_trk_free) maint_beside_request++;
        maint_waiting = 0;
      end else begin
        maint_waiting = 1;
      end
    end
  end

  task automatic run_arb_maint_full();
    logic            [ AddrW-1:0] flush_addr;
    logic            [TagIdW-1:0] extra_tid;
    longint unsigned              extra_accepted;
    longint unsigned              seen;
    rsp_t                         rsp;
    int unsigned                  latency;
    int unsigned                  writes;
    auto_copy = 1;

    // a line of this slice, dirty in the LLC
    flush_addr = LineMaintBase;
    while (slice_of(flush_addr) != '0) flush_addr = flush_addr + AddrW'(64);
    get("maint_getm", 8, OP_GETM, '0, flush_addr, GRANT_M, latency);
    put_m("maint_putm", 8, '0, flush_addr, 41);

    fill_request_trackers("maint");

    extra_tid = next_tid;
    next_tid  = next_tid + 1;
    fork
      send(make_msg(OP_GETS, 5, extra_tid, '0, aged_line(AgedLines), 1'b0, 1'b0, '0),
           extra_accepted);
      begin
        idle(MaintHold);
        if (!req_valid || u_dut.u_trk_if.req_trk_free || src_full[5])
          fail("maint: the GetS of agent 5 does not wait for a request tracker");

        maint_longest        = 0;
        maint_beside_request = 0;
        flush_range("maint_flush", flush_addr, flush_addr);
        $display("[%0d] maint: %0d steps, longest wait %0d cycles (bound %0d), %0d beside the GetS",
                 cycle, maint_steps, maint_longest, MaintBound, maint_beside_request);
        if (maint_beside_request == 0)
          fail("maint: no maintenance step was taken while the GetS waited for a tracker");
        if (maint_longest > MaintBound)
          fail($sformatf("maint: a maintenance step waited %0d cycles, bound %0d", maint_longest,
                         MaintBound));
        if (!req_valid) fail("maint: the GetS was taken while every request tracker was held");
        writes = u_mem.write_count(line_of(flush_addr));
        if (writes != 1)
          fail($sformatf("maint: %0d writes of the flushed line, expected 1", writes));
        else if (u_mem.peek(line_of(flush_addr)) != expected(flush_addr))
          fail("maint: flushed line written with the wrong data");

        for (int a = 0; a < 4; a++) release_hold(a);
      end
    join
    $display("[%0d] maint: GetS of agent 5 accepted", cycle);

    for (int i = 0; i < AgedLines; i++) begin
      wait_rsp(aged_reader(i), aged_tids[i], rsp, seen);
      check_data($sformatf("maint_gets[%0d]", i), rsp, GRANT_S, expected(aged_line(i)));
    end
    wait_rsp(5, extra_tid, rsp, seen);
    check_data("maint_extra", rsp, GRANT_E, expected(aged_line(AgedLines)));
    get("maint_reread", 9, OP_GETS, '0, flush_addr, GRANT_E, latency);
    idle(agent_turn);
  endtask

  initial begin
    int unsigned latency;
    int unsigned hit_latency;
    int unsigned waited;

    errors         = 0;
    stall_cycles   = 0;
    set_bypasses   = 0;
    axi_err_events = 0;
    buf_err_events = 0;
    cpl_watch      = 0;
    cpl_inv_sets   = 0;
    cpl_reads      = 0;
    buf_err_line   = '1;
    buf_line_writes   = 0;
    buf_line_poisoned = 0;
    lb_flip_armed  = 0;
    lb_flip_due    = 0;
    lb_flips       = 0;
    cfg_over_on    = 0;
    next_tid       = 8'h10;
    answers_sent   = 0;
    fast_answers   = 0;
    auto_copy      = 0;
    foreach (hold_on[a]) hold_on[a] = 0;
    foreach (hold_all[a]) hold_all[a] = 0;
    stale_meets    = 0;
    rst_n          = 1'b0;
    req_valid      = 1'b0;
    req_msg        = '0;
    dma_valid      = 1'b0;
    dma_msg        = '0;
    fwd_ready      = 1'b1;
    rsp_ready      = 1'b1;
    dma_rsp_ready  = 1'b1;
    mnt_valid      = 1'b0;
    mnt_op         = MNT_FLUSH;
    mnt_start      = '0;
    mnt_end        = '0;
    mnt_set        = '0;
    fence          = '0;
    err_ready      = 1'b1;
    buf_err_port   = 1;
    rsp_in_valid   = 1'b0;
    rsp_in_msg     = '0;

    idle(5);
    rst_n  = 1'b1;
    waited = 0;
    while (sweep_busy) begin
      idle(1);
      waited++;
    end
    $display("[%0d] tag sweep done after %0d cycles", cycle, waited);

    if (test_name == "slice_dma_poison") begin
      run_dma_poison();
    end else if (test_name == "slice_maint_flush") begin
      run_maint_flush();
    end else if (test_name == "slice_lb_owner_parity") begin
      run_lb_owner_parity();
    end else if (test_name == "slice_lb_victim_parity") begin
      run_lb_victim_parity();
    end else if (test_name == "slice_cfg_reset") begin
      run_cfg_reset();
    end else if (fb_late_on) begin
      run_fb_late_parity();
    end else if (test_name == "slice_buf_parity_poison") begin
      run_buf_parity_poison();
    end else if (test_name == "slice_buf_parity_port3") begin
      // DMA port 3 has source 15, the value that home ops carry as no source
      buf_err_port = 3;
      run_buf_parity_poison();
    end else if (axi_err_on) begin
      // a read error poisons the fill, and the line stays poisoned in the LLC
      get("gets_slverr", 0, OP_GETS, '0, {u_mem.err_line, 6'd0}, GRANT_E, latency, 1);
      put_s("puts_poisoned", 0, {u_mem.err_line, 6'd0});
      get("gets_poisoned_hit", 1, OP_GETS, '0, {u_mem.err_line, 6'd0}, GRANT_E, latency, 1);
      idle(50);
      if (axi_err_events != 1)
        fail($sformatf("%0d AXI read error events, expected 1", axi_err_events));
    end else if (test_name == "slice_victim_replay") begin
      run_victim_replay();
    end else if (test_name == "slice_victim_stale_park") begin
      run_victim_stale_park();
    end else if (test_name == "slice_dma_mask") begin
      run_dma_mask();
    end else if (test_name == "slice_dma_shared") begin
      run_dma_shared();
    end else if (test_name == "slice_dma_evict") begin
      run_dma_evict();
    end else if (test_name == "slice_victim_recall_wb") begin
      run_victim_recall_wb();
    end else if (test_name == "slice_set_recall_data") begin
      run_set_recall_data();
    end else if (test_name == "slice_set_recall_foreign") begin
      run_set_recall_foreign();
    end else if (test_name == "slice_proto_err_port3") begin
      run_proto_err_port3();
    end else if (test_name == "slice_cpl_tag_double") begin
      run_cpl_tag_double();
    end else if (test_name == "slice_flush_tag_double") begin
      run_flush_tag_double();
    end else if (test_name == "slice_cpl_tag_double_peer") begin
      run_cpl_tag_double_peer();
    end else if (test_name == "slice_merge_tag_double_peer") begin
      run_merge_tag_double_peer();
    end else if (test_name == "slice_lost_tag_double_peer") begin
      run_lost_tag_double_peer();
    end else if (test_name == "slice_cpl_park_recall") begin
      run_cpl_park_recall();
    end else if (test_name == "slice_cpl_park_wb") begin
      run_cpl_park_wb();
    end else if (test_name == "slice_fill_restart_recall") begin
      run_fill_restart_recall();
    end else if (test_name == "slice_fill_tag_double") begin
      run_fill_tag_double();
    end else if (test_name == "slice_fill_tag_double_dma") begin
      run_fill_tag_double_dma();
    end else if (test_name == "slice_arb_aged_full") begin
      run_arb_aged_full();
    end else if (test_name == "slice_arb_maint_full") begin
      run_arb_maint_full();
    end else begin
      run_directed();
    end

    // drain
    idle(200);
    if (rsp_q.size() != 0) fail($sformatf("%0d unexpected responses", rsp_q.size()));
    if (ack_q.size() != 0) fail($sformatf("%0d unexpected Put-Acks", ack_q.size()));
    if (answer_q.size() != 0) fail("answers left unsent");
    if (u_mem.bad_bursts != 0 || u_mem.wr_bad_bursts != 0) fail("malformed AXI burst");
    if (!axi_err_on && u_mem.write_count(LineX[AddrW-1:LineOffW]) != 0) begin
      fail("unexpected writeback of X");
    end
    $display("pipeline stalled on output backpressure for %0d cycles", stall_cycles);
    if (stall_on && stall_cycles == 0) fail("backpressure never stalled the pipeline");
    $display("same-set writes merged into a younger op at T2: %0d", set_bypasses);
    if (!axi_err_on && (test_name != "slice_victim_replay") &&
        (test_name != "slice_victim_stale_park") && (test_name != "slice_dma_mask") &&
        (test_name != "slice_dma_shared") && (test_name != "slice_dma_evict") &&
        (test_name != "slice_victim_recall_wb") && (test_name != "slice_set_recall_data") &&
        (test_name != "slice_set_recall_foreign") &&
        (test_name != "slice_maint_flush") &&
        (test_name != "slice_buf_parity_poison") && (test_name != "slice_buf_parity_port3") &&
        (test_name != "slice_proto_err_port3") && (test_name != "slice_arb_aged_full") &&
        (test_name != "slice_arb_maint_full") &&
        (test_name != "slice_cpl_tag_double") && (test_name != "slice_flush_tag_double") &&
        (test_name != "slice_cpl_tag_double_peer") && (test_name != "slice_fill_tag_double") &&
        (test_name != "slice_fill_tag_double_dma") &&
        (test_name != "slice_merge_tag_double_peer") &&
        !(test_name inside {"slice_lb_owner_parity", "slice_lb_victim_parity", "slice_cfg_reset"}) &&
        (test_name != "slice_lost_tag_double_peer") && (test_name != "slice_cpl_park_recall") &&
        (test_name != "slice_cpl_park_wb") && (test_name != "slice_fill_restart_recall") &&
        (set_bypasses == 0)) begin
      fail("the same-set burst never used the set bypass");
    end
    if (held_q.size() != 0) fail($sformatf("%0d held answers never released", held_q.size()));
    if (trk_live != '0) fail($sformatf("%0d trackers still live", trk_live));
    if (wb_live != '0) fail($sformatf("%0d writeback entries still live", wb_live));

    if (errors == 0) $display("TEST PASSED %s", test_name);
    else $display("TEST FAILED %s: %s", test_name, first_error);
    $finish;
  end

  // a failed run must exit non-zero
  final begin
    if (errors != 0) $fatal(1, "%s failed", test_name);
  end

endmodule
