// =============================================================================
// fv_check_stub.sv : Port list of fv_check for the slang reader
// =============================================================================

module fv_check (
    input logic clk,
    input logic enable,
    input logic ok
);
endmodule
