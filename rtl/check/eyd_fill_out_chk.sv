// ============================================================================
// eyd_fill_out_chk.sv : fill response slot assertions
// ============================================================================

module eyd_fill_out_chk
  import eyd_pkg::*;
#(
    parameter int unsigned Slots  = 4,
    parameter int unsigned CountW = 3
) (
    input logic              clk,
    input logic              rst_n,
    input logic              load_valid,
    input logic [CountW-1:0] free_slots,
    input logic [ Slots-1:0] occupied,
    input logic [ Slots-1:0] wr_done,
    input logic [ Slots-1:0] rsp_done,
    input logic              done_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_load_room :
  assert property (load_valid |-> free_slots != '0);
  a_count :
  assert property (free_slots <= CountW'(Slots));
  a_done_complete :
  assert property (done_valid |-> (occupied & wr_done & rsp_done) != '0);

endmodule

bind eyd_fill_out eyd_fill_out_chk #(
    .Slots (Slots),
    .CountW(CountW)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .load_valid(load_valid),
    .free_slots(free_slots),
    .occupied  (occupied),
    .wr_done   (wr_done),
    .rsp_done  (rsp_done),
    .done_valid(done_valid)
);
