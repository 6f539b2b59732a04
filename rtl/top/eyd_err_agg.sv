// ============================================================================
// eyd_err_agg.sv : error event merge, counters, capture and log
// ============================================================================

module eyd_err_agg
  import eyd_pkg::*;
#(
    parameter int unsigned NumSrc = 8
) (
    input logic clk,
    input logic rst_n,

    // events from every unit
    input  logic       [NumSrc-1:0] ev_valid,
    output logic       [NumSrc-1:0] ev_ready,
    input  err_event_t              ev      [NumSrc],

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
    output logic       [              4:0]       log_count,
    output logic                                 log_overflow
);

  localparam int unsigned LogDepth = 16;
  localparam int unsigned LogPtrW = 4;

  // ==========================================================================
  // Merge, one event per cycle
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

  always_ff @(posedge clk) begin
    if (!rst_n) take_q <= 1'b0;
    else take_q <= (grant != '0);
  end

  always_ff @(posedge clk) begin
    if (grant != '0) take_ev_q <= pick;
  end

  // ==========================================================================
  // Status and counters
  // ==========================================================================

  logic [NumErrClasses-1:0] hit;

  always_comb begin
    hit = '0;
    if (take_q) hit[take_ev_q.cls] = 1'b1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status <= '0;
      count  <= '0;
    end else begin
      status <= (status & ~status_clear) | hit;
      for (int unsigned c = 0; c < NumErrClasses; c++) begin
        if (count_clear[c]) count[c] <= '0;
        else if (hit[c] && count[c] != '1) count[c] <= count[c] + 1'b1;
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

  err_event_t               log_mem  [LogDepth];
  logic       [LogPtrW-1:0] wr_ptr_q;
  logic       [LogPtrW-1:0] rd_ptr_q;
  logic                     pop;
  logic                     push;

  // a pop frees room for an event arriving in the same cycle
  assign pop  = log_pop && (log_count != '0);
  assign push = take_q && (log_count != 5'(LogDepth) || pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      log_count    <= '0;
      log_overflow <= 1'b0;
    end else begin
      if (push) wr_ptr_q <= wr_ptr_q + 1'b1;
      if (pop) rd_ptr_q <= rd_ptr_q + 1'b1;
      log_count <= log_count + 5'(push) - 5'(pop);
      if (take_q && !push) log_overflow <= 1'b1;
      else if (overflow_clear) log_overflow <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (push) log_mem[wr_ptr_q] <= take_ev_q;
  end

  assign log_valid = (log_count != '0);
  assign log_head  = log_valid ? log_mem[rd_ptr_q] : '0;

endmodule
