// ============================================================================
// eyd_fifo_peek_formal.sv : visible-entry FIFO harness
// ============================================================================

// Each word holds its sequence number below two flag bits. The flags start
// clear and are set only through slot_set, so a shadow of the expected flags
// per sequence number tells whether a set reached the right word.
module eyd_fifo_peek_formal #(
    parameter  int unsigned Depth = 2,
    localparam int unsigned FlagW = 2
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        in_valid,
    input logic                        out_ready,
    input logic [Depth-1:0][FlagW-1:0] flag_set
);

  localparam int unsigned CountW = $clog2(Depth + 1);
  localparam int unsigned SeqW = $clog2(Depth) + 2;
  localparam int unsigned Width = FlagW + SeqW;
  localparam int unsigned Seqs = 1 << SeqW;

  logic                         in_ready;
  logic                         out_valid;
  logic [ Width-1:0]            out_data;
  logic [CountW-1:0]            count;
  logic [ Depth-1:0]            slot_valid;
  logic [ Depth-1:0][Width-1:0] slot_data;
  logic [ Depth-1:0][Width-1:0] slot_set;
  logic [  SeqW-1:0]            push_seq_q;
  logic [  SeqW-1:0]            pop_seq_q;
  logic [CountW-1:0]            held_q;
  logic [  Seqs-1:0][FlagW-1:0] flags_q;
  logic                         push;
  logic                         pop;
  logic                         pop_full;
  logic                         pop_flagged;

  // sets reach the flag bits only, the sequence number stays intact
  always_comb begin
    for (int i = 0; i < Depth; i++) slot_set[i] = {flag_set[i], SeqW'(0)};
  end

  eyd_fifo_peek #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_ready  (in_ready),
      .in_data   ({FlagW'(0), push_seq_q}),
      .out_valid (out_valid),
      .out_ready (out_ready),
      .out_data  (out_data),
      .count     (count),
      .slot_valid(slot_valid),
      .slot_data (slot_data),
      .slot_set  (slot_set)
  );

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // ==========================================================================
  // Shadow
  // ==========================================================================

  function automatic logic [SeqW-1:0] seq_of(logic [Width-1:0] word);
    return word[SeqW-1:0];
  endfunction

  function automatic logic [FlagW-1:0] flags_of(logic [Width-1:0] word);
    return word[Width-1:SeqW];
  endfunction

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

  // expected flags by sequence number, indexed by what the slot shows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flags_q <= '0;
    end else begin
      for (int i = 0; i < Depth; i++) begin
        if (slot_valid[i]) begin
          flags_q[seq_of(slot_data[i])] <= flags_q[seq_of(slot_data[i])] | flag_set[i];
        end
      end
      if (push) flags_q[push_seq_q] <= '0;
    end
  end

  // counted by the random run
  assign pop_full    = pop && (held_q == CountW'(Depth));
  assign pop_flagged = pop && (flags_of(out_data) != '0);

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic              order_ok;
  logic [CountW-1:0] slots_held;
  logic              slots_ok;

  assign order_ok = !pop || ((seq_of(
      out_data
  ) == pop_seq_q) && (flags_of(
      out_data
  ) == flags_q[pop_seq_q]));

  // The held slots show exactly the words in flight: each one a distinct
  // number between the oldest and the newest, with its expected flags.
  always_comb begin
    slots_held = '0;
    slots_ok   = 1'b1;
    for (int i = 0; i < Depth; i++) begin
      if (slot_valid[i]) begin
        slots_held = slots_held + 1'b1;
        if (SeqW'(seq_of(slot_data[i]) - pop_seq_q) >= SeqW'(held_q)) slots_ok = 1'b0;
        if (flags_of(slot_data[i]) != flags_q[seq_of(slot_data[i])]) slots_ok = 1'b0;
        for (int j = 0; j < i; j++) begin
          if (slot_valid[j] && (seq_of(slot_data[j]) == seq_of(slot_data[i]))) slots_ok = 1'b0;
        end
      end
    end
    if (slots_held != held_q) slots_ok = 1'b0;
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
      assert (order_ok);
      assert ((count == held_q) && (held_q <= CountW'(Depth)));
      assert (in_ready == (held_q != CountW'(Depth)));
      assert (out_valid == (held_q != '0));
      assert (slots_ok);

      cover (pop_full && (flags_of(out_data) == '1));
    end
  end

`else

  // ==========================================================================
  // The same properties as concurrent assertions
  // ==========================================================================

  peek_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok);

  peek_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (count == held_q) && (held_q <= CountW'(Depth)));

  peek_room :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (held_q != CountW'(Depth)));

  peek_offer :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (held_q != '0));

  peek_slots :
  assert property (@(posedge clk) disable iff (!rst_n) slots_ok);

`endif

endmodule
