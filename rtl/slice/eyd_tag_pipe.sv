// ============================================================================
// eyd_tag_pipe.sv : tag and RRIP arrays, stages T1 and T2
// ============================================================================

module eyd_tag_pipe
  import eyd_pkg::*;
#(
    parameter int unsigned Sets = SetsFull
) (
    input logic clk,
    input logic rst_n,

    input  logic pipe_adv,
    output logic sweep_busy,

    // op from stage A
    input logic a_valid,
    input op_t  a_op,

    // busy ways of live trackers, looked up in T1
    output logic [   SetW-1:0] busy_set,
    input  logic [NumWays-1:0] busy_ways,

    // set produced by the op leaving P
    input logic                                prod_valid,
    input logic       [   SetW-1:0]            prod_set,
    input logic                                prod_tag_write,
    input dir_entry_t [NumWays-1:0]            prod_entries,
    input logic                                prod_rrip_write,
    input logic       [NumWays-1:0][RripW-1:0] prod_rrip,
    input logic                                prod_loss,
    input logic       [NumWays-1:0]            prod_busy,

    // array write from W
    input logic                                w_tag_we,
    input logic                                w_rrip_we,
    input logic       [   SetW-1:0]            w_set,
    input dir_entry_t [NumWays-1:0]            w_entries,
    input logic       [NumWays-1:0][RripW-1:0] w_rrip,
    input logic                                w_loss,

    // stage P register
    output logic                                  p_valid,
    output op_t                                   p_op,
    output logic       [     SetW-1:0]            p_set,
    output dir_entry_t [  NumWays-1:0]            p_entries,
    output logic       [  NumWays-1:0][RripW-1:0] p_rrip,
    output logic                                  p_loss,
    output logic       [  NumWays-1:0]            p_busy,
    output logic                                  p_tag_single,
    output logic                                  p_tag_double,
    output logic       [  NumWays-1:0]            p_tag_double_ways,
    output logic       [SyndromeW-1:0]            p_tag_syndrome
);

  localparam int unsigned SetIdxW = $clog2(Sets);
  localparam int unsigned TagRowW = NumWays * DirCodeW;
  localparam int unsigned RripRowW = NumWays * RripW + 1;
  localparam int unsigned SyndWayLsb = 8;

  // ==========================================================================
  // Reset sweep
  // ==========================================================================

  logic [SetIdxW-1:0] sweep_set;
  logic               sweep_busy_next;
  logic [SetIdxW-1:0] sweep_set_next;

  always_comb begin
    sweep_busy_next = sweep_busy;
    sweep_set_next  = sweep_set;
    if (sweep_busy) begin
      sweep_set_next = sweep_set + 1'b1;
      if (sweep_set == SetIdxW'(Sets - 1)) sweep_busy_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      sweep_set  <= '0;
    end else begin
      sweep_busy <= sweep_busy_next;
      sweep_set  <= sweep_set_next;
    end
  end

  // ==========================================================================
  // Arrays
  // ==========================================================================

  logic       [    SetW-1:0]                a_set;
  logic                                     t1_valid;
  op_t                                      t1_op;
  logic       [    SetW-1:0]                t1_set;

  logic       [ TagRowW-1:0]                tag_rdata;
  logic       [ TagRowW-1:0]                tag_wdata;
  logic       [RripRowW-1:0]                rrip_rdata;
  logic       [RripRowW-1:0]                rrip_wdata;
  dir_entry_t [ NumWays-1:0]                enc_entries;
  logic       [ NumWays-1:0][DirCheckW-1:0] enc_check;
  logic                                     tag_we;
  logic                                     rrip_we;
  logic       [ SetIdxW-1:0]                rd_addr_next;
  logic       [ SetIdxW-1:0]                wr_addr_next;

  // the sweep writes invalid ways with their own check bits
  assign enc_entries = sweep_busy ? '0 : w_entries;

  for (genvar w = 0; w < NumWays; w++) begin : g_enc
    eyd_secded_enc #(
        .DataW (DirEntryW),
        .CheckW(DirCheckW)
    ) u_enc (
        .data_i (enc_entries[w]),
        .check_o(enc_check[w])
    );
    assign tag_wdata[w*DirCodeW+:DirCodeW] = {enc_check[w], enc_entries[w]};
  end

  assign rrip_wdata   = sweep_busy ? {1'b0, {NumWays{RripW'(RripMax)}}} : {w_loss, w_rrip};
  assign tag_we       = sweep_busy || w_tag_we;
  assign rrip_we      = sweep_busy || w_rrip_we;

  // The RAMs register their addresses per macro row, so both are given one
  // cycle ahead. The read address is the next t1_set, and the write address
  // the next of the sweep set or w_set, which stage W loads from p_set on
  // every advance.
  assign rd_addr_next = pipe_adv ? a_set[SetIdxW-1:0] : t1_set[SetIdxW-1:0];

  always_comb begin
    if (!rst_n) wr_addr_next = '0;
    else if (sweep_busy_next) wr_addr_next = sweep_set_next;
    else if (pipe_adv) wr_addr_next = p_set[SetIdxW-1:0];
    else wr_addr_next = w_set[SetIdxW-1:0];
  end

  eyd_ram_1r1w #(
      .Width    (TagRowW),
      .Depth    (Sets),
      .AddrEarly(1'b1)
  ) u_tag_ram (
      .clk  (clk),
      .re   (pipe_adv),
      .raddr(rd_addr_next),
      .rdata(tag_rdata),
      .we   (tag_we),
      .waddr(wr_addr_next),
      .wdata(tag_wdata)
  );

  eyd_ram_1r1w #(
      .Width    (RripRowW),
      .Depth    (Sets),
      .AddrEarly(1'b1)
  ) u_rrip_ram (
      .clk  (clk),
      .re   (pipe_adv),
      .raddr(rd_addr_next),
      .rdata(rrip_rdata),
      .we   (rrip_we),
      .waddr(wr_addr_next),
      .wdata(rrip_wdata)
  );

  // ==========================================================================
  // T1
  // ==========================================================================

  always_comb begin
    a_set              = '0;
    a_set[SetIdxW-1:0] = a_op.line[SetIdxW-1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t1_valid <= 1'b0;
    end else if (pipe_adv) begin
      t1_valid <= a_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      t1_op  <= a_op;
      t1_set <= a_set;
    end
  end

  assign busy_set = t1_set;

  // ==========================================================================
  // T2
  // ==========================================================================

  // A write that lands after the read of this op replaces the array copy.
  logic                                t2_valid;
  op_t                                 t2_op;
  logic       [   SetW-1:0]            t2_set;
  logic                                t2_tag_ovr;
  dir_entry_t [NumWays-1:0]            t2_tag_row;
  logic                                t2_rrip_ovr;
  logic       [NumWays-1:0][RripW-1:0] t2_rrip_row;
  logic                                t2_loss_row;
  logic       [NumWays-1:0]            t2_busy;
  logic                                t1_prod_hit;
  logic                                t1_w_hit;

  assign t1_prod_hit = prod_valid && (prod_set == t1_set);
  assign t1_w_hit    = w_set == t1_set;

  logic t1_tag_prod;
  logic t1_tag_w;
  logic t1_rrip_prod;
  logic t1_rrip_w;

  assign t1_tag_prod  = t1_prod_hit && prod_tag_write;
  assign t1_tag_w     = t1_w_hit && w_tag_we;
  assign t1_rrip_prod = t1_prod_hit && prod_rrip_write;
  assign t1_rrip_w    = t1_w_hit && w_rrip_we;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      t2_valid    <= 1'b0;
      t2_busy     <= '0;
      t2_tag_ovr  <= 1'b0;
      t2_rrip_ovr <= 1'b0;
    end else if (pipe_adv) begin
      t2_valid    <= t1_valid;
      t2_busy     <= busy_ways | (t1_prod_hit ? prod_busy : '0);
      t2_tag_ovr  <= t1_tag_prod || t1_tag_w;
      t2_rrip_ovr <= t1_rrip_prod || t1_rrip_w;
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      t2_op  <= t1_op;
      t2_set <= t1_set;

      if (t1_tag_prod) t2_tag_row <= prod_entries;
      else if (t1_tag_w) t2_tag_row <= w_entries;

      if (t1_rrip_prod) begin
        t2_rrip_row <= prod_rrip;
        t2_loss_row <= prod_loss;
      end else if (t1_rrip_w) begin
        t2_rrip_row <= w_rrip;
        t2_loss_row <= w_loss;
      end
    end
  end

  // The macros keep read data for one cycle only, so a stalled T2 holds it.
  logic                t2_fresh;
  logic [ TagRowW-1:0] tag_hold;
  logic [RripRowW-1:0] rrip_hold;
  logic [ TagRowW-1:0] tag_row;
  logic [RripRowW-1:0] rrip_row;

  always_ff @(posedge clk) begin
    if (!rst_n) t2_fresh <= 1'b0;
    else t2_fresh <= pipe_adv;
  end

  always_ff @(posedge clk) begin
    if (t2_fresh) begin
      tag_hold  <= tag_rdata;
      rrip_hold <= rrip_rdata;
    end
  end

  assign tag_row  = t2_fresh ? tag_rdata : tag_hold;
  assign rrip_row = t2_fresh ? rrip_rdata : rrip_hold;

  // SECDED of every way
  dir_entry_t [NumWays-1:0]                dec_entries;
  logic       [NumWays-1:0][DirCheckW-1:0] dec_syndrome;
  logic       [NumWays-1:0]                dec_single;
  logic       [NumWays-1:0]                dec_double;

  for (genvar w = 0; w < NumWays; w++) begin : g_dec
    eyd_secded_dec #(
        .DataW (DirEntryW),
        .CheckW(DirCheckW)
    ) u_dec (
        .data_i    (tag_row[w*DirCodeW+:DirEntryW]),
        .check_i   (tag_row[w*DirCodeW+DirEntryW+:DirCheckW]),
        .data_o    (dec_entries[w]),
        .syndrome_o(dec_syndrome[w]),
        .single_o  (dec_single[w]),
        .double_o  (dec_double[w])
    );
  end

  dir_entry_t [  NumWays-1:0]            t2_entries;
  logic       [  NumWays-1:0][RripW-1:0] t2_rrip;
  logic                                  t2_loss;
  logic                                  t2_single;
  logic                                  t2_double;
  logic       [SyndromeW-1:0]            t2_syndrome;

  assign t2_entries = t2_tag_ovr ? t2_tag_row : dec_entries;
  assign t2_rrip    = t2_rrip_ovr ? t2_rrip_row : rrip_row[NumWays*RripW-1:0];
  assign t2_loss    = t2_rrip_ovr ? t2_loss_row : rrip_row[NumWays*RripW];
  assign t2_single  = !t2_tag_ovr && (dec_single != '0);
  assign t2_double  = !t2_tag_ovr && (dec_double != '0);

  // syndrome of the lowest failing way, way number at bits 11:8
  always_comb begin
    t2_syndrome = '0;
    for (int w = NumWays - 1; w >= 0; w--) begin
      if (dec_single[w] || dec_double[w]) begin
        t2_syndrome = SyndromeW'({WayW'(w), {(SyndWayLsb - DirCheckW) {1'b0}}, dec_syndrome[w]});
      end
    end
  end

  // ==========================================================================
  // P register
  // ==========================================================================

  // The write in W equals the copy this op took from P, except for poison
  // that W adds from its line buffer check, so it is taken when P has none.
  logic t2_prod_hit;
  logic t2_w_hit;

  assign t2_prod_hit = prod_valid && (prod_set == t2_set);
  assign t2_w_hit    = w_tag_we && (w_set == t2_set);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      p_valid      <= 1'b0;
      p_busy       <= '0;
      p_tag_single <= 1'b0;
      p_tag_double <= 1'b0;
    end else if (pipe_adv) begin
      p_valid      <= t2_valid;
      p_busy       <= t2_busy | (t2_prod_hit ? prod_busy : '0);
      p_tag_single <= t2_single && !(t2_prod_hit && prod_tag_write);
      p_tag_double <= t2_double && !(t2_prod_hit && prod_tag_write);
    end
  end

  always_ff @(posedge clk) begin
    if (pipe_adv) begin
      p_op <= t2_op;
      p_set <= t2_set;
      p_entries <= (t2_prod_hit && prod_tag_write) ? prod_entries
                 : t2_w_hit ? w_entries : t2_entries;
      p_rrip <= (t2_prod_hit && prod_rrip_write) ? prod_rrip : t2_rrip;
      p_loss <= (t2_prod_hit && prod_rrip_write) ? prod_loss : t2_loss;
      p_tag_double_ways <= (t2_tag_ovr || (t2_prod_hit && prod_tag_write)) ? '0 : dec_double;
      p_tag_syndrome <= t2_syndrome;
    end
  end

endmodule
