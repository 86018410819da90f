// =============================================================================
// crw_trk_queue.sv : Tracker allocation, line queue and CompAck-wait entries
// =============================================================================

module crw_trk_queue
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg     = CrwCfgFull,
    parameter  type         req_t   = crw_pkg::req_flit_t,
    localparam int unsigned NumTrk  = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumAck  = Cfg.AckWait,
    localparam int unsigned NumNode = NumTrk + NumAck,
    localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  core_vec_t                      disabled_i,
    // REQ ingress
    input  logic                           req_valid_i,
    input  req_t                           req_i,
    // retry manager
    output logic                           rej_valid_o,
    output retry_rej_t                     rej_o,
    output logic                           grant_unres_o,
    input  logic       [NumRetryPools-1:0] grant_pend_i,
    output logic       [NumRetryPools-1:0] reserve_o,
    input  unreserve_t [NumRetryPools-1:0] unreserve_i,
    output core_vec_t  [NumRetryPools-1:0] share_held_o,
    // egress room per port
    input  port_vec_t                      dat_room_i,
    input  port_vec_t                      rsp_room_i,
    // CompAck from the RSP ingress
    input  logic                           ack_valid_i,
    input  node_id_t                       ack_src_i,
    input  txn_id_t                        ack_txn_i,
    input  dbid_t                          ack_dbid_i,
    output logic                           ackw_match_o,
    // entry fields and state
    input  logic       [       NumTrk-1:0] busy_i,
    input  line_addr_t                     line_i       [ NumTrk],
    input  node_id_t                       src_i        [ NumTrk],
    input  txn_id_t                        txn_i        [ NumTrk],
    input  logic       [       NumTrk-1:0] has_succ_i,
    input  dbid_t                          succ_i       [ NumTrk],
    input  logic       [       NumTrk-1:0] done_i,
    input  logic       [       NumTrk-1:0] move_cand_i,
    // read whose filter pass asks for a CompAck-wait entry
    input  logic       [       NumTrk-1:0] hold_want_i,
    // the request accepted now was issued speculatively
    input  logic                           spec_iss_i,
    // accepted request and its entry
    output logic                           acc_valid_o,
    output dbid_t                          acc_idx_o,
    output logic       [       NumTrk-1:0] alloc_o,
    // request accepted in the previous cycle
    output logic                           link_valid_o,
    output dbid_t                          link_idx_o,
    output req_t                           link_req_o,
    output logic                           link_spec_o,
    output logic                           link_match_o,
    output logic                           link_wait_o,
    output logic       [       NumTrk-1:0] link_tail_o,
    output logic       [       NumTrk-1:0] link_target_o,
    // speculative pass killed by a line CAM match
    output logic                           kill_valid_o,
    output dbid_t                          kill_trk_o,
    // queue successors woken, and trackers leaving for CompAck-wait entries
    output logic       [       NumTrk-1:0] wake_o,
    output logic       [       NumTrk-1:0] move_o,
    // line queue nodes: trackers, then CompAck-wait entries
    output logic       [      NumNode-1:0] node_live_o,
    output line_addr_t                     node_line_o  [NumNode],
    output logic       [       NumAck-1:0] ackw_live_o,
    // CompAck-wait entries held for a parked victim, and those that would end
    input  logic       [       NumAck-1:0] ackw_hold_i,
    output logic       [       NumAck-1:0] ackw_end_o,
    // index that holds each tracker's read until its CompAck
    output dbid_t                          hold_o       [ NumTrk],
    output logic                           hold_set_o,
    output logic       [      AckIdxW-1:0] hold_idx_o
);

  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [((NumTrk > 1) ? $clog2(NumTrk) : 1)-1:0] trk_idx_t;

  localparam trk_vec_t VicMask = ((trk_vec_t'(1) << Cfg.TrkVic) - trk_vec_t'(1)) << VicBase;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // allocation
  trk_vec_t                 free;

  // line queue
  logic       [NumNode-1:0] link_tail;
  logic       [NumNode-1:0] link_target;
  logic       [NumNode-1:0] node_has_succ;
  logic       [NumNode-1:0] node_done;

  // CompAck-wait entries
  logic                     move_valid;
  line_addr_t               move_line;
  node_id_t                 move_node;
  txn_id_t                  move_txn;
  logic                     move_has_succ;
  dbid_t                    move_succ;
  logic       [AckIdxW-1:0] move_dst;
  trk_vec_t                 move_ready;
  trk_vec_t                 move_first;
  logic                     ackw_free_valid;
  logic       [AckIdxW-1:0] ackw_free_idx;
  logic       [ NumAck-1:0] ackw_release;
  trk_vec_t                 resv_q;
  logic       [AckIdxW-1:0] resv_idx_q      [NumTrk];
  logic       [ NumAck-1:0] ackw_hit;
  line_addr_t               ackw_line       [NumAck];
  logic       [ NumAck-1:0] ackw_has_succ;
  dbid_t                    ackw_succ       [NumAck];

  // ===========================================================================
  // Allocation
  // ===========================================================================

  crw_trk_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_i  (req_valid_i),
      .req_op_i     (req_i.op),
      .req_src_i    (req_i.src),
      .req_txn_i    (req_i.txn),
      .req_granted_i(req_i.granted),
      .busy_i       (busy_i),
      .src_i        (src_i),
      .free_i       (free),
      .dat_room_i   (dat_room_i),
      .rsp_room_i   (rsp_room_i),
      .acc_valid_o  (acc_valid_o),
      .acc_idx_o    (acc_idx_o),
      .rej_valid_o  (rej_valid_o),
      .rej_o        (rej_o),
      .grant_unres_o(grant_unres_o),
      .grant_pend_i (grant_pend_i),
      .reserve_o    (reserve_o),
      .unreserve_i  (unreserve_i),
      .share_held_o (share_held_o)
  );

  // Entries that leave now, by completion or by a move to a CompAck-wait entry
  assign free = done_i | move_o;

  assign alloc_o = acc_valid_o ? trk_vec_t'(dbid_onehot(acc_idx_o)) : '0;

  // ===========================================================================
  // Line CAM and queue
  // ===========================================================================

  always_comb begin
    node_live_o   = {ackw_live_o, busy_i & ~VicMask};
    node_has_succ = {ackw_has_succ, has_succ_i};
    node_done     = {ackw_hit, done_i};
    for (int i = 0; i < NumTrk; i++) begin
      node_line_o[i] = line_i[i];
    end
    for (int k = 0; k < NumAck; k++) begin
      node_line_o[NumTrk+k] = ackw_line[k];
    end
  end

  crw_trk_cam #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid_i  (acc_valid_o),
      .alloc_idx_i    (acc_idx_o),
      .alloc_req_i    (req_i),
      .alloc_spec_i   (spec_iss_i),
      .node_live_i    (node_live_o),
      .node_line_i    (node_line_o),
      .node_has_succ_i(node_has_succ),
      .node_done_i    (node_done),
      .move_valid_i   (move_valid),
      .move_src_i     (move_first),
      .move_dst_i     (move_dst),
      .link_valid_o   (link_valid_o),
      .link_idx_o     (link_idx_o),
      .link_req_o     (link_req_o),
      .link_spec_o    (link_spec_o),
      .link_match_o   (link_match_o),
      .link_wait_o    (link_wait_o),
      .link_tail_o    (link_tail),
      .link_target_o  (link_target),
      .kill_valid_o   (kill_valid_o),
      .kill_trk_o     (kill_trk_o)
  );

  assign link_tail_o   = link_tail[NumTrk-1:0];
  assign link_target_o = link_target[NumTrk-1:0];

  // A completing node wakes exactly the entry queued behind it
  always_comb begin
    wake_o = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (done_i[i] && has_succ_i[i]) begin
        wake_o |= trk_vec_t'(dbid_onehot(succ_i[i]));
      end
    end
    for (int k = 0; k < NumAck; k++) begin
      if (ackw_hit[k] && ackw_has_succ[k]) begin
        wake_o |= trk_vec_t'(dbid_onehot(ackw_succ[k]));
      end
    end
  end

  // ===========================================================================
  // CompAck-wait entries
  // ===========================================================================

  // A read's filter pass reserves the lowest free entry, whose index its
  // CompData then carries. A read that finds none keeps its tracker until the
  // CompAck and never moves.
  assign hold_set_o = (|hold_want_i) && ackw_free_valid;
  assign hold_idx_o = ackw_free_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resv_q <= '0;
      for (int i = 0; i < NumTrk; i++) begin
        resv_idx_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        if (hold_want_i[i] && ackw_free_valid) begin
          resv_q[i]     <= 1'b1;
          resv_idx_q[i] <= ackw_free_idx;
        end else if (done_i[i] || move_o[i]) begin
          resv_q[i] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    ackw_release = '0;
    for (int i = 0; i < NumTrk; i++) begin
      hold_o[i] = resv_q[i] ? dbid_t'(NumTrk + int'(resv_idx_q[i])) : dbid_t'(i);
      if (done_i[i] && resv_q[i]) begin
        ackw_release = ackw_release | (NumAck'(1) << resv_idx_q[i]);
      end
    end
  end

  // One mover per cycle, into its own reserved entry
  assign move_ready = move_cand_i & resv_q;
  assign move_first = move_ready & ~trk_vec_t'(or_below(dbid_vec_t'(move_ready)));

  // One-hot AND-OR select of the mover's fields
  always_comb begin
    move_line     = '0;
    move_node     = '0;
    move_txn      = '0;
    move_has_succ = 1'b0;
    move_succ     = '0;
    move_dst      = '0;
    for (int i = 0; i < NumTrk; i++) begin
      move_line     = move_line | (move_first[i] ? line_i[i] : '0);
      move_node     = move_node | (move_first[i] ? src_i[i] : '0);
      move_txn      = move_txn | (move_first[i] ? txn_i[i] : '0);
      move_has_succ = move_has_succ | (move_first[i] && has_succ_i[i]);
      move_succ     = move_succ | (move_first[i] ? succ_i[i] : '0);
      move_dst      = move_dst | (move_first[i] ? resv_idx_q[i] : '0);
    end
  end
  assign move_valid = |move_ready;
  assign move_o     = move_first;

  crw_trk_ackw #(
      .Cfg(Cfg)
  ) u_ackw (
      .clk            (clk),
      .rst_n          (rst_n),
      .free_valid_o   (ackw_free_valid),
      .free_idx_o     (ackw_free_idx),
      .resv_valid_i   (hold_set_o),
      .release_i      (ackw_release),
      .move_valid_i   (move_valid),
      .move_dst_i     (move_dst),
      .move_line_i    (move_line),
      .move_src_i     (move_node),
      .move_txn_i     (move_txn),
      .move_has_succ_i(move_has_succ),
      .move_succ_i    (move_succ),
      .ack_valid_i    (ack_valid_i),
      .ack_src_i      (ack_src_i),
      .ack_txn_i      (ack_txn_i),
      .ack_dbid_i     (ack_dbid_i),
      .disabled_i     (disabled_i),
      .hit_o          (ackw_hit),
      .ack_match_o    (ackw_match_o),
      .end_hold_i     (ackw_hold_i),
      .end_o          (ackw_end_o),
      .link_i         (link_tail[NumNode-1:NumTrk]),
      .link_succ_i    (link_idx_o),
      .live_o         (ackw_live_o),
      .line_o         (ackw_line),
      .has_succ_o     (ackw_has_succ),
      .succ_o         (ackw_succ)
  );

  // CompAck-wait entries are never the target that a mover must wait for
  logic unused_link_target;
  assign unused_link_target = ^link_target[NumNode-1:NumTrk];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid_o |-> !busy_i[trk_idx_t'(acc_idx_o)]);
  a_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_o & VicMask) == '0);
  a_victim_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n) ((link_tail[NumTrk-1:0] & VicMask) == '0));
  a_move_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(move_o));
  a_hold_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(hold_want_i));
  a_hold_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) (hold_want_i & resv_q) == '0);
  a_moved_done_apart :
  assert property (@(posedge clk) disable iff (!rst_n) (move_o & done_i) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
