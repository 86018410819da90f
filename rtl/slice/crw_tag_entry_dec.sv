// =============================================================================
// crw_tag_entry_dec.sv : LLC tag entry check and repair
// =============================================================================

module crw_tag_entry_dec
  import crw_ecc_pkg::*;
#(
    parameter  int unsigned TagWidth   = 31,
    localparam int unsigned EccData    = TagWidth + 2,
    localparam int unsigned CheckWidth = secded_check_bits(EccData),
    localparam int unsigned MetaWidth  = 6,
    localparam int unsigned EntryWidth = EccData + CheckWidth + MetaWidth
) (
    input  logic [EntryWidth-1:0] entry_i,
    // repaired fields
    output logic [  TagWidth-1:0] tag_o,
    output logic                  valid_o,
    output logic                  dirty_o,
    output logic [           1:0] rrpv_o,
    output logic                  hint_o,
    // errors found
    output logic                  ce_o,
    output logic                  ue_o,
    output logic                  ue_dirty_o,
    output logic                  repl_err_o,
    output logic                  shadow_err_o,
    output logic [CheckWidth-1:0] syndrome_o
);

  localparam int unsigned CodeWidth = EccData + CheckWidth;
  localparam logic [1:0] RrpvRepair = 2'd2;

  logic [CodeWidth-1:0] code;
  logic [  EccData-1:0] data;
  logic [          1:0] rrpv_raw;
  logic                 hint_raw;
  logic                 repl_par;
  logic                 shadow;
  logic                 shadow_par;
  logic                 shadow_par_ok;

  assign code = entry_i[CodeWidth-1:0];
  assign {rrpv_raw, hint_raw, repl_par, shadow, shadow_par} = entry_i[EntryWidth-1:CodeWidth];

  // Tag, valid and dirty
  crw_secded_dec #(
      .DataWidth(EccData)
  ) u_dec (
      .code_i    (code),
      .data_o    (data),
      .syndrome_o(syndrome_o),
      .ce_o      (ce_o),
      .ue_o      (ue_o)
  );

  // An uncorrectable way is written back invalid. It may have held dirty
  // data unless the shadow reads clean with good parity.
  assign tag_o         = data[EccData-1:2];
  assign valid_o       = data[1] && !ue_o;
  assign dirty_o       = data[0] && !ue_o;
  assign shadow_par_ok = (shadow == shadow_par);
  assign ue_dirty_o    = ue_o && !(shadow_par_ok && !shadow);

  // Replacement state
  assign repl_err_o    = ^{rrpv_raw, hint_raw, repl_par};
  assign rrpv_o        = repl_err_o ? RrpvRepair : rrpv_raw;
  assign hint_o        = hint_raw && !repl_err_o;

  // Dirty shadow, rewritten from the dirty bit
  assign shadow_err_o  = !ue_o && (!shadow_par_ok || (shadow != data[0]));

endmodule
