// ============================================================================
// tb_top_xbar.sv : crossbar routing, quota skip, fairness, duplicate marks
// ============================================================================

module tb_top_xbar;
  import eyd_pkg::*;

  `include "tb_common.svh"

  localparam int unsigned PerPhase = 120;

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
    if (cycle > 100000) begin
      $display("TEST FAILED top_xbar: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic      [  NumAgents-1:0]                 req_valid;
  logic      [  NumAgents-1:0]                 req_ready;
  msg_t                                        req_msg         [  NumAgents];
  logic      [  NumAgents-1:0]                 rsp_valid;
  logic      [  NumAgents-1:0]                 rsp_ready;
  msg_t                                        rsp_msg         [  NumAgents];
  logic      [NumDmaPorts-1:0]                 dma_valid;
  logic      [NumDmaPorts-1:0]                 dma_ready;
  dma_line_t                                   dma_msg         [NumDmaPorts];
  logic      [  NumSlices-1:0]                 slice_req_valid;
  logic      [  NumSlices-1:0]                 slice_req_ready;
  msg_t                                        slice_req_msg   [  NumSlices];
  logic      [  NumSlices-1:0][NumSources-1:0] slice_src_full;
  logic      [  NumSlices-1:0]                 slice_rsp_valid;
  msg_t                                        slice_rsp_msg   [  NumSlices];
  logic      [  NumSlices-1:0]                 slice_dma_valid;
  logic      [  NumSlices-1:0]                 slice_dma_ready;
  dma_line_t                                   slice_dma_msg   [  NumSlices];
  logic      [  NumAgents-1:0]                 req_dup_in;
  logic      [  NumSlices-1:0]                 slice_req_dup;
  close_t    [  NumSlices-1:0][           1:0] slice_close;

  eyd_xbar u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .req_valid      (req_valid),
      .req_ready      (req_ready),
      .req_msg        (req_msg),
      .req_dup        (req_dup_in),
      .rsp_valid      (rsp_valid),
      .rsp_ready      (rsp_ready),
      .rsp_msg        (rsp_msg),
      .dma_valid      (dma_valid),
      .dma_ready      (dma_ready),
      .dma_msg        (dma_msg),
      .slice_req_valid(slice_req_valid),
      .slice_req_ready(slice_req_ready),
      .slice_req_msg  (slice_req_msg),
      .slice_req_dup  (slice_req_dup),
      .slice_close    (slice_close),
      .slice_src_full (slice_src_full),
      .slice_rsp_valid(slice_rsp_valid),
      .slice_rsp_msg  (slice_rsp_msg),
      .slice_dma_valid(slice_dma_valid),
      .slice_dma_ready(slice_dma_ready),
      .slice_dma_msg  (slice_dma_msg)
  );

  // ==========================================================================
  // Reference hash and random messages
  // ==========================================================================

  // slice bit b is the XOR of address bits 6+b, 8+b, up to 38+b
  function automatic logic [1:0] ref_slice(input logic [39:0] addr);
    logic [1:0] s;
    s = 2'b00;
    for (int b = 0; b < 2; b++) begin
      for (int k = 6 + b; k <= 38 + b; k += 2) s[b] ^= addr[k];
    end
    return s;
  endfunction

  function automatic logic [39:0] addr_in_slice(input int target);
    logic [39:0] a;
    a = {$urandom, $urandom};
    a[5:0] = '0;
    a[7:6] = a[7:6] ^ ref_slice(a) ^ 2'(target);
    return a;
  endfunction

  function automatic msg_t random_msg(input int agent, input logic [39:0] addr);
    logic [$bits(msg_t)-1:0] bits;
    msg_t                    m;
    for (int w = 0; w < $bits(msg_t); w += 32) bits = {bits, $urandom};
    m        = bits;
    m.source = 4'(agent);
    m.addr   = addr;
    return m;
  endfunction

  function automatic dma_line_t random_line(input int port, input logic [39:0] addr);
    logic      [$bits(dma_line_t)-1:0] bits;
    dma_line_t                         d;
    for (int w = 0; w < $bits(dma_line_t); w += 32) bits = {bits, $urandom};
    d      = bits;
    d.port = 2'(port);
    d.line = addr[39:6];
    return d;
  endfunction

  // ==========================================================================
  // Phase settings
  // ==========================================================================

  // hot < 0 spreads traffic over every slice, otherwise all of it goes there
  int hot = -1;
  int quota = 2;
  int ready_pct = 70;
  int offer_pct = 80;
  // marked requests offered, and closing messages leaving each slice output
  int dup_pct = 0;
  int close_pct = 0;

  // ==========================================================================
  // Agent and port drivers: valid and message held until taken
  // ==========================================================================

  int req_sent[NumAgents];
  int rsp_sent[NumAgents];
  int dma_sent[NumDmaPorts];
  int req_quota[NumAgents];
  int rsp_quota[NumAgents];
  int dma_quota[NumDmaPorts];
  bit req_taken[NumAgents];
  bit rsp_taken_by[NumAgents];
  bit dma_taken[NumDmaPorts];

  always @(negedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumAgents; i++) begin
        if (req_taken[i]) req_valid[i] = 1'b0;
        if (rsp_taken_by[i]) rsp_valid[i] = 1'b0;
        req_taken[i]    = 1'b0;
        rsp_taken_by[i] = 1'b0;
        if (!req_valid[i] && req_sent[i] < req_quota[i] && $urandom_range(99) < offer_pct) begin
          req_valid[i]  = 1'b1;
          req_msg[i]    = random_msg(i, addr_in_slice(hot < 0 ? $urandom_range(3) : hot));
          req_dup_in[i] = ($urandom_range(99) < dup_pct);
        end
        if (!req_valid[i]) req_dup_in[i] = 1'b0;
        if (!rsp_valid[i] && rsp_sent[i] < rsp_quota[i] && $urandom_range(99) < offer_pct) begin
          rsp_valid[i] = 1'b1;
          rsp_msg[i]   = random_msg(i, 40'({$urandom, $urandom}));
          if (hot >= 0) rsp_msg[i].tid[7:6] = 2'(hot);
        end
      end
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (dma_taken[p]) dma_valid[p] = 1'b0;
        dma_taken[p] = 1'b0;
        if (!dma_valid[p] && dma_sent[p] < dma_quota[p] && $urandom_range(99) < offer_pct) begin
          dma_valid[p] = 1'b1;
          dma_msg[p]   = random_line(p, addr_in_slice(hot < 0 ? $urandom_range(3) : hot));
        end
      end
    end
  end

  // ==========================================================================
  // Slice models: random ready and a per-source quota
  // ==========================================================================

  int held[NumSlices][NumSources];

  always @(negedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      slice_req_ready[s] = ($urandom_range(99) < ready_pct);
      slice_dma_ready[s] = ($urandom_range(99) < ready_pct);
      for (int i = 0; i < NumSources; i++) slice_src_full[s][i] = (held[s][i] >= quota);
    end
  end

  // Closing messages name an agent and usually the line of one of its
  // requests, waiting at the input or in the crossbar register.
  msg_t exp_req[NumAgents][NumSlices][$];
  bit   exp_req_dup[NumAgents][NumSlices][$];

  always @(negedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      for (int k = 0; k < 2; k++) begin
        int a;
        a                       = $urandom_range(NumAgents - 1);
        slice_close[s][k].valid = rst_n && ($urandom_range(99) < close_pct);
        slice_close[s][k].agent = AgentW'(a);
        slice_close[s][k].line  = 34'({$urandom, $urandom});
        if (exp_req[a][s].size() > 0 && $urandom_range(1) == 0)
          slice_close[s][k].line = exp_req[a][s][0].addr[39:6];
        else if (req_valid[a] && ref_slice(req_msg[a].addr) == 2'(s) && $urandom_range(3) != 0)
          slice_close[s][k].line = req_msg[a].addr[39:6];
      end
    end
  end

  function automatic bit closed_now(input int s, input int a, input logic [33:0] line);
    for (int k = 0; k < 2; k++) begin
      if (slice_close[s][k].valid && int'(slice_close[s][k].agent) == a &&
          slice_close[s][k].line == line)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  dma_line_t exp_dma              [NumDmaPorts] [NumSlices] [$];
  msg_t      exp_rsp              [  NumSlices] [        $];
  int        req_bypass           [  NumAgents];
  int        rsp_bypass           [  NumAgents];
  int        dma_bypass           [NumDmaPorts];
  int        worst_req_bypass = 0;
  int        worst_rsp_bypass = 0;
  int        worst_dma_bypass = 0;
  int        full_blocks = 0;
  int        quota_takes = 0;
  int        dup_marked = 0;
  int        dup_closed = 0;
  int        dup_at_quota = 0;

  // the crossbar reads the quota flags one cycle old and skips a source for
  // one cycle after its request was in the slice register
  logic      [NumSlices-1:0][NumSources-1:0] full_before = '0;
  logic      [NumSlices-1:0][ NumAgents-1:0] held_before = '0;

  always @(posedge clk) begin
    if (rst_n) begin
      logic [NumSlices-1:0] rsp_taken;
      logic [NumSlices-1:0] rsp_wanted;
      logic [NumSlices-1:0] req_granted;
      logic [NumSlices-1:0] dma_granted;
      logic [NumSlices-1:0] leaving;
      int                   src;

      // responses: one per slice per cycle, delivered the next cycle
      for (int s = 0; s < NumSlices; s++) begin
        if (exp_rsp[s].size() > 0) begin
          if (!slice_rsp_valid[s]) fail($sformatf("slice %0d: response lost", s));
          else if (slice_rsp_msg[s] != exp_rsp[s][0])
            fail($sformatf("slice %0d: response differs from the one taken", s));
          void'(exp_rsp[s].pop_front());
        end else if (slice_rsp_valid[s]) begin
          fail($sformatf("slice %0d: response that no agent sent", s));
        end
      end
      rsp_taken  = '0;
      rsp_wanted = '0;
      for (int i = 0; i < NumAgents; i++) begin
        if (rsp_valid[i]) rsp_wanted[rsp_msg[i].tid[7:6]] = 1'b1;
        if (rsp_valid[i] && rsp_ready[i]) begin
          if (rsp_taken[rsp_msg[i].tid[7:6]])
            fail($sformatf("two responses to slice %0d in one cycle", rsp_msg[i].tid[7:6]));
          rsp_taken[rsp_msg[i].tid[7:6]] = 1'b1;
          exp_rsp[rsp_msg[i].tid[7:6]].push_back(rsp_msg[i]);
        end
      end
      if (rsp_taken != rsp_wanted)
        fail($sformatf("responses wanted %b, taken %b", rsp_wanted, rsp_taken));

      // requests delivered in order per agent and slice, within the quota
      leaving = '0;
      for (int s = 0; s < NumSlices; s++) begin
        if (slice_req_valid[s] && slice_req_ready[s]) begin
          leaving[s] = 1'b1;
          src = int'(slice_req_msg[s].source);
          if (ref_slice(slice_req_msg[s].addr) != 2'(s))
            fail($sformatf("slice %0d: request for slice %0d", s, ref_slice(slice_req_msg[s].addr)
                 ));
          if (src >= NumAgents) begin
            fail($sformatf("slice %0d: request from source %0d", s, src));
          end else if (exp_req[src][s].size() == 0) begin
            fail($sformatf("slice %0d: request from agent %0d that was never taken", s, src));
          end else begin
            if (slice_req_msg[s] != exp_req[src][s][0])
              fail($sformatf("slice %0d: request from agent %0d out of order or altered", s, src));
            // a closing message in the cycle of the take marks it at once
            if (closed_now(s, src, slice_req_msg[s].addr[39:6])) exp_req_dup[src][s][0] = 1'b1;
            if (slice_req_dup[s] != exp_req_dup[src][s][0])
              fail($sformatf("slice %0d: request from agent %0d with duplicate mark %0d, expected %0d",
                             s, src, slice_req_dup[s], exp_req_dup[src][s][0]));
            void'(exp_req[src][s].pop_front());
            void'(exp_req_dup[src][s].pop_front());
          end
          // a marked duplicate takes no tracker and may pass a full quota
          if (slice_req_dup[s]) begin
            if (src < NumSources && held[s][src] >= quota) dup_at_quota++;
          end else begin
            if (src < NumSources && held[s][src] >= quota)
              fail($sformatf("slice %0d: agent %0d offered at its quota", s, src));
            if (src < NumSources && held[s][src] == quota - 1) quota_takes++;
            if (src < NumSources) held[s][src]++;
          end
        end
      end

      // DMA lines delivered in order per port and slice
      for (int s = 0; s < NumSlices; s++) begin
        if (slice_dma_valid[s] && slice_dma_ready[s]) begin
          src = int'(slice_dma_msg[s].port);
          if (ref_slice({slice_dma_msg[s].line, 6'd0}) != 2'(s))
            fail($sformatf("slice %0d: DMA line for another slice", s));
          if (exp_dma[src][s].size() == 0) begin
            fail($sformatf("slice %0d: DMA line from port %0d never taken", s, src));
          end else begin
            if (slice_dma_msg[s] != exp_dma[src][s][0])
              fail($sformatf("slice %0d: DMA line from port %0d out of order or altered", s, src));
            void'(exp_dma[src][s].pop_front());
          end
        end
      end

      // inputs taken, with the bypass count of every waiting input
      req_granted = '0;
      for (int i = 0; i < NumAgents; i++) begin
        if (req_valid[i] && req_ready[i]) begin
          req_granted[ref_slice(req_msg[i].addr)] = 1'b1;
          exp_req[i][ref_slice(req_msg[i].addr)].push_back(req_msg[i]);
          exp_req_dup[i][ref_slice(req_msg[i].addr)].push_back(req_dup_in[i]);
          if (req_dup_in[i]) dup_marked++;
        end
      end

      // a closing message marks every request of its agent and line that
      // enters or waits in the register in that cycle
      for (int s = 0; s < NumSlices; s++) begin
        for (int a = 0; a < NumAgents; a++) begin
          foreach (exp_req[a][s][j]) begin
            if (!exp_req_dup[a][s][j] && closed_now(s, a, exp_req[a][s][j].addr[39:6])) begin
              exp_req_dup[a][s][j] = 1'b1;
              dup_closed++;
            end
          end
        end
      end
      for (int i = 0; i < NumAgents; i++) begin
        int s;
        s = int'(ref_slice(req_msg[i].addr));
        if (!req_valid[i]) continue;
        if (req_ready[i]) begin
          req_bypass[i] = 0;
        end else if (full_before[s][i] || held_before[s][i] ||
                     (leaving[s] && int'(slice_req_msg[s].source) == i)) begin
          // a skipped source may be passed again by everyone
          if (full_before[s][i]) full_blocks++;
          req_bypass[i] = 0;
        end else if (req_granted[s]) begin
          req_bypass[i]++;
          if (req_bypass[i] > worst_req_bypass) worst_req_bypass = req_bypass[i];
        end
      end
      for (int i = 0; i < NumAgents; i++) begin
        if (!rsp_valid[i]) continue;
        if (rsp_ready[i]) begin
          rsp_bypass[i] = 0;
        end else if (rsp_taken[rsp_msg[i].tid[7:6]]) begin
          rsp_bypass[i]++;
          if (rsp_bypass[i] > worst_rsp_bypass) worst_rsp_bypass = rsp_bypass[i];
        end
      end
      dma_granted = '0;
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (dma_valid[p] && dma_ready[p]) begin
          dma_granted[ref_slice({dma_msg[p].line, 6'd0})] = 1'b1;
          exp_dma[p][ref_slice({dma_msg[p].line, 6'd0})].push_back(dma_msg[p]);
        end
      end
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (!dma_valid[p]) continue;
        if (dma_ready[p]) begin
          dma_bypass[p] = 0;
        end else if (dma_granted[ref_slice({dma_msg[p].line, 6'd0})]) begin
          dma_bypass[p]++;
          if (dma_bypass[p] > worst_dma_bypass) worst_dma_bypass = dma_bypass[p];
        end
      end

      for (int s = 0; s < NumSlices; s++) begin
        full_before[s] = slice_src_full[s];
        held_before[s] = '0;
        if (slice_req_valid[s] && int'(slice_req_msg[s].source) < NumAgents)
          held_before[s][slice_req_msg[s].source] = 1'b1;
      end

      // retire held requests at random
      for (int s = 0; s < NumSlices; s++) begin
        for (int i = 0; i < NumSources; i++) begin
          if (held[s][i] > 0 && $urandom_range(7) == 0) held[s][i]--;
        end
      end
    end
  end

  // drop valid once taken
  always @(posedge clk) begin
    if (rst_n) begin
      for (int i = 0; i < NumAgents; i++) begin
        if (req_valid[i] && req_ready[i]) begin
          req_sent[i]++;
          req_taken[i] = 1'b1;
        end
        if (rsp_valid[i] && rsp_ready[i]) begin
          rsp_sent[i]++;
          rsp_taken_by[i] = 1'b1;
        end
      end
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (dma_valid[p] && dma_ready[p]) begin
          dma_sent[p]++;
          dma_taken[p] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic run_phase(input string name, input int hot_slice, input int quota_value,
                           input int ready_value, input int count);
    int start;
    hot       = hot_slice;
    quota     = quota_value;
    ready_pct = ready_value;
    for (int i = 0; i < NumAgents; i++) begin
      req_quota[i] += count;
      rsp_quota[i] += count;
    end
    for (int p = 0; p < NumDmaPorts; p++) dma_quota[p] += count;
    start = cycle;
    forever begin
      bit done;
      @(negedge clk);
      done = 1'b1;
      for (int i = 0; i < NumAgents; i++) begin
        if (req_sent[i] < req_quota[i] || rsp_sent[i] < rsp_quota[i]) done = 1'b0;
      end
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (dma_sent[p] < dma_quota[p]) done = 1'b0;
      end
      if (done) break;
    end
    // drain, and let the slices retire everything before the quota changes
    forever begin
      bit idle;
      @(negedge clk);
      idle = (req_valid == '0) && (rsp_valid == '0) && (dma_valid == '0) &&
          (slice_req_valid == '0) && (slice_dma_valid == '0);
      for (int s = 0; s < NumSlices; s++) begin
        for (int i = 0; i < NumSources; i++) if (held[s][i] != 0) idle = 1'b0;
      end
      if (idle || cycle - start > 20000) break;
    end
    for (int s = 0; s < NumSlices; s++) begin
      for (int i = 0; i < NumAgents; i++) begin
        if (exp_req[i][s].size() != 0)
          fail($sformatf(
               "%s: %0d requests of agent %0d stuck for slice %0d", name, exp_req[i][s].size(), i, s
               ));
      end
      for (int p = 0; p < NumDmaPorts; p++) begin
        if (exp_dma[p][s].size() != 0)
          fail($sformatf(
               "%s: %0d DMA lines of port %0d stuck for slice %0d", name, exp_dma[p][s].size(), p, s
               ));
      end
    end
    $display("%s: %0d cycles", name, cycle - start);
  endtask

  initial begin
    req_valid       = '0;
    rsp_valid       = '0;
    dma_valid       = '0;
    slice_req_ready = '0;
    slice_dma_ready = '0;
    slice_src_full  = '0;
    req_dup_in      = '0;
    for (int i = 0; i < NumAgents; i++) begin
      req_msg[i] = '0;
      rsp_msg[i] = '0;
      req_sent[i] = 0;
      rsp_sent[i] = 0;
      req_quota[i] = 0;
      rsp_quota[i] = 0;
      req_bypass[i] = 0;
      rsp_bypass[i] = 0;
      req_taken[i] = 1'b0;
      rsp_taken_by[i] = 1'b0;
    end
    for (int p = 0; p < NumDmaPorts; p++) begin
      dma_msg[p]    = '0;
      dma_sent[p]   = 0;
      dma_quota[p]  = 0;
      dma_bypass[p] = 0;
      dma_taken[p]  = 1'b0;
    end
    for (int s = 0; s < NumSlices; s++) begin
      for (int i = 0; i < NumSources; i++) held[s][i] = 0;
    end
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    run_phase("spread, quota 2", -1, 2, 70, PerPhase);
    run_phase("spread, quota 1", -1, 1, 90, PerPhase);
    run_phase("one slice, no quota", 2, 1000, 100, PerPhase);
    run_phase("one slice, quota 1", 1, 1, 50, PerPhase);
    run_phase("one slice, slow", 3, 1000, 20, PerPhase);
    dup_pct   = 10;
    close_pct = 20;
    run_phase("spread, quota 1, duplicates", -1, 1, 50, PerPhase);
    run_phase("one slice, quota 1, duplicates", 0, 1, 30, PerPhase);

    $display("worst bypass: requests %0d, responses %0d, DMA %0d", worst_req_bypass,
             worst_rsp_bypass, worst_dma_bypass);
    $display("quota blocks %0d, takes up to the quota %0d", full_blocks, quota_takes);

    // round robin lets each other input pass a waiting one at most once
    if (worst_req_bypass > NumAgents - 1)
      fail($sformatf("a request waited behind %0d others", worst_req_bypass));
    if (worst_rsp_bypass > NumAgents - 1)
      fail($sformatf("a response waited behind %0d others", worst_rsp_bypass));
    if (worst_dma_bypass > NumDmaPorts - 1)
      fail($sformatf("a DMA line waited behind %0d others", worst_dma_bypass));

    // the stimulus must have reached the cases it is meant for
    if (worst_req_bypass < NumAgents - 1) fail("requests never contended across all agents");
    if (worst_rsp_bypass < NumAgents - 1) fail("responses never contended across all agents");
    if (full_blocks == 0 || quota_takes == 0) fail("quota never reached");
    $display("duplicates marked at the input %0d, by a closing message %0d, passing a full quota %0d",
             dup_marked, dup_closed, dup_at_quota);
    if (dup_marked == 0 || dup_closed == 0 || dup_at_quota == 0) fail("duplicate marks never tested");

    if (errors == 0) $display("TEST PASSED top_xbar");
    else $display("TEST FAILED top_xbar: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
