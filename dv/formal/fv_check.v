// =============================================================================
// fv_check.v : Immediate check of one property, for proofs and simulation
// =============================================================================

module fv_check (
    input clk,
    input enable,
    input ok
);

  always @(posedge clk) begin
    if (enable) begin
      assert (ok);
    end
  end

endmodule
