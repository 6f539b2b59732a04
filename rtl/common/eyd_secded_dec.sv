// ============================================================================
// eyd_secded_dec.sv : Hamming SECDED checker and corrector
// ============================================================================

module eyd_secded_dec #(
    parameter int unsigned DataW  = 64,
    parameter int unsigned CheckW = eyd_pkg::secded_check_w(DataW)
) (
    input  logic [ DataW-1:0] data_i,
    input  logic [CheckW-1:0] check_i,
    output logic [ DataW-1:0] data_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              single_o,
    output logic              double_o
);

  localparam int unsigned HamW = CheckW - 1;

  typedef logic [DataW-1:0][HamW-1:0] positions_t;

  // position of each data bit in the Hamming code, built at elaboration
  function automatic positions_t make_positions();
    positions_t  positions;
    int unsigned seen;
    positions = '0;
    seen      = 0;
    for (int unsigned p = 1; p < (1 << HamW); p++) begin
      if ((p & (p - 1)) != 0) begin
        if (seen < DataW) positions[seen] = HamW'(p);
        seen++;
      end
    end
    return positions;
  endfunction

  localparam positions_t Positions = make_positions();

  // the recomputed overall bit is not needed, data and check bits are XORed whole
  // verilator lint_off UNUSEDSIGNAL
  logic [CheckW-1:0] recomputed;
  // verilator lint_on UNUSEDSIGNAL
  logic [  HamW-1:0] ham_syndrome;
  logic              overall_bad;

  eyd_secded_enc #(
      .DataW (DataW),
      .CheckW(CheckW)
  ) u_enc (
      .data_i (data_i),
      .check_o(recomputed)
  );

  // overall parity covers data, Hamming bits and itself
  assign ham_syndrome = recomputed[HamW-1:0] ^ check_i[HamW-1:0];
  assign overall_bad  = (^data_i) ^ (^check_i);
  assign syndrome_o   = {overall_bad, ham_syndrome};
  assign single_o     = overall_bad;
  assign double_o     = !overall_bad && (ham_syndrome != '0);

  always_comb begin
    for (int unsigned d = 0; d < DataW; d++) begin
      data_o[d] = data_i[d] ^ (overall_bad && (ham_syndrome == Positions[d]));
    end
  end

endmodule
