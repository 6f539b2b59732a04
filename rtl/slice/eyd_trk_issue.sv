// ============================================================================
// eyd_trk_issue.sv : wake ops and request payload of the trackers
// ============================================================================

module eyd_trk_issue
  import eyd_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // per-tracker state
    input logic [NumTrackers-1:0]                cmpl_req,
    input logic [NumTrackers-1:0]                replay_req,
    input logic [NumTrackers-1:0]                complete,
    input logic [NumTrackers-1:0][LineAddrW-1:0] line_q,
    input logic [NumTrackers-1:0][  SourceW-1:0] source_q,
    input logic [NumTrackers-1:0][     WayW-1:0] way_q,
    input logic [NumTrackers-1:0][NumAgents-1:0] missing_q,
    input logic [NumTrackers-1:0]                data_valid_q,
    input logic [NumTrackers-1:0]                data_dirty_q,
    input logic [NumTrackers-1:0]                data_poison_q,
    input logic [NumTrackers-1:0]                fenced,

    // payload writes
    input logic            alloc_fire,
    input logic [TrkW-1:0] alloc_id,
    /* verilator lint_off UNUSEDSIGNAL */  // payload fields and writeback entry only
    input op_t             alloc_op,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic            vic_valid,
    input logic [TrkW-1:0] vic_id,
    /* verilator lint_off UNUSEDSIGNAL */
    input op_t             vic_op,
    /* verilator lint_on UNUSEDSIGNAL */

    // tracker moved into the wake register this cycle
    output logic            take,
    output logic [TrkW-1:0] take_id,

    output logic wake_valid,
    input  logic wake_ready,
    output op_t  wake_op
);

  localparam int unsigned DmaPortW = $clog2(NumDmaPorts);

  // request fields read only when the tracker wakes
  typedef struct packed {
    logic [OpcodeW-1:0]  opcode;
    logic [TagIdW-1:0]   tid;
    logic [PartW-1:0]    part;
    logic                has_data;
    logic                dma_write;
    logic                dma_coherent;
    logic [DmaPortW-1:0] dma_port;
    logic [DmaSlotW-1:0] dma_slot;
    logic                dma_full_mask;
    maint_op_e           maint_op;
    logic                poison;
  } payload_t;

  localparam int unsigned PayloadW = $bits(payload_t);
  localparam int unsigned ReqW = $clog2(NumReqTrk);
  localparam int unsigned RsvW = $clog2(NumRsvTrk);

  /* verilator lint_off UNUSEDSIGNAL */  // takes a few fields of the op
  function automatic payload_t payload_of(op_t op);
    payload_t p;
    p.opcode        = op.opcode;
    p.tid           = op.tid;
    p.part          = op.part;
    p.has_data      = op.has_data;
    p.dma_write     = op.dma_write;
    p.dma_coherent  = op.dma_coherent;
    p.dma_port      = op.dma_port;
    p.dma_slot      = op.dma_slot;
    p.dma_full_mask = op.dma_full_mask;
    p.maint_op      = op.maint_op;
    p.poison        = op.poison;
    return p;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Wake queue
  // ==========================================================================

  // per-tracker fields of a wake op, the rest is constant or comes later
  typedef struct packed {
    logic [LineAddrW-1:0] line;
    logic [SourceW-1:0]   source;
    logic [WayW-1:0]      way;
    logic                 complete;
    logic [NumAgents-1:0] missing;
    logic                 data_valid;
    logic                 data_dirty;
    logic                 data_poison;
    logic                 fenced;
  } wake_fields_t;

  wake_fields_t [NumTrackers-1:0]            wake_fields;
  wake_fields_t                              wake_held;
  logic         [       TrkW-1:0]            wake_id;
  op_t                                       wake_head;
  logic                                      payload_we;
  logic                                      payload_re;
  logic         [       TrkW-1:0]            payload_raddr;
  logic                                      take_requester;
  logic                                      wake_requester;
  logic         [       RsvW-1:0]            wake_rsv;
  payload_t                                  payload_rdata;
  payload_t                                  wake_payload;
  payload_t     [  NumRsvTrk-1:0]            rsv_payload_q;
  logic         [  NumRsvTrk-1:0][WbIdW-1:0] rsv_wb_id_q;

  // Only the fields that differ per tracker pass the pick. The op is built
  // after the wake register, where the payload joins it too.
  always_comb begin
    for (int i = 0; i < NumTrackers; i++) begin
      wake_fields[i].line        = line_q[i];
      wake_fields[i].source      = source_q[i];
      wake_fields[i].way         = way_q[i];
      wake_fields[i].complete    = complete[i];
      wake_fields[i].missing     = missing_q[i];
      wake_fields[i].data_valid  = data_valid_q[i];
      wake_fields[i].data_dirty  = data_dirty_q[i];
      wake_fields[i].data_poison = data_poison_q[i];
      wake_fields[i].fenced      = fenced[i];
    end
  end

  eyd_trk_wake #(
      .Width($bits(wake_fields_t))
  ) u_wake (
      .clk       (clk),
      .rst_n     (rst_n),
      .cmpl_req  (cmpl_req),
      .replay_req(replay_req),
      .trk_data  (wake_fields),
      .take      (take),
      .take_id   (take_id),
      .wake_valid(wake_valid),
      .wake_ready(wake_ready),
      .wake_id   (wake_id),
      .wake_data (wake_held)
  );

  always_comb begin
    wake_head           = '0;
    wake_head.line      = wake_held.line;
    wake_head.source    = wake_held.source;
    wake_head.trk       = wake_id;
    wake_head.trk_valid = 1'b1;
    wake_head.way       = wake_held.way;
    // a completion that parked on a resource replays as a completion
    if (wake_held.complete) begin
      wake_head.kind                 = OPK_COMPLETE;
      wake_head.rsp.timeout          = |wake_held.missing;
      wake_head.rsp.missing          = wake_held.missing;
      wake_head.rsp.data_valid       = wake_held.data_valid;
      wake_head.rsp.data_dirty       = wake_held.data_dirty;
      wake_head.rsp.data_poison      = wake_held.data_poison;
      wake_head.rsp.requester_fenced = wake_held.fenced;
    end else begin
      wake_head.kind = OPK_REPLAY;
    end
  end

  // ==========================================================================
  // Payload RAM
  // ==========================================================================

  // Requester trackers keep their payload in a RAM of NumReqTrk rows,
  // written at allocation. It is read with the pick, so the data arrives
  // with the wake register, and read again each cycle that the op waits
  // there, because the macro output is only valid after a read. The reserved
  // trackers are also written by victims, which can meet an allocation in
  // one cycle, so their payload stays in flops and the RAM is not read for
  // them.
  assign take_requester = take_id < TrkW'(NumReqTrk);
  assign wake_requester = wake_head.trk < TrkW'(NumReqTrk);
  assign payload_we     = alloc_fire && (alloc_id < TrkW'(NumReqTrk));
  assign payload_re     = take ? take_requester : (wake_valid && wake_requester);
  assign payload_raddr  = take ? take_id : wake_head.trk;

  eyd_ram_1r1w #(
      .Width       (PayloadW),
      .Depth       (NumReqTrk),
      .MacroMinBits(1)
  ) u_payload_ram (
      .clk  (clk),
      .re   (payload_re),
      .raddr(payload_raddr[ReqW-1:0]),
      .rdata(payload_rdata),
      .we   (payload_we),
      .waddr(alloc_id[ReqW-1:0]),
      .wdata(payload_of(alloc_op))
  );

  // reserved payload, written by allocation and by victims
  always_ff @(posedge clk) begin
    for (int r = 0; r < NumRsvTrk; r++) begin
      if (alloc_fire && (alloc_id == TrkW'(NumReqTrk + r)))
        rsv_payload_q[r] <= payload_of(alloc_op);
      if (vic_valid && (vic_id == TrkW'(NumReqTrk + r))) rsv_payload_q[r] <= payload_of(vic_op);
    end
  end

  // writeback entry of each reserved tracker, loaded at every allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsv_wb_id_q <= '0;
    end else begin
      for (int r = 0; r < NumRsvTrk; r++) begin
        if (alloc_fire && (alloc_id == TrkW'(NumReqTrk + r))) rsv_wb_id_q[r] <= alloc_op.wb_id;
        if (vic_valid && (vic_id == TrkW'(NumReqTrk + r))) rsv_wb_id_q[r] <= vic_op.wb_id;
      end
    end
  end

  assign wake_rsv     = RsvW'(wake_head.trk - TrkW'(NumReqTrk));
  assign wake_payload = wake_requester ? payload_rdata : rsv_payload_q[wake_rsv];

  always_comb begin
    wake_op = wake_head;
    wake_op.opcode = wake_payload.opcode;
    wake_op.tid = wake_payload.tid;
    wake_op.part = wake_payload.part;
    wake_op.has_data = wake_payload.has_data;
    wake_op.dma_write = wake_payload.dma_write;
    wake_op.dma_coherent = wake_payload.dma_coherent;
    wake_op.dma_port = wake_payload.dma_port;
    wake_op.dma_slot = wake_payload.dma_slot;
    wake_op.dma_full_mask = wake_payload.dma_full_mask;
    wake_op.maint_op = wake_payload.maint_op;
    wake_op.poison = wake_payload.poison;

    // only a victim tracker, always a reserved one, holds a writeback entry
    wake_op.wb_id = wake_requester ? '0 : rsv_wb_id_q[wake_rsv];
  end

endmodule
