// ============================================================================
// eyd_fill_out_chk.sv : fill response slot assertions
// ============================================================================

module eyd_fill_out_chk
  import eyd_pkg::*;
#(
    parameter int unsigned Slots  = 4,
    parameter int unsigned CountW = 3,
    parameter int unsigned PtrW   = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              load_valid,
    input logic [CountW-1:0] free_slots,
    input logic [ Slots-1:0] occupied,
    input logic [ Slots-1:0] wr_done,
    input logic [  PtrW-1:0] rsp_ptr,
    input logic              rsp_valid,
    input logic              rsp_ready,
    input logic              dma_valid,
    input logic              dma_ready,
    input logic              done_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // slot ring
  a_load_room :
  assert property (load_valid |-> free_slots != '0);
  a_count :
  assert property (free_slots <= CountW'(Slots));
  a_done_complete :
  assert property (done_valid |-> occupied[rsp_ptr] && wr_done[rsp_ptr]);

  // no response leaves before its line is in the array
  a_rsp_after_write :
  assert property (rsp_valid || dma_valid |-> occupied[rsp_ptr] && wr_done[rsp_ptr]);

  // the tracker is freed exactly when its response is taken
  a_done_at_handshake :
  assert property (done_valid == ((rsp_valid && rsp_ready) || (dma_valid && dma_ready)));

endmodule

bind eyd_fill_out eyd_fill_out_chk #(
    .Slots (Slots),
    .CountW(CountW),
    .PtrW  (PtrW)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_valid(load_valid),
    .free_slots(free_slots),
    .occupied  (occupied),
    .wr_done   (wr_done),
    .rsp_ptr   (rsp_ptr),
    .rsp_valid (rsp_out.valid),
    .rsp_ready (rsp_out.ready),
    .dma_valid (dma_out.valid),
    .dma_ready (dma_out.ready),
    .done_valid(done_valid)
);
