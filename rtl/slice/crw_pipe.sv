// =============================================================================
// crw_pipe.sv : Home pipeline of one slice
// =============================================================================

module crw_pipe
  import crw_pkg::*;
  import crw_pipe_pkg::*;
#(
    parameter cfg_t Cfg        = CrwCfgFull,
    parameter type  pass_req_t = crw_pkg::pass_req_t,
    parameter type  pass_res_t = crw_pkg::pass_res_t,
    parameter type  rsp_t      = crw_pkg::rsp_flit_t
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    input  logic                         init_done_i,
    input  part_cfg_t                    part_cfg_i             [NumPartsMax],
    // tracker
    input  logic                         iss_valid_i,
    input  pass_req_t                    iss_i,
    output logic                         iss_ready_o,
    output logic                         iss_egr_ok_o,
    output logic                         iss_rsp_ok_o,
    output logic      [             1:0] busy_valid_o,
    output llc_set_t                     busy_set_o             [          2],
    input  logic                         kill_valid_i,
    input  dbid_t                        kill_trk_i,
    output llc_set_t                     lk_set_o,
    output logic                         res_valid_o,
    output pass_res_t                    res_o,
    output logic      [             1:0] unlock_valid_o,
    output dbid_t                        unlock_trk_o           [          2],
    // tag unit
    output logic                         tag_lkp_valid_o,
    output addr_t                        tag_lkp_addr_o,
    output part_id_t                     tag_lkp_part_o,
    output logic                         tag_lkp_way_valid_o,
    output llc_way_t                     tag_lkp_way_o,
    output logic                         tag_lkp_flush_o,
    input  logic                         tag_p3_hit_i,
    input  llc_way_t                     tag_p3_hit_way_i,
    input  logic                         tag_p3_hit_dirty_i,
    input  logic                         tag_p3_hit_locked_i,
    input  logic                         tag_p3_ue_i,
    input  logic                         tag_p3_ue_dirty_i,
    input  logic                         tag_p4_vic_valid_i,
    input  llc_way_t                     tag_p4_vic_way_i,
    input  logic                         tag_p4_vic_line_valid_i,
    input  logic                         tag_p4_vic_dirty_i,
    input  addr_t                        tag_p4_vic_addr_i,
    input  logic                         tag_p4_more_i,
    output logic                         tag_upd_valid_o,
    output tag_upd_t                     tag_upd_o,
    // snoop filter
    input  logic                         sf_p3_hit_i,
    input  sf_state_t                    sf_p3_state_i,
    input  logic                         sf_p3_unknown_i,
    input  logic                         sf_p3_ue_i,
    input  logic                         sf_p3_full_i,
    input  logic                         sf_p4_par_other_i,
    input  logic                         sf_p4_par_own_i,
    input  logic                         sf_p4_more_i,
    output logic                         sf_lkp_walk_o,
    output logic                         sf_handoff_o,
    output logic                         sf_handoff_own_o,
    output logic                         sf_upd_valid_o,
    output sf_upd_t                      sf_upd_o,
    // victim trackers and snoop engine
    input  logic                         vic_free_i,
    input  dbid_vec_t                    trk_free_i,
    input  logic                         hold_set_i,
    input  dbid_t                        hold_trk_i,
    input  dbid_t                        hold_dbid_i,
    input  dbid_vec_t                    trk_line_vic_i,
    input  dbid_t                        vic_trk_i,
    input  logic                         snp_ok_i,
    output logic                         snp_push_o,
    output dbid_t                        snp_push_trk_o,
    output addr_t                        snp_push_addr_o,
    output snp_req_t                     snp_push_req_o,
    // data array
    output logic                         dat_acc_valid_o,
    output dat_acc_t                     dat_acc_o,
    input  logic                         dat_rd_valid_i,
    input  dat_rd_t                      dat_rd_i,
    input  logic                         dat_corr_req_i,
    output logic                         dat_corr_gnt_o,
    input  logic                         dat_corr_done_i,
    input  dbid_t                        dat_corr_done_trk_i,
    output logic                         ibuf_rd_valid_o,
    output dbid_t                        ibuf_rd_idx_o,
    input  logic                         ibuf_rd_valid_i,
    input  line_t                        ibuf_rd_data_i,
    input  line_be_t                     ibuf_rd_be_i,
    input  logic                         ibuf_rd_poison_i,
    output logic                         egr_push_o,
    output egr_line_t                    egr_line_o,
    input  logic      [             3:0] egr_free_i,
    // one-beat CompData of an atomic
    output logic                         atom_dlv_o,
    output dbid_t                        atom_dlv_trk_o,
    input  egr_line_t                    atom_line_i,
    // poison owed to a merge's old line read from the ingress line in P5
    output logic                         fetch_poison_o,
    // memory master
    output logic                         mem_rd_valid_o,
    input  logic                         mem_rd_ready_i,
    output addr_t                        mem_rd_addr_o,
    output dbid_t                        mem_rd_trk_o,
    input  logic                         mem_fill_valid_i,
    output logic                         mem_fill_ready_o,
    input  logic      [             4:0] mem_fill_slot_i,
    input  dbid_t                        mem_fill_trk_i,
    input  logic                         mem_fill_poison_i,
    input  logic                         mem_fill_direct_i,
    input  line_t                        mem_fill_line_i,
    output logic                         rbuf_rd_valid_o,
    output logic      [             4:0] rbuf_rd_slot_o,
    input  logic                         rbuf_rd_valid_i,
    input  line_t                        rbuf_rd_data_i,
    input  logic      [             1:0] rbuf_rd_poison_i,
    output logic                         rbuf_free_o,
    output logic      [             4:0] rbuf_free_slot_o,
    input  logic      [             4:0] mem_wr_avail_i,
    output logic                         mem_wr_rsv_o,
    output logic                         mem_wr_valid_o,
    output addr_t                        mem_wr_addr_o,
    output line_t                        mem_wr_data_o,
    output logic                         mem_wr_poison_o,
    // completions sent by the pipe
    output logic                         rsp_rsv_o,
    output logic                         rsp_cancel_o,
    input  logic                         rsp_rsv_ok_i,
    output logic                         rsp_valid_o,
    output rsp_t                         rsp_o
);

  localparam int unsigned SetWidth = $clog2(Cfg.LlcSets);
  localparam int unsigned SfSetWidth = $clog2(Cfg.SfSets);

  if (Cfg.SfSets < Cfg.LlcSets) begin : g_sf_set_check
    $error("crw_pipe: the filter set must hold every LLC set bit");
  end
  localparam int unsigned NumStages = 5;

  // ===========================================================================
  // Phase
  // ===========================================================================

  // Passes issue in even cycles counted from reset, and the tag and data units follow that parity
  logic phase_odd_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_odd_q <= 1'b0;
    end else begin
      phase_odd_q <= !phase_odd_q;
    end
  end

  // ===========================================================================
  // P0 issue
  // ===========================================================================

  pass_t      stage_q        [1:NumStages-1];
  llc_set_t   iss_set;
  sf_set_t    iss_sf_set;
  req_op_e    iss_op;
  pass_kind_t iss_kind;
  place_e     iss_place_kind;
  logic       egr_ok_pass;
  logic       egr_ok_fill;
  logic       egr_take_pass;
  logic       fill_egr_rsv;

  assign iss_set    = llc_set_t'(iss_i.req.addr[LineOffWidth+:SetWidth]);
  assign iss_sf_set = sf_set_t'(iss_i.req.addr[LineOffWidth+:SfSetWidth]);
  assign iss_op     = iss_i.req.op;
  assign iss_kind   = pass_kind_of(iss_i);

  always_comb begin
    if (iss_i.victim || home_write_op(iss_i.req)) begin
      iss_place_kind = PlaceBackInv;
    end else if ((iss_op == ReqReadShared) && (iss_i.grant != StE)) begin
      // A ReadShared granted E took its data by invalidation, so it is placed as an eviction
      iss_place_kind = PlaceCopy;
    end else begin
      iss_place_kind = PlaceEvict;
    end
  end

  // The tracker offers a pass only when it fits what is published here, so
  // every offer is taken. Nothing here depends on the offer, which keeps the
  // tracker's select out of a loop through the pipe.
  assign iss_ready_o = init_done_i && !phase_odd_q;
  assign iss_egr_ok_o = egr_ok_pass;
  assign iss_rsp_ok_o = rsp_rsv_ok_i;

  assign tag_lkp_valid_o = iss_valid_i;
  assign tag_lkp_addr_o = iss_i.req.addr;
  assign tag_lkp_part_o = iss_i.req.part;
  assign rsp_rsv_o = iss_valid_i && iss_kind.rsp;

  // Set/way and scrub passes name their way, the flush walks name a set
  assign tag_lkp_way_valid_o = iss_i.mnt inside {MntPassWayClean, MntPassWayInv,
                                                 MntPassWayCleanInv, MntPassScrub};
  assign tag_lkp_way_o = iss_i.mnt_way;
  assign tag_lkp_flush_o = (iss_i.mnt == MntPassLlcWalk);
  assign sf_lkp_walk_o = (iss_i.mnt == MntPassSfWalk);

  // ===========================================================================
  // P1 to P4 stages
  // ===========================================================================

  logic     kill_hit;
  logic     egr_drop_pass;
  logic     coh_read_now;
  logic     coh_upgrade_now;
  logic     coh_as_read;
  moesi_e   coh_grant;
  logic     coh_snp_valid;
  snp_req_t coh_snp;
  logic     coh_upd_valid;
  sf_upd_t  coh_upd;
  logic     coh_need_victim;
  logic     coh_keep_hint;
  logic     coh_evict_ok;
  logic     p3_alloc_fill;
  logic     mnt_p3_own;
  logic     mnt_snp_valid;
  snp_req_t mnt_snp;
  logic     mnt_sf_upd_valid;
  sf_upd_t  mnt_sf_upd;

  assign kill_hit = kill_valid_i && stage_q[1].valid && stage_q[1].spec &&
                    (stage_q[1].trk == kill_trk_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 1; stage < NumStages; stage++) begin
        stage_q[stage] <= '0;
      end
    end else begin
      stage_q[1] <= '{
          valid: iss_valid_i,
          trk: iss_i.trk,
          op: iss_op,
          src: iss_i.req.src,
          txn: iss_i.req.txn,
          addr: iss_i.req.addr,
          set: iss_set,
          sf_set: iss_sf_set,
          part: iss_i.req.part,
          spec: iss_i.spec,
          killed: 1'b0,
          phase: iss_i.phase,
          victim: iss_i.victim,
          as_read: iss_i.as_read,
          grant: iss_i.grant,
          poison: iss_i.poison,
          targets: iss_i.targets,
          vic_own: iss_i.vic_own,
          vic_owner: iss_i.vic_owner,
          kind_read: iss_kind.read,
          kind_place: iss_kind.place,
          kind_evict: iss_kind.evict,
          kind_victim: iss_kind.victim,
          kind_other: iss_kind.other,
          kind_own: iss_kind.own,
          kind_fetch: iss_kind.fetch,
          fetch_buf: iss_kind.fetch_buf,
          atom_dlv: iss_kind.atom_dlv,
          place: iss_place_kind,
          cancel: iss_i.wdata_cancel,
          rsp_rsv: iss_kind.rsp,
          hit: 1'b0,
          hit_way: '0,
          hit_locked: 1'b0,
          ue_dirty: 1'b0,
          egr_kept: 1'b0,
          read_now: 1'b0,
          upgrade_now: 1'b0,
          as_read_dec: 1'b0,
          grant_dec: StI,
          snp_valid: 1'b0,
          snp: '0,
          sf_upd_valid: 1'b0,
          sf_upd: '0,
          need_victim: 1'b0,
          keep_hint: 1'b1,
          evict_ok: 1'b0,
          sf_ue: 1'b0,
          mnt: iss_i.mnt,
          hit_dirty: 1'b0,
          line_vic: 1'b0
      };

      // P1: line CAM result of a speculative pass
      stage_q[2] <= stage_q[1];
      stage_q[2].killed <= stage_q[1].killed || kill_hit;

      stage_q[3] <= stage_q[2];

      // P3: tag compare and coherence decision
      stage_q[4] <= stage_q[3];
      stage_q[4].hit <= tag_p3_hit_i;
      stage_q[4].hit_way <= tag_p3_hit_way_i;
      stage_q[4].hit_locked <= tag_p3_hit_locked_i;
      stage_q[4].hit_dirty <= tag_p3_hit_dirty_i;
      stage_q[4].ue_dirty <= tag_p3_ue_i && tag_p3_ue_dirty_i;
      stage_q[4].egr_kept <= (stage_q[3].kind_read && !egr_drop_pass) || stage_q[3].atom_dlv;
      stage_q[4].read_now <= coh_read_now;
      stage_q[4].upgrade_now <= coh_upgrade_now;
      stage_q[4].as_read_dec <= coh_as_read;
      stage_q[4].grant_dec <= coh_grant;
      stage_q[4].snp_valid <= mnt_p3_own ? mnt_snp_valid : coh_snp_valid;
      stage_q[4].snp <= mnt_p3_own ? mnt_snp : coh_snp;
      stage_q[4].sf_upd_valid <= mnt_p3_own ? mnt_sf_upd_valid : coh_upd_valid;
      stage_q[4].sf_upd <= mnt_p3_own ? mnt_sf_upd : coh_upd;
      stage_q[4].need_victim <= coh_need_victim && !mnt_p3_own;
      stage_q[4].keep_hint <= coh_keep_hint;
      stage_q[4].evict_ok <= coh_evict_ok;
      stage_q[4].sf_ue <= sf_p3_ue_i;
      stage_q[4].line_vic <= trk_line_vic_i[stage_q[3].trk];
    end
  end

  assign lk_set_o = stage_q[3].set;

  always_comb begin
    busy_valid_o[0] = stage_q[1].valid || stage_q[2].valid;
    busy_set_o[0]   = stage_q[1].valid ? stage_q[1].set : stage_q[2].set;
    busy_valid_o[1] = stage_q[3].valid || stage_q[4].valid;
    busy_set_o[1]   = stage_q[3].valid ? stage_q[3].set : stage_q[4].set;
  end

  // WriteBack data for slot A and the memory write, read in P3 for P5
  logic  pass_ibuf_rd;
  logic  dwq_ibuf_rd;
  dbid_t dwq_ibuf_idx;

  assign pass_ibuf_rd = stage_q[3].valid && !stage_q[3].killed &&
                        ((stage_q[3].kind_place && !stage_q[3].cancel) || stage_q[3].fetch_buf);

  // ===========================================================================
  // P3 coherence decision
  // ===========================================================================


  assign p3_alloc_fill = (part_cfg_i[stage_q[3].part].alloc == AllocFill) ||
                         (part_cfg_i[stage_q[3].part].alloc == AllocBoth);

  logic     base_read_now;
  logic     base_snp_valid;
  snp_req_t base_snp;
  logic     base_upd_valid;
  sf_upd_t  base_upd;
  moesi_e   base_grant;
  logic     io_sel;
  logic     io_read_now;
  logic     io_snp_valid;
  snp_req_t io_snp;
  logic     io_upd_valid;
  sf_upd_t  io_upd;

  crw_pipe_coh u_coh (
      .decide_i     (stage_q[3].phase == PhDecide),
      .op_i         (stage_q[3].op),
      .src_i        (stage_q[3].src),
      .txn_i        (stage_q[3].txn),
      .alloc_fill_i (p3_alloc_fill),
      .victim_i     (stage_q[3].victim),
      .vic_targets_i(stage_q[3].targets),
      .vic_own_i    (stage_q[3].vic_own),
      .vic_owner_i  (stage_q[3].vic_owner),
      .sf_hit_i     (sf_p3_hit_i),
      .sf_state_i   (sf_p3_state_i),
      .sf_unknown_i (sf_p3_unknown_i),
      .sf_full_i    (sf_p3_full_i),
      .read_now_o   (base_read_now),
      .upgrade_now_o(coh_upgrade_now),
      .as_read_o    (coh_as_read),
      .grant_o      (base_grant),
      .snp_valid_o  (base_snp_valid),
      .snp_o        (base_snp),
      .upd_valid_o  (base_upd_valid),
      .upd_o        (base_upd),
      .need_victim_o(coh_need_victim),
      .keep_hint_o  (coh_keep_hint),
      .evict_ok_o   (coh_evict_ok)
  );

  crw_pipe_coh_io u_coh_io (
      .decide_i    ((stage_q[3].phase == PhDecide) && !stage_q[3].victim),
      .op_i        (stage_q[3].op),
      .atom_ok_i   (stage_q[3].kind_own),
      .src_i       (stage_q[3].src),
      .txn_i       (stage_q[3].txn),
      .sf_hit_i    (sf_p3_hit_i),
      .sf_state_i  (sf_p3_state_i),
      .sf_unknown_i(sf_p3_unknown_i),
      .sel_o       (io_sel),
      .read_now_o  (io_read_now),
      .snp_valid_o (io_snp_valid),
      .snp_o       (io_snp),
      .upd_valid_o (io_upd_valid),
      .upd_o       (io_upd)
  );

  // I/O requests and atomics are granted I, and the base decision is idle for them
  assign coh_read_now    = io_sel ? io_read_now : base_read_now;
  assign coh_grant       = io_sel ? StI : base_grant;
  assign coh_snp_valid   = io_sel ? io_snp_valid : base_snp_valid;
  assign coh_snp         = io_sel ? io_snp : base_snp;
  assign coh_upd_valid   = io_sel ? io_upd_valid : base_upd_valid;
  assign coh_upd         = io_sel ? io_upd : base_upd;

  assign ibuf_rd_valid_o = pass_ibuf_rd || dwq_ibuf_rd;
  assign ibuf_rd_idx_o   = pass_ibuf_rd ? stage_q[3].trk : dwq_ibuf_idx;

  // ===========================================================================
  // P4 decision and outcome
  // ===========================================================================

  pass_t p4;
  p5_t   p5;
  logic  owed;
  logic  p4_read_now;
  logic  p4_done;
  logic  atom_keep;
  logic  egr_drop_abort;
  logic  rd_slot_ok;
  logic  dec_mem_rd;
  logic  dec_vic_rd;
  logic  dec_dw_valid;
  logic  dec_dw_fill;
  logic  dec_dw_alloc;
  logic  dec_dw_wait_vic;
  logic  dec_hdr_write;
  logic  dec_poison;
  logic  mnt_rd;
  logic  mnt_rd_mem;
  logic  mnt_rd_vic_addr;

  assign p4 = stage_q[4];

  crw_pipe_p4 #(
      .pass_res_t(pass_res_t)
  ) u_p4 (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .part_cfg_i             (part_cfg_i),
      .p4_i                   (p4),
      .owed_i                 (owed),
      .rd_slot_ok_i           (rd_slot_ok),
      .mem_wr_avail_i         (mem_wr_avail_i),
      .p3_mnt_i               (stage_q[3].mnt),
      .p3_phase_i             (stage_q[3].phase),
      .sf_p3_hit_i            (sf_p3_hit_i),
      .sf_p3_state_i          (sf_p3_state_i),
      .sf_p3_unknown_i        (sf_p3_unknown_i),
      .mnt_p3_own_o           (mnt_p3_own),
      .mnt_snp_valid_o        (mnt_snp_valid),
      .mnt_snp_o              (mnt_snp),
      .mnt_sf_upd_valid_o     (mnt_sf_upd_valid),
      .mnt_sf_upd_o           (mnt_sf_upd),
      .tag_p4_vic_valid_i     (tag_p4_vic_valid_i),
      .tag_p4_vic_way_i       (tag_p4_vic_way_i),
      .tag_p4_vic_line_valid_i(tag_p4_vic_line_valid_i),
      .tag_p4_vic_dirty_i     (tag_p4_vic_dirty_i),
      .tag_p4_vic_addr_i      (tag_p4_vic_addr_i),
      .tag_p4_more_i          (tag_p4_more_i),
      .sf_p4_par_other_i      (sf_p4_par_other_i),
      .sf_p4_par_own_i        (sf_p4_par_own_i),
      .sf_p4_more_i           (sf_p4_more_i),
      .vic_free_i             (vic_free_i),
      .vic_trk_i              (vic_trk_i),
      .snp_ok_i               (snp_ok_i),
      .tag_upd_valid_o        (tag_upd_valid_o),
      .tag_upd_o              (tag_upd_o),
      .sf_upd_valid_o         (sf_upd_valid_o),
      .sf_upd_o               (sf_upd_o),
      .sf_handoff_o           (sf_handoff_o),
      .sf_handoff_own_o       (sf_handoff_own_o),
      .mem_wr_rsv_o           (mem_wr_rsv_o),
      .rsp_cancel_o           (rsp_cancel_o),
      .res_valid_o            (res_valid_o),
      .res_o                  (res_o),
      .snp_push_o             (snp_push_o),
      .snp_push_trk_o         (snp_push_trk_o),
      .snp_push_addr_o        (snp_push_addr_o),
      .snp_push_req_o         (snp_push_req_o),
      .p5_o                   (p5),
      .done_o                 (p4_done),
      .read_now_o             (p4_read_now),
      .atom_keep_o            (atom_keep),
      .egr_drop_o             (egr_drop_abort),
      .mem_rd_o               (dec_mem_rd),
      .vic_rd_o               (dec_vic_rd),
      .mnt_rd_o               (mnt_rd),
      .mnt_rd_mem_o           (mnt_rd_mem),
      .mnt_rd_vic_addr_o      (mnt_rd_vic_addr),
      .dw_valid_o             (dec_dw_valid),
      .dw_fill_o              (dec_dw_fill),
      .dw_alloc_o             (dec_dw_alloc),
      .dw_wait_vic_o          (dec_dw_wait_vic),
      .hdr_write_o            (dec_hdr_write),
      .hdr_poison_o           (dec_poison)
  );

  // ===========================================================================
  // Memory reads
  // ===========================================================================

  crw_pipe_mrd #(
      .Cfg(Cfg)
  ) u_mrd (
      .clk           (clk),
      .rst_n         (rst_n),
      .rd_i          (dec_mem_rd),
      .rd_addr_i     (p4.addr),
      .rd_trk_i      (p4.trk),
      .slot_ok_o     (rd_slot_ok),
      .mem_rd_valid_o(mem_rd_valid_o),
      .mem_rd_ready_i(mem_rd_ready_i),
      .mem_rd_addr_o (mem_rd_addr_o),
      .mem_rd_trk_o  (mem_rd_trk_o),
      .rbuf_free_i   (rbuf_free_o)
  );

  // ===========================================================================
  // P5 slot A and completion
  // ===========================================================================

  logic     dwq_acc_valid;
  dat_acc_t dwq_acc;

  always_comb begin
    dat_acc_valid_o = dwq_acc_valid;
    dat_acc_o       = dwq_acc;
    if (p5.slot_a) begin
      dat_acc_valid_o = 1'b1;
      dat_acc_o = '{
          write: p5.write,
          set: p5.set,
          way: p5.way,
          trk: p5.trk,
          use_kind: p5.use_kind,
          line: p5.rd_line,
          poison: ibuf_rd_poison_i || p5.poison,
          data: ibuf_rd_data_i
      };
    end
  end

  always_comb begin
    rsp_valid_o = p5.rsp;
    rsp_o       = '0;
    rsp_o.op    = p5.rsp_op;
    rsp_o.src   = slice_node(slice_id_i);
    rsp_o.tgt   = p5.src;
    rsp_o.txn   = p5.txn;
    rsp_o.dbid  = p5.trk;
    rsp_o.state = StI;
    rsp_o.pool  = PoolWb;
    rsp_o.err   = p5.rsp_err;
  end

  // ===========================================================================
  // Delivery header table
  // ===========================================================================

  node_id_t hit_tgt;
  txn_id_t  hit_txn;
  logic     hit_poison;
  moesi_e   hit_state;
  dbid_t    hit_dbid;
  dbid_t    fill_hdr_trk;
  node_id_t fill_tgt;
  txn_id_t  fill_txn;
  logic     fill_poison;
  moesi_e   fill_state;
  dbid_t    fill_dbid;

  crw_pipe_hdr #(
      .Cfg(Cfg)
  ) u_hdr (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid_i(dec_hdr_write),
      .wr_trk_i(p4.trk),
      .wr_tgt_i(p4.src),
      .wr_txn_i(p4.txn),
      .wr_poison_i(dec_poison || p4.poison || p4.sf_ue),
      .wr_state_i((p4.phase == PhRead) ? p4.grant : p4.grant_dec),
      .hold_set_i(hold_set_i),
      .hold_trk_i(hold_trk_i),
      .hold_dbid_i(hold_dbid_i),
      .owed_trk_i(p4.trk),
      .owed_o(owed),
      .owed_set_i   (p4.valid && (p4.kind_read || (p4.kind_own && (p4.op != ReqWriteUniqueFull))) &&
                     (p4.ue_dirty || p4.sf_ue) && !(p4_done && p4_read_now)),
      .owed_clear_i((p4.kind_read && p4_done && p4_read_now) || (p4.fetch_buf && p4_done)),
      .release_i(trk_free_i),
      .hit_trk_i(dat_rd_i.trk),
      .hit_tgt_o(hit_tgt),
      .hit_txn_o(hit_txn),
      .hit_poison_o(hit_poison),
      .hit_state_o(hit_state),
      .hit_dbid_o(hit_dbid),
      .fill_trk_i(fill_hdr_trk),
      .fill_tgt_o(fill_tgt),
      .fill_txn_o(fill_txn),
      .fill_poison_o(fill_poison),
      .fill_state_o(fill_state),
      .fill_dbid_o(fill_dbid)
  );

  // A merge whose old line a snoop collected reads it from the ingress line, and the
  // poison that its filter pass left owed is applied there
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_poison_o <= 1'b0;
    end else begin
      fetch_poison_o <= p4_done && p4.fetch_buf && owed;
    end
  end

  // ===========================================================================
  // Deferred writes and slot B
  // ===========================================================================

  logic      fill_push;
  egr_line_t fill_line;

  crw_pipe_dwq #(
      .Cfg(Cfg)
  ) u_dwq (
      .clk             (clk),
      .rst_n           (rst_n),
      .phase_odd_i     (phase_odd_q),
      .slice_id_i      (slice_id_i),
      .dw_valid_i      (dec_dw_valid),
      .dw_trk_i        (p4.trk),
      .dw_fill_i       (dec_dw_fill),
      .dw_alloc_i      (dec_dw_alloc),
      .dw_wait_vic_i   (dec_dw_wait_vic),
      .dw_poison_i     (p4.poison),
      .dw_set_i        (p4.set),
      .dw_way_i        (tag_p4_vic_way_i),
      .rd_valid_i      (dat_rd_valid_i),
      .rd_i            (dat_rd_i),
      .corr_req_i      (dat_corr_req_i),
      .corr_gnt_o      (dat_corr_gnt_o),
      .corr_done_i     (dat_corr_done_i),
      .corr_done_trk_i (dat_corr_done_trk_i),
      .fill_valid_i    (mem_fill_valid_i),
      .fill_ready_o    (mem_fill_ready_o),
      .fill_slot_i     (mem_fill_slot_i),
      .fill_trk_i      (mem_fill_trk_i),
      .fill_poison_i   (mem_fill_poison_i),
      .fill_direct_i   (mem_fill_direct_i),
      .fill_line_i     (mem_fill_line_i),
      .rbuf_rd_valid_o (rbuf_rd_valid_o),
      .rbuf_rd_slot_o  (rbuf_rd_slot_o),
      .rbuf_rd_valid_i (rbuf_rd_valid_i),
      .rbuf_rd_data_i  (rbuf_rd_data_i),
      .rbuf_rd_poison_i(rbuf_rd_poison_i),
      .rbuf_free_o     (rbuf_free_o),
      .rbuf_free_slot_o(rbuf_free_slot_o),
      .egr_ok_i        (egr_ok_fill),
      .egr_rsv_o       (fill_egr_rsv),
      .hdr_trk_o       (fill_hdr_trk),
      .hdr_tgt_i       (fill_tgt),
      .hdr_txn_i       (fill_txn),
      .hdr_poison_i    (fill_poison),
      .hdr_state_i     (fill_state),
      .hdr_dbid_i      (fill_dbid),
      .egr_push_o      (fill_push),
      .egr_line_o      (fill_line),
      .ibuf_rd_valid_o (dwq_ibuf_rd),
      .ibuf_rd_idx_o   (dwq_ibuf_idx),
      .ibuf_rd_valid_i (ibuf_rd_valid_i),
      .ibuf_rd_data_i  (ibuf_rd_data_i),
      .ibuf_rd_poison_i(ibuf_rd_poison_i),
      .acc_valid_o     (dwq_acc_valid),
      .acc_o           (dwq_acc),
      .unlock_valid_o  (unlock_valid_o),
      .unlock_trk_o    (unlock_trk_o)
  );

  // ===========================================================================
  // P8 delivery, victim write-back and egress room
  // ===========================================================================

  // A read keeps its line only when P3 shows an unlocked hit that it serves
  // now, the one case that delivers in P8. A pass that then aborts in P4
  // gives the line back.
  assign egr_take_pass = iss_valid_i && iss_kind.egr;
  assign egr_drop_pass = stage_q[3].valid && stage_q[3].kind_read &&
                         !(tag_p3_hit_i && !tag_p3_hit_locked_i && !stage_q[3].killed &&
                           ((stage_q[3].phase == PhRead) || coh_read_now));

  crw_pipe_dlv #(
      .Cfg(Cfg)
  ) u_dlv (
      .clk              (clk),
      .rst_n            (rst_n),
      .slice_id_i       (slice_id_i),
      .phase_odd_i      (phase_odd_q),
      .rd_valid_i       (dat_rd_valid_i),
      .rd_i             (dat_rd_i),
      .hit_tgt_i        (hit_tgt),
      .hit_txn_i        (hit_txn),
      .hit_poison_i     (hit_poison),
      .hit_state_i      (hit_state),
      .hit_dbid_i       (hit_dbid),
      .fill_push_i      (fill_push),
      .fill_line_i      (fill_line),
      .atom_keep_i      (atom_keep),
      .atom_trk_i       (p4.trk),
      .atom_line_i      (atom_line_i),
      .atom_dlv_o       (atom_dlv_o),
      .atom_dlv_trk_o   (atom_dlv_trk_o),
      .vic_rd_i         (dec_vic_rd),
      .mnt_rd_i         (mnt_rd),
      .mnt_rd_mem_i     (mnt_rd_mem),
      .mnt_rd_vic_addr_i(mnt_rd_vic_addr),
      .vic_addr_i       (tag_p4_vic_addr_i),
      .pass_addr_i      (p4.addr),
      .wb_valid_i       (p5.mem_wr),
      .wb_addr_i        (p5.addr),
      .wb_poison_i      (p5.poison),
      .ibuf_data_i      (ibuf_rd_data_i),
      .ibuf_poison_i    (ibuf_rd_poison_i),
      .egr_take_i       (egr_take_pass),
      .egr_fill_rsv_i   (fill_egr_rsv),
      .egr_drop_pass_i  (egr_drop_pass),
      .egr_drop_abort_i (egr_drop_abort),
      .egr_free_i       (egr_free_i),
      .mem_fill_valid_i (mem_fill_valid_i),
      .egr_ok_pass_o    (egr_ok_pass),
      .egr_ok_fill_o    (egr_ok_fill),
      .egr_push_o       (egr_push_o),
      .egr_line_o       (egr_line_o),
      .mem_wr_valid_o   (mem_wr_valid_o),
      .mem_wr_addr_o    (mem_wr_addr_o),
      .mem_wr_data_o    (mem_wr_data_o),
      .mem_wr_poison_o  (mem_wr_poison_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The byte enables of full-line writes are not needed yet
  logic unused_inputs;
  assign unused_inputs = ^{ibuf_rd_be_i, iss_i.replay};

  // Set interlock of the tracker's offer against the passes that have not yet
  // written their rows. The filter set holds every LLC set bit in every build,
  // so its compare never blocks a pass that the LLC compare lets through.
  logic busy_hit;

  always_comb begin
    busy_hit = 1'b0;
    for (int stage = 1; stage < NumStages; stage++) begin
      busy_hit |= stage_q[stage].valid && ((stage_q[stage].set == iss_set) ||
                                           (stage_q[stage].sf_set == iss_sf_set));
    end
  end

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */

  a_issue_fits :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_i |-> iss_ready_o && pass_fits(
      iss_i, egr_ok_pass, rsp_rsv_ok_i
  ));
  a_issue_even :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_i |-> !phase_odd_q);
  a_issue_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_i |=> !iss_valid_i);
  a_issue_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_i |-> init_done_i);
  a_p2_p4_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_q[2].valid && stage_q[4].valid |-> stage_q[2].set != stage_q[4].set);
  a_p1_p3_sets :
  assert property (@(posedge clk) disable iff (!rst_n)
                   stage_q[1].valid && stage_q[3].valid |-> stage_q[1].set != stage_q[3].set);
  a_issue_sets :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_i |-> !busy_hit);
  a_pass_result :
  assert property (@(posedge clk) disable iff (!rst_n)
                   iss_valid_i |-> ##5 res_valid_o && (res_o.trk == $past(
      iss_i.trk, 5
  )));
  a_kill_spec_pass :
  assert property (@(posedge clk) disable iff (!rst_n) kill_valid_i |-> kill_hit);
  a_slot_a_odd :
  assert property (@(posedge clk) disable iff (!rst_n) p5.slot_a |-> phase_odd_q);
  a_slot_a_alone :
  assert property (@(posedge clk) disable iff (!rst_n) p5.slot_a |-> !dwq_acc_valid && !dat_corr_gnt_o);
  a_read_even :
  assert property (@(posedge clk) disable iff (!rst_n) dat_rd_valid_i |-> !phase_odd_q);
  a_place_has_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   iss_valid_i && iss_kind.place |-> iss_i.wdata_valid || iss_i.wdata_cancel);
  a_pass_ibuf_data :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (p5.mem_wr || (p5.slot_a && p5.write)) |-> ibuf_rd_valid_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
