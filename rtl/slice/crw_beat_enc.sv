// =============================================================================
// crw_beat_enc.sv : Line buffer beat encoder, SECDED per code word
// =============================================================================

module crw_beat_enc
  import crw_pkg::*;
#(
    parameter  int unsigned CodeData     = WordWidth,
    localparam int unsigned CheckWidth   = crw_ecc_pkg::secded_check_bits(CodeData),
    localparam int unsigned CodeWidth    = CodeData + CheckWidth,
    localparam int unsigned WordsPerBeat = BeatWidth / CodeData,
    localparam int unsigned BeatCodeW    = WordsPerBeat * CodeWidth
) (
    input  beat_t                 data_i,
    output logic  [BeatCodeW-1:0] code_o
);

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_word
    crw_secded_enc #(
        .DataWidth(CodeData)
    ) u_enc (
        .data_i(data_i[word*CodeData+:CodeData]),
        .code_o(code_o[word*CodeWidth+:CodeWidth])
    );
  end

endmodule
