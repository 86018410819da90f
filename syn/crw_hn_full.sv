// =============================================================================
// crw_hn_full.sv : home node at the full array sizes
// =============================================================================

module crw_hn_full
  import crw_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  port_in_t  core_in_i    [CrwCfgFull.NumCores],
    output port_out_t core_out_o   [CrwCfgFull.NumCores],
    input  axi_req_t  io_axi_req_i [CrwCfgFull.NumIo],
    output axi_rsp_t  io_axi_rsp_o [CrwCfgFull.NumIo],
    output axi_req_t  mem_axi_req_o[CrwCfgFull.NumSlices],
    input  axi_rsp_t  mem_axi_rsp_i[CrwCfgFull.NumSlices],
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  crw_hn #(
      .Cfg (CrwCfgFull)
  ) u_hn (
      .clk           (clk),
      .rst_n         (rst_n),
      .core_in_i     (core_in_i),
      .core_out_o    (core_out_o),
      .io_axi_req_i  (io_axi_req_i),
      .io_axi_rsp_o  (io_axi_rsp_o),
      .mem_axi_req_o (mem_axi_req_o),
      .mem_axi_rsp_i (mem_axi_rsp_i),
      .apb_req_i     (apb_req_i),
      .apb_rsp_o     (apb_rsp_o),
      .irq_o         (irq_o)
  );

endmodule
