// =============================================================================
// crw_dat_row_enc.sv : Data array row encoder
// =============================================================================

module crw_dat_row_enc
  import crw_pkg::*;
#(
    localparam int unsigned CheckWidth   = crw_ecc_pkg::secded_check_bits(WordWidth),
    localparam int unsigned CodeWidth    = WordWidth + CheckWidth,
    localparam int unsigned PoisonCopies = 3,
    localparam int unsigned RowWidth     = WordsPerLine * CodeWidth + PoisonCopies
) (
    input  line_t                data_i,
    input  logic                 poison_i,
    output logic  [RowWidth-1:0] row_o
);

  // Word codes
  for (genvar word = 0; word < WordsPerLine; word++) begin : g_word
    crw_secded_enc #(
        .DataWidth(WordWidth)
    ) u_enc (
        .data_i(data_i[word*WordWidth+:WordWidth]),
        .code_o(row_o[word*CodeWidth+:CodeWidth])
    );
  end

  // Poison copies
  assign row_o[WordsPerLine*CodeWidth+:PoisonCopies] = {PoisonCopies{poison_i}};

endmodule
