// ============================================================================
// eyd_egress.sv : outbound message queue, beat split and drain fence
// ============================================================================

module eyd_egress
  import eyd_pkg::*;
  import eyd_top_pkg::*;
#(
    parameter int unsigned NumIn = 4,
    parameter bit          Drain = 1'b1,
    parameter int unsigned Port  = 0,
    parameter bit          Plane = 1'b0   // 0 forward, 1 response out
) (
    input logic clk,
    input logic rst_n,

    // messages from slices and ingress
    input  logic     [NumIn-1:0] in_valid,
    output logic     [NumIn-1:0] in_ready,
    input  out_msg_t             in_msg  [NumIn],

    // port plane
    output logic                out_valid,
    input  logic                out_ready,
    output logic [   BeatW-1:0] out_data,
    output logic [BeatParW-1:0] out_parity,
    output logic                out_last,

    // closing messages held, for the duplicate check
    output close_t [EgressDepth-1:0] held_close,

    // a message still waits, for the release of a fence
    output logic queued,

    // drain rule
    input  logic [TimeoutW-1:0] timeout,
    input  logic                fenced,
    input  logic                releasing,
    output logic                drain_fence,

    // error record, count pulse and lost record
    output logic       err_valid,
    input  logic       err_ready,
    output err_event_t err_ev,
    output logic       err_fire,
    output logic       err_lost
);

  localparam int unsigned QueueDepth = EgressDepth;
  localparam int unsigned MsgW = $bits(out_msg_t);
  localparam int unsigned CountW = $clog2(QueueDepth + 1);
  localparam int unsigned DrainW = TimeoutW + 1;
  localparam int unsigned DrainStep = 16;

  typedef enum logic [1:0] {
    BEAT_HDR   = 2'd0,
    BEAT_DATA0 = 2'd1,
    BEAT_DATA1 = 2'd2
  } beat_e;

  // ==========================================================================
  // Input arbitration
  // ==========================================================================

  logic     [NumIn-1:0] grant;
  logic                 push;
  logic                 push_ready;
  out_msg_t             push_msg;

  // The grant moves on with every message taken, a dropped one included, so
  // a plane that drops takes its inputs in turn.
  eyd_rr_arb #(
      .N(NumIn)
  ) u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .req    (in_valid),
      .advance(in_ready != '0),
      .gnt    (grant)
  );

  always_comb begin
    push_msg = '0;
    for (int unsigned i = 0; i < NumIn; i++) begin
      if (grant[i]) push_msg = in_msg[i];
    end
  end

  // The forward plane of a fenced agent drops every new message. Its
  // response plane waits for a queue place as for an unfenced agent, so an
  // agent that takes beats gets every error response, and drops a message
  // that finds the queue full only once the drain counter shows that the
  // agent has stopped. From the start of its release both planes drop every
  // message, because the agent has been reset and must not see them
  // afterwards.
  logic discard;
  logic rsp_drop;
  logic taking;
  logic stopped_q;

  assign discard  = Drain && ((fenced && !Plane) || releasing);
  assign rsp_drop = Drain && fenced && Plane && stopped_q;
  assign taking   = push_ready || discard || rsp_drop;
  assign push     = (grant != '0) && push_ready && !discard;
  assign in_ready = taking ? grant : '0;

  // ==========================================================================
  // Message queue
  // ==========================================================================

  logic                      head_valid;
  logic                      head_pop;
  out_msg_t                  head;
  logic     [    CountW-1:0] count;

  logic     [QueueDepth-1:0] slot_valid;
  out_msg_t [QueueDepth-1:0] slot_msg;

  eyd_fifo_peek #(
      .Width(MsgW),
      .Depth(QueueDepth)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (push),
      .in_ready  (push_ready),
      .in_data   (push_msg),
      .out_valid (head_valid),
      .out_ready (head_pop),
      .out_data  (head),
      .count     (count),
      .slot_valid(slot_valid),
      .slot_data (slot_msg),
      .slot_set  ('0)
  );

  assign queued = head_valid;

  // ==========================================================================
  // Closing messages
  // ==========================================================================

  // Data and error responses end the request they answer, except the error
  // response of a duplicate. On the forward plane only a Put-Ack does.
  // verilator lint_off UNUSEDSIGNAL
  // only the header fields that name the request are read
  function automatic close_t close_of(logic valid, out_msg_t m);
    close_t c;
    c.agent = AgentW'(Port);
    c.line  = m.addr[AddrW-1:LineOffW];
    if (Plane) begin
      c.valid = valid && ((m.opcode == OP_DATA_RSP) || ((m.opcode == OP_ERR_RSP) && !m.dup_err));
    end else begin
      c.valid = valid && (m.opcode == OP_PUT_ACK);
    end
    return c;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      held_close[i] = close_of(slot_valid[i], slot_msg[i]);
    end
  end

  // ==========================================================================
  // Beat split
  // ==========================================================================

  beat_e             beat_q;
  logic              offered_q;
  logic              beat_taken;
  logic              flush;
  logic  [BeatW-1:0] hdr_beat;

  // Queued messages are dropped unless already offered. A header on the
  // port stays until taken, so a fence or release never withdraws it.
  assign flush      = discard && head_valid && (beat_q == BEAT_HDR) && !offered_q;
  assign hdr_beat   = BeatW'(hdr_of(head));
  assign out_valid  = head_valid && !flush;
  assign out_last   = !head.has_data || (beat_q == BEAT_DATA1);
  assign beat_taken = out_valid && out_ready;
  assign head_pop   = flush || (beat_taken && out_last);

  always_comb begin
    case (beat_q)
      BEAT_DATA0: begin
        out_data   = head.data[0+:BeatW];
        out_parity = head.parity[0+:BeatParW];
      end
      BEAT_DATA1: begin
        out_data   = head.data[BeatW+:BeatW];
        out_parity = head.parity[BeatParW+:BeatParW];
      end
      default: begin
        out_data   = hdr_beat;
        out_parity = beat_parity(hdr_beat);
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_q    <= BEAT_HDR;
      offered_q <= 1'b0;
    end else begin
      if (beat_taken) begin
        if (out_last) beat_q <= BEAT_HDR;
        else if (beat_q == BEAT_HDR) beat_q <= BEAT_DATA0;
        else beat_q <= BEAT_DATA1;
      end
      offered_q <= out_valid && !out_ready;
    end
  end

  // ==========================================================================
  // Drain counter and fence
  // ==========================================================================

  logic [DrainW-1:0] drain_q;
  logic              stuck;
  logic              trip;
  logic              tripped_q;

  assign stuck = (count == CountW'(QueueDepth)) && out_valid && !out_ready;
  assign trip  = Drain && !fenced && !tripped_q && (drain_q >= DrainW'(timeout));

  // The forward-plane counter rests while the agent is fenced. The
  // response-plane counter runs on until the release, because it decides
  // when that plane may drop, but it never trips a fenced agent. Both are
  // cleared from the start of the release. A trip holds the counter until
  // its fence is in force.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain_q   <= '0;
      tripped_q <= 1'b0;
    end else if (fenced && (!Plane || releasing)) begin
      drain_q   <= '0;
      tripped_q <= 1'b0;
    end else if (trip) begin
      tripped_q <= 1'b1;
    end else if (!tripped_q) begin
      if (beat_taken) begin
        drain_q <= (drain_q > DrainW'(DrainStep)) ? drain_q - DrainW'(DrainStep) : '0;
      end else if (stuck && drain_q != '1) begin
        drain_q <= drain_q + 1'b1;
      end
    end else if (fenced) begin
      tripped_q <= 1'b0;
    end
  end

  // stopped agent, until the release
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stopped_q <= 1'b0;
    end else if (!fenced || releasing) begin
      stopped_q <= 1'b0;
    end else if (Plane && (drain_q >= DrainW'(timeout))) begin
      stopped_q <= 1'b1;
    end
  end

  assign drain_fence = trip;

  logic err_free;
  logic err_load;

  assign err_free = !err_valid || err_ready;
  assign err_load = trip && err_free;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      err_valid <= 1'b0;
      err_fire  <= 1'b0;
      err_lost  <= 1'b0;
    end else begin
      if (err_load) err_valid <= 1'b1;
      else if (err_ready) err_valid <= 1'b0;
      err_fire <= trip;
      err_lost <= trip && !err_free;
    end
  end

  always_ff @(posedge clk) begin
    if (err_load) begin
      err_ev.cls          <= ERR_EGRESS_TIMEOUT;
      err_ev.source       <= SourceW'(Port);
      err_ev.source_valid <= 1'b1;
      err_ev.slice        <= '0;
      err_ev.slice_valid  <= 1'b0;
      err_ev.addr         <= head.addr;
      err_ev.syndrome     <= SyndromeW'(Plane);
    end
  end

endmodule
