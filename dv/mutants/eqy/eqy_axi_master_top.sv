// ============================================================================
// eqy_axi_master_top.sv : AXI master with its unit interfaces
// ============================================================================

// The interface signals that the master does not drive are left open here,
// and the eqy script turns them into inputs shared by gold and gate.
module eqy_axi_master_top
  import eyd_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic            [NumAgents-1:0] fence,
    output logic            [       TrkW:0] reads_live,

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

  eyd_mem_if u_mem_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_wb_if u_wb_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_data_if u_data_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_trk_if u_trk_if (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_chan_if #(
    .T(rsp_t)
  ) u_fill_rsp_chan (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_chan_if #(
    .T(dma_line_rsp_t)
  ) u_fill_dma_chan (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_err_if u_axi_err (
    .clk  (clk),
    .rst_n(rst_n)
  );

  eyd_axi_master u_axi_master (
    .clk          (clk),
    .rst_n        (rst_n),
    .mem          (u_mem_if.axi),
    .wbq          (u_wb_if.axi),
    .data         (u_data_if.fill),
    .trk          (u_trk_if.fill),
    .rsp_out      (u_fill_rsp_chan.tx),
    .dma_out      (u_fill_dma_chan.tx),
    .err          (u_axi_err.src),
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
