// ============================================================================
// eyd_secded_enc.sv : Hamming SECDED check bit generator
// ============================================================================

module eyd_secded_enc #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = eyd_pkg::secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data_i,
    output logic [CheckW-1:0] check_o
);

  localparam int unsigned HamW = CheckW - 1;

  typedef logic [HamW-1:0][DataW-1:0] masks_t;

  // Data bit d sits at the d-th position of 1..2**HamW that is not a power of
  // two, and check bit c covers every position with bit c set. The masks are
  // built at elaboration so that simulation sees plain XOR trees.
  function automatic masks_t make_masks();
    masks_t      masks;
    int unsigned seen;
    masks = '0;
    seen  = 0;
    for (int unsigned p = 1; p < (1 << HamW); p++) begin
      if ((p & (p - 1)) != 0) begin
        if (seen < DataW) begin
          for (int unsigned c = 0; c < HamW; c++) begin
            if (((p >> c) & 1) != 0) masks[c][seen] = 1'b1;
          end
        end
        seen++;
      end
    end
    return masks;
  endfunction

  localparam masks_t Masks = make_masks();

  logic [HamW-1:0] ham;

  always_comb begin
    for (int unsigned c = 0; c < HamW; c++) ham[c] = ^(data_i & Masks[c]);
  end

  // overall parity over data and Hamming bits
  assign check_o = {(^data_i) ^ (^ham), ham};

endmodule
