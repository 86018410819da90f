// =============================================================================
// fv_tb.sv : Random-stimulus simulation of one formal harness
// =============================================================================

module fv_tb;

  localparam int unsigned StimWidth = 128;

  logic                 clk = 1'b0;
  logic [StimWidth-1:0] stim;
  int unsigned          cycles;

  always #5 clk = ~clk;

  `FV_TOP #(
      .`FV_PARAM(`FV_VALUE)
  ) u_harness (
      .clk   (clk),
      .stim_i(stim)
  );

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = 20000;
    end
    stim = '0;
    repeat (cycles) begin
      @(negedge clk);
      for (int word = 0; word < StimWidth / 32; word++) begin
        stim[32*word+:32] = $urandom;
      end
    end
    $display("fv_tb: %0d cycles", cycles);
    $finish;
  end

endmodule
