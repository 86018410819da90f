// =============================================================================
// fv_cover.v : Immediate cover of one state, for proofs
// =============================================================================

module fv_cover (
    input clk,
    input enable,
    input hit
);

  always @(posedge clk) begin
    if (enable) begin
      cover (hit);
    end
  end

endmodule
