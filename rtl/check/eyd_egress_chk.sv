// ============================================================================
// eyd_egress_chk.sv : egress beat protocol and drain checks
// ============================================================================

// The queued message type of the egress is passed as a plain vector, so that
// this file builds without the top package in slice-only file lists.
module eyd_egress_chk
  import eyd_pkg::*;
#(
    parameter int unsigned NumIn  = 4,
    parameter int unsigned MsgW   = 8,
    parameter int unsigned Depth  = 2,
    parameter int unsigned CountW = $clog2(Depth + 1),
    parameter int unsigned DrainW = TimeoutW + 1,
    parameter bit          Drain  = 1'b1,
    parameter bit          Plane  = 1'b0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic       [   NumIn-1:0] in_valid,
    input logic       [   NumIn-1:0] in_ready,
    input logic       [    MsgW-1:0] in_msg       [NumIn],
    input logic                      out_valid,
    input logic                      out_ready,
    input logic       [   BeatW-1:0] out_data,
    input logic       [BeatParW-1:0] out_parity,
    input logic                      out_last,
    input logic                      at_header,
    input logic                      at_last_data,
    input logic                      flush,
    input logic                      head_has_data,
    input logic       [  CountW-1:0] count,
    input logic                      push,
    input logic                      head_valid,
    input logic                      head_pop,
    input logic                      err_valid,
    input logic                      err_ready,
    input err_event_t                err_ev,
    input logic                      fenced,
    input logic                      releasing,
    input logic                      stopped,
    input logic                      drain_fence,
    input logic       [  DrainW-1:0] drain_count,
    input logic       [TimeoutW-1:0] timeout
);

  // a beat on the port stays until taken, also when its agent is fenced
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && !out_ready |=>
                   out_valid && $stable(
      out_data
  ) && $stable(
      out_parity
  ) && $stable(
      out_last
  ));

  // a started message is always finished
  a_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) !at_header |-> !flush && out_valid);

  a_length :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid |-> out_last == (!head_has_data || at_last_data));

  a_header_parity :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_valid && at_header |-> out_parity == beat_parity(
      out_data
  ));

  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(in_ready));

  // message queue, no push when full and no pop when empty
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth));
  a_queue_push :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count != CountW'(Depth));
  a_queue_pop :
  assert property (@(posedge clk) disable iff (!rst_n) head_pop |-> head_valid);

  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_valid && !err_ready |=> err_valid && $stable(
      err_ev
  ));

  // ==========================================================================
  // Fenced agent
  // ==========================================================================

  // a fenced agent never logs a second egress timeout
  a_fenced_no_trip :
  assert property (@(posedge clk) disable iff (!rst_n) fenced |-> !drain_fence);

  a_release_counter :
  assert property (@(posedge clk) disable iff (!rst_n) fenced && releasing |=> drain_count == '0);

  if (Drain) begin : g_drain
    // a plane that drops never holds an input
    a_drop_no_stall :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (releasing || (fenced && (!Plane || stopped))) && in_valid != '0 |->
                     in_ready != '0);
  end

  if (Drain && Plane) begin : g_rsp
    // Every message taken by a response plane is queued, also for a fenced
    // agent, until its drain counter has marked it stopped or its release
    // starts.
    a_rsp_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
                     (in_valid & in_ready) != '0 && !releasing && !(fenced && stopped) |->
                     push);

    a_stop_at_limit :
    assert property (@(posedge clk) disable iff (!rst_n)
                     !stopped && !(fenced && !releasing && drain_count >= DrainW'(timeout)) |=>
                     !stopped);

    a_stop_until_release :
    assert property (@(posedge clk) disable iff (!rst_n)
                     stopped && fenced && !releasing |=> stopped || !fenced || releasing);

    a_stop_cleared :
    assert property (@(posedge clk) disable iff (!rst_n) !fenced || releasing |=> !stopped);
  end else begin : g_no_stop
    a_no_stop :
    assert property (@(posedge clk) disable iff (!rst_n) !stopped);
  end

  // packed copy of the inputs, because $stable does not take an unpacked element
  logic [NumIn-1:0][MsgW-1:0] in_flat;
  always_comb begin
    for (int i = 0; i < NumIn; i++) in_flat[i] = in_msg[i];
  end

  for (genvar i = 0; i < NumIn; i++) begin : g_in
    a_in_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
                     in_valid[i] && !in_ready[i] |=> in_valid[i] && $stable(
        in_flat[i]
    ));
  end

endmodule

bind eyd_egress eyd_egress_chk #(
    .NumIn (NumIn),
    .MsgW  (MsgW),
    .Depth (QueueDepth),
    .CountW(CountW),
    .DrainW(DrainW),
    .Drain (Drain),
    .Plane (Plane)
) u_egress_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_msg       (in_msg),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_data     (out_data),
    .out_parity   (out_parity),
    .out_last     (out_last),
    .at_header    (beat_q == BEAT_HDR),
    .at_last_data (beat_q == BEAT_DATA1),
    .flush        (flush),
    .head_has_data(head.has_data),
    .count        (count),
    .push         (push),
    .head_valid   (head_valid),
    .head_pop     (head_pop),
    .err_valid    (err_valid),
    .err_ready    (err_ready),
    .err_ev       (err_ev),
    .fenced       (fenced),
    .releasing    (releasing),
    .stopped      (stopped_q),
    .drain_fence  (drain_fence),
    .drain_count  (drain_q),
    .timeout      (timeout)
);
