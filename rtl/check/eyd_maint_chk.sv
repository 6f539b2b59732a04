// ============================================================================
// eyd_maint_chk.sv : maintenance sequencer handshake invariants
// ============================================================================

module eyd_maint_chk
  import eyd_pkg::*;
#(
    parameter int unsigned RecallSlots = 4
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             op_valid,
    input logic                             op_ready,
    input op_t                              op_msg,
    input logic                             waiting,
    input logic                             op_done,
    input logic                             op_retry,
    input logic                             mnt_done,
    input logic                             cmd_active,
    input logic                             dir_valid,
    input logic                             sw_dir_valid,
    input logic [RecallSlots-1:0]           rq_valid,
    input logic [RecallSlots-1:0][SetW-1:0] rq_set
);

  // ==========================================================================
  // Op channel
  // ==========================================================================

  a_op_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    op_valid && !op_ready |=> op_valid && $stable(
      op_msg
  ));

  a_one_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) op_valid |-> !waiting);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) (op_done || op_retry) |-> waiting);

  a_result_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(op_done && op_retry));

  // ==========================================================================
  // Command and status
  // ==========================================================================

  a_done_active :
  assert property (@(posedge clk) disable iff (!rst_n) mnt_done |-> $past(cmd_active));

  a_sw_dir :
  assert property (@(posedge clk) disable iff (!rst_n) sw_dir_valid |-> dir_valid);

  // one queue slot per set
  always_comb begin
    for (int a = 0; a < RecallSlots; a++) begin
      for (int b = a + 1; b < RecallSlots; b++) begin
        if (rst_n && rq_valid[a] && rq_valid[b]) begin
          a_recall_unique : assert (rq_set[a] != rq_set[b]);
        end
      end
    end
  end

endmodule

bind eyd_maint eyd_maint_chk #(
    .RecallSlots(RecallSlots)
) u_maint_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .op_valid    (op_o.valid),
    .op_ready    (op_o.ready),
    .op_msg      (op_o.msg),
    .waiting     (state == ST_WAIT),
    .op_done     (op_done),
    .op_retry    (op_retry),
    .mnt_done    (mnt_done),
    .cmd_active  (cmd_active),
    .dir_valid   (dir_valid),
    .sw_dir_valid(sw_dir_valid),
    .rq_valid    (rq_valid),
    .rq_set      (rq_set)
);
