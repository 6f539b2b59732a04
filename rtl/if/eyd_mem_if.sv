// ============================================================================
// eyd_mem_if.sv : memory read issue, fill buffer and fill ops
// ============================================================================

interface eyd_mem_if
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n
);

  // read issued in P by a miss
  logic                          rd_valid;
  logic                          rd_avail;
  logic          [     TrkW-1:0] rd_trk;
  logic          [LineAddrW-1:0] rd_line;
  logic          [     SetW-1:0] rd_set;
  logic          [     WayW-1:0] rd_way;
  logic                          rd_to_dma;
  rsp_t                          rd_rsp;
  dma_line_rsp_t                 rd_dma_rsp;
  logic                          rd_needs_op;
  logic                          rd_dma_full;

  // fill buffer read in P by a fill op, data in W
  logic                          fb_rd_valid;
  logic          [     TrkW-1:0] fb_rd_trk;
  logic          [    LineW-1:0] fb_rd_data;
  logic                          fb_rd_poison;
  logic                          fb_rd_bad;

  // fills that need a pipeline slot (error, poison or DMA merge)
  logic                          op_valid;
  logic                          op_ready;
  op_t                           op;

  // fill op finished in the pipeline, buffer entry free
  logic                          op_done_valid;
  logic          [     TrkW-1:0] op_done_trk;

  modport axi(
      input rd_valid, rd_trk, rd_line, rd_set, rd_way, rd_to_dma, rd_rsp, rd_dma_rsp,
      input rd_needs_op, rd_dma_full,
      output rd_avail,
      input fb_rd_valid, fb_rd_trk,
      output fb_rd_data, fb_rd_poison, fb_rd_bad,
      output op_valid, op,
      input op_ready,
      input op_done_valid, op_done_trk
  );


  modport arb(input op_valid, op, output op_ready);

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output rd_valid, rd_trk, rd_line, rd_set, rd_way, rd_to_dma, rd_rsp, rd_dma_rsp,
      output rd_needs_op, rd_dma_full,
      input rd_avail,
      output fb_rd_valid, fb_rd_trk
  );

  modport pipe_wd(input fb_rd_data, fb_rd_poison, fb_rd_bad, output op_done_valid, op_done_trk);

endinterface
