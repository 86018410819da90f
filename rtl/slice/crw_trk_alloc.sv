// =============================================================================
// crw_trk_alloc.sv : Tracker pool allocation and retry reservations
// =============================================================================

module crw_trk_alloc
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg    = CrwCfgFull,
    localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // request in its arrival cycle
    input  logic                           req_valid_i,
    input  req_op_e                        req_op_i,
    input  node_id_t                       req_src_i,
    input  txn_id_t                        req_txn_i,
    input  logic                           req_granted_i,
    // entries that hold a transaction, their requesters, and those that free now
    input  logic       [       NumTrk-1:0] busy_i,
    input  node_id_t                       src_i        [NumTrk],
    input  logic       [       NumTrk-1:0] free_i,
    // egress room per port
    input  port_vec_t                      dat_room_i,
    input  port_vec_t                      rsp_room_i,
    // accepted request and its entry
    output logic                           acc_valid_o,
    output dbid_t                          acc_idx_o,
    // rejected request and grant reservations
    output logic                           rej_valid_o,
    output retry_rej_t                     rej_o,
    // granted request that found no reservation of its pool
    output logic                           grant_unres_o,
    input  logic       [NumRetryPools-1:0] grant_pend_i,
    output logic       [NumRetryPools-1:0] reserve_o,
    input  unreserve_t [NumRetryPools-1:0] unreserve_i,
    // cores that the share rule keeps from a new entry of each pool
    output core_vec_t  [NumRetryPools-1:0] share_held_o
);

  localparam int unsigned GenBase = 0;
  localparam int unsigned WbBase = GenBase + Cfg.TrkGen;
  localparam int unsigned IoBase = WbBase + Cfg.TrkWb;
  localparam int unsigned IoHalf = Cfg.TrkIo / 2;
  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned OwedW = $clog2(MaxCores * (1 << TxnIdWidth) + 1);
  localparam int unsigned RelGroups = UnreserveMax;
  localparam int unsigned RelW = $clog2(NumTrk + UnreserveMax + 1);
  localparam int unsigned NumCores = Cfg.NumCores;
  // A core without room may hold at most this many times the entries not busy
  localparam int unsigned ShareScale = 1;
  localparam int unsigned PoolMax = (Cfg.TrkGen > Cfg.TrkWb) ? Cfg.TrkGen : Cfg.TrkWb;
  localparam int unsigned CountW = $clog2(PoolMax + 1);
  localparam int unsigned LimitW = $clog2(ShareScale * PoolMax + 1);

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;
  typedef logic [CountW-1:0] count_t;
  typedef logic [LimitW-1:0] limit_t;

  localparam count_t PoolSize[NumRetryPools] = '{count_t'(Cfg.TrkGen), count_t'(Cfg.TrkWb)};

  if (NumCores > MaxCores) begin : g_cores_check
    $error("crw_trk_alloc: more cores than the share vectors hold");
  end

  function automatic trk_vec_t range_mask(int unsigned base, int unsigned size);
    trk_vec_t mask;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      mask[i] = (i >= base) && (i < base + size);
    end
    return mask;
  endfunction

  // Bit i of or_above is the OR of the bits above i, a prefix OR in log2(NumTrk) levels
  function automatic trk_vec_t or_above(trk_vec_t vec);
    trk_vec_t above;
    above = vec >> 1;
    for (int shift = 1; shift < NumTrk; shift = shift << 1) begin
      above = above | (above >> shift);
    end
    return above;
  endfunction

  function automatic trk_idx_t index_of(trk_vec_t single);
    trk_idx_t idx;
    idx = '0;
    for (int i = 0; i < NumTrk; i++) begin
      idx = idx | (single[i] ? trk_idx_t'(i) : '0);
    end
    return idx;
  endfunction

  function automatic trk_idx_t first_index(trk_vec_t vec);
    return index_of(vec & ~trk_vec_t'(or_below(dbid_vec_t'(vec))));
  endfunction

  function automatic trk_idx_t last_index(trk_vec_t vec);
    return index_of(vec & ~or_above(vec));
  endfunction

  function automatic count_t count_of(trk_vec_t vec);
    count_t total;
    total = '0;
    for (int i = 0; i < NumTrk; i++) begin
      total = total + count_t'(vec[i]);
    end
    return total;
  endfunction

  // Retry pools are indexed by pool_e (PoolGen, PoolWb)
  localparam trk_vec_t RetryMask[NumRetryPools] = '{
      range_mask(GenBase, Cfg.TrkGen),
      range_mask(WbBase, Cfg.TrkWb)
  };
  // Entries interleaved over the release groups, each of which gives back one per cycle
  function automatic trk_vec_t group_mask(int unsigned group);
    trk_vec_t mask;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      mask[i] = (i % RelGroups) == group;
    end
    return mask;
  endfunction

  localparam trk_vec_t IoMask[MaxIo] = '{
      range_mask(IoBase, IoHalf),
      range_mask(IoBase + IoHalf, Cfg.TrkIo - IoHalf)
  };

  trk_vec_t                      rsvd_q;
  trk_vec_t                      free_unres;

  pool_e                         req_pool;
  logic                          req_io;
  logic                          req_io_port;
  logic                          req_wb_pool;

  trk_vec_t                      cand         [NumRetryPools];
  trk_vec_t                      held         [NumRetryPools];
  logic      [NumRetryPools-1:0] rsv_fire;
  logic      [        OwedW-1:0] owed_q       [NumRetryPools];
  logic      [        OwedW-1:0] owed_inc     [NumRetryPools];
  logic      [        OwedW-1:0] owed_dec     [NumRetryPools];
  logic      [NumRetryPools-1:0] rej_pool;
  trk_idx_t                      rsv_idx      [NumRetryPools];
  trk_idx_t                      new_idx      [NumRetryPools];
  logic      [NumRetryPools-1:0] new_ok;
  trk_idx_t                      held_idx     [NumRetryPools];
  logic      [NumRetryPools-1:0] held_ok;
  logic      [         RelW-1:0] rel_q        [NumRetryPools];
  logic      [         RelW-1:0] rel_total    [NumRetryPools];
  logic      [         RelW-1:0] rel_freed    [NumRetryPools];
  logic      [    RelGroups-1:0] grp_has      [NumRetryPools];
  logic      [    RelGroups-1:0] grp_fire     [NumRetryPools];
  trk_idx_t                      grp_idx      [NumRetryPools] [RelGroups];
  trk_vec_t                      taken;
  trk_vec_t                      io_cand;

  logic                          accept;
  logic                          take_rsv;
  trk_idx_t                      pick_idx;

  // share rule
  core_vec_t                     entry_core   [       NumTrk];
  core_vec_t                     req_onehot;
  logic                          req_core;
  count_t                        held_q       [NumRetryPools] [ MaxCores];
  count_t                        held_left    [NumRetryPools] [ MaxCores];
  count_t                        held_up      [NumRetryPools] [ MaxCores];
  count_t                        idle_q       [NumRetryPools];
  count_t                        idle_back    [NumRetryPools];
  count_t                        idle_down    [NumRetryPools];
  limit_t                        share_limit  [NumRetryPools];
  core_vec_t                     share_ok     [NumRetryPools];
  logic      [NumRetryPools-1:0] share_src_ok;
  logic                          share_pass;
  logic      [NumRetryPools-1:0] acc_pool;
  core_vec_t [NumRetryPools-1:0] share_held_q;
  logic      [        OwedW-1:0] owed_base    [NumRetryPools];

  // ===========================================================================
  // Request pool
  // ===========================================================================

  always_comb begin
    req_io = (req_src_i >= node_id_t'(NodeIoBase)) && (req_src_i < node_id_t'(NodeIoBase + MaxIo));
    req_io_port = (req_src_i == node_id_t'(NodeIoBase + 1));
    if ((req_op_i == ReqWriteBack) || (req_op_i == ReqEvictClean)) begin
      req_pool = PoolWb;
    end else if (req_io) begin
      req_pool = PoolIo;
    end else begin
      req_pool = PoolGen;
    end
    req_wb_pool = (req_pool == PoolWb);
  end

  // ===========================================================================
  // Free entries and reservations
  // ===========================================================================

  assign free_unres = ~busy_i & ~rsvd_q;

  // A pool reserves only for rejections it has not yet covered, because
  // grant_pend_i reaches the tracker several cycles after each reservation.
  // The reservation takes the lowest free entry and a new request the highest,
  // so the two collide only when a single entry is left, and then the pending
  // grant wins.
  always_comb begin
    for (int p = 0; p < NumRetryPools; p++) begin
      cand[p]     = free_unres & RetryMask[p];
      held[p]     = rsvd_q & RetryMask[p];
      rsv_fire[p] = grant_pend_i[p] && (owed_q[p] != '0) && (|cand[p]);
      rsv_idx[p]  = first_index(cand[p]);
      new_idx[p]  = last_index(cand[p]);
      new_ok[p]   = (|cand[p]) && !(rsv_fire[p] && (rsv_idx[p] == new_idx[p]));
      held_idx[p] = first_index(held[p]);
      held_ok[p]  = |held[p];
    end
    io_cand = ~busy_i & IoMask[req_io_port];
  end

  assign reserve_o = rsv_fire;

  // ===========================================================================
  // Share rule
  // ===========================================================================

  // A core without egress room may take a new entry of a retry pool only while
  // it holds fewer busy entries of the pool than ShareScale times the entries
  // that are not busy, reserved ones included, so cores that stop consuming
  // leave part of every pool to the others. A core with room is not limited,
  // so streams of consuming cores can use the whole pool. The counts are
  // registers kept in step with busy_i, so the accept path only selects a
  // per-core flag by req_src_i.
  always_comb begin
    req_core   = req_src_i < node_id_t'(NumCores);
    req_onehot = req_core ? (core_vec_t'(1) << req_src_i[CoreIdxWidth-1:0]) : '0;
    for (int i = 0; i < NumTrk; i++) begin
      entry_core[i] = (src_i[i] < node_id_t'(NumCores)) ?
                      (core_vec_t'(1) << src_i[i][CoreIdxWidth-1:0]) : '0;
    end
  end

  always_comb begin
    for (int p = 0; p < NumRetryPools; p++) begin
      idle_back[p]   = idle_q[p] + count_of(free_i & RetryMask[p]);
      idle_down[p]   = idle_back[p] - count_t'(1);
      share_limit[p] = limit_t'(ShareScale) * limit_t'(idle_q[p]);
      for (int c = 0; c < MaxCores; c++) begin
        trk_vec_t freed;
        for (int i = 0; i < NumTrk; i++) begin
          freed[i] = free_i[i] && RetryMask[p][i] && entry_core[i][c];
        end
        held_left[p][c] = held_q[p][c] - count_of(freed);
        held_up[p][c]   = held_left[p][c] + count_t'(1);
        share_ok[p][c]  = (c >= NumCores) || (dat_room_i[c] && rsp_room_i[c]) ||
                          (limit_t'(held_q[p][c]) < share_limit[p]);
      end
      share_src_ok[p] = !req_core || share_ok[p][req_src_i[CoreIdxWidth-1:0]];
    end
  end

  assign share_pass = share_src_ok[req_wb_pool];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      share_held_q <= '0;
      for (int p = 0; p < NumRetryPools; p++) begin
        idle_q[p] <= PoolSize[p];
        for (int c = 0; c < MaxCores; c++) begin
          held_q[p][c] <= '0;
        end
      end
    end else begin
      for (int p = 0; p < NumRetryPools; p++) begin
        share_held_q[p] <= ~share_ok[p];
        idle_q[p]       <= acc_pool[p] ? idle_down[p] : idle_back[p];
        for (int c = 0; c < MaxCores; c++) begin
          if (c < NumCores) begin
            held_q[p][c] <= (acc_pool[p] && req_onehot[c]) ? held_up[p][c] : held_left[p][c];
          end
        end
      end
    end
  end

  assign share_held_o = share_held_q;

  // ===========================================================================
  // Accept or reject
  // ===========================================================================

  always_comb begin
    take_rsv = 1'b0;
    if (req_pool == PoolIo) begin
      accept   = |io_cand;
      pick_idx = first_index(io_cand);
    end else if (req_granted_i && held_ok[req_wb_pool]) begin
      accept   = 1'b1;
      take_rsv = 1'b1;
      pick_idx = held_idx[req_wb_pool];
    end else begin
      accept   = new_ok[req_wb_pool] && share_pass;
      pick_idx = new_idx[req_wb_pool];
    end
  end

  // A granted request without a reservation is logged and then taken as a new request
  assign grant_unres_o = req_valid_i && req_granted_i && (req_pool != PoolIo) &&
                         !held_ok[req_wb_pool];

  assign acc_valid_o = req_valid_i && accept;
  assign acc_idx_o   = dbid_t'(pick_idx);
  assign rej_valid_o = req_valid_i && !accept && (req_pool != PoolIo);

  // The late reject, accept and reserve only select among precomputed counts.
  // A reservation given back counts its rejection as owed again, so that the
  // pool reserves for it once its core can be granted.
  always_comb begin
    for (int p = 0; p < NumRetryPools; p++) begin
      acc_pool[p]  = acc_valid_o && (req_pool != PoolIo) && (req_wb_pool == (p == int'(PoolWb)));
      rej_pool[p]  = rej_valid_o && (req_wb_pool == (p == int'(PoolWb)));
      owed_base[p] = owed_q[p] + OwedW'(unreserve_i[p]);
      owed_inc[p]  = owed_base[p] + OwedW'(1);
      owed_dec[p]  = owed_base[p] - OwedW'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumRetryPools; p++) begin
        owed_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumRetryPools; p++) begin
        if (rej_pool[p] && !rsv_fire[p]) begin
          owed_q[p] <= owed_inc[p];
        end else if (rsv_fire[p] && !rej_pool[p]) begin
          owed_q[p] <= owed_dec[p];
        end else begin
          owed_q[p] <= owed_base[p];
        end
      end
    end
  end

  always_comb begin
    rej_o      = '0;
    rej_o.src  = req_src_i;
    rej_o.txn  = req_txn_i;
    rej_o.pool = req_pool;
  end

  // ===========================================================================
  // Reservations given back
  // ===========================================================================

  // The retry manager gives back up to UnreserveMax spares per cycle. They are counted, and
  // each release group frees its highest reserved entry in a cycle while the count allows,
  // lowest group first. The entry that a granted request takes in the cycle is left out.
  assign taken = (req_valid_i && take_rsv) ? (trk_vec_t'(1) << pick_idx) : '0;

  always_comb begin
    for (int p = 0; p < NumRetryPools; p++) begin
      rel_total[p] = rel_q[p] + RelW'(unreserve_i[p]);
      rel_freed[p] = '0;
      for (int g = 0; g < RelGroups; g++) begin
        grp_has[p][g] = |(held[p] & group_mask(g) & ~taken);
        grp_idx[p][g] = last_index(held[p] & group_mask(g) & ~taken);
        grp_fire[p][g] = grp_has[p][g] && (rel_freed[p] < rel_total[p]);
        rel_freed[p] = rel_freed[p] + RelW'(grp_fire[p][g]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NumRetryPools; p++) begin
        rel_q[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NumRetryPools; p++) begin
        rel_q[p] <= rel_total[p] - rel_freed[p];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsvd_q <= '0;
    end else begin
      for (int p = 0; p < NumRetryPools; p++) begin
        if (rsv_fire[p]) begin
          rsvd_q[rsv_idx[p]] <= 1'b1;
        end
        for (int g = 0; g < RelGroups; g++) begin
          if (grp_fire[p][g]) begin
            rsvd_q[grp_idx[p][g]] <= 1'b0;
          end
        end
      end
      if (req_valid_i && take_rsv) begin
        rsvd_q[pick_idx] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Share counts rebuilt from the entries, and room in the owed counts
  count_t                        held_ref  [NumRetryPools] [MaxCores];
  count_t                        idle_ref  [NumRetryPools];
  core_vec_t [NumRetryPools-1:0] share_ref;
  logic      [NumRetryPools-1:0] owed_room;

  always_comb begin
    for (int p = 0; p < NumRetryPools; p++) begin
      idle_ref[p] = PoolSize[p] - count_t'($countones(busy_i & RetryMask[p]));
      for (int c = 0; c < MaxCores; c++) begin
        trk_vec_t owned;
        for (int i = 0; i < NumTrk; i++) begin
          owned[i] = busy_i[i] && RetryMask[p][i] && (src_i[i] == node_id_t'(c));
        end
        held_ref[p][c] = (c < NumCores) ? count_t'($countones(owned)) : '0;
        share_ref[p][c] = (c < NumCores) && !(dat_room_i[c] && rsp_room_i[c]) &&
                          (limit_t'(held_ref[p][c]) >= limit_t'(ShareScale) * limit_t'(idle_ref[p]));
      end
      owed_room[p] = (int'(owed_q[p]) + int'(unreserve_i[p]) + int'(rej_pool[p])) < (1 << OwedW);
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  for (genvar p = 0; p < NumRetryPools; p++) begin : g_share_check
    a_idle_count :
    assert property (@(posedge clk) disable iff (!rst_n) idle_q[p] == idle_ref[p]);
    a_share_held :
    assert property (@(posedge clk) disable iff (!rst_n) share_held_o[p] == $past(share_ref[p]));
    a_owed_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) owed_room[p]);
    for (genvar c = 0; c < MaxCores; c++) begin : g_core
      a_held_count :
      assert property (@(posedge clk) disable iff (!rst_n) held_q[p][c] == held_ref[p][c]);
    end
  end
  a_share_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid_o && (req_pool != PoolIo) && !take_rsv && req_core |->
        !share_ref[req_wb_pool][req_src_i[CoreIdxWidth-1:0]]);
  a_reject_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
    rej_valid_o && new_ok[req_wb_pool] && !(req_granted_i && held_ok[req_wb_pool]) |->
        share_ref[req_wb_pool][req_src_i[CoreIdxWidth-1:0]] && req_core);
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    (free_i & ~busy_i & (RetryMask[0] | RetryMask[1])) == '0);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) acc_valid_o |-> !busy_i[pick_idx]);
  a_alloc_in_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid_o |-> ((req_pool == PoolIo) ? IoMask[req_io_port][pick_idx]
                                          : RetryMask[req_wb_pool][pick_idx]));
  a_alloc_unreserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid_o && !take_rsv |-> !rsvd_q[pick_idx]);
  a_alloc_not_reserving :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_valid_o && (req_pool != PoolIo) && !take_rsv && rsv_fire[req_wb_pool]
    |-> (pick_idx != rsv_idx[req_wb_pool]));
  a_rsvd_free :
  assert property (@(posedge clk) disable iff (!rst_n) (rsvd_q & busy_i) == '0);
  a_rsvd_retry_pools :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rsvd_q & ~(RetryMask[0] | RetryMask[1])) == '0);
  a_io_never_rejected :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid_i && (req_pool == PoolIo) |-> accept);
  a_grant_unres_new :
  assert property (@(posedge clk) disable iff (!rst_n)
    grant_unres_o && acc_valid_o |-> !take_rsv && !rsvd_q[pick_idx]);
  a_reserve_on_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (reserve_o & ~grant_pend_i) == '0);
  a_unreserve_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rel_total[0] != '0) |-> held_ok[0]);
  a_unreserve_held_wb :
  assert property (@(posedge clk) disable iff (!rst_n)
    (rel_total[1] != '0) |-> held_ok[1]);
  a_unreserve_within_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (int'(rel_total[0]) <= $countones(held[0])) && (int'(rel_total[1]) <= $countones(held[1])));
  /* verilator lint_on SYNCASYNCNET */

endmodule
