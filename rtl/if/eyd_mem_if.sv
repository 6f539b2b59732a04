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

  // The formatter joins short port lists onto one line, so it is off here.
  // verilog_format: off
  modport axi(
      input  rd_valid,
      input  rd_trk,
      input  rd_line,
      input  rd_set,
      input  rd_way,
      input  rd_to_dma,
      input  rd_rsp,
      input  rd_dma_rsp,
      input  rd_needs_op,
      input  rd_dma_full,
      output rd_avail,
      input  fb_rd_valid,
      input  fb_rd_trk,
      output fb_rd_data,
      output fb_rd_poison,
      output fb_rd_bad,
      output op_valid,
      output op,
      input  op_ready,
      input  op_done_valid,
      input  op_done_trk
  );

  modport arb(
      input  op_valid,
      input  op,
      output op_ready
  );

  // stage P and stage W/D2 each drive only their own half of the pipe side
  modport pipe_p(
      output rd_valid,
      output rd_trk,
      output rd_line,
      output rd_set,
      output rd_way,
      output rd_to_dma,
      output rd_rsp,
      output rd_dma_rsp,
      output rd_needs_op,
      output rd_dma_full,
      input  rd_avail,
      output fb_rd_valid,
      output fb_rd_trk
  );

  modport pipe_wd(
      input  fb_rd_data,
      input  fb_rd_poison,
      input  fb_rd_bad,
      output op_done_valid,
      output op_done_trk
  );
  // verilog_format: on

endinterface
