// ============================================================================
// eyd_mem_dut.sv : slice memory side with flat ports
// ============================================================================

module eyd_mem_dut
  import eyd_pkg::*;
#(
    parameter int unsigned              Sets    = SetsLayout,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    // data array, pipeline side
    input  logic             pipe_valid,
    input  logic             pipe_write,
    input  logic [ SetW-1:0] pipe_set,
    input  logic [ WayW-1:0] pipe_way,
    input  logic [LineW-1:0] pipe_wdata,
    input  logic             pipe_wpoison,
    output logic             rd_valid,
    output logic [LineW-1:0] rd_data,
    output logic             rd_corrected,
    output logic             rd_double,
    output logic [     15:0] rd_syndrome,
    output logic             fill_starved,

    // writeback buffer, pipeline side
    input  logic                  wb_alloc_valid,
    input  logic [ LineAddrW-1:0] wb_alloc_line,
    output logic                  wb_alloc_avail,
    output logic [     WbIdW-1:0] wb_alloc_id,
    input  logic                  wb_data_valid,
    input  logic [     WbIdW-1:0] wb_data_id,
    input  logic [     LineW-1:0] wb_data,
    input  logic                  wb_data_poison,
    output logic                  wb_any_pending,
    output logic                  wb_free_valid,
    input  logic                  lost_clear,
    input  logic                  wb_reserve_valid,
    output logic                  wb_recall_avail,
    input  logic                  wb_set_valid,
    input  logic [ LineAddrW-1:0] wb_set_line,
    input  logic [   SourceW-1:0] wb_set_source,
    input  logic [     LineW-1:0] wb_set_data,
    output logic                  wb_set_stall,
    output logic [       WbIdW:0] wb_live,
    output logic [LostCountW-1:0] lost_count,

    // memory reads and fill ops, pipeline side
    input  logic                          mem_rd_valid,
    output logic                          mem_rd_avail,
    input  logic          [     TrkW-1:0] mem_rd_trk,
    input  logic          [LineAddrW-1:0] mem_rd_line,
    input  logic          [     SetW-1:0] mem_rd_set,
    input  logic          [     WayW-1:0] mem_rd_way,
    input  logic                          mem_rd_to_dma,
    input  rsp_t                          mem_rd_rsp,
    input  dma_line_rsp_t                 mem_rd_dma_rsp,
    input  logic                          mem_rd_needs_op,
    input  logic                          mem_rd_dma_full,
    input  logic                          fb_rd_valid,
    input  logic          [     TrkW-1:0] fb_rd_trk,
    output logic          [    LineW-1:0] fb_rd_data,
    output logic                          fb_rd_poison,
    output logic                          fb_rd_bad,
    output logic                          op_valid,
    input  logic                          op_ready,
    output op_t                           op,
    input  logic                          op_done_valid,
    input  logic          [     TrkW-1:0] op_done_trk,

    // tracker file and fences
    input  logic [NumAgents-1:0] fence,
    output logic                 fill_done_valid,
    output logic [     TrkW-1:0] fill_done_id,
    output logic                 read_free,
    output logic                 wb_free,
    output logic [       TrkW:0] reads_live,

    // fill responses
    output logic          rsp_valid,
    input  logic          rsp_ready,
    output rsp_t          rsp_msg,
    output logic          dma_rsp_valid,
    input  logic          dma_rsp_ready,
    output dma_line_rsp_t dma_rsp_msg,

    // error events
    output logic       rd_err_valid,
    input  logic       rd_err_ready,
    output err_event_t rd_err_ev,
    output logic       wr_err_valid,
    input  logic       wr_err_ready,
    output err_event_t wr_err_ev,

    // AXI4 master
    output logic                m_axi_arvalid,
    input  logic                m_axi_arready,
    output logic [  AxiIdW-1:0] m_axi_arid,
    output logic [   AddrW-1:0] m_axi_araddr,
    output logic [         7:0] m_axi_arlen,
    output logic [         2:0] m_axi_arsize,
    output logic [         1:0] m_axi_arburst,
    input  logic                m_axi_rvalid,
    output logic                m_axi_rready,
    input  logic [  AxiIdW-1:0] m_axi_rid,
    input  logic [AxiDataW-1:0] m_axi_rdata,
    input  logic [         1:0] m_axi_rresp,
    input  logic                m_axi_rlast,
    input  logic                m_axi_ruser,
    output logic                m_axi_awvalid,
    input  logic                m_axi_awready,
    output logic [  AxiIdW-1:0] m_axi_awid,
    output logic [   AddrW-1:0] m_axi_awaddr,
    output logic [         7:0] m_axi_awlen,
    output logic [         2:0] m_axi_awsize,
    output logic [         1:0] m_axi_awburst,
    output logic                m_axi_wvalid,
    input  logic                m_axi_wready,
    output logic [AxiDataW-1:0] m_axi_wdata,
    output logic [AxiStrbW-1:0] m_axi_wstrb,
    output logic                m_axi_wlast,
    output logic                m_axi_wuser,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,
    input  logic [  AxiIdW-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp
);

  // ==========================================================================
  // Interfaces
  // ==========================================================================

  eyd_data_if data_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_wb_if wb_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_mem_if mem_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_trk_if trk_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_chan_if #(
      .T(rsp_t)
  ) rsp_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_chan_if #(
      .T(dma_line_rsp_t)
  ) dma_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if rd_err_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  eyd_err_if wr_err_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // ==========================================================================
  // Pipeline side
  // ==========================================================================

  // The array takes its controls a cycle ahead of the access, so the write
  // data follows them by one cycle here, as stage W gives it.
  logic [LineW-1:0] pipe_wdata_q;
  logic             pipe_wpoison_q;

  always_ff @(posedge clk) begin
    pipe_wdata_q   <= pipe_wdata;
    pipe_wpoison_q <= pipe_wpoison;
  end

  assign data_if.pipe_valid   = pipe_valid;
  assign data_if.pipe_read    = pipe_valid && !pipe_write;
  assign data_if.pipe_write   = pipe_valid && pipe_write;
  assign data_if.pipe_set     = pipe_set;
  assign data_if.pipe_way     = pipe_way;
  assign data_if.pipe_wdata   = pipe_wdata_q;
  assign data_if.pipe_wpoison = pipe_wpoison_q;
  assign rd_valid             = data_if.rd_valid;
  assign fill_starved         = data_if.fill_starved;

  eyd_data_dec u_data_dec (
      .code     (data_if.rd_code),
      .line     (rd_data),
      .corrected(rd_corrected),
      .double   (rd_double),
      .syndrome (rd_syndrome[DataWordIdxW+DataCheckW-1:0])
  );

  assign rd_syndrome[15:DataWordIdxW+DataCheckW] = '0;

  assign wb_if.alloc_valid    = wb_alloc_valid;
  assign wb_if.alloc_line     = wb_alloc_line;
  assign wb_alloc_avail       = wb_if.alloc_avail;
  assign wb_alloc_id          = wb_if.alloc_id;
  assign wb_if.data_valid     = wb_data_valid;
  assign wb_if.data_id        = wb_data_id;
  assign wb_if.data           = wb_data;
  assign wb_if.data_poison    = wb_data_poison;
  assign wb_if.data_hold      = 1'b0;
  assign wb_if.data_dirty     = 1'b0;
  assign wb_if.data_release   = 1'b0;
  assign wb_if.data_keep      = 1'b0;
  assign wb_if.reserve_valid  = wb_reserve_valid;
  assign wb_if.unreserve_valid = 1'b0;
  assign wb_recall_avail      = wb_if.recall_avail;
  assign wb_if.set_valid      = wb_set_valid;
  assign wb_if.set_line       = wb_set_line;
  assign wb_if.set_source     = wb_set_source;
  assign wb_if.set_data       = wb_set_data;
  assign wb_if.set_poison     = 1'b0;
  assign wb_set_stall         = wb_if.set_stall;
  assign wb_any_pending       = wb_if.any_pending;
  assign wb_free_valid        = wb_if.free_valid;

  assign mem_if.rd_valid      = mem_rd_valid;
  assign mem_rd_avail         = mem_if.rd_avail;
  assign mem_if.rd_trk        = mem_rd_trk;
  assign mem_if.rd_line       = mem_rd_line;
  assign mem_if.rd_set        = mem_rd_set;
  assign mem_if.rd_way        = mem_rd_way;
  assign mem_if.rd_to_dma     = mem_rd_to_dma;
  assign mem_if.rd_rsp        = mem_rd_rsp;
  assign mem_if.rd_dma_rsp    = mem_rd_dma_rsp;
  assign mem_if.rd_needs_op   = mem_rd_needs_op;
  assign mem_if.rd_dma_full   = mem_rd_dma_full;
  assign mem_if.fb_rd_valid   = fb_rd_valid;
  assign mem_if.fb_rd_trk     = fb_rd_trk;
  assign fb_rd_data           = mem_if.fb_rd_data;
  assign fb_rd_poison         = mem_if.fb_rd_poison;
  assign fb_rd_bad            = mem_if.fb_rd_bad;
  assign op_valid             = mem_if.op_valid;
  assign op                   = mem_if.op;
  assign mem_if.op_ready      = op_ready;
  assign mem_if.op_done_valid = op_done_valid;
  assign mem_if.op_done_trk   = op_done_trk;

  assign fill_done_valid      = trk_if.fill_done_valid;
  assign fill_done_id         = trk_if.fill_done_id;
  assign read_free            = trk_if.read_free;
  assign wb_free              = trk_if.wb_free;

  assign rsp_valid            = rsp_if.valid;
  assign rsp_msg              = rsp_if.msg;
  assign rsp_if.ready         = rsp_ready;
  assign dma_rsp_valid        = dma_if.valid;
  assign dma_rsp_msg          = dma_if.msg;
  assign dma_if.ready         = dma_rsp_ready;

  assign rd_err_valid         = rd_err_if.valid;
  assign rd_err_ev            = rd_err_if.ev;
  assign rd_err_if.ready      = rd_err_ready;
  assign wr_err_valid         = wr_err_if.valid;
  assign wr_err_ev            = wr_err_if.ev;
  assign wr_err_if.ready      = wr_err_ready;

  // ==========================================================================
  // Units
  // ==========================================================================

  eyd_data_array #(
      .Sets(Sets)
  ) u_data (
      .clk  (clk),
      .rst_n(rst_n),
      .data (data_if)
  );

  eyd_wb_buf #(
      .SliceId(SliceId)
  ) u_wb (
      .clk       (clk),
      .rst_n     (rst_n),
      .wb        (wb_if),
      .err       (wr_err_if),
      .lost_clear(lost_clear),
      .live_count(wb_live),
      .lost_count(lost_count)
  );

  eyd_axi_master #(
      .SliceId(SliceId)
  ) u_axi (
      .clk          (clk),
      .rst_n        (rst_n),
      .mem          (mem_if),
      .wbq          (wb_if),
      .data         (data_if),
      .trk          (trk_if),
      .rsp_out      (rsp_if),
      .dma_out      (dma_if),
      .err          (rd_err_if),
      .fence        (fence),
      .reads_live   (reads_live),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_ruser  (m_axi_ruser),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wuser  (m_axi_wuser),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp)
  );

endmodule
