// ============================================================================
// eyd_xbar_chk.sv : crossbar routing and handshake checks
// ============================================================================

module eyd_xbar_chk
  import eyd_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [  NumAgents-1:0] req_valid,
    input logic      [  NumAgents-1:0] req_ready,
    input logic      [  NumAgents-1:0] rsp_valid,
    input logic      [  NumAgents-1:0] rsp_ready,
    input logic      [NumDmaPorts-1:0] dma_valid,
    input logic      [NumDmaPorts-1:0] dma_ready,
    input logic      [  NumSlices-1:0] slice_req_valid,
    input logic      [  NumSlices-1:0] slice_req_ready,
    input msg_t                        slice_req_msg  [NumSlices],
    input logic      [  NumSlices-1:0] slice_req_dup,
    input logic      [  NumSlices-1:0] slice_rsp_valid,
    input msg_t                        slice_rsp_msg  [NumSlices],
    input logic      [  NumSlices-1:0] slice_dma_valid,
    input logic      [  NumSlices-1:0] slice_dma_ready,
    input dma_line_t                   slice_dma_msg  [NumSlices]
);

  a_req_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (req_ready & ~req_valid) == '0);
  a_rsp_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (rsp_ready & ~rsp_valid) == '0);
  a_dma_grant :
  assert property (@(posedge clk) disable iff (!rst_n) (dma_ready & ~dma_valid) == '0);

  // packed copies, because $stable does not take an unpacked element
  logic [NumSlices-1:0][     $bits(msg_t)-1:0] req_flat;
  logic [NumSlices-1:0][$bits(dma_line_t)-1:0] dma_flat;
  always_comb begin
    for (int s = 0; s < NumSlices; s++) begin
      req_flat[s] = slice_req_msg[s];
      dma_flat[s] = slice_dma_msg[s];
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_slice
    a_req_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slice_req_valid[s] && !slice_req_ready[s] |=>
                     slice_req_valid[s] && $stable(
        req_flat[s]
    ));
    // the duplicate mark rides beside a waiting request and only rises
    a_req_dup_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slice_req_valid[s] && !slice_req_ready[s] && slice_req_dup[s] |=>
                     slice_req_dup[s]);
    a_dma_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slice_dma_valid[s] && !slice_dma_ready[s] |=>
                     slice_dma_valid[s] && $stable(
        dma_flat[s]
    ));

    // every message reaches the slice its address or tracker ID names
    a_req_route :
    assert property (@(posedge clk) disable iff (!rst_n) slice_req_valid[s] |-> slice_of(
        slice_req_msg[s].addr
    ) == SliceW'(s));
    a_rsp_route :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slice_rsp_valid[s] |-> slice_rsp_msg[s].tid[TagIdW-1-:SliceW] == SliceW'(s));
    a_dma_route :
    assert property (@(posedge clk) disable iff (!rst_n) slice_dma_valid[s] |-> slice_of(
        {slice_dma_msg[s].line, LineOffW'(0)}
    ) == SliceW'(s));
  end

endmodule

bind eyd_xbar eyd_xbar_chk u_xbar_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .req_valid      (req_valid),
    .req_ready      (req_ready),
    .rsp_valid      (rsp_valid),
    .rsp_ready      (rsp_ready),
    .dma_valid      (dma_valid),
    .dma_ready      (dma_ready),
    .slice_req_valid(slice_req_valid),
    .slice_req_ready(slice_req_ready),
    .slice_req_msg  (slice_req_msg),
    .slice_req_dup  (slice_req_dup),
    .slice_rsp_valid(slice_rsp_valid),
    .slice_rsp_msg  (slice_rsp_msg),
    .slice_dma_valid(slice_dma_valid),
    .slice_dma_ready(slice_dma_ready),
    .slice_dma_msg  (slice_dma_msg)
);
