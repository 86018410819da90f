// =============================================================================
// crw_credit_init.sv : Receiver credit return after enable
// =============================================================================

module crw_credit_init #(
    parameter int unsigned Depth = 4,
    localparam int unsigned OwedWidth = $clog2(Depth + 1)
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable_i,
    input  logic consumed_i,
    output logic credit_o
);

  // Credits owed to the sender, the whole buffer at reset
  logic [OwedWidth-1:0] owed_q;

  assign credit_o = enable_i && (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OwedWidth'(Depth);
    end else if (consumed_i && !credit_o) begin
      owed_q <= owed_q + 1'b1;
    end else if (credit_o && !consumed_i) begin
      owed_q <= owed_q - 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // A sender that overran the buffer consumes while every credit is still owed
  a_consume_handed_out :
  assert property (@(posedge clk) disable iff (!rst_n) consumed_i |-> owed_q != OwedWidth'(Depth));
  if ((2 ** OwedWidth) - 1 > Depth) begin : gen_owed_check
    a_owed_range :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q <= OwedWidth'(Depth));
  end
  a_consume_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) consumed_i |-> enable_i);

endmodule
