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

  assign rst_no = stages_q[1];

endmodule
