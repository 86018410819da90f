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
    // REQ credits to this slice still in hand, and the REQ hold
    input  logic       [  CreditWidth-1:0] req_credit_i,
    output logic                           req_room_o,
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
  localparam int unsigned QueueDepth = 4 * ReqDepth;
  localparam int unsigned QueueWidth = $clog2(QueueDepth + 1);
  localparam int unsigned RoomSlack = 4;
  localparam int unsigned SentWidth = TxnIdWidth + 1;
  localparam int unsigned TotalWidth = SentWidth + CoreWidth;
  localparam int unsigned OwedWidth = 8;
  localparam int unsigned RoomWidth = QueueWidth + CreditWidth + 2;
  localparam int unsigned PassWidth = 5;
  // Grants of a pool that a core may have seen leave before a second Grant is loaded beside its
  // own, so that it is still granted within 16 if the second one overtakes it
  localparam int unsigned PassLimit = 14;

  typedef struct packed {
    logic [CoreWidth-1:0] core;
    txn_id_t              txn;
    logic [PoolWidth-1:0] pool;
  } retry_entry_t;

  // ===========================================================================
  // Disabled cores
  // ===========================================================================

  // The slice drops every REQ of a disabled core in the cycle it arrives. Both are registered
  // together, so a resend after a Grant is matched against the same view of the disable bits.
  logic [NumCores-1:0] disabled_q;
  logic                resend_q;
  logic [NumCores-1:0] resend_core_q;
  logic [PoolWidth-1:0] resend_pool_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      disabled_q    <= '0;
      resend_q      <= 1'b0;
      resend_core_q <= '0;
      resend_pool_q <= '0;
    end else begin
      disabled_q    <= disabled_i;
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
  // Retry queue
  // ===========================================================================

  logic                          push;
  retry_entry_t                  push_entry;
  logic                          queue_full;
  logic                          queue_empty;
  logic                          pop;
  retry_entry_t                  head;
  logic         [QueueWidth-1:0] queue_count;
  logic                          discard;

  // I/O requests are never rejected, so only core rejections are recorded
  assign push            = rej_valid_i && (int'(rej_i.src) < NumCores);
  assign push_entry.core = rej_i.src[CoreWidth-1:0];
  assign push_entry.txn  = rej_i.txn;
  assign push_entry.pool = rej_i.pool[PoolWidth-1:0];

  crw_fifo #(
      .data_t(retry_entry_t),
      .Depth (QueueDepth)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push),
      .push_data_i(push_entry),
      .full_o     (queue_full),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (queue_empty),
      .count_o    (queue_count)
  );

  // REQs to the slice are held while the queue could not take a rejection of every REQ the
  // slice may still hold. RoomSlack covers the registered hold (one send and one rejection
  // before it acts), the send it lets through, and a rejection reported a cycle after its credit.
  logic [RoomWidth-1:0] room_need;

  assign room_need = RoomWidth'(queue_count) + RoomWidth'(ReqDepth) - RoomWidth'(req_credit_i) +
                     RoomWidth'(RoomSlack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_room_o <= 1'b0;
    end else begin
      req_room_o <= (room_need <= RoomWidth'(QueueDepth));
    end
  end

  // ===========================================================================
  // Pending grants
  // ===========================================================================

  // Per pool, the retries and the reservations not yet granted. Per core and pool, the
  // retries already sent to the offer register and not yet granted, and the Grants sent and
  // not yet used by a resend.
  logic [TotalWidth-1:0] total_q   [NumRetryPools];
  logic [ OwedWidth-1:0] owed_q    [NumRetryPools];
  logic [ SentWidth-1:0] sent_q    [NumRetryPools] [NumCores];
  logic [ SentWidth-1:0] out_q     [NumRetryPools] [NumCores];
  logic [  NumCores-1:0] sent_any  [NumRetryPools];
  logic [  NumCores-1:0] core_ptr_q[NumRetryPools];
  logic [  NumCores-1:0] core_pick [NumRetryPools];
  logic [  NumCores-1:0] core_next [NumRetryPools];
  logic [  NumCores-1:0] next_any  [NumRetryPools];

  // A reservation that finds no retried core is kept and granted to the next one
  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      grant_pend_o[pool] = total_q[pool] > TotalWidth'(owed_q[pool]);
      for (int core = 0; core < NumCores; core++) begin
        sent_any[pool][core] = (sent_q[pool][core] != '0) && !disabled_q[core];
      end
    end
  end

  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_pick
    crw_xbar_pick #(
        .N(NumCores)
    ) u_core_pick (
        .req_i (sent_any[pool]),
        .last_i(core_ptr_q[pool]),
        .gnt_o (core_pick[pool])
    );

    // The core after the first pick in the same round, for a Grant beside the first
    assign next_any[pool] = sent_any[pool] & ~core_pick[pool];

    crw_xbar_pick #(
        .N(NumCores)
    ) u_core_next (
        .req_i (next_any[pool]),
        .last_i(core_ptr_q[pool]),
        .gnt_o (core_next[pool])
    );
  end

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
  logic                 retry_behind_q;

  logic                 offer2_valid_q;
  rsp_t                 offer2_q;
  logic [ NumCores-1:0] offer2_dest_q;
  logic                 cancel2;
  logic                 leave2;
  logic [PoolWidth-1:0] offer2_pool;

  // A Grant of a pool is not loaded beside a waiting Grant of the same pool in the other
  // register, so at most one Grant can overtake another
  logic [NumRetryPools-1:0] second_waits;

  assign cancel2     = offer2_valid_q && ((offer2_dest_q & disabled_q) != '0);
  assign leave2      = gnt2_i || cancel2;
  assign offer2_pool = offer2_q.pool[PoolWidth-1:0];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      second_waits[pool] = offer2_valid_q && !leave2 && (int'(offer2_pool) == pool);
    end
  end

  // A queued rejection of a disabled core is discarded at the head without a Retry
  assign discard = !queue_empty && disabled_q[head.core];

  always_comb begin
    kind_avail[0] = !queue_empty && !disabled_q[head.core];
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      kind_avail[1+pool] = (owed_q[pool] != '0) && (sent_any[pool] != '0) && !second_waits[pool];
    end
  end

  crw_xbar_pick #(
      .N(NumKinds)
  ) u_kind_pick (
      .req_i (kind_avail),
      .last_i(kind_ptr_q),
      .gnt_o (kind_pick)
  );

  // The offer is refilled when it leaves, so one message can go every cycle. An offer to a
  // disabled core is never sent and is replaced at once, because that core may never return
  // the RSP credit it needs and would hold every later Retry and Grant of this slice.
  assign cancel = offer_valid_q && ((offer_dest_q & disabled_q) != '0);
  assign load   = !offer_valid_q || gnt_i || cancel;
  assign take = load && (kind_avail != '0);
  assign pop  = (take && kind_pick[0]) || discard;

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
      offer_d.tgt             = node_id_t'(head.core);
      offer_d.txn             = head.txn;
      offer_d.pool            = pool_e'(head.pool);
      offer_dest_d[head.core] = 1'b1;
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
  logic [     NumCores-1:0] second_core [NumRetryPools];
  logic [    PassWidth-1:0] first_pass  [NumRetryPools];
  logic [NumRetryPools-1:0] second_avail;
  logic [NumRetryPools-1:0] pool2_ptr_q;
  logic [NumRetryPools-1:0] pool2_pick;
  logic                     load2;
  logic                     take2;
  logic [    PassWidth-1:0] pass_q      [NumRetryPools] [NumCores];
  logic [    SentWidth-1:0] wait_q      [NumRetryPools] [NumCores];

  // A Grant must not reach a core before the Retry it answers, so no Grant goes to the core
  // of a Retry held in the first register
  assign retry_core = (offer_valid_q && (offer_q.op == RspRetry)) ? offer_dest_q : '0;

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      first_takes[pool] = take && kind_pick[1+pool];
      first_waits[pool] = offer_valid_q && !gnt_i && !cancel && (offer_q.op == RspGrant) &&
                          (int'(offer_q.pool) == pool);
      second_core[pool] = first_takes[pool] ? core_next[pool] : core_pick[pool];
      first_pass[pool]  = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (core_pick[pool][core]) begin
          first_pass[pool] |= pass_q[pool][core];
        end
      end
      second_avail[pool] = (second_core[pool] != '0) && ((second_core[pool] & retry_core) == '0) &&
                           (owed_q[pool] > OwedWidth'(first_takes[pool])) && !first_waits[pool] &&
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
      if (int'(head.pool) == pool) begin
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
        retry_behind_q <= take && kind_pick[0] && retry_behind_d;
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

  assign req_o = (offer_valid_q && !cancel && !retry_behind_q) ?
                 (NumPorts'(offer_dest_q) & allow_i) : '0;
  assign req_data_o  = offer_q;
  assign req2_o      = (offer2_valid_q && !cancel2) ? (NumPorts'(offer2_dest_q) & allow2_i) : '0;
  assign req2_data_o = offer2_q;

  // ===========================================================================
  // Grants each waiting core has seen leave
  // ===========================================================================

  // Per core and pool, the Retries that have left and not yet been answered by a Grant that
  // has left, and the Grants to other cores that have left since its last Retry or Grant
  logic [NumRetryPools-1:0] left_grants[2];
  logic [     NumCores-1:0] left_dest  [2];
  logic                     left_retry;

  assign left_dest[0] = offer_dest_q;
  assign left_dest[1] = offer2_dest_q;
  assign left_retry   = gnt_i && (offer_q.op == RspRetry);

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      left_grants[0][pool] = gnt_i && (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      left_grants[1][pool] = gnt2_i && (int'(offer2_pool) == pool);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          pass_q[pool][core] <= '0;
          wait_q[pool][core] <= '0;
        end
      end
    end else begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          logic                 own_grant;
          logic                 own_retry;
          logic [PassWidth-1:0] others;
          logic [SentWidth-1:0] wait_next;
          logic [PassWidth:0]   pass_sum;
          own_grant = (left_grants[0][pool] && left_dest[0][core]) ||
                      (left_grants[1][pool] && left_dest[1][core]);
          own_retry = left_retry && (int'(offer_q.pool) == pool) && left_dest[0][core];
          others    = PassWidth'(left_grants[0][pool] && !left_dest[0][core]) +
                      PassWidth'(left_grants[1][pool] && !left_dest[1][core]);
          wait_next = wait_q[pool][core] + SentWidth'(own_retry) - SentWidth'(own_grant);
          pass_sum  = {1'b0, pass_q[pool][core]} + {1'b0, others};
          if (disabled_q[core]) begin
            wait_q[pool][core] <= '0;
            pass_q[pool][core] <= '0;
          end else begin
            wait_q[pool][core] <= wait_next;
            if (own_grant || (own_retry && (wait_q[pool][core] == '0))) begin
              pass_q[pool][core] <= (wait_next != '0) ? others : '0;
            end else if (wait_q[pool][core] != '0) begin
              pass_q[pool][core] <= pass_sum[PassWidth] ? '1 : pass_sum[PassWidth-1:0];
            end else begin
              pass_q[pool][core] <= '0;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  logic [NumRetryPools-1:0] granted;
  logic [NumRetryPools-1:0] granted2;
  logic [NumRetryPools-1:0] recorded;
  logic [NumRetryPools-1:0] dropped;
  logic [NumRetryPools-1:0] resent;
  unreserve_t               spare        [NumRetryPools];
  logic [   TotalWidth-1:0] excess       [NumRetryPools];
  logic [   TotalWidth-1:0] spare_limit  [NumRetryPools];
  logic [NumRetryPools-1:0] withdrawn;
  logic [NumRetryPools-1:0] withdrawn2;
  logic [   TotalWidth-1:0] sent_cleared [NumRetryPools];
  logic [   TotalWidth-1:0] out_reclaimed[NumRetryPools];
  logic [   TotalWidth-1:0] release_q    [NumRetryPools];
  logic [              1:0] grant_count  [NumRetryPools];
  logic [              1:0] cancel_count [NumRetryPools];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      granted[pool]    = take && kind_pick[1+pool];
      granted2[pool]   = take2 && pool2_pick[pool];
      recorded[pool]   = push && (int'(push_entry.pool) == pool);
      dropped[pool]    = discard && (int'(head.pool) == pool);
      resent[pool]     = resend_q && (int'(resend_pool_q) == pool);
      excess[pool]     = (TotalWidth'(owed_q[pool]) > total_q[pool]) ?
                         (TotalWidth'(owed_q[pool]) - total_q[pool]) : '0;
      spare_limit[pool] = (excess[pool] < release_q[pool]) ? excess[pool] : release_q[pool];
      spare[pool]      = (spare_limit[pool] > TotalWidth'(UnreserveMax)) ?
                         unreserve_t'(UnreserveMax) : unreserve_t'(spare_limit[pool]);
      withdrawn[pool]  = cancel && (offer_q.op == RspGrant) && (int'(offer_q.pool) == pool);
      withdrawn2[pool] = cancel2 && (int'(offer2_pool) == pool);
      grant_count[pool]  = 2'(granted[pool]) + 2'(granted2[pool]);
      cancel_count[pool] = 2'(withdrawn[pool]) + 2'(withdrawn2[pool]);
    end
  end

  // Retries and Grants of a disabled core. Its counts are zero one cycle after the bit is
  // seen and stay zero while it is set, so these sums are nonzero once per disable.
  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      sent_cleared[pool]  = '0;
      out_reclaimed[pool] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (disabled_q[core]) begin
          sent_cleared[pool]  += TotalWidth'(sent_q[pool][core]);
          out_reclaimed[pool] += TotalWidth'(out_q[pool][core]);
        end
      end
    end
  end

  // Reservations beyond the retries still waiting are handed back to the slice's pool, up to
  // UnreserveMax per cycle and up to the number of retries and Grants that disabled cores left
  // behind. The slice may still reserve for those retries later, because its own count of them
  // is not lowered. A spare that no disable explains is kept for the next retried core.
  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      unreserve_o[pool] = spare[pool];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        total_q[pool]    <= '0;
        owed_q[pool]     <= '0;
        release_q[pool]  <= '0;
        core_ptr_q[pool] <= '0;
        for (int core = 0; core < NumCores; core++) begin
          sent_q[pool][core] <= '0;
          out_q[pool][core]  <= '0;
        end
      end
    end else begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        total_q[pool] <= total_q[pool] + TotalWidth'(recorded[pool]) -
                         TotalWidth'(grant_count[pool]) - TotalWidth'(dropped[pool]) -
                         sent_cleared[pool];
        owed_q[pool]  <= owed_q[pool] + OwedWidth'(reserve_i[pool]) -
                         OwedWidth'(grant_count[pool]) - OwedWidth'(spare[pool]) +
                         OwedWidth'(out_reclaimed[pool]) + OwedWidth'(cancel_count[pool]);
        release_q[pool] <= release_q[pool] + TotalWidth'(dropped[pool]) + sent_cleared[pool] +
                           out_reclaimed[pool] + TotalWidth'(cancel_count[pool]) -
                           TotalWidth'(spare[pool]);
        // The round moves past the last core granted this cycle
        if (granted2[pool]) begin
          core_ptr_q[pool] <= second_core[pool];
        end else if (granted[pool]) begin
          core_ptr_q[pool] <= core_pick[pool];
        end
        for (int core = 0; core < NumCores; core++) begin
          logic sent_up;
          logic sent_down;
          logic sent_down2;
          sent_up    = pop && !discard && (int'(head.pool) == pool) && (int'(head.core) == core);
          sent_down  = granted[pool] && core_pick[pool][core];
          sent_down2 = granted2[pool] && second_core[pool][core];
          if (disabled_q[core]) begin
            sent_q[pool][core] <= '0;
          end else begin
            sent_q[pool][core] <= sent_q[pool][core] + SentWidth'(sent_up) -
                                  SentWidth'(sent_down) - SentWidth'(sent_down2);
          end
        end
        for (int core = 0; core < NumCores; core++) begin
          logic own_left;
          own_left = (left_grants[0][pool] && left_dest[0][core]) ||
                     (left_grants[1][pool] && left_dest[1][core]);
          if (disabled_q[core]) begin
            out_q[pool][core] <= '0;
          end else if (own_left) begin
            if (!(resent[pool] && resend_core_q[core] && (out_q[pool][core] != '0))) begin
              out_q[pool][core] <= out_q[pool][core] + 1'b1;
            end
          end else if (resent[pool] && resend_core_q[core] && (out_q[pool][core] != '0)) begin
            out_q[pool][core] <= out_q[pool][core] - 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_no_io_retry :
  assert property (@(posedge clk) disable iff (!rst_n) rej_valid_i |-> int'(rej_i.src) < NumCores);
  a_retry_pool :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rej_valid_i |-> int'(rej_i.pool) < NumRetryPools);
  a_rejection_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> !queue_full);
  a_req_credit_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(req_credit_i) <= ReqDepth);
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

  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_check
    a_total_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) granted[pool] |-> total_q[pool] != '0);
    a_total_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) total_q[pool] != '1);
    a_owed_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) granted[pool] |-> owed_q[pool] != '0);
    a_owed_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[pool] != '1);
    a_grant_has_retry :
    assert property (@(posedge clk) disable iff (!rst_n) granted[pool] |-> $onehot(
        core_pick[pool]
    ));
    a_release_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) release_q[pool] != '1);
    a_spare_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     OwedWidth'(spare[pool]) <= owed_q[pool] - OwedWidth'(grant_count[pool]));
    a_owed_covers_both :
    assert property (@(posedge clk) disable iff (!rst_n)
                     OwedWidth'(grant_count[pool]) <= owed_q[pool]);
    a_second_has_retry :
    assert property (@(posedge clk) disable iff (!rst_n) granted2[pool] |-> $onehot(
        second_core[pool]
    ));
    a_pair_cores_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted[pool] && granted2[pool] |-> (core_pick[pool] & second_core[pool]) == '0);
    a_no_grant_beside_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) granted[pool] |-> !second_waits[pool]);
    a_reclaim_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_reclaimed[pool] < TotalWidth'(2 ** OwedWidth - 1 - int'(owed_q[pool])));
    for (genvar core = 0; core < NumCores; core++) begin : g_core_check
      a_sent_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) sent_q[pool][core] != '1);
      a_out_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) out_q[pool][core] != '1);
      a_no_grant_to_disabled :
      assert property (@(posedge clk) disable iff (!rst_n)
                       granted[pool] |-> !(core_pick[pool][core] && disabled_q[core]));
      a_no_second_to_disabled :
      assert property (@(posedge clk) disable iff (!rst_n)
                       granted2[pool] |-> !(second_core[pool][core] && disabled_q[core]));
      // A Grant never leaves ahead of the Retry it answers
      a_grant_after_retry :
      assert property (@(posedge clk) disable iff (!rst_n)
                       ((left_grants[0][pool] && left_dest[0][core]) ||
                        (left_grants[1][pool] && left_dest[1][core])) |-> wait_q[pool][core] != '0);
      a_wait_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) wait_q[pool][core] != '1);
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
