// =============================================================================
// crw_trk_entry.sv : One tracker entry and its state
// =============================================================================

module crw_trk_entry
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  type         req_t      = crw_pkg::req_flit_t,
    parameter  type         pass_res_t = crw_pkg::pass_res_t,
    parameter  bit          Victim     = 1'b0,
    localparam int unsigned SetIdxW    = $clog2(Cfg.LlcSets)
) (
    input  logic                      clk,
    input  logic                      rst_n,
    input  core_vec_t                 disabled_i,
    input  logic                      ack_tick_i,
    // allocation, and the line of a victim-pool tracker
    input  logic                      alloc_i,
    input  req_t                      alloc_req_i,
    input  logic                      vic_alloc_i,
    input  logic                      mnt_alloc_i,
    input  line_addr_t                vic_line_i,
    input  logic                      resume_i,
    input  logic                      self_i,
    // line queue
    input  logic                      link_spec_i,
    input  logic                      link_match_i,
    input  logic                      link_wait_i,
    input  logic                      link_iss_i,
    input  logic                      link_tail_i,
    input  logic                      link_target_i,
    input  dbid_t                     link_idx_i,
    input  logic                      wake_i,
    input  logic                      move_i,
    // issue and pass outcome
    input  logic                      blocked_i,
    input  logic                      vic_hold_i,
    input  logic                      vic_wait_i,
    input  logic                      park_i,
    input  logic                      end_hold_i,
    input  logic                      iss_i,
    input  logic                      res_i,
    input  pass_res_t                 res_fields_i,
    input  logic                      res_fwd_i,
    // responses and data
    input  logic                      mbuf_free_i,
    input  logic                      dbid_i,
    input  logic                      comp_i,
    input  logic                      wdata_i,
    input  logic                      wdata_cancel_i,
    input  logic                      mbuf_done_i,
    input  logic                      snp_done_i,
    input  logic                      snp_done_fwded_i,
    input  logic                      snp_done_data_i,
    input  logic                      snp_done_poison_i,
    input  logic                      dlv_i,
    input  logic                      unlock_i,
    input  logic                      ack_valid_i,
    input  node_id_t                  ack_src_i,
    input  txn_id_t                   ack_txn_i,
    input  logic                      ack_sel_i,
    // fields
    output line_addr_t                line_o,
    output req_op_e                   op_o,
    output node_id_t                  src_o,
    output txn_id_t                   txn_o,
    output logic                      merge_o,
    output pass_phase_e               phase_o,
    output moesi_e                    grant_o,
    output logic                      replay_o,
    output logic                      wdata_o,
    output logic                      cancel_o,
    output logic                      as_read_o,
    output logic                      poison_o,
    output logic                      gone_o,
    output logic                      passed_o,
    output logic                      dbid_sent_o,
    output logic                      lock_o,
    output logic        [SetIdxW-1:0] lock_set_o,
    output llc_way_t                  lock_way_o,
    output logic                      has_succ_o,
    output dbid_t                     succ_o,
    // state
    output logic                      busy_o,
    output logic                      active_o,
    output logic                      queued_o,
    output logic                      dbid_req_o,
    output logic                      comp_req_o,
    output logic                      done_o,
    output logic                      end_o,
    output logic                      vic_o,
    output logic                      move_cand_o,
    output logic                      ack_hit_o,
    output logic                      open_o,
    output logic                      pass_o,
    output logic                      link_state_o,
    output logic                      wait_o,
    output logic                      snp_o,
    output logic                      kill_pend_o,
    output logic                      lock_ok_o,
    output logic                      dlv_ok_o,
    output logic                      wdata_ok_o,
    output logic                      mbuf_drop_o
);

  localparam int unsigned SfSetWidth = $clog2(Cfg.SfSets);

  // A read whose forwarding owner went silent waits this many CompAck ticks
  // for the CompAck of a forward that may have reached its requester
  localparam int unsigned FwdWaitTicks = 4;
  localparam int unsigned FwdAgeWidth = $clog2(FwdWaitTicks + 1);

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

  trk_state_e                state_q;
  line_addr_t                line_q;
  req_op_e                   op_q;
  node_id_t                  src_q;
  txn_id_t                   txn_q;
  logic                      merge_q;
  logic                      home_write_q;
  logic                      replay_q;
  logic                      wdata_q;
  logic                      cancel_q;
  logic                      kill_pend_q;
  logic                      exp_dlv_q;
  logic                      exp_wdata_q;
  logic                      exp_ack_q;
  logic                      lock_q;
  logic        [SetIdxW-1:0] lock_set_q;
  llc_way_t                  lock_way_q;
  logic                      has_succ_q;
  dbid_t                     succ_q;
  pass_phase_e               phase_q;
  logic                      next_q;
  pass_phase_e               next_phase_q;
  logic                      passed_q;
  logic                      as_read_q;
  moesi_e                    grant_q;
  logic                      poison_q;
  logic                      fwded_q;
  logic                      dbid_q;
  logic                      fwd_q;
  logic                      dis_q;
  logic                      fwd_wait_q;
  logic    [FwdAgeWidth-1:0] fwd_age_q;

  logic                      src_dis;
  logic                      src_gone;
  logic                      ack_id;
  logic                      ack_gone;
  logic                      next_left;
  logic                      post_left;
  logic                      free;
  logic                      place_comp;
  logic                      write_next;
  logic                      pass_next;
  logic                      snp_lost;
  logic                      res_pass;
  logic                      res_abort;
  logic                      res_killed;
  logic                      fwd_held;
  logic                      fwd_acked;
  logic                      gone_end;

  // ===========================================================================
  // Request fields
  // ===========================================================================

  // A victim tracker holds the evicted line as a request with no requester
  if (Victim) begin : g_victim
    always_ff @(posedge clk) begin
      if (vic_alloc_i || mnt_alloc_i) begin
        line_q <= vic_line_i;
      end else if (resume_i) begin
        line_q <= line_addr_t'(line_q[SfSetWidth-1:0]);
      end
    end

    assign op_q         = ReqReadUnique;
    assign src_q        = '0;
    assign txn_q        = '0;
    assign merge_q      = 1'b0;
    assign home_write_q = 1'b0;

    logic unused_alloc;
    assign unused_alloc = ^{alloc_i, alloc_req_i};
  end else begin : g_request
    always_ff @(posedge clk) begin
      if (alloc_i) begin
        line_q       <= alloc_req_i.addr[AddrWidth-1:LineOffWidth];
        op_q         <= alloc_req_i.op;
        src_q        <= alloc_req_i.src;
        txn_q        <= alloc_req_i.txn;
        merge_q      <= merge_op(alloc_req_i);
        home_write_q <= home_write_op(alloc_req_i);
      end
    end

    logic unused_victim;
    assign unused_victim = ^{vic_line_i, resume_i};
  end

  assign src_dis = !Victim && (src_q < node_id_t'(MaxCores)) && disabled_i[src_q[CoreIdxWidth-1:0]];

  // A requester disabled while the entry is live is reset before its bit is
  // cleared, so the entry treats it as disabled until it frees. Otherwise a
  // read that passes after the clear waits for a CompAck that never comes.
  assign src_gone = src_dis || dis_q;

  // ===========================================================================
  // Completion
  // ===========================================================================

  assign res_pass = res_i && (res_fields_i.status == PassDone);
  assign res_abort = res_i && (res_fields_i.status == PassAbort);
  assign res_killed = res_i && (res_fields_i.status == PassKilled);

  // A CompAck may overtake the snoop answers when the owner forwards. Its
  // dbid selects the entry, and its IDs must be those of the read.
  assign ack_id = ack_valid_i && ack_sel_i && (src_q == ack_src_i) && (txn_q == ack_txn_i);
  assign ack_hit_o = ack_id && !(state_q inside {TrkFree, TrkLink, TrkWait}) && exp_ack_q;
  assign ack_gone = ack_hit_o || (exp_ack_q && src_gone);

  // Read whose completion has not left in full, for the transaction ID reuse
  // check. A forwarded read is left out until its snoop answer arrives,
  // because the owner may already have sent the data, and once the answer
  // reports the forward.
  assign open_o = !Victim && ((op_q == ReqReadShared) || (op_q == ReqReadUnique) ||
                              (op_q == ReqCleanUnique)) && (state_q != TrkFree) && !fwded_q &&
      !((state_q == TrkPost) && !exp_dlv_q && !next_q) && !((state_q == TrkSnp) && fwd_q);

  // An upgrade that snooped other holders, and a WriteUnique, are completed
  // after their placement pass
  assign place_comp = (phase_q == PhPlace) && !Victim &&
      (((op_q == ReqCleanUnique) && !as_read_q) || is_write_unique(
      op_q
  ));

  // Filter pass of a home write, which sends DBID next, and the old-line read
  // of a merge, which waits for the merge buffer
  assign write_next = !Victim && (((phase_q == PhDecide) && home_write_q) ||
                                  ((phase_q == PhRead) && merge_q));

  // Pass that follows a completed placement: the read when no core forwarded
  assign pass_next = (phase_q == PhPlace) && !Victim && is_read(
      op_q
  ) && (as_read_q || (op_q != ReqCleanUnique)) && !fwded_q;

  // The LLC and memory are stale after a silent owner, so a read places its
  // ingress line poisoned before it reads the line again. A home write
  // poisons the line that it writes in any case.
  assign snp_lost = snp_done_poison_i && !snp_done_data_i && (Victim || !home_write_q);

  // A later pass follows once the data of this one is out, without waiting
  // for the CompAck
  assign next_left = (exp_dlv_q && !dlv_i) || (exp_wdata_q && !wdata_i) || (lock_q && !unlock_i);
  assign post_left = next_left || next_q || (exp_ack_q && !ack_gone);

  // A pass result is taken into TrkPost, and the entry completes from there
  // in the next cycle. Completing in the result cycle would put the result,
  // the line CAM and the successor's state on one path.
  // A request with a filter victim parked on it ends only once that victim
  // has a tracker again, so that the line stays held until then. A victim
  // tracker that parks its record goes from TrkVic to TrkFree without done_o,
  // which keeps the line compare of the park off the completion paths.
  assign end_o  = (state_q == TrkPost) && !post_left;
  assign done_o = end_o && !end_hold_i;
  assign free   = done_o || move_i;

  // A tracker moves in the cycle its last other expectation clears. One that
  // is the link target in this cycle stays, because its successor pointer is
  // being written.
  assign move_cand_o = (state_q == TrkPost) && exp_ack_q && !ack_gone && !next_q &&
      (!exp_dlv_q || dlv_i) && (!exp_wdata_q || wdata_i) && (!lock_q || unlock_i) &&
      !link_target_i;

  // ===========================================================================
  // Requests of the entry
  // ===========================================================================

  // A read pass after a lost forward waits for the CompAck or the end of the wait
  assign fwd_held  = fwd_wait_q && (phase_q == PhRead) &&
      (fwd_age_q != FwdAgeWidth'(FwdWaitTicks));
  assign fwd_acked = fwd_wait_q && (phase_q == PhRead) && !exp_ack_q;

  // A disabled requester is sent nothing more, so its request ends without a
  // pass that would answer it. A WriteBack still places its poison, and an
  // atomic or a read still places data that its snoops collected.
  assign gone_end = !Victim && dis_q && !kill_pend_q &&
      (((phase_q == PhDecide) && !is_wb(op_q)) || ((phase_q == PhRead) && is_read(op_q)));

  // The set interlock is applied at issue
  assign queued_o = (state_q == TrkReady) && !kill_pend_q && !(blocked_i && !passed_q) &&
      !vic_hold_i && !fwd_held && !fwd_acked && !gone_end;

  // A merge takes its buffer entry with the DBID
  assign dbid_req_o = (state_q == TrkDbid) && !blocked_i && !src_gone && (!merge_q || mbuf_free_i);
  assign comp_req_o = (state_q == TrkComp);

  // ===========================================================================
  // State
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q      <= TrkFree;
      replay_q     <= 1'b0;
      wdata_q      <= 1'b0;
      cancel_q     <= 1'b0;
      kill_pend_q  <= 1'b0;
      exp_dlv_q    <= 1'b0;
      exp_wdata_q  <= 1'b0;
      exp_ack_q    <= 1'b0;
      lock_q       <= 1'b0;
      lock_set_q   <= '0;
      lock_way_q   <= '0;
      has_succ_q   <= 1'b0;
      succ_q       <= '0;
      phase_q      <= PhDecide;
      next_q       <= 1'b0;
      next_phase_q <= PhDecide;
      passed_q     <= 1'b0;
      as_read_q    <= 1'b0;
      grant_q      <= StI;
      poison_q     <= 1'b0;
      fwded_q      <= 1'b0;
      dbid_q       <= 1'b0;
      fwd_q        <= 1'b0;
      dis_q        <= 1'b0;
      fwd_wait_q   <= 1'b0;
      fwd_age_q    <= '0;
    end else begin
      if (unlock_i) begin
        lock_q <= 1'b0;
      end
      dis_q <= (state_q != TrkFree) && !free && src_gone;
      if (fwd_wait_q && ack_tick_i && (fwd_age_q != FwdAgeWidth'(FwdWaitTicks))) begin
        fwd_age_q <= fwd_age_q + 1'b1;
      end

      unique case (state_q)
        TrkFree: begin
          if (alloc_i || vic_alloc_i || mnt_alloc_i) begin
            state_q     <= (vic_alloc_i || mnt_alloc_i) ? TrkVic : TrkLink;
            dbid_q      <= 1'b0;
            replay_q    <= 1'b0;
            wdata_q     <= 1'b0;
            cancel_q    <= 1'b0;
            kill_pend_q <= 1'b0;
            exp_dlv_q   <= 1'b0;
            exp_wdata_q <= 1'b0;
            exp_ack_q   <= 1'b0;
            next_q      <= 1'b0;
            passed_q    <= 1'b0;
            as_read_q   <= 1'b0;
            poison_q    <= 1'b0;
            fwded_q     <= 1'b0;
            fwd_wait_q  <= 1'b0;
            phase_q     <= PhDecide;
            fwd_q       <= 1'b0;
          end
        end
        TrkLink: begin
          if (link_spec_i) begin
            if (link_match_i) begin
              kill_pend_q <= 1'b1;
              state_q     <= link_wait_i ? TrkWait : TrkReady;
            end else begin
              state_q <= TrkPass;
            end
          end else if (link_wait_i) begin
            state_q <= TrkWait;
          end else if (is_wb(op_q)) begin
            state_q <= TrkDbid;
          end else if (link_iss_i) begin
            state_q <= TrkPass;
          end else begin
            state_q <= TrkReady;
          end
        end
        TrkWait: begin
          if (wake_i) begin
            state_q <= is_wb(op_q) ? TrkDbid : TrkReady;
          end
        end
        TrkVic: begin
          if (park_i) begin
            state_q <= TrkFree;
          end else if (!vic_wait_i) begin
            state_q <= TrkReady;
          end
        end
        TrkDbid: begin
          // The data of a disabled core is lost, so its WriteBack is placed
          // poisoned. A WriteBack that has sent DBID has not passed yet: a
          // back-invalidation may snoop ahead of its pass (answered I), and
          // the pass then places the data it holds.
          if (src_gone && is_wb(op_q)) begin
            state_q  <= TrkReady;
            wdata_q  <= 1'b1;
            poison_q <= 1'b1;
          end else if (src_gone && merge_q && (wdata_q || poison_q)) begin
            // An atomic of a disabled core is not performed. Snooped dirty
            // data, or the poison of a silent owner, is still placed.
            state_q  <= TrkReady;
            phase_q  <= PhPlace;
            wdata_q  <= 1'b1;
            cancel_q <= 1'b0;
          end else if (src_gone) begin
            state_q <= TrkPost;
          end else if (dbid_i) begin
            state_q <= TrkData;
            dbid_q  <= 1'b1;
          end
        end
        TrkData: begin
          if (!wdata_i && src_gone && merge_q && (wdata_q || poison_q)) begin
            // An atomic whose operand never comes is not performed, as before
            // its DBID, and places what its snoops collected
            state_q  <= TrkReady;
            phase_q  <= PhPlace;
            wdata_q  <= 1'b1;
            cancel_q <= 1'b0;
          end else if (!wdata_i && src_gone && merge_q) begin
            state_q <= TrkPost;
          end else if (wdata_i && merge_q) begin
            // The operand goes to the merge buffer, so the ingress line keeps
            // the collected old line and its flags
            state_q <= TrkReady;
          end else if (wdata_i || src_gone) begin
            state_q  <= TrkReady;
            wdata_q  <= 1'b1;
            cancel_q <= wdata_i ? wdata_cancel_i : !is_wb(op_q);
            poison_q <= poison_q || (!wdata_i && is_wb(op_q));
          end
        end
        TrkReady: begin
          if (iss_i) begin
            state_q <= TrkPass;
          end else if (gone_end || fwd_acked) begin
            state_q <= TrkPost;
          end
        end
        TrkPass: begin
          if (res_pass) begin
            exp_dlv_q   <= res_fields_i.exp_dlv;
            exp_wdata_q <= res_fields_i.exp_wdata;
            lock_q      <= (lock_q && !unlock_i) || res_fields_i.lock;
            lock_set_q  <= SetIdxW'(res_fields_i.lock_set);
            lock_way_q  <= res_fields_i.lock_way;
            if (phase_q == PhDecide) begin
              passed_q  <= 1'b1;
              exp_ack_q <= res_fields_i.exp_ack;
              fwd_q     <= res_fwd_i;
              as_read_q <= res_fields_i.as_read;
              grant_q   <= res_fields_i.grant;
            end
            if (self_i) begin
              state_q  <= TrkVic;
              passed_q <= 1'b0;
            end else if (res_fields_i.exp_snp) begin
              state_q <= TrkSnp;
            end else if (res_fields_i.comp || place_comp) begin
              state_q <= TrkComp;
            end else if (res_fields_i.place_wdata) begin
              // EvictClean data is placed by a pass of its own after it arrives
              state_q <= TrkData;
              phase_q <= PhPlace;
            end else if (res_fields_i.mnt_more) begin
              // A walk pass that leaves more of its set for another pass
              state_q      <= TrkPost;
              next_q       <= 1'b1;
              next_phase_q <= PhDecide;
            end else if (write_next && (phase_q == PhDecide)) begin
              state_q  <= TrkDbid;
              phase_q  <= merge_q ? PhRead : PhPlace;
              wdata_q  <= 1'b0;
              cancel_q <= 1'b1;
            end else if (write_next) begin
              state_q <= TrkMerge;
            end else if (pass_next) begin
              state_q      <= TrkPost;
              next_q       <= 1'b1;
              next_phase_q <= PhRead;
            end else begin
              state_q <= TrkPost;
            end
          end else if (res_abort) begin
            state_q  <= TrkReady;
            replay_q <= 1'b1;
          end
        end
        TrkComp: begin
          if (comp_i) begin
            state_q <= TrkPost;
          end
        end
        TrkMerge: begin
          // The placement pass follows at once and sends an atomic's CompData
          if (mbuf_done_i) begin
            state_q      <= TrkPost;
            next_q       <= 1'b1;
            next_phase_q <= PhPlace;
            wdata_q      <= 1'b1;
            cancel_q     <= 1'b0;
          end
        end
        TrkSnp: begin
          if (snp_done_i) begin
            fwded_q  <= snp_done_fwded_i;
            poison_q <= poison_q || snp_done_poison_i;
            // A silent target may have forwarded before it went silent
            fwd_wait_q <= !Victim && is_read(op_q) && (op_q != ReqReadOnce) &&
                snp_done_poison_i && !snp_done_fwded_i;
            fwd_age_q  <= '0;
            // A line that a silent target may have held dirty is written poisoned
            wdata_q  <= snp_done_data_i || snp_lost;
            cancel_q <= !(snp_done_data_i || snp_lost);
            replay_q <= 1'b0;
            // A home write keeps collected data as the old line of its merge
            if (!Victim && home_write_q) begin
              state_q <= TrkDbid;
              phase_q <= merge_q ? PhRead : PhPlace;
            end else if (snp_done_data_i || snp_lost ||
                (!Victim && (op_q == ReqCleanUnique) && !as_read_q)) begin
              state_q <= TrkReady;
              phase_q <= PhPlace;
            end else if (!Victim && !snp_done_fwded_i) begin
              state_q <= TrkReady;
              phase_q <= PhRead;
            end else if (!Victim && (op_q == ReqReadOnce)) begin
              // The bridge frees its slot of a forwarded ReadOnce on this Comp
              state_q <= TrkComp;
            end else begin
              state_q <= TrkPost;
            end
          end
        end
        TrkPost: begin
          exp_dlv_q   <= exp_dlv_q && !dlv_i;
          exp_wdata_q <= exp_wdata_q && !wdata_i && !src_gone;
          if (next_q && !next_left) begin
            state_q  <= TrkReady;
            phase_q  <= next_phase_q;
            next_q   <= 1'b0;
            replay_q <= 1'b0;
          end else if (free) begin
            state_q <= TrkFree;
          end
        end
        default: ;
      endcase

      // CompAck and way-lock releases are taken in every state
      if (ack_gone || move_i) begin
        exp_ack_q <= 1'b0;
      end
      if (res_killed) begin
        kill_pend_q <= 1'b0;
      end

      if (free) begin
        has_succ_q <= 1'b0;
      end else if (link_tail_i) begin
        has_succ_q <= 1'b1;
        succ_q     <= link_idx_i;
      end

      // Back to the filter walk of the set
      if (resume_i) begin
        state_q     <= TrkReady;
        phase_q     <= PhDecide;
        dbid_q      <= 1'b0;
        replay_q    <= 1'b0;
        wdata_q     <= 1'b0;
        cancel_q    <= 1'b0;
        exp_dlv_q   <= 1'b0;
        exp_wdata_q <= 1'b0;
        next_q      <= 1'b0;
        passed_q    <= 1'b0;
        poison_q    <= 1'b0;
        fwded_q     <= 1'b0;
        fwd_wait_q  <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================

  assign line_o       = line_q;
  assign op_o         = op_q;
  assign src_o        = src_q;
  assign txn_o        = txn_q;
  assign merge_o      = merge_q;
  assign phase_o      = phase_q;
  assign grant_o      = grant_q;
  assign replay_o     = replay_q;
  assign wdata_o      = wdata_q;
  assign cancel_o     = cancel_q;
  assign as_read_o    = as_read_q;
  assign poison_o     = poison_q;
  assign gone_o       = (state_q != TrkFree) && src_gone;
  assign passed_o     = passed_q;
  assign dbid_sent_o  = dbid_q;
  assign lock_o       = lock_q;
  assign lock_set_o   = lock_set_q;
  assign lock_way_o   = lock_way_q;
  assign has_succ_o   = has_succ_q;
  assign succ_o       = succ_q;
  assign kill_pend_o  = kill_pend_q;

  assign busy_o       = (state_q != TrkFree);
  assign active_o     = !(state_q inside {TrkFree, TrkLink, TrkWait}) && !Victim;
  assign pass_o       = (state_q == TrkPass);
  assign vic_o        = Victim && (state_q == TrkVic);
  assign link_state_o = (state_q == TrkLink);
  assign wait_o       = (state_q == TrkWait);
  assign snp_o        = (state_q == TrkSnp);
  // The data read of a maintenance pass does not wait for its snoop answers,
  // so a victim tracker's lock can be released while it is in TrkSnp
  assign lock_ok_o    = ((state_q == TrkPost) || (state_q == TrkMerge) ||
                         (Victim && (state_q == TrkSnp))) && lock_q;
  assign dlv_ok_o     = (state_q == TrkPost) && exp_dlv_q;
  assign wdata_ok_o   = (state_q == TrkData) || ((state_q == TrkPost) && exp_wdata_q) ||
                        ((state_q != TrkFree) && src_gone);

  // The merge buffer entry of an atomic whose operand never comes is released
  // at once, so that the placement pass reads the collected line
  assign mbuf_drop_o  = (state_q == TrkData) && merge_q && src_gone && !wdata_i;

  // The pass outcome carries fields for the pipe and the victim pool as well
  logic unused_res;
  assign unused_res = ^res_fields_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (alloc_i || vic_alloc_i || mnt_alloc_i) |-> (state_q == TrkFree) || self_i);
  a_alloc_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    Victim ? !alloc_i : !(vic_alloc_i || mnt_alloc_i || resume_i));
  a_wake_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) wake_i |-> (state_q == TrkWait));
  a_iss_ready :
  assert property (@(posedge clk) disable iff (!rst_n) iss_i |-> (state_q == TrkReady));
  a_iss_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) iss_i |-> !kill_pend_q);
  a_free_no_kill :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !kill_pend_q);
  a_free_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n) free |-> !lock_q || unlock_i);
  a_dbid_requested :
  assert property (@(posedge clk) disable iff (!rst_n) dbid_i |-> dbid_req_o);
  a_park_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) park_i |-> Victim && (state_q == TrkVic));
  a_end_hold_request :
  assert property (@(posedge clk) disable iff (!rst_n) end_hold_i |-> !Victim);
  a_comp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) comp_i |-> comp_req_o);
  /* verilator lint_on SYNCASYNCNET */

endmodule
