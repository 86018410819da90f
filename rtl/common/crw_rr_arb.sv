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

  // Set bit i when any bit below i is set, in log2(N) OR levels
  function automatic logic [N-1:0] below_any(logic [N-1:0] value);
    logic [N-1:0] spread;
    spread = value << 1;
    for (int shift = 1; shift < N; shift = shift * 2) begin
      spread = spread | (spread << shift);
    end
    return spread;
  endfunction

  // Thermometer of indices at or above the pointer
  logic [N-1:0] allowed_q;
  logic [N-1:0] req_high;
  logic [N-1:0] pick_from;

  assign req_high    = req_i & allowed_q;
  assign pick_from   = (|req_high) ? req_high : req_i;

  // Lowest request in the chosen group, and its index as an OR tree
  assign gnt_o       = pick_from & ~below_any(pick_from);
  assign gnt_valid_o = |req_i;

  always_comb begin
    gnt_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      gnt_idx_o |= gnt_o[i] ? IdxWidth'(i) : '0;
    end
  end

  // Pointer moves past the granted index
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      allowed_q <= below_any(gnt_o);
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
