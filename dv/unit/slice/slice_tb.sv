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

  function automatic logic [LineAddrW-1:0] line_of(logic [AddrW-1:0] addr);
    return addr[AddrW-1:LineOffW];
  endfunction

  // ==========================================================================
  // Responses and events a test expects
  // ==========================================================================

  // A DMA response or an error event that the running test does not expect
  // fails it. Each test sets its own before its first request.
  bit                   dma_rsp_on;
  bit                   buf_err_on;
  bit                   buf_err_port_on;
  bit                   tag_err_on;
  bit                   read_err_lines  [logic [LineAddrW-1:0]];
  bit                   foreign_on;
  logic [    AddrW-1:0] foreign_addr;
  bit                   set_bypass_need;

  // +axi_err answers reads of one line with SLVERR
  bit          axi_err_on;
  int unsigned axi_err_events;
  int unsigned buf_err_events;
  int unsigned tag_double_events;
  int unsigned set_loss_events;
  int unsigned read_err_events;
  int unsigned foreign_events;

  initial axi_err_on = $test$plusargs("axi_err");

  // ERR_BUF_PARITY of this line, from DMA port buf_err_port
  logic [LineAddrW-1:0] buf_err_line;
  int unsigned          buf_err_port;

  dma_line_rsp_t dma_rsp_q[$];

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
        if (dma_rsp_on) dma_rsp_q.push_back(dma_rsp_msg);
        else fail("unexpected DMA response");
      end

      if (err_valid && err_ready) begin
        if (axi_err_on && (err_ev.cls == ERR_AXI_READ) &&
            (err_ev.addr[AddrW-1:LineOffW] == u_mem.err_line)) begin
          axi_err_events++;
        end else if (buf_err_on && (err_ev.cls == ERR_BUF_PARITY) &&
                     (err_ev.addr[AddrW-1:LineOffW] == buf_err_line)) begin
          buf_err_events++;
          // the event names the DMA port of the write as its source
          if (buf_err_port_on &&
              (!err_ev.source_valid || (err_ev.source != SourceW'(NumAgents + buf_err_port))))
            fail($sformatf("ERR_BUF_PARITY source %0d valid %0d, expected DMA port %0d",
                           err_ev.source, err_ev.source_valid, buf_err_port));
        end else if (tag_err_on && (err_ev.cls inside {ERR_TAG_DOUBLE, ERR_SET_LOSS})) begin
          if (err_ev.cls == ERR_SET_LOSS) set_loss_events++;
          else tag_double_events++;
        end else if ((err_ev.cls == ERR_AXI_READ) &&
                     read_err_lines.exists(err_ev.addr[AddrW-1:LineOffW])) begin
          read_err_events++;
        end else if (foreign_on && (err_ev.cls == ERR_UNEXPECTED) &&
                     (err_ev.addr == foreign_addr)) begin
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
                // agent 2 also returns a line of the set index in another slice
                if (foreign_on && (a == 2)) begin
                  queue_answer(make_msg(OP_INV_SET_DATA, a, fwd_msg.tid, '0, foreign_addr,
                                        1'b1, 1'b1, agent_line(line_of(foreign_addr), 34)));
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

  // answers of an agent for one line are held from now on
  function automatic void hold_answers(int unsigned agent, logic [LineAddrW-1:0] line);
    hold_on[agent]   = 1;
    hold_line[agent] = line;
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

  // an agent writes its copy of a line, which it then holds dirty
  function automatic void agent_writes(int unsigned agent, logic [LineAddrW-1:0] line,
                                       logic [LineW-1:0] data);
    copy[agent][line]       = data;
    copy_dirty[agent][line] = 1'b1;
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

  // ==========================================================================
  // Pipeline counters, trace and output backpressure
  // ==========================================================================

  int unsigned stall_cycles;
  int unsigned set_bypasses;

  // pipeline trace at P, with +trace
  bit trace_on;

  initial trace_on = $test$plusargs("trace");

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

  // ==========================================================================
  // Request and response tasks
  // ==========================================================================

  logic [ LineW-1:0] expect_line[logic [LineAddrW-1:0]];
  logic [TagIdW-1:0] next_tid;

  task automatic idle(input int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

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

  // a request without data, under the next tag
  task automatic request(input logic [OpcodeW-1:0] opcode, input int unsigned agent,
                         input logic [PartW-1:0] part, input logic [AddrW-1:0] addr,
                         output logic [TagIdW-1:0] tid, output longint unsigned accepted);
    tid      = next_tid;
    next_tid = next_tid + 1;
    send(make_msg(opcode, agent, tid, part, addr, 1'b0, 1'b0, '0), accepted);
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

  function automatic logic [LineW-1:0] expected(logic [AddrW-1:0] addr);
    logic [LineAddrW-1:0] line;
    line = addr[AddrW-1:LineOffW];
    return expect_line.exists(line) ? expect_line[line] : init_line(line);
  endfunction

  // the response to a request, with the expected line or poisoned
  task automatic take_data(input string what, input int unsigned agent,
                           input logic [TagIdW-1:0] tid, input logic [AddrW-1:0] addr,
                           input grant_e grant, output longint unsigned seen);
    rsp_t rsp;
    wait_rsp(agent, tid, rsp, seen);
    check_data(what, rsp, grant, expected(addr));
  endtask

  task automatic take_poisoned(input string what, input int unsigned agent,
                               input logic [TagIdW-1:0] tid, input grant_e grant,
                               output longint unsigned seen);
    rsp_t rsp;
    wait_rsp(agent, tid, rsp, seen);
    check_poisoned(what, rsp, grant);
  endtask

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

  // ==========================================================================
  // Agent operations
  // ==========================================================================

  task automatic get(input string what, input int unsigned agent, input logic [OpcodeW-1:0] opcode,
                     input logic [PartW-1:0] part, input logic [AddrW-1:0] addr,
                     input grant_e grant, output int unsigned latency, input bit poisoned = 0);
    rsp_t                         rsp;
    longint unsigned              accepted;
    longint unsigned              seen;
    logic            [TagIdW-1:0] tid;
    request(opcode, agent, part, addr, tid, accepted);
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

  // A GetS miss and the PutS of its E copy leave the line clean (V)
  task automatic fill_clean(input string what, input int unsigned agent,
                            input logic [PartW-1:0] part, input logic [AddrW-1:0] addr);
    int unsigned latency;
    get({what, "_gets"}, agent, OP_GETS, part, addr, GRANT_E, latency);
    put_s({what, "_puts"}, agent, addr);
  endtask

  // ==========================================================================
  // Memory checks
  // ==========================================================================

  // waits of at most RspWait cycles
  task automatic wait_mem_write(input logic [LineAddrW-1:0] line);
    int unsigned waited;
    waited = 0;
    while (u_mem.write_count(line) == 0 && waited < RspWait) begin
      idle(1);
      waited++;
    end
  endtask

  // one write of the line to memory, with the given data and without poison
  task automatic check_written(input string what, input logic [LineAddrW-1:0] line,
                               input logic [LineW-1:0] data);
    if (u_mem.write_count(line) != 1)
      fail($sformatf("%s: %0d writes of line %h, expected 1", what, u_mem.write_count(line),
                     line));
    else if (u_mem.peek(line) != data) fail($sformatf("%s: line %h written with other data",
                                                       what, line));
    else if (u_mem.peek_poison(line)) fail($sformatf("%s: line %h written poisoned", what, line));
  endtask

  // one write of the line to memory, poisoned
  task automatic check_written_poisoned(input string what, input logic [LineAddrW-1:0] line);
    if (u_mem.write_count(line) != 1)
      fail($sformatf("%s: %0d writes of line %h, expected 1", what, u_mem.write_count(line),
                     line));
    else if (!u_mem.peek_poison(line))
      fail($sformatf("%s: line %h written without poison", what, line));
  endtask

  // ==========================================================================
  // DMA lines
  // ==========================================================================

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

  // a DMA line of one port and slot, with good parity
  function automatic dma_line_t dma_line(logic write, int unsigned port, int unsigned slot,
                                         logic [PartW-1:0] part, logic [LineAddrW-1:0] line,
                                         logic [LineBytes-1:0] mask, logic [LineW-1:0] data,
                                         logic coherent = 1'b1);
    dma_line_t msg;
    msg          = '0;
    msg.write    = write;
    msg.coherent = coherent;
    msg.port     = 2'(port);
    msg.slot     = DmaSlotW'(slot);
    msg.part     = part;
    msg.line     = line;
    msg.mask     = mask;
    msg.data     = data;
    msg.parity   = line_parity(data);
    return msg;
  endfunction

  // the next DMA response, within RspWait cycles
  task automatic next_dma_rsp(input string what, output dma_line_rsp_t rsp, output bit got);
    int unsigned waited;
    waited = 0;
    while (dma_rsp_q.size() == 0 && waited < RspWait) begin
      idle(1);
      waited++;
    end
    got = (dma_rsp_q.size() != 0);
    rsp = '0;
    if (!got) fail($sformatf("%s: no DMA response", what));
    else rsp = dma_rsp_q.pop_front();
  endtask

  task automatic check_dma_rsp(input string what, input bit write, input bit poison,
                               input int unsigned port, input int unsigned slot);
    dma_line_rsp_t rsp;
    bit            got;
    next_dma_rsp(what, rsp, got);
    if (got && ((rsp.write != write) || rsp.error || (rsp.poison != poison) ||
                (rsp.port != 2'(port)) || (rsp.slot != DmaSlotW'(slot))))
      fail($sformatf("%s: DMA response write %0d error %0d poison %0d port %0d slot %0d", what,
                     rsp.write, rsp.error, rsp.poison, rsp.port, rsp.slot));
  endtask

  function automatic logic [LineW-1:0] merge_bytes(logic [LineW-1:0] old, logic [LineW-1:0] data,
                                                   logic [LineBytes-1:0] mask);
    logic [LineW-1:0] line;
    line = old;
    for (int b = 0; b < LineBytes; b++) if (mask[b]) line[8*b+:8] = data[8*b+:8];
    return line;
  endfunction

  // A byte-masked write from DMA port 1, acknowledged clean
  task automatic dma_write(input string what, input logic [PartW-1:0] part,
                           input logic [AddrW-1:0] addr, input logic [LineBytes-1:0] mask,
                           input int unsigned stamp, input bit coherent = 1'b1);
    logic [LineW-1:0] data;
    data = agent_line(line_of(addr), stamp) ^ {LineW / 32{32'h0f0f_f0f0}};
    dma_send(dma_line(1'b1, 1, stamp, part, line_of(addr), mask, data, coherent));
    check_dma_rsp(what, 1'b1, 1'b0, 1, stamp);
    expect_line[line_of(addr)] = merge_bytes(expected(addr), data, mask);
    $display("[%0d] %s: DMA write %h acknowledged", cycle, what, addr);
  endtask

  // ==========================================================================
  // Maintenance port
  // ==========================================================================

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

  // Line flushes of a range
  task automatic flush_range(input string what, input logic [AddrW-1:0] first,
                             input logic [AddrW-1:0] last);
    maint_command(what, MNT_FLUSH, first, last);
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  // a test with long holds raises the limit before its first request
  int unsigned watchdog_limit = Watchdog;

  initial begin
    int unsigned waited;
    waited = 0;
    #1;
    while (waited < watchdog_limit) begin
      @(posedge clk);
      waited++;
    end
    errors++;
    $display("TEST FAILED %s: watchdog after %0d cycles", test_name, watchdog_limit);
    $finish;
  end

  // ==========================================================================
  // Tests
  // ==========================================================================

  // a line that no test writes back to memory
  localparam logic [AddrW-1:0] LineX = AddrW'({26'd1, 8'd5, 6'd0});

  `include "slice_tb_basic.svh"
  `include "slice_tb_dma.svh"
  `include "slice_tb_parity.svh"
  `include "slice_tb_victim.svh"
  `include "slice_tb_tag.svh"
  `include "slice_tb_tag_fill.svh"
  `include "slice_tb_maint.svh"
  `include "slice_tb_fill.svh"

  initial begin
    int unsigned waited;
    bit          found;

    errors            = 0;
    stall_cycles      = 0;
    set_bypasses      = 0;
    axi_err_events    = 0;
    buf_err_events    = 0;
    tag_double_events = 0;
    set_loss_events   = 0;
    read_err_events   = 0;
    foreign_events    = 0;
    dma_rsp_on        = 0;
    buf_err_on        = 0;
    buf_err_port_on   = 0;
    tag_err_on        = 0;
    foreign_on        = 0;
    foreign_addr      = '0;
    set_bypass_need   = 0;
    cpl_watch         = 0;
    cpl_inv_sets      = 0;
    cpl_reads         = 0;
    buf_err_line      = '1;
    buf_line_writes   = 0;
    buf_line_poisoned = 0;
    lb_flip_armed     = 0;
    lb_flip_due       = 0;
    lb_flips          = 0;
    cfg_over_on       = 0;
    next_tid          = 8'h10;
    answers_sent      = 0;
    fast_answers      = 0;
    auto_copy         = 0;
    foreach (hold_on[a]) hold_on[a] = 0;
    foreach (hold_all[a]) hold_all[a] = 0;
    stale_meets       = 0;
    rst_n             = 1'b0;
    req_valid         = 1'b0;
    req_msg           = '0;
    dma_valid         = 1'b0;
    dma_msg           = '0;
    fwd_ready         = 1'b1;
    rsp_ready         = 1'b1;
    dma_rsp_ready     = 1'b1;
    mnt_valid         = 1'b0;
    mnt_op            = MNT_FLUSH;
    mnt_start         = '0;
    mnt_end           = '0;
    mnt_set           = '0;
    fence             = '0;
    err_ready         = 1'b1;
    buf_err_port      = 1;
    rsp_in_valid      = 1'b0;
    rsp_in_msg        = '0;

    idle(5);
    rst_n  = 1'b1;
    waited = 0;
    while (sweep_busy) begin
      idle(1);
      waited++;
    end
    $display("[%0d] tag sweep done after %0d cycles", cycle, waited);

    found = 0;
    if (!found) run_basic(found);
    if (!found) run_dma(found);
    if (!found) run_parity(found);
    if (!found) run_victim(found);
    if (!found) run_tag(found);
    if (!found) run_tag_fill(found);
    if (!found) run_maint(found);
    if (!found) run_fill(found);
    if (!found) fail($sformatf("unknown test %s", test_name));

    // drain
    idle(200);
    if (rsp_q.size() != 0) fail($sformatf("%0d unexpected responses", rsp_q.size()));
    if (ack_q.size() != 0) fail($sformatf("%0d unexpected Put-Acks", ack_q.size()));
    if (answer_q.size() != 0) fail("answers left unsent");
    if (u_mem.bad_bursts != 0 || u_mem.wr_bad_bursts != 0) fail("malformed AXI burst");
    if (!axi_err_on && u_mem.write_count(line_of(LineX)) != 0) begin
      fail("unexpected writeback of X");
    end
    $display("pipeline stalled on output backpressure for %0d cycles", stall_cycles);
    if (stall_on && stall_cycles == 0) fail("backpressure never stalled the pipeline");
    $display("same-set writes merged into a younger op at T2: %0d", set_bypasses);
    if (set_bypass_need && (set_bypasses == 0)) fail("the same-set burst never used the set bypass");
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
