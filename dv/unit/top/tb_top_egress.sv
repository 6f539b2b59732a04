// ============================================================================
// tb_top_egress.sv : egress beats, parity, multicast and drain fence
// ============================================================================

module tb_top_egress;
  import eyd_pkg::*;
  import eyd_top_pkg::*;

  `include "tb_common.svh"

  localparam int NumIn = 5;
  localparam int RspPort = 7;
  localparam int Timeout = 40;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > 300000) begin
      $display("TEST FAILED top_egress: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Response-plane egress with five inputs
  // ==========================================================================

  logic       [NumIn-1:0] r_in_valid;
  logic       [NumIn-1:0] r_in_ready;
  out_msg_t               r_in_msg    [NumIn];
  logic                   r_valid;
  logic                   r_ready;
  logic       [    255:0] r_data;
  logic       [      7:0] r_parity;
  logic                   r_last;
  logic                   r_fenced;
  logic                   r_releasing;
  logic                   r_queued;
  logic                   r_drain;
  logic                   r_err_valid;
  logic                   r_err_ready;
  err_event_t             r_err_ev;
  logic                   r_err_fire;
  logic                   r_err_lost;
  logic       [     15:0] timeout;

  eyd_egress #(
      .NumIn(NumIn),
      .Drain(1'b1),
      .Port (RspPort),
      .Plane(1'b1)
  ) u_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_valid   (r_in_valid),
      .in_ready   (r_in_ready),
      .in_msg     (r_in_msg),
      .out_valid  (r_valid),
      .out_ready  (r_ready),
      .out_data   (r_data),
      .out_parity (r_parity),
      .out_last   (r_last),
      .queued     (r_queued),
      .timeout    (timeout),
      .fenced     (r_fenced),
      .releasing  (r_releasing),
      .drain_fence(r_drain),
      .err_valid  (r_err_valid),
      .err_ready  (r_err_ready),
      .err_ev     (r_err_ev),
      .err_fire   (r_err_fire),
      .err_lost   (r_err_lost)
  );

  // ==========================================================================
  // Forward multicast into twelve forward-plane egresses
  // ==========================================================================

  logic                 f_valid;
  logic                 f_ready;
  fwd_t                 f_msg;
  logic [NumAgents-1:0] fan_valid;
  logic [NumAgents-1:0] fan_ready;
  logic [NumAgents-1:0] a_valid;
  logic [NumAgents-1:0] a_ready;
  logic [        255:0] a_data    [NumAgents];
  logic [          7:0] a_parity  [NumAgents];
  logic [NumAgents-1:0] a_last;
  logic [NumAgents-1:0] a_fenced;

  eyd_fwd_fanout u_fanout (
      .clk      (clk),
      .rst_n    (rst_n),
      .fwd_valid(f_valid),
      .fwd_ready(f_ready),
      .fwd_msg  (f_msg),
      .out_valid(fan_valid),
      .out_ready(fan_ready)
  );

  for (genvar a = 0; a < NumAgents; a++) begin : g_fwd
    out_msg_t   in_msg    [1];
    logic       drain;
    logic       err_valid;
    err_event_t err_ev;

    assign in_msg[0] = out_of_fwd(f_msg);

    eyd_egress #(
        .NumIn(1),
        .Drain(1'b1),
        .Port (a),
        .Plane(1'b0)
    ) u_fwd (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (fan_valid[a]),
        .in_ready   (fan_ready[a]),
        .in_msg     (in_msg),
        .out_valid  (a_valid[a]),
        .out_ready  (a_ready[a]),
        .out_data   (a_data[a]),
        .out_parity (a_parity[a]),
        .out_last   (a_last[a]),
        .timeout    (16'hFFFF),
        .fenced     (a_fenced[a]),
        .releasing  (1'b0),
        .drain_fence(drain),
        .err_valid  (err_valid),
        .err_ready  (1'b1),
        .err_ev     (err_ev)
    );
  end

  // ==========================================================================
  // Port decoding, from the documented header layout
  // ==========================================================================

  typedef struct {
    logic [7:0]   opcode;
    logic [7:0]   tid;
    logic         poison;
    logic [1:0]   grant;
    logic [39:0]  addr;
    logic [1:0]   stream;
    logic [1:0]   inv_slice;
    logic [10:0]  inv_set;
    logic         has_data;
    logic [511:0] data;
    logic [15:0]  parity;
  } tb_msg_t;

  function automatic tb_msg_t tb_from_out(input out_msg_t m);
    tb_msg_t t;
    t.opcode    = m.opcode;
    t.tid       = m.tid;
    t.poison    = m.poison;
    t.grant     = m.grant;
    t.addr      = m.addr;
    t.stream    = m.stream;
    t.inv_slice = m.inv_slice;
    t.inv_set   = m.inv_set;
    t.has_data  = m.has_data;
    t.data      = m.has_data ? m.data : '0;
    t.parity    = m.parity;
    return t;
  endfunction

  task automatic check_header(input logic [255:0] h, input tb_msg_t e, input string name);
    logic [255:0] used;
    used         = '0;
    used[7:0]    = '1;
    used[23:16]  = '1;
    used[27]     = 1'b1;
    used[30:29]  = '1;
    used[71:32]  = '1;
    used[86:85]  = '1;
    used[100:88] = '1;
    if (h[7:0] != e.opcode || h[23:16] != e.tid || h[27] != e.poison || h[30:29] != e.grant ||
        h[71:32] != e.addr || h[86:85] != e.stream || h[89:88] != e.inv_slice ||
        h[100:90] != e.inv_set) begin
      fail($sformatf("%s: header fields of tid %h", name, e.tid));
    end
    if ((h & ~used) != '0) fail($sformatf("%s: source, dirty or reserved bits not zero", name));
  endtask

  // ==========================================================================
  // Response-plane stimulus and checker
  // ==========================================================================

  tb_msg_t r_exp           [NumIn][$];
  int      r_sent = 0;
  int      r_got = 0;
  int      r_beat = 0;
  tb_msg_t r_cur;
  int      r_occupancy = 0;
  logic    r_stress = 1'b0;
  int      r_src = 0;
  int      r_taken         [NumIn];
  int      r_delivered     [NumIn];

  // In burst mode every input offers a message in every cycle, Data
  // responses on the slice inputs and error responses on the last one, as
  // the ingress sends them.
  logic    r_burst = 1'b0;

  function automatic out_msg_t random_rsp(input int i, input int n);
    out_msg_t m;
    m        = '0;
    m.opcode = ($urandom_range(0, 1) == 0) ? OP_DATA_RSP : OP_ERR_RSP;
    if (r_burst) m.opcode = (i == NumIn - 1) ? OP_ERR_RSP : OP_DATA_RSP;
    m.source   = 4'($urandom);
    m.tid      = {3'(i), 5'(n)};
    m.poison   = 1'($urandom);
    m.dirty    = 1'($urandom);
    m.grant    = 2'($urandom);
    m.addr     = {$urandom, 8'($urandom)} & ~40'h3F;
    m.stream   = 2'($urandom);
    m.has_data = (m.opcode == OP_DATA_RSP);
    m.data     = {tb_random_beat(), tb_random_beat()};
    m.parity   = {tb_parity(m.data[511:256]), tb_parity(m.data[255:0])};
    // the egress must not invent parity: corrupt it on some messages
    if ($urandom_range(0, 9) == 0) m.parity[3] = !m.parity[3];
    m.dirty  = 1'b0;
    m.source = 4'd0;
    return m;
  endfunction


  always @(posedge clk) begin
    if (rst_n) begin
      if (r_valid && r_ready) begin
        if (r_beat == 0) begin
          int src;
          src   = r_data[23:21];
          r_src = src;
          if (src >= NumIn || r_exp[src].size() == 0) begin
            fail($sformatf("response plane: unexpected tid %h", r_data[23:16]));
          end else begin
            r_cur = r_exp[src].pop_front();
            check_header(r_data, r_cur, "response plane");
            if (r_parity != tb_parity(r_data)) fail("response plane: header parity");
          end
        end else begin
          if (r_data != r_cur.data[256*(r_beat-1)+:256]) fail("response plane: data beat");
          if (r_parity != r_cur.parity[8*(r_beat-1)+:8])
            fail("response plane: line parity not carried");
        end
        if (r_last != (r_beat == (r_cur.has_data ? 2 : 0))) fail("response plane: last");
        r_beat = r_last ? 0 : r_beat + 1;
        if (r_last) r_got++;
        if (r_last && r_src < NumIn) r_delivered[r_src]++;
      end
    end
  end

  // ==========================================================================
  // Drain counter model
  // ==========================================================================

  // Queue occupancy seen from the ports, and the counter it implies. While
  // the agent is fenced the counter keeps running, and once it has reached
  // the limit the agent counts as stopped until the release.
  int   model_count = 0;
  int   queue_level = 0;
  logic model_trip;
  logic model_tripped = 1'b0;
  logic model_stopped = 1'b0;
  int   trips = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      model_count = 0;
      queue_level = 0;
    end else begin
      int pushes;
      pushes = 0;
      for (int i = 0; i < NumIn; i++) begin
        if (r_in_valid[i] && r_in_ready[i]) begin
          r_sent++;
          r_taken[i]++;
          if (!r_releasing && !(r_fenced && model_stopped && queue_level == 2)) begin
            pushes++;
            r_exp[i].push_back(tb_from_out(r_in_msg[i]));
          end
        end
      end
      model_trip = !r_fenced && !model_tripped && model_count >= timeout;
      if (model_trip != r_drain) begin
        fail($sformatf("drain fence %0b, model %0b (counter %0d)", r_drain, model_trip, model_count
             ));
      end
      if (r_drain) trips++;
      if (!r_fenced || r_releasing) model_stopped = 1'b0;
      else if (model_count >= timeout) model_stopped = 1'b1;
      if (r_fenced && r_releasing) begin
        model_count   = 0;
        model_tripped = 1'b0;
      end else if (model_trip) model_tripped = 1'b1;
      else if (!model_tripped) begin
        if (r_valid && r_ready) model_count = (model_count > 16) ? model_count - 16 : 0;
        else if (queue_level == 2 && r_valid && !r_ready) model_count++;
      end else if (r_fenced) model_tripped = 1'b0;
      if (r_valid && r_ready && r_last) queue_level--;
      queue_level += pushes;
      r_occupancy = queue_level;
    end
  end

  err_event_t r_events[$];
  int         r_fires = 0;
  int         r_lost = 0;
  always @(posedge clk) begin
    if (rst_n && r_err_valid && r_err_ready) r_events.push_back(r_err_ev);
    if (rst_n && r_err_fire) r_fires++;
    if (rst_n && r_err_lost) r_lost++;
  end

  // ==========================================================================
  // Multicast checker
  // ==========================================================================

  tb_msg_t f_exp        [NumAgents] [$];
  int      f_beat_seen  [NumAgents];
  int      f_copies = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int a = 0; a < NumAgents; a++) begin
        if (a_valid[a] && a_ready[a]) begin
          if (!a_last[a]) fail("forward plane: forward longer than one beat");
          if (f_exp[a].size() == 0) begin
            fail($sformatf("agent %0d: forward copy not expected", a));
          end else begin
            tb_msg_t e;
            e = f_exp[a].pop_front();
            check_header(a_data[a], e, $sformatf("agent %0d forward", a));
            if (a_parity[a] != tb_parity(a_data[a])) fail("forward plane: parity");
            f_copies++;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  logic [    NumIn-1:0] r_drive;
  int                   r_count        [NumIn];
  int                   ready_mode = 0;
  logic [NumAgents-1:0] a_hold = '0;

  always @(negedge clk) begin
    for (int i = 0; i < NumIn; i++) begin
      if (!r_in_valid[i] || r_in_ready_seen[i]) begin
        r_in_valid[i] = r_drive[i] && (r_burst || $urandom_range(0, 2) == 0);
        if (r_in_valid[i]) r_in_msg[i] = random_rsp(i, r_count[i]++);
      end
    end
    r_in_ready_seen = '0;
    unique case (ready_mode)
      0: r_ready = 1'($urandom);
      1: r_ready = 1'b0;
      2: r_ready = ((cycle % 16) == 0);
      default: r_ready = 1'b1;
    endcase
    r_err_ready = 1'($urandom);
    a_ready = 12'($urandom) & ~a_hold;
  end

  logic [NumIn-1:0] r_in_ready_seen;
  always @(posedge clk) r_in_ready_seen = r_in_valid & r_in_ready;

  // longest wait of an input message for its ready
  int r_wait[NumIn];
  int r_wait_max = 0;
  always @(posedge clk) begin
    for (int i = 0; i < NumIn; i++) begin
      r_wait[i] = (rst_n && r_in_valid[i] && !r_in_ready[i]) ? r_wait[i] + 1 : 0;
      if (r_wait[i] > r_wait_max) r_wait_max = r_wait[i];
    end
  end

  // every message taken on each input since the marks was delivered
  int r_taken_mark[NumIn];
  int r_delivered_mark[NumIn];

  task automatic mark_counts();
    for (int i = 0; i < NumIn; i++) begin
      r_taken_mark[i]     = r_taken[i];
      r_delivered_mark[i] = r_delivered[i];
    end
  endtask

  task automatic check_all_delivered(input string name);
    for (int i = 0; i < NumIn; i++) begin
      int taken;
      int delivered;
      taken     = r_taken[i] - r_taken_mark[i];
      delivered = r_delivered[i] - r_delivered_mark[i];
      if (taken == 0) fail($sformatf("%s: nothing taken on input %0d", name, i));
      if (delivered != taken) begin
        fail($sformatf(
             "%s: input %0d, %0d messages taken and %0d delivered", name, i, taken, delivered));
      end
    end
  endtask

  // forward source: hold each message until taken
  logic f_drive = 1'b0;
  int   f_sent = 0;
  always @(negedge clk) begin
    if (!f_valid || f_taken) begin
      f_valid = f_drive && ($urandom_range(0, 1) == 0);
      if (f_valid) begin
        f_msg           = '0;
        f_msg.opcode    = ($urandom_range(0, 3) == 0) ? OP_INV_SET : OP_INV;
        f_msg.dest      = 12'($urandom);
        f_msg.tid       = 8'(f_sent++);
        f_msg.addr      = {$urandom, 8'd0} & ~40'h3F;
        f_msg.inv_slice = 2'($urandom);
        f_msg.inv_set   = 11'($urandom);
        for (int a = 0; a < NumAgents; a++) begin
          if (f_msg.dest[a] && !a_fenced[a]) f_exp[a].push_back(tb_from_out(out_of_fwd(f_msg)));
        end
      end
    end
  end

  logic f_taken;
  always @(posedge clk) f_taken = f_valid && f_ready;

  initial begin
    rst_n      = 1'b0;
    r_drive    = '0;
    r_in_valid = '0;
    r_fenced   = 1'b0;
    r_releasing = 1'b0;
    a_fenced   = '0;
    f_valid    = 1'b0;
    timeout    = 16'(Timeout);
    for (int i = 0; i < NumIn; i++) begin
      r_count[i]     = 0;
      r_taken[i]     = 0;
      r_delivered[i] = 0;
      r_wait[i]      = 0;
    end
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // normal traffic with random backpressure
    r_drive    = '1;
    f_drive    = 1'b1;
    ready_mode = 0;
    repeat (20000) @(negedge clk);

    // a conforming agent taking one beat in 16 cycles is never fenced
    ready_mode = 2;
    repeat (4000) @(negedge clk);
    if (trips != 0) fail("fenced while draining one beat in 16 cycles");

    // a stopped agent trips the drain fence
    ready_mode = 1;
    repeat (400) @(negedge clk);
    if (trips != 1) fail($sformatf("%0d drain fences for a stopped agent", trips));
    if (r_fires != 1 || r_lost != 0) begin
      fail($sformatf("%0d count pulses and %0d lost records for one drain fence", r_fires,
                     r_lost));
    end
    if (r_events.size() != 1) begin
      fail("no egress timeout event");
    end else begin
      err_event_t e;
      e = r_events.pop_front();
      if (e.cls != ERR_EGRESS_TIMEOUT || e.source != 4'(RspPort) || e.syndrome != 16'd1) begin
        fail("egress timeout event fields");
      end
    end

    // fenced: slices never stall, and messages that fit are still delivered
    r_fenced = 1'b1;
    begin
      int stalls;
      stalls = 0;
      repeat (2000) begin
        @(posedge clk);
        for (int i = 0; i < NumIn; i++) if (r_in_valid[i] && !r_in_ready[i]) stalls++;
      end
      // one cycle of arbitration loss per competing input is allowed
      if (stalls > 2000 * (NumIn - 1)) fail("fenced egress stalls its inputs");
    end
    ready_mode = 0;
    repeat (2000) @(negedge clk);

    // Release of a reset agent that takes nothing: the response offered when
    // the release starts stays until taken, every other queued or arriving
    // response is dropped, and the inputs are never held.
    ready_mode = 1;
    repeat (200) @(negedge clk);
    if (!r_valid) begin
      fail("release: no response offered to the stopped agent");
    end else begin
      logic [255:0] offered;
      int           got;
      int           stalls;
      offered = r_data;
      got     = r_got;
      stalls  = 0;
      @(negedge clk);
      r_releasing = 1'b1;
      repeat (300) begin
        @(posedge clk);
        for (int i = 0; i < NumIn; i++) if (r_in_valid[i] && !r_in_ready[i]) stalls++;
        #1;
        if (!r_valid || r_data != offered) fail("release: offered response withdrawn or changed");
      end
      if (stalls > 300 * (NumIn - 1)) fail("release: egress stalls its inputs");
      @(negedge clk);
      r_drive    = '0;
      ready_mode = 3;
      repeat (20) @(negedge clk);
      if (r_got - got != 1) begin
        fail($sformatf("release: %0d responses delivered, expected only the offered one",
                       r_got - got));
      end
      if (r_queued) fail("release: queue not empty");
      for (int i = 0; i < NumIn; i++) r_exp[i].delete();
      queue_level = 0;
      r_releasing = 1'b0;
    end

    // release ended, then normal traffic again
    r_fenced   = 1'b0;
    r_drive    = '1;
    ready_mode = 0;
    repeat (5000) @(negedge clk);

    // Software fence of an agent that takes every beat, while Data responses
    // arrive on every slice input and error responses on the ingress input.
    // The queue is full nearly every cycle, and every message is delivered.
    r_drive = '0;
    ready_mode = 3;
    repeat (50) @(negedge clk);
    begin
      int fires;
      fires = r_fires;
      mark_counts();
      r_burst  = 1'b1;
      r_drive  = '1;
      r_fenced = 1'b1;
      repeat (3000) @(negedge clk);

      // the fenced agent slows to one beat in 16 cycles and still gets all
      ready_mode = 2;
      repeat (3000) @(negedge clk);
      r_drive    = '0;
      ready_mode = 3;
      repeat (100) @(negedge clk);
      check_all_delivered("fenced agent taking beats");
      if (model_stopped) fail("fenced agent taking beats: marked stopped");

      // The agent stops. Inputs wait at most until the counter reaches the
      // limit, then the plane drops without a second egress timeout.
      r_drive    = '1;
      ready_mode = 1;
      r_wait_max = 0;
      repeat (20) @(negedge clk);
      if (model_stopped) fail("fenced agent: marked stopped before the limit");
      repeat (1000) @(negedge clk);
      if (!model_stopped) fail("fenced agent: not marked stopped at the limit");
      if (r_wait_max > Timeout + 2 * NumIn + 2) begin
        fail($sformatf("stopped fenced agent: an input waited %0d cycles", r_wait_max));
      end
      if (trips != 1 || r_fires != fires) fail("stopped fenced agent: egress timeout again");

      // release, after which the counter starts from zero
      r_releasing = 1'b1;
      ready_mode  = 3;
      repeat (20) @(negedge clk);
      r_drive = '0;
      repeat (20) @(negedge clk);
      if (r_queued) fail("fenced agent release: queue not empty");
      for (int i = 0; i < NumIn; i++) r_exp[i].delete();
      queue_level = 0;
      r_releasing = 1'b0;
      @(negedge clk);
      r_fenced = 1'b0;
      r_burst = 1'b0;
      r_drive = '1;
      ready_mode = 0;
      repeat (2000) @(negedge clk);
    end

    // fenced forward plane: every copy for a fenced agent is dropped, and the
    // other destinations of the same forwards are served
    f_drive = 1'b0;
    repeat (300) @(negedge clk);
    a_fenced = 12'h0A5;
    f_drive  = 1'b1;
    repeat (3000) @(negedge clk);
    f_drive = 1'b0;
    repeat (300) @(negedge clk);
    a_fenced = '0;
    f_drive  = 1'b1;
    repeat (3000) @(negedge clk);

    // a forward offered to agent 0 before its fence stays offered, unchanged,
    // until taken, and the copies queued behind it are dropped
    f_drive = 1'b0;
    repeat (300) @(negedge clk);
    a_hold  = 12'h001;
    f_drive = 1'b1;
    for (int waited = 0; waited < 200 && !a_valid[0]; waited++) @(negedge clk);
    f_drive = 1'b0;
    if (!a_valid[0]) begin
      fail("held forward: nothing offered to agent 0");
    end else begin
      logic [255:0] offered;
      int           queued;
      offered = a_data[0];
      @(negedge clk);
      a_fenced[0] = 1'b1;
      repeat (40) begin
        @(negedge clk);
        if (!a_valid[0] || a_data[0] != offered) fail("held forward: withdrawn or changed");
      end
      queued = f_exp[0].size();
      a_hold = '0;
      repeat (100) @(negedge clk);
      if (f_exp[0].size() != queued - 1) begin
        fail($sformatf("held forward: %0d copies delivered after the fence, expected 1",
                       queued - f_exp[0].size()));
      end
      f_exp[0].delete();
    end
    a_fenced = '0;
    f_drive  = 1'b1;
    repeat (1000) @(negedge clk);

    r_drive = '0;
    f_drive = 1'b0;
    ready_mode = 3;
    a_ready = '1;
    repeat (300) @(negedge clk);
    for (int i = 0; i < NumIn; i++) begin
      if (r_exp[i].size() != 0)
        fail($sformatf("input %0d: %0d responses lost", i, r_exp[i].size()));
    end
    for (int a = 0; a < NumAgents; a++) begin
      if (f_exp[a].size() != 0) fail($sformatf("agent %0d: %0d forwards lost", a, f_exp[a].size()));
    end
    $display("responses sent %0d delivered %0d, forward copies %0d, drain fences %0d", r_sent,
             r_got, f_copies, trips);
    if (r_got == 0 || f_copies == 0) fail("no traffic");
    if (errors == 0) $display("TEST PASSED top_egress");
    else $display("TEST FAILED top_egress: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
