// ============================================================================
// eyd_ingress_chk.sv : ingress handshake and queue checks
// ============================================================================

// Port types of the top-level units are passed as plain vectors, so that
// this file builds without the top package in slice-only file lists.
module eyd_ingress_chk
  import eyd_pkg::*;
#(
    parameter  int unsigned DmaW      = 8,
    parameter  int unsigned ErspW     = 8,
    parameter  int unsigned PlaneKind = 0,
    parameter  int unsigned Depth     = 2,
    localparam int unsigned CountW    = $clog2(Depth + 1)
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_ready,
    input logic                    hold,
    input logic                    cut,
    input logic                    first,
    input logic                    req_held,
    input logic                    msg_valid,
    input logic                    msg_ready,
    input msg_t                    msg,
    input logic                    msg_dup,
    input logic                    dma_valid,
    input logic                    dma_ready,
    input logic       [  DmaW-1:0] dma,
    input logic                    ersp_valid,
    input logic                    ersp_ready,
    input logic       [ ErspW-1:0] ersp,
    input logic                    err_valid,
    input logic                    err_ready,
    input err_event_t              err_ev,
    input logic                    push,
    input logic                    push_ready,
    input logic                    ersp_push,
    input logic       [CountW-1:0] queue_count
);

  // no beat is taken in reset or during a tag sweep
  a_ready_reset :
  assert property (@(posedge clk) !rst_n |-> !in_ready);
  a_ready_hold :
  assert property (@(posedge clk) hold |-> !in_ready);

  // a message cut by the agent's reset leaves nothing behind
  a_cut_ready :
  assert property (@(posedge clk) cut |-> !in_ready);
  a_cut_clear :
  assert property (@(posedge clk) disable iff (!rst_n) cut |=> first);
  a_cut_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cut && !msg_valid && !ersp_valid |=> !req_held);

  // handshakes
  a_msg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && !msg_ready |=> msg_valid && $stable(
      msg
  ));
  a_dma_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dma_valid && !dma_ready |=> dma_valid && $stable(
      dma
  ));
  a_ersp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ersp_valid && !ersp_ready |=> ersp_valid && $stable(
      ersp
  ));
  a_err_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   err_valid && !err_ready |=> err_valid && $stable(
      err_ev
  ));

  // a message carries data exactly when its opcode does
  a_msg_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid |-> msg.has_data == (msg.opcode inside {OP_PUTM, OP_DATA,
                                                                     OP_INV_SET_DATA}));

  // a duplicate mark is never taken back while its request waits
  a_dup_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
                   msg_valid && !msg_ready && msg_dup |=> msg_dup);

  // queue and error response register
  a_queue_level :
  assert property (@(posedge clk) disable iff (!rst_n) queue_count <= CountW'(Depth));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_ready);
  a_ersp_room :
  assert property (@(posedge clk) disable iff (!rst_n) ersp_push |-> !ersp_valid);

  // The response plane is ready whenever its queue has room, outside reset,
  // a tag sweep and the cut of a release. Nothing of the request plane or of
  // an output enters, and the crossbar drains the queue (eyd_xbar_rsp_chk).
  localparam int unsigned KindRsp = 1;

  if (PlaneKind == KindRsp) begin : g_rsp
    a_rsp_ready :
    assert property (@(posedge clk)
                     in_ready == (rst_n && !hold && !cut && queue_count != CountW'(Depth)));
    a_rsp_no_ersp :
    assert property (@(posedge clk) disable iff (!rst_n) !ersp_valid);
  end

endmodule

bind eyd_ingress eyd_ingress_chk #(
    .DmaW     ($bits(dma)),
    .ErspW    ($bits(ersp)),
    .PlaneKind(int'(Plane)),
    .Depth    (QueueDepth)
) u_ingress_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .in_ready   (in_ready),
    .hold       (hold),
    .cut        (cut),
    .first      (first),
    .req_held   (req_held),
    .msg_valid  (msg_valid),
    .msg_ready  (msg_ready),
    .msg        (msg),
    .msg_dup    (msg_dup),
    .dma_valid  (dma_valid),
    .dma_ready  (dma_ready),
    .dma        (dma),
    .ersp_valid (ersp_valid),
    .ersp_ready (ersp_ready),
    .ersp       (ersp),
    .err_valid  (err_valid),
    .err_ready  (err_ready),
    .err_ev     (err_ev),
    .push       (push),
    .push_ready (push_ready),
    .ersp_push  (ersp_push),
    .queue_count(queue_count)
);
