// ============================================================================
// eyd_axi_read_chk.sv : read issue queue and line RAM assertions
// ============================================================================

module eyd_axi_read_chk
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // queue pushes and pops
    input logic ar_q_push,
    input logic ar_q_room,
    input logic ar_q_pop,
    input logic ar_q_valid,
    input logic ar_out_push,
    input logic ar_out_room,

    // line RAM ports
    input logic            line_re,
    input logic [TrkW-1:0] line_raddr,
    input logic            line_we,
    input logic [TrkW-1:0] line_waddr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The read queue holds one entry per tracker and leaves its ready output
  // open. A queue drops a push when full and ignores a pop when empty.
  a_ar_q_room :
  assert property (ar_q_push |-> ar_q_room);
  a_ar_q_pop :
  assert property (ar_q_pop |-> ar_q_valid);
  a_ar_out_room :
  assert property (ar_out_push |-> ar_out_room);

  // the macros return undefined data for a read of the row written in the
  // same cycle
  a_line_read_not_written :
  assert property (line_re && line_we |-> line_raddr != line_waddr);

endmodule

bind eyd_axi_read eyd_axi_read_chk u_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .ar_q_push  (rd_take),
    .ar_q_room  (u_ar_q.in_ready),
    .ar_q_pop   (arq_pop),
    .ar_q_valid (arq_valid),
    .ar_out_push(u_ar_out.in_valid),
    .ar_out_room(ar_in_ready),
    .line_re    (c0_take || ev_push),
    .line_raddr (ev_push ? ev_trk : cand_id),
    .line_we    (rd_take),
    .line_waddr (rd_trk)
);
