// ============================================================================
// eyd_slice_out_merge.sv : pipeline and fill responses onto one channel
// ============================================================================

module eyd_slice_out_merge #(
    parameter type         T         = logic,
    parameter int unsigned WaitLimit = 8
) (
    input logic clk,
    input logic rst_n,

    input  logic pipe_valid,
    output logic pipe_ready,
    input  T     pipe_msg,

    input  logic fill_valid,
    output logic fill_ready,
    input  T     fill_msg,

    output logic out_valid,
    input  logic out_ready,
    output T     out_msg
);

  localparam int unsigned WaitW = $clog2(WaitLimit + 1);

  logic [WaitW-1:0] fill_wait;
  logic             locked;
  logic             locked_fill;
  logic             pick_fill;
  logic             sel_fill;

  // pipeline first, a fill that has waited its limit goes next
  assign pick_fill  = fill_valid && (!pipe_valid || (fill_wait == WaitW'(WaitLimit)));
  assign sel_fill   = locked ? locked_fill : pick_fill;

  assign out_valid  = sel_fill ? fill_valid : pipe_valid;
  assign out_msg    = sel_fill ? fill_msg : pipe_msg;
  assign pipe_ready = !sel_fill && out_ready;
  assign fill_ready = sel_fill && out_ready;

  // the offered message stays until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locked      <= 1'b0;
      locked_fill <= 1'b0;
    end else begin
      locked      <= out_valid && !out_ready;
      locked_fill <= sel_fill;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_wait <= '0;
    end else if (!fill_valid || fill_ready) begin
      fill_wait <= '0;
    end else if (fill_wait != WaitW'(WaitLimit)) begin
      fill_wait <= fill_wait + 1'b1;
    end
  end

endmodule
