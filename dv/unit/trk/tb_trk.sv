// =============================================================================
// tb_trk.sv : Tracker unit testbench top, full and small builds
// =============================================================================

module tb_trk;
  import crw_pkg::*;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  // Only the environment named by +cfg runs; the other stays idle in reset
  tb_trk_env #(
      .Cfg    (CrwCfgFull),
      .CfgName("full")
  ) u_full (
      .clk(clk)
  );

  tb_trk_env #(
      .Cfg    (CrwCfgSmall),
      .CfgName("small")
  ) u_small (
      .clk(clk)
  );

endmodule
