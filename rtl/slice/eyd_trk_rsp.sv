// ============================================================================
// eyd_trk_rsp.sv : inbound response matching for the tracker file
// ============================================================================

module eyd_trk_rsp
  import eyd_pkg::*;
#(
    parameter int unsigned              Sets    = SetsFull,
    parameter logic        [SliceW-1:0] SliceId = '0
) (
    input logic clk,
    input logic rst_n,

    input logic                 rsp_valid,
    input msg_t                 rsp_msg,
    input logic [NumAgents-1:0] fence,

    // tracker state
    input logic [NumTrackers-1:0]                trk_waiting,
    input logic [NumTrackers-1:0]                trk_recall,
    input logic [NumTrackers-1:0][NumAgents-1:0] trk_pending,
    input logic [NumTrackers-1:0]                trk_owner_valid,
    input logic [NumTrackers-1:0][   AgentW-1:0] trk_owner,
    input logic [NumTrackers-1:0][LineAddrW-1:0] trk_line,

    // intake stage holds Data, which claims the line buffer write port
    output logic lb_claim,

    output logic                 accept,
    output logic [     TrkW-1:0] accept_id,
    output logic [NumAgents-1:0] accept_agent,
    output logic                 accept_data,
    output logic                 data_dirty,
    output logic                 data_poison,
    output logic [    LineW-1:0] data,
    output logic [ LineParW-1:0] parity,

    // Inv-Set data of a live set recall, written to memory by the slice
    output logic                 set_data_valid,
    output logic [LineAddrW-1:0] set_data_line,
    output logic [  SourceW-1:0] set_data_source,

    output logic       unexpected,
    output err_event_t unexpected_ev
);

  localparam int unsigned SetIdxW = $clog2(Sets);

  logic            held_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // partition, grant and has_data play no part in matching
  msg_t            held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [TrkW-1:0] id;
  logic            slice_ok;
  logic            from_agent;
  logic            sender_pending;
  logic            line_ok;
  logic            owner_ok;
  logic            inv_ack_ok;
  logic            data_ok;
  logic            set_ack_ok;
  logic            set_data_ok;
  logic            own_slice;
  logic            same_set;

  // ==========================================================================
  // Intake register
  // ==========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) held_valid <= 1'b0;
    else held_valid <= rsp_valid;
  end

  always_ff @(posedge clk) begin
    if (rsp_valid) held <= rsp_msg;
  end

  // ==========================================================================
  // Match against the named tracker
  // ==========================================================================

  assign id = held.tid[TrkW-1:0];
  assign slice_ok = (held.tid[TagIdW-1:TrkW] == SliceId);
  assign from_agent = (held.source < SourceW'(NumAgents));
  assign sender_pending = from_agent && trk_pending[id][held.source[AgentW-1:0]]
                          && !fence[held.source[AgentW-1:0]];
  assign line_ok = (held.addr[AddrW-1:LineOffW] == trk_line[id]);
  assign owner_ok = trk_owner_valid[id] && (trk_owner[id] == held.source[AgentW-1:0]);

  assign inv_ack_ok = (held.opcode == OP_INV_ACK) && line_ok && !trk_recall[id];
  assign data_ok = (held.opcode == OP_DATA) && line_ok && owner_ok && !trk_recall[id];
  assign set_ack_ok = (held.opcode == OP_INV_SET_ACK) && trk_recall[id];

  // A recall tracker's line carries the set index in its low bits. A line of
  // the same set index that hashes to another slice is outside the recall.
  assign own_slice = (slice_of(held.addr) == SliceId);
  assign same_set = own_slice && (held.addr[LineOffW+:SetIdxW] == trk_line[id][SetIdxW-1:0]);
  assign set_data_ok = (held.opcode == OP_INV_SET_DATA) && trk_recall[id] && same_set;

  assign accept = held_valid && slice_ok && trk_waiting[id] && sender_pending
                  && (inv_ack_ok || data_ok || set_ack_ok);
  assign set_data_valid = held_valid && slice_ok && trk_waiting[id] && sender_pending
                          && set_data_ok;
  assign set_data_line = held.addr[AddrW-1:LineOffW];
  assign set_data_source = held.source;
  assign unexpected = held_valid && !accept && !set_data_valid;

  assign accept_id = id;
  assign accept_agent = NumAgents'(1) << held.source[AgentW-1:0];
  assign accept_data = accept && data_ok;
  assign data_dirty = held.dirty;
  assign data_poison = held.poison;
  assign data = held.data;
  assign parity = held.parity;

  // any Data claims the port, so allocation does not wait on the match
  assign lb_claim = held_valid && (held.opcode == OP_DATA);

  // ==========================================================================
  // Error event
  // ==========================================================================

  // A response of an agent fenced in this slice is dropped as fenced,
  // whatever else is wrong with it.
  logic sender_fenced;

  assign sender_fenced = from_agent && fence[held.source[AgentW-1:0]];

  always_comb begin
    unexpected_ev              = '0;
    unexpected_ev.cls          = ERR_UNEXPECTED;
    unexpected_ev.source       = held.source;
    unexpected_ev.source_valid = 1'b1;
    unexpected_ev.slice        = SliceId;
    unexpected_ev.slice_valid  = 1'b1;
    unexpected_ev.addr         = held.addr;
    unexpected_ev.syndrome     = {held.tid, held.opcode};
    if (sender_fenced) begin
      unexpected_ev.cls      = ERR_FENCED;
      unexpected_ev.syndrome = SyndromeW'(held.opcode);
    end
  end

endmodule
