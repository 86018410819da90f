// =============================================================================
// tb_retry_small.sv : Retry manager testbench at the small build
// =============================================================================

module tb_retry_small;
  import crw_pkg::*;

  tb_retry #(.Cfg(CrwCfgSmall)) u_tb ();

endmodule
