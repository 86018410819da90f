// =============================================================================
// crw_hn_gate_masks.sv : port widths and field masks for the netlist testbench
// =============================================================================

// Icarus does not read crw_pkg, so make gate-x runs this program in Verilator
// first and includes the defines it prints. Every mask has the bits of its
// fields set in one packed port.
module crw_hn_gate_masks;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgSmall;

  port_in_t  port_in;
  port_out_t port_out;
  axi_req_t  axi_req;
  axi_rsp_t  axi_rsp;
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;

  function automatic void put(string name, int width, logic [4095:0] value);
    $display("`define CRW_GATE_%s %0d'h%0h", name, width, value);
  endfunction

  function automatic void put_count(string name, int value);
    $display("`define CRW_GATE_%s %0d", name, value);
  endfunction

  initial begin
    // Sizes
    put_count("NUM_CORES", Cfg.NumCores);
    put_count("NUM_IO", Cfg.NumIo);
    put_count("NUM_SLICES", Cfg.NumSlices);
    put_count("PORT_IN_WIDTH", $bits(port_in_t));
    put_count("PORT_OUT_WIDTH", $bits(port_out_t));
    put_count("AXI_REQ_WIDTH", $bits(axi_req_t));
    put_count("AXI_RSP_WIDTH", $bits(axi_rsp_t));
    put_count("APB_REQ_WIDTH", $bits(apb_req_t));
    put_count("APB_RSP_WIDTH", $bits(apb_rsp_t));

    // Requester inputs
    port_in = '0;
    port_in.req_valid = 1'b1;
    port_in.rsp_valid = 1'b1;
    port_in.dat_valid = 1'b1;
    port_in.snp_credit = 1'b1;
    port_in.rsp_credit = 1'b1;
    port_in.dat_credit = 1'b1;
    put("PORT_IN_CONTROL", $bits(port_in), port_in);

    // Requester outputs
    port_out = '0;
    port_out.snp_valid = 1'b1;
    port_out.rsp_valid = 1'b1;
    port_out.dat_valid = 1'b1;
    port_out.req_credit = 1'b1;
    port_out.rsp_credit = 1'b1;
    port_out.dat_credit = 1'b1;
    put("PORT_OUT_CONTROL", $bits(port_out), port_out);

    port_out = '0;
    port_out.snp_valid = 1'b1;
    port_out.rsp_valid = 1'b1;
    port_out.dat_valid = 1'b1;
    put("PORT_OUT_VALID", $bits(port_out), port_out);

    port_out = '0;
    port_out.snp_valid = 1'b1;
    put("PORT_OUT_SNP_VALID", $bits(port_out), port_out);
    port_out = '0;
    port_out.snp = '1;
    put("PORT_OUT_SNP", $bits(port_out), port_out);

    port_out = '0;
    port_out.rsp_valid = 1'b1;
    put("PORT_OUT_RSP_VALID", $bits(port_out), port_out);
    port_out = '0;
    port_out.rsp = '1;
    put("PORT_OUT_RSP", $bits(port_out), port_out);

    port_out = '0;
    port_out.dat_valid = 1'b1;
    put("PORT_OUT_DAT_VALID", $bits(port_out), port_out);
    port_out = '0;
    port_out.dat = '1;
    put("PORT_OUT_DAT", $bits(port_out), port_out);

    // AXI manager side: I/O inputs and memory outputs
    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    axi_req.w_valid = 1'b1;
    axi_req.b_ready = 1'b1;
    axi_req.ar_valid = 1'b1;
    axi_req.r_ready = 1'b1;
    put("AXI_REQ_CONTROL", $bits(axi_req), axi_req);

    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    axi_req.w_valid = 1'b1;
    axi_req.ar_valid = 1'b1;
    put("AXI_REQ_VALID", $bits(axi_req), axi_req);

    axi_req = '0;
    axi_req.b_ready = 1'b1;
    axi_req.r_ready = 1'b1;
    put("AXI_REQ_READY", $bits(axi_req), axi_req);

    axi_req = '0;
    axi_req.aw_valid = 1'b1;
    put("AXI_REQ_AW_VALID", $bits(axi_req), axi_req);
    axi_req = '0;
    axi_req.aw = '1;
    put("AXI_REQ_AW", $bits(axi_req), axi_req);

    axi_req = '0;
    axi_req.w_valid = 1'b1;
    put("AXI_REQ_W_VALID", $bits(axi_req), axi_req);
    axi_req   = '0;
    axi_req.w = '1;
    put("AXI_REQ_W", $bits(axi_req), axi_req);

    axi_req = '0;
    axi_req.ar_valid = 1'b1;
    put("AXI_REQ_AR_VALID", $bits(axi_req), axi_req);
    axi_req = '0;
    axi_req.ar = '1;
    put("AXI_REQ_AR", $bits(axi_req), axi_req);

    // AXI subordinate side: memory inputs and I/O outputs
    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.b_valid = 1'b1;
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.r_valid = 1'b1;
    put("AXI_RSP_CONTROL", $bits(axi_rsp), axi_rsp);

    axi_rsp = '0;
    axi_rsp.b_valid = 1'b1;
    axi_rsp.r_valid = 1'b1;
    put("AXI_RSP_VALID", $bits(axi_rsp), axi_rsp);

    axi_rsp = '0;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    axi_rsp.ar_ready = 1'b1;
    put("AXI_RSP_READY", $bits(axi_rsp), axi_rsp);

    axi_rsp = '0;
    axi_rsp.b_valid = 1'b1;
    put("AXI_RSP_B_VALID", $bits(axi_rsp), axi_rsp);
    axi_rsp   = '0;
    axi_rsp.b = '1;
    put("AXI_RSP_B", $bits(axi_rsp), axi_rsp);

    axi_rsp = '0;
    axi_rsp.r_valid = 1'b1;
    put("AXI_RSP_R_VALID", $bits(axi_rsp), axi_rsp);
    axi_rsp   = '0;
    axi_rsp.r = '1;
    put("AXI_RSP_R", $bits(axi_rsp), axi_rsp);

    // APB
    apb_req = '0;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b1;
    put("APB_REQ_CONTROL", $bits(apb_req), apb_req);

    apb_rsp = '0;
    apb_rsp.pready = 1'b1;
    apb_rsp.pslverr = 1'b1;
    put("APB_RSP_CONTROL", $bits(apb_rsp), apb_rsp);

    $finish;
  end

endmodule
