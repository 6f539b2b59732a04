// ============================================================================
// eyd_fifo_formal.sv : FIFO loss, duplication and order harness
// ============================================================================

// Every pushed word carries its sequence number, so a lost, repeated or
// reordered word shows as a wrong number at the pop. The FIFO never looks
// at its data, so numbered words stand for any data.
module eyd_fifo_formal #(
    parameter int unsigned Depth = 4
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_ready
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SeqW = $clog2(Depth) + 2;

  logic              in_ready;
  logic              out_valid;
  logic [  SeqW-1:0] out_data;
  logic [CountW-1:0] count;
  logic [  SeqW-1:0] push_seq_q;
  logic [  SeqW-1:0] pop_seq_q;
  logic [CountW-1:0] held_q;
  logic              push;
  logic              pop;

  eyd_fifo #(
      .Width(SeqW),
      .Depth(Depth)
  ) dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (push_seq_q),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_seq_q <= '0;
      pop_seq_q  <= '0;
      held_q     <= '0;
    end else begin
      if (push) push_seq_q <= push_seq_q + 1'b1;
      if (pop) pop_seq_q <= pop_seq_q + 1'b1;
      held_q <= held_q + CountW'(push) - CountW'(pop);
    end
  end

`ifdef FORMAL

  // one reset cycle, then none
  logic started = 1'b0;

  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (rst_n == started);
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // nothing lost, repeated or reordered
      assert (!pop || (out_data == pop_seq_q));

      // occupancy, and room and data offered whenever they exist
      assert (count == held_q);
      assert (held_q <= CountW'(Depth));
      assert (in_ready == (held_q != CountW'(Depth)));
      assert (out_valid == (held_q != '0));

      cover (pop && (held_q == CountW'(Depth)));
    end
  end

`else

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================

  fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (out_data == pop_seq_q));

  fifo_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == held_q) && (held_q <= CountW'(Depth)));

  fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held_q != CountW'(Depth)));

  fifo_offer :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != '0));

`endif

endmodule
