// ============================================================================
// eyd_slice_out.sv : slice output stage O
// ============================================================================

module eyd_slice_out
  import eyd_pkg::*;
(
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
  output dma_line_rsp_t dma_rsp_msg
);

  localparam int unsigned Depth = 2;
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

  // Counts are registers, so the stall leaves a flop and only fans out.
  assign pipe_adv = (fwd_count != CountW'(Depth)) && (rsp_count != CountW'(Depth)) &&
                    (dma_count != CountW'(Depth));

  // ==========================================================================
  // Forward plane
  // ==========================================================================

  eyd_fifo #(
    .Width($bits(fwd_t)),
    .Depth(Depth)
  ) u_fwd_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (fwd_push),
    .in_ready (fwd_in_ready),
    .in_data  (fwd_push_msg),
    .out_valid(fwd_valid),
    .out_ready(fwd_ready),
    .out_data (fwd_msg),
    .count    (fwd_count)
  );

  // ==========================================================================
  // Response plane
  // ==========================================================================

  logic rsp_q_valid;
  logic rsp_q_ready;
  rsp_t rsp_q_msg;

  eyd_fifo #(
    .Width($bits(rsp_t)),
    .Depth(Depth)
  ) u_rsp_fifo (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (rsp_push),
    .in_ready (rsp_in_ready),
    .in_data  (rsp_push_msg),
    .out_valid(rsp_q_valid),
    .out_ready(rsp_q_ready),
    .out_data (rsp_q_msg),
    .count    (rsp_count)
  );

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
