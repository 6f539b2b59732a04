// ============================================================================
// eyd_lost_lines_chk.sv : lost-line table assertions
// ============================================================================

module eyd_lost_lines_chk
  import eyd_pkg::*;
#(
    parameter int unsigned NumRecords = 16,
    parameter int unsigned IdW        = WbIdW,
    parameter int unsigned CountW     = 5
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ins_valid,
    input logic                 ins_ready,
    input logic [LineAddrW-1:0] ins_line,
    input logic [      IdW-1:0] ins_id,
    input logic                 done_valid,
    input logic                 done_ready,
    input logic [      IdW-1:0] done_id,
    input logic                 clear,
    input logic [   CountW-1:0] count,
    input logic [LineAddrW-1:0] line_q,
    input logic                 covered
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // insert and done handshakes
  a_ins_hold :
  assert property (ins_valid && !ins_ready |=> ins_valid);
  a_ins_stable :
  assert property (ins_valid && !ins_ready |=> $stable(ins_line) && $stable(ins_id));
  a_done_hold :
  assert property (done_valid && !done_ready |=> done_valid && $stable(done_id));
  a_count_bound :
  assert property (count <= CountW'(NumRecords));
  a_clear_idle :
  assert property (clear && ins_ready |=> count == '0);

  a_clear_insert :
  assert property (clear |=> count <= CountW'(1));

  // once done is raised the line is covered, also after a clear
  a_done_covers :
  assert property (done_valid |-> covered);

endmodule

bind eyd_lost_lines eyd_lost_lines_chk #(
    .NumRecords(NumRecords),
    .IdW       (IdW),
    .CountW    (CountW)
) u_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .ins_valid (ins_valid),
    .ins_ready (ins_ready),
    .ins_line  (ins_line),
    .ins_id    (ins_id),
    .done_valid(done_valid),
    .done_ready(done_ready),
    .done_id   (done_id),
    .clear     (clear),
    .count     (count),
    .line_q    (line_q),
    .covered   (covered)
);
