// =============================================================================
// tb_egress.sv : Slice link egress unit testbench
// =============================================================================

module tb_egress;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgFull;
  localparam int NumNodes = NodeIoBase + MaxIo;
  localparam int DatCap = link_dat_cap(Cfg);
  localparam int RspCap = link_rsp_cap(Cfg);
  localparam int DatShared = Cfg.XbarDatDepth;
  localparam int RspShared = Cfg.XbarRspDepth;
  localparam int EgrLines = 6;
  localparam int PassPush = 8;
  localparam int PassResult = 5;
  localparam int FillLate = 2;
  localparam int PipeDone = 5;
  localparam int PipeCancel = 4;
  localparam int Late = 1;
  localparam int DrainLimit = 5000;

  // Rates that the stalled-port test requires of the other ports
  localparam real DatRateMin = 0.90;
  localparam real RspRateMin = 0.75;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test = "random";
  int    cycles = 20000;
  int    credit_pct = 90;
  int    gap_pct = 10;
  int    stall_pct = 0;
  int    disable_every = 0;
  int    errors = 0;
  int    checks = 0;
  int    cycle = 0;
  bit    traffic = 1'b1;

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED %s (cycle %0d): %s", test, cycle, message);
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic bit port_used(int port);
    return (port < int'(Cfg.NumCores)) ||
           ((port >= int'(NodeIoBase)) && (port < int'(NodeIoBase + Cfg.NumIo)));
  endfunction

  function automatic node_id_t random_port();
    int port;
    do port = $urandom_range(NumNodes - 1); while (!port_used(port));
    return node_id_t'(port);
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  core_vec_t disabled = '0;
  logic      pass_valid = 1'b0;
  pass_req_t pass = '0;
  logic      res_valid = 1'b0;
  pass_res_t res = '0;
  logic      fill_take = 1'b0;
  node_id_t  fill_src = '0;
  logic      push_valid = 1'b0;
  logic      push_claim = 1'b0;
  node_id_t  push_tgt = '0;
  logic      push_one_beat = 1'b0;
  port_vec_t dat_room;
  port_vec_t rsp_room;
  logic      pipe_rsv = 1'b0;
  logic      pipe_cancel = 1'b0;
  logic      pipe_rsv_ok;
  logic      pipe_valid = 1'b0;
  rsp_flit_t pipe_rsp = '0;
  logic      trk_valid = 1'b0;
  rsp_flit_t trk_rsp = '0;
  logic      trk_ready;
  logic      egr_valid = 1'b0;
  dat_flit_t egr_beat = '0;
  logic      egr_ready;
  port_vec_t rsp_credit = '0;
  port_vec_t dat_credit = '0;
  logic      rsp_valid;
  rsp_flit_t rsp;
  logic      dat_valid;
  dat_flit_t dat;

  crw_slice_egress #(
      .Cfg       (Cfg),
      .rsp_t     (rsp_flit_t),
      .dat_t     (dat_flit_t),
      .pass_req_t(pass_req_t),
      .pass_res_t(pass_res_t)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .disabled_i     (disabled),
      .pass_valid_i   (pass_valid),
      .pass_i         (pass),
      .res_valid_i    (res_valid),
      .res_i          (res),
      .fill_take_i    (fill_take),
      .fill_src_i     (fill_src),
      .push_valid_i   (push_valid),
      .push_claim_i   (push_claim),
      .push_tgt_i     (push_tgt),
      .push_one_beat_i(push_one_beat),
      .dat_room_o     (dat_room),
      .rsp_room_o     (rsp_room),
      .pipe_rsv_i     (pipe_rsv),
      .pipe_cancel_i  (pipe_cancel),
      .pipe_rsv_ok_o  (pipe_rsv_ok),
      .pipe_valid_i   (pipe_valid),
      .pipe_rsp_i     (pipe_rsp),
      .trk_valid_i    (trk_valid),
      .trk_rsp_i      (trk_rsp),
      .trk_ready_o    (trk_ready),
      .egr_valid_i    (egr_valid),
      .egr_beat_i     (egr_beat),
      .egr_ready_o    (egr_ready),
      .rsp_credit_i   (rsp_credit),
      .dat_credit_i   (dat_credit),
      .rsp_valid_o    (rsp_valid),
      .rsp_o          (rsp),
      .dat_valid_o    (dat_valid),
      .dat_o          (dat)
  );

  function automatic bit to_disabled(node_id_t tgt, core_vec_t off);
    return (tgt < node_id_t'(MaxCores)) && off[tgt[CoreIdxWidth-1:0]];
  endfunction

  // ===========================================================================
  // Count model
  // ===========================================================================

  // The owed counts take every release, cancel and pushed beat one cycle
  // after it (Late), and the shared part of the room is tested on the counts
  // before the last credits (the credited entries are kept in *_back)
  int dat_owe [NumNodes];
  int rsp_owe [NumNodes];
  int dat_back[NumNodes];
  int rsp_back[NumNodes];
  int dat_link[NumNodes];
  int rsp_link[NumNodes];
  int dat_held[NumNodes];
  int rsp_held[NumNodes];
  bit stalled [NumNodes];

  function automatic int excess(int value, int own);
    return (value > own) ? value - own : 0;
  endfunction

  function automatic bit fits(int owe[NumNodes], int back[NumNodes], int port, int need, int own,
                              int cap, int shared);
    int used;
    int uncredited;
    used = 0;
    for (int index = 0; index < NumNodes; index++) used += excess(owe[index] + back[index], own);
    if (owe[port] + need <= own) return 1'b1;
    uncredited = owe[port] + back[port];
    return (owe[port] + need <= cap) && (used - excess(
        uncredited, own
    ) + excess(
        uncredited + need, own
    ) <= shared);
  endfunction

  // Reservation releases and scheduled pipe events, by cycle
  typedef struct packed {
    logic     one_beat;
    logic     claim;
    node_id_t tgt;
  } push_t;

  pass_res_t res_at            [int];

  node_id_t  release_at        [int] [$];
  push_t     push_at           [int] [$];
  push_t     owe_add_at        [int] [$];
  node_id_t  unreserve_at      [int] [$];
  node_id_t  done_at           [int] [$];
  node_id_t  cancel_at         [int] [$];
  int        lines_pending = 0;
  bit        fill_now = 1'b0;
  bit        trk_taken = 1'b0;
  bit        phase_odd = 1'b0;

  // The pipe's phase, even in the first cycle after reset
  always @(posedge clk) phase_odd <= rst_n && !phase_odd;

  // Data egress model, one beat per cycle from its head
  dat_flit_t egr_fifo           [       $];
  int        egr_fifo_lines = 0;
  bit        drop_open = 1'b0;
  bit        send_open = 1'b0;

  // RSP queue model, for the check that its head never waits
  rsp_flit_t rspq_model         [       $];

  // Statistics
  int        dat_commits        [NumNodes];
  int        rsp_commits        [NumNodes];
  int        dat_sent = 0;
  int        dat_dropped = 0;
  int        rsp_sent = 0;
  int        rsp_dropped = 0;
  int        beats_pushed = 0;
  int        rsp_queued = 0;
  int        window_start = 0;
  int        window_dat = 0;
  int        window_rsp = 0;
  int        room_checks = 0;
  core_vec_t disabled_seen = '0;

  // ===========================================================================
  // Stimulus, driven after the falling edge
  // ===========================================================================

  function automatic pass_req_t make_pass(node_id_t src, bit rsp_kind);
    pass_req_t made;
    made         = '0;
    made.req.src = src;
    made.req.op  = rsp_kind ? ReqEvictClean : ReqReadShared;
    made.phase   = PhDecide;
    return made;
  endfunction

  function automatic node_id_t pick_port(port_vec_t room);
    node_id_t port;
    for (int tries = 0; tries < 8; tries++) begin
      port = random_port();
      if (room[port]) return port;
    end
    return '1;
  endfunction

  task automatic drive();
    node_id_t port;
    bit       even;
    bit       late_busy;
    even          = !phase_odd;
    pass_valid    = 1'b0;
    pass          = '0;
    pipe_rsv      = 1'b0;
    fill_take     = 1'b0;
    fill_src      = '0;
    push_valid    = 1'b0;
    push_claim    = 1'b0;
    push_tgt      = '0;
    res_valid     = 1'b0;
    res           = '0;
    push_one_beat = 1'b0;
    pipe_valid    = 1'b0;
    pipe_rsp      = '0;
    pipe_cancel   = 1'b0;
    fill_now      = 1'b0;

    // Pushes and pipe completions scheduled by earlier commitments
    if (push_at.exists(cycle) && push_at[cycle].size() != 0) begin
      push_valid    = 1'b1;
      push_claim    = push_at[cycle][0].claim;
      push_tgt      = push_at[cycle][0].tgt;
      push_one_beat = push_at[cycle][0].one_beat;
    end
    if (res_at.exists(cycle)) begin
      res_valid = 1'b1;
      res       = res_at[cycle];
    end
    if (done_at.exists(cycle)) begin
      pipe_valid   = 1'b1;
      pipe_rsp     = '0;
      pipe_rsp.op  = RspComp;
      pipe_rsp.tgt = done_at[cycle][0];
      pipe_rsp.txn = txn_id_t'($urandom);
    end
    if (cancel_at.exists(cycle)) pipe_cancel = 1'b1;

    // A pass in an even cycle: a read that takes a line, or an EvictClean
    // that takes a response slot
    if (traffic && even && !chance(gap_pct)) begin
      if (chance(60)) begin
        port = pick_port(dat_room);
        if (port != '1 && lines_pending + egr_fifo_lines < EgrLines) begin
          pass_valid = 1'b1;
          pass       = make_pass(port, 1'b0);
        end
      end else if (pipe_rsv_ok) begin
        port = pick_port(rsp_room);
        if (port != '1) begin
          pass_valid = 1'b1;
          pass       = make_pass(port, 1'b1);
          pipe_rsv   = 1'b1;
        end
      end
    end

    // A fill in an odd cycle
    late_busy = push_at.exists(cycle) && push_at[cycle].size() != 0;
    if (traffic && !even && !chance(gap_pct) && chance(70)) begin
      port = pick_port(dat_room);
      if (port != '1 && lines_pending + egr_fifo_lines < EgrLines) begin
        fill_take = 1'b1;
        fill_src  = port;
        if (!late_busy && chance(50)) begin
          fill_now      = 1'b1;
          push_valid    = 1'b1;
          push_claim    = test != "stalled_port" && chance(10);
          push_tgt      = port;
          push_one_beat = 1'b0;
        end
      end
    end

    // Tracker responses. One whose port has no room is withdrawn at times,
    // as the tracker does.
    if (trk_taken) trk_valid = 1'b0;
    trk_taken = 1'b0;
    if (trk_valid && !rsp_room[trk_rsp.tgt] && chance(50)) trk_valid = 1'b0;
    if (!trk_valid && traffic && !chance(gap_pct)) begin
      port = chance(80) ? pick_port(rsp_room) : random_port();
      if (port != '1) begin
        trk_valid    = 1'b1;
        trk_rsp      = '0;
        trk_rsp.op   = chance(50) ? RspDbid : RspComp;
        trk_rsp.tgt  = port;
        trk_rsp.txn  = txn_id_t'(rsp_queued);
        trk_rsp.dbid = dbid_t'($urandom);
      end
    end

    // Data egress head
    egr_valid  = egr_fifo.size() != 0;
    egr_beat   = egr_valid ? egr_fifo[0] : '0;

    // Link credits for entries that the ports took in the last cycle
    dat_credit = '0;
    rsp_credit = '0;
    for (int node = 0; node < NumNodes; node++) begin
      if (!port_used(node) || stalled[node]) continue;
      if (dat_held[node] > 0 && chance(credit_pct)) begin
        dat_credit[node] = 1'b1;
        dat_held[node]--;
      end
      if (rsp_held[node] > 0 && chance(credit_pct)) begin
        rsp_credit[node] = 1'b1;
        rsp_held[node]--;
      end
    end

    // Cores are disabled one by one and never enabled again
    if (disable_every != 0 && cycle % disable_every == disable_every - 1)
      disabled[$urandom_range(MaxCores-1)] = 1'b1;
  endtask

  // ===========================================================================
  // Checks and model updates, before the rising edge
  // ===========================================================================

  function automatic void add_line(node_id_t tgt, bit one_beat);
    dat_flit_t beat;
    beat      = '0;
    beat.op   = DatCompData;
    beat.tgt  = tgt;
    beat.txn  = txn_id_t'(beats_pushed);
    beat.last = one_beat;
    beat.data = beat_t'({$urandom, $urandom});
    egr_fifo.push_back(beat);
    beats_pushed++;
    if (!one_beat) begin
      beat.beat = 1'b1;
      beat.last = 1'b1;
      beat.data = beat_t'({$urandom, $urandom});
      egr_fifo.push_back(beat);
      beats_pushed++;
    end
    egr_fifo_lines++;
  endfunction

  dat_flit_t open_beat;

  task automatic check_and_update();
    pass_kind_t kind;
    bit         drop;
    int         used;
    int         dat_link_start  [NumNodes];
    int         rsp_link_start  [NumNodes];
    bit         send_open_start;
    node_id_t   open_tgt_start;

    dat_link_start  = dat_link;
    rsp_link_start  = rsp_link;
    send_open_start = send_open;
    open_tgt_start  = open_beat.tgt;

    // Room outputs against the model of the counts at the start of the cycle
    for (int node = 0; node < NumNodes; node++) begin
      bit want_dat;
      bit want_rsp;
      if (!port_used(node)) begin
        if (dat_room[node] || rsp_room[node]) fail($sformatf("room for absent port %0d", node));
        continue;
      end
      want_dat = fits(dat_owe, dat_back, node, 2, LinkDatOwn, DatCap, DatShared) ||
          disabled_seen[node%16] && (node < MaxCores);
      want_rsp = fits(rsp_owe, rsp_back, node, 2, LinkRspOwn, RspCap, RspShared) ||
          disabled_seen[node%16] && (node < MaxCores);
      room_checks++;
      if (dat_room[node] !== want_dat)
        fail($sformatf(
             "DAT room of port %0d is %b, owed %0d, model %b",
             node,
             dat_room[node],
             dat_owe[node],
             want_dat
             ));
      if (rsp_room[node] !== want_rsp)
        fail($sformatf(
             "RSP room of port %0d is %b, owed %0d, model %b",
             node,
             rsp_room[node],
             rsp_owe[node],
             want_rsp
             ));
    end

    // The data egress never waits, and passes every beat that it does not drop
    if (egr_valid && !egr_ready) fail($sformatf("data egress waits for port %0d", egr_beat.tgt));
    drop = drop_open || (!send_open && to_disabled(egr_beat.tgt, disabled));
    if (egr_valid && egr_ready) begin
      checks++;
      if (dat_valid !== !drop)
        fail($sformatf("beat to port %0d valid %b, drop %b", egr_beat.tgt, dat_valid, drop));
      if (dat_valid && dat !== egr_beat) fail("beat changed on its way to the link");
      send_open = !drop && !egr_beat.last;
      open_beat = egr_beat;
      drop_open = drop && !egr_beat.last;
      if (egr_beat.last) egr_fifo_lines--;
      void'(egr_fifo.pop_front());
      if (drop) dat_dropped++;
    end else if (dat_valid) fail("beat on the link with no beat offered");

    // The RSP queue head never waits
    if (rspq_model.size() != 0) begin
      checks++;
      if (to_disabled(rspq_model[0].tgt, disabled)) begin
        if (rsp_valid) fail("response sent to a disabled core");
        rsp_dropped++;
      end else if (!rsp_valid) begin
        fail($sformatf("RSP head for port %0d waits", rspq_model[0].tgt));
      end else if (rsp !== rspq_model[0]) begin
        fail("RSP out of order");
      end
      if (!to_disabled(rspq_model[0].tgt, disabled) && !rsp_valid) begin
        // keep the head, so later checks see the stall once
      end else begin
        void'(rspq_model.pop_front());
      end
    end else if (rsp_valid) fail("RSP sent from an empty queue");

    // Link buffers, as the crossbar holds them
    if (dat_valid) begin
      dat_link[dat.tgt]++;
      dat_held[dat.tgt]++;
      dat_sent++;
      if (cycle >= window_start) window_dat += (dat.tgt == node_id_t'(3)) ? 0 : 1;
    end
    if (rsp_valid) begin
      rsp_link[rsp.tgt]++;
      rsp_held[rsp.tgt]++;
      rsp_sent++;
      if (cycle >= window_start) window_rsp += (rsp.tgt == node_id_t'(3)) ? 0 : 1;
    end
    used = 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (dat_held[node] > DatCap)
        fail($sformatf("port %0d holds %0d DAT beats in the link", node, dat_held[node]));
      used += excess(dat_held[node], LinkDatOwn);
    end
    if (used > DatShared) fail($sformatf("DAT shared part holds %0d beats", used));
    used = 0;
    for (int node = 0; node < NumNodes; node++) begin
      if (rsp_held[node] > RspCap)
        fail($sformatf("port %0d holds %0d responses in the link", node, rsp_held[node]));
      used += excess(rsp_held[node], LinkRspOwn);
    end
    if (used > RspShared) fail($sformatf("RSP shared part holds %0d responses", used));

    // Commitments and pushes
    kind = pass_kind_of(pass);
    if (pass_valid) begin
      pass_res_t outcome;
      int        pick;
      outcome     = '0;
      outcome.trk = pass.trk;
      pick        = $urandom_range(99);
      if (kind.egr && (test == "stalled_port" || pick < 70)) begin
        // a hit, pushed in P8, at times claimed by the merge buffer
        outcome.status  = PassDone;
        outcome.exp_dlv = 1'b1;
        push_at[cycle+PassPush].push_back('{one_beat: test != "stalled_port" && chance(10),
                                          claim: 1'b0, tgt: pass.req.src});
        lines_pending++;
        release_at[cycle+PassPush+Late].push_back(pass.req.src);
      end else if (kind.egr && pick < 80) begin
        // a merge's read, whose line the merge buffer takes
        outcome.status = PassDone;
        push_at[cycle+PassPush].push_back('{one_beat: 1'b0, claim: 1'b1, tgt: pass.req.src});
        release_at[cycle+PassResult+Late].push_back(pass.req.src);
      end else begin
        // a miss, an abort or a read that waits for snoops
        outcome.status   = (pick < 90) ? PassDone : PassAbort;
        outcome.exp_dlv  = chance(50);
        outcome.exp_fill = outcome.exp_dlv && chance(80);
        if (outcome.exp_dlv && !outcome.exp_fill && outcome.status == PassDone)
          outcome.status = PassAbort;
        if (kind.egr) release_at[cycle+PassResult+Late].push_back(pass.req.src);
      end
      res_at[cycle+PassResult] = outcome;
    end
    if (pass_valid && kind.egr) begin
      dat_owe[pass.req.src] += 2;
      dat_commits[pass.req.src]++;
    end
    if (pipe_rsv) begin
      rsp_owe[pass.req.src] += 1;
      rsp_commits[pass.req.src]++;
      if (test == "stalled_port" || chance(80)) done_at[cycle+PipeDone].push_back(pass.req.src);
      else cancel_at[cycle+PipeCancel].push_back(pass.req.src);
    end
    if (fill_take) begin
      dat_owe[fill_src] += 2;
      dat_commits[fill_src]++;
      if (fill_now) begin
        release_at[cycle+Late].push_back(fill_src);
      end else begin
        push_at[cycle+FillLate].push_back(
            '{one_beat: 1'b0, claim: test != "stalled_port" && chance(10), tgt: fill_src});
        release_at[cycle+FillLate+Late].push_back(fill_src);
        lines_pending++;
      end
    end
    if (push_valid) begin
      if (!push_claim) begin
        owe_add_at[cycle+Late].push_back('{one_beat: push_one_beat, claim: 1'b0, tgt: push_tgt});
        add_line(push_tgt, push_one_beat);
      end
      if (!fill_now) begin
        if (!push_at[cycle][0].claim || phase_odd) lines_pending--;
        void'(push_at[cycle].pop_front());
      end
    end
    res_at.delete(cycle);
    if (release_at.exists(cycle)) begin
      foreach (release_at[cycle][k]) dat_owe[release_at[cycle][k]] -= 2;
      release_at.delete(cycle);
    end
    if (owe_add_at.exists(cycle)) begin
      foreach (owe_add_at[cycle][k])
      dat_owe[owe_add_at[cycle][k].tgt] += owe_add_at[cycle][k].one_beat ? 1 : 2;
      owe_add_at.delete(cycle);
    end
    if (cancel_at.exists(cycle)) begin
      unreserve_at[cycle+Late].push_back(cancel_at[cycle][0]);
      cancel_at.delete(cycle);
    end
    if (unreserve_at.exists(cycle)) begin
      rsp_owe[unreserve_at[cycle][0]] -= 1;
      unreserve_at.delete(cycle);
    end
    if (done_at.exists(cycle)) begin
      rspq_model.push_back(pipe_rsp);
      rsp_queued++;
      done_at.delete(cycle);
      if (trk_ready) fail("tracker response taken beside a pipe completion");
    end
    if (trk_valid && trk_ready) begin
      if (!rsp_room[trk_rsp.tgt]) fail("tracker response taken with no room");
      rsp_owe[trk_rsp.tgt] += 1;
      rsp_commits[trk_rsp.tgt]++;
      rspq_model.push_back(trk_rsp);
      rsp_queued++;
      trk_taken = 1'b1;
    end
    push_at.delete(cycle);

    // Credits
    for (int node = 0; node < NumNodes; node++) begin
      dat_back[node] = dat_credit[node];
      rsp_back[node] = rsp_credit[node];
      if (dat_credit[node]) begin
        dat_owe[node]--;
        dat_link[node]--;
      end
      if (rsp_credit[node]) begin
        rsp_owe[node]--;
        rsp_link[node]--;
      end
    end

    // A core disabled in the last cycle is owed what its link held at the
    // start of this cycle, and the beat that a started line can still send it
    for (int node = 0; node < MaxCores; node++) begin
      if (disabled_seen[node]) begin
        dat_back[node] = 0;
        rsp_back[node] = 0;
        dat_owe[node] = dat_link_start[node] +
                        ((send_open_start && open_tgt_start == node_id_t'(node)) ? 1 : 0);
        rsp_owe[node] = rsp_link_start[node];
      end
    end
    disabled_seen = disabled;
  endtask

  always begin
    @(negedge clk);
    if (rst_n) drive();
    #4;
    if (rst_n) check_and_update();
    cycle++;
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  int stall_port = 3;

  // Ports that stop taking messages for a while and then go on
  always @(negedge clk) begin
    if (rst_n && stall_pct != 0 && traffic) begin
      for (int node = 0; node < NumNodes; node++) begin
        if (chance(1) && ($urandom_range(999) < 10 * stall_pct)) stalled[node] = !stalled[node];
      end
    end
  end

  function automatic bit drained();
    for (int node = 0; node < NumNodes; node++) begin
      if (dat_link[node] != 0 || rsp_link[node] != 0 || dat_held[node] != 0 || rsp_held[node] != 0)
        return 1'b0;
    end
    return egr_fifo.size() == 0 && rspq_model.size() == 0 && !trk_valid && lines_pending == 0 &&
           push_at.size() == 0 && done_at.size() == 0 && cancel_at.size() == 0 &&
           release_at.size() == 0 && owe_add_at.size() == 0 && unreserve_at.size() == 0 &&
           res_at.size() == 0;
  endfunction

  initial begin
    int dat_stall_beats;
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("cycles=%d", cycles));
    void'($value$plusargs("credit_pct=%d", credit_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    void'($value$plusargs("stall_pct=%d", stall_pct));
    void'($value$plusargs("disable_every=%d", disable_every));
    if (!(test inside {"drop_disabled", "stalled_port", "random"}))
      fail($sformatf("unknown test %s", test));
    if (test == "drop_disabled" && disable_every == 0) disable_every = 400;
    if (test == "stalled_port") begin
      stalled[stall_port] = 1'b1;
      window_start = 2000;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) @(negedge clk);

    // Drain: no new traffic, every port takes what it is sent
    traffic = 1'b0;
    if (test == "stalled_port") begin
      dat_stall_beats = dat_link[stall_port];
      if (dat_commits[stall_port] * 2 > DatCap || dat_stall_beats < DatCap - 1)
        fail($sformatf(
             "stalled port was given %0d lines and holds %0d beats, allotment %0d",
             dat_commits[stall_port],
             dat_stall_beats,
             DatCap
             ));
      if (rsp_commits[stall_port] > RspCap || rsp_link[stall_port] < RspCap - 1)
        fail($sformatf(
             "stalled port was given %0d responses and holds %0d, allotment %0d",
             rsp_commits[stall_port],
             rsp_link[stall_port],
             RspCap
             ));
      $display(
          "%s: stalled port %0d took %0d lines and %0d responses; others %0.3f beats and %0.3f responses per cycle",
          test, stall_port, dat_commits[stall_port], rsp_commits[stall_port],
          real'(window_dat) / real'(cycles - window_start),
          real'(window_rsp) / real'(cycles - window_start));
      if (real'(window_dat) / real'(cycles - window_start) < DatRateMin)
        fail("the other ports lost DAT rate");
      if (real'(window_rsp) / real'(cycles - window_start) < RspRateMin)
        fail("the other ports lost RSP rate");
      checks++;
    end
    for (int node = 0; node < NumNodes; node++) stalled[node] = 1'b0;
    for (int guard = 0; guard < DrainLimit && !drained(); guard++) @(negedge clk);
    repeat (20) @(negedge clk);
    if (!drained()) fail("messages left after the drain");

    // Everything credited, so every count is zero and every port has room
    for (int node = 0; node < NumNodes; node++) begin
      if (!port_used(node)) continue;
      checks++;
      if (dat_owe[node] != 0 || rsp_owe[node] != 0)
        fail($sformatf(
             "model owes port %0d %0d beats and %0d responses", node, dat_owe[node], rsp_owe[node]
             ));
      if (!dat_room[node] || !rsp_room[node])
        fail($sformatf("port %0d has no room at the end", node));
    end
    if (beats_pushed != dat_sent + dat_dropped)
      fail($sformatf(
           "%0d beats pushed, %0d sent and %0d dropped", beats_pushed, dat_sent, dat_dropped));
    if (rsp_queued != rsp_sent + rsp_dropped)
      fail($sformatf(
           "%0d responses queued, %0d sent and %0d dropped", rsp_queued, rsp_sent, rsp_dropped));
    if (test == "drop_disabled" && (rsp_dropped < 100 || dat_dropped < 100))
      fail($sformatf("only %0d responses and %0d beats were dropped", rsp_dropped, dat_dropped));
    $display(
        "%s: %0d beats sent, %0d dropped, %0d responses sent, %0d dropped, %0d room checks, disabled %h",
        test, dat_sent, dat_dropped, rsp_sent, rsp_dropped, room_checks, disabled);
    if (errors == 0 && checks > 1000) $display("TEST PASSED %s after %0d cycles", test, cycle);
    else if (errors == 0) fail($sformatf("only %0d checks", checks));
    $finish;
  end

endmodule
