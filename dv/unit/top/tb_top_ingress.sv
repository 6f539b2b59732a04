// ============================================================================
// tb_top_ingress.sv : ingress checks, drops and error classes
// ============================================================================

module tb_top_ingress;
  import eyd_pkg::*;
  import eyd_top_pkg::*;

  `include "tb_common.svh"

  localparam int AgentPort = 3;
  localparam int DmaPort = 1;
  localparam int DReq = 0;
  localparam int DRsp = 1;
  localparam int DDma = 2;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // Stimulus and DUTs
  // ==========================================================================

  logic       [  2:0] in_valid;
  logic       [  2:0] in_ready;
  logic       [255:0] in_data    [3];
  logic       [  7:0] in_parity  [3];
  logic       [  2:0] in_last;
  cfg_t               cfg;
  logic               hold;
  logic               abandon;

  logic       [  2:0] msg_valid;
  logic       [  2:0] msg_ready;
  msg_t               msg        [3];
  logic       [  2:0] dma_valid;
  logic       [  2:0] dma_ready;
  dma_in_t            dma        [3];
  logic       [  2:0] ersp_valid;
  logic       [  2:0] ersp_ready;
  out_msg_t           ersp       [3];
  logic       [  2:0] err_valid;
  logic       [  2:0] err_ready;
  err_event_t         err_ev     [3];
  logic       [  2:0] err_fire;
  err_class_e         err_fire_cls[3];
  logic       [  2:0] err_lost;

  for (genvar d = 0; d < 3; d++) begin : g_dut
    localparam plane_e Kind = (d == DReq) ? PLANE_REQ : (d == DRsp) ? PLANE_RSP : PLANE_DMA;
    eyd_ingress #(
        .Plane(Kind),
        .Port ((d == DDma) ? DmaPort : AgentPort)
    ) u_dut (
        .clk       (clk),
        .rst_n     (rst_n),
        .in_valid  (in_valid[d]),
        .in_ready  (in_ready[d]),
        .in_data   (in_data[d]),
        .in_parity (in_parity[d]),
        .in_last   (in_last[d]),
        .cfg       (cfg),
        .hold      (hold),
        .abandon   (abandon),
        .close_held ('0),
        .close_taken('0),
        .msg_valid (msg_valid[d]),
        .msg_ready (msg_ready[d]),
        .msg       (msg[d]),
        .msg_dup   (),
        .dma_valid (dma_valid[d]),
        .dma_ready (dma_ready[d]),
        .dma       (dma[d]),
        .ersp_valid(ersp_valid[d]),
        .ersp_ready(ersp_ready[d]),
        .ersp      (ersp[d]),
        .err_valid   (err_valid[d]),
        .err_ready   (err_ready[d]),
        .err_ev      (err_ev[d]),
        .err_fire    (err_fire[d]),
        .err_fire_cls(err_fire_cls[d]),
        .err_lost    (err_lost[d])
    );
  end

  // ==========================================================================
  // Monitors
  // ==========================================================================

  msg_t       got_msg    [3] [$];
  dma_in_t    got_dma    [$];
  out_msg_t   got_ersp   [$];
  err_event_t got_err    [3] [$];
  err_class_e got_fire   [3] [$];
  int         got_lost   [3];
  int         errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int d = 0; d < 3; d++) begin
        if (msg_valid[d] && msg_ready[d]) got_msg[d].push_back(msg[d]);
        if (err_valid[d] && err_ready[d]) got_err[d].push_back(err_ev[d]);
        if (err_fire[d]) got_fire[d].push_back(err_fire_cls[d]);
        if (err_lost[d]) got_lost[d]++;
      end
      if (dma_valid[DDma] && dma_ready[DDma]) got_dma.push_back(dma[DDma]);
      if (ersp_valid[DReq] && ersp_ready[DReq]) got_ersp.push_back(ersp[DReq]);
    end
  end

  // random backpressure on every output, the error records held off
  // entirely while err_stall is set
  logic err_stall = 1'b0;

  always @(negedge clk) begin
    msg_ready  <= 3'($urandom);
    dma_ready  <= 3'($urandom);
    ersp_ready <= 3'($urandom);
    err_ready  <= err_stall ? 3'b000 : 3'($urandom);
  end

  // cycle watchdog
  int cycles = 0;
  always @(posedge clk) begin
    cycles++;
    if (cycles > 200000) begin
      $display("TEST FAILED top_ingress: watchdog");
      $fatal(1);
    end
  end

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  // ==========================================================================
  // Driver
  // ==========================================================================

  logic [255:0] beat_q[$];
  logic [  7:0] flip_q[$];
  logic         last_q[$];

  task automatic clear_beats();
    beat_q.delete();
    flip_q.delete();
    last_q.delete();
  endtask

  task automatic add_beat(input logic [255:0] data, input logic last, input logic [7:0] flip = 0);
    beat_q.push_back(data);
    last_q.push_back(last);
    flip_q.push_back(flip);
  endtask

  task automatic send(input int d);
    for (int i = 0; i < beat_q.size(); i++) begin
      repeat ($urandom_range(0, 2)) @(negedge clk);
      @(negedge clk);
      in_valid[d]  = 1'b1;
      in_data[d]   = beat_q[i];
      in_parity[d] = tb_parity(beat_q[i]) ^ flip_q[i];
      in_last[d]   = last_q[i];
      do @(posedge clk); while (!in_ready[d]);
      @(negedge clk);
      in_valid[d] = 1'b0;
      in_data[d]  = tb_random_beat();
    end
    clear_beats();
  endtask

  task automatic settle();
    repeat (20) @(negedge clk);
  endtask

  // ==========================================================================
  // Expectations
  // ==========================================================================

  task automatic expect_err(input int d, input err_class_e cls, input logic [15:0] synd,
                            input logic [39:0] addr, input string name);
    logic [3:0] src;
    src = (d == DDma) ? 4'(NumAgents + DmaPort) : 4'(AgentPort);
    if (got_err[d].size() != 1) begin
      fail($sformatf("%s: %0d error events, expected 1", name, got_err[d].size()));
    end else begin
      err_event_t e;
      e = got_err[d].pop_front();
      if (e.cls != cls) fail($sformatf("%s: class %0d, expected %0d", name, e.cls, cls));
      if (e.syndrome != synd) begin
        fail($sformatf("%s: syndrome %h, expected %h", name, e.syndrome, synd));
      end
      if (!e.source_valid || e.source != src) fail($sformatf("%s: source %0d", name, e.source));
      if (e.addr != addr) fail($sformatf("%s: address %h, expected %h", name, e.addr, addr));
    end
    if (got_fire[d].size() != 1 || got_fire[d][0] != cls) begin
      fail($sformatf("%s: %0d count pulses, expected one of class %0d", name, got_fire[d].size(),
                     cls));
    end
    if (got_lost[d] != 0) fail($sformatf("%s: record reported lost", name));
    got_err[d].delete();
    got_fire[d].delete();
    got_lost[d] = 0;
  endtask

  task automatic expect_quiet(input string name);
    for (int d = 0; d < 3; d++) begin
      if (got_msg[d].size() != 0)
        fail($sformatf("%s: message passed on plane %0d: %p", name, d, got_msg[d][0]));
      if (got_err[d].size() != 0) fail($sformatf("%s: unexpected error event", name));
      if (got_fire[d].size() != 0) fail($sformatf("%s: unexpected count pulse", name));
      if (got_lost[d] != 0) fail($sformatf("%s: unexpected lost record", name));
      got_msg[d].delete();
      got_err[d].delete();
      got_fire[d].delete();
      got_lost[d] = 0;
    end
    if (got_dma.size() != 0) fail($sformatf("%s: DMA entry passed", name));
    if (got_ersp.size() != 0) fail($sformatf("%s: error response sent", name));
    got_dma.delete();
    got_ersp.delete();
  endtask

  task automatic expect_msg(input int d, input logic [7:0] op, input logic [7:0] tid,
                            input logic [2:0] part, input logic [39:0] addr, input logic has_data,
                            input logic [511:0] data, input string name);
    if (got_msg[d].size() != 1) begin
      fail($sformatf("%s: %0d messages, expected 1", name, got_msg[d].size()));
    end else begin
      msg_t m;
      m = got_msg[d].pop_front();
      if (m.opcode != op || m.tid != tid || m.addr != addr || m.source != 4'(AgentPort)) begin
        fail($sformatf("%s: header fields op %h tid %h addr %h", name, m.opcode, m.tid, m.addr));
      end
      if (d == DReq && m.part != part) fail($sformatf("%s: partition %0d", name, m.part));
      if (m.has_data != has_data) fail($sformatf("%s: has_data %0b", name, m.has_data));
      if (has_data && m.data != data) fail($sformatf("%s: data mismatch", name));
      if (has_data && m.parity != {tb_parity(data[511:256]), tb_parity(data[255:0])}) begin
        fail($sformatf("%s: parity not carried", name));
      end
    end
    got_msg[d].delete();
  endtask

  // a message whose opcode uses neither poison, dirty nor grant carries them as zero
  task automatic check_unused_cleared(input string name);
    for (int d = 0; d < 2; d++) begin
      if (got_msg[d].size() != 0 && (got_msg[d][0].poison || got_msg[d][0].dirty ||
                                     got_msg[d][0].grant != '0))
        fail($sformatf("%s: poison %0b dirty %0b grant %0d passed on", name, got_msg[d][0].poison,
                       got_msg[d][0].dirty, got_msg[d][0].grant));
    end
  endtask

  // ==========================================================================
  // Agent plane cases
  // ==========================================================================

  logic [ 39:0] addr;
  logic [511:0] line;
  logic [  7:0] tid;
  int           g;

  task automatic agent_cases();
    // good messages on both planes
    addr = {$urandom, 8'h00} & ~40'h3F;
    tid  = 8'($urandom);
    add_beat(tb_hdr(OP_GETS, AgentPort, tid, 3'd2, addr), 1'b1);
    send(DReq);
    settle();
    expect_msg(DReq, OP_GETS, tid, 3'd2, addr, 1'b0, '0, "good GetS");
    expect_quiet("good GetS");

    line = {tb_random_beat(), tb_random_beat()};
    add_beat(tb_hdr(OP_PUTM, AgentPort, tid, 3'd1, addr, 0, 0, 0, 0, 1), 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[511:256], 1'b1);
    send(DReq);
    settle();
    expect_msg(DReq, OP_PUTM, tid, 3'd0, addr, 1'b1, line, "good PutM");
    expect_quiet("good PutM");

    add_beat(tb_hdr(OP_DATA, AgentPort, 8'h85, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[511:256], 1'b1);
    send(DRsp);
    settle();
    expect_msg(DRsp, OP_DATA, 8'h85, 3'd0, addr, 1'b1, line, "good Data");
    expect_quiet("good Data");

    // parity on the header and on a data beat
    g = $urandom_range(0, 7);
    add_beat(tb_hdr(OP_GETM, AgentPort, tid, 3'd0, addr), 1'b1, 8'(1 << g));
    send(DReq);
    settle();
    expect_err(DReq, ERR_PARITY, 16'(1 << g), addr, "header parity");
    expect_quiet("header parity");

    add_beat(tb_hdr(OP_PUTM, AgentPort, tid, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[511:256], 1'b1, 8'h81);
    send(DReq);
    settle();
    expect_err(DReq, ERR_PARITY, {8'd2, 8'h81}, addr, "data parity");
    expect_quiet("data parity");

    // a bad first data beat is not cleared by a good last beat
    add_beat(tb_hdr(OP_PUTM, AgentPort, tid, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b0, 8'h04);
    add_beat(line[511:256], 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_PARITY, {8'd1, 8'h04}, addr, "middle beat parity");
    expect_quiet("middle beat parity");

    // opcode on the wrong plane
    add_beat(tb_hdr(OP_INV_ACK, AgentPort, tid, 3'd0, addr), 1'b1);
    send(DReq);
    add_beat(tb_hdr(OP_GETS, AgentPort, tid, 3'd0, addr), 1'b1);
    send(DRsp);
    settle();
    expect_err(DReq, ERR_FORMAT, {8'd1, 8'(OP_INV_ACK)}, addr, "request plane opcode");
    expect_err(DRsp, ERR_FORMAT, {8'd1, 8'(OP_GETS)}, addr, "response plane opcode");
    expect_quiet("plane opcode");

    // message length against last
    add_beat(tb_hdr(OP_PUTM, AgentPort, tid, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_FORMAT, {8'd2, 8'(OP_PUTM)}, addr, "short PutM");
    expect_quiet("short PutM");

    add_beat(tb_hdr(OP_GETS, AgentPort, tid, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[255:0], 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_FORMAT, {8'd2, 8'(OP_GETS)}, addr, "long GetS");
    expect_quiet("long GetS");

    // reserved bits and fields that the plane does not carry
    begin
      logic [255:0] h;
      h = tb_hdr(OP_GETS, AgentPort, tid, 3'd0, addr);
      h[$urandom_range(101, 255)] = 1'b1;
      add_beat(h, 1'b1);
      send(DReq);
      settle();
      expect_err(DReq, ERR_FORMAT, {8'd3, 8'(OP_GETS)}, addr, "reserved high bit");
      h = tb_hdr(OP_GETS, AgentPort, tid, 3'd0, addr);
      h[13] = 1'b1;
      add_beat(h, 1'b1);
      send(DReq);
      settle();
      expect_err(DReq, ERR_FORMAT, {8'd3, 8'(OP_GETS)}, addr, "reserved bit 13");
      expect_quiet("reserved");

      // fields an opcode does not use are ignored
      add_beat(tb_hdr(OP_INV_ACK, AgentPort, tid, 3'd5, addr, 13'd64, 2'd3, 1'b1, 1'b1, 1'b1, 2'd2),
               1'b1);
      send(DRsp);
      settle();
      expect_msg(DRsp, OP_INV_ACK, tid, 3'd5, addr, 1'b0, '0, "unused fields");
      expect_quiet("unused fields");

      // an Inv-Set ack uses no address, so its low address bits are not checked
      add_beat(tb_hdr(OP_INV_SET_ACK, AgentPort, 8'h47, 3'd6, addr | 40'h2B, 13'd9, 2'd1, 1'b1,
                      1'b1, 1'b1, 2'd3), 1'b1);
      send(DRsp);
      settle();
      check_unused_cleared("Inv-Set ack unused fields");
      expect_msg(DRsp, OP_INV_SET_ACK, 8'h47, 3'd0, addr | 40'h2B, 1'b0, '0,
                 "Inv-Set ack unaligned address");
      expect_quiet("Inv-Set ack unaligned address");

      // unused fields of a request reach the crossbar as zero
      add_beat(tb_hdr(OP_PUTS, AgentPort, tid, 3'd7, addr, 13'd5, 2'd2, 1'b1, 1'b1, 1'b1, 2'd1),
               1'b1);
      send(DReq);
      settle();
      check_unused_cleared("PutS unused fields");
      expect_msg(DReq, OP_PUTS, tid, 3'd0, addr, 1'b0, '0, "PutS unused fields");
      expect_quiet("PutS unused fields");
    end

    // unaligned coherence address
    add_beat(tb_hdr(OP_GETS, AgentPort, tid, 3'd0, addr | 40'h4), 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_FORMAT, {8'd5, 8'(OP_GETS)}, addr | 40'h4, "unaligned");
    expect_quiet("unaligned");

    // source field that is not the port
    add_beat(tb_hdr(OP_GETS, 4'd5, tid, 3'd0, addr), 1'b1);
    send(DReq);
    add_beat(tb_hdr(OP_INV_ACK, 4'd9, tid, 3'd0, addr), 1'b1);
    send(DRsp);
    settle();
    expect_err(DReq, ERR_SOURCE, 16'd5, addr, "wrong source request");
    expect_err(DRsp, ERR_SOURCE, 16'd9, addr, "wrong source response");
    expect_quiet("wrong source");

    // partition outside the allowed set
    cfg.allowed_parts[AgentPort] = 8'h0F;
    add_beat(tb_hdr(OP_GETM, AgentPort, tid, 3'd5, addr), 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_PARTITION, 16'd5, addr, "forbidden partition");
    add_beat(tb_hdr(OP_GETM, AgentPort, tid, 3'd3, addr), 1'b1);
    send(DReq);
    settle();
    expect_msg(DReq, OP_GETM, tid, 3'd3, addr, 1'b0, '0, "allowed partition");
    expect_quiet("partition");
    cfg.allowed_parts[AgentPort] = 8'hFF;

    // fenced agent: requests answered with an error response, the rest dropped
    cfg.fence[AgentPort] = 1'b1;
    add_beat(tb_hdr(OP_GETM, AgentPort, 8'h3C, 3'd0, addr), 1'b1);
    send(DReq);
    add_beat(tb_hdr(OP_DATA, AgentPort, 8'h41, 3'd0, addr), 1'b0);
    add_beat(line[255:0], 1'b0);
    add_beat(line[511:256], 1'b1);
    send(DRsp);
    settle();
    expect_err(DReq, ERR_FENCED, 16'(OP_GETM), addr, "fenced request");
    expect_err(DRsp, ERR_FENCED, 16'(OP_DATA), addr, "fenced response");
    if (got_ersp.size() != 1) begin
      fail($sformatf("fenced: %0d error responses", got_ersp.size()));
    end else begin
      out_msg_t r;
      r = got_ersp.pop_front();
      if (r.opcode != OP_ERR_RSP || r.tid != 8'h3C || r.addr != addr || r.has_data) begin
        fail("fenced: error response fields");
      end
    end
    expect_quiet("fenced");

    // the fence check comes before the partition check
    cfg.allowed_parts[AgentPort] = 8'h01;
    add_beat(tb_hdr(OP_GETS, AgentPort, 8'h3D, 3'd6, addr), 1'b1);
    send(DReq);
    settle();
    expect_err(DReq, ERR_FENCED, 16'(OP_GETS), addr, "fenced and forbidden partition");
    if (got_ersp.size() != 1) fail("fenced and forbidden partition: no error response");
    got_ersp.delete();
    expect_quiet("fenced and forbidden partition");
    cfg.allowed_parts[AgentPort] = 8'hFF;

    // a fenced agent's malformed request gets no error response
    add_beat(tb_hdr(OP_GETM, AgentPort, 8'h3C, 3'd0, addr), 1'b1, 8'h10);
    send(DReq);
    settle();
    expect_err(DReq, ERR_PARITY, 16'h0010, addr, "fenced bad parity");
    expect_quiet("fenced bad parity");
    cfg.fence[AgentPort] = 1'b0;
  endtask

  // ==========================================================================
  // Back-to-back errors with the record path stalled
  // ==========================================================================

  // Bad one-beat messages arrive in every cycle on the request and response
  // planes while no record is taken. The port never waits for the log, every
  // message is counted with its class, the first record is kept and each
  // later one is reported lost.
  task automatic burst_cases();
    int          n;
    logic [39:0] addr;
    n        = 40;
    addr     = 40'h77_0000_0040;
    err_stall = 1'b1;
    settle();
    for (int d = 0; d < 2; d++) begin
      got_err[d].delete();
      got_fire[d].delete();
      got_lost[d] = 0;
    end
    // both planes in the same cycles, parity and source errors alternating
    @(negedge clk);
    for (int k = 0; k < n; k++) begin
      for (int d = 0; d < 2; d++) begin
        logic [3:0] src;
        src          = (k % 2 == 0) ? 4'(AgentPort) : 4'((AgentPort + 1) % NumAgents);
        in_valid[d]  = 1'b1;
        in_data[d]   = tb_hdr(d == DReq ? OP_GETS : OP_INV_ACK, src, 8'(k), 3'd0, addr);
        in_parity[d] = tb_parity(in_data[d]) ^ ((k % 2 == 0) ? 8'h01 : 8'h00);
        in_last[d]   = 1'b1;
      end
      @(posedge clk);
      for (int d = 0; d < 2; d++) begin
        if (!in_ready[d]) fail($sformatf("burst: plane %0d not ready in beat %0d", d, k));
      end
      @(negedge clk);
    end
    in_valid[DReq] = 1'b0;
    in_valid[DRsp] = 1'b0;
    settle();
    for (int d = 0; d < 2; d++) begin
      int parity_n;
      int source_n;
      parity_n = 0;
      source_n = 0;
      foreach (got_fire[d][i]) begin
        if (got_fire[d][i] == ERR_PARITY) parity_n++;
        else if (got_fire[d][i] == ERR_SOURCE) source_n++;
      end
      if (parity_n != n / 2 || source_n != n / 2) begin
        fail($sformatf("burst: plane %0d counted %0d parity and %0d source, sent %0d of each", d,
                       parity_n, source_n, n / 2));
      end
      if (got_err[d].size() != 0) fail("burst: record taken while stalled");
      if (got_lost[d] != n - 1) begin
        fail($sformatf("burst: plane %0d reported %0d lost records, expected %0d", d, got_lost[d],
                       n - 1));
      end
    end
    err_stall = 1'b0;
    settle();
    for (int d = 0; d < 2; d++) begin
      if (got_err[d].size() != 1 || got_err[d][0].cls != ERR_PARITY) begin
        fail($sformatf("burst: plane %0d kept %0d records, expected the first", d,
                       got_err[d].size()));
      end
      got_err[d].delete();
      got_fire[d].delete();
      got_lost[d] = 0;
    end
  endtask

  // ==========================================================================
  // DMA plane cases
  // ==========================================================================

  localparam logic [3:0] DmaSrc = 4'(NumAgents + DmaPort);

  task automatic expect_dma_hdr(input logic write, input logic [39:0] a, input int len,
                                input string name, input logic refused = 1'b0);
    dma_in_t e;
    if (got_dma.size() == 0) begin
      fail($sformatf("%s: no header entry", name));
      return;
    end
    e = got_dma.pop_front();
    if (!e.is_hdr || e.write != write || e.addr != a || e.length != 13'(len) ||
        e.last != (!write || refused) || e.bad != refused) begin
      fail($sformatf("%s: header entry fields", name));
    end
  endtask

  task automatic expect_dma_beat(input logic [255:0] data, input logic bad, input logic last,
                                 input string name);
    dma_in_t e;
    if (got_dma.size() == 0) begin
      fail($sformatf("%s: missing beat", name));
      return;
    end
    e = got_dma.pop_front();
    if (e.is_hdr || e.data != data || e.bad != bad || e.last != last) begin
      fail($sformatf("%s: beat entry bad %0b last %0b", name, e.bad, e.last));
    end
  endtask

  task automatic dma_cases();
    logic [255:0] beats[8];
    int           n;
    logic [ 39:0] a;
    int           len;

    for (int i = 0; i < 8; i++) beats[i] = tb_random_beat();

    // read header
    a = 40'h12_3456_7003;
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'h21, 3'd1, a, 13'd100, 2'd2, 1'b1), 1'b1);
    send(DDma);
    settle();
    expect_dma_hdr(1'b0, a, 100, "DMA read");
    expect_quiet("DMA read");

    // unaligned write over several blocks
    for (int k = 0; k < 6; k++) begin
      a   = 40'h4_0000_0000 | 40'($urandom_range(0, 255));
      len = $urandom_range(1, 150);
      n   = (int'(a[4:0]) + len + 31) / 32;
      add_beat(tb_hdr(OP_DMA_WRITE, DmaSrc, 8'(k), 3'd0, a, 13'(len)), 1'b0);
      for (int i = 0; i < n; i++) add_beat(beats[i], i == n - 1);
      send(DDma);
      settle();
      expect_dma_hdr(1'b1, a, len, "DMA write");
      for (int i = 0; i < n; i++) expect_dma_beat(beats[i], 1'b0, i == n - 1, "DMA write");
      expect_quiet("DMA write");
    end

    // parity on a data beat marks it and the rest
    a = 40'h1000;
    add_beat(tb_hdr(OP_DMA_WRITE, DmaSrc, 8'h7, 3'd0, a, 13'd128), 1'b0);
    for (int i = 0; i < 4; i++) add_beat(beats[i], i == 3, (i == 1) ? 8'h42 : 8'h0);
    send(DDma);
    settle();
    expect_err(DDma, ERR_PARITY, {8'd2, 8'h42}, a, "DMA beat parity");
    expect_dma_hdr(1'b1, a, 128, "DMA beat parity");
    for (int i = 0; i < 4; i++) expect_dma_beat(beats[i], i >= 1, i == 3, "DMA beat parity");
    expect_quiet("DMA beat parity");

    // length outside 1..4096 and bursts past the top: refused with a DMA error
    add_beat(tb_hdr(OP_DMA_WRITE, DmaSrc, 8'h8, 3'd0, a, 13'd0), 1'b0);
    add_beat(beats[0], 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd4, 8'(OP_DMA_WRITE)}, a, "DMA length 0");
    expect_dma_hdr(1'b1, a, 0, "DMA length 0", 1'b1);
    expect_quiet("DMA length 0");
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'h8, 3'd0, a, 13'd4097), 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd4, 8'(OP_DMA_READ)}, a, "DMA length 4097");
    expect_dma_hdr(1'b0, a, 4097, "DMA length 4097", 1'b1);
    expect_quiet("DMA length 4097");
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'h8, 3'd0, 40'hFF_FFFF_FFF0, 13'd17), 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd4, 8'(OP_DMA_READ)}, 40'hFF_FFFF_FFF0, "DMA past top");
    expect_dma_hdr(1'b0, 40'hFF_FFFF_FFF0, 17, "DMA past top", 1'b1);
    expect_quiet("DMA past top");
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'h8, 3'd0, 40'hFF_FFFF_FFF0, 13'd16), 1'b1);
    send(DDma);
    settle();
    expect_dma_hdr(1'b0, 40'hFF_FFFF_FFF0, 16, "DMA up to the top");
    expect_quiet("DMA up to the top");

    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'h8, 3'd0, a, 13'd4096), 1'b1);
    send(DDma);
    settle();
    expect_dma_hdr(1'b0, a, 4096, "DMA read 4096");
    expect_quiet("DMA read 4096");

    // write that ends early and write that runs long
    add_beat(tb_hdr(OP_DMA_WRITE, DmaSrc, 8'h9, 3'd0, a, 13'd96), 1'b0);
    add_beat(beats[0], 1'b0);
    add_beat(beats[1], 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd2, 8'(OP_DMA_WRITE)}, a, "DMA short");
    expect_dma_hdr(1'b1, a, 96, "DMA short");
    expect_dma_beat(beats[0], 1'b0, 1'b0, "DMA short");
    expect_dma_beat(beats[1], 1'b1, 1'b1, "DMA short");
    expect_quiet("DMA short");

    add_beat(tb_hdr(OP_DMA_WRITE, DmaSrc, 8'hA, 3'd0, a, 13'd64), 1'b0);
    for (int i = 0; i < 4; i++) add_beat(beats[i], i == 3);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd2, 8'(OP_DMA_WRITE)}, a, "DMA long");
    expect_dma_hdr(1'b1, a, 64, "DMA long");
    expect_dma_beat(beats[0], 1'b0, 1'b0, "DMA long");
    expect_dma_beat(beats[1], 1'b1, 1'b1, "DMA long");
    expect_quiet("DMA long");

    // read header followed by a beat
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'hB, 3'd0, a, 13'd64), 1'b0);
    add_beat(beats[0], 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_FORMAT, {8'd2, 8'(OP_DMA_READ)}, a, "DMA read with data");
    expect_dma_hdr(1'b0, a, 64, "DMA read with data", 1'b1);
    expect_quiet("DMA read with data");

    // source and partition
    add_beat(tb_hdr(OP_DMA_READ, 4'd12, 8'hC, 3'd0, a, 13'd64), 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_SOURCE, 16'd12, a, "DMA source");
    cfg.allowed_parts[DmaSrc] = 8'h01;
    add_beat(tb_hdr(OP_DMA_READ, DmaSrc, 8'hC, 3'd4, a, 13'd64), 1'b1);
    send(DDma);
    settle();
    expect_err(DDma, ERR_PARTITION, 16'd4, a, "DMA partition");
    expect_dma_hdr(1'b0, a, 64, "DMA partition", 1'b1);
    cfg.allowed_parts[DmaSrc] = 8'hFF;
    expect_quiet("DMA source and partition");
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    in_valid = '0;
    in_last  = '0;
    for (int d = 0; d < 3; d++) begin
      in_data[d]   = '0;
      in_parity[d] = '0;
    end
    cfg               = '0;
    cfg.allowed_parts = '1;
    hold              = 1'b0;
    abandon           = 1'b0;
    rst_n             = 1'b0;
    repeat (4) @(negedge clk);

    // no port is ready in reset
    in_valid = '1;
    @(posedge clk);
    if (in_ready != '0) fail("ready during reset");
    @(negedge clk);
    in_valid = '0;
    rst_n    = 1'b1;

    // no port is ready while hold is set
    hold = 1'b1;
    add_beat(tb_hdr(OP_GETS, AgentPort, 8'h1, 3'd0, 40'h40), 1'b1);
    fork
      send(DReq);
      begin
        repeat (10) begin
          @(posedge clk);
          if (in_ready[DReq]) fail("ready while hold");
        end
        @(negedge clk);
        hold = 1'b0;
      end
    join
    settle();
    expect_msg(DReq, OP_GETS, 8'h1, 3'd0, 40'h40, 1'b0, '0, "after hold");

    // a message cut short by the agent's reset is dropped at the release
    // start, and the next header is taken as a new message
    for (int d = DReq; d <= DRsp; d++) begin
      addr = {$urandom, 8'h00} & ~40'h3F;
      add_beat(tb_hdr((d == DReq) ? OP_PUTM : OP_DATA, AgentPort, 8'h21, 3'd0, addr), 1'b0);
      add_beat(tb_random_beat(), 1'b0);
      send(d);
      settle();
      expect_quiet("partial message");
      @(negedge clk);
      abandon = 1'b1;
      @(posedge clk);
      if (in_ready[d]) fail("ready while a partial message is dropped");
      @(negedge clk);
      abandon = 1'b0;
      add_beat(tb_hdr((d == DReq) ? OP_GETS : OP_INV_ACK, AgentPort, 8'h22, 3'd0, addr), 1'b1);
      send(d);
      settle();
      expect_msg(d, (d == DReq) ? OP_GETS : OP_INV_ACK, 8'h22, 3'd0, addr, 1'b0, '0,
                 "first message after the release start");
      expect_quiet("after the release start");
    end

    for (int r = 0; r < 4; r++) begin
      agent_cases();
      dma_cases();
    end
    burst_cases();

    if (errors == 0) $display("TEST PASSED top_ingress");
    else $display("TEST FAILED top_ingress: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
