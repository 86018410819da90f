// =============================================================================
// asap7_macros_sim.v : ASAP7 fakeram and fakeregfile models for gate-level runs
// =============================================================================

// The platform models OR write data into the old word, which no RAM does, and
// the register-file models ignore the write mask, so the gate-level runs use
// these plain writes instead. Reads keep the platform behaviour: the output
// goes unknown in every cycle without a read, and an unknown address or enable
// destroys the whole array.

// =============================================================================
// One-port RAM
// =============================================================================

module crw_sim_fakeram #(
    parameter DEPTH      = 256,
    parameter WIDTH      = 256,
    parameter ADDR_WIDTH = 8
) (
    input                       clk,
    input                       ce_in,
    input                       we_in,
    input      [ADDR_WIDTH-1:0] addr_in,
    input      [     WIDTH-1:0] wd_in,
    output reg [     WIDTH-1:0] rd_out
);

  reg     [WIDTH-1:0] mem   [0:DEPTH-1];
  integer             index;

  always @(posedge clk) begin
    if (ce_in === 1'b0) begin
      rd_out <= {WIDTH{1'bx}};
    end else if (ce_in !== 1'b1 || ^we_in === 1'bx || ^addr_in === 1'bx) begin
      for (index = 0; index < DEPTH; index = index + 1) mem[index] <= {WIDTH{1'bx}};
      rd_out <= {WIDTH{1'bx}};
    end else begin
      if (we_in) mem[addr_in] <= wd_in;
      rd_out <= mem[addr_in];
    end
  end

endmodule

// =============================================================================
// Register file, one read and one masked write port
// =============================================================================

// A read and a write of one word in the same cycle return the old word, as the
// RTL model of crw_ram_1r1w does
module crw_sim_fakeregfile #(
    parameter DEPTH      = 32,
    parameter WIDTH      = 46,
    parameter ADDR_WIDTH = 5
) (
    input                       rclk,
    input                       wclk,
    input                       ren_in,
    input      [ADDR_WIDTH-1:0] raddr_in,
    output reg [     WIDTH-1:0] rdata_out,
    input                       wen_in,
    input      [ADDR_WIDTH-1:0] waddr_in,
    input      [     WIDTH-1:0] wdata_in,
    input      [     WIDTH-1:0] wmask_in
);

  reg     [WIDTH-1:0] mem   [0:DEPTH-1];
  integer             index;

  always @(posedge wclk) begin
    if (^wen_in === 1'bx || (wen_in === 1'b1 && ^waddr_in === 1'bx)) begin
      for (index = 0; index < DEPTH; index = index + 1) mem[index] <= {WIDTH{1'bx}};
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else rdata_out <= {WIDTH{1'bx}};
  end

endmodule

// =============================================================================
// Macros of the netlists
// =============================================================================

module fakeram7_256x256 (
    input          clk,
    input          ce_in,
    input          we_in,
    input  [  7:0] addr_in,
    input  [255:0] wd_in,
    output [255:0] rd_out
);

  crw_sim_fakeram #(
      .DEPTH     (256),
      .WIDTH     (256),
      .ADDR_WIDTH(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeram7_64x28 (
    input         clk,
    input         ce_in,
    input         we_in,
    input  [ 5:0] addr_in,
    input  [27:0] wd_in,
    output [27:0] rd_out
);

  crw_sim_fakeram #(
      .DEPTH     (64),
      .WIDTH     (28),
      .ADDR_WIDTH(6)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule

module fakeregfile_64x64 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 5:0] raddr_in,
    output [63:0] rdata_out,
    input         wen_in,
    input  [ 5:0] waddr_in,
    input  [63:0] wdata_in,
    input  [63:0] wmask_in
);

  crw_sim_fakeregfile #(
      .DEPTH     (64),
      .WIDTH     (64),
      .ADDR_WIDTH(6)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule

module fakeregfile_32x46 (
    input         rclk,
    input         wclk,
    input         ren_in,
    input  [ 4:0] raddr_in,
    output [45:0] rdata_out,
    input         wen_in,
    input  [ 4:0] waddr_in,
    input  [45:0] wdata_in,
    input  [45:0] wmask_in
);

  crw_sim_fakeregfile #(
      .DEPTH     (32),
      .WIDTH     (46),
      .ADDR_WIDTH(5)
  ) u_model (
      .rclk     (rclk),
      .wclk     (wclk),
      .ren_in   (ren_in),
      .raddr_in (raddr_in),
      .rdata_out(rdata_out),
      .wen_in   (wen_in),
      .waddr_in (waddr_in),
      .wdata_in (wdata_in),
      .wmask_in (wmask_in)
  );

endmodule
