// =============================================================================
// crw_slice.sv : One home-node slice
// =============================================================================

module crw_slice
  import crw_pkg::*;
#(
    parameter cfg_t Cfg         = CrwCfgFull,
    parameter type  slice_in_t  = crw_pkg::slice_in_t,
    parameter type  slice_out_t = crw_pkg::slice_out_t,
    parameter type  axi_req_t   = crw_pkg::axi_req_t,
    parameter type  axi_rsp_t   = crw_pkg::axi_rsp_t
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic       [SliceIdWidth-1:0] slice_id_i,
    input  slice_in_t                     link_i,
    output slice_out_t                    link_o,
    output axi_req_t                      mem_axi_req_o,
    input  axi_rsp_t                      mem_axi_rsp_i,
    input  part_cfg_t                     part_cfg_i   [NumPartsMax],
    input  ras_ctl_t                      ras_ctl_i,
    output slice_sts_t                    sts_o,
    output logic       [ NumErrLanes-1:0] err_valid_o,
    output err_evt_t                      err_evt_o    [NumErrLanes],
    output err_lost_t                     err_lost_o   [  NumErrSrc]
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;

  // ===========================================================================
  // Maintenance: reset walk, commands and scrubber
  // ===========================================================================

  logic     init_valid;
  logic     init_tag_valid;
  sf_set_t  init_set;
  logic     init_done;
  logic     mnt_valid;
  mnt_req_t mnt_req;
  logic     mnt_ready;
  logic     mnt_live;
  logic     mnt_busy;
  logic     mnt_done;

  crw_mnt #(
      .Cfg      (Cfg),
      .mnt_req_t(mnt_req_t)
  ) u_mnt (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .ras_ctl_i       (ras_ctl_i),
      .init_valid_o    (init_valid),
      .init_tag_valid_o(init_tag_valid),
      .init_set_o      (init_set),
      .init_done_o     (init_done),
      .req_valid_o     (mnt_valid),
      .req_o           (mnt_req),
      .req_ready_i     (mnt_ready),
      .live_i          (mnt_live),
      .busy_o          (mnt_busy),
      .done_o          (mnt_done)
  );

  // Cores disabled by the register block, and by this slice since its own timeout. The
  // register block shows a new bit three cycles after the set, so the set is held until then.
  localparam int unsigned DisableHold = 2;

  core_vec_t disabled;
  core_vec_t snp_disable_set;
  core_vec_t disable_held;
  core_vec_t disable_hold_q  [DisableHold];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < DisableHold; stage++) begin
        disable_hold_q[stage] <= '0;
      end
    end else begin
      disable_hold_q[0] <= snp_disable_set;
      for (int stage = 1; stage < DisableHold; stage++) begin
        disable_hold_q[stage] <= disable_hold_q[stage-1];
      end
    end
  end

  always_comb begin
    disable_held = snp_disable_set;
    for (int stage = 0; stage < DisableHold; stage++) begin
      disable_held |= disable_hold_q[stage];
    end
  end

  assign disabled = ras_ctl_i.snp_disabled | disable_held;

  // ===========================================================================
  // Link ingress
  // ===========================================================================

  logic            req_valid;
  req_flit_t       req;
  logic            ack_valid;
  node_id_t        ack_src;
  txn_id_t         ack_txn;
  dbid_t           ack_dbid;
  logic            ibuf_wr_valid;
  dbid_t           ibuf_wr_idx;
  logic            ibuf_wr_beat;
  beat_t           ibuf_wr_data;
  beat_be_t        ibuf_wr_be;
  logic            ibuf_wr_poison;
  logic            wdata_valid;
  dbid_t           wdata_trk;
  logic            wdata_cancel;
  dbid_vec_t       wdata_wait;
  logic            wdata_unexp;
  logic            ack_miss;
  logic            req_credit;
  logic            rsp_credit;
  logic            dat_credit;
  logic            snp_rsp_valid;
  logic            snp_dat_valid;
  logic            snp_dat_accept;
  logic      [2:0] prot_valid;
  logic      [7:0] prot_code      [3];

  crw_slice_ingress #(
      .Cfg       (Cfg),
      .slice_in_t(slice_in_t),
      .req_t     (req_flit_t)
  ) u_ingress (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_i     (init_done),
      .disabled_i      (disabled),
      .link_i          (link_i),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .ack_valid_o     (ack_valid),
      .ack_src_o       (ack_src),
      .ack_txn_o       (ack_txn),
      .ack_dbid_o      (ack_dbid),
      .snp_rsp_valid_o (snp_rsp_valid),
      .snp_dat_valid_o (snp_dat_valid),
      .snp_dat_accept_i(snp_dat_accept),
      .prot_valid_o    (prot_valid),
      .prot_code_o     (prot_code),
      .ibuf_wr_valid_o (ibuf_wr_valid),
      .ibuf_wr_idx_o   (ibuf_wr_idx),
      .ibuf_wr_beat_o  (ibuf_wr_beat),
      .ibuf_wr_data_o  (ibuf_wr_data),
      .ibuf_wr_be_o    (ibuf_wr_be),
      .ibuf_wr_poison_o(ibuf_wr_poison),
      .wdata_valid_o   (wdata_valid),
      .wdata_trk_o     (wdata_trk),
      .wdata_cancel_o  (wdata_cancel),
      .wdata_wait_i    (wdata_wait),
      .wdata_unexp_o   (wdata_unexp),
      .req_credit_o    (req_credit),
      .rsp_credit_o    (rsp_credit),
      .dat_credit_o    (dat_credit)
  );

  // ===========================================================================
  // Tracker
  // ===========================================================================

  logic                             rej_valid;
  retry_rej_t                       rej;
  logic                             grant_unres;
  logic                             txn_reuse;
  logic         [NumRetryPools-1:0] reserve;
  core_vec_t    [NumRetryPools-1:0] share_held;
  logic                             iss_valid;
  pass_req_t                        iss;
  logic                             iss_ready;
  logic                             iss_egr_ok;
  logic                             iss_rsp_ok;
  port_vec_t                        dat_room;
  port_vec_t                        rsp_room;
  node_id_t                         fill_src;
  dbid_t                            mem_fill_trk;
  logic         [       NumTrk-1:0] fill_room;
  logic         [              1:0] busy_valid;
  llc_set_t                         busy_set          [2];
  logic                             kill_valid;
  dbid_t                            kill_trk;
  llc_set_t                         lk_set;
  llc_way_vec_t                     lk_mask;
  logic                             res_valid;
  pass_res_t                        res;
  logic                             vic_free;
  dbid_t                            vic_trk;
  logic                             snp_done_valid;
  dbid_t                            snp_done_trk;
  logic                             snp_done_fwded;
  logic                             snp_done_data;
  logic                             snp_done_poison;
  logic                             sf_p5_vic_valid;
  addr_t                            sf_p5_vic_addr;
  core_vec_t                        sf_p5_vic_targets;
  sf_own_e                          sf_p5_vic_own;
  core_idx_t                        sf_p5_vic_owner;
  logic                             dlv_valid;
  dbid_t                            dlv_trk;
  logic         [              1:0] unlock_valid;
  dbid_t                            unlock_trk        [2];
  logic                             trk_rsp_valid;
  rsp_flit_t                        trk_rsp;
  logic                             trk_rsp_ready;
  logic         [              7:0] live_count;
  logic                             mbuf_free;
  logic                             mbuf_alloc;
  dbid_t                            mbuf_alloc_trk;
  req_flit_t                        mbuf_alloc_req;
  logic                             mbuf_poison;
  logic                             mbuf_done_valid;
  dbid_t                            mbuf_done_trk;
  dbid_vec_t                        trk_free;
  dbid_vec_t                        mbuf_release;
  logic                             res_fwd;
  logic                             hold_set;
  dbid_t                            hold_trk;
  dbid_t                            hold_dbid;
  dbid_vec_t                        trk_line_vic;

  crw_trk #(
      .Cfg       (Cfg),
      .req_t     (req_flit_t),
      .rsp_t     (rsp_flit_t),
      .pass_req_t(pass_req_t),
      .pass_res_t(pass_res_t),
      .mnt_req_t (mnt_req_t)
  ) u_trk (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id_i       (slice_id_i),
      .disabled_i       (disabled),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .rej_valid_o      (rej_valid),
      .rej_o            (rej),
      .grant_unres_o    (grant_unres),
      .txn_reuse_o      (txn_reuse),
      .grant_pend_i     (link_i.grant_pend),
      .reserve_o        (reserve),
      .unreserve_i      (link_i.unreserve),
      .share_held_o     (share_held),
      .ack_valid_i      (ack_valid),
      .ack_src_i        (ack_src),
      .ack_txn_i        (ack_txn),
      .ack_dbid_i       (ack_dbid),
      .ack_miss_o       (ack_miss),
      .wdata_wait_o     (wdata_wait),
      .wdata_valid_i    (wdata_valid),
      .wdata_trk_i      (wdata_trk),
      .wdata_cancel_i   (wdata_cancel),
      .iss_valid_o      (iss_valid),
      .iss_o            (iss),
      .iss_ready_i      (iss_ready),
      .iss_egr_ok_i     (iss_egr_ok),
      .iss_rsp_ok_i     (iss_rsp_ok),
      .dat_room_i       (dat_room),
      .rsp_room_i       (rsp_room),
      .fill_trk_i       (mem_fill_trk),
      .fill_src_o       (fill_src),
      .fill_room_o      (fill_room),
      .busy_valid_i     (busy_valid),
      .busy_set_i       (busy_set),
      .kill_valid_o     (kill_valid),
      .kill_trk_o       (kill_trk),
      .lk_set_i         (lk_set),
      .lk_mask_o        (lk_mask),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .res_fwd_i        (res_fwd),
      .vic_addr_i       (sf_p5_vic_addr),
      .vic_targets_i    (sf_p5_vic_targets),
      .vic_own_i        (sf_p5_vic_own),
      .vic_owner_i      (sf_p5_vic_owner),
      .vic_free_o       (vic_free),
      .vic_trk_o        (vic_trk),
      .mnt_valid_i      (mnt_valid),
      .mnt_req_i        (mnt_req),
      .mnt_ready_o      (mnt_ready),
      .mnt_live_o       (mnt_live),
      .snp_done_valid_i (snp_done_valid),
      .snp_done_trk_i   (snp_done_trk),
      .snp_done_fwded_i (snp_done_fwded),
      .snp_done_data_i  (snp_done_data),
      .snp_done_poison_i(snp_done_poison),
      .hold_set_o       (hold_set),
      .hold_trk_o       (hold_trk),
      .hold_dbid_o      (hold_dbid),
      .dlv_valid_i      (dlv_valid),
      .dlv_trk_i        (dlv_trk),
      .unlock_valid_i   (unlock_valid),
      .unlock_trk_i     (unlock_trk),
      .mbuf_free_i      (mbuf_free),
      .mbuf_alloc_o     (mbuf_alloc),
      .mbuf_alloc_trk_o (mbuf_alloc_trk),
      .mbuf_alloc_req_o (mbuf_alloc_req),
      .mbuf_poison_o    (mbuf_poison),
      .mbuf_done_valid_i(mbuf_done_valid),
      .mbuf_done_trk_i  (mbuf_done_trk),
      .free_o           (trk_free),
      .mbuf_release_o   (mbuf_release),
      .line_vic_o       (trk_line_vic),
      .rsp_valid_o      (trk_rsp_valid),
      .rsp_o            (trk_rsp),
      .rsp_ready_i      (trk_rsp_ready),
      .live_count_o     (live_count)
  );

  // ===========================================================================
  // LLC tags
  // ===========================================================================

  logic      tag_lkp_valid;
  addr_t     tag_lkp_addr;
  part_id_t  tag_lkp_part;
  logic      tag_lkp_way_valid;
  llc_way_t  tag_lkp_way;
  logic      tag_lkp_flush;
  logic      tag_p4_more;
  logic      tag_p3_hit;
  llc_way_t  tag_p3_hit_way;
  logic      tag_p3_hit_dirty;
  logic      tag_p3_hit_locked;
  logic      tag_p3_ue;
  logic      tag_p3_ue_dirty;
  logic      tag_p4_vic_valid;
  llc_way_t  tag_p4_vic_way;
  logic      tag_p4_vic_line_valid;
  logic      tag_p4_vic_dirty;
  addr_t     tag_p4_vic_addr;
  logic      tag_upd_valid;
  tag_upd_t  tag_upd;
  logic      tag_err_valid;
  err_evt_t  tag_err;
  err_lost_t tag_err_lost;

  crw_tag #(
      .Cfg(Cfg)
  ) u_tag (
      .clk                (clk),
      .rst_n              (rst_n),
      .init_valid_i       (init_tag_valid),
      .init_set_i         (llc_set_t'(init_set)),
      .lkp_valid_i        (tag_lkp_valid),
      .lkp_addr_i         (tag_lkp_addr),
      .lkp_part_i         (tag_lkp_part),
      .part_cfg_i         (part_cfg_i),
      .lkp_way_valid_i    (tag_lkp_way_valid),
      .lkp_way_i          (tag_lkp_way),
      .lkp_flush_i        (tag_lkp_flush),
      .lk_mask_i          (lk_mask),
      .p3_hit_o           (tag_p3_hit),
      .p3_hit_way_o       (tag_p3_hit_way),
      .p3_hit_dirty_o     (tag_p3_hit_dirty),
      .p3_hit_locked_o    (tag_p3_hit_locked),
      .p3_ue_o            (tag_p3_ue),
      .p3_ue_dirty_o      (tag_p3_ue_dirty),
      .p4_vic_valid_o     (tag_p4_vic_valid),
      .p4_vic_way_o       (tag_p4_vic_way),
      .p4_vic_line_valid_o(tag_p4_vic_line_valid),
      .p4_vic_dirty_o     (tag_p4_vic_dirty),
      .p4_vic_addr_o      (tag_p4_vic_addr),
      .p4_more_o          (tag_p4_more),
      .upd_valid_i        (tag_upd_valid),
      .upd_i              (tag_upd),
      .err_valid_o        (tag_err_valid),
      .err_o              (tag_err),
      .err_lost_o         (tag_err_lost)
  );

  // ===========================================================================
  // Snoop filter
  // ===========================================================================

  logic      sf_p3_hit;
  sf_state_t sf_p3_state;
  logic      sf_p3_unknown;
  logic      sf_p3_ue;
  logic      sf_p3_full;
  logic      sf_p4_par_other;
  logic      sf_p4_more;
  logic      sf_lkp_walk;
  logic      sf_handoff;
  logic      sf_p4_par_own;
  logic      sf_handoff_own;
  logic      sf_upd_valid;
  sf_upd_t   sf_upd;
  logic      sf_err_valid;
  err_evt_t  sf_err;
  err_lost_t sf_err_lost;

  crw_sf #(
      .Cfg(Cfg)
  ) u_sf (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id_i),
      .init_valid_i    (init_valid),
      .init_set_i      (init_set),
      .lkp_valid_i     (tag_lkp_valid),
      .lkp_addr_i      (tag_lkp_addr),
      .lkp_walk_i      (sf_lkp_walk),
      .p3_hit_o        (sf_p3_hit),
      .p3_state_o      (sf_p3_state),
      .p3_unknown_o    (sf_p3_unknown),
      .p3_ue_o         (sf_p3_ue),
      .p3_full_o       (sf_p3_full),
      .p4_par_other_o  (sf_p4_par_other),
      .p4_par_own_o    (sf_p4_par_own),
      .p4_more_o       (sf_p4_more),
      .handoff_i       (sf_handoff),
      .handoff_own_i   (sf_handoff_own),
      .upd_valid_i     (sf_upd_valid),
      .upd_i           (sf_upd),
      .p5_vic_valid_o  (sf_p5_vic_valid),
      .p5_vic_addr_o   (sf_p5_vic_addr),
      .p5_vic_targets_o(sf_p5_vic_targets),
      .p5_vic_own_o    (sf_p5_vic_own),
      .p5_vic_owner_o  (sf_p5_vic_owner),
      .err_valid_o     (sf_err_valid),
      .err_o           (sf_err),
      .err_lost_o      (sf_err_lost)
  );

  // ===========================================================================
  // Snoop engine
  // ===========================================================================

  logic      snp_ok;
  logic      snp_push;
  dbid_t     snp_push_trk;
  addr_t     snp_push_addr;
  snp_req_t  snp_push_req;
  logic      snp_link_valid;
  snp_link_t snp_link;
  logic      snp_err_valid;
  err_evt_t  snp_err;
  logic      snp_prot_rsp;
  logic      snp_prot_dat;

  // A read whose snoop asks an owner to forward keeps its tracker
  assign res_fwd = snp_push && snp_push_req.fwd;

  crw_snp #(
      .Cfg(Cfg)
  ) u_snp (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   (slice_id_i),
      .disabled_i   (disabled),
      .push_i       (snp_push),
      .push_trk_i   (snp_push_trk),
      .push_addr_i  (snp_push_addr),
      .push_req_i   (snp_push_req),
      .ok_o         (snp_ok),
      .snp_valid_o  (snp_link_valid),
      .snp_o        (snp_link),
      .snp_credit_i (link_i.snp_credit),
      .rsp_valid_i  (snp_rsp_valid),
      .rsp_i        (link_i.rsp),
      .dat_valid_i  (snp_dat_valid),
      .dat_i        (link_i.dat),
      .dat_accept_o (snp_dat_accept),
      .done_valid_o (snp_done_valid),
      .done_trk_o   (snp_done_trk),
      .done_fwded_o (snp_done_fwded),
      .done_data_o  (snp_done_data),
      .done_poison_o(snp_done_poison),
      .disable_set_o(snp_disable_set),
      .err_valid_o  (snp_err_valid),
      .err_o        (snp_err),
      .prot_rsp_o   (snp_prot_rsp),
      .prot_dat_o   (snp_prot_dat)
  );

  // ===========================================================================
  // Protocol errors
  // ===========================================================================

  localparam logic [7:0] CodeUnexpected = 8'd3;
  localparam logic [7:0] CodeUnreserved = 8'd5;
  localparam logic [7:0] CodeTxnReuse = 8'd6;

  logic     [2:0] prot_any;
  logic     [2:0] prot_addr_valid;
  addr_t          prot_addr       [3];
  logic     [7:0] prot_event_code [3];
  logic     [2:0] prot_err_valid;
  err_evt_t       prot_err        [3];

  // A request is logged once, under the lowest code that applies. A bad atomic or a reused
  // ID that is retried is logged when its resend is accepted.
  logic           req_prot;

  assign req_prot = prot_valid[0] ? !(req_valid && rej_valid) :
                                    (grant_unres || (txn_reuse && !rej_valid));

  always_comb begin
    prot_any           = {prot_valid[2:1], req_prot} | {snp_prot_dat, snp_prot_rsp, 1'b0} |
                         {wdata_unexp, ack_miss, 1'b0};
    prot_addr_valid = 3'b001;
    prot_addr[0] = link_i.req.addr;
    prot_addr[1] = '0;
    prot_addr[2] = '0;
    prot_event_code[0] = prot_valid[0] ? prot_code[0] :
                         (grant_unres ? CodeUnreserved : CodeTxnReuse);
    prot_event_code[1] = prot_valid[1] ? prot_code[1] : CodeUnexpected;
    prot_event_code[2] = prot_valid[2] ? prot_code[2] : CodeUnexpected;
  end

  crw_snp_prot u_prot (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (prot_any),
      .addr_valid_i(prot_addr_valid),
      .addr_i      (prot_addr),
      .code_i      (prot_event_code),
      .err_valid_o (prot_err_valid),
      .err_o       (prot_err)
  );

  // ===========================================================================
  // Data array and buffers
  // ===========================================================================

  logic            dat_acc_valid;
  dat_acc_t        dat_acc;
  logic            dat_rd_valid;
  dat_rd_t         dat_rd;
  logic            dat_corr_req;
  logic            dat_corr_gnt;
  logic            dat_corr_done;
  dbid_t           dat_corr_done_trk;
  logic            ibuf_rd_valid;
  dbid_t           ibuf_rd_idx;
  logic            ibuf_rd_data_valid;
  line_t           ibuf_rd_data;
  line_be_t        ibuf_rd_be;
  logic            ibuf_rd_poison;
  logic            egr_push;
  egr_line_t       egr_line;
  logic      [3:0] egr_free;
  logic            egr_valid;
  dat_flit_t       egr_beat;
  logic            egr_ready;
  logic            dat_err_valid;
  err_evt_t        dat_err;
  err_lost_t       dat_err_lost;
  logic            pipe_egr_push;
  egr_line_t       pipe_egr_line;
  logic            atom_dlv;
  logic            fetch_poison;
  dbid_t           atom_dlv_trk;
  egr_line_t       atom_line;
  logic            pipe_ibuf_rd_valid;
  logic            pipe_ibuf_rd_data_valid;
  line_t           pipe_ibuf_rd_data;
  line_be_t        pipe_ibuf_rd_be;
  logic            pipe_ibuf_rd_poison;
  logic            mbuf_wr_claim;
  logic            mbuf_egr_claim;
  logic            mbuf_rd_pass;
  logic            mbuf_err_valid;
  err_evt_t        mbuf_err;

  crw_dat_mbuf #(
      .Cfg(Cfg)
  ) u_mbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .slice_id_i    (slice_id_i),
      .free_o        (mbuf_free),
      .alloc_i       (mbuf_alloc),
      .alloc_trk_i   (mbuf_alloc_trk),
      .alloc_req_i   (mbuf_alloc_req),
      .alloc_poison_i(mbuf_poison),
      .release_i     (mbuf_release),
      .wr_valid_i    (ibuf_wr_valid),
      .wr_wdata_i    (link_i.dat.op == DatWriteData),
      .wr_idx_i      (ibuf_wr_idx),
      .wr_beat_i     (ibuf_wr_beat),
      .wr_data_i     (ibuf_wr_data),
      .wr_be_i       (ibuf_wr_be),
      .wr_poison_i   (ibuf_wr_poison),
      .wr_claim_o    (mbuf_wr_claim),
      .egr_push_i    (pipe_egr_push),
      .egr_line_i    (pipe_egr_line),
      .egr_claim_o   (mbuf_egr_claim),
      .rd_valid_i    (pipe_ibuf_rd_valid),
      .rd_idx_i      (ibuf_rd_idx),
      .rd_pass_o     (mbuf_rd_pass),
      .ibuf_valid_i  (ibuf_rd_data_valid),
      .ibuf_data_i   (ibuf_rd_data),
      .ibuf_be_i     (ibuf_rd_be),
      .ibuf_poison_i (ibuf_rd_poison),
      .fetch_poison_i(fetch_poison),
      .rd_valid_o    (pipe_ibuf_rd_data_valid),
      .rd_data_o     (pipe_ibuf_rd_data),
      .rd_be_o       (pipe_ibuf_rd_be),
      .rd_poison_o   (pipe_ibuf_rd_poison),
      .push_i        (atom_dlv),
      .push_trk_i    (atom_dlv_trk),
      .push_line_o   (atom_line),
      .done_valid_o  (mbuf_done_valid),
      .done_trk_o    (mbuf_done_trk),
      .err_valid_o   (mbuf_err_valid),
      .err_o         (mbuf_err)
  );

  assign ibuf_rd_valid = pipe_ibuf_rd_valid && mbuf_rd_pass;
  assign egr_push      = pipe_egr_push && !mbuf_egr_claim;
  assign egr_line      = pipe_egr_line;

  crw_dat #(
      .Cfg(Cfg)
  ) u_dat (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_valid_i     (dat_acc_valid),
      .acc_i           (dat_acc),
      .rd_valid_o      (dat_rd_valid),
      .rd_o            (dat_rd),
      .corr_req_o      (dat_corr_req),
      .corr_gnt_i      (dat_corr_gnt),
      .corr_done_o     (dat_corr_done),
      .corr_done_trk_o (dat_corr_done_trk),
      .ibuf_wr_valid_i (ibuf_wr_valid && !mbuf_wr_claim),
      .ibuf_wr_idx_i   (ibuf_wr_idx),
      .ibuf_wr_beat_i  (ibuf_wr_beat),
      .ibuf_wr_data_i  (ibuf_wr_data),
      .ibuf_wr_be_i    (ibuf_wr_be),
      .ibuf_wr_poison_i(ibuf_wr_poison),
      .ibuf_rd_valid_i (ibuf_rd_valid),
      .ibuf_rd_idx_i   (ibuf_rd_idx),
      .ibuf_rd_valid_o (ibuf_rd_data_valid),
      .ibuf_rd_data_o  (ibuf_rd_data),
      .ibuf_rd_be_o    (ibuf_rd_be),
      .ibuf_rd_poison_o(ibuf_rd_poison),
      .egr_push_i      (egr_push),
      .egr_line_i      (egr_line),
      .egr_free_o      (egr_free),
      .mbuf_err_valid_i(mbuf_err_valid),
      .mbuf_err_i      (mbuf_err),
      .egr_valid_o     (egr_valid),
      .egr_beat_o      (egr_beat),
      .egr_ready_i     (egr_ready),
      .egr_last_o      (dlv_valid),
      .egr_last_trk_o  (dlv_trk),
      .err_valid_o     (dat_err_valid),
      .err_o           (dat_err),
      .err_lost_o      (dat_err_lost)
  );

  // ===========================================================================
  // Memory master
  // ===========================================================================

  logic            mem_rd_valid;
  logic            mem_rd_ready;
  addr_t           mem_rd_addr;
  dbid_t           mem_rd_trk;
  logic      [4:0] mem_rd_slot;
  logic            mem_fill_valid;
  logic            mem_fill_ready;
  logic      [4:0] mem_fill_slot;
  logic            mem_fill_poison;
  logic            mem_fill_direct;
  line_t           mem_fill_line;
  logic            rbuf_rd_valid;
  logic      [4:0] rbuf_rd_slot;
  logic            rbuf_rd_data_valid;
  line_t           rbuf_rd_data;
  logic      [1:0] rbuf_rd_poison;
  logic            rbuf_free;
  logic      [4:0] rbuf_free_slot;
  logic      [4:0] mem_wr_avail;
  logic            mem_wr_rsv;
  logic            mem_wr_valid;
  addr_t           mem_wr_addr;
  line_t           mem_wr_data;
  logic            mem_wr_poison;
  logic            mem_err_valid;
  err_evt_t        mem_err;
  err_lost_t       mem_err_lost;

  crw_mem #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_mem (
      .clk             (clk),
      .rst_n           (rst_n),
      .rd_valid_i      (mem_rd_valid),
      .rd_ready_o      (mem_rd_ready),
      .rd_addr_i       (mem_rd_addr),
      .rd_trk_i        (mem_rd_trk),
      .rd_slot_o       (mem_rd_slot),
      .fill_valid_o    (mem_fill_valid),
      .fill_ready_i    (mem_fill_ready),
      .fill_slot_o     (mem_fill_slot),
      .fill_trk_o      (mem_fill_trk),
      .fill_poison_o   (mem_fill_poison),
      .fill_direct_o   (mem_fill_direct),
      .fill_line_o     (mem_fill_line),
      .fill_room_i     (fill_room),
      .rbuf_rd_valid_i (rbuf_rd_valid),
      .rbuf_rd_slot_i  (rbuf_rd_slot),
      .rbuf_rd_valid_o (rbuf_rd_data_valid),
      .rbuf_rd_data_o  (rbuf_rd_data),
      .rbuf_rd_poison_o(rbuf_rd_poison),
      .rbuf_free_i     (rbuf_free),
      .rbuf_free_slot_i(rbuf_free_slot),
      .wr_avail_o      (mem_wr_avail),
      .wr_rsv_i        (mem_wr_rsv),
      .wr_valid_i      (mem_wr_valid),
      .wr_addr_i       (mem_wr_addr),
      .wr_data_i       (mem_wr_data),
      .wr_poison_i     (mem_wr_poison),
      .axi_req_o       (mem_axi_req_o),
      .axi_rsp_i       (mem_axi_rsp_i),
      .err_valid_o     (mem_err_valid),
      .err_o           (mem_err),
      .err_lost_o      (mem_err_lost)
  );

  // ===========================================================================
  // Home pipeline
  // ===========================================================================

  logic      pipe_rsv;
  logic      pipe_cancel;
  logic      pipe_rsv_ok;
  logic      pipe_rsp_valid;
  rsp_flit_t pipe_rsp;

  crw_pipe #(
      .Cfg       (Cfg),
      .pass_req_t(pass_req_t),
      .pass_res_t(pass_res_t),
      .rsp_t     (rsp_flit_t)
  ) u_pipe (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .slice_id_i             (slice_id_i),
      .init_done_i            (init_done),
      .part_cfg_i             (part_cfg_i),
      .iss_valid_i            (iss_valid),
      .iss_i                  (iss),
      .iss_ready_o            (iss_ready),
      .iss_egr_ok_o           (iss_egr_ok),
      .iss_rsp_ok_o           (iss_rsp_ok),
      .busy_valid_o           (busy_valid),
      .busy_set_o             (busy_set),
      .kill_valid_i           (kill_valid),
      .kill_trk_i             (kill_trk),
      .lk_set_o               (lk_set),
      .res_valid_o            (res_valid),
      .res_o                  (res),
      .unlock_valid_o         (unlock_valid),
      .unlock_trk_o           (unlock_trk),
      .tag_lkp_valid_o        (tag_lkp_valid),
      .tag_lkp_addr_o         (tag_lkp_addr),
      .tag_lkp_part_o         (tag_lkp_part),
      .tag_lkp_way_valid_o    (tag_lkp_way_valid),
      .tag_lkp_way_o          (tag_lkp_way),
      .tag_lkp_flush_o        (tag_lkp_flush),
      .tag_p3_hit_i           (tag_p3_hit),
      .tag_p3_hit_way_i       (tag_p3_hit_way),
      .tag_p3_hit_dirty_i     (tag_p3_hit_dirty),
      .tag_p3_hit_locked_i    (tag_p3_hit_locked),
      .tag_p3_ue_i            (tag_p3_ue),
      .tag_p3_ue_dirty_i      (tag_p3_ue_dirty),
      .tag_p4_vic_valid_i     (tag_p4_vic_valid),
      .tag_p4_vic_way_i       (tag_p4_vic_way),
      .tag_p4_vic_line_valid_i(tag_p4_vic_line_valid),
      .tag_p4_vic_dirty_i     (tag_p4_vic_dirty),
      .tag_p4_vic_addr_i      (tag_p4_vic_addr),
      .tag_p4_more_i          (tag_p4_more),
      .tag_upd_valid_o        (tag_upd_valid),
      .tag_upd_o              (tag_upd),
      .sf_p3_hit_i            (sf_p3_hit),
      .sf_p3_state_i          (sf_p3_state),
      .sf_p3_unknown_i        (sf_p3_unknown),
      .sf_p3_ue_i             (sf_p3_ue),
      .sf_p3_full_i           (sf_p3_full),
      .sf_p4_par_other_i      (sf_p4_par_other),
      .sf_p4_par_own_i        (sf_p4_par_own),
      .sf_p4_more_i           (sf_p4_more),
      .sf_lkp_walk_o          (sf_lkp_walk),
      .sf_handoff_o           (sf_handoff),
      .sf_handoff_own_o       (sf_handoff_own),
      .sf_upd_valid_o         (sf_upd_valid),
      .sf_upd_o               (sf_upd),
      .vic_free_i             (vic_free),
      .trk_free_i             (trk_free),
      .hold_set_i             (hold_set),
      .hold_trk_i             (hold_trk),
      .hold_dbid_i            (hold_dbid),
      .trk_line_vic_i         (trk_line_vic),
      .vic_trk_i              (vic_trk),
      .snp_ok_i               (snp_ok),
      .snp_push_o             (snp_push),
      .snp_push_trk_o         (snp_push_trk),
      .snp_push_addr_o        (snp_push_addr),
      .snp_push_req_o         (snp_push_req),
      .dat_acc_valid_o        (dat_acc_valid),
      .dat_acc_o              (dat_acc),
      .dat_rd_valid_i         (dat_rd_valid),
      .dat_rd_i               (dat_rd),
      .dat_corr_req_i         (dat_corr_req),
      .dat_corr_gnt_o         (dat_corr_gnt),
      .dat_corr_done_i        (dat_corr_done),
      .dat_corr_done_trk_i    (dat_corr_done_trk),
      .ibuf_rd_valid_o        (pipe_ibuf_rd_valid),
      .ibuf_rd_idx_o          (ibuf_rd_idx),
      .ibuf_rd_valid_i        (pipe_ibuf_rd_data_valid),
      .ibuf_rd_data_i         (pipe_ibuf_rd_data),
      .ibuf_rd_be_i           (pipe_ibuf_rd_be),
      .ibuf_rd_poison_i       (pipe_ibuf_rd_poison),
      .egr_push_o             (pipe_egr_push),
      .egr_line_o             (pipe_egr_line),
      .egr_free_i             (egr_free),
      .atom_dlv_o             (atom_dlv),
      .atom_dlv_trk_o         (atom_dlv_trk),
      .atom_line_i            (atom_line),
      .fetch_poison_o         (fetch_poison),
      .mem_rd_valid_o         (mem_rd_valid),
      .mem_rd_ready_i         (mem_rd_ready),
      .mem_rd_addr_o          (mem_rd_addr),
      .mem_rd_trk_o           (mem_rd_trk),
      .mem_fill_valid_i       (mem_fill_valid),
      .mem_fill_ready_o       (mem_fill_ready),
      .mem_fill_slot_i        (mem_fill_slot),
      .mem_fill_trk_i         (mem_fill_trk),
      .mem_fill_poison_i      (mem_fill_poison),
      .mem_fill_direct_i      (mem_fill_direct),
      .mem_fill_line_i        (mem_fill_line),
      .rbuf_rd_valid_o        (rbuf_rd_valid),
      .rbuf_rd_slot_o         (rbuf_rd_slot),
      .rbuf_rd_valid_i        (rbuf_rd_data_valid),
      .rbuf_rd_data_i         (rbuf_rd_data),
      .rbuf_rd_poison_i       (rbuf_rd_poison),
      .rbuf_free_o            (rbuf_free),
      .rbuf_free_slot_o       (rbuf_free_slot),
      .mem_wr_avail_i         (mem_wr_avail),
      .mem_wr_rsv_o           (mem_wr_rsv),
      .mem_wr_valid_o         (mem_wr_valid),
      .mem_wr_addr_o          (mem_wr_addr),
      .mem_wr_data_o          (mem_wr_data),
      .mem_wr_poison_o        (mem_wr_poison),
      .rsp_rsv_o              (pipe_rsv),
      .rsp_cancel_o           (pipe_cancel),
      .rsp_rsv_ok_i           (pipe_rsv_ok),
      .rsp_valid_o            (pipe_rsp_valid),
      .rsp_o                  (pipe_rsp)
  );

  // ===========================================================================
  // Link egress
  // ===========================================================================

  logic      link_rsp_valid;
  rsp_flit_t link_rsp;
  logic      link_dat_valid;
  dat_flit_t link_dat;

  crw_slice_egress #(
      .Cfg       (Cfg),
      .rsp_t     (rsp_flit_t),
      .dat_t     (dat_flit_t),
      .pass_req_t(pass_req_t),
      .pass_res_t(pass_res_t)
  ) u_egress (
      .clk            (clk),
      .rst_n          (rst_n),
      .disabled_i     (disabled),
      .pass_valid_i   (iss_valid),
      .pass_i         (iss),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .fill_take_i    (mem_fill_valid && mem_fill_ready),
      .fill_src_i     (fill_src),
      .push_valid_i   (pipe_egr_push),
      .push_claim_i   (mbuf_egr_claim),
      .push_tgt_i     (pipe_egr_line.hdr.tgt),
      .push_one_beat_i(pipe_egr_line.one_beat),
      .dat_room_o     (dat_room),
      .rsp_room_o     (rsp_room),
      .pipe_rsv_i     (pipe_rsv),
      .pipe_cancel_i  (pipe_cancel),
      .pipe_rsv_ok_o  (pipe_rsv_ok),
      .pipe_valid_i   (pipe_rsp_valid),
      .pipe_rsp_i     (pipe_rsp),
      .trk_valid_i    (trk_rsp_valid),
      .trk_rsp_i      (trk_rsp),
      .trk_ready_o    (trk_rsp_ready),
      .egr_valid_i    (egr_valid),
      .egr_beat_i     (egr_beat),
      .egr_ready_o    (egr_ready),
      .rsp_credit_i   (link_i.rsp_credit),
      .dat_credit_i   (link_i.dat_credit),
      .rsp_valid_o    (link_rsp_valid),
      .rsp_o          (link_rsp),
      .dat_valid_o    (link_dat_valid),
      .dat_o          (link_dat)
  );

  always_comb begin
    link_o            = '0;
    link_o.snp_valid  = snp_link_valid;
    link_o.snp        = snp_link;
    link_o.rsp_valid  = link_rsp_valid;
    link_o.rsp        = link_rsp;
    link_o.dat_valid  = link_dat_valid;
    link_o.dat        = link_dat;
    link_o.req_credit = req_credit;
    link_o.rsp_credit = rsp_credit;
    link_o.dat_credit = dat_credit;
    link_o.rej_valid  = rej_valid;
    link_o.rej        = rej;
    link_o.reserve    = reserve;
    link_o.share_held = share_held;
    link_o.init_done  = init_done;
  end

  // ===========================================================================
  // Status to the register block
  // ===========================================================================

  always_comb begin
    sts_o                 = '0;
    sts_o.snp_disable_set = disable_held;
    sts_o.mnt_busy        = mnt_busy;
    sts_o.mnt_done        = mnt_done;
    sts_o.init_done       = init_done;
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  always_comb begin
    err_valid_o = '0;
    for (int lane = 0; lane < NumErrLanes; lane++) begin
      err_evt_o[lane] = '0;
    end
    for (int src = 0; src < NumErrSrc; src++) begin
      err_lost_o[src] = '0;
    end
    err_lost_o[ErrSrcTag]       = tag_err_lost;
    err_lost_o[ErrSrcSf]        = sf_err_lost;
    err_lost_o[ErrSrcDat]       = dat_err_lost;
    err_lost_o[ErrSrcMem]       = mem_err_lost;
    err_valid_o[ErrSrcTag]      = tag_err_valid;
    err_evt_o[ErrSrcTag]        = tag_err;
    err_valid_o[ErrSrcDat]      = dat_err_valid;
    err_evt_o[ErrSrcDat]        = dat_err;
    err_valid_o[ErrSrcMem]      = mem_err_valid;
    err_evt_o[ErrSrcMem]        = mem_err;
    err_valid_o[ErrSrcSf]       = sf_err_valid;
    err_evt_o[ErrSrcSf]         = sf_err;
    err_valid_o[ErrSrcSnp]      = snp_err_valid;
    err_evt_o[ErrSrcSnp]        = snp_err;
    err_valid_o[ErrSrcProt]     = prot_err_valid[0];
    err_evt_o[ErrSrcProt]       = prot_err[0];
    err_valid_o[ErrLaneProtRsp] = prot_err_valid[1];
    err_evt_o[ErrLaneProtRsp]   = prot_err[1];
    err_valid_o[ErrLaneProtDat] = prot_err_valid[2];
    err_evt_o[ErrLaneProtDat]   = prot_err[2];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  logic unused_signals;
  assign unused_signals = ^{mem_rd_slot, live_count, ras_ctl_i, sf_p5_vic_valid};

  a_snoop_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) link_o.snp_valid |-> init_done);
  a_victim_with_eviction :
  assert property (@(posedge clk) disable iff (!rst_n)
                   res_valid && (res.status == PassDone) && res.vic_alloc |-> sf_p5_vic_valid);
  a_rsp_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) link_o.rsp_valid |-> init_done);
  a_credit_after_init :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (link_o.req_credit || link_o.rsp_credit || link_o.dat_credit) |-> init_done);
  /* verilator lint_on SYNCASYNCNET */

endmodule
