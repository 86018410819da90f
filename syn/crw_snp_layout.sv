// =============================================================================
// crw_snp_layout.sv : snoop engine at layout array sizes
// =============================================================================

module crw_snp_layout
  import crw_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    input  core_vec_t                    disabled_i,
    input  logic                         push_i,
    input  dbid_t                        push_trk_i,
    input  addr_t                        push_addr_i,
    input  snp_req_t                     push_req_i,
    output logic                         ok_o,
    output logic                         snp_valid_o,
    output snp_link_t                    snp_o,
    input  logic                         snp_credit_i,
    input  logic                         rsp_valid_i,
    input  rsp_flit_t                    rsp_i,
    input  logic                         dat_valid_i,
    input  dat_flit_t                    dat_i,
    output logic                         dat_accept_o,
    output logic                         done_valid_o,
    output dbid_t                        done_trk_o,
    output logic                         done_fwded_o,
    output logic                         done_data_o,
    output logic                         done_poison_o,
    output core_vec_t                    disable_set_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    output logic                         prot_rsp_o,
    output logic                         prot_dat_o
);

  crw_snp #(
      .Cfg(CrwCfgLayout)
  ) u_snp (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   (slice_id_i),
      .disabled_i   (disabled_i),
      .push_i       (push_i),
      .push_trk_i   (push_trk_i),
      .push_addr_i  (push_addr_i),
      .push_req_i   (push_req_i),
      .ok_o         (ok_o),
      .snp_valid_o  (snp_valid_o),
      .snp_o        (snp_o),
      .snp_credit_i (snp_credit_i),
      .rsp_valid_i  (rsp_valid_i),
      .rsp_i        (rsp_i),
      .dat_valid_i  (dat_valid_i),
      .dat_i        (dat_i),
      .dat_accept_o (dat_accept_o),
      .done_valid_o (done_valid_o),
      .done_trk_o   (done_trk_o),
      .done_fwded_o (done_fwded_o),
      .done_data_o  (done_data_o),
      .done_poison_o(done_poison_o),
      .disable_set_o(disable_set_o),
      .err_valid_o  (err_valid_o),
      .err_o        (err_o),
      .prot_rsp_o   (prot_rsp_o),
      .prot_dat_o   (prot_dat_o)
  );

endmodule
