// =============================================================================
// crw_dat_row_dec.sv : Data array row decoder and corrector
// =============================================================================

module crw_dat_row_dec
  import crw_pkg::*;
#(
    localparam int unsigned CheckWidth   = crw_ecc_pkg::secded_check_bits(WordWidth),
    localparam int unsigned CodeWidth    = WordWidth + CheckWidth,
    localparam int unsigned PoisonCopies = 3,
    localparam int unsigned RowWidth     = WordsPerLine * CodeWidth + PoisonCopies
) (
    input  logic  [  RowWidth-1:0] row_i,
    output line_t                  data_o,
    output logic                   poison_o,
    output logic                   ce_o,
    output logic                   ue_o,
    output logic  [CheckWidth-1:0] syndrome_o
);

  logic [WordsPerLine-1:0]                 word_ce;
  logic [WordsPerLine-1:0]                 word_ue;
  logic [WordsPerLine-1:0][CheckWidth-1:0] word_syndrome;
  logic [PoisonCopies-1:0]                 copies;
  logic                                    copies_differ;

  // Word decoders
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
    crw_secded_dec #(
        .DataWidth(WordWidth)
    ) u_dec (
        .code_i    (row_i[word*CodeWidth+:CodeWidth]),
        .data_o    (data_o[word*WordWidth+:WordWidth]),
        .syndrome_o(word_syndrome[word]),
        .ce_o      (word_ce[word]),
        .ue_o      (word_ue[word])
    );
  end

  // Poison majority
  assign copies = row_i[WordsPerLine*CodeWidth+:PoisonCopies];
  assign poison_o = (copies[0] & copies[1]) | (copies[1] & copies[2]) | (copies[0] & copies[2]);
  assign copies_differ = !((&copies) || !(|copies));

  // A poison copy that disagrees is a corrected error with syndrome zero.
  assign ce_o = (|word_ce) || copies_differ;
  assign ue_o = |word_ue;

  // Syndrome of the lowest uncorrectable word, else the lowest corrected one
  always_comb begin
    syndrome_o = '0;
    for (int word = WordsPerLine - 1; word >= 0; word--) begin
      if (word_ce[word]) begin
        syndrome_o = word_syndrome[word];
      end
    end
    for (int word = WordsPerLine - 1; word >= 0; word--) begin
      if (word_ue[word]) begin
        syndrome_o = word_syndrome[word];
      end
    end
  end

endmodule
