// =============================================================================
// crw_credit.sv : Sender credit counter
// =============================================================================

module crw_credit #(
    parameter int unsigned Width = 4
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             take_i,
    input  logic             give_i,
    output logic             avail_o,
    output logic [Width-1:0] count_o
);

  logic [Width-1:0] count_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (give_i && !take_i) begin
      count_q <= count_q + 1'b1;
    end else if (take_i && !give_i) begin
      count_q <= count_q - 1'b1;
    end
  end

  assign avail_o = (count_q != '0);
  assign count_o = count_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take_i |-> avail_o);
  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) give_i && !take_i |-> count_q != '1);

endmodule
