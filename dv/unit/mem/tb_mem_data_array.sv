// ============================================================================
// tb_mem_data_array.sv : data array unit testbench
// ============================================================================

module tb_mem_data_array
  import eyd_pkg::*;
#(
    parameter int unsigned Sets = SetsLayout,
    parameter string       Name = "mem_data_array"
);

  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned Words = LineW / DataWordW;
  localparam longint Watchdog = 200_000;

  logic clk;
  logic rst_n;

  eyd_data_if data_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_data_array #(
      .Sets(Sets)
  ) dut (
      .clk  (clk),
      .rst_n(rst_n),
      .data (data_if)
  );

  // ==========================================================================
  // Clock, reset, watchdog
  // ==========================================================================

  initial clk = 1'b0;
  always #5 clk = !clk;

  longint cycles = 0;
  int     errors = 0;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > Watchdog) begin
      $display("TEST FAILED %s: watchdog at cycle %0d", Name, cycles);
      $fatal(1);
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR %s", cycles, msg);
    if (errors > 20) begin
      $display("TEST FAILED %s: too many errors", Name);
      $fatal(1);
    end
  endtask

  // ==========================================================================
  // Reference contents
  // ==========================================================================

  logic [LineW-1:0] ref_line[logic [SetIdxW+WayW-1:0]];

  function automatic logic [LineW-1:0] rand_line();
    logic [LineW-1:0] l;
    for (int i = 0; i < LineW / 32; i++) l[32*i+:32] = $urandom();
    return l;
  endfunction

  // ==========================================================================
  // Pipeline side, driven on the falling edge
  // ==========================================================================

  // Controls are taken a cycle ahead of the access and the write data in
  // the access cycle, so the data follows the controls by one clock.
  logic [LineW-1:0] wdata_next;
  logic             wpoison_next;

  always @(posedge clk) begin
    data_if.pipe_wdata   <= wdata_next;
    data_if.pipe_wpoison <= wpoison_next;
  end

  // stored line, checked and corrected as stage D2 does
  logic [    LineW-1:0] rd_line;
  logic                 rd_corrected;
  logic                 rd_double;
  logic [DataWordIdxW+DataCheckW-1:0] rd_syndrome;

  eyd_data_dec u_dec (
      .code     (data_if.rd_code),
      .line     (rd_line),
      .corrected(rd_corrected),
      .double   (rd_double),
      .syndrome (rd_syndrome)
  );

  task automatic pipe_idle();
    data_if.pipe_valid = 1'b0;
    data_if.pipe_read  = 1'b0;
    data_if.pipe_write = 1'b0;
    wpoison_next       = 1'b0;
  endtask

  task automatic pipe_write(logic [SetW-1:0] set, logic [WayW-1:0] way, logic [LineW-1:0] line,
                            logic poison = 1'b0);
    data_if.pipe_valid = 1'b1;
    data_if.pipe_write = 1'b1;
    data_if.pipe_set   = set;
    data_if.pipe_way   = way;
    wdata_next         = line;
    wpoison_next       = poison;
    @(negedge clk);
    pipe_idle();
    ref_line[{set[SetIdxW-1:0], way}] = poison ? '0 : line;
  endtask

  // read, result two cycles after the controls
  task automatic pipe_read(logic [SetW-1:0] set, logic [WayW-1:0] way,
                           output logic [LineW-1:0] line, output logic corrected,
                           output logic double, output logic [15:0] syndrome);
    data_if.pipe_valid = 1'b1;
    data_if.pipe_read  = 1'b1;
    data_if.pipe_write = 1'b0;
    data_if.pipe_set   = set;
    data_if.pipe_way   = way;
    @(negedge clk);
    pipe_idle();
    @(negedge clk);
    if (!data_if.rd_valid) fail("rd_valid missing");
    line      = rd_line;
    corrected = rd_corrected;
    double    = rd_double;
    syndrome  = 16'(rd_syndrome);
  endtask

  task automatic check_read(logic [SetW-1:0] set, logic [WayW-1:0] way);
    logic [LineW-1:0] line;
    logic c;
    logic d;
    logic [15:0] s;
    pipe_read(set, way, line, c, d, s);
    if (line !== ref_line[{set[SetIdxW-1:0], way}] || c || d) begin
      fail($sformatf(
           "read set %0d way %0d: data %s corrected %0d double %0d",
           set,
           way,
           line === ref_line[{set[SetIdxW-1:0], way}] ? "ok" : "bad",
           c,
           d
           ));
    end
  endtask

  // ==========================================================================
  // Fault injection into the RAM model
  // ==========================================================================

  // Flips one stored bit through a hierarchical reference into the bank
  // model, one cycle on so that a write just issued has landed.
  task automatic flip(logic [SetW-1:0] set, logic [WayW-1:0] way, int unsigned word,
                      int unsigned bit_idx);
    logic [SetIdxW+WayW-2:0] addr;
    int unsigned pos;
    @(negedge clk);
    addr = {set[SetIdxW-1:1], way};
    pos  = word * DataCodeW + bit_idx;
    if (set[0])
      dut.g_bank[1].u_ram.g_model.mem[addr][pos] = !dut.g_bank[1].u_ram.g_model.mem[addr][pos];
    else dut.g_bank[0].u_ram.g_model.mem[addr][pos] = !dut.g_bank[0].u_ram.g_model.mem[addr][pos];
  endtask

  // ==========================================================================
  // Fill side
  // ==========================================================================

  int fill_wait_max = 0;
  int fill_wait_last = 0;
  int fill_done_count = 0;
  bit fill_busy = 0;

  task automatic fill_write(logic [SetW-1:0] set, logic [WayW-1:0] way, logic [LineW-1:0] line);
    int waited;
    fill_busy          = 1;
    data_if.fill_valid = 1'b1;
    data_if.fill_set   = set;
    data_if.fill_way   = way;
    data_if.fill_data  = line;
    waited             = 0;
    forever begin
      @(posedge clk);
      if (data_if.fill_valid && data_if.fill_ready) break;
      waited++;
    end
    @(negedge clk);
    data_if.fill_valid = 1'b0;
    ref_line[{set[SetIdxW-1:0], way}] = line;
    if (waited > fill_wait_max) fill_wait_max = waited;
    fill_wait_last = waited;
    fill_done_count++;
    fill_busy = 0;
  endtask

  // ==========================================================================
  // Tests
  // ==========================================================================

  function automatic logic [SetW-1:0] rand_set();
    return SetW'($urandom_range(Sets - 1));
  endfunction

  task automatic t_random_rw();
    for (int i = 0; i < 2000; i++) begin
      logic [SetW-1:0] set;
      logic [WayW-1:0] way;
      set = SetW'($urandom_range(15));
      way = WayW'($urandom_range(3));
      if (!ref_line.exists({set[SetIdxW-1:0], way}) || $urandom_range(1) == 0) begin
        pipe_write(set, way, rand_line());
      end else begin
        check_read(set, way);
      end
    end
  endtask

  task automatic t_back_to_back();
    // write then read the same line in the next cycle, both banks
    for (int i = 0; i < 200; i++) begin
      logic [SetW-1:0] set;
      logic [WayW-1:0] way;
      set = rand_set();
      way = WayW'($urandom());
      pipe_write(set, way, rand_line());
      check_read(set, way);
    end
  endtask

  task automatic t_single();
    for (int i = 0; i < 300; i++) begin
      logic [SetW-1:0] set;
      logic [WayW-1:0] way;
      logic [LineW-1:0] line;
      logic c;
      logic d;
      logic [15:0] s;
      int unsigned word;
      set  = rand_set();
      way  = WayW'($urandom());
      word = $urandom_range(Words - 1);
      pipe_write(set, way, rand_line());
      flip(set, way, word, $urandom_range(DataCodeW - 1));
      pipe_read(set, way, line, c, d, s);
      if (line !== ref_line[{set[SetIdxW-1:0], way}]) fail("single error not corrected");
      if (!c || d) fail($sformatf("single error flags corrected %0d double %0d", c, d));
      if (s[10:8] != 3'(word) || s[7:0] == '0) fail($sformatf("syndrome %h for word %0d", s, word));
      pipe_write(set, way, rand_line());
    end
  endtask

  task automatic t_double();
    for (int i = 0; i < 300; i++) begin
      logic [SetW-1:0] set;
      logic [WayW-1:0] way;
      logic [LineW-1:0] line;
      logic c;
      logic d;
      logic [15:0] s;
      int unsigned word;
      int unsigned b0;
      int unsigned b1;
      set  = rand_set();
      way  = WayW'($urandom());
      word = $urandom_range(Words - 1);
      b0   = $urandom_range(DataCodeW - 1);
      do b1 = $urandom_range(DataCodeW - 1); while (b1 == b0);
      pipe_write(set, way, rand_line());
      flip(set, way, word, b0);
      flip(set, way, word, b1);
      pipe_read(set, way, line, c, d, s);
      if (!d || c) fail($sformatf("double error flags corrected %0d double %0d", c, d));
      if (s[10:8] != 3'(word)) fail($sformatf("syndrome %h for word %0d", s, word));
      // other words are untouched
      for (int w = 0; w < Words; w++) begin
        if (w != word && line[w*DataWordW+:DataWordW] !== ref_line[{set[SetIdxW-1:0], way}][w*DataWordW+:DataWordW]) begin
          fail("double error disturbed another word");
        end
      end
      // rewrite heals the line
      pipe_write(set, way, rand_line());
      check_read(set, way);
    end
  endtask

  task automatic t_mixed();
    logic [SetW-1:0] set;
    logic [LineW-1:0] line;
    logic c;
    logic d;
    logic [15:0] s;
    set = SetW'(7);
    pipe_write(set, 4'd9, rand_line());
    flip(set, 4'd9, 5, 3);
    flip(set, 4'd9, 5, 40);
    flip(set, 4'd9, 2, 70);
    pipe_read(set, 4'd9, line, c, d, s);
    if (!c || !d) fail("mixed errors not both flagged");
    if (s[10:8] != 3'd2) fail($sformatf("mixed syndrome %h should name word 2", s));
    if (line[2*DataWordW+:DataWordW] !== ref_line[{set[SetIdxW-1:0], 4'd9}][2*DataWordW+:DataWordW]) begin
      fail("mixed: word 2 not corrected");
    end
    pipe_write(set, 4'd9, rand_line());
  endtask

  task automatic t_poison();
    for (int i = 0; i < 20; i++) begin
      logic [SetW-1:0] set;
      logic [WayW-1:0] way;
      set = rand_set();
      way = WayW'($urandom());
      pipe_write(set, way, rand_line(), 1'b1);
      check_read(set, way);
      if (ref_line[{set[SetIdxW-1:0], way}] != '0) fail("poison pattern");
    end
  endtask

  // Directed starvation: the pipeline holds bank 0 until the flag rises.
  task automatic t_starve();
    int first_starved;
    first_starved = -1;
    fork
      fill_write(SetW'(2), 4'd3, rand_line());
      begin
        for (int i = 0; i < 40; i++) begin
          if (data_if.fill_starved) begin
            if (first_starved < 0) first_starved = i;
            pipe_idle();
          end else begin
            data_if.pipe_valid = 1'b1;
            data_if.pipe_read  = 1'b1;
            data_if.pipe_write = 1'b0;
            data_if.pipe_set   = SetW'(2 * $urandom_range(Sets / 2 - 1));
            data_if.pipe_way   = WayW'($urandom());
          end
          @(negedge clk);
          if (!fill_busy) break;
        end
        pipe_idle();
      end
    join
    if (first_starved != 16)
      fail($sformatf("fill_starved after %0d blocked cycles, expected 16", first_starved));
    check_read(SetW'(2), 4'd3);

    // other bank goes at once
    fork
      fill_write(SetW'(3), 4'd1, rand_line());
      begin
        data_if.pipe_valid = 1'b1;
        data_if.pipe_read  = 1'b1;
        data_if.pipe_write = 1'b0;
        data_if.pipe_set   = SetW'(4);
        data_if.pipe_way   = 4'd0;
        @(negedge clk);
        pipe_idle();
      end
    join
    if (fill_wait_last != 0) fail("fill to the free bank waited");
    check_read(SetW'(3), 4'd1);
  endtask

  // Random pipeline traffic at 80% with a fill stream. The pipeline acts
  // as the arbiter would and leaves a slot empty while fill_starved is high.
  task automatic t_random_fill();
    int n_fills;
    logic [SetW-1:0] fill_sets[$];
    logic [WayW-1:0] fill_ways[$];
    n_fills       = 400;
    fill_wait_max = 0;
    fork
      begin
        for (int i = 0; i < n_fills; i++) begin
          logic [SetW-1:0] set;
          logic [WayW-1:0] way;
          // fills never target a line the pipeline uses, as the busy way guarantees
          set = SetW'(128 + $urandom_range(Sets - 129));
          way = WayW'($urandom());
          fill_sets.push_back(set);
          fill_ways.push_back(way);
          fill_write(set, way, rand_line());
        end
      end
      begin
        while (fill_done_count < n_fills + 2) begin
          if (data_if.fill_starved || $urandom_range(99) >= 80) begin
            pipe_idle();
            @(negedge clk);
          end else if ($urandom_range(1) == 0) begin
            pipe_write(SetW'($urandom_range(127)), WayW'($urandom()), rand_line());
          end else begin
            logic [SetW-1:0] set;
            logic [WayW-1:0] way;
            set = SetW'($urandom_range(127));
            way = WayW'($urandom());
            if (ref_line.exists({set[SetIdxW-1:0], way})) check_read(set, way);
            else @(negedge clk);
          end
        end
      end
    join
    foreach (fill_sets[i]) check_read(fill_sets[i], fill_ways[i]);
    $display("random fill: %0d fills, longest wait %0d cycles", n_fills, fill_wait_max);
    if (fill_wait_max > 18) fail($sformatf("fill waited %0d cycles", fill_wait_max));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rst_n              = 1'b0;
    data_if.fill_valid = 1'b0;
    data_if.pipe_set   = '0;
    data_if.pipe_way   = '0;
    wdata_next         = '0;
    data_if.fill_set   = '0;
    data_if.fill_way   = '0;
    data_if.fill_data  = '0;
    pipe_idle();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    t_random_rw();
    t_back_to_back();
    t_single();
    t_double();
    t_mixed();
    t_poison();
    t_starve();
    t_random_fill();

    if (errors == 0) begin
      $display("TEST PASSED %s", Name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %0d errors", Name, errors);
      $fatal(1);
    end
  end

endmodule
