// =============================================================================
// crw_trk_cam.sv : Tracker line CAM and queue link stage
// =============================================================================

module crw_trk_cam
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg     = CrwCfgFull,
    parameter  type         req_t   = crw_pkg::req_flit_t,
    localparam int unsigned NumTrk  = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumAck  = Cfg.AckWait,
    localparam int unsigned NumNode = NumTrk + NumAck,
    localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1,
    localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // request accepted in this cycle
    input  logic                     alloc_valid_i,
    input  dbid_t                    alloc_idx_i,
    input  req_t                     alloc_req_i,
    input  logic                     alloc_spec_i,
    // line queue nodes: trackers, then CompAck-wait entries
    input  logic       [NumNode-1:0] node_live_i,
    input  line_addr_t               node_line_i    [NumNode],
    input  logic       [NumNode-1:0] node_has_succ_i,
    input  logic       [NumNode-1:0] node_done_i,
    // tracker moving into a CompAck-wait entry in this cycle
    input  logic                     move_valid_i,
    input  logic       [ NumTrk-1:0] move_src_i,
    input  logic       [AckIdxW-1:0] move_dst_i,
    // request accepted in the previous cycle
    output logic                     link_valid_o,
    output dbid_t                    link_idx_o,
    output req_t                     link_req_o,
    output logic                     link_spec_o,
    output logic                     link_match_o,
    output logic                     link_wait_o,
    output logic       [NumNode-1:0] link_tail_o,
    output logic       [NumNode-1:0] link_target_o,
    // speculative pass to abort
    output logic                     kill_valid_o,
    output dbid_t                    kill_trk_o
);

  typedef logic [NumNode-1:0] node_vec_t;

  line_addr_t new_line;
  node_vec_t  match_now;
  node_vec_t  match_d;
  node_vec_t  match_q;
  node_vec_t  tail_raw;

  logic       link_valid_q;
  dbid_t      link_idx_q;
  logic       link_spec_q;
  req_t       link_req_q;

  // ===========================================================================
  // Compare
  // ===========================================================================

  assign new_line = alloc_req_i.addr[AddrWidth-1:LineOffWidth];

  // A tracker that moves into a CompAck-wait entry in this cycle takes its
  // match bit along, because the registered vector is used after the move.
  // The mover arrives one-hot to keep this path short.
  always_comb begin
    for (int n = 0; n < NumNode; n++) begin
      match_now[n] = node_live_i[n] && (node_line_i[n] == new_line);
    end
    match_d = match_now;
    for (int k = 0; k < NumAck; k++) begin
      if (move_valid_i && (move_dst_i == AckIdxW'(k))) begin
        match_d[NumTrk+k] = |(match_now[NumTrk-1:0] & move_src_i);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_valid_q <= 1'b0;
      link_idx_q   <= '0;
      link_spec_q  <= 1'b0;
      match_q      <= '0;
    end else begin
      link_valid_q <= alloc_valid_i;
      link_idx_q   <= alloc_idx_i;
      link_spec_q  <= alloc_valid_i && alloc_spec_i;
      match_q      <= alloc_valid_i ? match_d : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (alloc_valid_i) begin
      link_req_q <= alloc_req_i;
    end
  end

  // ===========================================================================
  // Link
  // ===========================================================================

  // The tail is the matched node that still has no successor. A tail that
  // completes in this cycle is skipped and the request starts at once.
  assign tail_raw      = match_q & node_live_i & ~node_has_succ_i;
  assign link_tail_o   = link_valid_q ? (tail_raw & ~node_done_i) : '0;
  assign link_target_o = link_valid_q ? tail_raw : '0;
  assign link_wait_o   = |link_tail_o;
  assign link_match_o  = |match_q;

  assign link_valid_o  = link_valid_q;
  assign link_idx_o    = link_idx_q;
  assign link_req_o    = link_req_q;
  assign link_spec_o   = link_spec_q;

  assign kill_valid_o  = link_valid_q && link_spec_q && (|match_q);
  assign kill_trk_o    = link_idx_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_one_tail :
  assert property (@(posedge clk) disable iff (!rst_n) link_valid_q |-> $onehot0(tail_raw));
  a_new_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    alloc_valid_i |-> !node_live_i[TrkIdxW'(alloc_idx_i)]);
  a_link_not_self :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid_q |-> !match_q[TrkIdxW'(link_idx_q)]);
  a_move_dst_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid_i |-> !node_live_i[NumTrk+32'(move_dst_i)]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
