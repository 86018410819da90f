// =============================================================================
// crw_tb_if.sv : Top-level testbench port bundle
// =============================================================================

interface crw_tb_if (
    input logic clk
);
  import crw_pkg::*;

  logic      rst_n;
  port_in_t  core_in [ MaxCores];
  port_out_t core_out[ MaxCores];
  axi_req_t  io_req  [    MaxIo];
  axi_rsp_t  io_rsp  [    MaxIo];
  axi_req_t  mem_req [MaxSlices];
  axi_rsp_t  mem_rsp [MaxSlices];
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;
  logic      irq;

endinterface
