// =============================================================================
// tb_crw_hn.sv : Crewel-HN top-level testbench
// =============================================================================

// Configuration of the block under test, set by the --cfg option of dv/run_tests.py
`ifndef CRW_TB_CFG
`define CRW_TB_CFG CrwCfgFull
`endif

module tb_crw_hn;
  import crw_pkg::*;
  import crw_tb_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  crw_tb_if bus (.clk(clk));

`ifdef CRW_TB_SELFTEST
  crw_tb_home home (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .core_in_i    (bus.core_in),
      .core_out_o   (bus.core_out),
      .io_axi_req_i (bus.io_req),
      .io_axi_rsp_o (bus.io_rsp),
      .mem_axi_req_o(bus.mem_req),
      .mem_axi_rsp_i(bus.mem_rsp),
      .apb_req_i    (bus.apb_req),
      .apb_rsp_o    (bus.apb_rsp),
      .irq_o        (bus.irq)
  );
`else
  crw_hn #(
      .Cfg(`CRW_TB_CFG)
  ) dut (
      .clk          (clk),
      .rst_n        (bus.rst_n),
      .core_in_i    (bus.core_in),
      .core_out_o   (bus.core_out),
      .io_axi_req_i (bus.io_req),
      .io_axi_rsp_o (bus.io_rsp),
      .mem_axi_req_o(bus.mem_req),
      .mem_axi_rsp_i(bus.mem_rsp),
      .apb_req_i    (bus.apb_req),
      .apb_rsp_o    (bus.apb_rsp),
      .irq_o        (bus.irq)
  );
`endif

  initial begin
    crw_env   env;
    crw_tests tests;
    bus.rst_n = 1'b0;
`ifndef CRW_TB_SELFTEST
    // diagnosis only, never in a listed test
    if ($test$plusargs("no_design_asserts")) $assertoff(0, dut);
`endif
    env   = new(bus);
    tests = new(env);
    fork
      env.run();
    join_none
    tests.run();
  end

endmodule
