// ============================================================================
// eyd_secded_enc.sv : Hamming SECDED check bit generator
// ============================================================================

module eyd_secded_enc #(
  parameter int unsigned DataW  = 64,
  parameter int unsigned CheckW = eyd_pkg::secded_check_w(DataW)
) (
  input  logic [DataW-1:0]  data_i,
  output logic [CheckW-1:0] check_o
);

  localparam int unsigned HamW = CheckW - 1;

  // Data bit d sits at the d-th position of 1..2**HamW that is not a power of two.
  function automatic int unsigned data_pos(int unsigned d);
    int unsigned pos;
    int unsigned seen;
    pos  = 0;
    seen = 0;
    for (int unsigned p = 1; p < (1 << HamW); p++) begin
      if ((p & (p - 1)) != 0) begin
        if (seen == d) pos = p;
        seen++;
      end
    end
    return pos;
  endfunction

  always_comb begin
    logic [HamW-1:0] ham;
    ham = '0;
    for (int unsigned d = 0; d < DataW; d++) begin
      for (int unsigned c = 0; c < HamW; c++) begin
        if (((data_pos(d) >> c) & 1) != 0) ham[c] ^= data_i[d];
      end
    end
    check_o = {(^data_i) ^ (^ham), ham};
  end

endmodule
