// =============================================================================
// crw_rst_sync.sv : Reset synchronizer, asynchronous assert
// =============================================================================

module crw_rst_sync (
    input  logic clk,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] stages_q;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      stages_q <= '0;
    end else begin
      stages_q <= {stages_q[0], 1'b1};
    end
  end

  // Gated with the raw input so that the output is low from time zero, before
  // the first clock edge has cleared the stages; release stays synchronous
  assign rst_no = stages_q[1] && rst_ni;

endmodule
