// ============================================================================
// tb_top_llc.sv : block smoke test through the top-level ports
// ============================================================================

module tb_top_llc;
  import eyd_pkg::*;

  `include "tb_common.svh"

  localparam int unsigned Sets = SetsLayout;

  logic clk = 1'b0;
  logic rst_n;
  always #5 clk = !clk;

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string what);
    errors++;
    $display("ERROR %0t: %s", $time, what);
  endtask

  always @(posedge clk) begin
    cycle++;
    if (cycle > 20000) begin
      $display("TEST FAILED top_llc: watchdog");
      $fatal(1);
    end
  end

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic [  NumAgents-1:0]               req_valid;
  logic [  NumAgents-1:0]               req_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] req_data;
  logic [  NumAgents-1:0][BeatParW-1:0] req_parity;
  logic [  NumAgents-1:0]               req_last;
  logic [  NumAgents-1:0]               rsp_in_valid;
  logic [  NumAgents-1:0]               rsp_in_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] rsp_in_data;
  logic [  NumAgents-1:0][BeatParW-1:0] rsp_in_parity;
  logic [  NumAgents-1:0]               rsp_in_last;
  logic [  NumAgents-1:0]               fwd_valid;
  logic [  NumAgents-1:0]               fwd_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] fwd_data;
  logic [  NumAgents-1:0][BeatParW-1:0] fwd_parity;
  logic [  NumAgents-1:0]               fwd_last;
  logic [  NumAgents-1:0]               rsp_out_valid;
  logic [  NumAgents-1:0]               rsp_out_ready;
  logic [  NumAgents-1:0][   BeatW-1:0] rsp_out_data;
  logic [  NumAgents-1:0][BeatParW-1:0] rsp_out_parity;
  logic [  NumAgents-1:0]               rsp_out_last;
  logic [NumDmaPorts-1:0]               dma_req_valid;
  logic [NumDmaPorts-1:0]               dma_req_ready;
  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_req_data;
  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_req_parity;
  logic [NumDmaPorts-1:0]               dma_req_last;
  logic [NumDmaPorts-1:0]               dma_rsp_valid;
  logic [NumDmaPorts-1:0]               dma_rsp_ready;
  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_rsp_data;
  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_rsp_parity;
  logic [NumDmaPorts-1:0]               dma_rsp_last;
  logic [  NumSlices-1:0]               m_axi_arvalid;
  logic [  NumSlices-1:0]               m_axi_arready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_arid;
  logic [  NumSlices-1:0][   AddrW-1:0] m_axi_araddr;
  logic [  NumSlices-1:0][         7:0] m_axi_arlen;
  logic [  NumSlices-1:0][         2:0] m_axi_arsize;
  logic [  NumSlices-1:0][         1:0] m_axi_arburst;
  logic [  NumSlices-1:0]               m_axi_rvalid;
  logic [  NumSlices-1:0]               m_axi_rready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_rid;
  logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_rdata;
  logic [  NumSlices-1:0][         1:0] m_axi_rresp;
  logic [  NumSlices-1:0]               m_axi_rlast;
  logic [  NumSlices-1:0]               m_axi_ruser;
  logic [  NumSlices-1:0]               m_axi_awvalid;
  logic [  NumSlices-1:0]               m_axi_awready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_awid;
  logic [  NumSlices-1:0][   AddrW-1:0] m_axi_awaddr;
  logic [  NumSlices-1:0][         7:0] m_axi_awlen;
  logic [  NumSlices-1:0][         2:0] m_axi_awsize;
  logic [  NumSlices-1:0][         1:0] m_axi_awburst;
  logic [  NumSlices-1:0]               m_axi_wvalid;
  logic [  NumSlices-1:0]               m_axi_wready;
  logic [  NumSlices-1:0][AxiDataW-1:0] m_axi_wdata;
  logic [  NumSlices-1:0][AxiStrbW-1:0] m_axi_wstrb;
  logic [  NumSlices-1:0]               m_axi_wlast;
  logic [  NumSlices-1:0]               m_axi_wuser;
  logic [  NumSlices-1:0]               m_axi_bvalid;
  logic [  NumSlices-1:0]               m_axi_bready;
  logic [  NumSlices-1:0][  AxiIdW-1:0] m_axi_bid;
  logic [  NumSlices-1:0][         1:0] m_axi_bresp;
  logic                                 psel;
  logic                                 penable;
  logic                                 pwrite;
  logic [   ApbAddrW-1:0]               paddr;
  logic [   ApbDataW-1:0]               pwdata;
  logic [            3:0]               pstrb;
  logic [            2:0]               pprot;
  logic                                 pready;
  logic [   ApbDataW-1:0]               prdata;
  logic                                 pslverr;
  logic                                 irq;

  eyd_llc #(
      .Sets(Sets)
  ) u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .req_valid     (req_valid),
      .req_ready     (req_ready),
      .req_data      (req_data),
      .req_parity    (req_parity),
      .req_last      (req_last),
      .rsp_in_valid  (rsp_in_valid),
      .rsp_in_ready  (rsp_in_ready),
      .rsp_in_data   (rsp_in_data),
      .rsp_in_parity (rsp_in_parity),
      .rsp_in_last   (rsp_in_last),
      .fwd_valid     (fwd_valid),
      .fwd_ready     (fwd_ready),
      .fwd_data      (fwd_data),
      .fwd_parity    (fwd_parity),
      .fwd_last      (fwd_last),
      .rsp_out_valid (rsp_out_valid),
      .rsp_out_ready (rsp_out_ready),
      .rsp_out_data  (rsp_out_data),
      .rsp_out_parity(rsp_out_parity),
      .rsp_out_last  (rsp_out_last),
      .dma_req_valid (dma_req_valid),
      .dma_req_ready (dma_req_ready),
      .dma_req_data  (dma_req_data),
      .dma_req_parity(dma_req_parity),
      .dma_req_last  (dma_req_last),
      .dma_rsp_valid (dma_rsp_valid),
      .dma_rsp_ready (dma_rsp_ready),
      .dma_rsp_data  (dma_rsp_data),
      .dma_rsp_parity(dma_rsp_parity),
      .dma_rsp_last  (dma_rsp_last),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rdata   (m_axi_rdata),
      .m_axi_rresp   (m_axi_rresp),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_ruser   (m_axi_ruser),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wuser   (m_axi_wuser),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bresp   (m_axi_bresp),
      .psel          (psel),
      .penable       (penable),
      .pwrite        (pwrite),
      .paddr         (paddr),
      .pwdata        (pwdata),
      .pstrb         (pstrb),
      .pprot         (pprot),
      .pready        (pready),
      .prdata        (prdata),
      .pslverr       (pslverr),
      .irq           (irq)
  );

  // ==========================================================================
  // Memory model: fixed latency, data from the address
  // ==========================================================================

  localparam int MemLatency = 20;

  function automatic logic [511:0] mem_line(input logic [39:0] addr);
    logic [511:0] l;
    for (int w = 0; w < 16; w++) l[32*w+:32] = {addr[31:6], 6'(w)} ^ 32'h5A5A_0000;
    return l;
  endfunction

  typedef struct {
    logic [5:0]  id;
    logic [39:0] addr;
    int          due;
  } rd_t;

  rd_t rd_q[NumSlices][$];
  int rd_beat[NumSlices];
  int writes = 0;

  always @(negedge clk) begin
    m_axi_arready = '1;
    m_axi_awready = '1;
    m_axi_wready  = '1;
    for (int s = 0; s < NumSlices; s++) begin
      if (!m_axi_rvalid[s] || m_axi_rready[s]) begin
        m_axi_rvalid[s] = 1'b0;
        if (rd_q[s].size() > 0 && rd_q[s][0].due <= cycle) begin
          logic [511:0] l;
          l               = mem_line(rd_q[s][0].addr);
          m_axi_rvalid[s] = 1'b1;
          m_axi_rid[s]    = rd_q[s][0].id;
          m_axi_rdata[s]  = l[256*rd_beat[s]+:256];
          m_axi_rresp[s]  = 2'b00;
          m_axi_ruser[s]  = 1'b0;
          m_axi_rlast[s]  = (rd_beat[s] == 1);
        end
      end
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (rst_n && m_axi_arvalid[s] && m_axi_arready[s]) begin
        rd_t r;
        r.id   = m_axi_arid[s];
        r.addr = m_axi_araddr[s];
        r.due  = cycle + MemLatency;
        rd_q[s].push_back(r);
      end
      if (rst_n && m_axi_rvalid[s] && m_axi_rready[s]) begin
        if (rd_beat[s] == 1) begin
          void'(rd_q[s].pop_front());
          rd_beat[s] = 0;
        end else begin
          rd_beat[s] = 1;
        end
      end
      if (rst_n && m_axi_wvalid[s] && m_axi_wready[s] && m_axi_wlast[s]) writes++;
    end
  end

  // one write response per write, in order
  int b_pending[NumSlices];
  always @(negedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (m_axi_bvalid[s] && m_axi_bready[s]) b_pending[s]--;
      m_axi_bvalid[s] = (b_pending[s] > 0);
      m_axi_bid[s]    = '0;
      m_axi_bresp[s]  = 2'b00;
    end
  end
  always @(posedge clk) begin
    for (int s = 0; s < NumSlices; s++) begin
      if (rst_n && m_axi_awvalid[s] && m_axi_awready[s]) b_pending[s]++;
    end
  end

  // ==========================================================================
  // Agent side
  // ==========================================================================

  int hdr_cycle;

  task automatic send_req(input int a, input logic [7:0] op, input logic [7:0] tid,
                          input logic [39:0] addr);
    @(negedge clk);
    req_valid[a]  = 1'b1;
    req_data[a]   = tb_hdr(op, 4'(a), tid, 3'd0, addr);
    req_parity[a] = tb_parity(req_data[a]);
    req_last[a]   = 1'b1;
    do @(posedge clk); while (!req_ready[a]);
    hdr_cycle = cycle;
    @(negedge clk);
    req_valid[a] = 1'b0;
  endtask

  // wait for a three-beat Data response and check it
  task automatic expect_data(input int a, input logic [7:0] tid, input logic [39:0] addr,
                             input logic [1:0] grant, output int latency);
    logic [511:0] l;
    int           beat;
    int           start;
    start   = cycle;
    beat    = 0;
    latency = -1;
    while (beat < 3) begin
      @(posedge clk);
      if (cycle - start > 2000) begin
        fail($sformatf("agent %0d: no Data response for %h", a, addr));
        return;
      end
      if (rsp_out_valid[a] && rsp_out_ready[a]) begin
        if (rsp_out_parity[a] != tb_parity(rsp_out_data[a])) fail("Data response parity");
        if (beat == 0) begin
          if (rsp_out_data[a][7:0] != OP_DATA_RSP || rsp_out_data[a][23:16] != tid ||
              rsp_out_data[a][71:32] != addr || rsp_out_data[a][30:29] != grant) begin
            fail($sformatf("agent %0d: Data response header %h", a, rsp_out_data[a][71:0]));
          end
        end else begin
          if (beat == 1) latency = cycle - hdr_cycle;
          l = mem_line(addr);
          if (rsp_out_data[a] != l[256*(beat-1)+:256]) fail("Data response line");
        end
        if (rsp_out_last[a] != (beat == 2)) fail("Data response last");
        beat++;
      end
    end
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] value);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    value = prdata;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  initial begin
    int latency;
    req_valid     = '0;
    req_last      = '0;
    rsp_in_valid  = '0;
    rsp_in_last   = '0;
    dma_req_valid = '0;
    dma_req_last  = '0;
    fwd_ready     = '1;
    rsp_out_ready = '1;
    dma_rsp_ready = '1;
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    for (int s = 0; s < NumSlices; s++) begin
      rd_beat[s]   = 0;
      b_pending[s] = 0;
    end
    m_axi_rvalid = '0;
    m_axi_bvalid = '0;
    rst_n        = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    // nothing is taken before the tag sweep ends
    req_valid[0] = 1'b1;
    req_data[0] = tb_hdr(OP_GETS, 4'd0, 8'h11, 3'd0, 40'h40);
    req_parity[0] = tb_parity(req_data[0]);
    req_last[0] = 1'b1;
    repeat (Sets - 20) begin
      @(posedge clk);
      if (req_ready[0]) fail("request taken during the tag sweep");
    end
    @(negedge clk);
    req_valid[0] = 1'b0;

    // a miss: memory data granted E
    send_req(0, OP_GETS, 8'h11, 40'h12_3456_7840);
    expect_data(0, 8'h11, 40'h12_3456_7840, GRANT_E, latency);
    $display("miss: first data beat %0d cycles after the header", latency);

    // the owner puts it back clean, then another agent hits it
    send_req(0, OP_PUTS, 8'h12, 40'h12_3456_7840);
    repeat (40) @(negedge clk);
    send_req(3, OP_GETS, 8'h21, 40'h12_3456_7840);
    expect_data(3, 8'h21, 40'h12_3456_7840, GRANT_E, latency);
    $display("hit: first data beat %0d cycles after the header", latency);
    if (latency < 0 || latency > 12) fail($sformatf("hit latency %0d above 12", latency));

    repeat (50) @(negedge clk);
    begin
      logic [31:0] v;
      apb_read(REG_ERR_STATUS, v);
      $display("ERR_STATUS %h", v);
      apb_read(REG_ERR_FIRST_INFO, v);
      $display("ERR_FIRST_INFO %h", v);
      apb_read(REG_ERR_FIRST_SYND, v);
      $display("ERR_FIRST_SYND %h", v);
      apb_read(REG_ERR_LOG_STATUS, v);
      $display("ERR_LOG_STATUS %h", v);
    end
    if (errors == 0) $display("TEST PASSED top_llc");
    else $display("TEST FAILED top_llc: %0d mismatches", errors);
    if (errors != 0) $fatal(1);
    $finish;
  end

endmodule
