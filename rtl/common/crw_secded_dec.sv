// =============================================================================
// crw_secded_dec.sv : SECDED decoder and single-bit corrector
// =============================================================================

module crw_secded_dec
  import crw_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = secded_check_bits(DataWidth)
) (
    input  logic [DataWidth+CheckWidth-1:0] code_i,
    output logic [           DataWidth-1:0] data_o,
    output logic [          CheckWidth-1:0] syndrome_o,
    output logic                            ce_o,
    output logic                            ue_o
);

  typedef logic [DataWidth-1:0][CheckWidth-1:0] columns_t;
  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;

  function automatic columns_t build_columns();
    columns_t columns;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      columns[i] = CheckWidth'(secded_column(CheckWidth, i));
    end
    return columns;
  endfunction

  function automatic row_masks_t build_rows();
    row_masks_t rows;
    columns_t   columns;
    columns = build_columns();
    for (int unsigned i = 0; i < DataWidth; i++) begin
      for (int unsigned j = 0; j < CheckWidth; j++) begin
        rows[j][i] = columns[i][j];
      end
    end
    return rows;
  endfunction

  localparam columns_t Columns = build_columns();
  localparam row_masks_t RowMasks = build_rows();

  logic [ DataWidth-1:0] data_in;
  logic [CheckWidth-1:0] check_in;
  logic [ DataWidth-1:0] flip;

  assign data_in  = code_i[DataWidth-1:0];
  assign check_in = code_i[DataWidth+:CheckWidth];

  // Syndrome
  always_comb begin
    for (int unsigned j = 0; j < CheckWidth; j++) begin
      syndrome_o[j] = check_in[j] ^ (^(data_in & RowMasks[j]));
    end
  end

  // Correction
  always_comb begin
    for (int unsigned i = 0; i < DataWidth; i++) begin
      flip[i] = (syndrome_o == Columns[i]);
    end
  end

  // A syndrome of weight one is a check-bit error, and any other
  // syndrome that matches no column is at least two bits in error.
  assign data_o = data_in ^ flip;
  assign ce_o   = ((syndrome_o & (syndrome_o - 1'b1)) == '0) && (|syndrome_o) || (|flip);
  assign ue_o   = (|syndrome_o) && !ce_o;

endmodule
