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
  typedef logic [LineOffWidth-1:0] line_off_t;

  // Request fields that no per-cycle decision reads
  typedef struct packed {
    line_off_t offset;
    logic      granted;
    part_id_t  part;
    atom_op_e  atom_op;
    logic      atom_dw;
  } req_rest_t;

  localparam int unsigned TableIss = 0;
  localparam int unsigned TableRsp = 1;
  localparam int unsigned TableReads = 2;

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

  function automatic logic victim_line(line_addr_t line, logic [NumVic-1:0] live,
                                       line_addr_t lines[NumVic]);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NumVic; k++) begin
      hit = hit | (live[k] && (lines[k] == line));
    end
    return hit;
  endfunction

  function automatic trk_vec_t range_mask(int unsigned base, int unsigned size);
    trk_vec_t mask;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      mask[i] = (i >= base) && (i < base + size);
    end
    return mask;
  endfunction

  localparam trk_vec_t VicMask = range_mask(VicBase, NumVic);

  // ===========================================================================
  // Signals
  // ===========================================================================

  // entry fields and state
  line_addr_t                   line_vec        [ NumTrk];
  req_op_e                      op_vec          [ NumTrk];
  node_id_t                     src_vec         [ NumTrk];
  txn_id_t                      txn_vec         [ NumTrk];
  pass_phase_e                  phase_vec       [ NumTrk];
  moesi_e                       grant_vec       [ NumTrk];
  set_idx_t                     lock_set_vec    [ NumTrk];
  llc_way_t                     lock_way_vec    [ NumTrk];
  dbid_t                        succ_vec        [ NumTrk];
  trk_vec_t                     merge_vec;
  trk_vec_t                     replay_vec;
  trk_vec_t                     wdata_flag;
  trk_vec_t                     cancel_vec;
  trk_vec_t                     as_read_vec;
  trk_vec_t                     poison_vec;
  trk_vec_t                     passed_vec;
  trk_vec_t                     dbid_sent_vec;
  trk_vec_t                     lock_vec;
  trk_vec_t                     has_succ_vec;
  trk_vec_t                     busy_vec;
  trk_vec_t                     active_vec;
  trk_vec_t                     ready_vec;
  trk_vec_t                     dbid_req;
  trk_vec_t                     comp_req;
  trk_vec_t                     done_vec;
  trk_vec_t                     move_cand;
  trk_vec_t                     ack_trk_vec;
  ack_skip_t                    skip_vec        [ NumTrk];
  logic                         trk_reuse;
  ack_skip_t                    ackw_elders;
  trk_vec_t                     vic_line_vec;
  trk_vec_t                     pass_vec;
  trk_vec_t                     link_state_vec;
  trk_vec_t                     wait_vec;
  trk_vec_t                     snp_vec;
  trk_vec_t                     kill_pend_vec;
  trk_vec_t                     lock_ok_vec;
  trk_vec_t                     dlv_ok_vec;
  trk_vec_t                     wdata_ok_vec;

  // allocation
  logic                         acc_valid;
  dbid_t                        acc_idx;
  trk_vec_t                     alloc_vec;

  // victim pool
  trk_vec_t                     vic_alloc_vec;
  trk_vec_t                     mnt_alloc_vec;
  line_addr_t                   vic_alloc_line  [ NumVic];
  trk_vec_t                     self_vec;
  trk_vec_t                     resume_vec;
  mnt_pass_e                    res_kind;
  trk_vec_t                     vic_wait_vec;
  trk_vec_t                     blocked_q;
  trk_vec_t                     vic_hold_q;
  logic        [    NumVic-1:0] vic_live;
  line_addr_t                   vic_line        [ NumVic];
  trk_vec_t                     vic_first;
  logic                         claim;

  // line queue
  logic                         link_valid;
  dbid_t                        link_idx;
  req_t                         link_req;
  logic                         link_spec;
  logic                         link_match;
  logic                         link_wait;
  logic        [   NumNode-1:0] link_tail;
  logic        [   NumNode-1:0] link_target;
  logic        [   NumNode-1:0] node_live;
  line_addr_t                   node_line       [NumNode];
  logic        [   NumNode-1:0] node_has_succ;
  logic        [   NumNode-1:0] node_done;
  trk_vec_t                     wake_vec;

  // CompAck-wait entries
  logic                         move_valid;
  line_addr_t                   move_line;
  node_id_t                     move_node;
  txn_id_t                      move_txn;
  logic                         move_has_succ;
  dbid_t                        move_succ;
  ack_skip_t                    move_skip;
  trk_vec_t                     move_first;
  trk_vec_t                     move_vec;
  logic                         ackw_free_valid;
  logic        [   AckIdxW-1:0] ackw_free_idx;
  logic        [    NumAck-1:0] ackw_hit;
  logic        [    NumAck-1:0] ackw_live;
  line_addr_t                   ackw_line       [ NumAck];
  logic        [    NumAck-1:0] ackw_has_succ;
  dbid_t                        ackw_succ       [ NumAck];

  // events
  trk_vec_t                     res_vec;
  trk_vec_t                     dlv_vec;
  trk_vec_t                     unlock_vec;
  trk_vec_t                     wdata_vec;
  trk_vec_t                     snp_done_vec;
  trk_vec_t                     mbuf_done_vec;
  logic                         res_left;
  trk_vec_t                     free_vec;

  // issue
  trk_vec_t                     pick_vec;
  trk_idx_t                     pick_idx;
  logic                         pick_valid;
  req_t                         pick_req;
  logic        [   VicIdxW-1:0] pick_vic;
  line_off_t                    pick_vic_off;
  core_vec_t                    pick_targets;
  sf_own_e                      pick_own;
  core_idx_t                    pick_owner;
  mnt_pass_e                    pick_kind;
  llc_way_t                     pick_way;
  set_idx_t                     busy_idx        [      2];
  logic                         link_busy;
  logic                         spec_busy;
  logic                         link_offer;
  logic                         spec_offer;
  iss_src_e                     iss_src;
  logic                         iss_fire;
  trk_vec_t                     iss_vec;

  // request table
  req_rest_t                    table_wr;
  trk_idx_t    [TableReads-1:0] table_rd_idx;
  req_rest_t   [TableReads-1:0] table_rd;

  // DBID and Comp responses
  trk_vec_t                     rsp_req;
  trk_vec_t                     rsp_cand;
  trk_idx_t                     rsp_idx;
  logic                         rsp_any;
  logic                         rsp_load;
  logic                         rsp_comp;
  req_t                         rsp_req_fields;
  logic                         comp_load;
  trk_vec_t                     comp_vec;
  logic                         dbid_load;
  dbid_t                        dbid_trk;
  trk_vec_t                     dbid_vec;
  logic                         rsp_valid_q;
  rsp_t                         rsp_q;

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
  end

  // Fills are followed by the pipe, which releases the fill's way lock
  logic unused_exp_fill;
  assign unused_exp_fill = res_i.exp_fill;

  // CompAck hits are taken in the entries
  logic unused_ack_hits;
  assign unused_ack_hits = ^ack_trk_vec;

  assign res_left = res_i.exp_dlv || res_i.exp_wdata || res_i.exp_ack || res_i.lock;

  assign free_vec = done_vec | move_vec;

  // Request that reuses the IDs of a read whose CompData is still leaving
  assign txn_reuse_o = req_valid_i && trk_reuse;

  always_comb begin
    free_o = '0;
    free_o[NumTrk-1:0] = free_vec;
    line_vic_o = '0;
    line_vic_o[NumTrk-1:0] = vic_line_vec;
  end

  assign busy_idx[0] = set_idx_t'(busy_set_i[0]);
  assign busy_idx[1] = set_idx_t'(busy_set_i[1]);

  // ===========================================================================
  // Entries
  // ===========================================================================

  crw_trk_state #(
      .Cfg       (Cfg),
      .req_t     (req_t),
      .pass_res_t(pass_res_t)
  ) u_state (
      .clk              (clk),
      .rst_n            (rst_n),
      .disabled_i       (disabled_i),
      .alloc_i          (alloc_vec),
      .alloc_req_i      (req_i),
      .ackw_elders_i    (ackw_elders),
      .reuse_o          (trk_reuse),
      .vic_alloc_i      (vic_alloc_vec),
      .mnt_alloc_i      (mnt_alloc_vec),
      .vic_line_i       (vic_alloc_line),
      .resume_i         (resume_vec),
      .self_i           (self_vec),
      .link_spec_i      (link_spec),
      .link_match_i     (link_match),
      .link_wait_i      (link_wait),
      .link_iss_i       (iss_fire && (iss_src == IssLink)),
      .link_tail_i      (link_tail[NumTrk-1:0]),
      .link_target_i    (link_target[NumTrk-1:0]),
      .link_idx_i       (link_idx),
      .wake_i           (wake_vec),
      .move_i           (move_vec),
      .busy_valid_i     (busy_valid_i),
      .busy_set_i       (busy_idx),
      .blocked_i        (blocked_q),
      .vic_hold_i       (vic_hold_q),
      .vic_wait_i       (vic_wait_vec),
      .iss_i            (iss_vec),
      .res_i            (res_vec),
      .res_fields_i     (res_i),
      .res_left_i       (res_left),
      .mbuf_free_i      (mbuf_free_i),
      .dbid_i           (dbid_vec),
      .comp_i           (comp_vec),
      .wdata_i          (wdata_vec),
      .wdata_cancel_i   (wdata_cancel_i),
      .mbuf_done_i      (mbuf_done_vec),
      .snp_done_i       (snp_done_vec),
      .snp_done_fwded_i (snp_done_fwded_i),
      .snp_done_data_i  (snp_done_data_i),
      .snp_done_poison_i(snp_done_poison_i),
      .dlv_i            (dlv_vec),
      .unlock_i         (unlock_vec),
      .ack_valid_i      (ack_valid_i),
      .ack_src_i        (ack_src_i),
      .ack_txn_i        (ack_txn_i),
      .line_o           (line_vec),
      .op_o             (op_vec),
      .src_o            (src_vec),
      .txn_o            (txn_vec),
      .merge_o          (merge_vec),
      .phase_o          (phase_vec),
      .grant_o          (grant_vec),
      .replay_o         (replay_vec),
      .wdata_o          (wdata_flag),
      .cancel_o         (cancel_vec),
      .as_read_o        (as_read_vec),
      .poison_o         (poison_vec),
      .passed_o         (passed_vec),
      .dbid_sent_o      (dbid_sent_vec),
      .lock_o           (lock_vec),
      .lock_set_o       (lock_set_vec),
      .lock_way_o       (lock_way_vec),
      .has_succ_o       (has_succ_vec),
      .succ_o           (succ_vec),
      .busy_o           (busy_vec),
      .active_o         (active_vec),
      .ready_o          (ready_vec),
      .dbid_req_o       (dbid_req),
      .comp_req_o       (comp_req),
      .done_o           (done_vec),
      .move_cand_o      (move_cand),
      .ack_hit_o        (ack_trk_vec),
      .ack_skip_o       (skip_vec),
      .pass_o           (pass_vec),
      .link_state_o     (link_state_vec),
      .wait_o           (wait_vec),
      .snp_o            (snp_vec),
      .kill_pend_o      (kill_pend_vec),
      .lock_ok_o        (lock_ok_vec),
      .dlv_ok_o         (dlv_ok_vec),
      .wdata_ok_o       (wdata_ok_vec)
  );

  // ===========================================================================
  // Victim pool
  // ===========================================================================

  crw_trk_vic #(
      .Cfg       (Cfg),
      .pass_res_t(pass_res_t),
      .mnt_req_t (mnt_req_t)
  ) u_vic (
      .clk          (clk),
      .rst_n        (rst_n),
      .busy_i       (busy_vec),
      .pass_i       (pass_vec),
      .passed_i     (passed_vec),
      .dbid_sent_i  (dbid_sent_vec),
      .done_i       (done_vec),
      .node_live_i  (node_live),
      .node_line_i  (node_line),
      .ackw_live_i  (ackw_live),
      .iss_fire_i   (iss_fire),
      .res_valid_i  (res_valid_i),
      .res_i        (res_i),
      .vic_addr_i   (vic_addr_i),
      .vic_targets_i(vic_targets_i),
      .vic_own_i    (vic_own_i),
      .vic_owner_i  (vic_owner_i),
      .vic_free_o   (vic_free_o),
      .vic_trk_o    (vic_trk_o),
      .mnt_valid_i  (mnt_valid_i),
      .mnt_req_i    (mnt_req_i),
      .mnt_ready_o  (mnt_ready_o),
      .mnt_live_o   (mnt_live_o),
      .vic_alloc_o  (vic_alloc_vec),
      .mnt_alloc_o  (mnt_alloc_vec),
      .alloc_line_o (vic_alloc_line),
      .self_o       (self_vec),
      .resume_o     (resume_vec),
      .res_kind_o   (res_kind),
      .vic_wait_o   (vic_wait_vec),
      .blocked_o    (blocked_q),
      .vic_hold_o   (vic_hold_q),
      .line_vic_o   (vic_line_vec),
      .vic_live_o   (vic_live),
      .vic_line_o   (vic_line),
      .vic_first_o  (vic_first),
      .sel_i        (pick_vic),
      .sel_offset_o (pick_vic_off),
      .sel_targets_o(pick_targets),
      .sel_own_o    (pick_own),
      .sel_owner_o  (pick_owner),
      .sel_kind_o   (pick_kind),
      .sel_way_o    (pick_way),
      .claim_o      (claim)
  );

  // ===========================================================================
  // Line CAM and queue
  // ===========================================================================

  always_comb begin
    node_live     = {ackw_live, busy_vec & ~VicMask};
    node_has_succ = {ackw_has_succ, has_succ_vec};
    node_done     = {ackw_hit, done_vec};
    for (int i = 0; i < NumTrk; i++) begin
      node_line[i] = line_vec[i];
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
      if (done_vec[i] && has_succ_vec[i]) begin
        wake_vec |= onehot(succ_vec[i]);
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

  assign move_first = move_cand & ~or_below(move_cand);

  // One-hot AND-OR select of the mover's fields
  always_comb begin
    move_line     = '0;
    move_node     = '0;
    move_txn      = '0;
    move_has_succ = 1'b0;
    move_succ     = '0;
    move_skip     = '0;
    for (int i = 0; i < NumTrk; i++) begin
      move_line     = move_line | (move_first[i] ? line_vec[i] : '0);
      move_node     = move_node | (move_first[i] ? src_vec[i] : '0);
      move_txn      = move_txn | (move_first[i] ? txn_vec[i] : '0);
      move_has_succ = move_has_succ | (move_first[i] && has_succ_vec[i]);
      move_succ     = move_succ | (move_first[i] ? succ_vec[i] : '0);
      move_skip     = move_skip | (move_first[i] ? skip_vec[i] : '0);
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
      .move_skip_i    (move_skip),
      .free_valid_o   (ackw_free_valid),
      .free_idx_o     (ackw_free_idx),
      .ack_valid_i    (ack_valid_i),
      .ack_src_i      (ack_src_i),
      .ack_txn_i      (ack_txn_i),
      .disabled_i     (disabled_i),
      .hit_o          (ackw_hit),
      .req_src_i      (req_i.src),
      .req_txn_i      (req_i.txn),
      .elders_o       (ackw_elders),
      .link_i         (link_tail[NumNode-1:NumTrk]),
      .link_succ_i    (link_idx),
      .live_o         (ackw_live),
      .line_o         (ackw_line),
      .has_succ_o     (ackw_has_succ),
      .succ_o         (ackw_succ)
  );

  // ===========================================================================
  // Request table
  // ===========================================================================

  // The line, the requester and the operation stay in the entries for the
  // line CAM, the CompAck match and the entry state. The other fields are
  // written here at acceptance and read only at the registered index of a
  // candidate, one cycle after it was picked.
  assign table_wr = '{
          offset: req_i.addr[LineOffWidth-1:0],
          granted: req_i.granted,
          part: req_i.part,
          atom_op: req_i.atom_op,
          atom_dw: req_i.atom_dw
      };

  crw_ram_flop #(
      .data_t   (req_rest_t),
      .Depth    (NumTrk),
      .ReadPorts(TableReads)
  ) u_req_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en_i  (acc_valid),
      .wr_addr_i(trk_idx_t'(acc_idx)),
      .wr_data_i(table_wr),
      .rd_addr_i(table_rd_idx),
      .rd_data_o(table_rd)
  );

  assign table_rd_idx[TableIss] = pick_idx;
  assign table_rd_idx[TableRsp] = rsp_idx;

  // Request of a tracker, from its entry and one table read. A victim tracker
  // has no table row, and only its line offset is kept.
  function automatic req_t req_of(trk_idx_t idx, req_rest_t rest, line_off_t vic_off);
    req_t flit;
    flit     = '0;
    flit.op  = op_vec[idx];
    flit.src = src_vec[idx];
    flit.txn = txn_vec[idx];
    if (VicMask[idx]) begin
      flit.addr = {line_vec[idx], vic_off};
    end else begin
      flit.addr    = {line_vec[idx], rest.offset};
      flit.granted = rest.granted;
      flit.part    = rest.part;
      flit.atom_op = rest.atom_op;
      flit.atom_dw = rest.atom_dw;
    end
    return flit;
  endfunction

  // ===========================================================================
  // Issue
  // ===========================================================================

  // The candidate is picked a cycle ahead, so that its request is read from
  // the table at a registered index. It is checked against ready_vec again
  // in the cycle it is offered. A request whose link offer the pipe does not
  // take becomes ready in the next cycle, so it is picked while in its link
  // stage. Picked from ready_vec alone it would be offered a cycle later, and
  // in a miss stream that cycle is the pipe's next slot.
  logic     link_ready;
  trk_vec_t link_next;

  assign link_ready = link_valid && !link_spec && !link_match && (link_req.op != ReqWriteBack);
  assign link_next  = link_ready ? onehot(link_idx) : '0;

  crw_trk_cand #(
      .N(NumTrk)
  ) u_iss_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (ready_vec),
      .first_i     (vic_first),
      .next_i      (link_next),
      .take_i      (iss_fire && (iss_src == IssStored)),
      .cand_valid_o(pick_valid),
      .cand_o      (pick_vec),
      .cand_idx_o  (pick_idx)
  );

  assign pick_vic = VicIdxW'(pick_idx - trk_idx_t'(VicBase));
  assign pick_req = req_of(pick_idx, table_rd[TableIss], pick_vic_off);

  assign link_busy = hits_busy(set_of(link_req.addr), busy_valid_i, busy_idx[0], busy_idx[1]);
  assign link_offer = link_valid && !link_spec && !link_match && (link_req.op != ReqWriteBack) &&
      !link_busy && !victim_line(
      link_req.addr[AddrWidth-1:LineOffWidth], vic_live, vic_line
  );

  assign spec_busy = hits_busy(set_of(req_i.addr), busy_valid_i, busy_idx[0], busy_idx[1]);
  assign spec_offer = acc_valid && (req_i.op != ReqWriteBack) && !spec_busy && !victim_line(
      req_i.addr[AddrWidth-1:LineOffWidth], vic_live, vic_line
  );

  // Stored entries go first, then the request that arrived last cycle once
  // its CAM result is known clean, then the request arriving now.
  always_comb begin
    iss_o = '0;
    if (pick_valid) begin
      iss_src            = IssStored;
      iss_o.trk          = dbid_t'(pick_idx);
      iss_o.req          = pick_req;
      iss_o.replay       = replay_vec[pick_idx];
      iss_o.wdata_valid  = wdata_flag[pick_idx];
      iss_o.wdata_cancel = cancel_vec[pick_idx];
      iss_o.phase        = phase_vec[pick_idx];
      iss_o.victim       = VicMask[pick_idx];
      iss_o.as_read      = as_read_vec[pick_idx];
      iss_o.grant        = grant_vec[pick_idx];
      iss_o.poison       = poison_vec[pick_idx];
      if (VicMask[pick_idx]) begin
        iss_o.targets   = pick_targets;
        iss_o.vic_own   = pick_own;
        iss_o.vic_owner = pick_owner;
        iss_o.mnt       = pick_kind;
        iss_o.mnt_way   = pick_way;
      end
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

  // Upgrade completions go ahead of DBIDs. The response is picked a cycle
  // ahead and loaded while the candidate is still eligible, so that its fields
  // and the merge buffer's request are read at a registered index.
  assign rsp_req     = dbid_req | comp_req;

  crw_trk_cand #(
      .N(NumTrk)
  ) u_rsp_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (rsp_req),
      .first_i     (comp_req),
      .next_i      ('0),
      .take_i      (rsp_load),
      .cand_valid_o(rsp_any),
      .cand_o      (rsp_cand),
      .cand_idx_o  (rsp_idx)
  );

  assign rsp_load         = rsp_any && (!rsp_valid_q || rsp_ready_i);
  assign rsp_comp         = comp_req[rsp_idx];
  assign comp_load        = rsp_load && rsp_comp;
  assign dbid_load        = rsp_load && !rsp_comp;
  assign dbid_trk         = dbid_t'(rsp_idx);
  assign dbid_vec         = dbid_load ? rsp_cand : '0;
  assign comp_vec         = comp_load ? rsp_cand : '0;

  // A merge takes its buffer entry with the DBID
  assign rsp_req_fields   = req_of(rsp_idx, table_rd[TableRsp], '0);
  assign mbuf_alloc_o     = dbid_load && merge_vec[rsp_idx];
  assign mbuf_alloc_trk_o = dbid_trk;
  assign mbuf_alloc_req_o = rsp_req_fields;
  assign mbuf_poison_o    = poison_vec[rsp_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
    end else if (rsp_ready_i) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) begin
      rsp_q      <= '0;
      rsp_q.src  <= slice_node(slice_id_i);
      rsp_q.tgt  <= src_vec[rsp_idx];
      rsp_q.txn  <= txn_vec[rsp_idx];
      rsp_q.dbid <= dbid_trk;
      if (rsp_comp) begin
        rsp_q.op    <= RspComp;
        rsp_q.state <= (op_vec[rsp_idx] == ReqCleanUnique) ? StE : StI;
        rsp_q.pool  <= PoolGen;
      end else begin
        rsp_q.op   <= RspDbid;
        rsp_q.pool <= PoolWb;
      end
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
      if (lock_vec[i] && (lock_set_vec[i] == set_idx_t'(lk_set_i))) begin
        lk_mask_o[lock_way_vec[i]] = 1'b1;
      end
    end
  end

  // CompAck-wait entries are never the target that a mover must wait for
  logic unused_link_target;
  assign unused_link_target = ^link_target[NumNode-1:NumTrk];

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

  logic [NumNode-1:0] node_active;
  logic               iss_busy;

  assign node_active = {ackw_live, active_vec};
  assign iss_busy    = hits_busy(set_of(iss_o.req.addr), busy_valid_i, busy_idx[0], busy_idx[1]);

  /* verilator lint_off SYNCASYNCNET */
  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lines_exclusive(node_active, node_line));
  a_alloc_free_entry :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid |-> !busy_vec[trk_idx_t'(acc_idx)]);
  a_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_vec & VicMask) == '0);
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
    res_valid_i && (res_i.status == PassKilled) |-> kill_pend_vec[trk_idx_t'(res_i.trk)]);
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
  a_victim_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    res_valid_i && (res_i.status == PassDone) && res_i.vic_alloc |->
        VicMask[trk_idx_t'(res_i.vic_trk)]);
  a_self_handoff_pass :
  assert property (@(posedge clk) disable iff (!rst_n)
    self_vec != '0 |-> pass_vec[trk_idx_t'(res_i.trk)] && (res_kind == MntPassSfWalk));
  a_mnt_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec & ~VicMask) == '0);
  a_mnt_alloc_no_claim :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec != '0) |-> !claim);
  a_snp_done_waiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    snp_done_valid_i |-> snp_vec[trk_idx_t'(snp_done_trk_i)]);
  a_victim_not_linked :
  assert property (@(posedge clk) disable iff (!rst_n) ((link_tail[NumTrk-1:0] & VicMask) == '0));
  a_wake_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (wake_vec & ~wait_vec) == '0);
  a_free_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & kill_pend_vec) == '0);
  a_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & lock_vec & ~unlock_vec) == '0);
  a_rsp_hold_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_valid_o && !rsp_ready_i |-> !dbid_load && !comp_load);
  a_rsp_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_valid_o && !rsp_ready_i |=> rsp_valid_o);
  a_kill_pend_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_vec & kill_pend_vec) == '0);
  a_merge_needs_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mbuf_alloc_o |-> mbuf_free_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
