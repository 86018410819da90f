// =============================================================================
// crw_rr_arb.sv : Round-robin arbiter with explicit advance
// =============================================================================

module crw_rr_arb #(
    parameter int unsigned N = 2,
    localparam int unsigned IdxWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic [       N-1:0] req_i,
    input  logic                advance_i,
    output logic [       N-1:0] gnt_o,
    output logic [IdxWidth-1:0] gnt_idx_o,
    output logic                gnt_valid_o
);

  // Thermometer of indices at or above the pointer
  logic [N-1:0] allowed_q;
  logic [N-1:0] req_high;
  logic [N-1:0] pick_from;

  assign req_high  = req_i & allowed_q;
  assign pick_from = (|req_high) ? req_high : req_i;

  // Lowest request in the chosen group
  always_comb begin
    gnt_o     = '0;
    gnt_idx_o = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_from[i]) begin
        gnt_o     = '0;
        gnt_o[i]  = 1'b1;
        gnt_idx_o = IdxWidth'(i);
      end
    end
  end

  assign gnt_valid_o = |req_i;

  // Pointer moves past the granted index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      for (int i = 0; i < N; i++) begin
        allowed_q[i] <= (i > int'(gnt_idx_o));
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_o |-> $onehot(gnt_o));
  a_gnt_is_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0);
  a_advance_on_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) advance_i |-> gnt_valid_o);

endmodule
