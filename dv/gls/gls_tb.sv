// ============================================================================
// gls_tb.sv : gate-level slice test from an unknown start
// ============================================================================

`timescale 1ns / 10ps

module gls_tb;

  import eyd_pkg::*;
  import slice_tb_pkg::*;

  localparam int unsigned Watchdog = 5000;
  localparam int unsigned RspWait = 1500;
  localparam int unsigned ReadLatency = 20;
  localparam int unsigned WriteLatency = 4;
  localparam int unsigned MaxLog = 16;

  // ==========================================================================
  // Clock, reset and cycle count
  // ==========================================================================

  // The specification states no minimum reset length, because rst_n is
  // synchronous and resets every control register at once. +reset_cycles
  // overrides the default of one rising edge.
  int unsigned reset_cycles;

  initial begin
    if (!$value$plusargs("reset_cycles=%d", reset_cycles)) reset_cycles = 1;
  end

  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  int unsigned reset_edges;

  initial clk = 1'b0;
  always #5 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) reset_edges <= reset_edges + 1;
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
  logic                           mnt_ready;
  logic          [           2:0] mnt_op;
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
  err_inc_t                       err_count;
  logic                           err_lost;

  // the netlist keeps the default parameters, Sets=256 is set by synthesis
  eyd_slice u_dut (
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
      .mnt_start    ({LineAddrW{1'b0}}),
      .mnt_end      ({LineAddrW{1'b0}}),
      .mnt_agents   ({NumAgents{1'b0}}),
      .mnt_set      ({SetW{1'b0}}),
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
      .err_ev       (err_ev),
      .err_count    (err_count),
      .err_lost     (err_lost)
  );

  // ==========================================================================
  // Configuration
  // ==========================================================================

  // partition 1 owns way 0 alone, so its second line evicts the first
  function automatic cfg_t config_value();
    cfg_t value;
    value                = '0;
    value.way_mask       = {NumPartitions{16'hffff}};
    value.way_mask[1]    = 16'h0001;
    value.allowed_parts  = {NumSources{8'hff}};
    value.quota          = {NumSources{7'(QuotaReset)}};
    value.fwd_timeout    = 16'(FwdTimeoutReset);
    value.egress_timeout = 16'(EgressTimeoutReset);
    return value;
  endfunction

  // ==========================================================================
  // Failure bookkeeping
  // ==========================================================================

  int unsigned errors;
  int unsigned x_errors;
  string       first_error;

  function automatic void fail(string why);
    if (errors == 0) first_error = why;
    errors++;
    $display("[%0d] ERROR %s", cycle, why);
  endfunction

  // ==========================================================================
  // Known control outputs
  // ==========================================================================

  function automatic void check_known(string name, logic reduced);
    if (reduced !== 1'b0 && reduced !== 1'b1) begin
      x_errors++;
      if (x_errors <= 20) fail($sformatf("%s is unknown", name));
    end
  endfunction

  function automatic void check_low(string name, logic value);
    if (value !== 1'b0) fail($sformatf("%s is %b during reset", name, value));
  endfunction

  // Each signal is reduced to one bit, which is x when any of its bits is x
  // or z. The check runs in the middle of every cycle after the first
  // rising edge with rst_n low.
  always @(negedge clk) begin
    if (reset_edges != 0) begin
      check_known("req_ready", ^req_ready);
      check_known("src_full", ^src_full);
      check_known("dma_ready", ^dma_ready);
      check_known("fwd_valid", ^fwd_valid);
      check_known("rsp_valid", ^rsp_valid);
      check_known("dma_rsp_valid", ^dma_rsp_valid);
      check_known("m_axi_arvalid", ^arvalid);
      check_known("m_axi_rready", ^rready);
      check_known("m_axi_awvalid", ^awvalid);
      check_known("m_axi_wvalid", ^wvalid);
      check_known("m_axi_wlast", ^wlast);
      check_known("m_axi_bready", ^bready);
      check_known("mnt_ready", ^mnt_ready);
      check_known("mnt_done", ^mnt_done);
      check_known("dir_valid", ^dir_valid);
      check_known("fence_req", ^fence_req);
      check_known("sweep_busy", ^sweep_busy);
      check_known("err_valid", ^err_valid);
      check_known("err_count", ^err_count);
      check_known("err_lost", ^err_lost);
      check_known("trk_live", ^trk_live);
      check_known("wb_live", ^wb_live);
      check_known("reads_live", ^reads_live);
      check_known("scrub_count", ^scrub_count);
    end
    if (!rst_n && reset_edges != 0) begin
      check_low("req_ready", req_ready);
      check_low("dma_ready", dma_ready);
      check_low("fwd_valid", fwd_valid);
      check_low("rsp_valid", rsp_valid);
      check_low("dma_rsp_valid", dma_rsp_valid);
      check_low("m_axi_arvalid", arvalid);
      check_low("m_axi_rready", rready);
      check_low("m_axi_awvalid", awvalid);
      check_low("m_axi_wvalid", wvalid);
      check_low("m_axi_bready", bready);
    end
  end

  // ==========================================================================
  // AXI memory: fixed latency, in order, every address ready
  // ==========================================================================

  logic        [ AddrW-1:0] rd_addr  [MaxLog];
  logic        [AxiIdW-1:0] rd_id    [MaxLog];
  int unsigned              rd_due   [MaxLog];
  int unsigned              rd_count;
  int unsigned              rd_done;
  logic                     r_second;

  logic        [ AddrW-1:0] wr_addr  [MaxLog];
  logic        [AxiIdW-1:0] wr_id    [MaxLog];
  logic        [ LineW-1:0] wr_data  [MaxLog];
  logic                     wr_poison[MaxLog];
  int unsigned              aw_count;
  int unsigned              w_count;
  int unsigned              b_count;
  int unsigned              b_due;
  logic                     w_second;

  assign arready = 1'b1;
  assign awready = 1'b1;
  assign wready  = 1'b1;

  always @(posedge clk) begin
    if (rst_n) begin
      if (arvalid) begin
        if (araddr[5:0] != 6'd0 || arlen != 8'd1 || arsize != 3'd5 || arburst != 2'b01)
          fail($sformatf("AR %h len %0d size %0d burst %0d", araddr, arlen, arsize, arburst));
        if (rd_count < MaxLog) begin
          rd_addr[rd_count] = araddr;
          rd_id[rd_count]   = arid;
          rd_due[rd_count]  = cycle + ReadLatency;
        end
        rd_count = rd_count + 1;
      end
      if (rvalid && rready) begin
        if (r_second) rd_done = rd_done + 1;
        r_second = !r_second;
      end

      if (awvalid) begin
        if (awaddr[5:0] != 6'd0 || awlen != 8'd1 || awsize != 3'd5 || awburst != 2'b01)
          fail($sformatf("AW %h len %0d size %0d burst %0d", awaddr, awlen, awsize, awburst));
        if (aw_count < MaxLog) begin
          wr_addr[aw_count] = awaddr;
          wr_id[aw_count]   = awid;
        end
        aw_count = aw_count + 1;
      end
      if (wvalid) begin
        if (wstrb !== {AxiStrbW{1'b1}}) fail($sformatf("W strobe %h", wstrb));
        if (wlast !== w_second) fail($sformatf("W beat %0d with wlast %b", w_second, wlast));
        if (w_count < MaxLog) begin
          if (!w_second) wr_data[w_count][AxiDataW-1:0] = wdata;
          else wr_data[w_count][LineW-1:AxiDataW] = wdata;
          if (!w_second) wr_poison[w_count] = wuser;
          else if (wuser !== wr_poison[w_count]) fail("wuser differs between the beats");
        end
        if (w_second) w_count = w_count + 1;
        w_second = !w_second;
      end
      if (bvalid && bready) b_count = b_count + 1;
      if (b_count < aw_count && b_count < w_count && b_due == 0) b_due = cycle + WriteLatency;
      if (bvalid && bready) b_due = 0;
    end
  end

  // R and B outputs change in the middle of the cycle
  always @(negedge clk) begin
    logic [LineW-1:0] line;
    rvalid = 1'b0;
    rid    = '0;
    rdata  = '0;
    rresp  = 2'b00;
    rlast  = 1'b0;
    ruser  = 1'b0;
    if (rst_n && rd_done < rd_count && rd_done < MaxLog && rd_due[rd_done] <= cycle) begin
      line   = init_line(rd_addr[rd_done][AddrW-1:LineOffW]);
      rvalid = 1'b1;
      rid    = rd_id[rd_done];
      rdata  = r_second ? line[LineW-1:AxiDataW] : line[AxiDataW-1:0];
      rlast  = r_second;
    end
    bvalid = rst_n && b_due != 0 && b_due <= cycle;
    bid    = (b_count < aw_count && b_count < MaxLog) ? wr_id[b_count] : '0;
    bresp  = 2'b00;
  end

  // ==========================================================================
  // Output monitors
  // ==========================================================================

  rsp_t          rsp_log       [MaxLog];
  fwd_t          fwd_log       [MaxLog];
  dma_line_rsp_t dma_rsp_log   [MaxLog];
  int unsigned   rsp_count;
  int unsigned   fwd_count;
  int unsigned   dma_rsp_count;

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid && rsp_ready) begin
        if (rsp_count < MaxLog) rsp_log[rsp_count] = rsp_msg;
        rsp_count = rsp_count + 1;
      end
      if (fwd_valid && fwd_ready) begin
        if (fwd_count < MaxLog) fwd_log[fwd_count] = fwd_msg;
        fwd_count = fwd_count + 1;
      end
      if (dma_rsp_valid && dma_rsp_ready) begin
        if (dma_rsp_count < MaxLog) dma_rsp_log[dma_rsp_count] = dma_rsp_msg;
        dma_rsp_count = dma_rsp_count + 1;
      end
      if (err_valid && err_ready) fail($sformatf("error event class %0d", err_ev.cls));
      if (mnt_done || dir_valid || fence_req != '0) fail("maintenance output without a command");
    end
  end

  // ==========================================================================
  // Request tasks
  // ==========================================================================

  task automatic send(input msg_t msg);
    int unsigned waited;
    @(negedge clk);
    req_valid = 1'b1;
    req_msg   = msg;
    waited    = 0;
    #1;
    while (req_ready !== 1'b1 && waited < RspWait) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (req_ready !== 1'b1) fail($sformatf("request %h not taken", msg.opcode));
    @(posedge clk);
    #1;
    req_valid = 1'b0;
    req_msg   = '0;
  endtask

  task automatic dma_send(input dma_line_t msg);
    int unsigned waited;
    @(negedge clk);
    dma_valid = 1'b1;
    dma_msg   = msg;
    waited    = 0;
    #1;
    while (dma_ready !== 1'b1 && waited < RspWait) begin
      @(negedge clk);
      #1;
      waited++;
    end
    if (dma_ready !== 1'b1) fail("DMA line not taken");
    @(posedge clk);
    #1;
    dma_valid = 1'b0;
    dma_msg   = '0;
  endtask

  // waits until the monitor of one plane has seen the given number of messages
  typedef enum int {
    PLANE_RSP,
    PLANE_FWD,
    PLANE_DMA_RSP
  } plane_e;

  function automatic int unsigned seen(plane_e plane);
    case (plane)
      PLANE_RSP: return rsp_count;
      PLANE_FWD: return fwd_count;
      default:   return dma_rsp_count;
    endcase
  endfunction

  task automatic wait_count(input string what, input plane_e plane, input int unsigned target);
    int unsigned waited;
    waited = 0;
    while (seen(
        plane
    ) < target && waited < RspWait) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (seen(plane) < target) fail($sformatf("%s: no output within %0d cycles", what, RspWait));
  endtask

  // ==========================================================================
  // Expected messages
  // ==========================================================================

  // line data compared one port beat at a time
  function automatic void check_beats(string what, logic [LineW-1:0] seen, logic [LineW-1:0] line);
    for (int b = 0; b < BeatsPerLine; b++) begin
      if (seen[BeatW*b+:BeatW] !== line[BeatW*b+:BeatW]) begin
        fail(
            $sformatf(
            "%s: data beat %0d %h, expected %h", what, b, seen[BeatW*b+:BeatW], line[BeatW*b+:BeatW]
            ));
      end
    end
  endfunction

  task automatic get_s(input string what, input int unsigned agent, input logic [TagIdW-1:0] tid,
                       input logic [PartW-1:0] part, input logic [AddrW-1:0] addr,
                       input logic [LineW-1:0] line);
    rsp_t rsp;
    int unsigned index;
    int unsigned errors_before;
    errors_before = errors;
    index = rsp_count;
    send(make_msg(OP_GETS, agent, tid, part, addr, 1'b0, 1'b0, '0));
    wait_count(what, PLANE_RSP, index + 1);
    if (rsp_count <= index) return;
    rsp = rsp_log[index];
    if (rsp.opcode !== OP_DATA_RSP) fail($sformatf("%s: opcode %h", what, rsp.opcode));
    if (rsp.dest !== AgentW'(agent)) fail($sformatf("%s: dest %0d", what, rsp.dest));
    if (rsp.tid !== tid) fail($sformatf("%s: tid %h", what, rsp.tid));
    if (rsp.addr !== addr) fail($sformatf("%s: addr %h", what, rsp.addr));
    if (rsp.grant !== GRANT_E) fail($sformatf("%s: grant %0d", what, rsp.grant));
    if (rsp.poison !== 1'b0) fail($sformatf("%s: poison %b", what, rsp.poison));
    if (rsp.has_data !== 1'b1) fail($sformatf("%s: has_data %b", what, rsp.has_data));
    check_beats(what, rsp.data, line);
    if (rsp.parity !== line_parity(line)) fail($sformatf("%s: parity %h", what, rsp.parity));
    $display("[%0d] %s: agent %0d GetS %h, Data(E) %s", cycle, what, agent, addr,
             (errors == errors_before) ? "as expected" : "wrong");
  endtask

  task automatic put(input string what, input logic [OpcodeW-1:0] opcode, input int unsigned agent,
                     input logic [TagIdW-1:0] tid, input logic [PartW-1:0] part,
                     input logic [AddrW-1:0] addr, input logic [LineW-1:0] line);
    fwd_t fwd;
    int unsigned index;
    int unsigned errors_before;
    errors_before = errors;
    index = fwd_count;
    send(make_msg(opcode, agent, tid, part, addr, opcode == OP_PUTM, opcode == OP_PUTM, line));
    wait_count(what, PLANE_FWD, index + 1);
    if (fwd_count <= index) return;
    fwd = fwd_log[index];
    if (fwd.opcode !== OP_PUT_ACK) fail($sformatf("%s: opcode %h", what, fwd.opcode));
    if (fwd.dest !== NumAgents'(1 << agent)) fail($sformatf("%s: dest %b", what, fwd.dest));
    if (fwd.tid !== tid) fail($sformatf("%s: tid %h", what, fwd.tid));
    if (fwd.addr !== addr) fail($sformatf("%s: addr %h", what, fwd.addr));
    $display("[%0d] %s: agent %0d %s %h, Put-Ack %s", cycle, what, agent,
             (opcode == OP_PUTM) ? "PutM" : "PutS", addr,
             (errors == errors_before) ? "as expected" : "wrong");
  endtask

  task automatic dma_read(input string what, input logic [AddrW-1:0] addr,
                          input logic [LineW-1:0] line);
    dma_line_t     msg;
    dma_line_rsp_t rsp;
    int unsigned   index;
    int unsigned   errors_before;
    errors_before = errors;
    msg           = '0;
    msg.coherent  = 1'b1;
    msg.port      = 2'd1;
    msg.stream    = 2'd2;
    msg.slot      = 4'd5;
    msg.line      = addr[AddrW-1:LineOffW];
    msg.mask      = '1;
    index         = dma_rsp_count;
    dma_send(msg);
    wait_count(what, PLANE_DMA_RSP, index + 1);
    if (dma_rsp_count <= index) return;
    rsp = dma_rsp_log[index];
    if (rsp.write !== 1'b0 || rsp.port !== msg.port || rsp.slot !== msg.slot)
      fail($sformatf("%s: write %b port %0d slot %0d", what, rsp.write, rsp.port, rsp.slot));
    if (rsp.poison !== 1'b0 || rsp.error !== 1'b0)
      fail($sformatf("%s: poison %b error %b", what, rsp.poison, rsp.error));
    check_beats(what, rsp.data, line);
    if (rsp.parity !== line_parity(line)) fail($sformatf("%s: parity %h", what, rsp.parity));
    $display("[%0d] %s: coherent DMA read %h %s", cycle, what, addr,
             (errors == errors_before) ? "as expected" : "wrong");
  endtask

  task automatic check_read(input string what, input int unsigned index,
                            input logic [AddrW-1:0] addr);
    if (rd_count <= index) fail($sformatf("%s: no AXI read", what));
    else if (rd_addr[index] !== addr) fail($sformatf("%s: AXI read of %h", what, rd_addr[index]));
  endtask

  // ==========================================================================
  // Watchdog
  // ==========================================================================

  initial begin
    repeat (Watchdog) @(posedge clk);
    $display("TEST FAILED gls: watchdog after %0d cycles", Watchdog);
    $finish;
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // line A in set 5, lines B and C in set 17 (Sets=256)
  localparam logic [AddrW-1:0] LineA = AddrW'({26'd1, 8'd5, 6'd0});
  localparam logic [AddrW-1:0] LineB = AddrW'({26'd3, 8'd17, 6'd0});
  localparam logic [AddrW-1:0] LineC = AddrW'({26'd4, 8'd17, 6'd0});

  initial begin
    int unsigned waited;
    logic [LineW-1:0] line_a;
    logic [LineW-1:0] line_b;

    // every input known from time zero
    cfg           = config_value();
    cycle         = 0;
    reset_edges   = 0;
    errors        = 0;
    x_errors      = 0;
    rd_count      = 0;
    rd_done       = 0;
    r_second      = 1'b0;
    aw_count      = 0;
    w_count       = 0;
    b_count       = 0;
    b_due         = 0;
    w_second      = 1'b0;
    rsp_count     = 0;
    fwd_count     = 0;
    dma_rsp_count = 0;
    rst_n         = 1'b0;
    req_valid     = 1'b0;
    req_msg       = '0;
    rsp_in_valid  = 1'b0;
    rsp_in_msg    = '0;
    dma_valid     = 1'b0;
    dma_msg       = '0;
    fwd_ready     = 1'b1;
    rsp_ready     = 1'b1;
    dma_rsp_ready = 1'b1;
    mnt_valid     = 1'b0;
    mnt_op        = 3'd0;
    err_ready     = 1'b1;
    rvalid        = 1'b0;
    rid           = '0;
    rdata         = '0;
    rresp         = 2'b00;
    rlast         = 1'b0;
    ruser         = 1'b0;
    bvalid        = 1'b0;
    bid           = '0;
    bresp         = 2'b00;

    // Reset, then the tag sweep, which ends within Sets + 32 cycles of the
    // first rising edge with rst_n high. The slice grants req_ready only to
    // a valid request, so the sweep is followed on sweep_busy.
    while (reset_edges < reset_cycles) @(posedge clk);
    @(negedge clk);
    rst_n  = 1'b1;
    waited = 1;
    @(posedge clk);
    #1;
    while (sweep_busy !== 1'b0 && waited < 256 + 32) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (sweep_busy !== 1'b0)
      fail($sformatf("sweep_busy is %b %0d cycles after reset", sweep_busy, waited));
    $display("[%0d] reset of %0d cycles, sweep done %0d cycles after its release", cycle,
             reset_cycles, waited);

    // GetS miss read from memory, Data(E)
    line_a = init_line(LineA[AddrW-1:LineOffW]);
    get_s("gets_miss", 0, 8'h21, 3'd0, LineA, line_a);
    check_read("gets_miss", 0, LineA);

    // the owner gives up its clean copy, so the next GetS hits in V
    put("puts", OP_PUTS, 0, 8'h22, 3'd0, LineA, '0);
    get_s("gets_hit", 1, 8'h31, 3'd0, LineA, line_a);
    if (rd_count != 1) fail($sformatf("gets_hit: %0d AXI reads, expected 1", rd_count));

    // PutM of the E copy writes the LLC, seen by a coherent DMA read
    line_a = agent_line(LineA[AddrW-1:LineOffW], 1);
    put("putm", OP_PUTM, 1, 8'h32, 3'd0, LineA, line_a);
    dma_read("dma_read", LineA, line_a);

    // one-way partition: the dirty line B is evicted to memory by line C
    line_b = agent_line(LineB[AddrW-1:LineOffW], 2);
    get_s("gets_b", 2, 8'h41, 3'd1, LineB, init_line(LineB[AddrW-1:LineOffW]));
    check_read("gets_b", 1, LineB);
    put("putm_b", OP_PUTM, 2, 8'h42, 3'd1, LineB, line_b);
    get_s("gets_c_evicts_b", 3, 8'h51, 3'd1, LineC, init_line(LineC[AddrW-1:LineOffW]));
    check_read("gets_c_evicts_b", 2, LineC);
    waited = 0;
    while (b_count < 1 && waited < RspWait) begin
      @(posedge clk);
      #1;
      waited++;
    end
    if (aw_count != 1 || w_count != 1 || b_count != 1) begin
      fail($sformatf(
           "eviction: %0d AW, %0d W lines, %0d B, expected one each", aw_count, w_count, b_count));
    end else begin
      int unsigned errors_before;
      errors_before = errors;
      if (wr_addr[0] !== LineB) fail($sformatf("eviction: AW address %h", wr_addr[0]));
      if (wr_poison[0] !== 1'b0) fail("eviction: wuser set");
      check_beats("eviction", wr_data[0], line_b);
      $display("[%0d] eviction of %h: AXI write %s", cycle, LineB,
               (errors == errors_before) ? "as expected" : "wrong");
    end

    // drain, then nothing else may have left the slice
    repeat (100) @(posedge clk);
    #1;
    if (rsp_count != 4) fail($sformatf("%0d responses, expected 4", rsp_count));
    if (fwd_count != 3) fail($sformatf("%0d forward-plane messages, expected 3", fwd_count));
    if (dma_rsp_count != 1) fail($sformatf("%0d DMA responses, expected 1", dma_rsp_count));
    if (rd_count != 3) fail($sformatf("%0d AXI reads, expected 3", rd_count));
    if (aw_count != 1) fail($sformatf("%0d AXI writes, expected 1", aw_count));
    if (trk_live !== '0 || wb_live !== '0 || reads_live !== '0)
      fail($sformatf(
           "live at the end: %0d trackers, %0d writeback entries, %0d reads",
           trk_live,
           wb_live,
           reads_live
           ));

    if (x_errors != 0) $display("%0d unknown control output samples", x_errors);
    if (errors == 0) $display("TEST PASSED gls");
    else $display("TEST FAILED gls: %s", first_error);
    $finish;
  end

endmodule
