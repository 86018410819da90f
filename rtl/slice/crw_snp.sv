// =============================================================================
// crw_snp.sv : Snoop engine, multicast send and answer collection
// =============================================================================

module crw_snp
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    input  core_vec_t                    disabled_i,
    // snoop of a pass, P5
    input  logic                         push_i,
    input  dbid_t                        push_trk_i,
    input  addr_t                        push_addr_i,
    input  snp_req_t                     push_req_i,
    output logic                         ok_o,
    // slice link
    output logic                         snp_valid_o,
    output snp_link_t                    snp_o,
    input  logic                         snp_credit_i,
    // answers
    input  logic                         rsp_valid_i,
    input  rsp_flit_t                    rsp_i,
    input  logic                         dat_valid_i,
    input  dat_flit_t                    dat_i,
    output logic                         dat_accept_o,
    // tracker completion
    output logic                         done_valid_o,
    output dbid_t                        done_trk_o,
    output logic                         done_fwded_o,
    output logic                         done_data_o,
    output logic                         done_poison_o,
    // timeout
    output core_vec_t                    disable_set_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    // answers that no tracker expects
    output logic                         prot_rsp_o,
    output logic                         prot_dat_o
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned QueueDepth = 4;
  localparam int unsigned CountWidth = $clog2(QueueDepth + 1);
  // The crossbar holds one snoop slot per tracker and returns that many credits
  localparam int unsigned CreditWidth = $clog2(NumTrk + 1);

  // A snoop times out on the ninth tick after it leaves, between eight and
  // nine tick periods later
  localparam int unsigned TickCycles = (Cfg.SnpTimeout / 8 > 1) ? Cfg.SnpTimeout / 8 : 2;
  localparam int unsigned TickWidth = $clog2(TickCycles);
  localparam int unsigned TimeoutTicks = 9;
  localparam int unsigned AgeWidth = 4;

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;

  typedef struct packed {
    dbid_t    trk;
    addr_t    addr;
    snp_req_t req;
  } entry_t;

  function automatic trk_vec_t lowest_one(trk_vec_t vec);
    trk_vec_t below;
    below = vec << 1;
    for (int shift = 1; shift < NumTrk; shift = shift << 1) begin
      below = below | (below << shift);
    end
    return vec & ~below;
  endfunction

  function automatic trk_idx_t index_of(trk_vec_t single);
    trk_idx_t idx;
    idx = '0;
    for (int i = 0; i < NumTrk; i++) begin
      idx = idx | (single[i] ? trk_idx_t'(i) : '0);
    end
    return idx;
  endfunction

  // ===========================================================================
  // Send queue
  // ===========================================================================

  entry_t                      head;
  logic                        queue_empty;
  logic                        queue_full;
  logic      [ CountWidth-1:0] queue_count;
  logic                        pop;
  logic                        credit_avail;
  logic      [CreditWidth-1:0] unused_credits;
  core_vec_t                   send_targets;

  entry_t                      push_entry;

  assign push_entry = '{trk: push_trk_i, addr: push_addr_i, req: push_req_i};

  crw_fifo #(
      .data_t(entry_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_i),
      .push_data_i(push_entry),
      .full_o     (queue_full),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (queue_empty),
      .count_o    (queue_count)
  );

  assign ok_o = (CountWidth'(queue_count) + CountWidth'(push_i)) < CountWidth'(QueueDepth);

  crw_credit #(
      .Width(CreditWidth)
  ) u_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (snp_valid_o),
      .give_i (snp_credit_i),
      .avail_o(credit_avail),
      .count_o(unused_credits)
  );

  // Cores disabled since the pass are left out, and an empty snoop is never sent
  assign send_targets = head.req.targets & ~disabled_i;
  assign pop          = !queue_empty && (credit_avail || (send_targets == '0));
  assign snp_valid_o  = pop && (send_targets != '0);

  always_comb begin
    snp_o              = '0;
    snp_o.targets      = send_targets;
    snp_o.flit.op      = head.req.op;
    snp_o.flit.src     = slice_node(slice_id_i);
    snp_o.flit.htid    = head.trk;
    snp_o.flit.addr    = head.addr;
    snp_o.flit.copy    = head.req.copy;
    snp_o.flit.fwd     = head.req.fwd;
    snp_o.flit.fwd_tgt = head.req.fwd ? head.req.fwd_tgt : '0;
    snp_o.flit.fwd_txn = head.req.fwd ? head.req.fwd_txn : '0;
  end

  // ===========================================================================
  // Timeout tick
  // ===========================================================================

  logic [TickWidth-1:0] tick_count_q;
  logic                 tick;

  assign tick = (tick_count_q == TickWidth'(TickCycles - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= '0;
    end else begin
      tick_count_q <= tick ? '0 : tick_count_q + 1'b1;
    end
  end

  // ===========================================================================
  // Answer collection per tracker
  // ===========================================================================

  trk_vec_t                                active_q;
  trk_vec_t                                sent_q;
  logic       [  NumTrk-1:0][MaxCores-1:0] pend_q;
  logic       [  NumTrk-1:0][MaxCores-1:0] announced_q;
  logic       [  NumTrk-1:0][MaxCores-1:0] received_q;
  trk_vec_t                                fwded_q;
  trk_vec_t                                poison_q;
  trk_vec_t                                owner_valid_q;
  core_idx_t                               owner_q       [NumTrk];
  trk_vec_t                                unknown_q;
  line_addr_t [  NumTrk-1:0]               line_q;
  logic       [AgeWidth-1:0]               age_q         [NumTrk];

  trk_idx_t                                push_idx;
  trk_idx_t                                head_idx;
  trk_idx_t                                rsp_idx;
  trk_idx_t                                dat_idx;
  core_idx_t                               rsp_core;
  core_idx_t                               dat_core;
  logic                                    rsp_from_core;
  logic                                    dat_from_core;
  logic                                    rsp_ok;
  logic                                    dat_ok;
  logic                                    dat_snp;
  logic                                    rsp_late;
  logic                                    dat_late;

  assign push_idx = trk_idx_t'(push_trk_i);
  assign head_idx = trk_idx_t'(head.trk);
  assign rsp_idx = trk_idx_t'(rsp_i.dbid);
  assign dat_idx = trk_idx_t'(dat_i.dbid);
  assign rsp_core = core_idx_t'(rsp_i.src);
  assign dat_core = core_idx_t'(dat_i.src);

  assign rsp_from_core = (rsp_i.src < node_id_t'(MaxCores)) && !disabled_i[rsp_core];
  assign dat_from_core = (dat_i.src < node_id_t'(MaxCores)) && !disabled_i[dat_core];

  // Silent targets: cores disabled while answers are missing, and the
  // expired tracker picked below
  logic     [NumTrk-1:0][MaxCores-1:0] missing;
  logic     [NumTrk-1:0][MaxCores-1:0] dropped;
  trk_vec_t                            waiting;
  trk_vec_t                            expired;
  trk_vec_t                            expire_pick;
  trk_idx_t                            expire_idx;
  logic                                expiring;
  trk_vec_t                            done_cand;
  trk_vec_t                            done_pick;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      missing[t] = pend_q[t] | (announced_q[t] & ~received_q[t]);
      waiting[t] = active_q[t] && sent_q[t] && (missing[t] != '0);
      expired[t] = waiting[t] && (age_q[t] == AgeWidth'(TimeoutTicks));
    end
  end

  assign expire_pick = lowest_one(expired);
  assign expire_idx = index_of(expire_pick);
  assign expiring = |expire_pick;

  // An answer is taken only from a core that the tracker still waits for.
  // One that arrives as its snoop times out is late, so that the timeout
  // leaves nothing missing and the tracker cannot expire again.
  assign rsp_late = expiring && (expire_idx == rsp_idx);
  assign dat_late = expiring && (expire_idx == dat_idx);

  assign rsp_ok = rsp_valid_i && rsp_from_core && (int'(rsp_i.dbid) < NumTrk) &&
                  active_q[rsp_idx] && pend_q[rsp_idx][rsp_core] && !rsp_late;
  assign dat_snp = dat_valid_i && (dat_i.op == DatSnpRespData);
  assign dat_ok = dat_snp && dat_from_core && (int'(dat_i.dbid) < NumTrk) && active_q[dat_idx] &&
                  (pend_q[dat_idx][dat_core] || announced_q[dat_idx][dat_core]) &&
                  !received_q[dat_idx][dat_core] && !dat_late;

  assign dat_accept_o = dat_ok;
  assign prot_rsp_o = rsp_valid_i && !rsp_ok;
  assign prot_dat_o = dat_snp && dat_i.last && !dat_ok;

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      dropped[t]   = missing[t] & (expire_pick[t] ? '1 : disabled_i);
      done_cand[t] = active_q[t] && sent_q[t] && (missing[t] == '0);
    end
  end

  assign done_pick = lowest_one(done_cand);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q      <= '0;
      sent_q        <= '0;
      pend_q        <= '0;
      announced_q   <= '0;
      received_q    <= '0;
      fwded_q       <= '0;
      poison_q      <= '0;
      owner_valid_q <= '0;
      unknown_q     <= '0;
      for (int t = 0; t < NumTrk; t++) begin
        owner_q[t] <= '0;
        age_q[t]   <= '0;
      end
    end else begin
      for (int t = 0; t < NumTrk; t++) begin
        // Missing answers of silent or disabled cores count as invalid with no
        // data, and poison the line when the owner or an unknown holder is among
        // them. A SnpRespData that is not in yet is discarded, also after beat 0.
        if (active_q[t] && (dropped[t] != '0)) begin
          pend_q[t]      <= pend_q[t] & ~dropped[t];
          announced_q[t] <= announced_q[t] & ~dropped[t];
          if ((owner_valid_q[t] && dropped[t][owner_q[t]]) || unknown_q[t] ||
              ((announced_q[t] & ~received_q[t] & dropped[t]) != '0)) begin
            poison_q[t] <= 1'b1;
          end
        end
        if (waiting[t] && tick && (age_q[t] != AgeWidth'(TimeoutTicks))) begin
          age_q[t] <= age_q[t] + 1'b1;
        end
        if (done_pick[t]) begin
          active_q[t] <= 1'b0;
        end
      end

      if (rsp_ok) begin
        pend_q[rsp_idx][rsp_core] <= 1'b0;
        if (rsp_i.copy) begin
          announced_q[rsp_idx][rsp_core] <= 1'b1;
        end
        if (rsp_i.fwded) begin
          fwded_q[rsp_idx] <= 1'b1;
        end
      end

      if (dat_ok && dat_i.last) begin
        received_q[dat_idx][dat_core] <= 1'b1;
      end

      if (pop) begin
        sent_q[head_idx] <= 1'b1;
      end

      // New snoop set. Targets already disabled are never sent to.
      if (push_i) begin
        active_q[push_idx] <= 1'b1;
        sent_q[push_idx] <= 1'b0;
        pend_q[push_idx] <= push_req_i.targets & ~disabled_i;
        announced_q[push_idx] <= '0;
        received_q[push_idx] <= '0;
        fwded_q[push_idx] <= 1'b0;
        poison_q[push_idx]      <= (push_req_i.owner_valid && disabled_i[push_req_i.owner]) ||
                                   (push_req_i.unknown && ((push_req_i.targets & disabled_i) != '0));
        owner_valid_q[push_idx] <= push_req_i.owner_valid;
        owner_q[push_idx] <= push_req_i.owner;
        unknown_q[push_idx] <= push_req_i.unknown;
        age_q[push_idx] <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push_i) begin
      line_q[push_idx] <= push_addr_i[AddrWidth-1:LineOffWidth];
    end
  end

  // ===========================================================================
  // Completion
  // ===========================================================================

  trk_idx_t done_idx;

  assign done_idx = index_of(done_pick);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_o  <= 1'b0;
      done_trk_o    <= '0;
      done_fwded_o  <= 1'b0;
      done_data_o   <= 1'b0;
      done_poison_o <= 1'b0;
    end else begin
      done_valid_o  <= |done_pick;
      done_trk_o    <= dbid_t'(done_idx);
      done_fwded_o  <= fwded_q[done_idx];
      done_data_o   <= received_q[done_idx] != '0;
      done_poison_o <= poison_q[done_idx];
    end
  end

  // ===========================================================================
  // Timeout event and disable
  // ===========================================================================

  core_vec_t silent;
  core_idx_t lowest_silent;

  assign silent = expiring ? missing[expire_idx] : '0;

  always_comb begin
    lowest_silent = '0;
    for (int c = MaxCores - 1; c >= 0; c--) begin
      if (silent[c]) lowest_silent = core_idx_t'(c);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disable_set_o <= '0;
      err_valid_o   <= 1'b0;
      err_o         <= '0;
    end else begin
      disable_set_o    <= silent;
      err_valid_o      <= expiring;
      err_o            <= '0;
      err_o.src        <= ErrSrcSnp;
      err_o.sev        <= SevContained;
      err_o.addr_valid <= 1'b1;
      err_o.addr       <= {line_q[expire_idx], LineOffWidth'(0)};
      err_o.syndrome   <= 8'(lowest_silent);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_fields;
  assign unused_fields = ^{rsp_i, dat_i};

  // Trackers that have timed out since their snoop set was pushed
  trk_vec_t expired_once_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired_once_q <= '0;
    end else begin
      expired_once_q <= (expired_once_q | expire_pick) & ~(push_i ? trk_vec_t'(1) << push_idx : '0);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !queue_full);
  a_push_free :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !active_q[push_idx]);
  a_push_range :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> int'(push_trk_i) < NumTrk);
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) snp_valid_o |-> credit_avail);
  a_send_active :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> active_q[head_idx] && !sent_q[head_idx]);
  a_done_sent :
  assert property (@(posedge clk) disable iff (!rst_n) (done_pick & ~sent_q) == '0);
  a_one_done :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(done_pick));
  a_expire_once :
  assert property (@(posedge clk) disable iff (!rst_n) (expire_pick & expired_once_q) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
