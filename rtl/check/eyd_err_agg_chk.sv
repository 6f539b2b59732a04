// ============================================================================
// eyd_err_agg_chk.sv : error merge and log FIFO checks
// ============================================================================

module eyd_err_agg_chk
  import eyd_pkg::*;
#(
    parameter int unsigned NumSrc = 8
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [      NumSrc-1:0] ev_valid,
    input logic       [      NumSrc-1:0] ev_ready,
    input err_event_t                    ev       [NumSrc],
    input logic       [ErrLogCountW-1:0] log_count,
    input logic                          log_push,
    input logic                          log_pop,

    input logic [NumErrClasses-1:0]       count_clear,
    input logic [NumErrClasses-1:0][31:0] count
);

  a_one_taken :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ev_ready));
  a_taken_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (ev_ready & ~ev_valid) == '0);

  // log FIFO, no push when full and no pop when empty
  a_log_level :
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= ErrLogCountW'(ErrLogDepth));
  a_log_push :
  assert property (@(posedge clk) disable iff (!rst_n)
                   log_push |-> log_count != ErrLogCountW'(ErrLogDepth) || log_pop);
  a_log_pop :
  assert property (@(posedge clk) disable iff (!rst_n) log_pop |-> log_count != '0);

  // packed copy of the events, because $stable does not take an unpacked element
  logic [NumSrc-1:0][$bits(err_event_t)-1:0] ev_flat;
  always_comb begin
    for (int i = 0; i < NumSrc; i++) ev_flat[i] = ev[i];
  end

  // a counter only grows, and stays at its limit, until it is cleared
  for (genvar c = 0; c < NumErrClasses; c++) begin : g_class
    a_count_grows :
    assert property (@(posedge clk) disable iff (!rst_n) !count_clear[c] |=> count[c] >= $past(
        count[c]
    ));
    a_count_holds :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !count_clear[c] && count[c] == '1 |=> count[c] == '1);
  end

  for (genvar i = 0; i < NumSrc; i++) begin : g_src
    a_ev_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ev_valid[i]));
    a_ev_class :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ev_valid[i] |-> 32'(ev[i].cls) < NumErrClasses);
    a_ev_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     ev_valid[i] && !ev_ready[i] |=> ev_valid[i] && $stable(
        ev_flat[i]
    ));
  end

endmodule

bind eyd_err_agg eyd_err_agg_chk #(
    .NumSrc(NumSrc)
) u_err_agg_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ev_valid (ev_valid),
    .ev_ready (ev_ready),
    .ev       (ev),
    .log_count(log_count),
    .log_push (push),
    .log_pop  (pop),

    .count_clear(count_clear),
    .count      (count)
);
