// ============================================================================
// eyd_secded_dec.sv : Hamming SECDED checker and corrector
// ============================================================================

module eyd_secded_dec #(
  parameter int unsigned DataW  = 64,
  parameter int unsigned CheckW = eyd_pkg::secded_check_w(DataW)
) (
  input  logic [DataW-1:0]  data_i,
  input  logic [CheckW-1:0] check_i,
  output logic [DataW-1:0]  data_o,
  output logic [CheckW-1:0] syndrome_o,
  output logic              single_o,
  output logic              double_o
);

  localparam int unsigned HamW = CheckW - 1;

  // the recomputed overall bit is not needed, data and check bits are XORed whole
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CheckW-1:0] recomputed;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [HamW-1:0]   ham_syndrome;
  logic              overall_bad;

  eyd_secded_enc #(
    .DataW (DataW),
    .CheckW(CheckW)
  ) u_enc (
    .data_i (data_i),
    .check_o(recomputed)
  );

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

  // overall parity covers data, Hamming bits and itself
  assign ham_syndrome = recomputed[HamW-1:0] ^ check_i[HamW-1:0];
  assign overall_bad  = (^data_i) ^ (^check_i);
  assign syndrome_o   = {overall_bad, ham_syndrome};
  assign single_o     = overall_bad;
  assign double_o     = !overall_bad && (ham_syndrome != '0);

  always_comb begin
    data_o = data_i;
    if (overall_bad) begin
      for (int unsigned d = 0; d < DataW; d++) begin
        if (ham_syndrome == HamW'(data_pos(d))) data_o[d] = !data_i[d];
      end
    end
  end

endmodule
