// =============================================================================
// crw_trk.sv : Slice tracker with line queues and pass issue
// =============================================================================

module crw_trk
  import crw_pkg::*;
#(
    parameter cfg_t Cfg        = CrwCfgFull,
    parameter type  req_t      = crw_pkg::req_flit_t,
    parameter type  rsp_t      = crw_pkg::rsp_flit_t,
    parameter type  pass_req_t = crw_pkg::pass_req_t,
    parameter type  pass_res_t = crw_pkg::pass_res_t,
    parameter type  mnt_req_t  = crw_pkg::mnt_req_t
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic         [ SliceIdWidth-1:0] slice_id_i,
    input  core_vec_t                        disabled_i,
    // REQ ingress, sunk in the cycle it is valid
    input  logic                             req_valid_i,
    input  req_t                             req_i,
    // retry manager
    output logic                             rej_valid_o,
    output retry_rej_t                       rej_o,
    output logic                             grant_unres_o,
    output logic                             txn_reuse_o,
    input  logic         [NumRetryPools-1:0] grant_pend_i,
    output logic         [NumRetryPools-1:0] reserve_o,
    input  unreserve_t   [NumRetryPools-1:0] unreserve_i,
    // CompAck from the RSP ingress
    input  logic                             ack_valid_i,
    input  node_id_t                         ack_src_i,
    input  txn_id_t                          ack_txn_i,
    // WriteData complete in the ingress buffer
    input  logic                             wdata_valid_i,
    input  dbid_t                            wdata_trk_i,
    input  logic                             wdata_cancel_i,
    // issue candidate to P0
    output logic                             iss_valid_o,
    output pass_req_t                        iss_o,
    input  logic                             iss_ack_i,
    // LLC sets of passes that have not written their row
    input  logic         [              1:0] busy_valid_i,
    input  llc_set_t                         busy_set_i       [2],
    // speculative pass killed by a line CAM match
    output logic                             kill_valid_o,
    output dbid_t                            kill_trk_o,
    // way-lock mask of one set
    input  llc_set_t                         lk_set_i,
    output llc_way_vec_t                     lk_mask_o,
    // pass outcome, and the filter entry evicted by it
    input  logic                             res_valid_i,
    input  pass_res_t                        res_i,
    input  addr_t                            vic_addr_i,
    input  core_vec_t                        vic_targets_i,
    input  sf_own_e                          vic_own_i,
    input  core_idx_t                        vic_owner_i,
    // victim tracker for a filter eviction decided in P4
    output logic                             vic_free_o,
    output dbid_t                            vic_trk_o,
    // victim-pool trackers for maintenance and scrub passes
    input  logic                             mnt_valid_i,
    input  mnt_req_t                         mnt_req_i,
    output logic                             mnt_ready_o,
    output logic                             mnt_live_o,
    // snoop answers complete
    input  logic                             snp_done_valid_i,
    input  dbid_t                            snp_done_trk_i,
    input  logic                             snp_done_fwded_i,
    input  logic                             snp_done_data_i,
    input  logic                             snp_done_poison_i,
    // delivery and lock releases
    input  logic                             dlv_valid_i,
    input  dbid_t                            dlv_trk_i,
    input  logic         [              1:0] unlock_valid_i,
    input  dbid_t                            unlock_trk_i     [2],
    // merge buffer entries, taken with the DBID of an atomic or partial write
    input  logic                             mbuf_free_i,
    output logic                             mbuf_alloc_o,
    output dbid_t                            mbuf_alloc_trk_o,
    output req_t                             mbuf_alloc_req_o,
    output logic                             mbuf_poison_o,
    input  logic                             mbuf_done_valid_i,
    input  dbid_t                            mbuf_done_trk_i,
    output dbid_vec_t                        free_o,
    output dbid_vec_t                        line_vic_o,
    // RSP egress
    output logic                             rsp_valid_o,
    output rsp_t                             rsp_o,
    input  logic                             rsp_ready_i,
    // occupancy
    output logic         [              7:0] live_count_o
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int unsigned NumAck = Cfg.AckWait;
  localparam int unsigned NumNode = NumTrk + NumAck;
  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1;
  localparam int unsigned SetW = $clog2(Cfg.LlcSets);
  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;
  localparam int unsigned NumVic = Cfg.TrkVic;
  localparam int unsigned SfSetWidth = $clog2(Cfg.SfSets);
  localparam int unsigned VicIdxW = (NumVic > 1) ? $clog2(NumVic) : 1;

  if (NumTrk > (1 << DbidWidth)) begin : g_dbid_check
    $error("crw_trk: tracker count exceeds the DBID range");
  end
  if (Cfg.TrkIo != 2 * (Cfg.TrkIo / 2)) begin : g_io_check
    $error("crw_trk: I/O pool must split evenly over two ports");
  end

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [SetW-1:0] set_idx_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;

  typedef enum logic [3:0] {
    TrkFree  = 4'd0,
    TrkLink  = 4'd1,
    TrkWait  = 4'd2,
    TrkDbid  = 4'd3,
    TrkData  = 4'd4,
    TrkReady = 4'd5,
    TrkPass  = 4'd6,
    TrkPost  = 4'd7,
    TrkSnp   = 4'd8,
    TrkVic   = 4'd9,
    TrkComp  = 4'd10,
    TrkMerge = 4'd11
  } trk_state_e;

  typedef struct packed {
    pass_phase_e phase;
    moesi_e      grant;
    core_vec_t   targets;
    sf_own_e     vic_own;
    core_idx_t   vic_owner;
    mnt_pass_e   mnt;
    llc_way_t    mnt_way;
  } pick_fields_t;

  typedef enum logic [1:0] {
    IssStored = 2'd0,
    IssLink   = 2'd1,
    IssSpec   = 2'd2
  } iss_src_e;

  function automatic trk_vec_t onehot(dbid_t idx);
    trk_vec_t vec;
    for (int i = 0; i < NumTrk; i++) begin
      vec[i] = (idx == dbid_t'(i));
    end
    return vec;
  endfunction

  // Bit i is the OR of the bits below i, a prefix OR in log2(NumTrk) levels
  function automatic trk_vec_t or_below(trk_vec_t vec);
    trk_vec_t below;
    below = vec << 1;
    for (int shift = 1; shift < NumTrk; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return below;
  endfunction

  function automatic set_idx_t set_of(addr_t addr);
    return set_idx_t'(llc_set_of(addr));
  endfunction

  function automatic logic hits_busy(set_idx_t set, logic [1:0] valid, set_idx_t busy0,
                                     set_idx_t busy1);
    return (valid[0] && (set == busy0)) || (valid[1] && (set == busy1));
  endfunction

  function automatic logic is_wb(req_op_e op);
    return op == ReqWriteBack;
  endfunction

  function automatic logic is_read(req_op_e op);
    return (op == ReqReadShared) || (op == ReqReadUnique) || (op == ReqCleanUnique) ||
        (op == ReqReadOnce);
  endfunction

  function automatic logic is_write_unique(req_op_e op);
    return (op == ReqWriteUniqueFull) || (op == ReqWriteUniquePtl);
  endfunction

  function automatic trk_vec_t range_mask(int unsigned base, int unsigned size);
    trk_vec_t mask;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      mask[i] = (i >= base) && (i < base + size);
    end
    return mask;
  endfunction

  localparam trk_vec_t VicMask = range_mask(VicBase, NumVic);

  // Maintenance keeps one victim tracker for filter evictions and for the
  // victims that the filter walk hands over, except in a one-tracker pool
  localparam int unsigned MntSpare = (NumVic > 1) ? 1 : 0;

  // Passes ordered in the line of their address
  function automatic logic line_kind(mnt_pass_e kind);
    return kind inside {MntPassNone, MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  // Maintenance trackers, for which a WriteBack or EvictClean sent DBID has passed
  function automatic logic mnt_order(mnt_pass_e kind);
    return kind inside {MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  // ===========================================================================
  // Entries
  // ===========================================================================

  trk_state_e                  state_q         [ NumTrk];
  // Packed, so that synthesis keeps the request array in flops
  req_t        [   NumTrk-1:0] req_q;
  trk_vec_t                    replay_q;
  trk_vec_t                    wdata_q;
  trk_vec_t                    cancel_q;
  trk_vec_t                    kill_pend_q;
  trk_vec_t                    exp_dlv_q;
  trk_vec_t                    exp_wdata_q;
  trk_vec_t                    exp_ack_q;
  trk_vec_t                    lock_q;
  set_idx_t                    lock_set_q      [ NumTrk];
  llc_way_t                    lock_way_q      [ NumTrk];
  trk_vec_t                    has_succ_q;
  dbid_t                       succ_q          [ NumTrk];

  // coherence
  pass_phase_e                 phase_q         [ NumTrk];
  trk_vec_t                    next_q;
  pass_phase_e                 next_phase_q    [ NumTrk];
  trk_vec_t                    passed_q;
  trk_vec_t                    as_read_q;
  moesi_e                      grant_q         [ NumTrk];
  trk_vec_t                    poison_q;
  trk_vec_t                    fwded_q;
  core_vec_t                   vic_tgt_q       [ NumVic];
  sf_own_e                     vic_own_q       [ NumVic];
  core_idx_t                   vic_owner_q     [ NumVic];
  mnt_pass_e                   vic_kind_q      [ NumVic];
  llc_way_t                    vic_way_q       [ NumVic];
  trk_vec_t                    dbid_q;
  trk_vec_t                    mnt_alloc_vec;
  trk_vec_t                    src_dis;
  trk_vec_t                    snp_done_vec;
  trk_vec_t                    mbuf_done_vec;
  trk_vec_t                    ack_gone;
  trk_vec_t                    blocked;
  trk_vec_t                    vic_alloc_vec;
  logic        [   NumVic-1:0] vic_wait;
  trk_vec_t                    vic_wait_vec;

  trk_vec_t                    busy_vec;
  line_addr_t                  trk_line        [ NumTrk];

  // allocation
  logic                        acc_valid;
  dbid_t                       acc_idx;
  trk_vec_t                    alloc_vec;

  // line queue
  logic                        link_valid;
  dbid_t                       link_idx;
  req_t                        link_req;
  logic                        link_spec;
  logic                        link_match;
  logic                        link_wait;
  logic        [  NumNode-1:0] link_tail;
  logic        [  NumNode-1:0] link_target;
  logic        [  NumNode-1:0] node_live;
  line_addr_t                  node_line       [NumNode];
  logic        [  NumNode-1:0] node_has_succ;
  logic        [  NumNode-1:0] node_done;
  trk_vec_t                    wake_vec;

  // CompAck-wait entries
  logic                        move_valid;
  line_addr_t                  move_line;
  node_id_t                    move_node;
  txn_id_t                     move_txn;
  logic                        move_has_succ;
  dbid_t                       move_succ;
  trk_vec_t                    move_cand;
  trk_vec_t                    move_first;
  trk_vec_t                    move_vec;
  logic                        ackw_free_valid;
  logic        [  AckIdxW-1:0] ackw_free_idx;
  logic        [   NumAck-1:0] ackw_hit;
  logic        [   NumAck-1:0] ackw_live;
  line_addr_t                  ackw_line       [ NumAck];
  logic        [   NumAck-1:0] ackw_has_succ;
  dbid_t                       ackw_succ       [ NumAck];

  // events
  trk_vec_t                    res_vec;
  trk_vec_t                    dlv_vec;
  trk_vec_t                    unlock_vec;
  trk_vec_t                    wdata_vec;
  trk_vec_t                    ack_trk_vec;
  trk_vec_t                    reuse_trk_vec;
  logic                        ackw_reuse;
  logic                        res_left;
  trk_vec_t                    post_left;
  trk_vec_t                    res_done;
  trk_vec_t                    done_vec;
  trk_vec_t                    free_vec;
  trk_vec_t                    self_vec;
  trk_vec_t                    resume_vec;
  logic     [      NumVic-1:0] walk_resume_q;

  // issue
  trk_vec_t                    set_busy;
  trk_vec_t                    ready_vec;
  trk_vec_t                    pick_vec;
  logic        [  TrkIdxW-1:0] pick_idx;
  logic                        pick_valid;
  req_t                        pick_req;
  set_idx_t                    busy_idx        [      2];
  logic                        link_busy;
  logic                        spec_busy;
  logic                        link_offer;
  logic                        spec_offer;
  iss_src_e                    iss_src;
  logic                        iss_fire;
  trk_vec_t                    iss_vec;

  // DBID responses
  trk_vec_t                    comp_req;
  trk_vec_t                    comp_gnt;
  logic        [  TrkIdxW-1:0] comp_pick;
  logic                        comp_any;
  logic                        comp_load;
  trk_vec_t                    comp_vec;
  trk_vec_t                    dbid_req;
  trk_vec_t                    dbid_gnt;
  logic        [  TrkIdxW-1:0] dbid_pick;
  logic                        dbid_any;
  logic                        dbid_load;
  dbid_t                       dbid_trk;
  trk_vec_t                    dbid_vec;
  logic                        rsp_valid_q;
  rsp_t                        rsp_q;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      busy_vec[i] = (state_q[i] != TrkFree);
      trk_line[i] = req_q[i].addr[AddrWidth-1:LineOffWidth];
      src_dis[i]  = !VicMask[i] && (req_q[i].src < node_id_t'(MaxCores)) &&
                    disabled_i[req_q[i].src[CoreIdxWidth-1:0]];
    end
  end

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
      .busy_i       (busy_vec),
      .acc_valid_o  (acc_valid),
      .acc_idx_o    (acc_idx),
      .rej_valid_o  (rej_valid_o),
      .rej_o        (rej_o),
      .grant_unres_o(grant_unres_o),
      .grant_pend_i (grant_pend_i),
      .reserve_o    (reserve_o),
      .unreserve_i  (unreserve_i)
  );

  assign alloc_vec = acc_valid ? onehot(acc_idx) : '0;

  // ===========================================================================
  // Line CAM and queue
  // ===========================================================================

  always_comb begin
    node_live     = {ackw_live, busy_vec & ~VicMask};
    node_has_succ = {ackw_has_succ, has_succ_q};
    node_done     = {ackw_hit, done_vec};
    for (int i = 0; i < NumTrk; i++) begin
      node_line[i] = trk_line[i];
    end
    for (int k = 0; k < NumAck; k++) begin
      node_line[NumTrk+k] = ackw_line[k];
    end
  end

  crw_trk_cam #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid_i  (acc_valid),
      .alloc_idx_i    (acc_idx),
      .alloc_req_i    (req_i),
      .alloc_spec_i   (iss_fire && (iss_src == IssSpec)),
      .node_live_i    (node_live),
      .node_line_i    (node_line),
      .node_has_succ_i(node_has_succ),
      .node_done_i    (node_done),
      .move_valid_i   (move_valid),
      .move_src_i     (move_first),
      .move_dst_i     (ackw_free_idx),
      .link_valid_o   (link_valid),
      .link_idx_o     (link_idx),
      .link_req_o     (link_req),
      .link_spec_o    (link_spec),
      .link_match_o   (link_match),
      .link_wait_o    (link_wait),
      .link_tail_o    (link_tail),
      .link_target_o  (link_target),
      .kill_valid_o   (kill_valid_o),
      .kill_trk_o     (kill_trk_o)
  );

  // A completing node wakes exactly the entry queued behind it
  always_comb begin
    wake_vec = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (done_vec[i] && has_succ_q[i]) begin
        wake_vec |= onehot(succ_q[i]);
      end
    end
    for (int k = 0; k < NumAck; k++) begin
      if (ackw_hit[k] && ackw_has_succ[k]) begin
        wake_vec |= onehot(ackw_succ[k]);
      end
    end
  end

  // ===========================================================================
  // CompAck-wait entries
  // ===========================================================================

  // A tracker moves in the cycle its last other expectation clears. One that
  // is the link target in this cycle stays, because its successor pointer is
  // being written.
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      move_cand[i] = (state_q[i] == TrkPost) && exp_ack_q[i] && !ack_gone[i] && !next_q[i] &&
                     (!exp_dlv_q[i] || dlv_vec[i]) && (!exp_wdata_q[i] || wdata_vec[i]) &&
                     (!lock_q[i] || unlock_vec[i]) && !link_target[i];
    end
  end

  assign move_first = move_cand & ~or_below(move_cand);

  // One-hot AND-OR select of the mover's fields
  always_comb begin
    move_line     = '0;
    move_node     = '0;
    move_txn      = '0;
    move_has_succ = 1'b0;
    move_succ     = '0;
    for (int i = 0; i < NumTrk; i++) begin
      move_line     = move_line | (move_first[i] ? trk_line[i] : '0);
      move_node     = move_node | (move_first[i] ? req_q[i].src : '0);
      move_txn      = move_txn | (move_first[i] ? req_q[i].txn : '0);
      move_has_succ = move_has_succ | (move_first[i] && has_succ_q[i]);
      move_succ     = move_succ | (move_first[i] ? succ_q[i] : '0);
    end
  end
  assign move_valid = (|move_cand) && ackw_free_valid;
  assign move_vec   = move_valid ? move_first : '0;

  crw_trk_ackw #(
      .Cfg(Cfg)
  ) u_ackw (
      .clk            (clk),
      .rst_n          (rst_n),
      .move_valid_i   (move_valid),
      .move_line_i    (move_line),
      .move_src_i     (move_node),
      .move_txn_i     (move_txn),
      .move_has_succ_i(move_has_succ),
      .move_succ_i    (move_succ),
      .free_valid_o   (ackw_free_valid),
      .free_idx_o     (ackw_free_idx),
      .ack_valid_i    (ack_valid_i),
      .ack_src_i      (ack_src_i),
      .ack_txn_i      (ack_txn_i),
      .disabled_i     (disabled_i),
      .hit_o          (ackw_hit),
      .req_valid_i    (req_valid_i),
      .req_src_i      (req_i.src),
      .req_txn_i      (req_i.txn),
      .reuse_o        (ackw_reuse),
      .link_i         (link_tail[NumNode-1:NumTrk]),
      .link_succ_i    (link_idx),
      .live_o         (ackw_live),
      .line_o         (ackw_line),
      .has_succ_o     (ackw_has_succ),
      .succ_o         (ackw_succ)
  );

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    res_vec = res_valid_i ? onehot(res_i.trk) : '0;
    dlv_vec = dlv_valid_i ? onehot(dlv_trk_i) : '0;
    wdata_vec = wdata_valid_i ? onehot(wdata_trk_i) : '0;
    unlock_vec = (unlock_valid_i[0] ? onehot(unlock_trk_i[0]) : '0) |
        (unlock_valid_i[1] ? onehot(unlock_trk_i[1]) : '0);
    snp_done_vec = snp_done_valid_i ? onehot(snp_done_trk_i) : '0;
    mbuf_done_vec = mbuf_done_valid_i ? onehot(mbuf_done_trk_i) : '0;
    // A CompAck may overtake the snoop answers when the owner forwards
    for (int i = 0; i < NumTrk; i++) begin
      ack_trk_vec[i] = ack_valid_i && !(state_q[i] inside {TrkFree, TrkLink, TrkWait}) &&
                       exp_ack_q[i] && (req_q[i].src == ack_src_i) && (req_q[i].txn == ack_txn_i);
      ack_gone[i] = ack_trk_vec[i] || (exp_ack_q[i] && src_dis[i]);
      reuse_trk_vec[i] = req_valid_i && !(state_q[i] inside {TrkFree, TrkLink, TrkWait}) &&
                         exp_ack_q[i] && !ack_gone[i] && (req_q[i].src == req_i.src) &&
                         (req_q[i].txn == req_i.txn);
    end
  end

  assign txn_reuse_o = (|reuse_trk_vec) || ackw_reuse;

  // Fills are followed by the pipe, which releases the fill's way lock
  logic unused_exp_fill;
  assign unused_exp_fill = res_i.exp_fill;

  // A later pass follows once the data of this one is out, without waiting for the CompAck
  logic [NumTrk-1:0] next_left;

  assign res_left = res_i.exp_dlv || res_i.exp_wdata || res_i.exp_ack || res_i.lock;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      next_left[i] = (exp_dlv_q[i] && !dlv_vec[i]) || (exp_wdata_q[i] && !wdata_vec[i]) ||
                     (lock_q[i] && !unlock_vec[i]);
      post_left[i] = next_left[i] || next_q[i] || (exp_ack_q[i] && !ack_gone[i]);
      // A later pass reports no CompAck, so the one that the decide pass
      // expected is checked here. Without it a forwarded read whose copy is
      // placed would leave the line CAM before its CompAck.
      res_done[i] = res_vec[i] && (res_i.status == PassDone) && !res_left && !res_i.exp_snp &&
                    !res_i.place_wdata && !res_i.comp && !pass_next(i) && !place_comp(i) &&
                    !(exp_ack_q[i] && !ack_gone[i]) && !res_i.mnt_more && !write_next(i) &&
                    !self_vec[i];
      done_vec[i] = ((state_q[i] == TrkPost) && !post_left[i]) ||
                     ((state_q[i] == TrkPass) && res_done[i]);
    end
  end

  // An upgrade that snooped other holders, and a WriteUnique, are completed
  // after their placement pass
  function automatic logic place_comp(int i);
    return (phase_q[i] == PhPlace) && !VicMask[i] &&
        (((req_q[i].op == ReqCleanUnique) && !as_read_q[i]) || is_write_unique(req_q[i].op));
  endfunction

  // Filter pass of a home write, which sends DBID next, and the old-line read
  // of a merge, which waits for the merge buffer
  function automatic logic write_next(int i);
    return !VicMask[i] && (((phase_q[i] == PhDecide) && home_write_op(req_q[i])) ||
                           ((phase_q[i] == PhRead) && merge_op(req_q[i])));
  endfunction

  // Pass that follows a completed placement: the read when no core forwarded
  function automatic logic pass_next(int i);
    return (phase_q[i] == PhPlace) && !VicMask[i] && is_read(req_q[i].op) &&
        (as_read_q[i] || (req_q[i].op != ReqCleanUnique)) && !fwded_q[i];
  endfunction

  assign free_vec = done_vec | move_vec;

  always_comb begin
    free_o = '0;
    free_o[NumTrk-1:0] = free_vec;
  end

  // ===========================================================================
  // Victim trackers
  // ===========================================================================

  // A victim waits for every passed transaction of its line, and blocks every
  // one that has not passed. The trackers of the line are compared each cycle.
  logic       [ NumVic-1:0]              vic_live;
  line_addr_t                            vic_line     [NumVic];
  logic       [ NumVic-1:0][NumNode-1:0] vic_match;
  logic       [NumNode-1:0]              node_passed;
  logic       [ NumVic-1:0]              vic_free_vec;
  logic       [VicIdxW-1:0]              vic_free_idx;

  logic       [NumVic-1:0]               vic_mnt_order;
  logic       [NumNode-1:0]              node_dbid;
  logic       [NumNode-1:0]              node_passing;
  trk_vec_t                              vic_hold;
  trk_vec_t                              vic_hold_q;

  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_live[k]      = busy_vec[VicBase+k] && line_kind(vic_kind_q[k]);
      vic_line[k]      = trk_line[VicBase+k];
      vic_mnt_order[k] = mnt_order(vic_kind_q[k]);
    end
    node_passed = {ackw_live, busy_vec & passed_q & ~VicMask};
    node_dbid   = {{NumAck{1'b0}}, busy_vec & dbid_q & ~VicMask};
    for (int i = 0; i < NumTrk; i++) begin
      node_passing[i] = (state_q[i] == TrkPass) && !VicMask[i];
    end
    for (int k = 0; k < NumAck; k++) begin
      node_passing[NumTrk+k] = 1'b0;
    end
    for (int k = 0; k < NumVic; k++) begin
      for (int n = 0; n < NumNode; n++) begin
        vic_match[k][n] = vic_live[k] && node_live[n] && (node_line[n] == vic_line[k]);
      end
      vic_wait[k] = |(vic_match[k] & (node_passed | (vic_mnt_order[k] ? node_dbid : '0)));
    end
    vic_wait_vec = '0;
    vic_hold     = '0;
    for (int k = 0; k < NumVic; k++) begin
      vic_wait_vec[VicBase+k] = vic_wait[k];
      vic_hold[VicBase+k] = vic_wait[k] || |(vic_match[k] & node_passing);
    end
    for (int i = 0; i < NumTrk; i++) begin
      blocked[i] = 1'b0;
      for (int k = 0; k < NumVic; k++) begin
        blocked[i] = blocked[i] | (vic_match[k][i] && !(vic_mnt_order[k] && dbid_q[i]));
      end
      blocked[i] = blocked[i] && !passed_q[i];
    end
  end

  // Trackers with a live victim tracker of their line
  always_comb begin
    line_vic_o = '0;
    for (int i = 0; i < NumTrk; i++) begin
      for (int k = 0; k < NumVic; k++) begin
        line_vic_o[i] = line_vic_o[i] | vic_match[k][i];
      end
    end
  end

  // The hold is registered to keep the line compare off the issue path. A
  // victim allocated in this cycle holds its line's trackers from the next
  // cycle, which is before any pass for that filter set may issue.
  trk_vec_t blocked_q;
  trk_vec_t blocked_new;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      blocked_new[i] = ((|vic_alloc_vec) && busy_vec[i] && !VicMask[i] &&
                        (trk_line[i] == vic_addr_i[AddrWidth-1:LineOffWidth])) ||
                       ((|mnt_alloc_vec) && line_kind(mnt_req_i.kind) && busy_vec[i] &&
                        !VicMask[i] && !(mnt_order(mnt_req_i.kind) && dbid_q[i]) &&
                        (trk_line[i] == mnt_req_i.addr[AddrWidth-1:LineOffWidth]));
    end
  end

  // A victim that left TrkVic is held again while a tracker of its line
  // passes. The hold is registered as well, and it counts a pass in flight,
  // because that pass sets passed_q only in the cycle after its P5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q  <= '0;
      vic_hold_q <= '0;
    end else begin
      blocked_q  <= blocked | blocked_new;
      vic_hold_q <= vic_hold;
    end
  end

  function automatic logic victim_line(line_addr_t line, logic [NumVic-1:0] live,
                                       line_addr_t lines[NumVic]);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NumVic; k++) begin
      hit = hit | (live[k] && (lines[k] == line));
    end
    return hit;
  endfunction

  // Maintenance takes the highest idle victim tracker, and only in a cycle
  // with no pass in P4, because such a pass may claim the registered free
  // tracker. A pass issued four cycles ago is in P4 now.
  logic [     3:0] claim_q;
  logic [NumVic-1:0] vic_idle;
  logic [NumVic-1:0] mnt_pick;
  logic              mnt_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[2:0], iss_fire};
    end
  end

  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_idle[k] = (state_q[VicBase+k] == TrkFree) && !vic_alloc_vec[VicBase+k];
    end
    mnt_pick = '0;
    for (int k = 0; k < NumVic; k++) begin
      if (vic_idle[k]) mnt_pick = NumVic'(1) << k;
    end
    if (MntSpare != 0) begin
      mnt_room = (vic_idle & (vic_idle - NumVic'(1))) != '0;
    end else begin
      mnt_room = vic_idle != '0;
    end
  end

  assign mnt_ready_o = mnt_room && !claim_q[3];

  always_comb begin
    mnt_alloc_vec = '0;
    for (int k = 0; k < NumVic; k++) begin
      mnt_alloc_vec[VicBase+k] = mnt_valid_i && mnt_ready_o && mnt_pick[k];
    end
  end

  // Lowest free victim tracker, registered for the P4 decision
  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_free_vec[k] = vic_idle[k] && !mnt_alloc_vec[VicBase+k];
    end
    vic_free_idx = '0;
    for (int k = NumVic - 1; k >= 0; k--) begin
      if (vic_free_vec[k]) vic_free_idx = VicIdxW'(k);
    end
  end

  // Command trackers still live, for the end of a command
  always_comb begin
    mnt_live_o = 1'b0;
    for (int k = 0; k < NumVic; k++) begin
      mnt_live_o = mnt_live_o || (busy_vec[VicBase+k] && (vic_kind_q[k] != MntPassNone) &&
                                  (vic_kind_q[k] != MntPassScrub));
    end
  end

  // A victim that the filter walk hands over is a flush victim
  mnt_pass_e res_kind;

  always_comb begin
    res_kind = MntPassNone;
    for (int k = 0; k < NumVic; k++) begin
      if (res_i.trk == dbid_t'(VicBase + k)) res_kind = vic_kind_q[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_free_o <= 1'b0;
      vic_trk_o  <= '0;
    end else begin
      vic_free_o <= |vic_free_vec;
      vic_trk_o  <= dbid_t'(VicBase) + dbid_t'(vic_free_idx);
    end
  end

  assign vic_alloc_vec = (res_valid_i && (res_i.status == PassDone) && res_i.vic_alloc) ? onehot(
      res_i.vic_trk
  ) : '0;

  // A filter walk pass that finds no free victim tracker hands its entry to
  // its own tracker, which returns to the walk of the set once that flush
  // victim is done, so that a one-tracker pool still completes a flush
  always_comb begin
    self_vec   = vic_alloc_vec & busy_vec;
    resume_vec = '0;
    for (int k = 0; k < NumVic; k++) begin
      resume_vec[VicBase+k] = walk_resume_q[k] && done_vec[VicBase+k];
    end
  end

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      replay_q    <= '0;
      wdata_q     <= '0;
      cancel_q    <= '0;
      kill_pend_q <= '0;
      exp_dlv_q   <= '0;
      exp_wdata_q <= '0;
      exp_ack_q   <= '0;
      lock_q      <= '0;
      has_succ_q  <= '0;
      next_q      <= '0;
      passed_q    <= '0;
      as_read_q   <= '0;
      poison_q    <= '0;
      fwded_q     <= '0;
      dbid_q      <= '0;
      for (int i = 0; i < NumTrk; i++) begin
        state_q[i]      <= TrkFree;
        lock_set_q[i]   <= '0;
        lock_way_q[i]   <= '0;
        succ_q[i]       <= '0;
        phase_q[i]      <= PhDecide;
        next_phase_q[i] <= PhDecide;
        grant_q[i]      <= StI;
      end
      walk_resume_q <= '0;
      for (int k = 0; k < NumVic; k++) begin
        vic_tgt_q[k]   <= '0;
        vic_own_q[k]   <= SfOwnNone;
        vic_owner_q[k] <= '0;
        vic_kind_q[k]  <= MntPassNone;
        vic_way_q[k]   <= '0;
      end
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        if (unlock_vec[i]) begin
          lock_q[i] <= 1'b0;
        end

        unique case (state_q[i])
          TrkFree: begin
            if (alloc_vec[i] || vic_alloc_vec[i] || mnt_alloc_vec[i]) begin
              state_q[i]     <= (vic_alloc_vec[i] || mnt_alloc_vec[i]) ? TrkVic : TrkLink;
              dbid_q[i]      <= 1'b0;
              replay_q[i]    <= 1'b0;
              wdata_q[i]     <= 1'b0;
              cancel_q[i]    <= 1'b0;
              kill_pend_q[i] <= 1'b0;
              exp_dlv_q[i]   <= 1'b0;
              exp_wdata_q[i] <= 1'b0;
              exp_ack_q[i]   <= 1'b0;
              next_q[i]      <= 1'b0;
              passed_q[i]    <= 1'b0;
              as_read_q[i]   <= 1'b0;
              poison_q[i]    <= 1'b0;
              fwded_q[i]     <= 1'b0;
              phase_q[i]     <= PhDecide;
            end
          end
          TrkLink: begin
            if (link_spec) begin
              if (link_match) begin
                kill_pend_q[i] <= 1'b1;
                state_q[i]     <= link_wait ? TrkWait : TrkReady;
              end else begin
                state_q[i] <= TrkPass;
              end
            end else if (link_wait) begin
              state_q[i] <= TrkWait;
            end else if (is_wb(req_q[i].op)) begin
              state_q[i] <= TrkDbid;
            end else if (iss_fire && (iss_src == IssLink)) begin
              state_q[i] <= TrkPass;
            end else begin
              state_q[i] <= TrkReady;
            end
          end
          TrkWait: begin
            if (wake_vec[i]) begin
              state_q[i] <= is_wb(req_q[i].op) ? TrkDbid : TrkReady;
            end
          end
          TrkVic: begin
            if (!vic_wait_vec[i]) begin
              state_q[i] <= TrkReady;
            end
          end
          TrkDbid: begin
            // The data of a disabled core is lost, so its WriteBack is placed
            // poisoned. A WriteBack that has sent DBID has not passed yet: a
            // back-invalidation may snoop ahead of its pass (answered I), and
            // the pass then places the data it holds.
            if (src_dis[i] && is_wb(req_q[i].op)) begin
              state_q[i]  <= TrkReady;
              wdata_q[i]  <= 1'b1;
              poison_q[i] <= 1'b1;
            end else if (src_dis[i]) begin
              state_q[i] <= TrkPost;
            end else if (dbid_vec[i]) begin
              state_q[i] <= TrkData;
              dbid_q[i]  <= 1'b1;
            end
          end
          TrkData: begin
            if ((wdata_vec[i] || src_dis[i]) && merge_op(req_q[i])) begin
              // The operand goes to the merge buffer, so the ingress line keeps
              // the collected old line and its flags
              state_q[i]  <= TrkReady;
              poison_q[i] <= poison_q[i] || !wdata_vec[i];
            end else if (wdata_vec[i] || src_dis[i]) begin
              state_q[i]  <= TrkReady;
              wdata_q[i]  <= 1'b1;
              cancel_q[i] <= wdata_vec[i] ? wdata_cancel_i : !is_wb(req_q[i].op);
              poison_q[i] <= poison_q[i] || (!wdata_vec[i] && is_wb(req_q[i].op));
            end
          end
          TrkReady: begin
            if (iss_vec[i]) begin
              state_q[i] <= TrkPass;
            end
          end
          TrkPass: begin
            if (res_vec[i] && (res_i.status == PassDone)) begin
              exp_dlv_q[i]   <= res_i.exp_dlv;
              exp_wdata_q[i] <= res_i.exp_wdata;
              lock_q[i]      <= (lock_q[i] && !unlock_vec[i]) || res_i.lock;
              lock_set_q[i]  <= set_idx_t'(res_i.lock_set);
              lock_way_q[i]  <= res_i.lock_way;
              if (phase_q[i] == PhDecide) begin
                passed_q[i]  <= 1'b1;
                exp_ack_q[i] <= res_i.exp_ack;
                as_read_q[i] <= res_i.as_read;
                grant_q[i]   <= res_i.grant;
              end
              if (self_vec[i]) begin
                state_q[i]  <= TrkVic;
                passed_q[i] <= 1'b0;
              end else if (res_i.exp_snp) begin
                state_q[i] <= TrkSnp;
              end else if (res_i.comp || place_comp(i)) begin
                state_q[i] <= TrkComp;
              end else if (res_i.place_wdata) begin
                // EvictClean data is placed by a pass of its own after it arrives
                state_q[i] <= TrkData;
                phase_q[i] <= PhPlace;
              end else if (res_i.mnt_more) begin
                // A walk pass that leaves more of its set for another pass
                state_q[i]      <= TrkPost;
                next_q[i]       <= 1'b1;
                next_phase_q[i] <= PhDecide;
              end else if (write_next(i) && (phase_q[i] == PhDecide)) begin
                state_q[i]  <= TrkDbid;
                phase_q[i]  <= merge_op(req_q[i]) ? PhRead : PhPlace;
                wdata_q[i]  <= 1'b0;
                cancel_q[i] <= 1'b1;
              end else if (write_next(i)) begin
                state_q[i] <= TrkMerge;
              end else if (pass_next(i)) begin
                state_q[i]      <= TrkPost;
                next_q[i]       <= 1'b1;
                next_phase_q[i] <= PhRead;
              end else begin
                state_q[i] <= done_vec[i] ? TrkFree : TrkPost;
              end
            end else if (res_vec[i] && (res_i.status == PassAbort)) begin
              state_q[i]  <= TrkReady;
              replay_q[i] <= 1'b1;
            end
          end
          TrkComp: begin
            if (comp_vec[i]) begin
              state_q[i] <= TrkPost;
            end
          end
          TrkMerge: begin
            // The placement pass follows at once and sends an atomic's CompData
            if (mbuf_done_vec[i]) begin
              state_q[i]      <= TrkPost;
              next_q[i]       <= 1'b1;
              next_phase_q[i] <= PhPlace;
              wdata_q[i]      <= 1'b1;
              cancel_q[i]     <= 1'b0;
            end
          end
          TrkSnp: begin
            if (snp_done_vec[i]) begin
              fwded_q[i]  <= snp_done_fwded_i;
              poison_q[i] <= poison_q[i] || snp_done_poison_i;
              // A line that a silent target may have held dirty is written poisoned
              wdata_q[i]  <= snp_done_data_i || snp_lost(i);
              cancel_q[i] <= !(snp_done_data_i || snp_lost(i));
              replay_q[i] <= 1'b0;
              // A home write keeps collected data as the old line of its merge
              if (!VicMask[i] && home_write_op(req_q[i])) begin
                state_q[i] <= TrkDbid;
                phase_q[i] <= merge_op(req_q[i]) ? PhRead : PhPlace;
              end else if (snp_done_data_i || snp_lost(i) ||
                  (!VicMask[i] && (req_q[i].op == ReqCleanUnique) && !as_read_q[i])) begin
                state_q[i] <= TrkReady;
                phase_q[i] <= PhPlace;
              end else if (!VicMask[i] && !snp_done_fwded_i) begin
                state_q[i] <= TrkReady;
                phase_q[i] <= PhRead;
              end else if (!VicMask[i] && (req_q[i].op == ReqReadOnce)) begin
                // The bridge frees its slot of a forwarded ReadOnce on this Comp
                state_q[i] <= TrkComp;
              end else begin
                state_q[i] <= TrkPost;
              end
            end
          end
          TrkPost: begin
            exp_dlv_q[i]   <= exp_dlv_q[i] && !dlv_vec[i];
            exp_wdata_q[i] <= exp_wdata_q[i] && !wdata_vec[i] && !src_dis[i];
            if (next_q[i] && !next_left[i]) begin
              state_q[i]  <= TrkReady;
              phase_q[i]  <= next_phase_q[i];
              next_q[i]   <= 1'b0;
              replay_q[i] <= 1'b0;
            end else if (free_vec[i]) begin
              state_q[i] <= TrkFree;
            end
          end
          default: ;
        endcase

        // CompAck and way-lock releases are taken in every state
        if (ack_gone[i] || move_vec[i]) begin
          exp_ack_q[i] <= 1'b0;
        end
        if (res_vec[i] && (res_i.status == PassKilled)) begin
          kill_pend_q[i] <= 1'b0;
        end

        if (free_vec[i]) begin
          has_succ_q[i] <= 1'b0;
        end else if (link_tail[i]) begin
          has_succ_q[i] <= 1'b1;
          succ_q[i]     <= link_idx;
        end

        // Back to the filter walk of the set
        if (resume_vec[i]) begin
          state_q[i]     <= TrkReady;
          phase_q[i]     <= PhDecide;
          dbid_q[i]      <= 1'b0;
          replay_q[i]    <= 1'b0;
          wdata_q[i]     <= 1'b0;
          cancel_q[i]    <= 1'b0;
          exp_dlv_q[i]   <= 1'b0;
          exp_wdata_q[i] <= 1'b0;
          next_q[i]      <= 1'b0;
          passed_q[i]    <= 1'b0;
          poison_q[i]    <= 1'b0;
          fwded_q[i]     <= 1'b0;
        end
      end

      for (int k = 0; k < NumVic; k++) begin
        if (vic_alloc_vec[VicBase+k]) begin
          vic_tgt_q[k]     <= vic_targets_i;
          vic_own_q[k]     <= vic_own_i;
          vic_owner_q[k]   <= vic_owner_i;
          vic_kind_q[k]    <= (res_kind == MntPassSfWalk) ? MntPassFlushVic : MntPassNone;
          walk_resume_q[k] <= self_vec[VicBase+k];
        end else if (mnt_alloc_vec[VicBase+k]) begin
          vic_tgt_q[k]     <= '0;
          vic_own_q[k]     <= SfOwnNone;
          vic_owner_q[k]   <= '0;
          vic_kind_q[k]    <= mnt_req_i.kind;
          vic_way_q[k]     <= mnt_req_i.way;
          walk_resume_q[k] <= 1'b0;
        end else if (resume_vec[VicBase+k]) begin
          vic_kind_q[k]    <= MntPassSfWalk;
          walk_resume_q[k] <= 1'b0;
        end
      end
    end
  end

  // The LLC and memory are stale after a silent owner, so a read places its
  // ingress line poisoned before it reads the line again. A home write
  // poisons the line that it writes in any case.
  function automatic logic snp_lost(int i);
    return snp_done_poison_i && !snp_done_data_i && (VicMask[i] || !home_write_op(req_q[i]));
  endfunction

  // A victim tracker holds the evicted line as a request with no requester
  always_ff @(posedge clk) begin
    for (int i = 0; i < NumTrk; i++) begin
      if (alloc_vec[i]) begin
        req_q[i] <= req_i;
      end else if (vic_alloc_vec[i]) begin
        req_q[i]      <= '0;
        req_q[i].op   <= ReqReadUnique;
        req_q[i].addr <= vic_addr_i;
      end else if (resume_vec[i]) begin
        req_q[i].addr <= addr_t'({req_q[i].addr[LineOffWidth+:SfSetWidth], LineOffWidth'(0)});
      end else if (mnt_alloc_vec[i]) begin
        req_q[i]      <= '0;
        req_q[i].op   <= ReqReadUnique;
        req_q[i].addr <= mnt_req_i.addr;
      end
    end
  end

  // ===========================================================================
  // Issue
  // ===========================================================================

  assign busy_idx[0] = set_idx_t'(busy_set_i[0]);
  assign busy_idx[1] = set_idx_t'(busy_set_i[1]);

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      set_busy[i] = hits_busy(set_of(req_q[i].addr), busy_valid_i, busy_idx[0], busy_idx[1]);
      ready_vec[i] = (state_q[i] == TrkReady) && !kill_pend_q[i] && !set_busy[i] &&
                     !(blocked_q[i] && !passed_q[i]) && !vic_hold_q[i];
    end
  end

  // Victim trackers issue ahead of the others, so that a pass that aborted
  // for lack of a victim tracker cannot take the slot of the victim it waits for.
  // Walk, set/way and scrub passes hold back no request, so they take turns
  // with the requests instead.
  trk_vec_t pick_in;
  trk_vec_t vic_first;

  always_comb begin
    vic_first = '0;
    for (int k = 0; k < NumVic; k++) begin
      vic_first[VicBase+k] = line_kind(vic_kind_q[k]);
    end
  end

  assign pick_in = (|(ready_vec & vic_first)) ? (ready_vec & vic_first) : ready_vec;

  crw_trk_pick #(
      .N(NumTrk)
  ) u_iss_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (pick_in),
      .advance_i  (iss_fire && (iss_src == IssStored)),
      .gnt_o      (pick_vec),
      .gnt_idx_o  (pick_idx),
      .gnt_valid_o(pick_valid)
  );

  assign link_busy = hits_busy(set_of(link_req.addr), busy_valid_i, busy_idx[0], busy_idx[1]);
  assign link_offer = link_valid && !link_spec && !link_match && !is_wb(
      link_req.op
  ) && !link_busy && !victim_line(
      link_req.addr[AddrWidth-1:LineOffWidth], vic_live, vic_line
  );

  assign spec_busy = hits_busy(set_of(req_i.addr), busy_valid_i, busy_idx[0], busy_idx[1]);
  assign spec_offer = acc_valid && !is_wb(
      req_i.op
  ) && !spec_busy && !victim_line(
      req_i.addr[AddrWidth-1:LineOffWidth], vic_live, vic_line
  );

  // One-hot AND-OR select of the picked request
  pick_fields_t pick_fields;

  always_comb begin
    logic [$bits(req_t)-1:0] bits;
    bits = '0;
    pick_fields = '0;
    for (int i = 0; i < NumTrk; i++) begin
      bits = bits | (pick_vec[i] ? req_q[i] : '0);
      pick_fields.phase = pass_phase_e'(pick_fields.phase | (pick_vec[i] ? phase_q[i] : PhDecide));
      pick_fields.grant = moesi_e'(pick_fields.grant | (pick_vec[i] ? grant_q[i] : StI));
    end
    for (int k = 0; k < NumVic; k++) begin
      pick_fields.targets = pick_fields.targets | (pick_vec[VicBase+k] ? vic_tgt_q[k] : '0);
      pick_fields.vic_own = sf_own_e'(pick_fields.vic_own |
                                      (pick_vec[VicBase+k] ? vic_own_q[k] : SfOwnNone));
      pick_fields.vic_owner = pick_fields.vic_owner | (pick_vec[VicBase+k] ? vic_owner_q[k] : '0);
      pick_fields.mnt = mnt_pass_e'(pick_fields.mnt | (pick_vec[VicBase+k] ? vic_kind_q[k] :
                                                                            MntPassNone));
      pick_fields.mnt_way = pick_fields.mnt_way | (pick_vec[VicBase+k] ? vic_way_q[k] : '0);
    end
    pick_req = req_t'(bits);
  end

  // Stored entries go first, then the request that arrived last cycle once
  // its CAM result is known clean, then the request arriving now.
  always_comb begin
    iss_o = '0;
    if (pick_valid) begin
      iss_src            = IssStored;
      iss_o.trk          = dbid_t'(pick_idx);
      iss_o.req          = pick_req;
      iss_o.replay       = |(pick_vec & replay_q);
      iss_o.wdata_valid  = |(pick_vec & wdata_q);
      iss_o.wdata_cancel = |(pick_vec & cancel_q);
      iss_o.phase        = pick_fields.phase;
      iss_o.victim       = |(pick_vec & VicMask);
      iss_o.as_read      = |(pick_vec & as_read_q);
      iss_o.grant        = pick_fields.grant;
      iss_o.poison       = |(pick_vec & poison_q);
      iss_o.targets      = pick_fields.targets;
      iss_o.vic_own      = pick_fields.vic_own;
      iss_o.vic_owner    = pick_fields.vic_owner;
      iss_o.mnt          = pick_fields.mnt;
      iss_o.mnt_way      = pick_fields.mnt_way;
    end else if (link_offer) begin
      iss_src   = IssLink;
      iss_o.trk = link_idx;
      iss_o.req = link_req;
    end else begin
      iss_src    = IssSpec;
      iss_o.trk  = acc_idx;
      iss_o.req  = req_i;
      iss_o.spec = 1'b1;
    end
  end

  assign iss_valid_o = pick_valid || link_offer || spec_offer;
  assign iss_fire    = iss_valid_o && iss_ack_i;
  assign iss_vec     = (iss_fire && (iss_src == IssStored)) ? pick_vec : '0;

  // ===========================================================================
  // DBID and upgrade Comp responses
  // ===========================================================================

  always_comb begin
    // A merge takes its buffer entry with the DBID
    for (int i = 0; i < NumTrk; i++) begin
      dbid_req[i] = (state_q[i] == TrkDbid) && !blocked_q[i] && !src_dis[i] &&
                    (!merge_op(req_q[i]) || mbuf_free_i);
    end
    for (int i = 0; i < NumTrk; i++) begin
      comp_req[i] = (state_q[i] == TrkComp);
    end
  end

  crw_trk_pick #(
      .N(NumTrk)
  ) u_dbid_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (dbid_req),
      .advance_i  (dbid_load),
      .gnt_o      (dbid_gnt),
      .gnt_idx_o  (dbid_pick),
      .gnt_valid_o(dbid_any)
  );

  crw_trk_pick #(
      .N(NumTrk)
  ) u_comp_pick (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (comp_req),
      .advance_i  (comp_load),
      .gnt_o      (comp_gnt),
      .gnt_idx_o  (comp_pick),
      .gnt_valid_o(comp_any)
  );

  // Upgrade completions go ahead of DBIDs
  assign comp_load = comp_any && (!rsp_valid_q || rsp_ready_i);
  assign dbid_load = dbid_any && !comp_any && (!rsp_valid_q || rsp_ready_i);
  assign dbid_trk  = dbid_t'(dbid_pick);
  assign dbid_vec  = dbid_load ? dbid_gnt : '0;

  assign mbuf_alloc_o        = dbid_load && merge_op(req_q[dbid_pick]);
  assign mbuf_alloc_trk_o    = dbid_trk;
  assign mbuf_alloc_req_o    = req_q[dbid_pick];
  assign mbuf_poison_o = poison_q[dbid_pick];
  assign comp_vec  = comp_load ? comp_gnt : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (dbid_load || comp_load) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (comp_load) begin
      rsp_q       <= '0;
      rsp_q.op    <= RspComp;
      rsp_q.src   <= slice_node(slice_id_i);
      rsp_q.tgt   <= req_q[comp_pick].src;
      rsp_q.txn   <= req_q[comp_pick].txn;
      rsp_q.dbid  <= dbid_t'(comp_pick);
      rsp_q.state <= (req_q[comp_pick].op == ReqCleanUnique) ? StE : StI;
      rsp_q.pool  <= PoolGen;
    end else if (dbid_load) begin
      rsp_q      <= '0;
      rsp_q.op   <= RspDbid;
      rsp_q.src  <= slice_node(slice_id_i);
      rsp_q.tgt  <= req_q[trk_idx_t'(dbid_trk)].src;
      rsp_q.txn  <= req_q[trk_idx_t'(dbid_trk)].txn;
      rsp_q.dbid <= dbid_trk;
      rsp_q.pool <= PoolWb;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o       = rsp_q;

  // ===========================================================================
  // Way locks
  // ===========================================================================

  always_comb begin
    lk_mask_o = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (lock_q[i] && (lock_set_q[i] == set_idx_t'(lk_set_i))) begin
        lk_mask_o[lock_way_q[i]] = 1'b1;
      end
    end
  end

  // Reduced builds compare fewer set bits than the port carries
  logic unused_lk_set;
  assign unused_lk_set = ^lk_set_i;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Balanced adder tree over 64 leaves
  always_comb begin
    logic [63:0] leaves;
    logic [ 7:0] sum    [64];
    leaves = 64'(busy_vec);
    for (int i = 0; i < 64; i++) begin
      sum[i] = 8'(leaves[i]);
    end
    for (int width = 32; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    live_count_o = sum[0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic lines_exclusive(logic [NumNode-1:0] active, line_addr_t line[NumNode]);
    for (int a = 0; a < NumNode; a++) begin
      for (int b = a + 1; b < NumNode; b++) begin
        if (active[a] && active[b] && (line[a] == line[b])) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  logic     [NumNode-1:0] node_active;
  trk_vec_t               wait_vec;
  trk_vec_t               link_state_vec;
  trk_vec_t               pass_vec;
  trk_vec_t               lock_ok_vec;
  trk_vec_t               dlv_ok_vec;
  trk_vec_t               wdata_ok_vec;
  logic                   iss_busy;

  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      node_active[i] = !(state_q[i] inside {TrkFree, TrkLink, TrkWait}) && !VicMask[i];
      wait_vec[i] = (state_q[i] == TrkWait);
      link_state_vec[i] = (state_q[i] == TrkLink);
      pass_vec[i] = (state_q[i] == TrkPass);
      lock_ok_vec[i] = ((state_q[i] == TrkPost) || (state_q[i] == TrkMerge)) && lock_q[i];
      dlv_ok_vec[i] = (state_q[i] == TrkPost) && exp_dlv_q[i];
      wdata_ok_vec[i]   = (state_q[i] == TrkData) || ((state_q[i] == TrkPost) && exp_wdata_q[i]) ||
                          src_dis[i];
    end
    for (int k = 0; k < NumAck; k++) begin
      node_active[NumTrk+k] = ackw_live[k];
    end
  end

  assign iss_busy = hits_busy(set_of(iss_o.req.addr), busy_valid_i, busy_idx[0], busy_idx[1]);

  /* verilator lint_off SYNCASYNCNET */
  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lines_exclusive(node_active, node_line));
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid |-> !busy_vec[trk_idx_t'(acc_idx)]);
  a_link_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid |-> link_state_vec[trk_idx_t'(link_idx)]);
  a_iss_ack_valid :
  assert property (@(posedge clk) disable iff (!rst_n) iss_ack_i |-> iss_valid_o);
  a_iss_set_free :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_o |-> !iss_busy);
  a_res_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid_i && (res_i.status != PassKilled) |-> pass_vec[trk_idx_t'(res_i.trk)]);
  a_res_killed_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid_i && (res_i.status == PassKilled) |-> kill_pend_q[trk_idx_t'(res_i.trk)]);
  a_res_status_known :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid_i |-> (res_i.status inside {PassDone, PassAbort, PassKilled}));
  a_res_abort_plain :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid_i && (res_i.status != PassDone) |-> !res_left);
  a_unlock0_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    unlock_valid_i[0] |-> lock_ok_vec[trk_idx_t'(unlock_trk_i[0])]);
  a_unlock1_locked :
  assert property (@(posedge clk) disable iff (!rst_n)
    unlock_valid_i[1] |-> lock_ok_vec[trk_idx_t'(unlock_trk_i[1])]);
  a_unlock_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
    (&unlock_valid_i) |-> (unlock_trk_i[0] != unlock_trk_i[1]));
  a_dlv_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlv_valid_i |-> dlv_ok_vec[trk_idx_t'(dlv_trk_i)]);
  a_wdata_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
    wdata_valid_i |-> wdata_ok_vec[trk_idx_t'(wdata_trk_i)]);
  a_victim_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_alloc_vec & busy_vec & ~res_vec) == '0);
  a_self_handoff_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      self_vec != '0 |-> (state_q[trk_idx_t'(res_i.trk)] == TrkPass) && (res_kind == MntPassSfWalk));
  a_resume_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
      (walk_resume_q & ~busy_vec[VicBase+:NumVic]) == '0);
  a_mnt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec & (busy_vec | vic_alloc_vec)) == '0);
  a_mnt_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mnt_alloc_vec));
  a_mnt_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec & ~VicMask) == '0);
  a_mnt_alloc_no_claim :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec != '0) |-> !claim_q[3]);
  a_victim_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_alloc_vec & ~VicMask) == '0);
  a_snp_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_done_valid_i |-> (state_q[trk_idx_t'(snp_done_trk_i)] == TrkSnp));
  a_victim_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n) ((link_tail[NumTrk-1:0] & VicMask) == '0));
  a_wake_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (wake_vec & ~wait_vec) == '0);
  a_free_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & kill_pend_q) == '0);
  a_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & lock_q & ~unlock_vec) == '0);
  a_rsp_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o && !rsp_ready_i |-> !dbid_load && !comp_load);
  a_rsp_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o && !rsp_ready_i |=> rsp_valid_o);
  a_kill_pend_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_vec & kill_pend_q) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
