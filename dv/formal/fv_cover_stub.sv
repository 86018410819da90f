// =============================================================================
// fv_cover_stub.sv : Port list of fv_cover for the slang reader
// =============================================================================

module fv_cover (
    input logic clk,
    input logic enable,
    input logic hit
);
endmodule
