// =============================================================================
// crw_credit_init.sv : Receiver credit return after enable
// =============================================================================

module crw_credit_init #(
    parameter int unsigned Depth = 4,
    // Most entries freed in one cycle
    parameter int unsigned MaxConsume = 1,
    localparam int unsigned OwedWidth = $clog2(Depth + 1),
    localparam int unsigned ConsumeWidth = $clog2(MaxConsume + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic enable_i,
    input logic [ConsumeWidth-1:0] consumed_i,
    output logic credit_o
);

  // Credits owed to the sender, the whole buffer at reset
  logic [OwedWidth-1:0] owed_q;

  assign credit_o = enable_i && (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OwedWidth'(Depth);
    end else begin
      owed_q <= owed_q + OwedWidth'(consumed_i) - OwedWidth'(credit_o);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A sender that overran the buffer consumes while every credit is still owed
  a_consume_handed_out :
  assert property (@(posedge clk) disable iff (!rst_n) consumed_i != '0 |->
                   int'(owed_q) + int'(consumed_i) <= Depth);
  if ((2 ** OwedWidth) - 1 > Depth) begin : gen_owed_check
    a_owed_range :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q <= OwedWidth'(Depth));
  end
  a_consume_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) consumed_i != '0 |-> enable_i);

endmodule
