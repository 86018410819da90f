// =============================================================================
// asap7_macros_sim.v : ASAP7 fakeram models for gate-level runs
// =============================================================================

// The platform model ORs write data into the old word, which no RAM does, so
// the gate-level runs use this plain write instead. Reads keep the platform
// behaviour: the output goes unknown in every cycle without ce_in, and an
// unknown address or write enable destroys the whole array.
module fakeram7_256x256 (
    input              clk,
    input              ce_in,
    input              we_in,
    input      [  7:0] addr_in,
    input      [255:0] wd_in,
    output reg [255:0] rd_out
);

  reg     [255:0] mem   [0:255];
  integer         index;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= 256'bx;
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (index = 0; index < 256; index = index + 1) mem[index] <= 256'bx;
      rd_out <= 256'bx;
    end else begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule
