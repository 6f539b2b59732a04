// ============================================================================
// eyd_tb_axi_mem.sv : AXI4 memory model for the unit testbenches
// ============================================================================

module eyd_tb_axi_mem
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic                arvalid,
    output logic                arready,
    input  logic [  AxiIdW-1:0] arid,
    input  logic [   AddrW-1:0] araddr,
    input  logic [         7:0] arlen,
    output logic                rvalid,
    input  logic                rready,
    output logic [  AxiIdW-1:0] rid,
    output logic [AxiDataW-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast,
    output logic                ruser,

    input  logic                awvalid,
    output logic                awready,
    input  logic [   AddrW-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic                wvalid,
    output logic                wready,
    input  logic [AxiDataW-1:0] wdata,
    input  logic                wlast,
    input  logic                wuser,
    output logic                bvalid,
    input  logic                bready,
    output logic [  AxiIdW-1:0] bid,
    output logic [         1:0] bresp
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;

  // ==========================================================================
  // Settings, changed by the test through hierarchical references
  // ==========================================================================

  int unsigned             lat_min = 40;
  int unsigned             lat_max = 160;
  int unsigned             b_lat_min = 5;
  int unsigned             b_lat_max = 60;
  int unsigned             rd_err_pct = 0;
  int unsigned             ruser_pct = 0;
  int unsigned             wr_err_pct = 0;
  int unsigned             ready_pct = 80;
  int unsigned             fixed_lat = 0;
  bit                      b_hold = 0;
  bit                      trace = $test$plusargs("trace");

  // directed write errors: number of coming writes to the line that fail
  int unsigned             force_wr_err                    [logic [LineAddrW-1:0]];

  // directed answer of the next read of a line: rresp and ruser per beat
  typedef struct packed {
    logic [1:0][1:0] resp;
    logic [1:0]      user;
  } rd_force_t;

  rd_force_t               force_rd                        [logic [LineAddrW-1:0]];

  // directed bresp of the next write of a line
  logic        [      1:0] force_wr_resp                   [logic [LineAddrW-1:0]];

  // ==========================================================================
  // Storage
  // ==========================================================================

  // A line never written reads as a pattern of its address.
  logic        [LineW-1:0] line_data                       [logic [LineAddrW-1:0]];
  logic        [      1:0] line_poison                     [logic [LineAddrW-1:0]];

  function automatic logic [LineW-1:0] pattern(logic [LineAddrW-1:0] line);
    logic [LineW-1:0] p;
    for (int w = 0; w < LineW / 32; w++)
    p[32*w+:32] = 32'(line) * 32'h9e37_79b9 + 32'(w) * 32'h0101_0101;
    return p;
  endfunction

  function automatic logic [LineW-1:0] peek(logic [LineAddrW-1:0] line);
    return line_data.exists(line) ? line_data[line] : pattern(line);
  endfunction

  function automatic logic [1:0] peek_poison(logic [LineAddrW-1:0] line);
    return line_poison.exists(line) ? line_poison[line] : 2'b00;
  endfunction

  // ==========================================================================
  // Log for the test
  // ==========================================================================

  int unsigned                     ar_count;
  int unsigned                     aw_count;
  int unsigned                     b_err_count;
  int unsigned                     max_rd_outstanding;
  logic            [LineAddrW-1:0] aw_log             [$];
  logic            [          1:0] aw_user_log        [$];
  logic            [LineAddrW-1:0] ar_log             [$];
  logic            [LineAddrW-1:0] b_line_log         [$];
  bit                              b_fail_log         [$];
  logic            [          1:0] b_resp_log         [$];
  bit                              b_user_log         [$];
  int unsigned                     rd_injected        [logic [   AxiIdW-1:0]];
  longint unsigned                 last_b_cycle       [logic [LineAddrW-1:0]];
  longint unsigned                 cycle;

  // ==========================================================================
  // Reads
  // ==========================================================================

  typedef struct {
    logic [AxiIdW-1:0]    id;
    logic [LineAddrW-1:0] line;
    longint unsigned      due;
    int unsigned          beat;
    logic [LineW-1:0]     data;
    logic [1:0]           poison;
    logic [1:0][1:0]      resp;
  } rd_t;

  rd_t rd_pend[$];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arready <= 1'b0;
    end else begin
      arready <= ($urandom_range(99) < ready_pct);
    end
  end

  // pick a due read at random, so IDs return out of order
  int sel;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      ar_count           = 0;
      max_rd_outstanding = 0;
      rvalid <= 1'b0;
      rd_pend.delete();
      sel = -1;
    end else begin
      cycle <= cycle + 1;
      if (arvalid && arready) begin
        rd_t r;
        int unsigned lat;
        lat    = (fixed_lat != 0) ? fixed_lat : $urandom_range(lat_max, lat_min);
        r.id   = arid;
        r.line = araddr[AddrW-1:LineOffW];
        r.due  = cycle + lat;
        r.beat = 0;
        r.data = '0;
        r.poison = '0;
        r.resp = '0;
        if (arlen != 8'd1) $error("arlen %0d", arlen);
        rd_pend.push_back(r);
        if (trace) $display("[%0d] mem AR id %0d line %h due %0d", cycle, r.id, r.line, r.due);
        ar_log.push_back(r.line);
        ar_count++;
        if (rd_pend.size() > max_rd_outstanding) max_rd_outstanding = rd_pend.size();
      end

      if (rvalid && rready) begin
        rd_pend[sel].beat++;
        if (rd_pend[sel].beat == 2) rd_pend.delete(sel);
      end

      // choose the next beat; beats of different IDs may interleave
      rvalid <= 1'b0;
      sel = -1;
      if ($urandom_range(99) < ready_pct) begin
        int cands[$];
        cands.delete();
        for (int i = 0; i < rd_pend.size(); i++) begin
          if (rd_pend[i].due <= cycle) cands.push_back(i);
        end
        if (cands.size() != 0) sel = cands[$urandom_range(cands.size()-1)];
      end
      if (sel >= 0) begin
        if (rd_pend[sel].beat == 0) begin
          rd_pend[sel].data   = peek(rd_pend[sel].line);
          rd_pend[sel].poison = peek_poison(rd_pend[sel].line);
          rd_pend[sel].resp[0] = ($urandom_range(99) < rd_err_pct) ? RespSlvErr : RespOkay;
          rd_pend[sel].resp[1] = ($urandom_range(99) < rd_err_pct) ? RespSlvErr : RespOkay;
          if ($urandom_range(99) < ruser_pct) rd_pend[sel].poison[$urandom_range(1)] = 1'b1;
          if (force_rd.exists(rd_pend[sel].line)) begin
            rd_pend[sel].resp   = force_rd[rd_pend[sel].line].resp;
            rd_pend[sel].poison = rd_pend[sel].poison | force_rd[rd_pend[sel].line].user;
            force_rd.delete(rd_pend[sel].line);
          end
          // SLVERR and DECERR fail a beat, OKAY and EXOKAY do not
          if (rd_pend[sel].resp[0][1] || rd_pend[sel].resp[1][1] || rd_pend[sel].poison != 0) begin
            rd_injected[rd_pend[sel].id] = 1;
          end else begin
            rd_injected[rd_pend[sel].id] = 0;
          end
        end
        if (trace)
          $display("[%0d] mem R id %0d beat %0d", cycle, rd_pend[sel].id, rd_pend[sel].beat);
        rvalid <= 1'b1;
        rid    <= rd_pend[sel].id;
        rdata  <= rd_pend[sel].data[AxiDataW*rd_pend[sel].beat+:AxiDataW];
        rresp  <= rd_pend[sel].resp[rd_pend[sel].beat];
        ruser  <= rd_pend[sel].poison[rd_pend[sel].beat];
        rlast  <= (rd_pend[sel].beat == 1);
      end
    end
  end

  // ==========================================================================
  // Writes
  // ==========================================================================

  // Memory is updated when the response is sent, so a read that overtakes
  // a write still sees the old line.
  typedef struct {
    logic [LineAddrW-1:0] line;
    logic [LineW-1:0]     data;
    logic [1:0]           poison;
    logic                 error;
    logic [1:0]           resp;
    longint unsigned      due;
  } wr_t;

  logic        [LineAddrW-1:0] aw_q   [$];
  wr_t                         b_q    [$];
  logic        [    LineW-1:0] w_line;
  logic        [          1:0] w_user;
  int unsigned                 w_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      w_beat  = 0;
      aw_count    = 0;
      b_err_count = 0;
      aw_q.delete();
      b_q.delete();
    end else begin
      if (awvalid && awready) begin
        if (awlen != 8'd1) $error("awlen %0d", awlen);
        aw_q.push_back(awaddr[AddrW-1:LineOffW]);
        aw_log.push_back(awaddr[AddrW-1:LineOffW]);
        aw_count++;
      end

      if (wvalid && wready) begin
        w_line[AxiDataW*w_beat+:AxiDataW] = wdata;
        w_user[w_beat] = wuser;
        if (wlast != (w_beat == 1)) $error("wlast on beat %0d", w_beat);
        w_beat++;
        if (w_beat == 2) begin
          wr_t w;
          w_beat   = 0;
          w.line   = aw_q.pop_front();
          w.data   = w_line;
          w.poison = w_user;
          w.due    = cycle + $urandom_range(b_lat_max, b_lat_min);
          w.error  = ($urandom_range(99) < wr_err_pct);
          if (force_wr_err.exists(w.line) && force_wr_err[w.line] != 0) begin
            w.error = 1'b1;
            force_wr_err[w.line]--;
          end
          w.resp = w.error ? RespSlvErr : RespOkay;
          if (force_wr_resp.exists(w.line)) begin
            w.resp = force_wr_resp[w.line];
            force_wr_resp.delete(w.line);
          end
          w.error = w.resp[1];
          aw_user_log.push_back(w_user);
          b_q.push_back(w);
        end
      end

      if (bvalid && bready) begin
        wr_t w;
        w = b_q.pop_front();
        if (!w.error) begin
          line_data[w.line]   = w.data;
          line_poison[w.line] = w.poison;
        end else begin
          b_err_count++;
        end
        last_b_cycle[w.line] = cycle;
        // every answered write, whether it failed, its bresp and whether it
        // carried wuser
        b_line_log.push_back(w.line);
        b_fail_log.push_back(w.error);
        b_resp_log.push_back(w.resp);
        b_user_log.push_back(w.poison != 2'b00);
      end

      awready <= ($urandom_range(99) < ready_pct);
      // W can only run while an address is known
      wready  <= ($urandom_range(99) < ready_pct) && (aw_q.size() != 0);

      // the head response is held until taken
      if (!(bvalid && !bready)) begin
        bvalid <= 1'b0;
        if (b_q.size() != 0 && b_q[0].due <= cycle && ($urandom_range(99) < ready_pct) &&
            !b_hold) begin
          bvalid <= 1'b1;
          bid    <= '0;
          bresp  <= b_q[0].resp;
        end
      end
    end
  end

endmodule
