// =============================================================================
// crw_hn_gate.sv : crw_hn ports onto the crw_hn_small netlist
// =============================================================================

// This module takes the place of the RTL crw_hn in the gate-level build, so the
// top-level testbench runs unchanged. The netlist packs each unpacked port
// array into one vector with element 0 in the top bits.
module crw_hn
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgSmall
) (
    input  logic      clk,
    input  logic      rst_n,
    input  port_in_t  core_in_i    [ Cfg.NumCores],
    output port_out_t core_out_o   [ Cfg.NumCores],
    input  axi_req_t  io_axi_req_i [    Cfg.NumIo],
    output axi_rsp_t  io_axi_rsp_o [    Cfg.NumIo],
    output axi_req_t  mem_axi_req_o[Cfg.NumSlices],
    input  axi_rsp_t  mem_axi_rsp_i[Cfg.NumSlices],
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumIo = Cfg.NumIo;
  localparam int unsigned NumSlices = Cfg.NumSlices;
  localparam int unsigned PortInWidth = $bits(port_in_t);
  localparam int unsigned PortOutWidth = $bits(port_out_t);
  localparam int unsigned AxiReqWidth = $bits(axi_req_t);
  localparam int unsigned AxiRspWidth = $bits(axi_rsp_t);

  initial begin
    if (Cfg != CrwCfgSmall) $fatal(1, "crw_hn_gate: the netlist is built at CrwCfgSmall only");
  end

  // ===========================================================================
  // Port packing
  // ===========================================================================

  logic [ NumCores*PortInWidth-1:0] core_in;
  logic [NumCores*PortOutWidth-1:0] core_out;
  logic [    NumIo*AxiReqWidth-1:0] io_req;
  logic [    NumIo*AxiRspWidth-1:0] io_rsp;
  logic [NumSlices*AxiReqWidth-1:0] mem_req;
  logic [NumSlices*AxiRspWidth-1:0] mem_rsp;

  for (genvar core = 0; core < NumCores; core++) begin : g_core
    localparam int unsigned Slot = NumCores - 1 - core;
    assign core_in[Slot*PortInWidth+:PortInWidth] = core_in_i[core];
    assign core_out_o[core] = core_out[Slot*PortOutWidth+:PortOutWidth];
  end

  for (genvar port = 0; port < NumIo; port++) begin : g_io
    localparam int unsigned Slot = NumIo - 1 - port;
    assign io_req[Slot*AxiReqWidth+:AxiReqWidth] = io_axi_req_i[port];
    assign io_axi_rsp_o[port] = io_rsp[Slot*AxiRspWidth+:AxiRspWidth];
  end

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_mem
    localparam int unsigned Slot = NumSlices - 1 - slice;
    assign mem_rsp[Slot*AxiRspWidth+:AxiRspWidth] = mem_axi_rsp_i[slice];
    assign mem_axi_req_o[slice] = mem_req[Slot*AxiReqWidth+:AxiReqWidth];
  end

  // ===========================================================================
  // Netlist
  // ===========================================================================

  crw_hn_small u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .core_in_i    (core_in),
      .core_out_o   (core_out),
      .io_axi_req_i (io_req),
      .io_axi_rsp_o (io_rsp),
      .mem_axi_req_o(mem_req),
      .mem_axi_rsp_i(mem_rsp),
      .apb_req_i    (apb_req_i),
      .apb_rsp_o    (apb_rsp_o),
      .irq_o        (irq_o)
  );

endmodule
