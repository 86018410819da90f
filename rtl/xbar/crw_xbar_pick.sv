// =============================================================================
// crw_xbar_pick.sv : Round-robin pick with an external pointer
// =============================================================================

module crw_xbar_pick #(
    parameter int unsigned N       = 8,
    // Scan downward from the last pick, starting at it, instead of upward past it
    parameter bit          Reverse = 1'b0
) (
    input  logic [N-1:0] req_i,
    input  logic [N-1:0] last_i,
    output logic [N-1:0] gnt_o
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

  function automatic logic [N-1:0] reversed(logic [N-1:0] value);
    for (int index = 0; index < N; index++) begin
      reversed[index] = value[N-1-index];
    end
  endfunction

  logic [N-1:0] scan_req;
  logic [N-1:0] scan_last;
  logic [N-1:0] after_last;
  logic [N-1:0] req_after;
  logic [N-1:0] pick_from;
  logic [N-1:0] scan_gnt;

  // The downward scan is the upward scan of the mirrored vectors, with the pointer moved
  // up one place so that the last pick itself comes first
  assign scan_req   = Reverse ? reversed(req_i) : req_i;
  assign scan_last  = Reverse ? reversed(last_i << 1) : last_i;

  // Requests strictly after the last pick win, then the lowest wraps around
  assign after_last = below_any(scan_last);
  assign req_after  = scan_req & after_last;
  assign pick_from  = (|req_after) ? req_after : scan_req;
  assign scan_gnt   = pick_from & ~below_any(pick_from);
  assign gnt_o      = Reverse ? reversed(scan_gnt) : scan_gnt;

endmodule
