// =============================================================================
// crw_slice_full.sv : one slice at the full array sizes
// =============================================================================

module crw_slice_full
  import crw_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SliceIdWidth-1:0] slice_id_i,
    input  slice_in_t                     link_i,
    output slice_out_t                    link_o,
    output axi_req_t                      mem_axi_req_o,
    input  axi_rsp_t                      mem_axi_rsp_i,
    input  part_cfg_t                     part_cfg_i   [NumPartsMax],
    input  ras_ctl_t                      ras_ctl_i,
    output slice_sts_t                    sts_o,
    output logic       [ NumErrLanes-1:0] err_valid_o,
    output err_evt_t                      err_evt_o    [NumErrLanes],
    output err_lost_t                     err_lost_o   [  NumErrSrc]
);

  crw_slice #(
      .Cfg (CrwCfgFull)
  ) u_slice (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   (slice_id_i),
      .link_i       (link_i),
      .link_o       (link_o),
      .mem_axi_req_o(mem_axi_req_o),
      .mem_axi_rsp_i(mem_axi_rsp_i),
      .part_cfg_i   (part_cfg_i),
      .ras_ctl_i    (ras_ctl_i),
      .sts_o        (sts_o),
      .err_valid_o  (err_valid_o),
      .err_evt_o    (err_evt_o),
      .err_lost_o   (err_lost_o)
  );

endmodule
