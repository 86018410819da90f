// =============================================================================
// fv_assume.v : Immediate assumption on the environment, for proofs
// =============================================================================

module fv_assume (
    input clk,
    input enable,
    input ok
);

  always @(posedge clk) begin
    if (enable) begin
      assume (ok);
    end
  end

endmodule
