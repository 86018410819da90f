// =============================================================================
// fv_secded.sv : Correction and detection of the SECDED code
// =============================================================================

module fv_secded
  import crw_ecc_pkg::*;
#(
    parameter  int unsigned DataWidth  = 64,
    localparam int unsigned CheckWidth = secded_check_bits(DataWidth),
    localparam int unsigned CodeWidth  = DataWidth + CheckWidth,
    localparam int unsigned PosWidth   = $clog2(CodeWidth),
    localparam int unsigned StimWidth  = 128
) (
    input logic                 clk,
    input logic [StimWidth-1:0] stim_i
);

  typedef logic [DataWidth-1:0] data_t;
  typedef logic [CodeWidth-1:0] code_t;
  typedef logic [PosWidth-1:0] pos_t;

  // ===========================================================================
  // Code word with none, one or two bits flipped
  // ===========================================================================

  data_t      data;
  pos_t       first_raw;
  pos_t       second_raw;
  logic [1:0] flips;

  assign data       = stim_i[0+:DataWidth];
  assign first_raw  = stim_i[DataWidth+:PosWidth];
  assign second_raw = stim_i[DataWidth+PosWidth+:PosWidth];
  assign flips      = stim_i[DataWidth+2*PosWidth+:2];

  // Positions past the code word fold back into it
  pos_t  first;
  pos_t  second;
  code_t code;
  code_t error;
  code_t received;

  assign first  = (32'(first_raw) >= CodeWidth) ? pos_t'(32'(first_raw) - CodeWidth) : first_raw;
  assign second = (32'(second_raw) >= CodeWidth) ? pos_t'(32'(second_raw) - CodeWidth)
                                                  : second_raw;

  always_comb begin
    error = '0;
    if (flips != 2'd0) begin
      error[first] = 1'b1;
    end
    if ((flips == 2'd2) && (second != first)) begin
      error[second] = 1'b1;
    end
  end

  assign received = code ^ error;

  crw_secded_enc #(
      .DataWidth(DataWidth)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  data_t                  decoded;
  logic  [CheckWidth-1:0] syndrome;
  logic                   ce;
  logic                   ue;

  crw_secded_dec #(
      .DataWidth(DataWidth)
  ) u_dec (
      .code_i    (received),
      .data_o    (decoded),
      .syndrome_o(syndrome),
      .ce_o      (ce),
      .ue_o      (ue)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================

  logic one_flip;
  logic two_flips;
  logic ok_clean;
  logic ok_single;
  logic ok_double;
  logic ok_exclusive;

  assign one_flip     = (flips == 2'd1) || ((flips == 2'd2) && (second == first));
  assign two_flips    = (flips == 2'd2) && (second != first);
  assign ok_clean     = (flips != 2'd0) || ((decoded == data) && !ce && !ue && (syndrome == '0));
  assign ok_single    = !one_flip || ((decoded == data) && ce && !ue);
  assign ok_double    = !two_flips || (ue && !ce);
  assign ok_exclusive = !(ce && ue);

  fv_check u_clean (
      .clk   (clk),
      .enable(1'b1),
      .ok    (ok_clean)
  );
  fv_check u_single (
      .clk   (clk),
      .enable(1'b1),
      .ok    (ok_single)
  );
  fv_check u_double (
      .clk   (clk),
      .enable(1'b1),
      .ok    (ok_double)
  );
  fv_check u_exclusive (
      .clk   (clk),
      .enable(1'b1),
      .ok    (ok_exclusive)
  );

  a_clean :
  assert property (@(posedge clk) flips == 2'd0 |-> decoded == data && !ce && !ue && syndrome == '0);
  a_single :
  assert property (@(posedge clk) one_flip |-> decoded == data && ce && !ue);
  a_double :
  assert property (@(posedge clk) two_flips |-> ue && !ce);
  a_exclusive :
  assert property (@(posedge clk) !(ce && ue));

endmodule
