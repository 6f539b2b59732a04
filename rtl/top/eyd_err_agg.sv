// ============================================================================
// eyd_err_agg.sv : error event merge, counters, capture and log
// ============================================================================

module eyd_err_agg
  import eyd_pkg::*;
#(
    parameter int unsigned NumSrc   = 8,
    parameter int unsigned NumPulse = 4,
    parameter int unsigned NumInc   = 4
) (
    input logic clk,
    input logic rst_n,

    // records toward the log
    input  logic       [NumSrc-1:0] ev_valid,
    output logic       [NumSrc-1:0] ev_ready,
    input  err_event_t              ev      [NumSrc],
    input  logic       [NumSrc-1:0] ev_lost,

    // counts: one event per pulse source, a count per class per slice
    input logic       [NumPulse-1:0] fire,
    input err_class_e                fire_cls[NumPulse],
    input err_inc_t                  inc     [  NumInc],

    // software controls, one-cycle pulses
    input logic [NumErrClasses-1:0] status_clear,
    input logic [NumErrClasses-1:0] count_clear,
    input logic                     first_clear,
    input logic                     log_pop,
    input logic                     overflow_clear,

    // state seen by software
    output logic       [NumErrClasses-1:0]       status,
    output logic       [NumErrClasses-1:0][31:0] count,
    output logic                                 first_valid,
    output err_event_t                           first,
    output logic                                 log_valid,
    output err_event_t                           log_head,
    output logic       [ ErrLogCountW-1:0]       log_count,
    output logic                                 log_overflow
);

  localparam int unsigned LogPtrW = ErrLogCountW - 1;

  // ==========================================================================
  // Record merge, one per cycle
  // ==========================================================================

  logic       [NumSrc-1:0] grant;
  err_event_t              pick;
  logic                    take_q;
  err_event_t              take_ev_q;

  eyd_rr_arb #(
      .N(NumSrc)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (ev_valid),
      .advance(1'b1),
      .gnt    (grant)
  );

  assign ev_ready = grant;

  always_comb begin
    pick = '0;
    for (int unsigned i = 0; i < NumSrc; i++) begin
      if (grant[i]) pick = ev[i];
    end
  end

  // a record lost before it reached the merge
  logic lost_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q <= 1'b0;
      lost_q <= 1'b0;
    end else begin
      take_q <= (grant != '0);
      lost_q <= (ev_lost != '0);
    end
  end

  always_ff @(posedge clk) begin
    if (grant != '0) take_ev_q <= pick;
  end

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  // Counting does not use the records. Every event reaches its counter
  // through the registered pulses and counts, three cycles after it enters.
  localparam int unsigned SumW = $clog2(NumPulse + NumInc * ((1 << ErrIncW) - 1) + 1);
  localparam int unsigned CountW = 32;
  localparam int unsigned TreeLevels = $clog2(NumPulse + NumInc);
  localparam int unsigned TreeN = 1 << TreeLevels;

  logic       [     NumPulse-1:0]           fire_q;
  err_class_e [     NumPulse-1:0]           fire_cls_q;
  err_inc_t                                 inc_q      [NumInc];
  logic       [NumErrClasses-1:0][SumW-1:0] sum_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fire_q <= '0;
      for (int i = 0; i < NumInc; i++) inc_q[i] <= '0;
    end else begin
      fire_q <= fire;
      for (int i = 0; i < NumInc; i++) inc_q[i] <= inc[i];
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NumPulse; i++) begin
      if (fire[i]) fire_cls_q[i] <= fire_cls[i];
    end
  end

  // The pulses and counts of a class are added in a balanced tree, because a
  // chain of one add per source does not fit the cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sum_q <= '0;
    end else begin
      for (int c = 0; c < NumErrClasses; c++) begin
        logic [TreeN-1:0][SumW-1:0] node;
        node = '0;
        for (int i = 0; i < NumPulse; i++) begin
          node[i] = SumW'(fire_q[i] && (32'(fire_cls_q[i]) == c));
        end
        for (int i = 0; i < NumInc; i++) node[NumPulse+i] = SumW'(inc_q[i][c]);
        for (int l = 0; l < TreeLevels; l++) begin
          for (int i = 0; i < (TreeN >> (l + 1)); i++) node[i] = node[2*i] + node[2*i+1];
        end
        sum_q[c] <= node[0];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      count  <= '0;
    end else begin
      for (int c = 0; c < NumErrClasses; c++) begin
        logic [CountW:0] next;
        next = {1'b0, count[c]} + (CountW + 1)'(sum_q[c]);
        status[c] <= (status[c] && !status_clear[c]) || (sum_q[c] != '0);
        if (count_clear[c]) count[c] <= '0;
        else if (next[CountW]) count[c] <= '1;
        else count[c] <= next[CountW-1:0];
      end
    end
  end

  // ==========================================================================
  // First-error capture
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid <= 1'b0;
      first       <= '0;
    end else if (first_clear) begin
      first_valid <= 1'b0;
      first       <= '0;
    end else if (take_q && !first_valid) begin
      first_valid <= 1'b1;
      first       <= take_ev_q;
    end
  end

  // ==========================================================================
  // Log FIFO
  // ==========================================================================

  err_event_t               log_mem  [ErrLogDepth];
  logic       [LogPtrW-1:0] wr_ptr_q;
  logic       [LogPtrW-1:0] rd_ptr_q;
  logic                     pop;
  logic                     push;

  // a pop frees room for an event arriving in the same cycle
  assign pop  = log_pop && (log_count != '0);
  assign push = take_q && (log_count != ErrLogCountW'(ErrLogDepth) || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      log_count    <= '0;
      log_overflow <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      log_count <= log_count + ErrLogCountW'(push) - ErrLogCountW'(pop);
      if ((take_q && !push) || lost_q) log_overflow <= 1'b1;
      else if (overflow_clear) log_overflow <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) log_mem[wr_ptr_q] <= take_ev_q;
  end

  assign log_valid = (log_count != '0);
  assign log_head  = log_valid ? log_mem[rd_ptr_q] : '0;

endmodule
