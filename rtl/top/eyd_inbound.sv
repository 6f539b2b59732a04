// ============================================================================
// eyd_inbound.sv : ingress of every agent and DMA port
// ============================================================================

module eyd_inbound
  import eyd_pkg::*;
  import eyd_top_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // configuration, port hold and the start of each agent's release
    input cfg_t                 cfg,
    input logic                 ports_hold,
    input logic [NumAgents-1:0] rel_begin,

    // closing messages toward each agent, held in and taken by its egress
    input close_t [NumAgents-1:0][ NumHeldClose-1:0] held_close,
    input close_t [NumAgents-1:0][NumTakenClose-1:0] taken_close,

    // request plane in
    input  logic [NumAgents-1:0]               req_valid,
    output logic [NumAgents-1:0]               req_ready,
    input  logic [NumAgents-1:0][   BeatW-1:0] req_data,
    input  logic [NumAgents-1:0][BeatParW-1:0] req_parity,
    input  logic [NumAgents-1:0]               req_last,

    // response plane in
    input  logic [NumAgents-1:0]               rsp_in_valid,
    output logic [NumAgents-1:0]               rsp_in_ready,
    input  logic [NumAgents-1:0][   BeatW-1:0] rsp_in_data,
    input  logic [NumAgents-1:0][BeatParW-1:0] rsp_in_parity,
    input  logic [NumAgents-1:0]               rsp_in_last,

    // DMA request plane in
    input  logic [NumDmaPorts-1:0]               dma_req_valid,
    output logic [NumDmaPorts-1:0]               dma_req_ready,
    input  logic [NumDmaPorts-1:0][   BeatW-1:0] dma_req_data,
    input  logic [NumDmaPorts-1:0][BeatParW-1:0] dma_req_parity,
    input  logic [NumDmaPorts-1:0]               dma_req_last,

    // requests and responses toward the crossbar
    output logic [NumAgents-1:0] req_msg_valid,
    input  logic [NumAgents-1:0] req_msg_ready,
    output msg_t                 req_msg      [NumAgents],
    output logic [NumAgents-1:0] req_msg_dup,
    output logic [NumAgents-1:0] rsp_msg_valid,
    input  logic [NumAgents-1:0] rsp_msg_ready,
    output msg_t                 rsp_msg      [NumAgents],

    // DMA requests toward the DMA ports
    output logic    [NumDmaPorts-1:0] dma_in_valid,
    input  logic    [NumDmaPorts-1:0] dma_in_ready,
    output dma_in_t                   dma_in      [NumDmaPorts],

    // error responses toward the egress, and requests held per agent
    output logic     [NumAgents-1:0] ersp_valid,
    input  logic     [NumAgents-1:0] ersp_ready,
    output out_msg_t                 ersp      [NumAgents],
    output logic     [NumAgents-1:0] req_held,

    // error records, request plane, then response plane, then DMA plane
    output logic       [NumIngress-1:0] err_valid,
    input  logic       [NumIngress-1:0] err_ready,
    output err_event_t                  err_ev      [NumIngress],
    output logic       [NumIngress-1:0] err_fire,
    output err_class_e                  err_fire_cls[NumIngress],
    output logic       [NumIngress-1:0] err_lost
);

  localparam int unsigned ErrReq = 0;
  localparam int unsigned ErrRsp = ErrReq + NumAgents;
  localparam int unsigned ErrDma = ErrRsp + NumAgents;

  for (genvar a = 0; a < NumAgents; a++) begin : g_agent_in
    logic     unused_dma_valid;
    dma_in_t  unused_dma;
    logic     unused_rsp_ersp_valid;
    out_msg_t unused_rsp_ersp;
    logic     unused_rsp_dup;
    logic     unused_rsp_held;

    eyd_ingress #(
        .Plane(PLANE_REQ),
        .Port (a)
    ) u_req_in (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (req_valid[a]),
        .in_ready    (req_ready[a]),
        .in_data     (req_data[a]),
        .in_parity   (req_parity[a]),
        .in_last     (req_last[a]),
        .cfg         (cfg),
        .hold        (ports_hold),
        .abandon     (rel_begin[a]),
        .close_held  (held_close[a]),
        .close_taken (taken_close[a]),
        .msg_valid   (req_msg_valid[a]),
        .msg_ready   (req_msg_ready[a]),
        .msg         (req_msg[a]),
        .msg_dup     (req_msg_dup[a]),
        .dma_valid   (unused_dma_valid),
        .dma_ready   (1'b0),
        .dma         (unused_dma),
        .ersp_valid  (ersp_valid[a]),
        .ersp_ready  (ersp_ready[a]),
        .ersp        (ersp[a]),
        .req_held    (req_held[a]),
        .err_valid   (err_valid[ErrReq+a]),
        .err_ready   (err_ready[ErrReq+a]),
        .err_ev      (err_ev[ErrReq+a]),
        .err_fire    (err_fire[ErrReq+a]),
        .err_fire_cls(err_fire_cls[ErrReq+a]),
        .err_lost    (err_lost[ErrReq+a])
    );

    logic    unused_rsp_dma_valid;
    dma_in_t unused_rsp_dma;

    eyd_ingress #(
        .Plane(PLANE_RSP),
        .Port (a)
    ) u_rsp_in (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (rsp_in_valid[a]),
        .in_ready    (rsp_in_ready[a]),
        .in_data     (rsp_in_data[a]),
        .in_parity   (rsp_in_parity[a]),
        .in_last     (rsp_in_last[a]),
        .cfg         (cfg),
        .hold        (ports_hold),
        .abandon     (rel_begin[a]),
        .close_held  ('0),
        .close_taken ('0),
        .msg_valid   (rsp_msg_valid[a]),
        .msg_ready   (rsp_msg_ready[a]),
        .msg         (rsp_msg[a]),
        .msg_dup     (unused_rsp_dup),
        .dma_valid   (unused_rsp_dma_valid),
        .dma_ready   (1'b0),
        .dma         (unused_rsp_dma),
        .ersp_valid  (unused_rsp_ersp_valid),
        .ersp_ready  (1'b0),
        .ersp        (unused_rsp_ersp),
        .req_held    (unused_rsp_held),
        .err_valid   (err_valid[ErrRsp+a]),
        .err_ready   (err_ready[ErrRsp+a]),
        .err_ev      (err_ev[ErrRsp+a]),
        .err_fire    (err_fire[ErrRsp+a]),
        .err_fire_cls(err_fire_cls[ErrRsp+a]),
        .err_lost    (err_lost[ErrRsp+a])
    );
  end

  for (genvar p = 0; p < NumDmaPorts; p++) begin : g_dma_in
    logic     unused_msg_valid;
    msg_t     unused_msg;
    logic     unused_msg_dup;
    logic     unused_ersp_valid;
    out_msg_t unused_ersp;
    logic     unused_held;

    eyd_ingress #(
        .Plane(PLANE_DMA),
        .Port (p)
    ) u_dma_in (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (dma_req_valid[p]),
        .in_ready    (dma_req_ready[p]),
        .in_data     (dma_req_data[p]),
        .in_parity   (dma_req_parity[p]),
        .in_last     (dma_req_last[p]),
        .cfg         (cfg),
        .hold        (ports_hold),
        .abandon     (1'b0),
        .close_held  ('0),
        .close_taken ('0),
        .msg_valid   (unused_msg_valid),
        .msg_ready   (1'b0),
        .msg         (unused_msg),
        .msg_dup     (unused_msg_dup),
        .dma_valid   (dma_in_valid[p]),
        .dma_ready   (dma_in_ready[p]),
        .dma         (dma_in[p]),
        .ersp_valid  (unused_ersp_valid),
        .ersp_ready  (1'b0),
        .ersp        (unused_ersp),
        .req_held    (unused_held),
        .err_valid   (err_valid[ErrDma+p]),
        .err_ready   (err_ready[ErrDma+p]),
        .err_ev      (err_ev[ErrDma+p]),
        .err_fire    (err_fire[ErrDma+p]),
        .err_fire_cls(err_fire_cls[ErrDma+p]),
        .err_lost    (err_lost[ErrDma+p])
    );
  end

endmodule
