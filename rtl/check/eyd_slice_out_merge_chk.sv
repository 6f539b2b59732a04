// ============================================================================
// eyd_slice_out_merge_chk.sv : output merge handshake assertions
// ============================================================================

module eyd_slice_out_merge_chk #(
    parameter type         T         = logic,
    parameter int unsigned WaitLimit = 8,
    parameter int unsigned WaitW     = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             pipe_valid,
    input logic             pipe_ready,
    input T                 pipe_msg,
    input logic             fill_valid,
    input logic             fill_ready,
    input T                 fill_msg,
    input logic             out_valid,
    input logic             out_ready,
    input T                 out_msg,
    input logic [WaitW-1:0] fill_wait
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ==========================================================================
  // Handshakes
  // ==========================================================================

  a_pipe_hold :
  assert property (pipe_valid && !pipe_ready |=> pipe_valid && $stable(pipe_msg));
  a_fill_hold :
  assert property (fill_valid && !fill_ready |=> fill_valid && $stable(fill_msg));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_msg));

  // ==========================================================================
  // Selection
  // ==========================================================================

  a_one_taken :
  assert property (!(pipe_ready && fill_ready));
  a_ready_follows_out :
  assert property ((pipe_ready || fill_ready) |-> out_ready);
  a_taken_offered :
  assert property ((pipe_valid && pipe_ready) || (fill_valid && fill_ready) |-> out_valid);
  a_wait_bound :
  assert property (fill_wait <= WaitW'(WaitLimit));

endmodule

bind eyd_slice_out_merge eyd_slice_out_merge_chk #(
    .T        (T),
    .WaitLimit(WaitLimit),
    .WaitW    (WaitW)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .pipe_valid(pipe_valid),
    .pipe_ready(pipe_ready),
    .pipe_msg  (pipe_msg),
    .fill_valid(fill_valid),
    .fill_ready(fill_ready),
    .fill_msg  (fill_msg),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .out_msg   (out_msg),
    .fill_wait (fill_wait)
);
