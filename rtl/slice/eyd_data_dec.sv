// ============================================================================
// eyd_data_dec.sv : SECDED check and correction of one line
// ============================================================================

module eyd_data_dec
  import eyd_pkg::*;
(
    input  logic [              LineCodeW-1:0] code,
    output logic [                  LineW-1:0] line,
    output logic                               corrected,
    output logic                               double,
    output logic [DataWordIdxW+DataCheckW-1:0] syndrome
);

  localparam int unsigned WordsPerLine = LineW / DataWordW;

  logic [WordsPerLine-1:0]                 word_single;
  logic [WordsPerLine-1:0]                 word_double;
  logic [WordsPerLine-1:0][DataCheckW-1:0] word_syndrome;

  for (genvar w = 0; w < WordsPerLine; w++) begin : g_dec
    eyd_secded_dec #(
        .DataW (DataWordW),
        .CheckW(DataCheckW)
    ) u_dec (
        .data_i    (code[w*DataCodeW+:DataWordW]),
        .check_i   (code[w*DataCodeW+DataWordW+:DataCheckW]),
        .data_o    (line[w*DataWordW+:DataWordW]),
        .syndrome_o(word_syndrome[w]),
        .single_o  (word_single[w]),
        .double_o  (word_double[w])
    );
  end

  // lowest word with a nonzero syndrome, as {word, syndrome}
  always_comb begin
    syndrome = '0;
    for (int w = WordsPerLine - 1; w >= 0; w--) begin
      if (word_syndrome[w] != '0) syndrome = {DataWordIdxW'(w), word_syndrome[w]};
    end
  end

  assign corrected = word_single != '0;
  assign double    = word_double != '0;

endmodule
