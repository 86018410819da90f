// =============================================================================
// crw_trk_pick.sv : Round-robin picker with log-depth priority
// =============================================================================

module crw_trk_pick
  import crw_pkg::*;
#(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] gnt_idx_o,
    output logic            gnt_valid_o,
    // indices between the last grant and this one
    output logic [   N-1:0] passed_o
);

  typedef logic [N-1:0] vec_t;

  if (N > $bits(dbid_vec_t)) begin : g_width_check
    $error("crw_trk_pick: more requesters than the prefix OR covers");
  end

  function automatic vec_t lowest_one(vec_t vec);
    return vec & ~vec_t'(or_below(dbid_vec_t'(vec)));
  endfunction

  function automatic logic [IdxW-1:0] index_of(vec_t single);
    logic [IdxW-1:0] idx;
    idx = '0;
    for (int i = 0; i < N; i++) begin
      idx = idx | (single[i] ? IdxW'(i) : '0);
    end
    return idx;
  endfunction

  // Thermometer of indices above the last grant
  vec_t allowed_q;
  vec_t req_high;
  vec_t gnt_high;
  vec_t gnt_any;
  vec_t gnt_above;
  vec_t gnt_below;

  assign req_high    = req_i & allowed_q;
  assign gnt_high    = lowest_one(req_high);
  assign gnt_any     = lowest_one(req_i);
  assign gnt_o       = (|req_high) ? gnt_high : gnt_any;
  assign gnt_idx_o   = index_of(gnt_o);
  assign gnt_valid_o = |req_i;

  // A grant that wraps passes the indices above the last grant and those below itself
  assign gnt_above   = vec_t'(or_below(dbid_vec_t'(gnt_o)));
  assign gnt_below   = ~(gnt_above | gnt_o);
  assign passed_o    = (|req_high) ? (allowed_q & gnt_below) : (allowed_q | gnt_below);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= '1;
    end else if (advance_i && gnt_valid_o) begin
      allowed_q <= gnt_above;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_gnt_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_valid_o |-> $onehot(gnt_o));
  a_gnt_is_req :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_o & ~req_i) == '0);
  a_advance_on_gnt :
  assert property (@(posedge clk) disable iff (!rst_n) advance_i |-> gnt_valid_o);
  a_passed_not_req :
  assert property (@(posedge clk) disable iff (!rst_n) (passed_o & req_i) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
