// =============================================================================
// fv_assume_stub.sv : Port list of fv_assume for the slang reader
// =============================================================================

module fv_assume (
    input logic clk,
    input logic enable,
    input logic ok
);
endmodule
