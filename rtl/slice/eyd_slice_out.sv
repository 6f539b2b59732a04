// ============================================================================
// eyd_slice_out.sv : slice output stage O
// ============================================================================

module eyd_slice_out
  import eyd_pkg::*;
#(
    localparam int unsigned Depth = 2
) (
    input logic clk,
    input logic rst_n,

    output logic pipe_adv,

    // pushes from D2, never refused while pipe_adv is high
    input logic          fwd_push,
    input fwd_t          fwd_push_msg,
    input logic          rsp_push,
    input rsp_t          rsp_push_msg,
    input logic          dma_push,
    input dma_line_rsp_t dma_push_msg,

    // responses sent by the fill path
    eyd_chan_if.rx fill_rsp,
    eyd_chan_if.rx fill_dma,

    output logic fwd_valid,
    input  logic fwd_ready,
    output fwd_t fwd_msg,

    output logic rsp_valid,
    input  logic rsp_ready,
    output rsp_t rsp_msg,

    output logic          dma_rsp_valid,
    input  logic          dma_rsp_ready,
    output dma_line_rsp_t dma_rsp_msg,

    // closing messages in the output queues, for the duplicate check
    output close_t [2*Depth-1:0] held_close
);

  localparam int unsigned CountW = $clog2(Depth + 1);

  logic [CountW-1:0] fwd_count;
  logic [CountW-1:0] rsp_count;
  logic [CountW-1:0] dma_count;

  // D2 pushes only while pipe_adv shows room, so the ready outputs carry nothing
  /* verilator lint_off UNUSEDSIGNAL */
  logic              fwd_in_ready;
  logic              rsp_in_ready;
  logic              dma_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // decoded from the registered counts, so the stall starts close to a flop
  assign pipe_adv = (fwd_count != CountW'(Depth)) && (rsp_count != CountW'(Depth)) &&
                    (dma_count != CountW'(Depth));

  // ==========================================================================
  // Forward plane
  // ==========================================================================

  logic [Depth-1:0] fwd_slot_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the duplicate check reads opcode, dest and addr
  fwd_t [Depth-1:0] fwd_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  eyd_fifo_peek #(
      .Width($bits(fwd_t)),
      .Depth(Depth)
  ) u_fwd_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (fwd_push),
      .in_ready  (fwd_in_ready),
      .in_data   (fwd_push_msg),
      .out_valid (fwd_valid),
      .out_ready (fwd_ready),
      .out_data  (fwd_msg),
      .count     (fwd_count),
      .slot_valid(fwd_slot_valid),
      .slot_data (fwd_slot),
      .slot_set  ('0)
  );

  // ==========================================================================
  // Response plane
  // ==========================================================================

  logic rsp_q_valid;
  logic rsp_q_ready;
  rsp_t rsp_q_msg;

  logic [Depth-1:0] rsp_slot_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the duplicate check reads opcode, dest and addr
  rsp_t [Depth-1:0] rsp_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  eyd_fifo_peek #(
      .Width($bits(rsp_t)),
      .Depth(Depth)
  ) u_rsp_fifo (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (rsp_push),
      .in_ready  (rsp_in_ready),
      .in_data   (rsp_push_msg),
      .out_valid (rsp_q_valid),
      .out_ready (rsp_q_ready),
      .out_data  (rsp_q_msg),
      .count     (rsp_count),
      .slot_valid(rsp_slot_valid),
      .slot_data (rsp_slot),
      .slot_set  ('0)
  );

  // ==========================================================================
  // Closing messages
  // ==========================================================================

  // Every response to an agent closes its request except the error response
  // of a duplicate. A fill response is covered by its tracker until taken.
  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      held_close[i].valid       = rsp_slot_valid[i] && !rsp_slot[i].dup_err;
      held_close[i].agent       = rsp_slot[i].dest;
      held_close[i].line        = rsp_slot[i].addr[AddrW-1:LineOffW];
      held_close[Depth+i].valid = fwd_slot_valid[i] && (fwd_slot[i].opcode == OP_PUT_ACK);
      held_close[Depth+i].agent = agent_of_mask(fwd_slot[i].dest);
      held_close[Depth+i].line  = fwd_slot[i].addr[AddrW-1:LineOffW];
    end
  end

  eyd_slice_out_merge #(
      .T(rsp_t)
  ) u_rsp_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_valid(rsp_q_valid),
      .pipe_ready(rsp_q_ready),
      .pipe_msg  (rsp_q_msg),
      .fill_valid(fill_rsp.valid),
      .fill_ready(fill_rsp.ready),
      .fill_msg  (fill_rsp.msg),
      .out_valid (rsp_valid),
      .out_ready (rsp_ready),
      .out_msg   (rsp_msg)
  );

  // ==========================================================================
  // DMA responses
  // ==========================================================================

  logic          dma_q_valid;
  logic          dma_q_ready;
  dma_line_rsp_t dma_q_msg;

  eyd_fifo #(
      .Width($bits(dma_line_rsp_t)),
      .Depth(Depth)
  ) u_dma_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dma_push),
      .in_ready (dma_in_ready),
      .in_data  (dma_push_msg),
      .out_valid(dma_q_valid),
      .out_ready(dma_q_ready),
      .out_data (dma_q_msg),
      .count    (dma_count)
  );

  eyd_slice_out_merge #(
      .T(dma_line_rsp_t)
  ) u_dma_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .pipe_valid(dma_q_valid),
      .pipe_ready(dma_q_ready),
      .pipe_msg  (dma_q_msg),
      .fill_valid(fill_dma.valid),
      .fill_ready(fill_dma.ready),
      .fill_msg  (fill_dma.msg),
      .out_valid (dma_rsp_valid),
      .out_ready (dma_rsp_ready),
      .out_msg   (dma_rsp_msg)
  );

endmodule
