// =============================================================================
// crw_dat_arr_layout.sv : LLC data banks at layout array sizes
// =============================================================================

module crw_dat_arr_layout
  import crw_pkg::*;
(
    input  logic     clk,
    input  logic     rst_n,
    input  logic     acc_valid_i,
    input  dat_acc_t acc_i,
    output logic     rd_valid_o,
    output dat_rd_t  rd_o,
    output logic     corr_req_o,
    input  logic     corr_gnt_i,
    output logic     corr_done_o,
    output dbid_t    corr_done_trk_o,
    output logic     err_valid_o,
    output err_evt_t err_o
);

  crw_dat_arr #(
      .Cfg(CrwCfgLayout)
  ) u_dat_arr (
      .clk            (clk),
      .rst_n          (rst_n),
      .acc_valid_i    (acc_valid_i),
      .acc_i          (acc_i),
      .rd_valid_o     (rd_valid_o),
      .rd_o           (rd_o),
      .corr_req_o     (corr_req_o),
      .corr_gnt_i     (corr_gnt_i),
      .corr_done_o    (corr_done_o),
      .corr_done_trk_o(corr_done_trk_o),
      .err_valid_o    (err_valid_o),
      .err_o          (err_o)
  );

endmodule
