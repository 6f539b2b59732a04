// ============================================================================
// eyd_wb_buf.sv : writeback buffer and AXI write issue
// ============================================================================

// No FIFO count is used. The ready outputs of the issue and response order
// queues stay open because they hold every entry, and that of the write data
// queue because its slot is reserved at the RAM read.
/* verilator lint_off PINCONNECTEMPTY */
module eyd_wb_buf
  import eyd_pkg::*;
#(
    parameter logic [SliceW-1:0] SliceId = '0
) (
    input  logic                           clk,
    input  logic                           rst_n,
           eyd_wb_if.wb                    wb,
           eyd_err_if.src                  err,
    input  logic                           lost_clear,
    output logic          [       WbIdW:0] live_count,
    output logic          [LostCountW-1:0] lost_count
);

  localparam int unsigned Entries = NumWbEntries;
  localparam int unsigned EvDepth = 4;
  localparam int unsigned LostDepth = 4;
  localparam int unsigned RespDepth = 2;
  localparam int unsigned RespW = 2;
  localparam logic [RespW-1:0] RespSlvErr = 2'b10;
  localparam logic [RespW-1:0] RespDecErr = 2'b11;
  localparam int unsigned SyndFullBit = 4;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic [Entries-1:0]                valid;
  logic [Entries-1:0]                retried;
  logic [Entries-1:0]                poison;
  logic [Entries-1:0]                stale;
  logic [Entries-1:0]                held_dirty;
  logic [Entries-1:0][LineAddrW-1:0] line;

  logic                              alloc_take;
  logic                              data_take;
  logic                              data_write;
  logic                              release_write;
  logic                              enqueue;
  logic                              free_release;
  logic                              free_ok;
  logic                              free_lost;
  logic                              free_skip;
  logic [  WbIdW-1:0]                free_ok_id;
  logic [  WbIdW-1:0]                free_lost_id;
  logic [  WbIdW-1:0]                free_skip_id;
  logic                              retry_set;
  logic [  WbIdW-1:0]                retry_id;
  logic                              set_write;
  logic [  WbIdW-1:0]                set_id;

  // The next free entry is chosen a cycle ahead from the next valid vector,
  // so alloc_avail and alloc_id leave flops for the pipeline's stage P.
  // Stage P decides alloc_valid, reserve_valid and unreserve_valid late in
  // the cycle, so the scans and compares below are made for each of their
  // outcomes and the results are picked by them at the end.
  typedef struct packed {
    logic [WbIdW-1:0] lowest;
    logic [WbIdW-1:0] highest;
    logic [WbIdW:0]   count;
  } free_scan_t;

  function automatic free_scan_t scan_free(logic [Entries-1:0] used);
    free_scan_t scan;
    scan = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (!used[e]) scan.lowest = WbIdW'(e);
    end
    for (int e = 0; e < Entries; e++) begin
      if (!used[e]) scan.highest = WbIdW'(e);
      scan.count += (WbIdW + 1)'(!used[e]);
    end
    return scan;
  endfunction

  logic       [Entries-1:0] valid_next;
  logic       [Entries-1:0] set_mask;
  logic       [Entries-1:0] clear_mask;
  logic       [Entries-1:0] valid_kept;
  logic       [Entries-1:0] valid_taken;
  free_scan_t               scan_kept;
  free_scan_t               scan_taken;
  logic                     avail_next;
  logic                     recall_next;
  logic       [  WbIdW-1:0] id_next;
  logic       [  WbIdW-1:0] set_id_next;

  assign alloc_take    = wb.alloc_valid && wb.alloc_avail;
  assign data_take     = wb.data_valid;

  // A release that keeps the held copy writes it only when it is dirty or
  // newly poisoned, and frees the entry otherwise.
  assign data_write    = data_take && !(wb.data_release && wb.data_keep);
  assign release_write = !wb.data_keep || held_dirty[wb.data_id] || wb.data_poison;
  assign enqueue       = data_take && (wb.data_release ? release_write : !wb.data_hold);
  assign free_release  = data_take && wb.data_release && !release_write;

  // Entry numbers are decoded once here and shared by the entry state, the
  // age matrix and the line store.
  logic [Entries-1:0] alloc_at;
  logic [Entries-1:0] data_at;
  logic [Entries-1:0] set_at;
  logic [Entries-1:0] resp_at;
  logic [Entries-1:0] alloc_sel;
  logic [Entries-1:0] set_sel;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      alloc_at[e] = (wb.alloc_id == WbIdW'(e));
      data_at[e]  = (wb.data_id == WbIdW'(e));
      set_at[e]   = (set_id == WbIdW'(e));
      resp_at[e]  = (free_ok_id == WbIdW'(e));
    end
  end

  assign alloc_sel = alloc_take ? alloc_at : '0;
  assign set_sel   = set_write ? set_at : '0;

  // entries set before any is freed
  always_comb begin
    set_mask   = set_sel;
    clear_mask = '0;
    for (int e = 0; e < Entries; e++) begin
      clear_mask[e] = (free_ok && resp_at[e]) || (free_lost && (free_lost_id == WbIdW'(e)))
                      || (free_skip && (free_skip_id == WbIdW'(e))) || (free_release && data_at[e]);
      valid_kept[e] = (valid[e] || set_mask[e]) && !clear_mask[e];
      valid_taken[e] = alloc_at[e] ? !clear_mask[e] : valid_kept[e];
    end
  end

  assign valid_next  = alloc_take ? valid_taken : valid_kept;

  // The pipeline takes the lowest free entry and Inv-Set data the highest.
  // Entries claimed by a set recall are kept free, so both picks differ
  // whenever both are used in one cycle.
  assign scan_kept   = scan_free(valid_kept);
  assign scan_taken  = scan_free(valid_taken);
  assign id_next     = alloc_take ? scan_taken.lowest : scan_kept.lowest;
  assign set_id_next = alloc_take ? scan_taken.highest : scan_kept.highest;

  // ==========================================================================
  // Set recall reservation
  // ==========================================================================

  localparam int unsigned ResW = $clog2(NumWays + 1);

  logic [     ResW-1:0] reserved;
  logic [     ResW-1:0] reserved_held;
  logic [     ResW-1:0] reserved_next;
  logic                 set_accept;
  logic                 set_q_valid;
  logic                 set_q_valid_next;
  logic                 set_q_poison;
  logic [LineAddrW-1:0] set_q_line;
  logic [    LineW-1:0] set_q_data;
  logic [      WbIdW:0] claimed_held;
  logic [      WbIdW:0] claimed_reserve;
  logic [      WbIdW:0] claimed_unreserve;
  logic [          1:0] avail_held;
  logic [          1:0] avail_reserve;
  logic [          1:0] avail_unreserve;
  logic [          1:0] recall_held;
  logic [          1:0] recall_unreserve;

  // A recall gets back at most one line per way from conforming agents.
  // Inv-Set data beyond its reservation is dropped.
  assign set_accept    = wb.set_valid && (reserved != '0);
  assign reserved_held = set_accept ? reserved - 1'b1 : reserved;

  always_comb begin
    reserved_next = reserved_held;
    if (wb.reserve_valid) reserved_next = ResW'(NumWays);
    else if (wb.unreserve_valid) reserved_next = '0;
  end

  // The staged line is written in the next cycle, in which the pipeline is
  // held so that the data port stays idle.
  assign set_q_valid_next  = set_accept;
  assign set_write         = set_q_valid;
  assign claimed_held      = (WbIdW + 1)'(reserved_held) + (WbIdW + 1)'(set_q_valid_next);
  assign claimed_reserve   = (WbIdW + 1)'(NumWays) + (WbIdW + 1)'(set_q_valid_next);
  assign claimed_unreserve = (WbIdW + 1)'(set_q_valid_next);

  // index 1: the pipeline takes an entry in this cycle
  always_comb begin
    for (int t = 0; t < 2; t++) begin
      logic [WbIdW:0] free;
      logic           recall_room;
      free                = (t == 1) ? scan_taken.count : scan_kept.count;
      recall_room         = !set_q_valid_next && (free >= (WbIdW + 1)'(NumWays));
      avail_held[t]       = free > claimed_held;
      avail_reserve[t]    = free > claimed_reserve;
      avail_unreserve[t]  = free > claimed_unreserve;
      recall_held[t]      = (reserved_held == '0) && recall_room;
      recall_unreserve[t] = recall_room;
    end
  end

  always_comb begin
    if (wb.reserve_valid) begin
      avail_next  = avail_reserve[alloc_take];
      recall_next = 1'b0;
    end else if (wb.unreserve_valid) begin
      avail_next  = avail_unreserve[alloc_take];
      recall_next = recall_unreserve[alloc_take];
    end else begin
      avail_next  = avail_held[alloc_take];
      recall_next = recall_held[alloc_take];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved    <= '0;
      set_q_valid <= 1'b0;
    end else begin
      reserved    <= reserved_next;
      set_q_valid <= set_q_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    if (set_accept) begin
      set_q_line   <= wb.set_line;
      set_q_data   <= wb.set_data;
      set_q_poison <= wb.set_poison;
    end
  end

  assign wb.set_stall = set_q_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb.alloc_avail  <= 1'b0;
      wb.alloc_id     <= '0;
      wb.recall_avail <= 1'b0;
      set_id          <= '0;
    end else begin
      wb.alloc_avail  <= avail_next;
      wb.alloc_id     <= id_next;
      wb.recall_avail <= recall_next;
      set_id          <= set_id_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid      <= '0;
      retried    <= '0;
      poison     <= '0;
      held_dirty <= '0;
    end else begin
      valid <= valid_next;
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel[e]) retried[e] <= 1'b0;
        if (set_sel[e]) begin
          retried[e]    <= 1'b0;
          poison[e]     <= set_q_poison;
          held_dirty[e] <= 1'b0;
        end
        if (data_write && data_at[e]) poison[e] <= wb.data_poison;
        else if (data_take && data_at[e]) poison[e] <= poison[e] || wb.data_poison;
        if (data_take && data_at[e]) held_dirty[e] <= !wb.data_release && wb.data_dirty;
        if (retry_set && resp_at[e]) begin
          retried[e] <= 1'b1;
          poison[e]  <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (alloc_sel[e]) line[e] <= wb.alloc_line;
      if (set_sel[e]) line[e] <= set_q_line;
    end
  end

  // Allocation order of every pair of entries (i < j: bit set when i is the
  // older). An entry takes the youngest place when it is allocated, and Inv-Set
  // data allocated beside a pipeline entry counts as the younger of the two.
  localparam int unsigned AgeBits = Entries * (Entries - 1) / 2;

  function automatic int unsigned age_bit(int unsigned older_id, int unsigned younger_id);
    return older_id * Entries - (older_id * (older_id + 1)) / 2 + (younger_id - older_id - 1);
  endfunction

  logic [AgeBits-1:0] age;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        for (int j = i + 1; j < Entries; j++) begin
          if (alloc_sel[j]) age[age_bit(i, j)] <= 1'b1;
          if (alloc_sel[i]) age[age_bit(i, j)] <= 1'b0;
          if (set_sel[j]) age[age_bit(i, j)] <= 1'b1;
          if (set_sel[i]) age[age_bit(i, j)] <= 1'b0;
        end
      end
    end
  end

  // Once an entry is sure to be written, every older entry of its line goes
  // stale, and a stale entry is freed without a write when it is picked.
  // Neither the first write nor the poisoned retry of an older entry can then
  // land after the newer data, whatever order the data arrived in. The
  // compare runs a cycle after the queueing, against the stored line. An
  // older entry picked in that cycle is still written first, because the
  // newer one leaves the issue queue no earlier. A held entry is sure only at
  // a release that writes, so one freed at its release leaves the older
  // entries to be written.
  logic                 enqueue_q;
  logic [    WbIdW-1:0] enqueue_id_q;
  logic [  Entries-1:0] enqueue_older;
  logic [LineAddrW-1:0] enqueue_line;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enqueue_q    <= 1'b0;
      enqueue_id_q <= '0;
    end else begin
      enqueue_q    <= enqueue || set_write;
      enqueue_id_q <= set_write ? set_id : wb.data_id;
    end
  end

  // the queued entry is decoded once, and each row of the matrix is an AND-OR
  logic [Entries-1:0] enqueue_at;

  always_comb begin
    for (int n = 0; n < Entries; n++) enqueue_at[n] = (enqueue_id_q == WbIdW'(n));
    enqueue_older = '0;
    for (int e = 0; e < Entries; e++) begin
      for (int n = 0; n < Entries; n++) begin
        if (e < n) enqueue_older[e] = enqueue_older[e] || (enqueue_at[n] && age[age_bit(e, n)]);
        else if (e > n)
          enqueue_older[e] = enqueue_older[e] || (enqueue_at[n] && !age[age_bit(n, e)]);
      end
    end
  end

  assign enqueue_line = line[enqueue_id_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stale <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (enqueue_q && valid[e] && enqueue_older[e] && (line[e] == enqueue_line))
          stale[e] <= 1'b1;
      end
      for (int e = 0; e < Entries; e++) begin
        if (alloc_sel[e] || set_sel[e]) stale[e] <= 1'b0;
      end
    end
  end

  // live entries from the free count of the next valid vector, no third count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_count <= '0;
    end else begin
      live_count <= (WbIdW + 1)'(Entries) - (alloc_take ? scan_taken.count : scan_kept.count);
    end
  end

  assign wb.any_pending = (valid != '0) || set_q_valid;
  assign wb.free_valid  = free_ok || free_lost || free_skip || free_release;

  // same-line check for memory reads
  always_comb begin
    wb.check_hit = set_q_valid && (set_q_line == wb.check_line);
    for (int e = 0; e < Entries; e++) begin
      if (valid[e] && (line[e] == wb.check_line)) wb.check_hit = 1'b1;
    end
  end

  // ==========================================================================
  // Line storage
  // ==========================================================================

  logic             ram_re;
  logic [WbIdW-1:0] ram_raddr;
  logic [LineW-1:0] ram_rdata;

  eyd_ram_1r1w #(
      .Width(LineW),
      .Depth(Entries)
  ) u_ram (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (data_write || set_write),
      .waddr(set_write ? set_id : wb.data_id),
      .wdata(set_write ? set_q_data : wb.data)
  );

  // ==========================================================================
  // Issue queues
  // ==========================================================================

  // Entries queue for issue when their data lands, held entries when they
  // are released. A write answered with an error goes to the retry queue,
  // which is served first.
  logic             issue_valid;
  logic             issue_pop;
  logic [WbIdW-1:0] issue_id;
  logic             retry_valid;
  logic             retry_pop;
  logic [WbIdW-1:0] retry_head;
  logic             retry_in_ready;

  eyd_fifo #(
      .Width(WbIdW),
      .Depth(Entries)
  ) u_issue_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (enqueue || set_write),
      .in_ready (),
      .in_data  (set_write ? set_id : wb.data_id),
      .out_valid(issue_valid),
      .out_ready(issue_pop),
      .out_data (issue_id),
      .count    ()
  );

  eyd_fifo #(
      .Width(WbIdW),
      .Depth(Entries)
  ) u_retry_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (retry_set),
      .in_ready (retry_in_ready),
      .in_data  (retry_id),
      .out_valid(retry_valid),
      .out_ready(retry_pop),
      .out_data (retry_head),
      .count    ()
  );

  // ==========================================================================
  // Read and stage
  // ==========================================================================

  // The RAM read takes a cycle, so a line slot is reserved when the read is
  // issued. Two line slots keep the W channel busy back to back.
  typedef struct packed {
    logic             poison;
    logic [LineW-1:0] data;
  } wline_t;

  localparam int unsigned WDepth = 2;
  localparam int unsigned WCountW = $clog2(WDepth + 1);

  logic               rd_pending;
  logic [  WbIdW-1:0] rd_id;
  logic               pick_valid;
  logic [  WbIdW-1:0] pick_id;
  logic [WCountW-1:0] wq_count;
  logic               aw_in_ready;
  logic               slot_free;
  logic               pick_stale;
  logic               skip_ready;

  assign pick_valid   = retry_valid || issue_valid;
  assign pick_id      = retry_valid ? retry_head : issue_id;
  assign pick_stale   = stale[pick_id];
  assign slot_free    = (32'(wq_count) + 32'(rd_pending)) < WDepth;
  assign ram_re       = pick_valid && !pick_stale && slot_free && aw_in_ready;
  assign ram_raddr    = pick_id;
  assign free_skip    = pick_valid && pick_stale && skip_ready;
  assign free_skip_id = pick_id;
  assign retry_pop    = (ram_re || free_skip) && retry_valid;
  assign issue_pop    = (ram_re || free_skip) && !retry_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_pending <= 1'b0;
      rd_id      <= '0;
    end else begin
      rd_pending <= ram_re;
      if (ram_re) rd_id <= pick_id;
    end
  end

  // write address queue, pushed with the read
  typedef struct packed {
    logic [WbIdW-1:0]     id;
    logic [LineAddrW-1:0] line;
  } aw_t;

  aw_t  aw_in;
  aw_t  aw_head;
  logic aw_valid;

  assign aw_in.id   = pick_id;
  assign aw_in.line = line[pick_id];

  eyd_fifo #(
      .Width($bits(aw_t)),
      .Depth(WDepth)
  ) u_aw_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ram_re),
      .in_ready (aw_in_ready),
      .in_data  (aw_in),
      .out_valid(aw_valid),
      .out_ready(wb.aw_ready),
      .out_data (aw_head),
      .count    ()
  );

  assign wb.aw_valid = aw_valid;
  assign wb.aw_addr  = {aw_head.line, {LineOffW{1'b0}}};

  // write data queue, one line per entry
  wline_t wq_in;
  wline_t wq_head;
  logic   wq_valid;
  logic   wq_pop;
  logic   beat;

  assign wq_in.poison = poison[rd_id];
  assign wq_in.data   = ram_rdata;

  eyd_fifo #(
      .Width($bits(wline_t)),
      .Depth(WDepth)
  ) u_w_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_pending),
      .in_ready (),
      .in_data  (wq_in),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  assign wb.w_valid = wq_valid;
  assign wb.w_data  = beat ? wq_head.data[LineW-1-:AxiDataW] : wq_head.data[AxiDataW-1:0];
  assign wb.w_last  = beat;
  assign wb.w_user  = wq_head.poison;
  assign wq_pop     = wq_valid && wb.w_ready && beat;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat <= 1'b0;
    end else if (wb.w_valid && wb.w_ready) begin
      beat <= !beat;
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================

  // Writes share one AXI ID, so responses return in address issue order.
  logic             out_valid;
  logic [WbIdW-1:0] out_id;
  logic             b_take;
  logic             b_error;
  logic             lost_ins_ready;
  logic             lost_q_ready;

  eyd_fifo #(
      .Width(WbIdW),
      .Depth(Entries)
  ) u_out_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb.aw_valid && wb.aw_ready),
      .in_ready (),
      .in_data  (aw_head.id),
      .out_valid(out_valid),
      .out_ready(b_take),
      .out_data (out_id),
      .count    ()
  );

  logic             ev_in_ready;
  logic             ev_room;
  logic             drop_held_q;

  // Responses are registered at the port in a two-entry queue, which is
  // closed until the first cycle out of reset.
  logic             running;
  logic             b_in_ready;
  logic             b_valid;
  logic [RespW-1:0] b_resp;

  always_ff @(posedge clk) begin
    if (!rst_n) running <= 1'b0;
    else running <= 1'b1;
  end

  eyd_fifo #(
      .Width(RespW),
      .Depth(RespDepth)
  ) u_b_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wb.b_valid && running),
      .in_ready (b_in_ready),
      .in_data  (wb.b_resp),
      .out_valid(b_valid),
      .out_ready(b_take),
      .out_data (b_resp),
      .count    ()
  );

  assign wb.b_ready = b_in_ready && running;
  assign b_error    = (b_resp == RespSlvErr) || (b_resp == RespDecErr);

  // Every response waits for room in the retry, lost and event queues,
  // because an error response may need any of them. An error response also
  // waits while an Inv-Set drop record is held.
  assign ev_room    = ev_in_ready && !(drop_held_q && b_error);
  assign b_take     = b_valid && out_valid && lost_q_ready && ev_room && retry_in_ready;

  assign free_ok    = b_take && !b_error;
  assign free_ok_id = out_id;
  assign retry_set  = b_take && b_error && !retried[out_id];
  assign retry_id   = out_id;

  logic lost_push;

  assign lost_push = b_take && b_error && retried[out_id];

  // ==========================================================================
  // Lost lines
  // ==========================================================================

  // An entry whose retry failed stays valid, and keeps holding off reads of
  // its line, until its lost-line record is in place.
  logic             lost_valid;
  logic [WbIdW-1:0] lost_id;
  logic             lost_done_valid;
  logic             lost_done_ready;
  logic [WbIdW-1:0] lost_done_id;

  eyd_fifo #(
      .Width(WbIdW),
      .Depth(LostDepth)
  ) u_lost_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (lost_push),
      .in_ready (lost_q_ready),
      .in_data  (out_id),
      .out_valid(lost_valid),
      .out_ready(lost_ins_ready),
      .out_data (lost_id),
      .count    ()
  );

  eyd_lost_lines #(
      .NumRecords(LostRecords),
      .IdW       (WbIdW)
  ) u_lost (
      .clk       (clk),
      .rst_n     (rst_n),
      .ins_valid (lost_valid),
      .ins_ready (lost_ins_ready),
      .ins_line  (line[lost_id]),
      .ins_id    (lost_id),
      .done_valid(lost_done_valid),
      .done_ready(lost_done_ready),
      .done_id   (lost_done_id),
      .check_line(wb.check_line),
      .check_hit (wb.check_lost),
      .clear     (lost_clear),
      .count     (lost_count)
  );

  // one free per cycle, in the order response, lost record, stale skip
  assign lost_done_ready = !free_ok;
  assign free_lost       = lost_done_valid && lost_done_ready;
  assign free_lost_id    = lost_done_id;
  assign skip_ready      = !free_ok && !lost_done_valid;

  // ==========================================================================
  // Error events
  // ==========================================================================

  // A write error goes first. The record of Inv-Set data dropped in the
  // same cycle, behind a held record or while the queue is full is held,
  // and goes in the next cycle, in which no error response is taken.
  err_event_t ev_in;
  err_event_t write_ev;
  err_event_t drop_ev;
  err_event_t drop_held_ev;
  logic       write_err;
  logic       lost_full;
  logic       ev_push;
  logic       set_drop;

  assign set_drop  = wb.set_valid && !set_accept;
  assign write_err = b_take && b_error;

  // The table count is taken with the failed retry's response, before its
  // line is inserted. Inserts still queued in u_lost_q are not counted, so
  // a full table does not tell whether this line merged.
  assign lost_full = retried[out_id] && (lost_count == LostCountW'(LostRecords));

  always_comb begin
    write_ev              = '0;
    write_ev.cls          = retried[out_id] ? ERR_AXI_WRITE_LOST : ERR_AXI_WRITE;
    write_ev.source       = SourceNone;
    write_ev.source_valid = 1'b0;
    write_ev.slice        = SliceId;
    write_ev.slice_valid  = 1'b1;
    write_ev.addr         = {line[out_id], {LineOffW{1'b0}}};
    write_ev.syndrome     = SyndromeW'({lost_full, {(SyndFullBit - RespW) {1'b0}}, b_resp});

    drop_ev               = '0;
    drop_ev.cls           = ERR_UNEXPECTED;
    drop_ev.source        = wb.set_source;
    drop_ev.source_valid  = 1'b1;
    drop_ev.slice         = SliceId;
    drop_ev.slice_valid   = 1'b1;
    drop_ev.addr          = {wb.set_line, {LineOffW{1'b0}}};
    drop_ev.syndrome      = SyndromeW'(OP_INV_SET_DATA);

    if (write_err) ev_in = write_ev;
    else if (drop_held_q) ev_in = drop_held_ev;
    else ev_in = drop_ev;
  end

  assign ev_push = ev_in_ready && (write_err || drop_held_q || set_drop);

  always_ff @(posedge clk) begin
    if (!rst_n) drop_held_q <= 1'b0;
    else drop_held_q <= set_drop && (write_err || drop_held_q || !ev_in_ready);
  end

  always_ff @(posedge clk) begin
    if (set_drop) drop_held_ev <= drop_ev;
  end

  eyd_fifo #(
      .Width($bits(err_event_t)),
      .Depth(EvDepth)
  ) u_ev_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ev_push),
      .in_ready (ev_in_ready),
      .in_data  (ev_in),
      .out_valid(err.valid),
      .out_ready(err.ready),
      .out_data (err.ev),
      .count    ()
  );

endmodule
/* verilator lint_on PINCONNECTEMPTY */
