// =============================================================================
// crw_trk.sv : Slice tracker with line queues and pass issue
// =============================================================================

module crw_trk
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  type         req_t      = crw_pkg::req_flit_t,
    parameter  type         rsp_t      = crw_pkg::rsp_flit_t,
    parameter  type         pass_req_t = crw_pkg::pass_req_t,
    parameter  type         pass_res_t = crw_pkg::pass_res_t,
    parameter  type         mnt_req_t  = crw_pkg::mnt_req_t,
    localparam int unsigned NumTrk     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic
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
    output core_vec_t    [NumRetryPools-1:0] share_held_o,
    // CompAck from the RSP ingress
    input  logic                             ack_valid_i,
    input  node_id_t                         ack_src_i,
    input  txn_id_t                          ack_txn_i,
    input  dbid_t                            ack_dbid_i,
    output logic                             ack_miss_o,
    // trackers that wait for WriteData, and WriteData complete in the ingress buffer
    output dbid_vec_t                        wdata_wait_o,
    input  logic                             wdata_valid_i,
    input  dbid_t                            wdata_trk_i,
    input  logic                             wdata_cancel_i,
    // pass to P0 and the resources it must fit
    output logic                             iss_valid_o,
    output pass_req_t                        iss_o,
    input  logic                             iss_ready_i,
    input  logic                             iss_egr_ok_i,
    input  logic                             iss_rsp_ok_i,
    // egress room per port, and the requester and room of the offered fill
    input  port_vec_t                        dat_room_i,
    input  port_vec_t                        rsp_room_i,
    input  dbid_t                            fill_trk_i,
    output node_id_t                         fill_src_o,
    output logic         [       NumTrk-1:0] fill_room_o,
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
    input  logic                             res_fwd_i,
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
    // CompAck-wait entry reserved by a filter pass, for the CompData header
    output logic                             hold_set_o,
    output dbid_t                            hold_trk_o,
    output dbid_t                            hold_dbid_o,
    // delivery, by the index of the CompData, and lock releases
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
    output dbid_vec_t                        mbuf_release_o,
    output dbid_vec_t                        line_vic_o,
    // RSP egress
    output logic                             rsp_valid_o,
    output rsp_t                             rsp_o,
    input  logic                             rsp_ready_i,
    // occupancy
    output logic         [              7:0] live_count_o
);

  localparam int unsigned NumAck = Cfg.AckWait;
  localparam int unsigned NumNode = NumTrk + NumAck;
  localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1;
  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned SetW = $clog2(Cfg.LlcSets);
  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;
  localparam int unsigned NumVic = Cfg.TrkVic;
  localparam int unsigned VicIdxW = (NumVic > 1) ? $clog2(NumVic) : 1;

  if (NumNode > (1 << DbidWidth)) begin : g_dbid_check
    $error("crw_trk: trackers and CompAck-wait entries exceed the DBID range");
  end
  if (Cfg.TrkIo != 2 * (Cfg.TrkIo / 2)) begin : g_io_check
    $error("crw_trk: I/O pool must split evenly over two ports");
  end

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [SetW-1:0] set_idx_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;

  localparam trk_vec_t VicMask = ((trk_vec_t'(1) << NumVic) - trk_vec_t'(1)) << VicBase;

  // ===========================================================================
  // Signals
  // ===========================================================================

  // entry fields and state
  line_addr_t                     line_vec       [ NumTrk];
  req_op_e                        op_vec         [ NumTrk];
  node_id_t                       src_vec        [ NumTrk];
  txn_id_t                        txn_vec        [ NumTrk];
  pass_phase_e                    phase_vec      [ NumTrk];
  moesi_e                         grant_vec      [ NumTrk];
  set_idx_t                       lock_set_vec   [ NumTrk];
  llc_way_t                       lock_way_vec   [ NumTrk];
  dbid_t                          succ_vec       [ NumTrk];
  trk_vec_t                       merge_vec;
  trk_vec_t                       replay_vec;
  trk_vec_t                       wdata_flag;
  trk_vec_t                       cancel_vec;
  trk_vec_t                       as_read_vec;
  trk_vec_t                       poison_vec;
  trk_vec_t                       gone_vec;
  trk_vec_t                       passed_vec;
  trk_vec_t                       dbid_sent_vec;
  trk_vec_t                       lock_vec;
  trk_vec_t                       has_succ_vec;
  trk_vec_t                       busy_vec;
  trk_vec_t                       active_vec;
  trk_vec_t                       queued_vec;
  trk_vec_t                       dbid_req;
  trk_vec_t                       comp_req;
  trk_vec_t                       done_vec;
  trk_vec_t                       move_cand;
  trk_vec_t                       ack_trk_vec;
  trk_vec_t                       ack_sel_vec;
  trk_vec_t                       hold_want;
  dbid_t                          hold_vec       [ NumTrk];
  logic        [     AckIdxW-1:0] hold_idx;
  logic                           trk_reuse;
  trk_vec_t                       vic_line_vec;
  trk_vec_t                       pass_vec;
  trk_vec_t                       link_state_vec;
  trk_vec_t                       wait_vec;
  trk_vec_t                       snp_vec;
  trk_vec_t                       kill_pend_vec;
  trk_vec_t                       lock_ok_vec;
  trk_vec_t                       dlv_ok_vec;
  trk_vec_t                       wdata_ok_vec;
  trk_vec_t                       mbuf_drop_vec;

  // allocation and line queue
  logic                           acc_valid;
  dbid_t                          acc_idx;
  trk_vec_t                       alloc_vec;
  logic                           link_valid;
  dbid_t                          link_idx;
  req_t                           link_req;
  logic                           link_spec;
  logic                           link_match;
  logic                           link_wait;
  trk_vec_t                       link_tail;
  trk_vec_t                       link_target;
  logic        [     NumNode-1:0] node_live;
  line_addr_t                     node_line      [NumNode];
  logic        [      NumAck-1:0] ackw_live;
  trk_vec_t                       wake_vec;
  trk_vec_t                       move_vec;

  // victim pool
  trk_vec_t                       vic_alloc_vec;
  trk_vec_t                       mnt_alloc_vec;
  line_addr_t                     vic_alloc_line [ NumVic];
  trk_vec_t                       self_vec;
  trk_vec_t                       resume_vec;
  mnt_pass_e                      res_kind;
  trk_vec_t                       vic_wait_vec;
  trk_vec_t                       blocked_q;
  trk_vec_t                       vic_hold_q;
  logic        [      NumVic-1:0] vic_live;
  line_addr_t                     vic_line       [ NumVic];
  trk_vec_t                       vic_first;
  trk_vec_t                       trk_end_vec;
  trk_vec_t                       vic_state_vec;
  trk_vec_t                       park_vec;
  trk_vec_t                       trk_hold_vec;
  logic        [      NumAck-1:0] ackw_hold;
  logic        [      NumAck-1:0] ackw_end;
  logic                           claim;
  logic        [     VicIdxW-1:0] pick_vic;
  logic        [LineOffWidth-1:0] pick_vic_off;
  core_vec_t                      pick_targets;
  sf_own_e                        pick_own;
  core_idx_t                      pick_owner;
  mnt_pass_e                      pick_kind;
  llc_way_t                       pick_way;

  // issue and responses
  logic                           iss_fire;
  logic                           link_iss;
  logic                           spec_iss;
  trk_vec_t                       iss_vec;
  trk_vec_t                       dbid_vec;
  trk_vec_t                       comp_vec;

  // events
  trk_vec_t                       res_vec;
  trk_vec_t                       dlv_vec;
  trk_vec_t                       unlock_vec;
  trk_vec_t                       wdata_vec;
  trk_vec_t                       snp_done_vec;
  trk_vec_t                       mbuf_done_vec;
  logic                           res_left;
  trk_vec_t                       free_vec;
  set_idx_t                       busy_idx       [      2];

  // ===========================================================================
  // Events
  // ===========================================================================

  always_comb begin
    res_vec = res_valid_i ? trk_vec_t'(dbid_onehot(res_i.trk)) : '0;
    for (int i = 0; i < NumTrk; i++) begin
      dlv_vec[i]     = dlv_valid_i && (hold_vec[i] == dlv_trk_i);
      ack_sel_vec[i] = (hold_vec[i] == ack_dbid_i);
    end
    wdata_vec = wdata_valid_i ? trk_vec_t'(dbid_onehot(wdata_trk_i)) : '0;
    unlock_vec = (unlock_valid_i[0] ? trk_vec_t'(dbid_onehot(unlock_trk_i[0])) : '0) |
        (unlock_valid_i[1] ? trk_vec_t'(dbid_onehot(unlock_trk_i[1])) : '0);
    snp_done_vec = snp_done_valid_i ? trk_vec_t'(dbid_onehot(snp_done_trk_i)) : '0;
    mbuf_done_vec = mbuf_done_valid_i ? trk_vec_t'(dbid_onehot(mbuf_done_trk_i)) : '0;
  end

  // Fills are followed by the pipe, which releases the fill's way lock
  logic unused_exp_fill;
  assign unused_exp_fill = res_i.exp_fill;

  // A CompAck that ends no read is dropped and logged
  logic ackw_match;

  assign ack_miss_o = ack_valid_i && (ack_trk_vec == '0) && !ackw_match;

  // Entries of a disabled requester are left out, because the ingress drops its data
  always_comb begin
    wdata_wait_o = '0;
    wdata_wait_o[NumTrk-1:0] = wdata_ok_vec & ~gone_vec;
  end

  assign res_left = res_i.exp_dlv || res_i.exp_wdata || res_i.exp_ack || res_i.lock;

  assign free_vec = done_vec | move_vec;

  always_comb begin
    free_o = '0;
    free_o[NumTrk-1:0] = free_vec;
    mbuf_release_o = '0;
    mbuf_release_o[NumTrk-1:0] = free_vec | mbuf_drop_vec;
    line_vic_o = '0;
    line_vic_o[NumTrk-1:0] = vic_line_vec;
  end

  assign busy_idx[0] = set_idx_t'(busy_set_i[0]);
  assign busy_idx[1] = set_idx_t'(busy_set_i[1]);

  // ===========================================================================
  // Allocation, line queue and CompAck-wait entries
  // ===========================================================================

  crw_trk_queue #(
      .Cfg  (Cfg),
      .req_t(req_t)
  ) u_queue (
      .clk          (clk),
      .rst_n        (rst_n),
      .disabled_i   (disabled_i),
      .req_valid_i  (req_valid_i),
      .req_i        (req_i),
      .rej_valid_o  (rej_valid_o),
      .rej_o        (rej_o),
      .grant_unres_o(grant_unres_o),
      .grant_pend_i (grant_pend_i),
      .reserve_o    (reserve_o),
      .unreserve_i  (unreserve_i),
      .share_held_o (share_held_o),
      .dat_room_i   (dat_room_i),
      .rsp_room_i   (rsp_room_i),
      .ack_valid_i  (ack_valid_i),
      .ack_src_i    (ack_src_i),
      .ack_txn_i    (ack_txn_i),
      .ack_dbid_i   (ack_dbid_i),
      .ackw_match_o (ackw_match),
      .busy_i       (busy_vec),
      .line_i       (line_vec),
      .src_i        (src_vec),
      .txn_i        (txn_vec),
      .has_succ_i   (has_succ_vec),
      .succ_i       (succ_vec),
      .done_i       (done_vec),
      .move_cand_i  (move_cand),
      .hold_want_i  (hold_want),
      .spec_iss_i   (spec_iss),
      .acc_valid_o  (acc_valid),
      .acc_idx_o    (acc_idx),
      .alloc_o      (alloc_vec),
      .link_valid_o (link_valid),
      .link_idx_o   (link_idx),
      .link_req_o   (link_req),
      .link_spec_o  (link_spec),
      .link_match_o (link_match),
      .link_wait_o  (link_wait),
      .link_tail_o  (link_tail),
      .link_target_o(link_target),
      .kill_valid_o (kill_valid_o),
      .kill_trk_o   (kill_trk_o),
      .wake_o       (wake_vec),
      .move_o       (move_vec),
      .node_live_o  (node_live),
      .node_line_o  (node_line),
      .ackw_live_o  (ackw_live),
      .ackw_hold_i  (ackw_hold),
      .ackw_end_o   (ackw_end),
      .hold_o       (hold_vec),
      .hold_set_o   (hold_set_o),
      .hold_idx_o   (hold_idx)
  );

  assign hold_trk_o  = res_i.trk;
  assign hold_dbid_o = dbid_t'(NumTrk + int'(hold_idx));

  // Request that reuses the IDs of a read whose completion has not left
  assign txn_reuse_o = req_valid_i && trk_reuse;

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
      .reuse_o          (trk_reuse),
      .vic_alloc_i      (vic_alloc_vec),
      .mnt_alloc_i      (mnt_alloc_vec),
      .vic_line_i       (vic_alloc_line),
      .resume_i         (resume_vec),
      .self_i           (self_vec),
      .link_spec_i      (link_spec),
      .link_match_i     (link_match),
      .link_wait_i      (link_wait),
      .link_iss_i       (link_iss),
      .link_tail_i      (link_tail),
      .link_target_i    (link_target),
      .link_idx_i       (link_idx),
      .wake_i           (wake_vec),
      .move_i           (move_vec),
      .blocked_i        (blocked_q),
      .vic_hold_i       (vic_hold_q),
      .vic_wait_i       (vic_wait_vec),
      .park_i           (park_vec),
      .end_hold_i       (trk_hold_vec),
      .iss_i            (iss_vec),
      .res_i            (res_vec),
      .res_fields_i     (res_i),
      .res_fwd_i        (res_fwd_i),
      .hold_want_o      (hold_want),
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
      .ack_sel_i        (ack_sel_vec),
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
      .gone_o           (gone_vec),
      .passed_o         (passed_vec),
      .dbid_sent_o      (dbid_sent_vec),
      .lock_o           (lock_vec),
      .lock_set_o       (lock_set_vec),
      .lock_way_o       (lock_way_vec),
      .has_succ_o       (has_succ_vec),
      .succ_o           (succ_vec),
      .busy_o           (busy_vec),
      .active_o         (active_vec),
      .queued_o         (queued_vec),
      .dbid_req_o       (dbid_req),
      .comp_req_o       (comp_req),
      .done_o           (done_vec),
      .end_o            (trk_end_vec),
      .vic_o            (vic_state_vec),
      .move_cand_o      (move_cand),
      .ack_hit_o        (ack_trk_vec),
      .pass_o           (pass_vec),
      .link_state_o     (link_state_vec),
      .wait_o           (wait_vec),
      .snp_o            (snp_vec),
      .kill_pend_o      (kill_pend_vec),
      .lock_ok_o        (lock_ok_vec),
      .dlv_ok_o         (dlv_ok_vec),
      .wdata_ok_o       (wdata_ok_vec),
      .mbuf_drop_o      (mbuf_drop_vec)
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
      .trk_end_i    (trk_end_vec),
      .ackw_end_i   (ackw_end),
      .vic_state_i  (vic_state_vec),
      .move_i       (move_vec),
      .hold_i       (hold_vec),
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
      .park_o       (park_vec),
      .trk_hold_o   (trk_hold_vec),
      .ackw_hold_o  (ackw_hold),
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
  // Request table, issue and DBID responses
  // ===========================================================================

  crw_trk_issue #(
      .Cfg       (Cfg),
      .req_t     (req_t),
      .rsp_t     (rsp_t),
      .pass_req_t(pass_req_t)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .req_i           (req_i),
      .acc_valid_i     (acc_valid),
      .acc_idx_i       (acc_idx),
      .link_valid_i    (link_valid),
      .link_idx_i      (link_idx),
      .link_req_i      (link_req),
      .link_spec_i     (link_spec),
      .link_match_i    (link_match),
      .busy_valid_i    (busy_valid_i),
      .busy_set_i      (busy_idx),
      .busy_i          (busy_vec),
      .queued_i        (queued_vec),
      .line_i          (line_vec),
      .op_i            (op_vec),
      .src_i           (src_vec),
      .txn_i           (txn_vec),
      .phase_i         (phase_vec),
      .grant_i         (grant_vec),
      .merge_i         (merge_vec),
      .replay_i        (replay_vec),
      .wdata_i         (wdata_flag),
      .cancel_i        (cancel_vec),
      .as_read_i       (as_read_vec),
      .poison_i        (poison_vec),
      .gone_i          (gone_vec),
      .dbid_req_i      (dbid_req),
      .comp_req_i      (comp_req),
      .lock_i          (lock_vec),
      .lock_set_i      (lock_set_vec),
      .lock_way_i      (lock_way_vec),
      .vic_live_i      (vic_live),
      .vic_line_i      (vic_line),
      .vic_first_i     (vic_first),
      .vic_sel_o       (pick_vic),
      .vic_offset_i    (pick_vic_off),
      .vic_targets_i   (pick_targets),
      .vic_own_i       (pick_own),
      .vic_owner_i     (pick_owner),
      .vic_kind_i      (pick_kind),
      .vic_way_i       (pick_way),
      .iss_valid_o     (iss_valid_o),
      .iss_o           (iss_o),
      .iss_ready_i     (iss_ready_i),
      .iss_egr_ok_i    (iss_egr_ok_i),
      .iss_rsp_ok_i    (iss_rsp_ok_i),
      .dat_room_i      (dat_room_i),
      .rsp_room_i      (rsp_room_i),
      .fill_trk_i      (fill_trk_i),
      .fill_src_o      (fill_src_o),
      .fill_room_o     (fill_room_o),
      .iss_fire_o      (iss_fire),
      .link_iss_o      (link_iss),
      .spec_iss_o      (spec_iss),
      .stored_iss_o    (iss_vec),
      .dbid_o          (dbid_vec),
      .comp_o          (comp_vec),
      .mbuf_alloc_o    (mbuf_alloc_o),
      .mbuf_alloc_trk_o(mbuf_alloc_trk_o),
      .mbuf_alloc_req_o(mbuf_alloc_req_o),
      .mbuf_poison_o   (mbuf_poison_o),
      .rsp_valid_o     (rsp_valid_o),
      .rsp_o           (rsp_o),
      .rsp_ready_i     (rsp_ready_i),
      .lk_set_i        (lk_set_i),
      .lk_mask_o       (lk_mask_o),
      .live_count_o    (live_count_o)
  );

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

  assign node_active = {ackw_live, active_vec};

  /* verilator lint_off SYNCASYNCNET */
  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) lines_exclusive(node_active, node_line));
  a_link_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    link_valid |-> link_state_vec[trk_idx_t'(link_idx)]);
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
  assert property (@(posedge clk) disable iff (!rst_n) dlv_valid_i |-> $onehot(
      dlv_vec & dlv_ok_vec
  ));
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
  a_wake_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (wake_vec & ~wait_vec) == '0);
  a_free_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & kill_pend_vec) == '0);
  a_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) (free_vec & lock_vec & ~unlock_vec) == '0);
  a_kill_pend_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) (iss_vec & kill_pend_vec) == '0);
  a_merge_needs_buffer :
  assert property (@(posedge clk) disable iff (!rst_n) mbuf_alloc_o |-> mbuf_free_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
