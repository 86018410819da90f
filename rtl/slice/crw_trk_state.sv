// =============================================================================
// crw_trk_state.sv : Tracker entries of every pool
// =============================================================================

module crw_trk_state
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  type         req_t      = crw_pkg::req_flit_t,
    parameter  type         pass_res_t = crw_pkg::pass_res_t,
    localparam int unsigned NumTrk     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumVic     = Cfg.TrkVic,
    localparam int unsigned SetW       = $clog2(Cfg.LlcSets)
) (
    input  logic                     clk,
    input  logic                     rst_n,
    input  core_vec_t                disabled_i,
    input  logic        [NumTrk-1:0] alloc_i,
    input  req_t                     alloc_req_i,
    output logic                     reuse_o,
    input  logic        [NumTrk-1:0] vic_alloc_i,
    input  logic        [NumTrk-1:0] mnt_alloc_i,
    input  line_addr_t               vic_line_i       [NumVic],
    input  logic        [NumTrk-1:0] resume_i,
    input  logic        [NumTrk-1:0] self_i,
    input  logic                     link_spec_i,
    input  logic                     link_match_i,
    input  logic                     link_wait_i,
    input  logic                     link_iss_i,
    input  logic        [NumTrk-1:0] link_tail_i,
    input  logic        [NumTrk-1:0] link_target_i,
    input  dbid_t                    link_idx_i,
    input  logic        [NumTrk-1:0] wake_i,
    input  logic        [NumTrk-1:0] move_i,
    input  logic        [NumTrk-1:0] blocked_i,
    input  logic        [NumTrk-1:0] vic_hold_i,
    input  logic        [NumTrk-1:0] vic_wait_i,
    input  logic        [NumTrk-1:0] park_i,
    input  logic        [NumTrk-1:0] end_hold_i,
    input  logic        [NumTrk-1:0] iss_i,
    input  logic        [NumTrk-1:0] res_i,
    input  pass_res_t                res_fields_i,
    input  logic                     res_fwd_i,
    output logic        [NumTrk-1:0] hold_want_o,
    input  logic                     mbuf_free_i,
    input  logic        [NumTrk-1:0] dbid_i,
    input  logic        [NumTrk-1:0] comp_i,
    input  logic        [NumTrk-1:0] wdata_i,
    input  logic                     wdata_cancel_i,
    input  logic        [NumTrk-1:0] mbuf_done_i,
    input  logic        [NumTrk-1:0] snp_done_i,
    input  logic                     snp_done_fwded_i,
    input  logic                     snp_done_data_i,
    input  logic                     snp_done_poison_i,
    input  logic        [NumTrk-1:0] dlv_i,
    input  logic        [NumTrk-1:0] unlock_i,
    input  logic                     ack_valid_i,
    input  node_id_t                 ack_src_i,
    input  txn_id_t                  ack_txn_i,
    input  logic        [NumTrk-1:0] ack_sel_i,
    output line_addr_t               line_o           [NumTrk],
    output req_op_e                  op_o             [NumTrk],
    output node_id_t                 src_o            [NumTrk],
    output txn_id_t                  txn_o            [NumTrk],
    output logic        [NumTrk-1:0] merge_o,
    output pass_phase_e              phase_o          [NumTrk],
    output moesi_e                   grant_o          [NumTrk],
    output logic        [NumTrk-1:0] replay_o,
    output logic        [NumTrk-1:0] wdata_o,
    output logic        [NumTrk-1:0] cancel_o,
    output logic        [NumTrk-1:0] as_read_o,
    output logic        [NumTrk-1:0] poison_o,
    output logic        [NumTrk-1:0] gone_o,
    output logic        [NumTrk-1:0] passed_o,
    output logic        [NumTrk-1:0] dbid_sent_o,
    output logic        [NumTrk-1:0] lock_o,
    output logic        [  SetW-1:0] lock_set_o       [NumTrk],
    output llc_way_t                 lock_way_o       [NumTrk],
    output logic        [NumTrk-1:0] has_succ_o,
    output dbid_t                    succ_o           [NumTrk],
    output logic        [NumTrk-1:0] busy_o,
    output logic        [NumTrk-1:0] active_o,
    output logic        [NumTrk-1:0] queued_o,
    output logic        [NumTrk-1:0] dbid_req_o,
    output logic        [NumTrk-1:0] comp_req_o,
    output logic        [NumTrk-1:0] done_o,
    output logic        [NumTrk-1:0] end_o,
    output logic        [NumTrk-1:0] vic_o,
    output logic        [NumTrk-1:0] move_cand_o,
    output logic        [NumTrk-1:0] ack_hit_o,
    output logic        [NumTrk-1:0] pass_o,
    output logic        [NumTrk-1:0] link_state_o,
    output logic        [NumTrk-1:0] wait_o,
    output logic        [NumTrk-1:0] snp_o,
    output logic        [NumTrk-1:0] kill_pend_o,
    output logic        [NumTrk-1:0] lock_ok_o,
    output logic        [NumTrk-1:0] dlv_ok_o,
    output logic        [NumTrk-1:0] wdata_ok_o,
    output logic        [NumTrk-1:0] mbuf_drop_o
);

  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;

  logic [NumTrk-1:0] open_read;
  logic [NumTrk-1:0] same_ids;

  // ===========================================================================
  // Transaction ID reuse and CompAck-wait reservations
  // ===========================================================================

  // A request with the IDs of a read whose completion has not left in full
  // breaks the requester rules, because that read cannot have been acknowledged
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      same_ids[i] = (src_o[i] == alloc_req_i.src) && (txn_o[i] == alloc_req_i.txn);
    end
  end

  assign reuse_o = |(open_read & same_ids);

  // Reads that a snoop asks an owner to forward, and upgrades, keep their
  // tracker, because the index they complete with is fixed before the pass
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      hold_want_o[i] = res_i[i] && (res_fields_i.status == PassDone) && res_fields_i.exp_ack &&
                       !res_fwd_i && (res_fields_i.as_read || (op_o[i] != ReqCleanUnique));
    end
  end

  // ===========================================================================
  // CompAck wait tick
  // ===========================================================================

  // Counts the wait of a read for the CompAck of a forward that its silent
  // owner may have sent
  localparam int unsigned AckTickCycles = 512;
  localparam int unsigned AckTickWidth = $clog2(AckTickCycles);

  logic [AckTickWidth-1:0] ack_tick_count_q;
  logic                    ack_tick;

  assign ack_tick = (ack_tick_count_q == AckTickWidth'(AckTickCycles - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_tick_count_q <= '0;
    end else begin
      ack_tick_count_q <= ack_tick_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Entries
  // ===========================================================================


  for (genvar i = 0; i < NumTrk; i++) begin : g_entry
    localparam bit Victim = (i >= VicBase) && (i < VicBase + NumVic);

    line_addr_t vic_line_in;

    if (Victim) begin : g_victim_line
      assign vic_line_in = vic_line_i[i-VicBase];
    end else begin : g_no_victim_line
      assign vic_line_in = '0;
    end

    crw_trk_entry #(
        .Cfg       (Cfg),
        .req_t     (req_t),
        .pass_res_t(pass_res_t),
        .Victim    (Victim)
    ) u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .disabled_i       (disabled_i),
        .ack_tick_i       (ack_tick),
        .alloc_i          (alloc_i[i]),
        .alloc_req_i      (alloc_req_i),
        .vic_alloc_i      (vic_alloc_i[i]),
        .mnt_alloc_i      (mnt_alloc_i[i]),
        .vic_line_i       (vic_line_in),
        .resume_i         (resume_i[i]),
        .self_i           (self_i[i]),
        .link_spec_i      (link_spec_i),
        .link_match_i     (link_match_i),
        .link_wait_i      (link_wait_i),
        .link_iss_i       (link_iss_i),
        .link_tail_i      (link_tail_i[i]),
        .link_target_i    (link_target_i[i]),
        .link_idx_i       (link_idx_i),
        .wake_i           (wake_i[i]),
        .move_i           (move_i[i]),
        .blocked_i        (blocked_i[i]),
        .vic_hold_i       (vic_hold_i[i]),
        .vic_wait_i       (vic_wait_i[i]),
        .park_i           (park_i[i]),
        .end_hold_i       (end_hold_i[i]),
        .iss_i            (iss_i[i]),
        .res_i            (res_i[i]),
        .res_fields_i     (res_fields_i),
        .res_fwd_i        (res_fwd_i),
        .mbuf_free_i      (mbuf_free_i),
        .dbid_i           (dbid_i[i]),
        .comp_i           (comp_i[i]),
        .wdata_i          (wdata_i[i]),
        .wdata_cancel_i   (wdata_cancel_i),
        .mbuf_done_i      (mbuf_done_i[i]),
        .snp_done_i       (snp_done_i[i]),
        .snp_done_fwded_i (snp_done_fwded_i),
        .snp_done_data_i  (snp_done_data_i),
        .snp_done_poison_i(snp_done_poison_i),
        .dlv_i            (dlv_i[i]),
        .unlock_i         (unlock_i[i]),
        .ack_valid_i      (ack_valid_i),
        .ack_src_i        (ack_src_i),
        .ack_txn_i        (ack_txn_i),
        .ack_sel_i        (ack_sel_i[i]),
        .line_o           (line_o[i]),
        .op_o             (op_o[i]),
        .src_o            (src_o[i]),
        .txn_o            (txn_o[i]),
        .merge_o          (merge_o[i]),
        .phase_o          (phase_o[i]),
        .grant_o          (grant_o[i]),
        .replay_o         (replay_o[i]),
        .wdata_o          (wdata_o[i]),
        .cancel_o         (cancel_o[i]),
        .as_read_o        (as_read_o[i]),
        .poison_o         (poison_o[i]),
        .gone_o           (gone_o[i]),
        .passed_o         (passed_o[i]),
        .dbid_sent_o      (dbid_sent_o[i]),
        .lock_o           (lock_o[i]),
        .lock_set_o       (lock_set_o[i]),
        .lock_way_o       (lock_way_o[i]),
        .has_succ_o       (has_succ_o[i]),
        .succ_o           (succ_o[i]),
        .busy_o           (busy_o[i]),
        .active_o         (active_o[i]),
        .queued_o         (queued_o[i]),
        .dbid_req_o       (dbid_req_o[i]),
        .comp_req_o       (comp_req_o[i]),
        .done_o           (done_o[i]),
        .end_o            (end_o[i]),
        .vic_o            (vic_o[i]),
        .move_cand_o      (move_cand_o[i]),
        .ack_hit_o        (ack_hit_o[i]),
        .open_o           (open_read[i]),
        .pass_o           (pass_o[i]),
        .link_state_o     (link_state_o[i]),
        .wait_o           (wait_o[i]),
        .snp_o            (snp_o[i]),
        .kill_pend_o      (kill_pend_o[i]),
        .lock_ok_o        (lock_ok_o[i]),
        .dlv_ok_o         (dlv_ok_o[i]),
        .wdata_ok_o       (wdata_ok_o[i]),
        .mbuf_drop_o      (mbuf_drop_o[i])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_ack_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ack_hit_o));
  /* verilator lint_on SYNCASYNCNET */

endmodule
