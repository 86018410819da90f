// =============================================================================
// tb_retry.sv : Retry manager and tracker allocation unit testbench
// =============================================================================

module tb_retry
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
);

  localparam int NumCores = Cfg.NumCores;
  localparam int NumPorts = Cfg.NumCores + Cfg.NumIo;
  localparam int NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int MaxOpen = 6;
  localparam int DrainLimit = 20000;
  localparam int GrantBound = 16;
  // Rejections that one core may keep in the store, and the longest wait of a due REQ of a core
  // that consumes while others hold their shares
  localparam int CoreShare = Cfg.XbarReqDepth + 2;
  localparam int LiveWait = 2000;
  // Share test with many cores: the reads of each stalled core, and the longest wait from a
  // read of the core that consumes to its acceptance
  localparam int ManyCores = 12;
  localparam int ManyReads = (Cfg.TrkGen > 8) ? 24 : 10;
  localparam int ManyCore = 13;
  localparam int ServeWait = 1000;
  localparam int QuietList[3] = '{2, 7, 11};
  // Cores that fill a pool in drop_reserved and release_limit
  localparam int FillList[6] = '{1, 2, 3, 4, 5, 7};
  localparam logic [SliceIdWidth-1:0] SliceId = 3'd4;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  string  test = "release";
  int     cycles = 6000;
  int     req_pct = 70;
  int     hold_min = 40;
  int     hold_max = 400;
  // A core whose RSP output stops allowing for good. After cycle hung_from it stops in the first
  // cycle in which an offer register holds a message for it (of kind hung_kind), so that the
  // message is caught there.
  int     hung = -1;
  longint hung_from = 0;
  string  hung_kind = "any";
  bit     hung_on = 0;
  // Share tests: this many cores of QuietList stop allowing on their RSP outputs and keep
  // sending, each with up to quiet_open requests open
  int     quiet_cores = 0;
  int     quiet_open = 16;
  bit     quiet_resume = 0;
  int     errors = 0;
  longint now = 0;

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s (cycle %0d): %s", test, now, message);
  endtask

  function automatic int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // ===========================================================================
  // Design under test: the retry manager of one slice and the slice's allocator
  // ===========================================================================

  // Slice side
  logic                           req_valid;
  req_flit_t                      req;
  logic                           slice_req_valid;
  logic       [       NumTrk-1:0] busy;
  logic                           acc_valid;
  dbid_t                          acc_idx;
  logic                           rej_valid;
  retry_rej_t                     rej;
  logic       [NumRetryPools-1:0] reserve;
  logic                           grant_unres;
  logic       [NumRetryPools-1:0] grant_pend_q;
  unreserve_t [NumRetryPools-1:0] unreserve_q;
  node_id_t                       trk_src      [NumTrk];
  logic       [       NumTrk-1:0] trk_free;
  core_vec_t  [NumRetryPools-1:0] share_held;

  // Crossbar side, behind the link registers
  logic                           rej_valid_q;
  retry_rej_t                     rej_q;
  logic       [NumRetryPools-1:0] reserve_q;
  core_vec_t  [NumRetryPools-1:0] share_held_q;
  logic       [NumRetryPools-1:0] grant_pend;
  unreserve_t [NumRetryPools-1:0] unreserve;
  logic       [     NumPorts-1:0] offer;
  rsp_flit_t                      offer_data;
  logic       [     NumPorts-1:0] allow;
  logic                           gnt;
  logic       [     NumPorts-1:0] offer2;
  rsp_flit_t                      offer2_data;
  logic                           gnt2;
  // The RSP outputs take each offer in about two cycles of three
  logic                           take_offer;
  logic                           take_offer2;
  logic       [     NumCores-1:0] disabled;
  logic       [     NumCores-1:0] hold;
  logic       [              4:0] req_credit;

  // A quiet core has no RSP room at the slice, so the share rule applies to it
  port_vec_t                      slice_dat_room;
  port_vec_t                      slice_rsp_room;

  crw_trk_alloc #(
      .Cfg(Cfg)
  ) u_alloc (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid_i  (slice_req_valid),
      .req_op_i     (req.op),
      .req_src_i    (req.src),
      .req_txn_i    (req.txn),
      .req_granted_i(req.granted),
      .busy_i       (busy),
      .src_i        (trk_src),
      .free_i       (trk_free),
      .dat_room_i   (slice_dat_room),
      .rsp_room_i   (slice_rsp_room),
      .acc_valid_o  (acc_valid),
      .acc_idx_o    (acc_idx),
      .rej_valid_o  (rej_valid),
      .rej_o        (rej),
      .grant_unres_o(grant_unres),
      .grant_pend_i (grant_pend_q),
      .reserve_o    (reserve),
      .unreserve_i  (unreserve_q),
      .share_held_o (share_held)
  );

  crw_xbar_retry #(
      .Cfg(Cfg)
  ) u_retry (
      .clk         (clk),
      .rst_n       (rst_n),
      .slice_id_i  (SliceId),
      .rej_valid_i (rej_valid_q),
      .rej_i       (rej_q),
      .reserve_i   (reserve_q),
      .grant_pend_o(grant_pend),
      .unreserve_o (unreserve),
      .disabled_i  (disabled),
      .share_held_i(share_held_q),
      .req_valid_i (req_valid),
      .req_i       (req),
      .req_credit_i(req_credit),
      .req_hold_o  (hold),
      .req_o       (offer),
      .req_data_o  (offer_data),
      .allow_i     (allow),
      .gnt_i       (gnt),
      .req2_o      (offer2),
      .req2_data_o (offer2_data),
      .allow2_i    (allow),
      .gnt2_i      (gnt2)
  );

  // The slice drops every REQ of a disabled core in its arrival cycle
  assign slice_req_valid = req_valid && !disabled[req.src[3:0]];

  // Link registers in both directions
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rej_valid_q  <= 1'b0;
      rej_q        <= '0;
      reserve_q    <= '0;
      share_held_q <= '0;
      grant_pend_q <= '0;
      unreserve_q  <= '0;
    end else begin
      rej_valid_q  <= rej_valid;
      rej_q        <= rej;
      reserve_q    <= reserve;
      share_held_q <= share_held;
      grant_pend_q <= grant_pend;
      unreserve_q  <= unreserve;
    end
  end

  // ===========================================================================
  // Core models
  // ===========================================================================

  typedef struct {
    txn_id_t txn;
    logic    pool;
  } retried_t;

  typedef struct {
    longint  due;
    int      core;
    logic    pool;
    txn_id_t txn;
    bit      granted;
  } send_t;

  int       open_count  [NumCores];
  int       next_txn    [NumCores];
  retried_t retried     [NumCores] [$];
  int       grants_held [NumCores] [2];
  send_t    send_q      [       $];
  longint   done_at     [  NumTrk];
  int       done_core   [  NumTrk];
  bit       stalled     [NumCores];
  int       off_cycles  [NumCores];
  bit       traffic_on;
  bit       hold_offers;
  int       accepted;
  int       accepted_of [NumCores];
  int       completed;
  int       retries;
  int       grants;
  int       unreserves;
  int       dropped;
  int       requests;
  int       reserves;
  int       releases;
  // Grants of each pool seen at the cores, and per core and pool the Retries not yet granted,
  // oldest first, each with the count at its arrival and its rank among the core's waiting
  // Retries. The k-th waiting Retry must be granted within k times GrantBound Grants.
  typedef struct {
    int start;
    int rank;
  } waiting_t;

  int       grant_seen    [       2];
  retried_t retry_due     [NumCores] [$];
  waiting_t retry_wait    [NumCores] [2] [$];
  int       max_window;
  int       hung_flow;
  int       live_flow;
  bit       quiet         [NumCores];

  always_comb begin
    slice_dat_room = '1;
    slice_rsp_room = '1;
    for (int core = 0; core < NumCores; core++) slice_rsp_room[core] = !quiet[core];
  end
  int       quiet_peak    [NumCores];
  int       quiet_flow;
  int       quiet_back;
  longint   live_wait_max;
  // REQ link model: a REQ chosen in one cycle reaches the slice in the next, as from the link's
  // output register, and its credit is counted back three cycles after it reaches the slice
  typedef struct {
    longint due;
    int     core;
  } credit_back_t;

  bit           next_valid;
  req_flit_t    next_flit;
  int           credits;
  credit_back_t credit_back  [       $];
  int           credit_out   [NumCores];
  int           own_load     [NumCores];
  int           rej_wait     [NumCores];
  // Cycles in which one core's entry count takes a push, a sent Retry and a discard
  int           count_triple;
  bit           share_over;
  bit           live_late;

  function automatic bit pool_of(req_op_e op);
    return (op == ReqWriteBack) || (op == ReqEvictClean);
  endfunction

  logic [  NumTrk-1:0] busy_next;
  logic [NumCores-1:0] disabled_next;

  // Trackers that complete in this cycle, and the core of each
  for (genvar trk = 0; trk < NumTrk; trk++) begin : g_trk_src
    assign trk_src[trk] = node_id_t'(done_core[trk]);
  end
  assign trk_free = busy & ~busy_next;

  // Inputs of this cycle, applied on the falling edge
  task automatic drive();
    busy       = busy_next;
    disabled   = disabled_next;
    req_valid  = next_valid;
    req        = next_flit;
    next_valid = 1'b0;
    while (credit_back.size() != 0 && credit_back[0].due <= now) begin
      credits++;
      if (credit_back[0].core >= 0) credit_out[credit_back[0].core]--;
      void'(credit_back.pop_front());
    end
    if (req_valid) begin
      credit_back.push_back('{due: now + 3, core: (int'(req.src) < NumCores) ? int'(req.src) : -1
                            });
      if (int'(req.src) < NumCores) credit_out[int'(req.src)]++;
    end
    req_credit = 5'(credits);

    // A core is held only by its own rejections and REQs in flight
    for (int core = 0; core < NumCores; core++) begin
      if (hold[core] && !disabled[core] && own_load[core] + 2 <= CoreShare) begin
        fail($sformatf(
             "core %0d held with %0d rejections and REQs of its own, share %0d",
             core,
             own_load[core],
             CoreShare
             ));
      end
    end

    if (credits > 0) begin
      int index;
      index = -1;
      send_q.shuffle();
      foreach (send_q[entry]) begin
        if (index < 0 && send_q[entry].due <= now && !stalled[send_q[entry].core] &&
            !hold[send_q[entry].core])
          index = entry;
      end
      if (index >= 0) begin
        req_flit_t flit;
        flit         = '0;
        flit.op      = send_q[index].pool ? ReqWriteBack : ReqReadShared;
        flit.src     = node_id_t'(send_q[index].core);
        flit.txn     = send_q[index].txn;
        flit.granted = send_q[index].granted;
        next_valid   = 1'b1;
        next_flit    = flit;
        credits--;
        if (!quiet[send_q[index].core] && now - send_q[index].due > live_wait_max) begin
          live_wait_max = now - send_q[index].due;
        end
        send_q.delete(index);
      end
    end

    // Core RSP outputs take the offer at random
    for (int port = 0; port < NumPorts; port++) allow[port] = chance(80);
    if (hung >= 0 && !hung_on && now >= hung_from && (hung_from == 0 || offer_held(hung))) begin
      hung_on = 1;
      $display("%s: core %0d stops at cycle %0d", test, hung, now);
    end
    if (hung_now()) allow[hung] = 1'b0;
    for (int core = 0; core < NumCores; core++) begin
      if (quiet[core]) allow[core] = 1'b0;
    end
    take_offer  = chance(66) && !hold_offers;
    take_offer2 = chance(66) && !hold_offers;
  endtask

  function automatic bit hung_now();
    return hung_on;
  endfunction

  // An offer register holds a message of hung_kind for the core
  function automatic bit offer_held(int core);
    bit first;
    bit second;
    first  = u_retry.offer_valid_q && u_retry.offer_dest_q[core] &&
             (hung_kind == "any" || (hung_kind == "grant") == (u_retry.offer_q.op == RspGrant));
    second = u_retry.offer2_valid_q && u_retry.offer2_dest_q[core] && hung_kind != "retry";
    return first || second;
  endfunction

  bit quiet_seen[NumCores];

  function automatic bit quiet_active();
    bit any;
    any = 0;
    for (int core = 0; core < NumCores; core++) any |= quiet[core];
    return any;
  endfunction

  function automatic bit quiet_back_core(int core);
    return core < NumCores && quiet_seen[core];
  endfunction

  // Rejections of a quiet core stay within its share, and no due REQ of another core waits
  // longer than LiveWait
  task automatic check_share();
    for (int core = 0; core < NumCores; core++) begin
      if (quiet[core]) begin
        if (retry_due[core].size() > quiet_peak[core]) quiet_peak[core] = retry_due[core].size();
        if (retry_due[core].size() > CoreShare && !share_over) begin
          share_over = 1;
          fail($sformatf(
               "quiet core %0d keeps %0d rejections, share %0d",
               core,
               retry_due[core].size(),
               CoreShare
               ));
        end
      end
    end
    if (quiet_active() && !live_late) begin
      foreach (send_q[entry]) begin
        if (!live_late && !quiet[send_q[entry].core] && !stalled[send_q[entry].core] &&
            now - send_q[entry].due > LiveWait) begin
          live_late = 1;
          fail($sformatf(
               "REQ of core %0d due at cycle %0d not sent after %0d cycles",
               send_q[entry].core,
               send_q[entry].due,
               LiveWait
               ));
        end
      end
    end
  endtask

  // The Grant bound holds for every core that consumes and is not disabled
  function automatic bit bound_checked(int core);
    return core != hung && !disabled[core] && !disabled_next[core];
  endfunction

  // A Retry or Grant that leaves toward a core. Those that leave in one cycle are counted in
  // the order of the first and then the second register, which is the order of the round.
  task automatic observe_offer(logic [NumPorts-1:0] dest, rsp_flit_t data);
    int core;
    int pool;
    int waited;
    core = int'(data.tgt);
    pool = int'(data.pool);
    if (core >= NumCores || !dest[core]) fail("Retry or Grant to a core not offered");
    // The manager sees the bit one cycle late, so an offer may still leave in that cycle
    if (off_cycles[core] > 1) fail($sformatf("Retry or Grant sent to disabled core %0d", core));
    if (hung_now()) begin
      if (core == hung) hung_flow++;
      else live_flow++;
    end
    if (quiet_active()) begin
      if (quiet[core]) fail($sformatf("Retry or Grant reached quiet core %0d", core));
      else quiet_flow++;
    end else if (quiet_back_core(core) && data.op == RspRetry) begin
      quiet_back++;
    end
    if (data.op == RspRetry) begin
      retries++;
      if (rej_wait[core] > 0) rej_wait[core]--;
      // Retries to one core follow the order of its rejections
      if (bound_checked(core)) begin
        if (retry_due[core].size() == 0) begin
          fail($sformatf("Retry to core %0d with no rejection waiting", core));
        end else if (retry_due[core][0].txn != data.txn ||
                     retry_due[core][0].pool != data.pool) begin
          fail($sformatf(
               "Retry to core %0d for txn %0d pool %0d, expected txn %0d pool %0d",
               core,
               data.txn,
               data.pool,
               retry_due[core][0].txn,
               retry_due[core][0].pool
               ));
        end
        if (retry_due[core].size() != 0) void'(retry_due[core].pop_front());
      end
      retry_wait[core][pool].push_back('{start: grant_seen[pool],
                                       rank: retry_wait[core][pool].size() + 1});
    end else if (data.op == RspGrant) begin
      grants++;
      grants_held[core][data.pool]++;
      grant_seen[pool]++;
      if (retry_wait[core][pool].size() != 0) begin
        waiting_t oldest;
        oldest = retry_wait[core][pool].pop_front();
        waited = grant_seen[pool] - oldest.start;
        if (bound_checked(core) && waited > GrantBound * oldest.rank) begin
          fail($sformatf(
               "core %0d granted after %0d Grants of pool %0d, rank %0d",
               core,
               waited,
               pool,
               oldest.rank
               ));
        end
        if (bound_checked(core) && oldest.rank == 1 && waited > max_window) max_window = waited;
      end else if (bound_checked(core)) begin
        fail($sformatf("Grant to core %0d pool %0d before its Retry", core, pool));
      end
    end else begin
      fail("offer is neither Retry nor Grant");
    end
  endtask

  // The oldest waiting Retry has the earliest limit. Once that many Grants have gone to other
  // cores, its own Grant can only come late.
  task automatic check_bound();
    for (int core = 0; core < NumCores; core++) begin
      for (int pool = 0; pool < 2; pool++) begin
        if (!bound_checked(core)) begin
          retry_wait[core][pool].delete();
          retry_due[core].delete();
        end else if (quiet[core] || u_retry.share_held[pool][core]) begin
          // The Grant bound holds for a core that consumes and is not at its share of the pool,
          // so it counts from the resume or the clear
          foreach (retry_wait[core][pool][entry]) begin
            retry_wait[core][pool][entry].start = grant_seen[pool];
          end
        end else if (retry_wait[core][pool].size() != 0 &&
                     grant_seen[pool] - retry_wait[core][pool][0].start >=
                     GrantBound * retry_wait[core][pool][0].rank) begin
          fail($sformatf(
               "core %0d passed over by %0d Grants of pool %0d, rank %0d",
               core,
               grant_seen[pool] - retry_wait[core][pool][0].start,
               pool,
               retry_wait[core][pool][0].rank
               ));
          retry_wait[core][pool][0].start = grant_seen[pool];
        end
      end
    end
  endtask

  // Outputs of this cycle, read once they have settled
  task automatic observe();
    // REQ taken by the slice or dropped
    if (req_valid) begin
      int core;
      core = int'(req.src);
      // A reservation is given back only while no Grant in flight needs it
      if (slice_req_valid && grant_unres) begin
        fail($sformatf("resend of core %0d after a Grant found no reservation", core));
      end
      if (!slice_req_valid) begin
        dropped++;
      end else if (acc_valid) begin
        accepted++;
        if (core < NumCores) accepted_of[core]++;
        done_at[acc_idx]   = now + pick(hold_min, hold_max);
        done_core[acc_idx] = core;
        busy_next[acc_idx] = 1'b1;
      end else if (rej_valid) begin
        retried[core].push_back('{txn: req.txn, pool: pool_of(req.op)});
        retry_due[core].push_back('{txn: req.txn, pool: pool_of(req.op)});
        rej_wait[core]++;
      end else begin
        fail("REQ neither accepted nor rejected");
      end
    end

    // What each core has of its own before this cycle's Retries leave
    for (int core = 0; core < NumCores; core++) begin
      own_load[core] = rej_wait[core] + credit_out[core];
    end

    // Retries and Grants leaving toward the cores, at most one per core and cycle
    if (gnt) observe_offer(offer, offer_data);
    if (gnt2) begin
      if (offer2_data.op != RspGrant) fail("second offer is not a Grant");
      observe_offer(offer2, offer2_data);
    end
    if (unreserve != '0) unreserves++;

    // Reservations made and given back, as the allocator sees them
    reserves += $countones(reserve);
    for (int pool = 0; pool < NumRetryPools; pool++) releases += int'(unreserve_q[pool]);

    // Tracker completions
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (busy[trk] && done_at[trk] <= now) begin
        busy_next[trk] = 1'b0;
        completed++;
        open_count[done_core[trk]]--;
      end
    end

    // Resends after a Grant, one retried request of the pool
    for (int core = 0; core < NumCores; core++) begin
      for (int pool = 0; pool < 2; pool++) begin
        if (grants_held[core][pool] > 0 && !stalled[core]) begin
          int found;
          found = -1;
          foreach (retried[core][index]) begin
            if (found < 0 && retried[core][index].pool == pool) found = index;
          end
          if (found < 0) begin
            fail($sformatf("Grant to core %0d pool %0d with nothing retried", core, pool));
            grants_held[core][pool] = 0;
          end else begin
            send_q.push_back('{due: now + pick(1, 30), core: core, pool: pool[0],
                             txn: retried[core][found].txn, granted: 1});
            retried[core].delete(found);
            grants_held[core][pool]--;
          end
        end
      end
    end

    // New requests
    if (traffic_on) begin
      for (int core = 0; core < NumCores; core++) begin
        if (!stalled[core] && open_count[core] < (quiet[core] ? quiet_open : MaxOpen) && chance(
                req_pct / 4
            )) begin
          open_count[core]++;
          requests++;
          send_q.push_back('{due: now + 1, core: core, pool: chance(25),
                           txn: txn_id_t'(next_txn[core]), granted: 0});
          next_txn[core]++;
        end
      end
    end

    for (int core = 0; core < NumCores; core++) begin
      off_cycles[core] = disabled[core] ? off_cycles[core] + 1 : 0;
      // The store discards what a disabled core left without a Retry
      if (disabled[core]) rej_wait[core] = 0;
    end
    check_bound();
    check_share();
    if (u_retry.u_store.push_i && u_retry.u_store.sent_i && u_retry.u_store.discard_o &&
        u_retry.u_store.push_core_i == u_retry.u_store.lent_core &&
        u_retry.u_store.push_core_i == u_retry.u_store.discard_core)
      count_triple++;
  endtask

  assign gnt  = (offer != '0) && take_offer;
  assign gnt2 = (offer2 != '0) && take_offer2 && !(gnt && ((offer & offer2) != '0));

  // ===========================================================================
  // Checks
  // ===========================================================================

  // Every retried request of a working core is granted, and once traffic stops every
  // tracker and reservation of the pools is free
  task automatic check_idle(string what);
    int reserved;
    reserved = 0;
    for (int trk = 0; trk < NumTrk; trk++) begin
      if (busy[trk]) fail($sformatf("%s: tracker %0d still busy", what, trk));
      if (u_alloc.rsvd_q[trk]) reserved++;
    end
    if (reserved != 0) fail($sformatf("%s: %0d reservations left in the pools", what, reserved));
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      if (u_retry.u_pool.total_q[pool] != '0 || u_retry.u_pool.owed_q[pool] != '0) begin
        fail($sformatf(
             "%s: pool %0d has %0d retries and %0d reservations counted",
             what,
             pool,
             u_retry.u_pool.total_q[pool],
             u_retry.u_pool.owed_q[pool]
             ));
      end
    end
    if (grant_pend != '0) fail($sformatf("%s: a grant is still pending", what));
    for (int core = 0; core < NumCores; core++) begin
      if (!stalled[core] && (retried[core].size() != 0 || open_count[core] != 0)) begin
        fail($sformatf(
             "%s: core %0d has %0d retried and %0d open requests",
             what,
             core,
             retried[core].size(),
             open_count[core]
             ));
      end
    end
  endtask

  task automatic run_for(int count);
    repeat (count) begin
      @(negedge clk);
      drive();
      #1;
      observe();
      now++;
    end
  endtask

  task automatic drain(string what);
    int waited;
    traffic_on = 0;
    waited = 0;
    while (waited < DrainLimit) begin
      bit idle;
      idle = (send_q.size() == 0);
      for (int core = 0; core < NumCores; core++) begin
        if (!stalled[core] && (open_count[core] != 0 || retried[core].size() != 0)) idle = 0;
      end
      for (int trk = 0; trk < NumTrk; trk++) if (busy[trk]) idle = 0;
      if (idle) break;
      run_for(1);
      waited++;
    end
    run_for(64);
    check_idle(what);
  endtask

  // Every core but the hung one finishes what it waits for once new requests stop
  task automatic wait_live(string what);
    int waited;
    bit idle;
    traffic_on = 0;
    waited = 0;
    idle = 0;
    while (!idle && waited < DrainLimit) begin
      idle = 1;
      for (int core = 0; core < NumCores; core++) begin
        if (core != hung && !stalled[core] && (open_count[core] != 0 || retried[core].size() != 0))
          idle = 0;
      end
      if (!idle) run_for(1);
      waited++;
    end
    if (!idle) begin
      for (int core = 0; core < NumCores; core++) begin
        if (core != hung && (open_count[core] != 0 || retried[core].size() != 0)) begin
          fail($sformatf(
               "%s: core %0d still has %0d retried and %0d open requests",
               what,
               core,
               retried[core].size(),
               open_count[core]
               ));
        end
      end
    end
  endtask

  // Every core that is not quiet finishes what it waits for once new requests stop
  task automatic wait_not_quiet(string what);
    int waited;
    bit idle;
    traffic_on = 0;
    waited = 0;
    idle = 0;
    while (!idle && waited < DrainLimit) begin
      idle = 1;
      for (int core = 0; core < NumCores; core++) begin
        if (!quiet[core] && (open_count[core] != 0 || retried[core].size() != 0)) idle = 0;
      end
      if (!idle) run_for(1);
      waited++;
    end
    for (int core = 0; core < NumCores; core++) begin
      if (!quiet[core] && (open_count[core] != 0 || retried[core].size() != 0)) begin
        fail($sformatf(
             "%s: core %0d still has %0d retried and %0d open requests",
             what,
             core,
             retried[core].size(),
             open_count[core]
             ));
      end
    end
  endtask

  // Some cores stop allowing on their RSP outputs and keep sending until each fills its share,
  // while the others keep their traffic. With resume the quiet cores consume again under
  // traffic, otherwise only after the others have finished.
  task automatic share_run();
    int count;
    count = 0;
    traffic_on = 1;
    run_for(cycles / 4);
    for (int index = 0; index < quiet_cores; index++) begin
      quiet[QuietList[index]]      = 1;
      quiet_seen[QuietList[index]] = 1;
    end
    $display("%s: %0d cores stop consuming at cycle %0d", test, quiet_cores, now);
    run_for(cycles / 2);
    for (int index = 0; index < quiet_cores; index++) begin
      int core;
      core = QuietList[index];
      $display("%s: quiet core %0d kept at most %0d rejections", test, core, quiet_peak[core]);
      if (quiet_peak[core] < CoreShare - 2) begin
        fail($sformatf(
             "quiet core %0d kept only %0d rejections, share %0d", core, quiet_peak[core], CoreShare
             ));
      end
      count += quiet_peak[core];
    end
    if (quiet_flow == 0) fail("no Retry or Grant reached a core that consumes");
    if (!quiet_resume) wait_not_quiet("beside the quiet cores");
    $display("%s: longest wait of a due REQ of a core that consumes %0d cycles", test,
             live_wait_max);
    for (int core = 0; core < NumCores; core++) quiet[core] = 0;
    if (quiet_resume) begin
      traffic_on = 1;
      run_for(cycles / 4);
    end
    drain("after the quiet cores consume again");
    if (quiet_back < count) begin
      fail(
          $sformatf(
          "%0d Retries reached the quiet cores after they resumed, %0d were held", quiet_back, count
          ));
    end
  endtask

  // Twelve cores stop consuming and each sends ReadShared for many new lines at once, so each
  // is held at its share. One other core then sends four reads two cycles apart, and each must
  // be accepted within ServeWait cycles, its Retry, Grant and resend included.
  task automatic share_many_run();
    longint sent_at;
    int     served;
    int     waited;
    hold_min = 200;
    hold_max = 200;
    for (int core = 0; core < ManyCores; core++) begin
      quiet[core]      = 1;
      quiet_seen[core] = 1;
      for (int read = 0; read < ManyReads; read++) begin
        open_count[core]++;
        requests++;
        send_q.push_back('{due: now + 1, core: core, pool: 0, txn: txn_id_t'(next_txn[core]),
                         granted: 0});
        next_txn[core]++;
      end
    end
    run_for(60);

    sent_at = now;
    served  = accepted_of[ManyCore];
    for (int read = 0; read < 4; read++) begin
      open_count[ManyCore]++;
      requests++;
      send_q.push_back('{due: now + 1, core: ManyCore, pool: 0,
                       txn: txn_id_t'(next_txn[ManyCore]), granted: 0});
      next_txn[ManyCore]++;
      run_for(2);
    end
    waited = 0;
    while (accepted_of[ManyCore] - served < 4 && waited < ServeWait) begin
      run_for(1);
      waited++;
    end
    $display("%s: core %0d had %0d of its 4 reads accepted %0d cycles after the first", test,
             ManyCore, accepted_of[ManyCore] - served, now - sent_at);
    if (accepted_of[ManyCore] - served < 4) begin
      fail($sformatf(
           "core %0d had %0d of its 4 reads accepted within %0d cycles",
           ManyCore,
           accepted_of[ManyCore] - served,
           ServeWait
           ));
    end
    for (int core = 0; core < ManyCores; core++) begin
      $display("%s: stalled core %0d keeps %0d rejections", test, core, retry_due[core].size());
    end

    for (int core = 0; core < NumCores; core++) quiet[core] = 0;
    drain("after the stalled cores consume again");
    if (quiet_back < ManyCores) fail("the stalled cores got no Retry after they resumed");
  endtask

  // A core stops sending and is disabled some cycles later, as a timeout would, so Grants
  // pile up for it. Or it is disabled first and sends for a few more cycles, so the slice
  // drops its requests and resends.
  task automatic stall_and_disable(int core);
    if (chance(50)) begin
      stalled[core] = 1;
      run_for(pick(0, 200));
      disabled_next[core] = 1'b1;
    end else begin
      disabled_next[core] = 1'b1;
      run_for(pick(1, 20));
      stalled[core] = 1;
    end
  endtask

  // A core is disabled while a resend after a Grant is on its way, which the slice then drops
  task automatic disable_during_resend(int core);
    int waited;
    bit found;
    waited = 0;
    found  = 0;
    while (!found && waited < 5000) begin
      foreach (send_q[entry]) if (send_q[entry].core == core && send_q[entry].granted) found = 1;
      if (!found) run_for(1);
      waited++;
    end
    if (!found) fail($sformatf("core %0d was never granted", core));
    disabled_next[core] = 1'b1;
    run_for(40);
    stalled[core] = 1;
  endtask

  // A core stops with Grants in hand while the others finish, so its reservations find no
  // other retried core when it is disabled
  task automatic stall_alone(int core);
    stalled[core] = 1;
    run_for(200);
    traffic_on = 0;
    run_for(3000);
    disabled_next[core] = 1'b1;
    traffic_on = 1;
  endtask

  // A pool is filled one request a cycle in order, the first core taking half the entries and
  // each next core half of those left, so that no fill request finds its core at its share of
  // the pool while the slice limits each core to fewer entries than the pool has free
  task automatic fill_pool(int pool, int size, int offset);
    int left;
    int sent;
    int index;
    left  = size;
    sent  = 0;
    index = 0;
    while (left > 0) begin
      int take;
      int core;
      take = (left / 2 > 0) ? left / 2 : 1;
      core = FillList[index];
      repeat (take) begin
        open_count[core]++;
        requests++;
        send_q.push_back('{due: now + 1 + offset + sent, core: core, pool: pool[0],
                         txn: txn_id_t'(next_txn[core]), granted: 0});
        next_txn[core]++;
        sent++;
      end
      left -= take;
      index++;
    end
  endtask

  // Two rejections of one core, the first in the offer register and the second still queued,
  // both reserved for. The offer is held, so the queued one is discarded at the head when the
  // core is disabled, in the same cycle as its sent retry is cleared.
  task automatic drop_reserved(int core);
    int held;
    int fill_held;
    int saved_min;
    int saved_max;
    saved_min   = hold_min;
    saved_max   = hold_max;
    hold_offers = 1;
    hold_min    = 400;
    hold_max    = 400;

    // Fill the general pool
    fill_pool(0, Cfg.TrkGen, 0);
    run_for(Cfg.TrkGen + 100);

    // Rejected while the pool is full
    repeat (2) begin
      open_count[core]++;
      requests++;
      send_q.push_back('{due: now + 1, core: core, pool: 0, txn: txn_id_t'(next_txn[core]),
                       granted: 0});
      next_txn[core]++;
    end
    run_for(40);
    if (retried[core].size() != 2) begin
      fail($sformatf("core %0d has %0d rejections, 2 wanted", core, retried[core].size()));
    end

    // Reserved for once the fill completes
    run_for(400);
    held = reserves - releases - fill_held;
    if (held != 2) fail($sformatf("%0d reservations held before the disable, 2 wanted", held));

    // Released within 16 cycles of the bit
    stalled[core] = 1;
    disabled_next[core] = 1'b1;
    run_for(17);
    held = reserves - releases - fill_held;
    if (held != 0) fail($sformatf("%0d reservations held 16 cycles after the disable", held));

    hold_offers = 0;
    hold_min    = saved_min;
    hold_max    = saved_max;
  endtask

  // A core holds a Grant for every entry of both pools when it is disabled, the most that one
  // slice can hold for it, and every reservation must be back within 16 cycles of the bit
  task automatic release_limit(int core);
    int held;
    int waited;
    int saved_min;
    int saved_max;
    saved_min = hold_min;
    saved_max = hold_max;
    hold_min  = 300;
    hold_max  = 300;

    // Fill both pools from other cores
    fill_pool(0, Cfg.TrkGen, 0);
    fill_pool(1, Cfg.TrkWb, Cfg.TrkGen);
    run_for(Cfg.TrkGen + Cfg.TrkWb + 80);

    // One rejection per entry, all of the same core
    for (int entry = 0; entry < Cfg.TrkGen + Cfg.TrkWb; entry++) begin
      open_count[core]++;
      requests++;
      send_q.push_back('{due: now + 1, core: core, pool: (entry >= Cfg.TrkGen),
                       txn: txn_id_t'(next_txn[core]), granted: 0});
      next_txn[core]++;
    end
    waited = 0;
    while (retried[core].size() != Cfg.TrkGen + Cfg.TrkWb && waited < 2000) begin
      run_for(1);
      waited++;
    end
    if (retried[core].size() != Cfg.TrkGen + Cfg.TrkWb) begin
      fail($sformatf(
           "core %0d has %0d rejections, %0d wanted",
           core,
           retried[core].size(),
           Cfg.TrkGen + Cfg.TrkWb
           ));
    end

    // The core keeps its Grants, one per entry of each pool
    stalled[core] = 1;
    waited = 0;
    while ((grants_held[core][0] != Cfg.TrkGen || grants_held[core][1] != Cfg.TrkWb) &&
           waited < 2000) begin
      run_for(1);
      waited++;
    end
    held = $countones(u_alloc.rsvd_q);
    if (grants_held[core][0] != Cfg.TrkGen || grants_held[core][1] != Cfg.TrkWb ||
        held != Cfg.TrkGen + Cfg.TrkWb) begin
      fail($sformatf(
           "core %0d holds %0d and %0d Grants and %0d reservations before the disable",
           core,
           grants_held[core][0],
           grants_held[core][1],
           held
           ));
    end

    // Disabled: the bit reaches the manager in the first cycle below
    disabled_next[core] = 1'b1;
    waited = 0;
    while ($countones(
        u_alloc.rsvd_q
    ) != 0 && waited < 200) begin
      run_for(1);
      waited++;
    end
    $display("%s: %0d reservations released %0d cycles after the disable", test,
             Cfg.TrkGen + Cfg.TrkWb, waited);
    if (waited > 17) begin
      fail($sformatf("reservations released %0d cycles after the disable, 16 allowed", waited - 1));
    end

    hold_min = saved_min;
    hold_max = saved_max;
  endtask

  // Software resets the core, so what it waited for is forgotten, and clears the bit
  task automatic enable_again(int core);
    retried[core].delete();
    grants_held[core][0] = 0;
    grants_held[core][1] = 0;
    open_count[core] = 0;
    for (int entry = send_q.size() - 1; entry >= 0; entry--) begin
      if (send_q[entry].core == core) send_q.delete(entry);
    end
    disabled_next[core] = 1'b0;
    stalled[core] = 0;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("req_pct=%d", req_pct));
    void'($value$plusargs("hung=%d", hung));
    void'($value$plusargs("hung_from=%d", hung_from));
    void'($value$plusargs("hung_kind=%s", hung_kind));
    void'($value$plusargs("quiet_cores=%d", quiet_cores));
    void'($value$plusargs("quiet_open=%d", quiet_open));
    void'($value$plusargs("quiet_resume=%d", quiet_resume));
    req_valid     = 1'b0;
    req           = '0;
    next_valid    = 1'b0;
    next_flit     = '0;
    credits       = Cfg.XbarReqDepth;
    req_credit    = 5'(Cfg.XbarReqDepth);
    busy          = '0;
    busy_next     = '0;
    allow         = '0;
    take_offer    = 1'b0;
    take_offer2   = 1'b0;
    disabled      = '0;
    disabled_next = '0;
    traffic_on    = 0;
    hold_offers   = 0;
    reserves      = 0;
    releases      = 0;
    accepted      = 0;
    completed     = 0;
    retries       = 0;
    grants        = 0;
    unreserves    = 0;
    dropped       = 0;
    requests      = 0;
    max_window    = 0;
    hung_flow     = 0;
    live_flow     = 0;
    quiet_flow    = 0;
    quiet_back    = 0;
    live_wait_max = 0;
    share_over    = 0;
    count_triple  = 0;
    live_late     = 0;
    grant_seen    = '{0, 0};
    for (int core = 0; core < NumCores; core++) begin
      open_count[core]     = 0;
      accepted_of[core]    = 0;
      next_txn[core]       = 0;
      grants_held[core][0] = 0;
      grants_held[core][1] = 0;
      stalled[core]        = 0;
      off_cycles[core]     = 0;
      quiet[core]          = 0;
      quiet_seen[core]     = 0;
      quiet_peak[core]     = 0;
      credit_out[core]     = 0;
      rej_wait[core]       = 0;
      own_load[core]       = 0;
    end
    for (int trk = 0; trk < NumTrk; trk++) begin
      done_at[trk]   = 0;
      done_core[trk] = 0;
    end
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    case (test)
      // Heavy traffic with no core disabled
      "no_disable": begin
        traffic_on = 1;
        run_for(cycles);
        drain("no core disabled");
      end
      // Cores stop and are disabled while they hold retries, reservations and Grants, and the
      // others keep retrying; later every core is enabled again
      "release": begin
        traffic_on = 1;
        run_for(cycles / 4);
        stall_alone(5);
        stall_and_disable(3);
        run_for(cycles / 4);
        disable_during_resend(7);
        stall_and_disable(9);
        stall_and_disable(12);
        stall_and_disable(0);
        run_for(cycles / 4);
        drain("six cores disabled");
        enable_again(3);
        enable_again(9);
        enable_again(12);
        enable_again(0);
        enable_again(5);
        enable_again(7);
        traffic_on = 1;
        run_for(cycles / 4);
        drain("cores enabled again");
        if (unreserves == 0) fail("no reservation was given back");
        if (dropped == 0) fail("no request of a disabled core reached the slice");
      end
      // A queued rejection that holds a reservation is dropped, then traffic resumes
      "drop_reserved": begin
        drop_reserved(6);
        enable_again(6);
        traffic_on = 1;
        run_for(cycles);
        drain("after the dropped rejection");
      end
      // Every entry of both pools reserved for one core when it is disabled
      "release_limit": begin
        release_limit(10);
        drain("after the release at the limit");
        enable_again(10);
        traffic_on = 1;
        run_for(cycles);
        drain("after the core is enabled again");
      end
      // One core's RSP output stops allowing for good while every core keeps its traffic, and
      // the other cores' Retries and Grants must still flow within the Grant bound. The core is
      // disabled at the end, which releases what it was owed.
      "hung_rsp": begin
        if (hung < 0 || hung >= NumCores) fail("hung_rsp needs +hung=<core>");
        traffic_on = 1;
        run_for(cycles);
        if (!hung_on) begin
          fail($sformatf("no %s offer for core %0d was held to stop it", hung_kind, hung));
        end
        if (live_flow == 0) fail("no Retry or Grant reached another core");
        wait_live("behind the hung core");
        $display("%s: %0d Retries and Grants to other cores, %0d to core %0d after it hung", test,
                 live_flow, hung_flow, hung);
        if (hung_flow != 0) begin
          fail($sformatf("%0d Retries and Grants reached hung core %0d", hung_flow, hung));
        end
        stalled[hung] = 1;
        disabled_next[hung] = 1'b1;
        drain("after the hung core is disabled");
      end
      // Cores that stop consuming fill their shares of the store and no more, and hold back
      // no REQ, Retry or Grant of the other cores
      "share": begin
        if (quiet_cores < 1 || quiet_cores > 3) fail("share needs +quiet_cores=1 to 3");
        share_run();
      end
      // Twelve cores at their share, and one core whose REQs and resends keep reaching the slice
      "share_many": begin
        share_many_run();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (retries == 0 || grants == 0) fail("no Retry or no Grant was sent");
    $display("%s: at most %0d Grants of a pool from a first Retry to its Grant", test, max_window);
    $display("%s: %0d cycles with a push, a sent Retry and a discard of one core", test,
             count_triple);
    if (errors == 0) begin
      $display(
          "TEST PASSED %s: %0d requests, %0d accepted, %0d retries, %0d grants, %0d given back, %0d dropped",
          test, requests, accepted, retries, grants, unreserves, dropped);
    end
    $finish;
  end

endmodule
