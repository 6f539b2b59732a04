// ============================================================================
// tb_top_dma.sv : DMA port split, ordering and completion test
// ============================================================================

module tb_top_dma;
  import eyd_pkg::*;
  import eyd_top_pkg::*;

  `include "tb_common.svh"

  localparam int Port = 2;
  localparam int Bursts = 600;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic                          in_valid;
  logic                          in_ready;
  dma_in_t                       in;
  logic                          line_valid;
  logic                          line_ready;
  dma_line_t                     line_msg;
  logic          [NumSlices-1:0] rsp_valid;
  logic          [NumSlices-1:0] rsp_ready;
  dma_line_rsp_t                 rsp_msg    [NumSlices];
  logic                          out_valid;
  logic                          out_ready;
  out_msg_t                      out_msg;

  eyd_dma_port #(
      .Port(Port)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in        (in),
      .line_valid(line_valid),
      .line_ready(line_ready),
      .line_msg  (line_msg),
      .rsp_valid (rsp_valid),
      .rsp_ready (rsp_ready),
      .rsp_msg   (rsp_msg),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_msg   (out_msg)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    if (errors < 20) $display("ERROR %0t: %s", $time, what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > 400000) begin
      $display("TEST FAILED top_dma: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // Reference memory and expectations
  // ==========================================================================

  typedef struct {
    logic                 write;
    logic [LineAddrW-1:0] line;
    logic [63:0]          mask;
    logic [511:0]         data;
  } req_exp_t;

  typedef struct {
    logic [7:0]   opcode;
    logic [7:0]   tid;
    logic [39:0]  addr;
    logic [511:0] data;
    int           lines;
    logic         check_data;
  } cpl_exp_t;

  logic     [7:0] ref_mem   [longint];
  logic     [7:0] model_mem [longint];
  req_exp_t       exp_req   [NumStreams][$];
  cpl_exp_t       exp_cpl   [NumStreams][$];
  logic           poison_log[NumStreams][$];

  function automatic logic [7:0] mem_byte(ref logic [7:0] mem[longint], input longint a);
    return mem.exists(a) ? mem[a] : 8'(a * 37 + 11);
  endfunction

  function automatic logic [63:0] tb_mask(input longint first, input longint last,
                                          input longint line);
    logic [63:0] m;
    for (int b = 0; b < 64; b++) begin
      longint a;
      a    = line * 64 + b;
      m[b] = (a >= first) && (a <= last);
    end
    return m;
  endfunction

  // ==========================================================================
  // Burst generation and input driver
  // ==========================================================================

  dma_in_t in_q            [$];
  int      bursts_sent = 0;

  task automatic make_burst(input int stream, input int k);
    logic    [39:0] addr;
    int             len;
    logic           write;
    logic           refused;
    logic    [ 7:0] tid;
    int             bad_beat;
    longint         first_line;
    longint         last_line;
    logic    [ 7:0] bytes      [int];
    int             nbeats;
    dma_in_t        e;
    longint         base;

    // stream 3 reads the region that stream 0 writes, to meet its lines
    base       = (stream == 3) ? 0 : longint'(stream) << 20;
    write      = (stream == 3) ? 1'b0 : 1'($urandom_range(0, 1));
    addr       = 40'(base + $urandom_range(0, 8191));
    len        = ($urandom_range(0, 15) == 0) ? $urandom_range(1, 4096) : $urandom_range(1, 300);
    tid        = 8'(k);
    bad_beat   = (write && $urandom_range(0, 19) == 0) ? $urandom_range(1, 4) : 0;
    refused    = ($urandom_range(0, 29) == 0);
    first_line = longint'(addr) / 64;
    last_line  = (longint'(addr) + len - 1) / 64;
    nbeats     = (int'(addr[4:0]) + len + 31) / 32;
    if (bad_beat > nbeats) bad_beat = nbeats;

    e          = '0;
    e.is_hdr   = 1'b1;
    e.write    = write;
    e.coherent = 1'($urandom);
    e.stream   = 2'(stream);
    e.part     = 3'($urandom);
    e.tid      = tid;
    e.addr     = addr;
    e.length   = 13'(len);
    e.last     = !write || refused;
    e.bad      = refused;
    in_q.push_back(e);
    if (refused) begin
      cpl_exp_t c;
      c.opcode     = OP_DMA_ERR;
      c.tid        = tid;
      c.addr       = addr;
      c.data       = '0;
      c.lines      = 0;
      c.check_data = 1'b0;
      exp_cpl[stream].push_back(c);
      return;
    end

    if (write) begin
      for (int i = 0; i < len; i++) bytes[i] = 8'($urandom);
      for (int b = 0; b < nbeats; b++) begin
        dma_in_t d;
        longint  block;
        d     = '0;
        block = (longint'(addr) & ~longint'(31)) + 32 * b;
        for (int y = 0; y < 32; y++) begin
          longint off;
          off = block + y - longint'(addr);
          d.data[8*y+:8] = (off >= 0 && off < len) ? bytes[int'(off)] : 8'($urandom);
        end
        d.parity = tb_parity(d.data);
        d.bad    = (bad_beat != 0) && (b + 1 >= bad_beat);
        d.last   = (b == nbeats - 1);
        in_q.push_back(d);
      end
    end

    // expected line requests and reference memory
    for (longint l = first_line; l <= last_line; l++) begin
      req_exp_t r;
      // a line is sent only when all its beats precede the bad one
      if (bad_beat != 0) begin
        longint last_block;
        last_block = (l * 2 + 1 < (longint'(addr) + len - 1) / 32) ? l * 2 + 1 :
            (longint'(addr) + len - 1) / 32;
        if (last_block - longint'(addr) / 32 + 1 >= bad_beat) break;
      end
      r.write = write;
      r.line  = LineAddrW'(l);
      r.mask  = tb_mask(longint'(addr), longint'(addr) + len - 1, l);
      r.data  = '0;
      for (int b = 0; b < 64; b++) begin
        longint a;
        a = l * 64 + b;
        if (write && r.mask[b]) begin
          r.data[8*b+:8] = bytes[int'(a-longint'(addr))];
          ref_mem[a]     = bytes[int'(a-longint'(addr))];
        end
      end
      exp_req[stream].push_back(r);
      if (!write) begin
        cpl_exp_t c;
        c.opcode = OP_DMA_RDATA;
        c.tid    = tid;
        c.addr   = 40'(l * 64);
        c.lines  = 1;
        c.check_data = (stream != 3);
        for (int b = 0; b < 64; b++) c.data[8*b+:8] = mem_byte(ref_mem, l * 64 + b);
        exp_cpl[stream].push_back(c);
      end
    end
    if (write) begin
      cpl_exp_t c;
      c.opcode = (bad_beat != 0) ? OP_DMA_ERR : OP_DMA_WACK;
      c.tid    = tid;
      c.addr   = addr;
      c.data   = '0;
      c.lines  = 0;
      c.check_data = 1'b0;
      exp_cpl[stream].push_back(c);
    end
  endtask

  // number of line requests each write completion covers
  int wr_lines_pending[NumStreams][$];

  initial begin
    in_valid = 1'b0;
    in       = '0;
    rst_n    = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
    for (int k = 0; k < Bursts; k++) begin
      int s;
      int count_before;
      s            = $urandom_range(0, NumStreams - 1);
      count_before = exp_req[s].size();
      make_burst(s, k);
      if (in_q[0].write || in_q[0].bad) begin
        wr_lines_pending[s].push_back(exp_req[s].size() - count_before);
      end
      while (in_q.size() > 0) begin
        if ($urandom_range(0, 3) == 0) begin
          in_valid = 1'b0;
          @(negedge clk);
          continue;
        end
        in_valid = 1'b1;
        in       = in_q[0];
        do @(posedge clk); while (!in_ready);
        void'(in_q.pop_front());
        @(negedge clk);
        in_valid = 1'b0;
      end
      bursts_sent++;
    end
  end

  // ==========================================================================
  // Slice model
  // ==========================================================================

  typedef struct {
    dma_line_t msg;
    int        due;
    logic      poison;
    int        id;
    logic      shown;
  } pend_t;

  pend_t                  pend        [        $];
  logic  [ LineAddrW-1:0] live_lines  [        $];
  logic  [NumStreams-1:0] write_live;
  int                     presented   [NumSlices];
  int                     next_id = 0;

  always @(negedge clk) begin
    line_ready <= ($urandom_range(0, 3) != 0);
    out_ready  <= ($urandom_range(0, 4) != 0);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_live = '0;
    end else if (line_valid && line_ready) begin
      pend_t p;
      int    s;
      s = line_msg.stream;
      foreach (live_lines[i]) begin
        if (live_lines[i] == line_msg.line)
          fail($sformatf("line %h requested twice", line_msg.line));
      end
      if (line_msg.port != 2'(Port)) fail("port field");
      if (line_msg.write && write_live[s]) fail($sformatf("stream %0d: two writes at once", s));
      if (exp_req[s].size() == 0) begin
        fail($sformatf("stream %0d: unexpected line request %h", s, line_msg.line));
      end else begin
        req_exp_t r;
        r = exp_req[s].pop_front();
        if (r.write != line_msg.write || r.line != line_msg.line || r.mask != line_msg.mask) begin
          fail($sformatf(
               "stream %0d: request w%0b line %h mask %h, expected w%0b %h %h",
               s,
               line_msg.write,
               line_msg.line,
               line_msg.mask,
               r.write,
               r.line,
               r.mask
               ));
        end
        if (r.write) begin
          for (int b = 0; b < 64; b++) begin
            if (r.mask[b] && line_msg.data[8*b+:8] != r.data[8*b+:8]) begin
              fail($sformatf("stream %0d: write data byte %0d of line %h", s, b, r.line));
              break;
            end
          end
          if (line_msg.parity != {tb_parity(
                  line_msg.data[511:256]
              ), tb_parity(
                  line_msg.data[255:0]
              )}) begin
            fail("write line parity");
          end
        end
      end
      if (line_msg.write) write_live[s] = 1'b1;
      live_lines.push_back(line_msg.line);
      p.msg    = line_msg;
      p.due    = cycle + $urandom_range(1, 40);
      p.poison = ($urandom_range(0, 19) == 0);
      p.id     = next_id++;
      p.shown  = 1'b0;
      poison_log[s].push_back(p.poison);
      pend.push_back(p);
    end
  end

  // responses, out of order within and across slices
  always @(negedge clk) begin
    if (!rst_n) begin
      rsp_valid = '0;
      for (int s = 0; s < NumSlices; s++) presented[s] = -1;
    end else begin
      retire_responses();
      for (int s = 0; s < NumSlices; s++) begin
        if (presented[s] < 0) begin
          int choice[$];
          choice.delete();
          foreach (pend[i]) begin
            if (pend[i].due <= cycle && !pend[i].shown && slice_of(
                    {pend[i].msg.line, 6'd0}
                ) == 2'(s)) begin
              choice.push_back(i);
            end
          end
          if (choice.size() > 0) begin
            int            pick;
            dma_line_rsp_t r;
            pick             = choice[$urandom_range(0, choice.size()-1)];
            pend[pick].shown = 1'b1;
            presented[s]     = pend[pick].id;
            r                = '0;
            r.write          = pend[pick].msg.write;
            r.port           = pend[pick].msg.port;
            r.slot           = pend[pick].msg.slot;
            r.poison         = pend[pick].poison;
            for (int b = 0; b < 64; b++) begin
              r.data[8*b+:8] = mem_byte(model_mem, longint'(pend[pick].msg.line) * 64 + b);
            end
            r.parity     = {tb_parity(r.data[511:256]), tb_parity(r.data[255:0])};
            rsp_msg[s]   = r;
            rsp_valid[s] = 1'b1;
          end
        end
      end
    end
  end

  logic [NumSlices-1:0] rsp_taken;

  always @(posedge clk) rsp_taken = rst_n ? (rsp_valid & rsp_ready) : '0;

  task automatic retire_responses();
    for (int s = 0; s < NumSlices; s++) begin
      if (rsp_taken[s]) begin
        int idx[$];
        idx = pend.find_first_index(x) with (x.id == presented[s]);
        if (idx.size() != 1) begin
          fail("model lost a response");
        end else begin
          pend_t p;
          p = pend[idx[0]];
          if (p.msg.write) begin
            for (int b = 0; b < 64; b++) begin
              if (p.msg.mask[b]) model_mem[longint'(p.msg.line)*64+b] = p.msg.data[8*b+:8];
            end
            write_live[p.msg.stream] = 1'b0;
          end
          foreach (live_lines[i]) begin
            if (live_lines[i] == p.msg.line) begin
              live_lines.delete(i);
              break;
            end
          end
          pend.delete(idx[0]);
        end
        presented[s] = -1;
        rsp_valid[s] = 1'b0;
      end
    end
    rsp_taken = '0;
  endtask

  // ==========================================================================
  // Completion checker
  // ==========================================================================

  int cpl_count = 0;
  int cpl_kind[3] = '{0, 0, 0};
  int poisoned = 0;

  always @(posedge clk) begin
    if (rst_n && out_valid && out_ready) begin
      int       s;
      cpl_exp_t c;
      s = out_msg.stream;
      cpl_count++;
      if (out_msg.opcode == OP_DMA_RDATA) cpl_kind[0]++;
      else if (out_msg.opcode == OP_DMA_WACK) cpl_kind[1]++;
      else cpl_kind[2]++;
      if (out_msg.poison) poisoned++;
      if (out_msg.source != 4'd0) fail("completion source field not zero");
      if (exp_cpl[s].size() == 0) begin
        fail($sformatf("stream %0d: unexpected completion %h", s, out_msg.opcode));
      end else begin
        logic p;
        c = exp_cpl[s].pop_front();
        if (out_msg.opcode != c.opcode || out_msg.tid != c.tid || out_msg.addr != c.addr) begin
          fail($sformatf(
               "stream %0d: completion op %h tid %h addr %h, expected %h %h %h",
               s,
               out_msg.opcode,
               out_msg.tid,
               out_msg.addr,
               c.opcode,
               c.tid,
               c.addr
               ));
        end
        p = 1'b0;
        if (c.opcode == OP_DMA_RDATA) begin
          p = poison_log[s].pop_front();
          if (!out_msg.has_data) fail("read data missing");
          if (c.check_data && out_msg.data != c.data) begin
            fail($sformatf("stream %0d: read data of %h", s, c.addr));
          end
          if (out_msg.parity != {tb_parity(
                  out_msg.data[511:256]
              ), tb_parity(
                  out_msg.data[255:0]
              )}) begin
            fail("read data parity");
          end
        end else begin
          int n;
          n = wr_lines_pending[s].pop_front();
          for (int i = 0; i < n; i++) p |= poison_log[s].pop_front();
          if (c.opcode == OP_DMA_ERR) p = 1'b0;
          if (out_msg.has_data) fail("write completion carries data");
        end
        if (out_msg.poison != p) begin
          fail($sformatf(
               "stream %0d: poison %0b, expected %0b on %h", s, out_msg.poison, p, out_msg.opcode));
        end
      end
    end
  end

  // ==========================================================================
  // End of test
  // ==========================================================================

  initial begin
    wait (bursts_sent == Bursts);
    repeat (2000) @(negedge clk);
    for (int s = 0; s < NumStreams; s++) begin
      if (exp_req[s].size() != 0)
        fail($sformatf("stream %0d: %0d line requests missing", s, exp_req[s].size()));
      if (exp_cpl[s].size() != 0)
        fail($sformatf("stream %0d: %0d completions missing", s, exp_cpl[s].size()));
    end
    $display("bursts %0d, read lines %0d, write acks %0d, errors %0d, poisoned %0d, cycles %0d",
             Bursts, cpl_kind[0], cpl_kind[1], cpl_kind[2], poisoned, cycle);
    if (cpl_kind[0] == 0 || cpl_kind[1] == 0 || cpl_kind[2] == 0 || poisoned == 0) begin
      fail("a completion kind was never seen");
    end
    if (errors == 0) $display("TEST PASSED top_dma");
    else $display("TEST FAILED top_dma: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
