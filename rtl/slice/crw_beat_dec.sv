// =============================================================================
// crw_beat_dec.sv : Line buffer beat decoder and corrector
// =============================================================================

module crw_beat_dec
  import crw_pkg::*;
#(
    parameter  int unsigned CodeData     = WordWidth,
    localparam int unsigned CheckWidth   = crw_ecc_pkg::secded_check_bits(CodeData),
    localparam int unsigned CodeWidth    = CodeData + CheckWidth,
    localparam int unsigned WordsPerBeat = BeatWidth / CodeData,
    localparam int unsigned BeatCodeW    = WordsPerBeat * CodeWidth
) (
    input  logic  [   BeatCodeW-1:0] code_i,
    // words whose errors count
    input  logic  [WordsPerBeat-1:0] word_en_i,
    output beat_t                    data_o,
    output logic                     ce_o,
    output logic                     ue_o
);

  logic [WordsPerBeat-1:0] word_ce;
  logic [WordsPerBeat-1:0] word_ue;

  for (genvar word = 0; word < WordsPerBeat; word++) begin : g_word
    logic [CheckWidth-1:0] syndrome;

    crw_secded_dec #(
        .DataWidth(CodeData)
    ) u_dec (
        .code_i    (code_i[word*CodeWidth+:CodeWidth]),
        .data_o    (data_o[word*CodeData+:CodeData]),
        .syndrome_o(syndrome),
        .ce_o      (word_ce[word]),
        .ue_o      (word_ue[word])
    );

    logic unused_syndrome;
    assign unused_syndrome = ^syndrome;
  end

  assign ce_o = |(word_ce & word_en_i);
  assign ue_o = |(word_ue & word_en_i);

endmodule
