// ============================================================================
// eyd_axi_read.sv : memory read credits, checks and AR issue
// ============================================================================

module eyd_axi_read
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic running,

    // read accept at stage P and its credit
    input  logic                 rd_valid,
    output logic                 rd_avail,
    output logic                 rd_take,
    input  logic [     TrkW-1:0] rd_trk,
    input  logic [LineAddrW-1:0] rd_line,
    input  logic                 read_done,
    output logic [       TrkW:0] reads_live,

    // writeback entries and lost-line records of the line in C1
    output logic [LineAddrW-1:0] check_line,
    input  logic                 check_hit,
    input  logic                 check_lost,
    input  logic                 wb_free,
    output logic                 lost_valid,
    output logic [     TrkW-1:0] lost_trk,

    // line of a read error event, from the line RAM in the next cycle
    input  logic                 ev_push,
    input  logic [     TrkW-1:0] ev_trk,
    output logic [LineAddrW-1:0] ev_line,

    output logic              m_axi_arvalid,
    input  logic              m_axi_arready,
    output logic [AxiIdW-1:0] m_axi_arid,
    output logic [ AddrW-1:0] m_axi_araddr,
    output logic [       7:0] m_axi_arlen,
    output logic [       2:0] m_axi_arsize,
    output logic [       1:0] m_axi_arburst
);

  localparam int unsigned Trackers = NumTrackers;
  localparam logic [2:0] AxiSize = 3'd5;
  localparam logic [1:0] AxiIncr = 2'b01;
  localparam int unsigned ArOutDepth = 2;

  // ==========================================================================
  // Read accept, stage P
  // ==========================================================================

  logic [TrkW:0] inflight;

  assign rd_take    = rd_valid && rd_avail;
  assign rd_avail   = running && (inflight < (TrkW + 1)'(NumReads));
  assign reads_live = inflight;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight <= '0;
    end else begin
      inflight <= inflight + (TrkW + 1)'(rd_take) - (TrkW + 1)'(read_done);
    end
  end

  // ==========================================================================
  // Read check and issue
  // ==========================================================================

  // A read whose line still has a writeback entry parks in wait_mask and
  // is checked again after every entry free. A read of a line that a
  // lost-line record covers still goes to memory, and its fill is poisoned.
  logic            arq_valid;
  logic            arq_pop;
  logic [TrkW-1:0] arq_head;

  // ready and count open, one entry per tracker
  /* verilator lint_off PINCONNECTEMPTY */
  eyd_fifo #(
      .Width(TrkW),
      .Depth(Trackers)
  ) u_ar_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_take),
      .in_ready (),
      .in_data  (rd_trk),
      .out_valid(arq_valid),
      .out_ready(arq_pop),
      .out_data (arq_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic [Trackers-1:0] wait_mask;
  logic [Trackers-1:0] armed;
  logic                armed_any;
  logic [    TrkW-1:0] armed_id;

  always_comb begin
    armed_any = 1'b0;
    armed_id  = '0;
    for (int t = Trackers - 1; t >= 0; t--) begin
      if (armed[t]) begin
        armed_any = 1'b1;
        armed_id  = TrkW'(t);
      end
    end
  end

  // C0 picks a read and registers its line, C1 compares it against the
  // writeback entries and the lost-line records.
  logic                 cand_valid;
  logic [     TrkW-1:0] cand_id;
  logic                 c0_take;
  logic                 c1_valid;
  logic [     TrkW-1:0] c1_id;
  logic [LineAddrW-1:0] c1_line;
  logic                 c1_wait;
  logic                 c1_lost;
  logic                 c1_issue;
  logic                 c1_go;
  logic                 ar_in_ready;
  logic                 c1_fresh;
  logic [LineAddrW-1:0] c1_line_q;
  logic [LineAddrW-1:0] line_rdata;

  // The line RAM has one read port, and an error event of a read takes it
  // ahead of C0.
  assign cand_valid = armed_any || arq_valid;
  assign cand_id    = armed_any ? armed_id : arq_head;
  assign c0_take    = cand_valid && (!c1_valid || c1_go) && !ev_push;
  assign arq_pop    = c0_take && !armed_any;

  assign check_line = c1_line;
  assign c1_wait    = check_hit;
  assign c1_lost    = !check_hit && check_lost;
  assign c1_issue   = !check_hit;
  assign c1_go      = c1_valid && (c1_wait || (c1_issue && ar_in_ready));

  assign lost_valid = c1_go && c1_lost;
  assign lost_trk   = c1_id;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      c1_valid <= 1'b0;
      c1_id    <= '0;
      c1_fresh <= 1'b0;
    end else begin
      c1_fresh <= c0_take;
      if (c0_take) begin
        c1_valid <= 1'b1;
        c1_id    <= cand_id;
      end else if (c1_go) begin
        c1_valid <= 1'b0;
      end
    end
  end

  // The RAM output is good only in the cycle after the read, so C1 keeps
  // the line in a register from its second cycle on.
  always_ff @(posedge clk) begin
    if (!rst_n) c1_line_q <= '0;
    else if (c1_fresh) c1_line_q <= line_rdata;
  end

  assign c1_line = c1_fresh ? line_rdata : c1_line_q;

  // A read leaves wait_mask when C0 takes it again and returns if C1 still
  // finds the entry. A free re-arms everything waiting, including a read
  // that C1 parks in the same cycle, because its compare saw the entry
  // before the free.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_mask <= '0;
      armed     <= '0;
    end else begin
      logic [Trackers-1:0] next_wait;
      logic [Trackers-1:0] next_armed;
      next_wait  = wait_mask;
      next_armed = armed;
      if (c0_take && armed_any) begin
        next_wait[cand_id]  = 1'b0;
        next_armed[cand_id] = 1'b0;
      end
      if (c1_go && c1_wait) next_wait[c1_id] = 1'b1;
      wait_mask <= next_wait;
      armed     <= wb_free ? next_wait : next_armed;
    end
  end

  // ==========================================================================
  // Line addresses
  // ==========================================================================

  eyd_ram_1r1w #(
      .Width       (LineAddrW),
      .Depth       (Trackers),
      .MacroMinBits(1)
  ) u_line (
      .clk  (clk),
      .re   (c0_take || ev_push),
      .raddr(ev_push ? ev_trk : cand_id),
      .rdata(line_rdata),
      .we   (rd_take),
      .waddr(rd_trk),
      .wdata(rd_line)
  );

  assign ev_line = line_rdata;

  // ==========================================================================
  // Read address channel
  // ==========================================================================

  typedef struct packed {
    logic [TrkW-1:0]      id;
    logic [LineAddrW-1:0] line;
  } ar_t;

  ar_t ar_in;
  ar_t ar_head;

  assign ar_in.id   = c1_id;
  assign ar_in.line = c1_line;

  // count open, C1 takes the room from in_ready
  /* verilator lint_off PINCONNECTEMPTY */
  eyd_fifo #(
      .Width($bits(ar_t)),
      .Depth(ArOutDepth)
  ) u_ar_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c1_go && c1_issue),
      .in_ready (ar_in_ready),
      .in_data  (ar_in),
      .out_valid(m_axi_arvalid),
      .out_ready(m_axi_arready),
      .out_data (ar_head),
      .count    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign m_axi_arid    = ar_head.id;
  assign m_axi_araddr  = {ar_head.line, {LineOffW{1'b0}}};
  assign m_axi_arlen   = 8'(AxiLen);
  assign m_axi_arsize  = AxiSize;
  assign m_axi_arburst = AxiIncr;

endmodule
