// =============================================================================
// crw_io_layout.sv : I/O bridge at layout sizes
// =============================================================================

module crw_io_layout
  import crw_pkg::*;
(
    input  logic      clk,
    input  logic      rst_n,
    input  part_id_t  part_i,
    input  axi_req_t  axi_req_i,
    output axi_rsp_t  axi_rsp_o,
    output port_in_t  port_o,
    input  port_out_t port_i
);

  crw_io #(
      .Cfg       (CrwCfgLayout),
      .IoIndex   (0),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .port_in_t (port_in_t),
      .port_out_t(port_out_t)
  ) u_io (
      .clk      (clk),
      .rst_n    (rst_n),
      .part_i   (part_i),
      .axi_req_i(axi_req_i),
      .axi_rsp_o(axi_rsp_o),
      .port_o   (port_o),
      .port_i   (port_i)
  );

endmodule
