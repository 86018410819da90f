// =============================================================================
// tb_snp.sv : Snoop engine unit testbench
// =============================================================================

module tb_snp;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgSmall;
  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam logic [SliceIdWidth-1:0] SliceId = 3'd2;
  localparam int unsigned Credits = Cfg.XbarSnpDepth;

  // The engine counts nine ticks of SnpTimeout / 8 cycles after the snoop
  // leaves, and reports one cycle after the pick
  localparam int TimeoutMin = Cfg.SnpTimeout;
  localparam int TimeoutMax = Cfg.SnpTimeout + Cfg.SnpTimeout / 8 + 3;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test = "answers";
  int    copy_pct = 20;
  int    dead_pct = 0;
  int    disable_on = 0;
  int    credit_delay = 2;
  int    stray_pct = 0;
  int    snoops = 400;
  int    errors = 0;
  bit    directed = 0;
  longint now = 0;

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s (cycle %0d): %s", test, now, message);
  endtask

  // ===========================================================================
  // Design under test
  // ===========================================================================

  core_vec_t disabled;
  logic      push;
  dbid_t     push_trk;
  addr_t     push_addr;
  snp_req_t  push_req;
  logic      ok;
  logic      snp_valid;
  snp_link_t snp;
  logic      snp_credit;
  logic      rsp_valid;
  rsp_flit_t rsp;
  logic      dat_valid;
  dat_flit_t dat;
  logic      dat_accept;
  logic      done_valid;
  dbid_t     done_trk;
  logic      done_fwded;
  logic      done_data;
  logic      done_poison;
  core_vec_t disable_set;
  logic      err_valid;
  err_evt_t  err;
  logic      prot_rsp;
  logic      prot_dat;

  crw_snp #(
      .Cfg(Cfg)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .slice_id_i   (SliceId),
      .disabled_i   (disabled),
      .push_i       (push),
      .push_trk_i   (push_trk),
      .push_addr_i  (push_addr),
      .push_req_i   (push_req),
      .ok_o         (ok),
      .snp_valid_o  (snp_valid),
      .snp_o        (snp),
      .snp_credit_i (snp_credit),
      .rsp_valid_i  (rsp_valid),
      .rsp_i        (rsp),
      .dat_valid_i  (dat_valid),
      .dat_i        (dat),
      .dat_accept_o (dat_accept),
      .done_valid_o (done_valid),
      .done_trk_o   (done_trk),
      .done_fwded_o (done_fwded),
      .done_data_o  (done_data),
      .done_poison_o(done_poison),
      .disable_set_o(disable_set),
      .err_valid_o  (err_valid),
      .err_o        (err),
      .prot_rsp_o   (prot_rsp),
      .prot_dat_o   (prot_dat)
  );

  // ===========================================================================
  // Reference model
  // ===========================================================================

  // One snoop set per tracker, as the model expects it to end
  typedef struct {
    bit        live;
    bit        sent;
    longint    sent_at;
    snp_req_t  req;
    addr_t     addr;
    core_vec_t targets;
    core_vec_t waiting;
    core_vec_t dead;
    bit        fwded;
    bit        data;
    bit        poison;
  } set_t;

  // One message from a core, due at a cycle
  typedef struct {
    longint    due;
    bit        is_dat;
    rsp_flit_t rsp;
    dat_flit_t dat;
    int        trk;
    int        core;
  } msg_t;

  set_t      sets       [NumTrk];
  msg_t      rsp_q      [     $];
  msg_t      dat_q      [     $];
  longint    credit_q   [     $];
  core_vec_t dead_cores;
  int        credits;
  int        pushed;
  int        finished;
  int        timeouts;
  int        strays;
  int        sent_flits;

  function automatic int pick(int lo, int hi);
    return $urandom_range(hi, lo);
  endfunction

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // Answers of one core to one snoop, in any order between the channels
  task automatic schedule(int trk, int core);
    msg_t  m;
    bit    copy;
    longint base;
    base = now + pick(1, 40);
    copy = chance(copy_pct) && !sets[trk].data;
    m = '{due: base, is_dat: 0, rsp: '0, dat: '0, trk: trk, core: core};
    m.rsp.op    = RspSnpResp;
    m.rsp.src   = node_id_t'(core);
    m.rsp.tgt   = slice_node(SliceId);
    m.rsp.dbid  = dbid_t'(trk);
    m.rsp.state = StI;
    m.rsp.copy  = copy;
    m.rsp.fwded = sets[trk].req.fwd && chance(30);
    if (m.rsp.fwded) sets[trk].fwded = 1;
    rsp_q.push_back(m);
    if (copy) begin
      longint first;
      sets[trk].data = 1;
      first = base + pick(0, 20) - 10;
      for (int beat = 0; beat < 2; beat++) begin
        msg_t d;
        d = '{due: first + beat, is_dat: 1, rsp: '0, dat: '0, trk: trk, core: core};
        d.dat.op = DatSnpRespData;
        d.dat.src = node_id_t'(core);
        d.dat.tgt = slice_node(SliceId);
        d.dat.dbid = dbid_t'(trk);
        d.dat.beat = beat[0];
        d.dat.last = (beat == 1);
        dat_q.push_back(d);
      end
    end
  endtask

  // Queues are kept in due order so that the beats of one message stay in order
  function automatic void sort_queues();
    rsp_q.sort() with (item.due);
    dat_q.sort() with (item.due);
  endfunction

  // ===========================================================================
  // Stimulus and checks, one cycle at a time
  // ===========================================================================

  task automatic cycle();
    // Flit leaving
    if (snp_valid) begin
      int trk;
      trk = int'(snp.flit.htid);
      sent_flits++;
      if (credits == 0) fail("snoop sent without a link credit");
      credits--;
      credit_q.push_back(now + pick(1, credit_delay));
      if (trk >= NumTrk || !sets[trk].live || sets[trk].sent) begin
        fail($sformatf("snoop for tracker %0d that sent none", trk));
      end else begin
        set_t st;
        st = sets[trk];
        if (snp.targets != (st.targets & ~disabled) || snp.targets == '0 ||
            snp.flit.op != st.req.op || snp.flit.addr != st.addr ||
            snp.flit.src != slice_node(
                SliceId
            ) || snp.flit.fwd != st.req.fwd || snp.flit.copy != st.req.copy ||
                (st.req.fwd &&
                 (snp.flit.fwd_tgt != st.req.fwd_tgt || snp.flit.fwd_txn != st.req.fwd_txn))) begin
          fail($sformatf("snoop of tracker %0d differs from its pass", trk));
        end
        sets[trk].sent    = 1;
        sets[trk].sent_at = now;
        sets[trk].waiting = snp.targets;
        for (int c = 0; c < MaxCores; c++) begin
          if (snp.targets[c]) begin
            if (dead_cores[c]) sets[trk].dead[c] = 1;
            else schedule(trk, c);
          end
        end
        sort_queues();
      end
    end

    // Completion
    if (done_valid) begin
      int trk;
      trk = int'(done_trk);
      if (trk >= NumTrk || !sets[trk].live || !sets[trk].sent) begin
        fail($sformatf("completion of tracker %0d that has no snoop out", trk));
      end else begin
        set_t st;
        st = sets[trk];
        if ((st.waiting & ~st.dead) != '0) begin
          fail($sformatf("tracker %0d completed with answers missing (%h)", trk, st.waiting));
        end
        if (done_fwded != st.fwded || done_data != st.data || done_poison != st.poison) begin
          fail($sformatf(
               "tracker %0d completed fwded %0d data %0d poison %0d, expected %0d %0d %0d",
               trk,
               done_fwded,
               done_data,
               done_poison,
               st.fwded,
               st.data,
               st.poison
               ));
        end
        sets[trk].live = 0;
        finished++;
      end
    end

    // Timeout of the dead targets
    if (err_valid) begin
      int        trk;
      core_vec_t silent;
      int        lowest;
      trk = -1;
      foreach (sets[t]) begin
        if (sets[t].live && sets[t].sent && ((sets[t].waiting & sets[t].dead) != '0) &&
            {sets[t].addr[AddrWidth-1:LineOffWidth], 6'd0} == err.addr && trk < 0) begin
          trk = t;
        end
      end
      timeouts++;
      if (trk < 0) begin
        fail($sformatf("timeout for line %h with no silent snoop", err.addr));
      end else begin
        silent = sets[trk].waiting & sets[trk].dead;
        lowest = -1;
        for (int c = MaxCores - 1; c >= 0; c--) if (silent[c]) lowest = c;
        if (now - sets[trk].sent_at <= TimeoutMin || now - sets[trk].sent_at > TimeoutMax) begin
          fail($sformatf("timeout %0d cycles after the snoop left", now - sets[trk].sent_at));
        end
        if (err.src != ErrSrcSnp || err.sev != SevContained || !err.addr_valid ||
            err.syndrome != 8'(lowest)) begin
          fail("timeout event fields differ");
        end
        if (disable_set != silent) begin
          fail($sformatf("disabled %h, silent %h", disable_set, silent));
        end
        if ((sets[trk].req.owner_valid && silent[sets[trk].req.owner]) || sets[trk].req.unknown) begin
          sets[trk].poison = 1;
        end
        sets[trk].waiting &= ~silent;
        sets[trk].dead &= ~silent;
        if (disable_on != 0) disabled <= disabled | silent;
      end
    end else if (disable_set != '0) begin
      fail("cores disabled without a timeout event");
    end

    // Cores disabled now count as answered for every other waiting set
    foreach (sets[t]) begin
      if (sets[t].live && !sets[t].sent && ((sets[t].targets & ~disabled) == '0)) begin
        sets[t].sent    = 1;
        sets[t].sent_at = now;
      end
      if (sets[t].live && ((sets[t].waiting & disabled) != '0)) begin
        if ((sets[t].req.owner_valid && disabled[sets[t].req.owner] &&
             sets[t].waiting[sets[t].req.owner]) || sets[t].req.unknown) begin
          sets[t].poison = 1;
        end
        sets[t].waiting &= ~disabled;
        sets[t].dead &= ~disabled;
      end
    end

    // Answers on the link, at most one RSP and one DAT beat per cycle
    rsp_valid <= 1'b0;
    dat_valid <= 1'b0;
    if (rsp_q.size() != 0 && rsp_q[0].due <= now) begin
      msg_t m;
      m = rsp_q.pop_front();
      rsp_valid <= 1'b1;
      rsp       <= m.rsp;
      sets[m.trk].waiting[m.core] = 0;
    end else if (chance(stray_pct)) begin
      rsp_flit_t stray;
      int        trk;
      trk = pick(0, NumTrk - 1);
      stray = '0;
      stray.op = RspSnpResp;
      stray.src = node_id_t'(pick(0, MaxCores - 1));
      stray.dbid = dbid_t'(trk);
      if (!(sets[trk].live && sets[trk].waiting[stray.src])) begin
        rsp_valid <= 1'b1;
        rsp       <= stray;
        strays++;
      end
    end
    if (dat_q.size() != 0 && dat_q[0].due <= now) begin
      msg_t m;
      m = dat_q.pop_front();
      dat_valid <= 1'b1;
      dat       <= m.dat;
    end

    // Credits back from the crossbar
    snp_credit <= 1'b0;
    if (credit_q.size() != 0 && credit_q[0] <= now) begin
      void'(credit_q.pop_front());
      snp_credit <= 1'b1;
      credits++;
    end

    // New snoop sets, one every other cycle at most as passes issue
    push <= 1'b0;
    if (pushed < snoops && ok && (now % 2 == 1) && chance(60)) begin
      int free[$];
      foreach (sets[t]) if (!sets[t].live) free.push_back(t);
      if (free.size() != 0) begin
        int       trk;
        snp_req_t req;
        addr_t    addr;
        trk         = free[pick(0, free.size()-1)];
        addr        = {42'($urandom()) << 0, 6'd0};
        req         = '0;
        req.op      = snp_op_e'(pick(0, 5));
        req.fwd     = req.op inside {SnpShared, SnpUnique, SnpOnce};
        req.copy    = (req.op == SnpShared) && chance(50);
        req.fwd_tgt = node_id_t'(pick(0, 15));
        req.fwd_txn = txn_id_t'($urandom());
        req.targets = core_vec_t'($urandom()) & core_vec_t'($urandom());
        if (req.targets == '0) req.targets = core_vec_t'(1) << pick(0, 15);
        req.owner_valid = chance(50);
        req.owner = core_idx_t'(pick(0, 15));
        req.unknown = chance(10);
        sets[trk] = '{
            live: 1,
            sent: 0,
            sent_at: 0,
            req: req,
            addr: addr,
            targets: req.targets & ~disabled,
            waiting: '0,
            dead: '0,
            fwded: 0,
            data: 0,
            poison:
            (
            req.owner_valid && disabled[req.owner]
            ) || (
            req.unknown && ((req.targets & disabled) != '0)
            )
        };
        // A set whose every target is disabled ends without a flit
        if ((req.targets & ~disabled) == '0) begin
          sets[trk].sent    = 1;
          sets[trk].sent_at = now;
        end
        push      <= 1'b1;
        push_trk  <= dbid_t'(trk);
        push_addr <= addr;
        push_req  <= req;
        pushed++;
      end
    end
  endtask

  // Protocol errors, checked against the message in the same cycle
  always @(posedge clk) begin
    if (rst_n && !directed) begin
      if (rsp_valid && rsp.op == RspSnpResp) begin
        int unsigned trk;
        trk = int'(rsp.dbid);
        if (prot_rsp == (trk < NumTrk && u_dut.active_q[trk] && u_dut.pend_q[trk][rsp.src] &&
                         !u_dut.expire_pick[trk])) begin
          fail("SnpResp accepted or refused against the model");
        end
      end
      if (dat_valid && !dat_accept) fail("SnpRespData of a live snoop refused");
      if (prot_dat) fail("SnpRespData flagged as unexpected");
    end
  end

  // ===========================================================================
  // Protocol error lanes
  // ===========================================================================

  localparam int ProtChannels = 3;
  // The record and counters take three more cycles, within the 32 of the specification
  localparam int ProtDelayMax = 29;

  logic     [ProtChannels-1:0] prot_valid;
  logic     [ProtChannels-1:0] prot_addr_valid;
  addr_t                       prot_addr      [ProtChannels];
  logic     [             7:0] prot_code      [ProtChannels];
  logic     [ProtChannels-1:0] prot_err_valid;
  err_evt_t                    prot_err       [ProtChannels];

  crw_snp_prot u_prot (
      .clk         (clk),
      .rst_n       (rst_n),
      .valid_i     (prot_valid),
      .addr_valid_i(prot_addr_valid),
      .addr_i      (prot_addr),
      .code_i      (prot_code),
      .err_valid_o (prot_err_valid),
      .err_o       (prot_err)
  );

  // Every event must leave on its own channel's lane, in order, with its own details, and
  // within ProtDelayMax cycles of arriving
  typedef struct {
    err_evt_t evt;
    longint   born;
  } prot_item_t;

  int         prot_pct = 0;
  int         prot_sent = 0;
  int         prot_logged = 0;
  int         prot_burst = 0;
  int         prot_delay_max = 0;
  prot_item_t prot_q     [ProtChannels] [$];
  bit         prot_on = 0;

  function automatic err_evt_t prot_expect(logic addr_valid, addr_t addr, logic [7:0] code);
    err_evt_t evt;
    evt            = '0;
    evt.src        = ErrSrcProt;
    evt.sev        = SevContained;
    evt.addr_valid = addr_valid;
    evt.addr       = addr_valid ? addr : '0;
    evt.syndrome   = code;
    return evt;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      prot_valid <= '0;
      foreach (prot_q[ch]) prot_q[ch].delete();
    end else begin
      // Lanes, registered at the previous edge
      for (int ch = 0; ch < ProtChannels; ch++) begin
        if (prot_err_valid[ch]) begin
          prot_logged++;
          if (prot_q[ch].size() == 0) begin
            fail($sformatf("protocol event on lane %0d with none waiting", ch));
          end else begin
            if (prot_err[ch] != prot_q[ch][0].evt) begin
              fail($sformatf("protocol event %p on lane %0d, expected %p", prot_err[ch], ch,
                             prot_q[ch][0].evt));
            end
            if (now - prot_q[ch][0].born > prot_delay_max) begin
              prot_delay_max = int'(now - prot_q[ch][0].born);
            end
            if (now - prot_q[ch][0].born > ProtDelayMax) begin
              fail($sformatf("protocol event on lane %0d left %0d cycles after it arrived", ch,
                             now - prot_q[ch][0].born));
            end
            void'(prot_q[ch].pop_front());
          end
        end
      end

      // Events driven last cycle reach the lanes now
      for (int ch = 0; ch < ProtChannels; ch++) begin
        if (prot_valid[ch]) begin
          prot_q[ch].push_back('{evt: prot_expect(prot_addr_valid[ch], prot_addr[ch],
                                                  prot_code[ch]), born: now});
          prot_sent++;
        end
      end

      // Random events, with bursts on every channel at once
      prot_valid <= '0;
      if (prot_on) begin
        if (prot_burst == 0 && chance(2)) prot_burst = pick(2, 12);
        for (int ch = 0; ch < ProtChannels; ch++) begin
          if (prot_burst > 0 || chance(prot_pct)) begin
            prot_valid[ch]      <= 1'b1;
            prot_addr_valid[ch] <= chance(50);
            prot_addr[ch]       <= {42'($urandom()), 6'($urandom())};
            prot_code[ch]       <= 8'(pick(1, 6));
          end
        end
        if (prot_burst > 0) prot_burst--;
      end
    end
  end

  task automatic prot_finish();
    int idle;
    prot_on = 0;
    // Events driven in the last cycle are counted as sent one edge later
    repeat (2) @(posedge clk);
    idle = 0;
    while (prot_logged < prot_sent && idle < ProtDelayMax + 16) begin
      @(posedge clk);
      idle++;
    end
    @(posedge clk);
    if (prot_logged != prot_sent) begin
      fail($sformatf("%0d of %0d protocol errors logged", prot_logged, prot_sent));
    end
    if (prot_sent == 0) fail("no protocol error was driven");
    if (prot_err_valid != '0) fail("protocol event left after the last one expected");
    foreach (prot_q[ch]) begin
      if (prot_q[ch].size() != 0) fail($sformatf("protocol events left on lane %0d", ch));
    end
  endtask

  // ===========================================================================
  // Directed tests
  // ===========================================================================

  // Inputs are driven after a rising edge and outputs are sampled at the
  // falling edge, so both belong to the cycle that the rising edge starts.
  // Every trial starts from reset, so its tick phase and expiry cycle repeat.
  localparam int PushAt = 4;
  localparam int DisableBound = 16;

  typedef struct {
    int        at;
    bit        is_dat;
    rsp_flit_t rsp;
    dat_flit_t dat;
  } stim_t;

  int        cyc = 0;
  string     trial = "";
  stim_t     stim_q           [       $];
  int        dir_credit_q     [       $];
  int        disable_at;
  core_vec_t disable_mask;

  // Outputs seen in the trial
  int        seen_sent;
  int        seen_timeouts;
  int        seen_timeout_at;
  err_evt_t  seen_timeout;
  int        seen_disables;
  core_vec_t seen_disable_set;
  int        seen_prot_rsp;
  int        seen_prot_dat;
  int        seen_dones;
  int        seen_done_at;
  dbid_t     seen_done_trk;
  logic      seen_done_fwded;
  logic      seen_done_data;
  logic      seen_done_poison;
  bit        seen_accept      [MaxCores] [2];

  task automatic trial_fail(string message);
    fail($sformatf("%s: %s", trial, message));
  endtask

  always @(negedge clk) begin
    if (directed && rst_n) begin
      if (snp_valid) begin
        seen_sent++;
        dir_credit_q.push_back(cyc + 2);
      end
      if (err_valid) begin
        if (seen_timeouts == 0) begin
          seen_timeout_at = cyc;
          seen_timeout    = err;
        end
        seen_timeouts++;
      end
      if (disable_set != '0) begin
        seen_disables++;
        seen_disable_set |= disable_set;
      end
      if (rsp_valid && prot_rsp) seen_prot_rsp++;
      if (prot_dat) seen_prot_dat++;
      if (dat_valid && dat_accept) seen_accept[dat.src][dat.beat] = 1;
      if (done_valid) begin
        seen_dones++;
        seen_done_at     = cyc;
        seen_done_trk    = done_trk;
        seen_done_fwded  = done_fwded;
        seen_done_data   = done_data;
        seen_done_poison = done_poison;
      end
    end
  end

  function automatic void clear_seen();
    seen_sent        = 0;
    seen_timeouts    = 0;
    seen_timeout_at  = -1;
    seen_timeout     = '0;
    seen_disables    = 0;
    seen_disable_set = '0;
    seen_prot_rsp    = 0;
    seen_prot_dat    = 0;
    seen_dones       = 0;
    seen_done_at     = -1;
    seen_done_trk    = '0;
    seen_done_fwded  = 0;
    seen_done_data   = 0;
    seen_done_poison = 0;
    foreach (seen_accept[c]) seen_accept[c] = '{0, 0};
  endfunction

  task automatic trial_reset(string name);
    trial = name;
    rst_n = 1'b0;
    push       <= 1'b0;
    rsp_valid  <= 1'b0;
    dat_valid  <= 1'b0;
    snp_credit <= 1'b0;
    disabled   <= '0;
    repeat (2) @(posedge clk);
    stim_q.delete();
    dir_credit_q.delete();
    // The crossbar returns its buffer depth after reset
    for (int k = 0; k < Credits; k++) dir_credit_q.push_back(k + 1);
    disable_at   = -1;
    disable_mask = '0;
    cyc          = 0;
    clear_seen();
    rst_n = 1'b1;
  endtask

  // One cycle of the trial: the inputs scheduled for it are driven
  task automatic step();
    @(posedge clk);
    cyc++;
    now = cyc;
    push       <= 1'b0;
    rsp_valid  <= 1'b0;
    dat_valid  <= 1'b0;
    snp_credit <= 1'b0;
    foreach (stim_q[i]) begin
      if (stim_q[i].at == cyc) begin
        if (stim_q[i].is_dat) begin
          dat_valid <= 1'b1;
          dat       <= stim_q[i].dat;
        end else begin
          rsp_valid <= 1'b1;
          rsp       <= stim_q[i].rsp;
        end
      end
    end
    if (cyc == disable_at) disabled <= disabled | disable_mask;
    if (dir_credit_q.size() != 0 && dir_credit_q[0] <= cyc) begin
      void'(dir_credit_q.pop_front());
      snp_credit <= 1'b1;
    end
  endtask

  task automatic run_until(int last);
    while (cyc < last) step();
  endtask

  task automatic push_set(int trk, addr_t addr, snp_req_t req);
    if (!ok) trial_fail("snoop queue full after reset");
    push      <= 1'b1;
    push_trk  <= dbid_t'(trk);
    push_addr <= addr;
    push_req  <= req;
  endtask

  function automatic void answer(int at, int core, int trk, bit copy, bit fwded);
    stim_t s;
    s = '{at: at, is_dat: 0, rsp: '0, dat: '0};
    s.rsp.op    = RspSnpResp;
    s.rsp.src   = node_id_t'(core);
    s.rsp.tgt   = slice_node(SliceId);
    s.rsp.dbid  = dbid_t'(trk);
    s.rsp.state = copy ? StS : StI;
    s.rsp.copy  = copy;
    s.rsp.fwded = fwded;
    stim_q.push_back(s);
  endfunction

  function automatic void data_beat(int at, int core, int trk, bit beat);
    stim_t s;
    s = '{at: at, is_dat: 1, rsp: '0, dat: '0};
    s.dat.op = DatSnpRespData;
    s.dat.src = node_id_t'(core);
    s.dat.tgt = slice_node(SliceId);
    s.dat.dbid = dbid_t'(trk);
    s.dat.beat = beat;
    s.dat.last = beat;
    s.dat.be = '1;
    s.dat.data = {2{32'hc0de_0000 + 32'(core)}};
    stim_q.push_back(s);
  endfunction

  function automatic snp_req_t owner_req(snp_op_e op, core_vec_t targets, int owner);
    snp_req_t req;
    req             = '0;
    req.op          = op;
    req.targets     = targets;
    req.fwd         = op inside {SnpShared, SnpUnique, SnpOnce};
    req.copy        = (op == SnpShared);
    req.fwd_tgt     = req.fwd ? node_id_t'(1) : '0;
    req.fwd_txn     = req.fwd ? txn_id_t'(7) : '0;
    req.owner_valid = 1'b1;
    req.owner       = core_idx_t'(owner);
    return req;
  endfunction

  task automatic check_done(int trk, bit fwded, bit data, bit poison);
    if (seen_dones != 1) begin
      trial_fail($sformatf("%0d completions, expected 1", seen_dones));
    end else if (int'(seen_done_trk) != trk || seen_done_fwded != fwded ||
                 seen_done_data != data || seen_done_poison != poison) begin
      trial_fail($sformatf(
                 "completion of tracker %0d fwded %0d data %0d poison %0d, expected %0d %0d %0d %0d",
                 seen_done_trk,
                 seen_done_fwded,
                 seen_done_data,
                 seen_done_poison,
                 trk,
                 fwded,
                 data,
                 poison
                 ));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Answer in the expiry cycle
  // ---------------------------------------------------------------------------

  // Core A, the owner, answers one snoop around the cycle in which it times
  // out. Variant 0 is a SnpResp alone, variant 1 a SnpResp with copy and its
  // SnpRespData behind it, and variant 2 a victim's SnpInvalidate answered
  // with SnpRespData one cycle ahead of its SnpResp. Every message that
  // arrives in the expiry cycle or later is late: refused and logged once,
  // and the timeout is counted once.
  localparam int CoreA = 6;
  localparam int SweepLo = -3;
  localparam int SweepHi = 3;

  int expiry_rel;

  task automatic late_calibrate();
    snp_req_t req;
    trial_reset("late_calibrate");
    req = owner_req(SnpShared, core_vec_t'(1) << CoreA, CoreA);
    run_until(PushAt - 1);
    step();
    push_set(1, 48'h0000_1000_0040, req);
    run_until(PushAt + TimeoutMax + 40);
    if (seen_timeouts != 1) trial_fail($sformatf("%0d timeouts, expected 1", seen_timeouts));
    expiry_rel = seen_timeout_at - 1 - PushAt;
    if (expiry_rel <= TimeoutMin || expiry_rel > TimeoutMax) begin
      trial_fail($sformatf("snoop expired %0d cycles after its push", expiry_rel));
    end
    check_done(1, 0, 0, 1);
  endtask

  task automatic late_trial(int variant, int offset);
    snp_req_t req;
    int       trk;
    int       expiry;
    int       rsp_at;
    int       last_at;
    bit       copy;
    bit       fwded;
    bit       rsp_late;
    bit       dat_late;
    bit       timeout;
    addr_t    addr;

    trial_reset($sformatf("late variant %0d offset %0d", variant, offset));
    trk    = 2 + variant;
    addr   = 48'h0000_2000_0000 + 48'(64 * (variant * 16 + offset + 8));
    copy   = (variant != 0);
    fwded  = (variant != 2);
    req    = owner_req((variant == 2) ? SnpInvalidate : SnpShared, core_vec_t'(1) << CoreA,
                       CoreA);
    expiry = PushAt + expiry_rel;
    rsp_at = expiry + offset;
    answer(rsp_at, CoreA, trk, copy, fwded);
    last_at = rsp_at;
    if (variant == 1) begin
      data_beat(rsp_at, CoreA, trk, 0);
      data_beat(rsp_at + 1, CoreA, trk, 1);
      last_at = rsp_at + 1;
    end else if (variant == 2) begin
      data_beat(rsp_at - 1, CoreA, trk, 0);
      data_beat(rsp_at, CoreA, trk, 1);
      last_at = rsp_at;
    end

    run_until(PushAt - 1);
    step();
    push_set(trk, addr, req);
    run_until(expiry + 40);

    rsp_late = (rsp_at >= expiry);
    dat_late = copy && (last_at >= expiry);
    timeout  = rsp_late || dat_late;

    if (seen_sent != 1) trial_fail($sformatf("%0d snoops sent, expected 1", seen_sent));
    if (seen_timeouts != int'(timeout)) begin
      trial_fail($sformatf("%0d timeout events, expected %0d", seen_timeouts, timeout));
    end
    if (timeout && seen_timeouts != 0) begin
      if (seen_timeout_at != expiry + 1) begin
        trial_fail($sformatf("timeout event in cycle %0d, expected %0d", seen_timeout_at, expiry + 1
                   ));
      end
      if (seen_timeout.addr != addr || seen_timeout.syndrome != 8'(CoreA) ||
          seen_timeout.src != ErrSrcSnp) begin
        trial_fail("timeout event fields differ");
      end
    end
    if (seen_disables != int'(timeout) ||
        seen_disable_set != (timeout ? core_vec_t'(1) << CoreA : '0)) begin
      trial_fail($sformatf("disable set %0d times (%h)", seen_disables, seen_disable_set));
    end
    if (seen_prot_rsp != int'(rsp_late)) begin
      trial_fail($sformatf("%0d late SnpResp logged, expected %0d", seen_prot_rsp, rsp_late));
    end
    if (seen_prot_dat != int'(dat_late)) begin
      trial_fail($sformatf("%0d late SnpRespData logged, expected %0d", seen_prot_dat, dat_late));
    end
    if (copy && (seen_accept[CoreA][1] == dat_late)) begin
      trial_fail($sformatf("last data beat accepted %0d, late %0d", seen_accept[CoreA][1], dat_late
                 ));
    end
    check_done(trk, fwded && !rsp_late, copy && !dat_late, timeout);
  endtask

  task automatic late_sweep();
    late_calibrate();
    for (int variant = 0; variant < 3; variant++) begin
      for (int offset = SweepLo; offset <= SweepHi; offset++) begin
        late_trial(variant, offset);
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Core disabled between the beats of its SnpRespData
  // ---------------------------------------------------------------------------

  // Owner D answers SnpShared with a copy, forwards, and sends beat 0 of its
  // SnpRespData. It is disabled k cycles later, and beat 1 never comes or
  // comes after the disable. The tracker must end within 16 cycles of the
  // disable as answered without data, poisoned, and a later snoop set of the
  // same tracker must collect its data in full.
  localparam int CoreD = 5;
  localparam int CoreX = 9;
  localparam int NoBeat = -1;

  task automatic split_trial(int delay, int beat_delay);
    snp_req_t req;
    int       trk;
    int       beat0_at;
    int       again_at;

    trial_reset($sformatf("split disable %0d beat 1 %0d", delay, beat_delay));
    trk      = 3;
    beat0_at = PushAt + 8;
    req      = owner_req(SnpShared, (core_vec_t'(1) << CoreD) | (core_vec_t'(1) << CoreX), CoreD);
    answer(PushAt + 6, CoreD, trk, 1, 1);
    answer(PushAt + 7, CoreX, trk, 0, 0);
    data_beat(beat0_at, CoreD, trk, 0);
    if (beat_delay != NoBeat) data_beat(beat0_at + delay + beat_delay, CoreD, trk, 1);
    disable_at   = beat0_at + delay;
    disable_mask = core_vec_t'(1) << CoreD;

    run_until(PushAt - 1);
    step();
    push_set(trk, 48'h0000_3000_0000 + 48'(64 * delay), req);
    run_until(disable_at + DisableBound + 8);

    if (seen_sent != 1) trial_fail($sformatf("%0d snoops sent, expected 1", seen_sent));
    if (seen_timeouts != 0 || seen_disables != 0) trial_fail("timeout after the disable");
    if (seen_accept[CoreD][0] != (delay > 0)) begin
      trial_fail($sformatf("beat 0 accepted %0d", seen_accept[CoreD][0]));
    end
    if (seen_accept[CoreD][1]) trial_fail("beat 1 of a disabled core accepted");
    if (seen_dones == 1 && seen_done_at > disable_at + DisableBound) begin
      trial_fail($sformatf("completed %0d cycles after the disable", seen_done_at - disable_at));
    end
    check_done(trk, 1, 0, 1);

    // The same tracker serves the next snoop set in full
    clear_seen();
    again_at = cyc + 2;
    req      = owner_req(SnpShared, core_vec_t'(1) << CoreX, CoreX);
    answer(again_at + 6, CoreX, trk, 1, 1);
    data_beat(again_at + 7, CoreX, trk, 0);
    data_beat(again_at + 9, CoreX, trk, 1);
    run_until(again_at - 1);
    step();
    push_set(trk, 48'h0000_3100_0000, req);
    run_until(again_at + 40);
    if (seen_sent != 1) trial_fail($sformatf("%0d later snoops sent, expected 1", seen_sent));
    if (!seen_accept[CoreX][0] || !seen_accept[CoreX][1]) trial_fail("later data refused");
    if (seen_prot_rsp != 0 || seen_prot_dat != 0) trial_fail("later answers logged");
    check_done(trk, 1, 1, 0);
  endtask

  task automatic split_sweep();
    int beat_delays[4] = '{NoBeat, 0, 1, 4};
    for (int delay = 0; delay <= 20; delay++) begin
      foreach (beat_delays[b]) begin
        // Beat 1 never arrives in the cycle of beat 0
        if (delay + beat_delays[b] >= 1 || beat_delays[b] == NoBeat) begin
          split_trial(delay, beat_delays[b]);
        end
      end
    end
  endtask

  task automatic run_directed();
    directed = 1;
    if (test == "late_answer") late_sweep();
    else split_sweep();
    directed = 0;
    if (errors == 0) begin
      $display("TEST PASSED %s: directed trials", test);
    end
    $finish;
  endtask

  // ===========================================================================
  // Run
  // ===========================================================================

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("copy_pct=%d", copy_pct));
    void'($value$plusargs("dead_pct=%d", dead_pct));
    void'($value$plusargs("disable=%d", disable_on));
    void'($value$plusargs("credit_delay=%d", credit_delay));
    void'($value$plusargs("stray_pct=%d", stray_pct));
    void'($value$plusargs("prot_pct=%d", prot_pct));
    prot_on = (prot_pct > 0);
    prot_valid      = '0;
    prot_addr_valid = '0;
    foreach (prot_addr[ch]) prot_addr[ch] = '0;
    foreach (prot_code[ch]) prot_code[ch] = '0;
    dead_cores = '0;
    for (int c = 0; c < MaxCores; c++) if (chance(dead_pct)) dead_cores[c] = 1;
    disabled   = '0;
    push       = 1'b0;
    push_trk   = '0;
    push_addr  = '0;
    push_req   = '0;
    snp_credit = 1'b0;
    rsp_valid  = 1'b0;
    rsp        = '0;
    dat_valid  = 1'b0;
    dat        = '0;
    credits    = 0;
    pushed     = 0;
    finished   = 0;
    timeouts   = 0;
    strays     = 0;
    sent_flits = 0;
    foreach (sets[t]) sets[t] = '{live: 0, default: '0};
    if (test inside {"late_answer", "split_data"}) run_directed();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    // The crossbar returns its buffer depth after reset
    for (int k = 0; k < Credits; k++) credit_q.push_back(longint'(k + 2));
    while ((pushed < snoops || finished < pushed) && now < 400000) begin
      @(posedge clk);
      cycle();
      now++;
    end
    if (finished != pushed) fail($sformatf("%0d of %0d snoop sets completed", finished, pushed));
    if (prot_pct > 0) prot_finish();
    if (dead_pct > 0 && timeouts == 0) fail("no snoop timed out");
    if (stray_pct > 0 && strays == 0) fail("no stray answer was sent");
    if (copy_pct > 0 && test == "data_copy" && sent_flits == 0) fail("no snoop was sent");
    if (errors == 0) begin
      $display("TEST PASSED %s: %0d snoop sets, %0d flits, %0d timeouts, %0d stray answers, %0d protocol errors, %0d cycles at most",
               test, finished, sent_flits, timeouts, strays, prot_logged, prot_delay_max);
    end
    $finish;
  end

endmodule
