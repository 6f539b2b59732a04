// ============================================================================
// eyd_axi_fill_chk.sv : fill dispatch queue and RAM assertions
// ============================================================================

module eyd_axi_fill_chk
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue pushes and pops
    input logic done_q_push,
    input logic done_q_room,
    input logic done_q_pop,
    input logic done_q_valid,
    input logic op_q_push,
    input logic op_q_room,
    input logic redo_q_push,
    input logic redo_q_room,
    input logic buf_ev_f1,
    input logic buf_ev_pr,
    input logic pr_valid,
    input logic pr_par_bad,
    input logic [TrkW-1:0] pr_trk,
    input logic f0_go,

    // RAM ports
    input logic            meta_re,
    input logic [TrkW-1:0] meta_raddr,
    input logic            meta_we,
    input logic [TrkW-1:0] meta_waddr,
    input logic            fb_re,
    input logic [TrkW-1:0] fb_raddr,
    input logic            fb_we,
    input logic [TrkW-1:0] fb_waddr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Queues
  // ==========================================================================

  // The done queue holds one entry per tracker and leaves its ready output
  // open, like the op and redo queues, which dispatch keeps from filling. A
  // queue drops a push when full and ignores a pop when empty.
  a_done_q_room :
  assert property (done_q_push |-> done_q_room);
  a_done_q_pop :
  assert property (done_q_pop |-> done_q_valid);
  a_op_q_room :
  assert property (op_q_push |-> op_q_room);
  a_redo_q_room :
  assert property (redo_q_push |-> redo_q_room);
  // F0 waits in each pr cycle, so F1 never meets the late pipeline event
  a_buf_ev_one_source :
  assert property (!(buf_ev_f1 && buf_ev_pr));
  // a line that passed dispatch fails at the pipeline read
  c_fb_bad_pipeline_read :
  cover property (buf_ev_pr);

  // pipeline read event stage
  a_pr_ev_follows :
  assert property (pr_par_bad |=> buf_ev_pr);
  a_pr_ev_source :
  assert property (buf_ev_pr |-> $past(pr_par_bad));
  a_pr_ev_context :
  assert property (buf_ev_pr |-> $past(meta_re && (meta_raddr == pr_trk)));
  a_pr_meta_port :
  assert property (pr_valid |-> !f0_go);

  // ==========================================================================
  // RAM port rule
  // ==========================================================================

  // the macros return undefined data for a read of the row written in the
  // same cycle
  a_meta_read_not_written :
  assert property (meta_re && meta_we |-> meta_raddr != meta_waddr);
  a_fb_read_not_written :
  assert property (fb_re && fb_we |-> fb_raddr != fb_waddr);

endmodule

bind eyd_axi_fill eyd_axi_fill_chk u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .done_q_push (read_done),
    .done_q_room (u_done_q.in_ready),
    .done_q_pop  (done_pop),
    .done_q_valid(done_valid),
    .op_q_push   (u_op_q.in_valid),
    .op_q_room   (u_op_q.in_ready),
    .redo_q_push (u_redo_q.in_valid),
    .redo_q_room (u_redo_q.in_ready),
    .buf_ev_f1   (f1_par_bad),
    .buf_ev_pr   (pr_ev_valid),
    .pr_valid    (pr_valid),
    .pr_par_bad  (pr_par_bad),
    .pr_trk      (pr_trk),
    .f0_go       (f0_go),
    .meta_re     (meta_re),
    .meta_raddr  (meta_raddr),
    .meta_we     (rd_take),
    .meta_waddr  (rd_trk),
    .fb_re       (fb_re),
    .fb_raddr    (fb_raddr),
    .fb_we       (r_valid),
    .fb_waddr    (r_trk)
);
