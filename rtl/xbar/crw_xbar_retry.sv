// =============================================================================
// crw_xbar_retry.sv : Retry manager of one slice
// =============================================================================

module crw_xbar_retry
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg         = CrwCfgFull,
    parameter  type         rsp_t       = crw_pkg::rsp_flit_t,
    parameter  int unsigned CreditWidth = 5,
    localparam int unsigned NumPorts    = Cfg.NumCores + Cfg.NumIo
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic       [ SliceIdWidth-1:0] slice_id_i,
    // tracker events, from the slice link register
    input  logic                           rej_valid_i,
    input  retry_rej_t                     rej_i,
    input  logic       [NumRetryPools-1:0] reserve_i,
    output logic       [NumRetryPools-1:0] grant_pend_o,
    output unreserve_t [NumRetryPools-1:0] unreserve_o,
    // cores the slice treats as snoop-disabled, and the REQ it receives, in the same cycle
    input  logic       [ Cfg.NumCores-1:0] disabled_i,
    input  logic                           req_valid_i,
    input  req_flit_t                      req_i,
    // cores that may take no further entry of each pool
    input  core_vec_t  [NumRetryPools-1:0] share_held_i,
    // REQ credits to this slice still in hand, and the per-core REQ hold
    input  logic       [  CreditWidth-1:0] req_credit_i,
    output logic       [ Cfg.NumCores-1:0] req_hold_o,
    // Retry and Grant toward the core RSP outputs
    output logic       [     NumPorts-1:0] req_o,
    output rsp_t                           req_data_o,
    input  logic       [     NumPorts-1:0] allow_i,
    input  logic                           gnt_i,
    // second Grant toward the core RSP outputs
    output logic       [     NumPorts-1:0] req2_o,
    output rsp_t                           req2_data_o,
    input  logic       [     NumPorts-1:0] allow2_i,
    input  logic                           gnt2_i
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned CoreWidth = $clog2(NumCores);
  localparam int unsigned PoolWidth = (NumRetryPools > 1) ? $clog2(NumRetryPools) : 1;
  localparam int unsigned NumKinds = 1 + NumRetryPools;
  localparam int unsigned ReqDepth = Cfg.XbarReqDepth;
  // Rejections one core may keep, so that a core with no entry is not held even when every
  // REQ credit of the slice is out for its own REQs. Each core's FIFO in the store holds
  // exactly its share, so the per-core hold alone keeps room for every rejection.
  localparam int unsigned CoreShare = ReqDepth + 2;
  localparam int unsigned ShareSlack = 2;
  localparam int unsigned CountWidth = $clog2(CoreShare + 1);
  localparam int unsigned LoadWidth = $clog2(CoreShare + ReqDepth + ShareSlack + 3);
  localparam int unsigned WindowWidth = $clog2(ReqDepth + 1);
  localparam int unsigned SpentWidth = CreditWidth + 1;
  localparam int unsigned SentWidth = TxnIdWidth + 1;
  localparam int unsigned OwedWidth = 8;
  localparam int unsigned PassWidth = 5;
  // Grants of a pool that a core may have seen leave before a second Grant is loaded beside its
  // own, so that it is still granted within 16 if the second one overtakes it. The count is
  // registered and misses the two Grants that may leave in the cycle of the load, so the limit
  // is 12 rather than 14.
  localparam int unsigned PassLimit = 12;
  // Cycles without allow after which a core RSP output counts as stalled
  localparam int unsigned StallCycles = 32;
  localparam int unsigned StallWidth = $clog2(StallCycles + 1);

  // ===========================================================================
  // Disabled cores
  // ===========================================================================

  // The slice drops every REQ of a disabled core in the cycle it arrives. Both are registered
  // together, so a resend after a Grant is matched against the same view of the disable bits.
  logic [ NumCores-1:0] disabled_q;
  logic                 resend_q;
  logic [ NumCores-1:0] resend_core_q;
  logic [PoolWidth-1:0] resend_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q    <= '0;
      resend_q      <= 1'b0;
      resend_core_q <= '0;
      resend_pool_q <= '0;
    end else begin
      disabled_q <= disabled_i;
      resend_q      <= req_valid_i && req_i.granted && (int'(req_i.src) < NumCores) &&
                       !disabled_i[req_i.src[CoreWidth-1:0]];
      resend_core_q <= NumCores'(1) << req_i.src[CoreWidth-1:0];
      resend_pool_q <= ((req_i.op == ReqWriteBack) || (req_i.op == ReqEvictClean)) ?
                       PoolWidth'(PoolWb) : PoolWidth'(PoolGen);
    end
  end

  logic unused_req;
  assign unused_req = ^{req_i};

  // ===========================================================================
  // Stalled RSP outputs
  // ===========================================================================

  // Both registers are sources of the same core RSP outputs, so allow_i stands for both
  logic [StallWidth-1:0] quiet_q [NumCores];
  logic [  NumCores-1:0] stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        quiet_q[core] <= '0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        if (allow_i[core]) begin
          quiet_q[core] <= '0;
        end else if (quiet_q[core] != StallWidth'(StallCycles)) begin
          quiet_q[core] <= quiet_q[core] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      stalled[core] = (quiet_q[core] == StallWidth'(StallCycles));
    end
  end

  // ===========================================================================
  // Cores at their pool share
  // ===========================================================================

  // The slice sends, registered, the cores that may take no further entry of each pool. The
  // Grant round of that pool passes over them, and their rejections ask for no reservation.
  logic [NumCores-1:0] share_held[NumRetryPools];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      share_held[pool] = share_held_i[pool][NumCores-1:0];
    end
  end

  if (NumCores < MaxCores) begin : g_held_unused
    logic unused_held;
    always_comb begin
      unused_held = 1'b0;
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        unused_held ^= ^share_held_i[pool][MaxCores-1:NumCores];
      end
    end
  end

  // ===========================================================================
  // Rejection store
  // ===========================================================================

  logic                     push;
  logic    [  NumCores-1:0] retry_ready;
  logic                     head_valid;
  logic    [ CoreWidth-1:0] head_core;
  logic    [ PoolWidth-1:0] head_pool;
  txn_id_t                  head_txn;
  logic                     lend;
  logic                     retry_sent;
  logic                     retry_back;
  logic                     discard;
  logic    [ PoolWidth-1:0] discard_pool;
  logic    [CountWidth-1:0] core_count   [     NumCores];
  logic    [CountWidth-1:0] wait_count   [NumRetryPools] [NumCores];

  // I/O requests are never rejected, so only core rejections are recorded
  assign push = rej_valid_i && (int'(rej_i.src) < NumCores);

  // A Retry is loaded only for a core whose RSP output allows now
  logic [NumCores-1:0] core_allow;

  assign core_allow  = allow_i[NumCores-1:0];
  assign retry_ready = core_allow & ~stalled & ~disabled_q;

  crw_xbar_retry_store #(
      .NumCores (NumCores),
      .Depth    (CoreShare),
      .DataWidth(TxnIdWidth),
      .NumPools (NumRetryPools)
  ) u_store (
      .clk           (clk),
      .rst_n         (rst_n),
      .push_i        (push),
      .push_core_i   (rej_i.src[CoreWidth-1:0]),
      .push_pool_i   (rej_i.pool[PoolWidth-1:0]),
      .push_data_i   (rej_i.txn),
      .ready_i       (retry_ready),
      .drop_i        (disabled_q),
      .offer_valid_o (head_valid),
      .offer_core_o  (head_core),
      .offer_pool_o  (head_pool),
      .offer_data_o  (head_txn),
      .lend_i        (lend),
      .sent_i        (retry_sent),
      .back_i        (retry_back),
      .discard_o     (discard),
      .discard_pool_o(discard_pool),
      .core_count_o  (core_count),
      .wait_count_o  (wait_count)
  );

  // ===========================================================================
  // Per-core hold
  // ===========================================================================

  // Sources of the last ReqDepth REQs the slice received, newest first. Credits carry no
  // source, and the slice takes REQs in order, so the REQs whose credits are still out are the
  // newest ones. Every REQ shifts the row, including I/O and disabled cores.
  logic [NumCores-1:0] recent_q [ReqDepth];
  logic [NumCores-1:0] req_core;

  always_comb begin
    req_core = '0;
    if (int'(req_i.src) < NumCores) begin
      req_core[req_i.src[CoreWidth-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < ReqDepth; slot++) begin
        recent_q[slot] <= '0;
      end
    end else if (req_valid_i) begin
      recent_q[0] <= req_core;
      for (int slot = 1; slot < ReqDepth; slot++) begin
        recent_q[slot] <= recent_q[slot-1];
      end
    end
  end

  // REQs of the row whose credits are out. The REQ of this cycle is counted apart. The length
  // is kept at zero rather than wrapped if a count ever disagrees.
  logic [ SpentWidth-1:0] credit_spent;
  logic [WindowWidth-1:0] window_len;
  logic [   NumCores-1:0] rej_core;
  logic [  LoadWidth-1:0] core_load   [NumCores];
  logic [   NumCores-1:0] hold_q;

  assign credit_spent = SpentWidth'(req_credit_i) + SpentWidth'(req_valid_i);
  assign window_len = (credit_spent > SpentWidth'(ReqDepth)) ? '0 :
                      WindowWidth'(SpentWidth'(ReqDepth) - credit_spent);

  always_comb begin
    rej_core = '0;
    if (rej_valid_i && (int'(rej_i.src) < NumCores)) begin
      rej_core[rej_i.src[CoreWidth-1:0]] = 1'b1;
    end
  end

  // Entries, the rejection about to be pushed, the REQ at the slice and the REQs in flight
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      core_load[core] = LoadWidth'(core_count[core]) + LoadWidth'(rej_core[core]) +
                        LoadWidth'(req_valid_i && req_core[core]);
      for (int slot = 0; slot < ReqDepth; slot++) begin
        core_load[core] += LoadWidth'((slot < int'(window_len)) && recent_q[slot][core]);
      end
    end
  end

  // ShareSlack covers the REQ sent in the cycle of the compare and the one that the registered
  // hold lets through next
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        hold_q[core] <= (core_load[core] + LoadWidth'(ShareSlack) > LoadWidth'(CoreShare));
      end
    end
  end

  assign req_hold_o = hold_q;

  // ===========================================================================
  // Offer register
  // ===========================================================================

  logic                 offer_valid_q;
  rsp_t                 offer_q;
  logic [ NumCores-1:0] offer_dest_q;
  logic [ NumKinds-1:0] kind_avail;
  logic [ NumKinds-1:0] kind_ptr_q;
  logic [ NumKinds-1:0] kind_pick;
  logic                 load;
  logic                 take;
  logic                 cancel;
  logic                 back;
  logic                 retry_behind_q;

  logic                 offer2_valid_q;
  rsp_t                 offer2_q;
  logic [ NumCores-1:0] offer2_dest_q;
  logic                 cancel2;
  logic                 back2;
  logic                 leave2;
  logic [PoolWidth-1:0] offer2_pool;

  logic [OwedWidth-1:0] owed           [NumRetryPools];
  logic [ NumCores-1:0] pending        [NumRetryPools];
  logic [ NumCores-1:0] core_pick      [NumRetryPools];
  logic [ NumCores-1:0] second_core    [NumRetryPools];
  logic [PassWidth-1:0] first_pass     [NumRetryPools];

  // An offer to a disabled core is never sent and is replaced at once, because that core may
  // never return the RSP credit it needs. An offer to a stalled core is given back the same
  // way, so that it holds back no message for another core.
  assign cancel      = offer_valid_q && ((offer_dest_q & disabled_q) != '0);
  assign back        = offer_valid_q && !cancel && ((offer_dest_q & stalled) != '0);
  assign cancel2     = offer2_valid_q && ((offer2_dest_q & disabled_q) != '0);
  assign back2       = offer2_valid_q && !cancel2 && ((offer2_dest_q & stalled) != '0);
  assign leave2      = gnt2_i || cancel2 || back2;
  assign offer2_pool = offer2_q.pool[PoolWidth-1:0];

  // A Grant of a pool is not loaded beside a waiting Grant of the same pool in the other
  // register, so at most one Grant can overtake another
  logic [NumRetryPools-1:0] second_waits;

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      second_waits[pool] = offer2_valid_q && !leave2 && (int'(offer2_pool) == pool);
    end
  end

  always_comb begin
    kind_avail[0] = head_valid;
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      kind_avail[1+pool] = (owed[pool] != '0) && (pending[pool] != '0) && !second_waits[pool];
    end
  end

  crw_xbar_pick #(
      .N(NumKinds)
  ) u_kind_pick (
      .req_i (kind_avail),
      .last_i(kind_ptr_q),
      .gnt_o (kind_pick)
  );

  // The offer is refilled when it leaves, so one message can go every cycle
  assign load = !offer_valid_q || gnt_i || cancel || back;
  assign take = load && (kind_avail != '0);
  assign lend = take && kind_pick[0];

  // A Retry stays in the store until it leaves, and one given back keeps its place there. A
  // Retry withdrawn from a disabled core leaves the store as if sent, because the disable
  // clears it from the core's sent count.
  assign retry_sent = (gnt_i || cancel) && (offer_q.op == RspRetry);
  assign retry_back = back && (offer_q.op == RspRetry);

  logic [CoreWidth-1:0] grant_core[NumRetryPools];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      grant_core[pool] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (core_pick[pool][core]) begin
          grant_core[pool] |= CoreWidth'(core);
        end
      end
    end
  end

  rsp_t                offer_d;
  logic [NumCores-1:0] offer_dest_d;

  always_comb begin
    offer_d       = '0;
    offer_d.src   = slice_node(slice_id_i);
    offer_d.state = StI;
    offer_d.err   = RespOk;
    offer_dest_d  = '0;
    if (kind_pick[0]) begin
      offer_d.op              = RspRetry;
      offer_d.tgt             = node_id_t'(head_core);
      offer_d.txn             = head_txn;
      offer_d.pool            = pool_e'(head_pool);
      offer_dest_d[head_core] = 1'b1;
    end else begin
      offer_d.op = RspGrant;
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        if (kind_pick[1+pool]) begin
          offer_d.tgt  = node_id_t'(grant_core[pool]);
          offer_d.pool = pool_e'(pool);
          offer_dest_d = core_pick[pool];
        end
      end
    end
  end

  // ===========================================================================
  // Second Grant register
  // ===========================================================================

  // A second register sends Grants only, so released reservations reach two cores per cycle.
  // Its Grant goes to the next core of the round after the one the first register loads in the
  // same cycle, or to the first core of the round when the first register loads none of that
  // pool. It is not loaded beside a waiting Grant of its pool, so a Grant can be overtaken only
  // by the one loaded with it.
  logic [NumRetryPools-1:0] first_takes;
  logic [NumRetryPools-1:0] first_waits;
  logic [     NumCores-1:0] retry_core;
  logic [NumRetryPools-1:0] second_avail;
  logic [NumRetryPools-1:0] pool2_ptr_q;
  logic [NumRetryPools-1:0] pool2_pick;
  logic                     load2;
  logic                     take2;

  // A Grant must not reach a core before the Retry it answers, so no Grant goes to the core
  // of a Retry held in the first register
  assign retry_core = (offer_valid_q && (offer_q.op == RspRetry)) ? offer_dest_q : '0;

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      first_takes[pool] = take && kind_pick[1+pool];
      first_waits[pool]  = offer_valid_q && !gnt_i && !cancel && !back &&
                           (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      second_avail[pool] = (second_core[pool] != '0) && ((second_core[pool] & retry_core) == '0) &&
                           (owed[pool] > OwedWidth'(first_takes[pool])) && !first_waits[pool] &&
                           (!first_takes[pool] || (first_pass[pool] <= PassWidth'(PassLimit)));
    end
  end

  crw_xbar_pick #(
      .N(NumRetryPools)
  ) u_pool2_pick (
      .req_i (second_avail),
      .last_i(pool2_ptr_q),
      .gnt_o (pool2_pick)
  );

  assign load2 = !offer2_valid_q || leave2;
  assign take2 = load2 && (second_avail != '0);

  rsp_t                offer2_d;
  logic [NumCores-1:0] offer2_dest_d;

  always_comb begin
    offer2_d       = '0;
    offer2_d.src   = slice_node(slice_id_i);
    offer2_d.op    = RspGrant;
    offer2_d.state = StI;
    offer2_d.err   = RespOk;
    offer2_dest_d  = '0;
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      if (pool2_pick[pool]) begin
        offer2_d.pool = pool_e'(pool);
        offer2_dest_d = second_core[pool];
        for (int core = 0; core < NumCores; core++) begin
          if (second_core[pool][core]) begin
            offer2_d.tgt = node_id_t'(core);
          end
        end
      end
    end
  end

  // A Retry loaded beside an older waiting Grant of its pool waits for that Grant to leave,
  // so that every core's count of Grants after its Retry starts behind it
  logic retry_behind_d;

  always_comb begin
    retry_behind_d = 1'b0;
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      if (int'(head_pool) == pool) begin
        retry_behind_d = second_waits[pool] || (take2 && pool2_pick[pool]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_valid_q  <= 1'b0;
      offer_dest_q   <= '0;
      kind_ptr_q     <= '0;
      retry_behind_q <= 1'b0;
      offer2_valid_q <= 1'b0;
      offer2_dest_q  <= '0;
      pool2_ptr_q    <= '0;
    end else begin
      if (load) begin
        offer_valid_q  <= take;
        offer_dest_q   <= offer_dest_d;
        retry_behind_q <= lend && retry_behind_d;
        if (take) begin
          kind_ptr_q <= kind_pick;
        end
      end else if (leave2) begin
        retry_behind_q <= 1'b0;
      end
      if (load2) begin
        offer2_valid_q <= take2;
        offer2_dest_q  <= offer2_dest_d;
        if (take2) begin
          pool2_ptr_q <= pool2_pick;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      offer_q <= offer_d;
    end
    if (take2) begin
      offer2_q <= offer2_d;
    end
  end

  assign req_o       = (offer_valid_q && !cancel && !back && !retry_behind_q) ?
                       (NumPorts'(offer_dest_q) & allow_i) : '0;
  assign req_data_o = offer_q;
  assign req2_o      = (offer2_valid_q && !cancel2 && !back2) ?
                       (NumPorts'(offer2_dest_q) & allow2_i) : '0;
  assign req2_data_o = offer2_q;

  // ===========================================================================
  // Pool counts and Grant round
  // ===========================================================================

  logic [NumRetryPools-1:0] left_grants[2];
  logic [     NumCores-1:0] left_dest  [2];
  logic                     retry_left;
  logic [NumRetryPools-1:0] granted;
  logic [NumRetryPools-1:0] granted2;
  logic [NumRetryPools-1:0] recorded;
  logic [NumRetryPools-1:0] dropped;
  logic [NumRetryPools-1:0] resent;
  logic [NumRetryPools-1:0] withdrawn;
  logic [NumRetryPools-1:0] withdrawn2;
  logic [NumRetryPools-1:0] returned;
  logic [NumRetryPools-1:0] returned2;

  assign left_dest[0] = offer_dest_q;
  assign left_dest[1] = offer2_dest_q;
  assign retry_left   = gnt_i && (offer_q.op == RspRetry);

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      left_grants[0][pool] = gnt_i && (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      left_grants[1][pool] = gnt2_i && (int'(offer2_pool) == pool);
      granted[pool]        = first_takes[pool];
      granted2[pool]       = take2 && pool2_pick[pool];
      recorded[pool]       = push && (int'(rej_i.pool) == pool);
      dropped[pool]        = discard && (int'(discard_pool) == pool);
      resent[pool]         = resend_q && (int'(resend_pool_q) == pool);
      withdrawn[pool]      = cancel && (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      withdrawn2[pool]     = cancel2 && (int'(offer2_pool) == pool);
      returned[pool]       = back && (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      returned2[pool]      = back2 && (int'(offer2_pool) == pool);
    end
  end

  crw_xbar_retry_pool #(
      .NumCores  (NumCores),
      .SentWidth (SentWidth),
      .OwedWidth (OwedWidth),
      .CountWidth(CountWidth)
  ) u_pool (
      .clk          (clk),
      .rst_n        (rst_n),
      .disabled_i   (disabled_q),
      .stalled_i    (stalled),
      .share_held_i (share_held),
      .wait_count_i (wait_count),
      .recorded_i   (recorded),
      .dropped_i    (dropped),
      .reserve_i    (reserve_i),
      .resent_i     (resent),
      .resend_core_i(resend_core_q),
      .retry_lent_i (lend),
      .retry_core_i (head_core),
      .retry_pool_i (head_pool),
      .retry_back_i (retry_back),
      .back_pool_i  (offer_q.pool[PoolWidth-1:0]),
      .granted_i    (granted),
      .granted2_i   (granted2),
      .withdrawn_i  (withdrawn),
      .withdrawn2_i (withdrawn2),
      .returned_i   (returned),
      .returned2_i  (returned2),
      .offer_dest_i (left_dest),
      .grant_left_i (left_grants),
      .grant_pend_o (grant_pend_o),
      .unreserve_o  (unreserve_o),
      .owed_o       (owed),
      .pending_o    (pending),
      .core_pick_o  (core_pick),
      .second_core_o(second_core)
  );

  crw_xbar_retry_pass #(
      .NumCores (NumCores),
      .SentWidth(SentWidth),
      .PassWidth(PassWidth)
  ) u_pass (
      .clk         (clk),
      .rst_n       (rst_n),
      .disabled_i  (disabled_q),
      .retry_left_i(retry_left),
      .retry_pool_i(offer_q.pool[PoolWidth-1:0]),
      .grant_left_i(left_grants),
      .left_dest_i (left_dest),
      .core_pick_i (core_pick),
      .first_pass_o(first_pass)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // An offer that stays in its register while its core RSP output does not allow
  logic offer_unallowed;
  logic offer2_unallowed;

  assign offer_unallowed = offer_valid_q && !load && ((NumPorts'(offer_dest_q) & allow_i) == '0);
  assign offer2_unallowed = offer2_valid_q && !load2 &&
                            ((NumPorts'(offer2_dest_q) & allow2_i) == '0);

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_no_io_retry :
  assert property (@(posedge clk) disable iff (!rst_n) rej_valid_i |-> int'(rej_i.src) < NumCores);
  a_retry_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rej_valid_i |-> int'(rej_i.pool) < NumRetryPools);
  a_req_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(req_credit_i) <= ReqDepth);
  // The REQ at the slice has spent its credit
  a_credit_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   int'(req_credit_i) + int'(req_valid_i) <= ReqDepth);
  a_gnt_offered :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_i |-> req_o != '0);
  a_offer_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) offer_valid_q |-> $onehot(offer_dest_q));
  a_gnt2_offered :
  assert property (@(posedge clk) disable iff (!rst_n) gnt2_i |-> req2_o != '0);
  a_offer2_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) offer2_valid_q |-> $onehot(offer2_dest_q));
  a_offer2_grant :
  assert property (@(posedge clk) disable iff (!rst_n) offer2_valid_q |-> offer2_q.op == RspGrant);
  a_one_allow :
  assert property (@(posedge clk) disable iff (!rst_n) allow2_i == allow_i);
  a_retry_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) lend |-> core_allow[head_core]);
  a_no_load_to_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (offer_dest_d & stalled) == '0);
  a_no_load2_to_stalled :
  assert property (@(posedge clk) disable iff (!rst_n) take2 |-> (offer2_dest_d & stalled) == '0);
  // No offer for a core that does not allow stays longer than StallCycles, so it holds back
  // the messages for other cores at most that long
  a_unallowed_offer_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) not (offer_unallowed [* StallCycles + 1]));
  a_unallowed_offer2_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) not (offer2_unallowed [* StallCycles + 1]));

  for (genvar core = 0; core < NumCores; core++) begin : g_share_check
    a_share_kept :
    assert property (@(posedge clk) disable iff (!rst_n) int'(core_count[core]) <= CoreShare);
  end

  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_check
    a_no_grant_beside_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) granted[pool] |-> !second_waits[pool]);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
