// ============================================================================
// eyd_wb_buf_chk.sv : writeback buffer assertions
// ============================================================================

module eyd_wb_buf_chk
  import eyd_pkg::*;
(
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         alloc_valid,
    input logic                                         alloc_avail,
    input logic       [       WbIdW-1:0]                alloc_id,
    input logic                                         data_valid,
    input logic       [       WbIdW-1:0]                data_id,
    input logic                                         data_hold,
    input logic                                         data_release,
    input logic                                         free_release,
    input logic                                         set_write,
    input logic       [       WbIdW-1:0]                set_id,
    input logic       [NumWbEntries-1:0]                valid,
    input logic       [NumWbEntries-1:0][LineAddrW-1:0] line,
    input logic                                         issue,
    input logic       [       WbIdW-1:0]                issue_id,
    input logic                                         free_valid,
    input logic                                         free_ok,
    input logic                                         free_lost,
    input logic                                         free_skip,
    input logic       [       WbIdW-1:0]                free_ok_id,
    input logic       [       WbIdW-1:0]                free_lost_id,
    input logic       [       WbIdW-1:0]                free_skip_id,
    input logic       [         WbIdW:0]                live_count,
    input logic                                         aw_valid,
    input logic                                         aw_ready,
    input logic       [       AddrW-1:0]                aw_addr,
    input logic                                         w_valid,
    input logic                                         w_ready,
    input logic       [    AxiDataW-1:0]                w_data,
    input logic                                         w_last,
    input logic                                         w_user,
    input logic                                         b_valid,
    input logic                                         b_ready,
    input logic       [             1:0]                b_resp,
    input logic                                         b_take,
    input logic       [   LineAddrW-1:0]                resp_line,
    input logic                                         err_valid,
    input logic                                         err_ready,
    input err_event_t                                   err_ev,
    // queue pushes and pops
    input logic                                         issue_q_push,
    input logic                                         issue_q_room,
    input logic                                         issue_q_pop,
    input logic                                         issue_q_valid,
    input logic                                         retry_q_push,
    input logic                                         retry_q_room,
    input logic                                         retry_q_pop,
    input logic                                         retry_q_valid,
    input logic                                         aw_q_push,
    input logic                                         aw_q_room,
    input logic                                         w_q_push,
    input logic                                         w_q_room,
    input logic                                         w_q_pop,
    input logic                                         w_q_valid,
    input logic                                         out_q_push,
    input logic                                         out_q_room,
    input logic                                         out_q_valid,
    input logic                                         b_q_valid,
    input logic                                         lost_q_push,
    input logic                                         lost_q_room,
    input logic                                         ev_q_push,
    input logic                                         ev_q_room,
    input logic                                         drop_held,
    input logic                                         ram_re,
    input logic       [       WbIdW-1:0]                ram_raddr,
    input logic                                         ram_we,
    input logic       [       WbIdW-1:0]                ram_waddr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // AXI write handshakes
  // ==========================================================================

  a_aw_hold :
  assert property (aw_valid && !aw_ready |=> aw_valid);
  a_aw_stable :
  assert property (aw_valid && !aw_ready |=> $stable(aw_addr));
  a_aw_aligned :
  assert property (aw_valid |-> aw_addr[LineOffW-1:0] == '0);
  a_w_hold :
  assert property (w_valid && !w_ready |=> w_valid);
  a_w_stable :
  assert property (w_valid && !w_ready |=> $stable(w_data) && $stable(w_last) && $stable(w_user));
  a_b_hold :
  assert property (b_valid && !b_ready |=> b_valid && $stable(b_resp));
  a_err_hold :
  assert property (err_valid && !err_ready |=> err_valid && $stable(err_ev));

  // two beats per burst, the poison flag the same on both
  logic beat;
  logic first_user;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat       <= 1'b0;
      first_user <= 1'b0;
    end else if (w_valid && w_ready) begin
      beat       <= !beat;
      first_user <= w_user;
    end
  end

  a_w_last :
  assert property (w_valid |-> w_last == beat);
  a_w_user_same :
  assert property (w_valid && beat |-> w_user == first_user);

  // ==========================================================================
  // Queues
  // ==========================================================================

  // Several queues leave their ready output open, because their depth covers
  // every entry or a slot is reserved before the push. The queues drop a push
  // when full and ignore a pop when empty.
  a_issue_q_room :
  assert property (issue_q_push |-> issue_q_room);
  a_issue_q_pop :
  assert property (issue_q_pop |-> issue_q_valid);
  a_retry_q_room :
  assert property (retry_q_push |-> retry_q_room);
  a_retry_q_pop :
  assert property (retry_q_pop |-> retry_q_valid);
  a_aw_q_room :
  assert property (aw_q_push |-> aw_q_room);
  a_w_q_room :
  assert property (w_q_push |-> w_q_room);
  a_w_q_pop :
  assert property (w_q_pop |-> w_q_valid);
  a_out_q_room :
  assert property (out_q_push |-> out_q_room);
  a_b_take_queued :
  assert property (b_take |-> out_q_valid && b_q_valid);
  a_lost_q_room :
  assert property (lost_q_push |-> lost_q_room);
  a_ev_q_room :
  assert property (ev_q_push |-> ev_q_room);
  // a held Inv-Set drop record leaves in the next cycle and is never lost
  a_drop_held_taken :
  assert property (drop_held |-> ev_q_push && ev_q_room);

  // ==========================================================================
  // RAM port rule
  // ==========================================================================

  // the macro returns undefined data for a read of the row written in the
  // same cycle
  a_ram_read_not_written :
  assert property (ram_re && ram_we |-> ram_raddr != ram_waddr);

  // ==========================================================================
  // Response order
  // ==========================================================================

  // Writes use one ID, so each response belongs to the oldest open address.
  // The buffer takes responses from its own port queue.
  localparam int unsigned QDepth = 64;
  localparam int unsigned QPtrW = $clog2(QDepth);

  logic [QDepth-1:0][LineAddrW-1:0] aw_q;
  logic [ QPtrW-1:0]                q_wr;
  logic [ QPtrW-1:0]                q_rd;
  logic [   QPtrW:0]                q_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_wr    <= '0;
      q_rd    <= '0;
      q_count <= '0;
    end else begin
      if (aw_valid && aw_ready) begin
        aw_q[q_wr] <= aw_addr[AddrW-1:LineOffW];
        q_wr       <= q_wr + 1'b1;
      end
      if (b_take) q_rd <= q_rd + 1'b1;
      q_count <= q_count + (QPtrW + 1)'(aw_valid && aw_ready) - (QPtrW + 1)'(b_take);
    end
  end

  a_b_has_aw :
  assert property (b_take |-> q_count != '0);
  a_b_in_order :
  assert property (b_take |-> resp_line == aw_q[q_rd]);
  a_open_bound :
  assert property (q_count <= (QPtrW + 1)'(NumWbEntries));

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic [NumWbEntries-1:0] has_data;
  logic [NumWbEntries-1:0] held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      has_data <= '0;
      held     <= '0;
    end else begin
      if (data_valid) begin
        has_data[data_id] <= 1'b1;
        held[data_id]     <= !data_release && data_hold;
      end
      if (set_write) begin
        has_data[set_id] <= 1'b1;
        held[set_id]     <= 1'b0;
      end
      if (free_ok) has_data[free_ok_id] <= 1'b0;
      if (free_lost) has_data[free_lost_id] <= 1'b0;
      if (free_skip) has_data[free_skip_id] <= 1'b0;
      if (free_release) has_data[data_id] <= 1'b0;
    end
  end

  a_alloc_avail :
  assert property (alloc_valid |-> alloc_avail);
  a_alloc_free_entry :
  assert property (alloc_avail |-> !valid[alloc_id]);
  a_data_allocated :
  assert property (data_valid && !data_release |-> valid[data_id] && !has_data[data_id]);
  a_release_held :
  assert property (data_valid && data_release |-> valid[data_id] && has_data[data_id]
                   && held[data_id]);
  a_free_release :
  assert property (free_release |-> data_valid && data_release);

  // Inv-Set data takes a free entry and an idle data port
  a_set_port_idle :
  assert property (set_write |-> !data_valid);
  a_set_free_entry :
  assert property (set_write |-> !valid[set_id]);
  a_set_alloc_apart :
  assert property (set_write && alloc_valid |-> alloc_id != set_id);
  a_held_not_issued :
  assert property (issue |-> !held[issue_id]);
  a_free_once :
  assert property ($onehot0({free_ok, free_lost, free_skip}));
  a_free_pulse :
  assert property (free_valid == (free_ok || free_lost || free_skip || free_release));
  a_free_skip_live :
  assert property (free_skip |-> valid[free_skip_id] && has_data[free_skip_id]);
  a_free_ok_live :
  assert property (free_ok |-> valid[free_ok_id] && has_data[free_ok_id]);
  a_free_lost_live :
  assert property (free_lost |-> valid[free_lost_id]);
  a_live_bound :
  assert property (live_count <= (WbIdW + 1)'(NumWbEntries));

  // ==========================================================================
  // Write order per line
  // ==========================================================================

  // No write, first or retry, may leave for an entry while a younger entry
  // of the same line has already issued its own.
  logic [NumWbEntries-1:0][31:0] age;
  logic [NumWbEntries-1:0]       issued;
  logic [            31:0]       alloc_count;
  logic                          overtaken;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued      <= '0;
      alloc_count <= '0;
    end else begin
      if (issue) issued[issue_id] <= 1'b1;
      if (alloc_valid && alloc_avail) begin
        age[alloc_id]    <= alloc_count;
        issued[alloc_id] <= 1'b0;
      end
      if (set_write) begin
        age[set_id]    <= alloc_count + 32'(alloc_valid && alloc_avail);
        issued[set_id] <= 1'b0;
      end
      alloc_count <= alloc_count + 32'(alloc_valid && alloc_avail) + 32'(set_write);
    end
  end

  always_comb begin
    overtaken = 1'b0;
    for (int e = 0; e < NumWbEntries; e++) begin
      if (valid[e] && issued[e] && (line[e] == line[issue_id]) && (age[e] > age[issue_id]))
        overtaken = 1'b1;
    end
  end

  a_line_order :
  assert property (issue |-> !overtaken);

endmodule

bind eyd_wb_buf eyd_wb_buf_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .alloc_valid  (wb.alloc_valid),
    .alloc_avail  (wb.alloc_avail),
    .alloc_id     (wb.alloc_id),
    .data_valid   (wb.data_valid),
    .data_id      (wb.data_id),
    .data_hold    (wb.data_hold),
    .data_release (wb.data_release),
    .free_release (free_release),
    .set_write    (set_write),
    .set_id       (set_id),
    .valid        (valid),
    .line         (line),
    .issue        (ram_re),
    .issue_id     (pick_id),
    .free_valid   (wb.free_valid),
    .free_ok      (free_ok),
    .free_lost    (free_lost),
    .free_skip    (free_skip),
    .free_ok_id   (free_ok_id),
    .free_lost_id (free_lost_id),
    .free_skip_id (free_skip_id),
    .live_count   (live_count),
    .aw_valid     (wb.aw_valid),
    .aw_ready     (wb.aw_ready),
    .aw_addr      (wb.aw_addr),
    .w_valid      (wb.w_valid),
    .w_ready      (wb.w_ready),
    .w_data       (wb.w_data),
    .w_last       (wb.w_last),
    .w_user       (wb.w_user),
    .b_valid      (wb.b_valid),
    .b_ready      (wb.b_ready),
    .b_resp       (wb.b_resp),
    .b_take       (b_take),
    .resp_line    (line[out_id]),
    .err_valid    (err.valid),
    .err_ready    (err.ready),
    .err_ev       (err.ev),
    .issue_q_push (u_issue_q.in_valid),
    .issue_q_room (u_issue_q.in_ready),
    .issue_q_pop  (issue_pop),
    .issue_q_valid(issue_valid),
    .retry_q_push (retry_set),
    .retry_q_room (retry_in_ready),
    .retry_q_pop  (retry_pop),
    .retry_q_valid(retry_valid),
    .aw_q_push    (ram_re),
    .aw_q_room    (aw_in_ready),
    .w_q_push     (rd_pending),
    .w_q_room     (u_w_q.in_ready),
    .w_q_pop      (wq_pop),
    .w_q_valid    (wq_valid),
    .out_q_push   (u_out_q.in_valid),
    .out_q_room   (u_out_q.in_ready),
    .out_q_valid  (out_valid),
    .b_q_valid    (b_valid),
    .lost_q_push  (lost_push),
    .lost_q_room  (lost_q_ready),
    .ev_q_push    (ev_push),
    .ev_q_room    (ev_in_ready),
    .drop_held    (drop_held_q),
    .ram_re       (ram_re),
    .ram_raddr    (ram_raddr),
    .ram_we       (data_write || set_write),
    .ram_waddr    (set_write ? set_id : wb.data_id)
);
