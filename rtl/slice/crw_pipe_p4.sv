// =============================================================================
// crw_pipe_p4.sv : Home pipeline P4 decision and outcome
// =============================================================================

module crw_pipe_p4
  import crw_pkg::*;
  import crw_pipe_pkg::*;
#(
    parameter type pass_res_t = crw_pkg::pass_res_t
) (
    input  logic              clk,
    input  logic              rst_n,
    input  part_cfg_t         part_cfg_i             [NumPartsMax],
    // pass in P4
    input  pass_t             p4_i,
    input  logic              owed_i,
    input  logic              rd_slot_ok_i,
    input  logic        [4:0] mem_wr_avail_i,
    // maintenance pass in P3
    input  mnt_pass_e         p3_mnt_i,
    input  pass_phase_e       p3_phase_i,
    input  logic              sf_p3_hit_i,
    input  sf_state_t         sf_p3_state_i,
    input  logic              sf_p3_unknown_i,
    output logic              mnt_p3_own_o,
    output logic              mnt_snp_valid_o,
    output snp_req_t          mnt_snp_o,
    output logic              mnt_sf_upd_valid_o,
    output sf_upd_t           mnt_sf_upd_o,
    // tag, filter and victim trackers in P4
    input  logic              tag_p4_vic_valid_i,
    input  llc_way_t          tag_p4_vic_way_i,
    input  logic              tag_p4_vic_line_valid_i,
    input  logic              tag_p4_vic_dirty_i,
    input  addr_t             tag_p4_vic_addr_i,
    input  logic              tag_p4_more_i,
    input  logic              sf_p4_par_other_i,
    input  logic              sf_p4_par_own_i,
    input  logic              sf_p4_more_i,
    input  logic              vic_free_i,
    input  dbid_t             vic_trk_i,
    input  logic              snp_ok_i,
    // row writes and handoffs
    output logic              tag_upd_valid_o,
    output tag_upd_t          tag_upd_o,
    output logic              sf_upd_valid_o,
    output sf_upd_t           sf_upd_o,
    output logic              sf_handoff_o,
    output logic              sf_handoff_own_o,
    output logic              mem_wr_rsv_o,
    output logic              rsp_cancel_o,
    // outcome to the tracker and snoop engine
    output logic              res_valid_o,
    output pass_res_t         res_o,
    output logic              snp_push_o,
    output dbid_t             snp_push_trk_o,
    output addr_t             snp_push_addr_o,
    output snp_req_t          snp_push_req_o,
    // work of the pass
    output p5_t               p5_o,
    output logic              done_o,
    output logic              read_now_o,
    output logic              atom_keep_o,
    output logic              egr_drop_o,
    output logic              mem_rd_o,
    output logic              vic_rd_o,
    output logic              mnt_rd_o,
    output logic              mnt_rd_mem_o,
    output logic              mnt_rd_vic_addr_o,
    output logic              dw_valid_o,
    output logic              dw_fill_o,
    output logic              dw_alloc_o,
    output logic              dw_wait_vic_o,
    output logic              hdr_write_o,
    output logic              hdr_poison_o
);

  logic         p4_alloc_evict;
  logic         p4_place_alloc;
  logic         p4_coh_abort;
  logic         p4_own_safe;
  logic         p4_mnt;
  logic         wr_ok;

  pass_status_e dec_status;
  logic         dec_upd_valid;
  tag_upd_t     dec_upd;
  logic         dec_slot_a_valid;
  logic         dec_slot_a_write;
  llc_way_t     dec_slot_a_way;
  dat_use_e     dec_slot_a_use;
  logic         dec_mem_wr_rsv;
  logic         dec_mem_wr_now;
  logic         dec_rsp_valid;
  rsp_op_e      dec_rsp_op;
  resp_err_e    dec_rsp_err;
  logic         dec_egr_keep;
  logic         dec_exp_dlv;
  logic         dec_exp_fill;
  logic         dec_exp_wdata;
  logic         dec_lock;
  llc_way_t     dec_lock_way;

  // ===========================================================================
  // Request decision
  // ===========================================================================

  assign wr_ok = (mem_wr_avail_i != '0);

  // A read serves its data in this pass unless it waits for snoop answers
  assign read_now_o = p4_i.kind_read && ((p4_i.phase == PhRead) || p4_i.read_now);
  assign p4_alloc_evict = (part_cfg_i[p4_i.part].alloc == AllocEvict) ||
                          (part_cfg_i[p4_i.part].alloc == AllocBoth);

  always_comb begin
    unique case (p4_i.place)
      PlaceCopy:
      p4_place_alloc = (part_cfg_i[p4_i.part].alloc == AllocFill) ||
                       (part_cfg_i[p4_i.part].alloc == AllocBoth);
      PlaceBackInv: p4_place_alloc = 1'b0;
      default: p4_place_alloc = p4_alloc_evict;
    endcase
  end

  // A pass of its own line that leaves a safe-form entry without a snoop (a WriteBack, an
  // EvictClean, a placement) hands the entry to a victim tracker, and waits for a free one.
  // It does not wait while a victim tracker of its line is live, because that tracker
  // waits for this transaction and then sends the broadcast with its own pass.
  assign p4_own_safe = p4_i.valid && !p4_i.killed && !p4_i.victim && (p4_i.mnt == MntPassNone) &&
                       !p4_i.snp_valid && sf_p4_par_own_i;

  // A new filter entry in a full set needs a victim tracker, and a snoop a queue slot
  assign p4_coh_abort = (p4_i.need_victim && !vic_free_i) || (p4_i.snp_valid && !snp_ok_i) ||
                        (p4_own_safe && !p4_i.line_vic && !vic_free_i);

  crw_pipe_dec u_dec (
      .valid_i(p4_i.valid),
      .killed_i(p4_i.killed),
      .kind_read_i(read_now_o),
      .kind_fetch_i(p4_i.kind_fetch),
      .to_core_i(!p4_i.kind_fetch && (p4_i.op != ReqReadOnce)),
      .kind_place_i(p4_i.kind_place && !p4_mnt),
      .kind_evict_i(p4_i.kind_evict),
      .kind_victim_i(p4_i.kind_victim && !p4_mnt),
      .kind_other_i(p4_i.kind_other),
      .cancel_i(p4_i.cancel),
      .place_alloc_i(p4_place_alloc),
      .place_dirty_i((p4_i.op != ReqEvictClean) || p4_i.victim),
      .keep_hint_i     (p4_i.phase == PhDecide ? p4_i.keep_hint : (p4_i.place != PlaceBackInv) &&
                        (p4_i.op != ReqEvictClean) && (p4_i.op != ReqReadOnce)),
      .evict_ok_i(p4_i.evict_ok),
      .coh_abort_i(p4_coh_abort && !p4_mnt),
      .alloc_i(part_cfg_i[p4_i.part].alloc),
      .poison_sticky_i(owed_i),
      .hit_i(p4_i.hit),
      .hit_way_i(p4_i.hit_way),
      .hit_locked_i(p4_i.hit_locked),
      .ue_dirty_i(p4_i.ue_dirty),
      .vic_valid_i(tag_p4_vic_valid_i),
      .vic_way_i(tag_p4_vic_way_i),
      .vic_line_valid_i(tag_p4_vic_line_valid_i),
      .vic_dirty_i(tag_p4_vic_dirty_i),
      .rd_slot_ok_i(rd_slot_ok_i),
      .wr_ok_i(wr_ok),
      .status_o(dec_status),
      .upd_valid_o(dec_upd_valid),
      .upd_o(dec_upd),
      .slot_a_valid_o(dec_slot_a_valid),
      .slot_a_write_o(dec_slot_a_write),
      .slot_a_way_o(dec_slot_a_way),
      .slot_a_use_o(dec_slot_a_use),
      .mem_rd_o(mem_rd_o),
      .mem_wr_rsv_o(dec_mem_wr_rsv),
      .mem_wr_now_o(dec_mem_wr_now),
      .vic_rd_o(vic_rd_o),
      .dw_valid_o(dw_valid_o),
      .dw_fill_o(dw_fill_o),
      .dw_alloc_o(dw_alloc_o),
      .dw_wait_vic_o(dw_wait_vic_o),
      .rsp_valid_o(dec_rsp_valid),
      .rsp_op_o(dec_rsp_op),
      .rsp_err_o(dec_rsp_err),
      .egr_keep_o(dec_egr_keep),
      .hdr_write_o(hdr_write_o),
      .poison_o(hdr_poison_o),
      .exp_dlv_o(dec_exp_dlv),
      .exp_fill_o(dec_exp_fill),
      .exp_wdata_o(dec_exp_wdata),
      .lock_o(dec_lock),
      .lock_way_o(dec_lock_way)
  );

  // ===========================================================================
  // Maintenance and scrub passes
  // ===========================================================================

  // A victim-pool pass with maintenance work is decided here, and the
  // request decision above then sees no work for it
  logic         mnt_abort;
  logic         mnt_upd_valid;
  tag_upd_t     mnt_upd;
  llc_way_t     mnt_rd_way;
  logic         mnt_mem_wr_now;
  logic         mnt_mem_wr_rsv;
  logic         mnt_more;
  logic         walk_self;
  pass_status_e pass_status;

  crw_mnt_dec u_mnt_dec (
      .p3_kind_i       (p3_mnt_i),
      .p3_phase_i      (p3_phase_i),
      .sf_hit_i        (sf_p3_hit_i),
      .sf_state_i      (sf_p3_state_i),
      .sf_unknown_i    (sf_p3_unknown_i),
      .p3_own_o        (mnt_p3_own_o),
      .snp_valid_o     (mnt_snp_valid_o),
      .snp_o           (mnt_snp_o),
      .sf_upd_valid_o  (mnt_sf_upd_valid_o),
      .sf_upd_o        (mnt_sf_upd_o),
      .valid_i         (p4_i.valid),
      .killed_i        (p4_i.killed),
      .kind_i          (p4_i.mnt),
      .phase_i         (p4_i.phase),
      .cancel_i        (p4_i.cancel),
      .snp_valid_i     (p4_i.snp_valid),
      .hit_i           (p4_i.hit),
      .hit_way_i       (p4_i.hit_way),
      .hit_locked_i    (p4_i.hit_locked),
      .hit_dirty_i     (p4_i.hit_dirty),
      .vic_valid_i     (tag_p4_vic_valid_i),
      .vic_way_i       (tag_p4_vic_way_i),
      .vic_line_valid_i(tag_p4_vic_line_valid_i),
      .vic_dirty_i     (tag_p4_vic_dirty_i),
      .tag_more_i      (tag_p4_more_i),
      .sf_more_i       (sf_p4_more_i),
      .snp_ok_i        (snp_ok_i),
      .wr_ok_i         (wr_ok),
      .own_o           (p4_mnt),
      .abort_o         (mnt_abort),
      .upd_valid_o     (mnt_upd_valid),
      .upd_o           (mnt_upd),
      .rd_o            (mnt_rd_o),
      .rd_way_o        (mnt_rd_way),
      .rd_mem_o        (mnt_rd_mem_o),
      .rd_vic_addr_o   (mnt_rd_vic_addr_o),
      .mem_wr_now_o    (mnt_mem_wr_now),
      .mem_wr_rsv_o    (mnt_mem_wr_rsv),
      .more_o          (mnt_more)
  );

  // ===========================================================================
  // Outcome
  // ===========================================================================

  assign pass_status = (p4_mnt && mnt_abort) ? PassAbort : dec_status;

  assign tag_upd_valid_o = p4_mnt ? mnt_upd_valid : dec_upd_valid;
  assign tag_upd_o = p4_mnt ? mnt_upd : dec_upd;
  assign mem_wr_rsv_o = dec_mem_wr_rsv || mnt_mem_wr_rsv;
  assign rsp_cancel_o = p4_i.valid && p4_i.rsp_rsv && !dec_rsp_valid;
  assign done_o = p4_i.valid && (pass_status == PassDone);
  assign atom_keep_o = done_o && p4_i.atom_dlv;

  // A read that took an egress line and aborts gives it back
  assign egr_drop_o = p4_i.valid && p4_i.egr_kept && !dec_egr_keep && !atom_keep_o;

  // Filter row write and snoop of a completed coherence pass
  assign sf_upd_valid_o = done_o && p4_i.sf_upd_valid;
  assign sf_upd_o = p4_i.sf_upd;

  // A pass that takes no victim for itself hands a safe-form entry of another
  // line to a free victim tracker for its broadcast invalidation. A filter
  // walk pass with none free hands its entry to its own tracker.
  assign walk_self = (p4_i.mnt == MntPassSfWalk) && !vic_free_i;
  assign sf_handoff_own_o = done_o && p4_own_safe && vic_free_i;
  assign sf_handoff_o     = done_o && !p4_i.need_victim && sf_p4_par_other_i &&
                            (vic_free_i || walk_self) && !sf_handoff_own_o;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid_o <= 1'b0;
      res_o       <= '0;
    end else begin
      res_valid_o <= p4_i.valid;
      if (p4_i.valid) begin
        res_o <= '{
            trk: p4_i.trk,
            status: pass_status,
            exp_dlv: dec_exp_dlv || atom_keep_o,
            exp_fill: dec_exp_fill,
            exp_wdata: 1'b0,
            exp_ack:
            done_o
            && (
            p4_i.phase == PhDecide
            ) &&
            p4_i.kind_read
            && (
            p4_i.op != ReqReadOnce
            ),
            lock: dec_lock || mnt_rd_o,
            lock_set: p4_i.set,
            lock_way: mnt_rd_o ? mnt_rd_way : dec_lock_way,
            exp_snp: done_o && p4_i.snp_valid,
            place_wdata: p4_i.kind_evict && dec_exp_wdata,
            comp: done_o && (p4_i.phase == PhDecide) && p4_i.upgrade_now,
            as_read: p4_i.as_read_dec,
            grant: p4_i.grant_dec,
            vic_alloc: (done_o && p4_i.need_victim) || sf_handoff_o || sf_handoff_own_o,
            vic_trk: walk_self ? p4_i.trk : vic_trk_i,
            mnt_more: done_o && mnt_more
        };
      end
    end
  end

  // Snoop of the pass, to the snoop engine in P5
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_push_o <= 1'b0;
    end else begin
      snp_push_o <= done_o && p4_i.snp_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (p4_i.valid) begin
      snp_push_trk_o  <= p4_i.trk;
      snp_push_addr_o <= {p4_i.addr[AddrWidth-1:LineOffWidth], LineOffWidth'(0)};
      snp_push_req_o  <= p4_i.snp;
    end
  end

  // ===========================================================================
  // P5 slot A, memory write and completion
  // ===========================================================================

  line_addr_t slot_a_line;

  // Line of a slot A read, for the data error record
  assign slot_a_line = (mnt_rd_o ? mnt_rd_vic_addr_o : (dec_slot_a_use == DatUseVictim)) ?
                       tag_p4_vic_addr_i[AddrWidth-1:LineOffWidth] :
                       p4_i.addr[AddrWidth-1:LineOffWidth];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p5_o <= '0;
    end else begin
      p5_o <= '{
          slot_a: dec_slot_a_valid || mnt_rd_o,
          write: dec_slot_a_write && !mnt_rd_o,
          set: p4_i.set,
          way: mnt_rd_o ? mnt_rd_way : dec_slot_a_way,
          trk: p4_i.trk,
          use_kind: mnt_rd_o ? DatUseHit : dec_slot_a_use,
          rd_line: slot_a_line,
          mem_wr: dec_mem_wr_now || mnt_mem_wr_now,
          addr: {p4_i.addr[AddrWidth-1:LineOffWidth], LineOffWidth'(0)},
          poison: p4_i.poison,
          rsp: dec_rsp_valid,
          rsp_op: dec_rsp_op,
          rsp_err: dec_rsp_err,
          src: p4_i.src,
          txn: p4_i.txn
      };
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Fields of the pass that P4 does not read
  logic unused_fields;
  assign unused_fields = ^{p4_i.spec, p4_i.as_read, p4_i.grant, p4_i.targets, p4_i.vic_own,
                           p4_i.vic_owner, p4_i.sf_set, p4_i.kind_own, p4_i.fetch_buf,
                           p4_i.sf_ue, tag_p4_vic_addr_i[LineOffWidth-1:0]};

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_result_has_pass :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid_o |-> $past(p4_i.valid));
  a_egr_kept_for_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_i.valid && p4_i.kind_read && !p4_coh_abort |->
                   dec_egr_keep == (p4_i.hit && !p4_i.hit_locked && !p4_i.killed && read_now_o));
  a_egr_kept_for_hit_only :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (dec_egr_keep || atom_keep_o) |-> p4_i.egr_kept);
  a_victim_needs_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) done_o && p4_i.need_victim |-> vic_free_i);
  a_snoop_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) done_o && p4_i.snp_valid |-> snp_ok_i);
  a_mnt_one_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
                   p4_i.valid && p4_mnt |-> !dec_upd_valid && !dec_slot_a_valid &&
                   !dec_mem_wr_rsv && !dec_lock && !dec_rsp_valid);
  a_mnt_victim_pool :
  assert property (@(posedge clk) disable iff (!rst_n) p4_i.valid && p4_mnt |-> p4_i.victim);
  /* verilator lint_on SYNCASYNCNET */

endmodule
