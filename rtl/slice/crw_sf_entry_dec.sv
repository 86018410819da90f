// =============================================================================
// crw_sf_entry_dec.sv : Snoop filter entry check and repair
// =============================================================================

module crw_sf_entry_dec
  import crw_pkg::*;
  import crw_ecc_pkg::*;
#(
    parameter  int unsigned TagWidth   = 30,
    localparam int unsigned CheckWidth = secded_check_bits(TagWidth),
    localparam int unsigned CodeWidth  = TagWidth + CheckWidth,
    localparam int unsigned StateWidth = $bits(sf_state_t),
    localparam int unsigned EntryWidth = CodeWidth + StateWidth + 1
) (
    input  logic      [EntryWidth-1:0] entry_i,
    // repaired fields
    output logic      [  TagWidth-1:0] tag_o,
    output logic                       valid_o,
    output sf_state_t                  state_o,
    // errors found
    output logic                       ce_o,
    output logic                       ue_o,
    output logic                       par_err_o,
    output logic      [CheckWidth-1:0] syndrome_o
);

  sf_state_t raw_state;
  logic      parity;

  assign {raw_state, parity} = entry_i[EntryWidth-1:CodeWidth];

  crw_secded_dec #(
      .DataWidth(TagWidth)
  ) u_dec (
      .code_i    (entry_i[CodeWidth-1:0]),
      .data_o    (tag_o),
      .syndrome_o(syndrome_o),
      .ce_o      (ce_o),
      .ue_o      (ue_o)
  );

  // A presence or owner error leaves the entry in its safe form, present in
  // every core with the owner unknown, even when the presence read as empty.
  assign par_err_o = (^{raw_state, parity}) && !ue_o;

  always_comb begin
    state_o = raw_state;
    if (par_err_o) begin
      state_o = '{presence: '1, own: SfOwnUnknown, owner: '0};
    end
  end

  // A tag that cannot be corrected is dropped with its entry
  assign valid_o = !ue_o && ((raw_state.presence != '0) || par_err_o);

endmodule
