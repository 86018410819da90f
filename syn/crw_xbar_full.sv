// =============================================================================
// crw_xbar_full.sv : crossbar at the full port and slice counts
// =============================================================================

module crw_xbar_full
  import crw_pkg::*;
(
    input  logic       clk,
    input  logic       rst_n,
    input  port_in_t   core_in_i  [CrwCfgFull.NumCores],
    output port_out_t  core_out_o [CrwCfgFull.NumCores],
    input  port_in_t   io_in_i    [CrwCfgFull.NumIo],
    output port_out_t  io_out_o   [CrwCfgFull.NumIo],
    output slice_in_t  slice_in_o [CrwCfgFull.NumSlices],
    input  slice_out_t slice_out_i[CrwCfgFull.NumSlices],
    input  core_vec_t  disabled_i [CrwCfgFull.NumSlices]
);

  crw_xbar #(
      .Cfg (CrwCfgFull)
  ) u_xbar (
      .clk         (clk),
      .rst_n       (rst_n),
      .core_in_i   (core_in_i),
      .core_out_o  (core_out_o),
      .io_in_i     (io_in_i),
      .io_out_o    (io_out_o),
      .slice_in_o  (slice_in_o),
      .slice_out_i (slice_out_i),
      .disabled_i  (disabled_i)
  );

endmodule
