// =============================================================================
// crw_secded_enc.sv : SECDED encoder, code is {check, data}
// =============================================================================

module crw_secded_enc
  import crw_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = secded_check_bits(DataWidth)
) (
    input  logic [           DataWidth-1:0] data_i,
    output logic [DataWidth+CheckWidth-1:0] code_o
);

  typedef logic [CheckWidth-1:0][DataWidth-1:0] row_masks_t;

  function automatic row_masks_t build_rows();
    row_masks_t  rows;
    ecc_column_t column;
    rows = '0;
    for (int unsigned i = 0; i < DataWidth; i++) begin
      column = secded_column(CheckWidth, i);
      for (int unsigned j = 0; j < CheckWidth; j++) begin
        rows[j][i] = column[j];
      end
    end
    return rows;
  endfunction

  localparam row_masks_t RowMasks = build_rows();

  logic [CheckWidth-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < CheckWidth; j++) begin
      check[j] = ^(data_i & RowMasks[j]);
    end
  end

  assign code_o = {check, data_i};

endmodule
