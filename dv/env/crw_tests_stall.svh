// =============================================================================
// crw_tests_stall.svh : Top-level tests of cores that stop consuming
// =============================================================================

class crw_tests_stall extends crw_tests_ports;

  // An unloaded read hit reaches its first CompData beat within 18 cycles of
  // its REQ (section 1.3)
  localparam int unsigned HitLatency = 18;

  // Streaming miss from REQ to the last beat with 48-cycle memory
  // (Microarchitecture, section 8.2)
  localparam int unsigned MissPath = 62;
  localparam int unsigned MissMemory = 48;

  // Rejections that the retry manager queues ahead of one (Microarchitecture,
  // section 4.3)
  localparam int unsigned RetryQueue = 16;

  // Grants of one pool that a retried core may see after its Retry, per
  // Retry pending (Interface Specification, section 4.15)
  localparam int unsigned GrantRound = 16;

  localparam int unsigned RetryLists = MaxSlices * NumRetryPools;

  typedef struct {
    longint unsigned cycle;
    longint unsigned grants;
    int unsigned     rank;
    int unsigned     txn;
    bit              exempt;
  } retry_wait_t;

  // Gap monitor of the random test
  bit              gap_watch;
  bit              gap_stalled         [  MaxCores];
  int unsigned     gap_bound;
  longint unsigned gap_worst;
  string           gap_worst_request;

  // Grant monitor
  bit              grant_watch;
  bit              grant_held          [  MaxCores];
  retry_wait_t     grant_waits         [  MaxCores] [RetryLists][$];
  longint unsigned grant_total         [RetryLists];
  longint unsigned grant_checked;
  longint unsigned grant_worst;
  int unsigned     grant_worst_rank;
  string           grant_worst_request;

  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "stalled_requester_slice_rsp": stalled_requester_slice_rsp();
      "stalled_requester_retry_rsp": stalled_requester_retry_rsp();
      "stalled_cores_random_rsp":    stalled_cores_random(1'b0);
      "stalled_cores_random_dat":    stalled_cores_random(1'b1);
      "victim_wait_stalled_read":    victim_wait_stalled_read(1'b0);
      default:                       found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Diagnosis only, never in a listed test: the stalled core keeps consuming,
  // which makes a directed test a control run of its other checks
  function bit unstalled();
    return $test$plusargs("stall_off");
  endfunction

  function longint unsigned miss_latency();
    return MissPath + cfg.mem_latency - MissMemory;
  endfunction

  // The longest an accepted request may wait for a message from its slice:
  // the miss path, a full memory read queue at one line per two cycles, and a
  // pass of every tracker ahead at one pass per two cycles. The sum leaves out
  // write-backs and back-invalidations, so it is raised to 300 cycles.
  function int unsigned stall_gap_bound();
    int unsigned bound;
    bound = miss_latency() + 2 * BuildCfg.MemRd +
        2 * (BuildCfg.TrkGen + BuildCfg.TrkWb + BuildCfg.TrkVic + BuildCfg.TrkIo);
    return bound < 300 ? 300 : bound;
  endfunction

  // Cycle of the first RSP message of one opcode that reached a core for one
  // txn since a cycle, or 0
  function longint unsigned rsp_cycle(int unsigned core, int unsigned txn, string op,
                                      longint unsigned since);
    foreach (env.port_log[core][index]) begin
      crw_env::port_msg_t entry;
      entry = env.port_log[core][index];
      if (entry.cycle >= since && entry.channel == "RSP" && entry.op == op && entry.txn == txn)
        return entry.cycle;
    end
    return 0;
  endfunction

  function int unsigned rsp_count(int unsigned core, int unsigned txn, string op,
                                  longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (env.port_log[core][index]) begin
      crw_env::port_msg_t entry;
      entry = env.port_log[core][index];
      if (entry.cycle >= since && entry.channel == "RSP" && entry.op == op && entry.txn == txn)
        count++;
    end
    return count;
  endfunction

  function int unsigned grant_count(int unsigned core, longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (env.port_log[core][index]) begin
      if (env.port_log[core][index].cycle >= since && env.port_log[core][index].channel == "RSP" &&
          env.port_log[core][index].op == "RspGrant")
        count++;
    end
    return count;
  endfunction

  // Cycle in which a queued request first left the core, or 0
  task wait_sent_once(int unsigned core, int txn, string what, output longint unsigned sent);
    sent = 0;
    if (txn < 0) return;
    for (int guard = 0; guard < 100; guard++) begin
      if (env.cores[core].txns[txn].phase != crw_core_bfm::TxQueued) break;
      @(posedge env.vif.clk);
    end
    if (env.cores[core].txns[txn].phase == crw_core_bfm::TxQueued) begin
      sb.fail("test", $sformatf("%s: core%0d's REQ (txn %0d) was not sent", what, core, txn));
      return;
    end
    sent = env.cores[core].txns[txn].sent_cycle;
  endtask

  // One EvictClean, timed from its REQ to its Comp at the core
  task timed_evict(int unsigned core, line_addr_t line, longint unsigned bound, string what,
                   output int txn, output longint unsigned sent, output longint unsigned latency,
                   output bit late);
    longint unsigned comp;
    latency = 0;
    late = 1;
    txn = env.cores[core].evict_clean(line);
    issue(txn >= 0, what);
    wait_sent_once(core, txn, what, sent);
    if (sent == 0) return;
    comp = 0;
    while (comp == 0 && sb.cycle <= sent + bound) begin
      @(posedge env.vif.clk);
      comp = rsp_cycle(core, txn, "RspComp", sent);
    end
    if (comp == 0) return;
    latency = comp - sent;
    late = latency > bound;
  endtask

  function void expect_state(int unsigned core, line_addr_t line, moesi_e state, string what);
    if (env.cores[core].state_of(line) != state)
      sb.fail("test", $sformatf(
              "%s: core%0d holds line %h in %s, expected %s",
              what,
              core,
              line,
              crw_state_name(
                  env.cores[core].state_of(line)
              ),
              crw_state_name(
                  state
              )
              ));
  endfunction

  task wait_core_limit(int unsigned core, longint unsigned limit, string what);
    longint unsigned started;
    started = sb.cycle;
    while (!env.cores[core].idle() && sb.cycle - started < limit) @(posedge env.vif.clk);
    if (!env.cores[core].idle()) begin
      sb.fail("test", $sformatf(
              "%s: core%0d still has %0d requests open %0d cycles after %0d",
              what,
              core,
              env.cores[core].busy,
              limit,
              started
              ));
      stop_hung();
    end
  endtask

  // ===========================================================================
  // Comp held behind a stalled requester's Comps
  // ===========================================================================

  // Core 2 leaves line h0 of slice 3 in the LLC with no holder, and core 6
  // holds line x of slice 3 in E. Core 9 reads XbarRspDepth + 8 fresh lines
  // of slice 3, holds them in E, stops returning RSP credits and sends an
  // EvictClean for each line, 4 cycles apart. The Comps of those can fill
  // every RSP buffer between the slice and core 9. 300 cycles after the last
  // of them core 6 reads h0 and then evicts x. The read must deliver its last
  // beat, and the EvictClean its Comp, within the bounds of an unloaded hit,
  // while core 9 still holds its credits. Core 9 then consumes again, and
  // every request of both cores must complete once.
  task stalled_requester_slice_rsp();
    localparam int unsigned Stalled = 9;
    localparam int unsigned Reader = 6;
    localparam int unsigned Filler = 2;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned EvictGap = 4;
    localparam int unsigned Quiet = 300;
    localparam int unsigned Hold = 1000;

    // An EvictClean is answered in its own pass (section 4.9), and its Comp,
    // decided no later than P8, takes the crossbar path of a hit's first beat
    localparam int unsigned CompBound = HitLatency;
    localparam int unsigned ReadBound = HitLatency + 1;

    int unsigned evictions;
    line_addr_t hit_line;
    line_addr_t held_line;
    line_addr_t probe_line;
    line_addr_t filled[$];
    line_addr_t stalled_lines[$];
    int stalled_txns[$];
    longint unsigned stalled_since;
    longint unsigned last_evict;
    longint unsigned resumed;
    longint unsigned retries;
    int read_txn;
    int evict_txn;
    longint unsigned read_sent;
    longint unsigned evict_sent;
    longint unsigned latency;
    bit read_late;
    bit evict_late;
    int probe_txn;
    longint unsigned probe_sent;
    bit probe_late;
    logic [31:0] data;

    evictions = BuildCfg.XbarRspDepth + 8;
    env.start();
    env.log_ports = 1;
    env.cores[Reader].record = 1;

    // lines of distinct LLC and filter sets
    hit_line = env.line_in_set(LineSlice, 0);
    held_line = env.line_in_set(LineSlice, 1);
    probe_line = env.line_in_set(LineSlice, 2);
    for (int index = 0; index < evictions; index++)
      stalled_lines.push_back(env.line_in_set(LineSlice, 3 + index));

    // h0 in the LLC with no holder, x and the probe line in E at core 6
    filled.push_back(hit_line);
    preload(Filler, filled);
    issue_wait(Reader, env.cores[Reader].read_shared(held_line), held_line, "ReadShared of x");
    issue_wait(Reader, env.cores[Reader].read_shared(probe_line), probe_line,
               "ReadShared of the probe line");
    expect_state(Reader, held_line, StE, "ReadShared of x");
    expect_state(Reader, probe_line, StE, "ReadShared of the probe line");

    // unloaded EvictClean of core 6
    timed_evict(Reader, probe_line, CompBound, "unloaded EvictClean", probe_txn, probe_sent,
                latency, probe_late);
    if (probe_late)
      sb.fail("test", $sformatf(
              "unloaded EvictClean of line %h sent at cycle %0d has no Comp %0d cycles later",
              probe_line,
              probe_sent,
              CompBound
              ));
    else sb.info($sformatf("MEASURE unloaded_evict=%0d cycles to Comp", latency));
    env.wait_line(Reader, probe_line);

    // core 9's lines in E
    foreach (stalled_lines[index]) begin
      while (env.cores[Stalled].busy >= 8) @(posedge env.vif.clk);
      issue(env.cores[Stalled].read_shared(stalled_lines[index]) >= 0, "ReadShared of core 9");
    end
    wait_core_limit(Stalled, ServiceBound, "ReadShared of core 9");
    foreach (stalled_lines[index])
      expect_state(Stalled, stalled_lines[index], StE, "core 9's line");

    // core 9 stops consuming RSP and evicts its lines
    env.cores[Stalled].hold_rsp_credits = !unstalled();
    stalled_since = sb.cycle;
    foreach (stalled_lines[index]) begin
      int txn;
      txn = env.cores[Stalled].evict_clean(stalled_lines[index]);
      issue(txn >= 0, "EvictClean of core 9");
      stalled_txns.push_back(txn);
      env.wait_cycles(EvictGap);
    end
    last_evict = sb.cycle;
    while (sb.cycle < last_evict + Quiet) @(posedge env.vif.clk);
    sb.info($sformatf(
            "core %0d holds its RSP credits since cycle %0d and sent %0d EvictCleans of slice %0d, %0d still open",
            Stalled,
            stalled_since,
            evictions,
            LineSlice,
            env.cores[Stalled].busy
            ));
    if (env.cores[Stalled].busy == 0 && !unstalled())
      sb.fail("test", "every EvictClean of the stalled core completed, so nothing was held");

    // core 6 reads h0 and evicts x
    retries = env.cores[Reader].retries;
    timed_read(Reader, hit_line, ReadBound, "ReadShared of h0", read_txn, read_sent, latency,
               read_late);
    if (read_late)
      sb.fail("test", $sformatf(
              "core %0d's ReadShared of h0 (line %h) sent at cycle %0d has no whole CompData %0d cycles later, while core %0d holds %0d EvictCleans of slice %0d without RSP credits",
              Reader,
              hit_line,
              read_sent,
              ReadBound,
              Stalled,
              env.cores[Stalled].busy,
              LineSlice
              ));
    else sb.info($sformatf("MEASURE stalled_hit=%0d cycles to the last beat", latency));
    timed_evict(Reader, held_line, CompBound, "EvictClean of x", evict_txn, evict_sent, latency,
                evict_late);
    if (evict_late)
      sb.fail("test", $sformatf(
              "core %0d's EvictClean of x (line %h) sent at cycle %0d has no Comp %0d cycles later (%0d Retries), while core %0d holds %0d EvictCleans of slice %0d without RSP credits",
              Reader,
              held_line,
              evict_sent,
              CompBound,
              env.cores[Reader].retries - retries,
              Stalled,
              env.cores[Stalled].busy,
              LineSlice
              ));
    else sb.info($sformatf("MEASURE stalled_evict=%0d cycles to Comp", latency));
    expect_eq(env.cores[Reader].retries - retries, 0,
              "Retries of core 6 while core 9 held credits");

    // core 9 consumes again
    while (sb.cycle < stalled_since + Hold) @(posedge env.vif.clk);
    if (!read_late && !evict_late && env.cores[Reader].busy != 0)
      sb.fail("test", "core 6 still has a request open after its answers");
    env.cores[Stalled].hold_rsp_credits = 0;
    resumed = sb.cycle;
    sb.info($sformatf("core %0d consumes RSP again at cycle %0d", Stalled, resumed));
    wait_core_limit(Stalled, ServiceBound, "EvictClean of core 9");
    wait_core_limit(Reader, ServiceBound, "request of core 6");
    if (evict_late) begin
      longint unsigned comp;
      comp = rsp_cycle(Reader, evict_txn, "RspComp", evict_sent);
      sb.info($sformatf(
              "MEASURE held_evict=%0d cycles from REQ at %0d to Comp at %0d, %0d cycles after core %0d consumed again",
              comp - evict_sent,
              evict_sent,
              comp,
              comp - resumed,
              Stalled
              ));
    end
    if (read_late) begin
      longint unsigned last;
      last = last_beat_cycle(Reader, read_txn, read_sent);
      sb.info($sformatf(
              "MEASURE held_read=%0d cycles from REQ at %0d to the last beat at %0d, %0d cycles after core %0d consumed again",
              last - read_sent,
              read_sent,
              last,
              last - resumed,
              Stalled
              ));
    end

    // one Comp for every EvictClean
    foreach (stalled_txns[index]) begin
      if (rsp_count(Stalled, stalled_txns[index], "RspComp", stalled_since) != 1)
        sb.fail("test", $sformatf(
                "EvictClean of line %h: %0d Comps to core %0d",
                stalled_lines[index],
                rsp_count(
                    Stalled, stalled_txns[index], "RspComp", stalled_since
                ),
                Stalled
                ));
    end
    expect_eq(rsp_count(Reader, evict_txn, "RspComp", evict_sent), 1,
              "Comps of core 6's EvictClean");
    expect_poison(Reader, hit_line, 2'b00, "ReadShared of h0");
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Retry and Grant held behind a stalled requester's Retries
  // ===========================================================================

  // Core 9 stops returning RSP credits and sends ReadShared for
  // TrkGen + XbarRspDepth + 4 fresh lines of slice 3 at once, so the general
  // pool fills and the slice retries the rest. Memory answers in the
  // mem_latency of the test. 60 cycles later core 6 reads 4 fresh lines of
  // slice 3, 2 cycles apart. Each of core 6's reads must be answered with
  // Retry within RetryBound cycles when it is retried, be granted by the
  // rule of section 4.15 (grant_monitor) and complete within
  // read_bound cycles of core 9's first REQ, while core 9 still holds its
  // credits. Core 9 then consumes again and every read must complete once.
  task stalled_requester_retry_rsp();
    localparam int unsigned Stalled = 9;
    localparam int unsigned Reader = 6;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned ReaderReads = 4;
    localparam int unsigned ReaderDelay = 60;
    localparam int unsigned ReaderGap = 2;

    // A rejection is decided before the pass, so its Retry takes no longer
    // than a hit's first beat, after every rejection queued ahead of it
    localparam int unsigned RetryBound = HitLatency + RetryQueue;

    int unsigned stalled_reads;
    int unsigned usable;
    int unsigned rounds;
    longint unsigned read_bound;
    longint unsigned hold;
    line_addr_t stalled_lines[$];
    line_addr_t reader_lines[$];
    int stalled_txns[$];
    int reader_txns[$];
    longint unsigned reader_sent[$];
    longint unsigned first_sent;
    longint unsigned stalled_done;
    longint unsigned finished;
    longint unsigned resumed;
    bit open;
    int unsigned reader_retries;
    int unsigned reader_grants;
    logic [31:0] data;

    stalled_reads = BuildCfg.TrkGen + BuildCfg.XbarRspDepth + 4;

    // The home can keep an entry reserved for each Grant of core 9 whose
    // Retry reached it, at most its RSP buffer, and core 6 gets the rest of
    // the general pool. A round is the first wave of core 9's reads, one pass
    // per two cycles (section 8.2), then a Grant and a miss of core 6.
    usable = BuildCfg.TrkGen > cfg.rsp_depth ? BuildCfg.TrkGen - cfg.rsp_depth : 1;
    rounds = (ReaderReads + usable - 1) / usable;
    read_bound = miss_latency() + 2 * BuildCfg.TrkGen +
        rounds * (RetryBound + miss_latency() + ReaderGap * ReaderReads);
    hold = read_bound + 500;

    env.start();
    env.log_ports = 1;
    env.cores[Reader].record = 1;
    if (cfg.mem_latency < 2 * MissMemory)
      sb.fail("test", $sformatf(
              "memory latency %0d is too short for core 9's reads to hold the pool", cfg.mem_latency
              ));

    for (int index = 0; index < ReaderReads; index++)
      reader_lines.push_back(env.line_in_set(LineSlice, index));
    for (int index = 0; index < stalled_reads; index++)
      stalled_lines.push_back(env.line_in_set(LineSlice, ReaderReads + index));

    // core 9 stops consuming RSP and reads its lines at once
    start_grant_monitor();
    env.cores[Stalled].hold_rsp_credits = !unstalled();
    grant_hold(Stalled, !unstalled());
    foreach (stalled_lines[index]) begin
      int txn;
      txn = env.cores[Stalled].read_shared(stalled_lines[index]);
      issue(txn >= 0, "ReadShared of core 9");
      stalled_txns.push_back(txn);
    end
    wait_sent_once(Stalled, stalled_txns[0], "first ReadShared of core 9", first_sent);
    sb.info($sformatf(
            "core %0d holds its RSP credits and sends %0d ReadShared of slice %0d from cycle %0d, core 6's reads are due by cycle %0d",
            Stalled,
            stalled_reads,
            LineSlice,
            first_sent,
            first_sent + read_bound
            ));

    // core 6's reads
    while (sb.cycle < first_sent + ReaderDelay) @(posedge env.vif.clk);
    stalled_done = env.cores[Stalled].done_reqs;
    foreach (reader_lines[index]) begin
      int txn;
      longint unsigned sent;
      txn = env.cores[Reader].read_shared(reader_lines[index]);
      issue(txn >= 0, "ReadShared of core 6");
      wait_sent_once(Reader, txn, "ReadShared of core 6", sent);
      reader_txns.push_back(txn);
      reader_sent.push_back(sent);
      env.wait_cycles(ReaderGap);
    end
    if (env.cores[Stalled].done_reqs != stalled_done)
      sb.fail("test", "a read of core 9 completed before core 6's reads were sent");

    // core 6's reads complete while core 9 holds its credits
    do begin
      @(posedge env.vif.clk);
      open = 0;
      foreach (reader_lines[index]) if (env.cores[Reader].line_busy(reader_lines[index])) open = 1;
    end while (open && sb.cycle <= first_sent + read_bound);
    finished = sb.cycle;
    reader_retries = 0;
    foreach (reader_txns[index]) begin
      longint unsigned retry;
      retry = rsp_cycle(Reader, reader_txns[index], "RspRetry", reader_sent[index]);
      if (retry != 0) reader_retries++;
      if (retry != 0 && retry - reader_sent[index] > RetryBound)
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h sent at cycle %0d was retried at cycle %0d, %0d cycles later",
                Reader,
                reader_lines[index],
                reader_sent[index],
                retry,
                retry - reader_sent[index]
                ));
      if (env.cores[Reader].line_busy(reader_lines[index]))
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h sent at cycle %0d (%s) not completed by cycle %0d, %0d cycles after core %0d's first REQ, while core %0d holds its RSP credits",
                Reader,
                reader_lines[index],
                reader_sent[index],
                retry != 0 ? $sformatf(
                    "Retry at %0d", retry
                ) : "no Retry",
                finished,
                read_bound,
                Stalled,
                Stalled
                ));
    end
    reader_grants = grant_count(Reader, reader_sent[0]);
    if (open)
      sb.info($sformatf(
              "MEASURE stalled_pool: core %0d got %0d Retries and %0d Grants, reads not done %0d cycles after core %0d's first REQ",
              Reader,
              reader_retries,
              reader_grants,
              read_bound,
              Stalled
              ));
    else
      sb.info($sformatf(
              "MEASURE stalled_pool: core %0d got %0d Retries and %0d Grants, reads done %0d cycles after core %0d's first REQ (bound %0d)",
              Reader,
              reader_retries,
              reader_grants,
              finished - first_sent,
              Stalled,
              read_bound
              ));
    if (!open) expect_eq(reader_grants, reader_retries, "Grants against Retries of core 6");

    // core 9 consumes again
    while (sb.cycle < first_sent + hold) @(posedge env.vif.clk);
    if (env.cores[Stalled].busy == 0 && !unstalled())
      sb.fail("test", "every read of the stalled core completed, so nothing was held");
    env.cores[Stalled].hold_rsp_credits = 0;
    grant_hold(Stalled, 1'b0);
    resumed = sb.cycle;
    sb.info($sformatf(
            "core %0d consumes RSP again at cycle %0d with %0d reads open",
            Stalled,
            resumed,
            env.cores[Stalled].busy
            ));
    wait_core_limit(Stalled, 4 * ServiceBound, "ReadShared of core 9");
    wait_core_limit(Reader, ServiceBound, "ReadShared of core 6");
    stop_grant_monitor();
    reader_retries = 0;
    foreach (reader_txns[index]) begin
      longint unsigned retry;
      longint unsigned last;
      retry = rsp_cycle(Reader, reader_txns[index], "RspRetry", reader_sent[index]);
      last  = last_beat_cycle(Reader, reader_txns[index], reader_sent[index]);
      if (retry != 0) reader_retries++;
      if (open)
        sb.info($sformatf(
                "core %0d's ReadShared of line %h sent at cycle %0d: %s, last beat at cycle %0d",
                Reader,
                reader_lines[index],
                reader_sent[index],
                retry != 0 ? $sformatf(
                    "Retry at %0d", retry
                ) : "no Retry",
                last
                ));
    end
    expect_eq(grant_count(Reader, reader_sent[0]), reader_retries,
              "Grants against Retries of core 6");

    // one whole clean CompData for every read
    foreach (stalled_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Stalled, stalled_txns[index], first_sent, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                stalled_lines[index],
                messages,
                beats,
                Stalled
                ));
    end
    foreach (reader_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Reader, reader_txns[index], reader_sent[index], messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                reader_lines[index],
                messages,
                beats,
                Reader
                ));
      expect_poison(Reader, reader_lines[index], 2'b00, "ReadShared of core 6");
    end
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Random traffic with three stalled cores
  // ===========================================================================

  // Random private traffic on every core. From stall_after cycles on, three
  // cores picked by the seed return no RSP credits, or with dat no DAT
  // credits, for stall_cycles cycles. While a request of any other core waits
  // at a slice for its answer, some RSP or DAT message from that slice must
  // reach the core within gap_bound cycles, and a queued REQ must find a
  // credit within as many. Every core that keeps returning RSP credits must
  // be granted by the rule of section 4.15 (grant_monitor). The private lines
  // keep out the forwards that section 4.2 lets a stalled requester delay.
  // The drain and the read-back then compare every line with the reference.
  task stalled_cores_random(bit dat);
    localparam int unsigned StalledCores = 3;

    int unsigned stall_cycles;
    int unsigned stall_after;
    int unsigned picked[$];
    longint unsigned stall_start;
    longint unsigned stall_end;
    longint unsigned stop;
    longint unsigned held_open;

    stall_cycles = 600;
    stall_after  = 2000;
    void'($value$plusargs("stall_cycles=%d", stall_cycles));
    void'($value$plusargs("stall_after=%d", stall_after));

    gap_bound = stall_gap_bound();

    env.start();
    env.log_ports = 1;
    private_pools(cfg.lines_per_core, 0);
    if (cfg.core_bp != 0 || cfg.mem_bp != 0 || cfg.mem_latency_max != 0)
      sb.fail("test",
              "the gap bound holds only without back-pressure and with a fixed memory latency");

    foreach (gap_stalled[core]) gap_stalled[core] = 0;
    while (picked.size() < StalledCores) begin
      int unsigned core;
      core = rng.below(MaxCores);
      if (!gap_stalled[core]) begin
        gap_stalled[core] = 1;
        picked.push_back(core);
      end
    end
    stall_start = sb.cycle + stall_after;
    stall_end   = stall_start + stall_cycles;
    stop        = sb.cycle + cfg.cycles;
    if (stall_end >= stop) sb.fail("test", "the stall window does not end before the traffic");
    sb.info($sformatf(
            "cores %0d, %0d and %0d hold their %s credits from cycle %0d to %0d, gap bound %0d cycles",
            picked[0],
            picked[1],
            picked[2],
            dat ? "DAT" : "RSP",
            stall_start,
            stall_end,
            gap_bound
            ));

    // gap monitor
    gap_watch = 1;
    gap_worst = 0;
    gap_worst_request = "none";
    fork
      gap_monitor();
    join_none
    start_grant_monitor();

    env.traffic(1);
    held_open = 0;
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      if (stall_cycles > 0 && sb.cycle == stall_start) begin
        foreach (picked[index]) begin
          if (dat) env.cores[picked[index]].hold_dat_credits = 1;
          else begin
            env.cores[picked[index]].hold_rsp_credits = 1;
            grant_hold(picked[index], 1'b1);
          end
        end
      end
      if (stall_cycles > 0 && sb.cycle == stall_end) begin
        foreach (picked[index]) begin
          foreach (env.cores[picked[index]].txns[txn]) begin
            if (env.cores[picked[index]].txns[txn].phase inside {crw_core_bfm::TxSent,
                                                                 crw_core_bfm::TxRetried})
              held_open++;
          end
          env.cores[picked[index]].hold_dat_credits = 0;
          env.cores[picked[index]].hold_rsp_credits = 0;
          grant_hold(picked[index], 1'b0);
        end
        sb.info($sformatf("the stalled cores resume with %0d requests open", held_open));
        if (held_open == 0)
          sb.fail("test", "no request of the stalled cores was open at the end of the stall");
      end
    end
    gap_watch = 0;
    sb.info($sformatf(
            "MEASURE worst_gap=%0d cycles without a message from a slice to a waiting core (bound %0d), %s",
            gap_worst,
            gap_bound,
            gap_worst_request
            ));

    // The drain queues every line of a core at once, which the gap bound does
    // not cover, so the env's hang watchdog alone guards it. The Grant bound
    // counts Grants, not cycles, so it stays on.
    env.drain();
    stop_grant_monitor();
    env.readback();
  endtask

  // ===========================================================================
  // Filter victim of a line whose read waits for a stalled requester
  // ===========================================================================

  // Cores 2 and 3 share SfWays - 1 lines in each of TrkVic filter sets of
  // slice 4, and SfWays lines in one more set. Core 5 takes two CompData of
  // slice 1 into its 4-beat DAT buffer, stops consuming DAT and reads one
  // fresh line in each of the first sets, which fills them. Each read passes
  // and its data cannot reach core 5, and its line has the fewest sharers of
  // its set. Core 7 then misses once in each of those sets, and each miss
  // evicts a filter entry. Core 9 misses in the last set, which needs a
  // victim tracker too. While core 5 still holds its credits, core 9's read
  // must deliver its last beat within the slice wait bound of the random
  // stall tests. Core 5 then consumes again, and it must still hold each of
  // its lines, because no filter victim may be taken from a line whose read
  // has passed while another way of the set has none.
  //
  // With evicting set, core 7 misses 300 cycles after core 5's reads, and
  // each of its misses evicts core 5's entry, the one with the fewest present
  // cores (section 4.14), and takes a victim tracker. Core 7's reads must
  // complete, and core 9's read must deliver its last beat at the pace of a
  // miss whose pass evicts an entry of two sharers, while core 5 still holds
  // its credits. Core 5 then consumes again and must hold none of its lines.
  task victim_wait_stalled_read(bit evicting);
    localparam int unsigned Stalled = 5;
    localparam int unsigned SharerA = 2;
    localparam int unsigned SharerB = 3;
    localparam int unsigned Evictor = 7;
    localparam int unsigned Reader = 9;
    localparam int unsigned LineSlice = 4;
    localparam int unsigned FillSlice = 1;
    localparam int unsigned FirstSet = 1;
    localparam int unsigned Hold = 1500;

    // The evicting pass reuses the way at once and the victim tracker issues
    // ahead of it (section 4.14), so the miss takes one more pass slot
    localparam int unsigned VictimPass = 2;

    int unsigned settle;
    int unsigned sets;
    longint unsigned bound;
    line_addr_t shared_lines[$];
    line_addr_t held_lines[$];
    line_addr_t evict_lines[$];
    line_addr_t reader_line;
    line_addr_t filled[2];
    int held_txns[$];
    longint unsigned stalled_since;
    longint unsigned resumed;
    int read_txn;
    longint unsigned read_sent;
    longint unsigned latency;
    bit read_late;
    logic [31:0] data;

    sets   = BuildCfg.TrkVic;
    settle = evicting ? 300 : 200;
    bound  = evicting ? miss_latency() + VictimPass : stall_gap_bound();
    env.start();
    env.log_ports = 1;
    if (cfg.dat_depth != 4)
      sb.fail("test", $sformatf(
              "the stalled core's DAT buffer is %0d beats, the case needs 4", cfg.dat_depth));

    // lines of one slice, by filter set
    for (int set = 0; set <= sets; set++) begin
      int unsigned ways;
      ways = (set < sets) ? BuildCfg.SfWays - 1 : BuildCfg.SfWays;
      for (int way = 0; way < ways; way++)
      shared_lines.push_back(env.line_in_sf_set(LineSlice, FirstSet + set));
      if (set < sets) begin
        held_lines.push_back(env.line_in_sf_set(LineSlice, FirstSet + set));
        evict_lines.push_back(env.line_in_sf_set(LineSlice, FirstSet + set));
      end else begin
        reader_line = env.line_in_sf_set(LineSlice, FirstSet + set);
      end
    end

    // two sharers for every shared line
    foreach (shared_lines[index]) begin
      while (env.cores[SharerA].busy >= 8) @(posedge env.vif.clk);
      issue(env.cores[SharerA].read_shared(shared_lines[index]) >= 0, "ReadShared of core 2");
    end
    wait_core_limit(SharerA, ServiceBound * sets, "ReadShared of core 2");
    foreach (shared_lines[index]) begin
      while (env.cores[SharerB].busy >= 8) @(posedge env.vif.clk);
      issue(env.cores[SharerB].read_shared(shared_lines[index]) >= 0, "ReadShared of core 3");
    end
    wait_core_limit(SharerB, ServiceBound * sets, "ReadShared of core 3");

    // the stalled core's DAT buffer fills and stays full
    env.cores[Stalled].hold_dat_credits = !unstalled();
    foreach (filled[index]) begin
      filled[index] = env.line_in_slice(FillSlice);
      issue_wait(Stalled, env.cores[Stalled].read_shared(filled[index]), filled[index],
                 "ReadShared into the DAT buffer");
    end
    if (!unstalled() &&
        (env.cores[Stalled].dat_free != 0 || env.cores[Stalled].dat_owed != cfg.dat_depth))
      sb.fail("test", $sformatf(
              "core %0d holds %0d of its %0d DAT buffer beats, and the home %0d credits",
              Stalled,
              env.cores[Stalled].dat_owed,
              cfg.dat_depth,
              env.cores[Stalled].dat_free
              ));

    // the stalled core's reads, one per set
    stalled_since = sb.cycle;
    foreach (held_lines[index]) begin
      int txn;
      txn = env.cores[Stalled].read_shared(held_lines[index]);
      issue(txn >= 0, "ReadShared of core 5");
      held_txns.push_back(txn);
    end
    env.wait_cycles(settle);
    foreach (held_txns[index]) begin
      if (!unstalled() && env.cores[Stalled].txns[held_txns[index]].phase != crw_core_bfm::TxSent)
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h is not waiting for its data %0d cycles after its REQ",
                Stalled,
                held_lines[index],
                settle
                ));
    end

    // one filter eviction in each of those sets
    foreach (evict_lines[index]) begin
      issue(env.cores[Evictor].read_shared(evict_lines[index]) >= 0, "ReadShared of core 7");
    end
    wait_core_limit(Evictor, ServiceBound, "ReadShared of core 7");

    // a miss of another core that needs a victim tracker
    timed_read(Reader, reader_line, bound, "ReadShared of core 9", read_txn, read_sent, latency,
               read_late);
    if (read_late)
      sb.fail("test", $sformatf(
              "core %0d's ReadShared of line %h sent at cycle %0d has no whole CompData %0d cycles later, while core %0d holds %0d reads of slice %0d without DAT credits",
              Reader,
              reader_line,
              read_sent,
              bound,
              Stalled,
              env.cores[Stalled].busy,
              LineSlice
              ));
    else sb.info($sformatf("MEASURE victim_stalled_read=%0d cycles to the last beat", latency));

    // the stalled core consumes again
    while (sb.cycle < stalled_since + Hold) @(posedge env.vif.clk);
    env.cores[Stalled].hold_dat_credits = 0;
    resumed = sb.cycle;
    sb.info($sformatf("core %0d consumes DAT again at cycle %0d", Stalled, resumed));
    wait_core_limit(Stalled, ServiceBound, "ReadShared of core 5");
    wait_core_limit(Reader, ServiceBound, "ReadShared of core 9");
    if (read_late) begin
      longint unsigned last;
      last = last_beat_cycle(Reader, read_txn, read_sent);
      sb.info($sformatf(
              "MEASURE held_victim_read=%0d cycles from REQ at %0d to the last beat at %0d, %0d cycles after core %0d consumed again",
              last - read_sent,
              read_sent,
              last,
              last - resumed,
              Stalled
              ));
    end

    // back-invalidation of the stalled core's lines only when evicted. A victim
    // parked on a read takes its tracker after that read ends, so its snoop can
    // follow the last port transaction and is waited for up to ServiceBound.
    if (evicting) begin
      bit pending;
      env.wait_idle();
      for (int guard = 0; guard < ServiceBound; guard++) begin
        pending = 1'b0;
        foreach (held_lines[index])
          if (env.cores[Stalled].state_of(held_lines[index]) != StI) pending = 1'b1;
        if (!pending) break;
        @(posedge env.vif.clk);
      end
      env.wait_idle();
    end
    foreach (held_lines[index])
      expect_state(Stalled, held_lines[index], evicting ? StI : StE,
                   "core 5's line after it consumed again");
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // Each waiting request is timed from its REQ or from the last message that
  // its slice sent its core, whichever is later
  task gap_monitor();
    longint unsigned last_message[MaxCores][MaxSlices];
    int unsigned seen[MaxCores];
    longint unsigned credit_wait[MaxCores];
    bit failed;
    foreach (seen[core]) begin
      seen[core] = env.port_log[core].size();
      credit_wait[core] = 0;
      foreach (last_message[core][slice]) last_message[core][slice] = 0;
    end
    failed = 0;
    while (gap_watch && !failed) begin
      @(posedge env.vif.clk);
      foreach (env.cores[core]) begin
        crw_core_bfm bfm;
        if (gap_stalled[core]) continue;
        bfm = env.cores[core];
        while (seen[core] < env.port_log[core].size()) begin
          crw_env::port_msg_t entry;
          entry = env.port_log[core][seen[core]];
          seen[core]++;
          if (entry.channel != "SNP" && entry.src >= NodeSliceBase &&
              entry.src < NodeSliceBase + MaxSlices)
            last_message[core][entry.src-NodeSliceBase] = entry.cycle;
        end

        // queued REQ without a credit
        if (bfm.req_q.size() == 0 || bfm.req_credits > 0 || bfm.hold_requests)
          credit_wait[core] = 0;
        else if (credit_wait[core] == 0) credit_wait[core] = sb.cycle;
        else if (sb.cycle - credit_wait[core] > gap_bound && !failed) begin
          sb.fail("test", $sformatf(
                  "core%0d has had a REQ queued without a REQ credit since cycle %0d, over %0d cycles",
                  core,
                  credit_wait[core],
                  gap_bound
                  ));
          failed = 1;
        end
        if (sb.cycle % 4 != 0) continue;

        // requests waiting for their slice
        foreach (bfm.txns[txn]) begin
          longint unsigned since;
          int unsigned slice;
          if (bfm.txns[txn].phase != crw_core_bfm::TxSent) continue;
          slice = bfm.txns[txn].slice;
          since = bfm.txns[txn].sent_cycle;
          if (last_message[core][slice] > since) since = last_message[core][slice];
          if (sb.cycle - since > gap_worst) begin
            gap_worst = sb.cycle - since;
            gap_worst_request = $sformatf(
                "core%0d's %s of line %h to slice %0d sent at cycle %0d",
                core,
                bfm.txns[txn].op.name(),
                bfm.txns[txn].line,
                slice,
                bfm.txns[txn].sent_cycle
            );
          end
          if (sb.cycle - since > gap_bound && !failed) begin
            sb.fail("test", $sformatf(
                    "core%0d's %s of line %h (txn %0d) sent at cycle %0d to slice %0d has had no message from the slice since cycle %0d, %0d cycles",
                    core,
                    bfm.txns[txn].op.name(),
                    bfm.txns[txn].line,
                    txn,
                    bfm.txns[txn].sent_cycle,
                    slice,
                    since,
                    sb.cycle - since
                    ));
            failed = 1;
          end
        end
      end
    end
    if (failed) stop_hung();
  endtask

  // ===========================================================================
  // Grant monitor
  // ===========================================================================

  // Retries and Grants are counted as they reach the core ports, because the
  // testbench sees only the ports of the top. A Grant of another core that
  // reaches its port in the cycle of the Retry is not counted against it.

  task start_grant_monitor();
    foreach (grant_held[core]) begin
      grant_held[core] = 0;
      foreach (grant_waits[core][list]) grant_waits[core][list].delete();
    end
    foreach (grant_total[list]) grant_total[list] = 0;
    grant_checked = 0;
    grant_worst = 0;
    grant_worst_rank = 1;
    grant_worst_request = "none";
    grant_watch = 1;
    fork
      grant_monitor();
    join_none
  endtask

  function void stop_grant_monitor();
    longint unsigned pending;
    grant_watch = 0;
    pending = 0;
    foreach (grant_waits[core, list]) pending += grant_waits[core][list].size();
    sb.info($sformatf(
            "MEASURE worst_grant=%0d Grants of its pool after its Retry at rank %0d (bound %0d), %s, %0d Grants checked, %0d Retries still pending",
            grant_worst,
            grant_worst_rank,
            GrantRound * grant_worst_rank,
            grant_worst_request,
            grant_checked,
            pending
            ));
  endfunction

  // A core that holds its RSP credits loses the bound for every Retry that is
  // pending or reaches it while it holds them
  function void grant_hold(int unsigned core, bit held);
    grant_held[core] = held;
    if (held)
      foreach (grant_waits[core][list])
      foreach (grant_waits[core][list][index]) grant_waits[core][list][index].exempt = 1;
  endfunction

  function int unsigned retry_list_of(crw_env::port_msg_t entry);
    return (entry.src - NodeSliceBase) * NumRetryPools + int'(entry.pool);
  endfunction

  function bit from_slice(crw_env::port_msg_t entry);
    return entry.channel == "RSP" && entry.src >= NodeSliceBase &&
        entry.src < NodeSliceBase + MaxSlices;
  endfunction

  task grant_monitor();
    int unsigned seen[MaxCores];
    bit failed;
    foreach (seen[core]) seen[core] = env.port_log[core].size();
    failed = 0;
    while (grant_watch && !failed) begin
      longint unsigned arrived[RetryLists];
      @(posedge env.vif.clk);
      foreach (arrived[list]) arrived[list] = 0;

      // Grants against the counts before this cycle
      foreach (seen[core]) begin
        for (int index = seen[core]; index < env.port_log[core].size(); index++) begin
          crw_env::port_msg_t entry;
          retry_wait_t        waiting;
          int unsigned        list;
          longint unsigned    waited;
          entry = env.port_log[core][index];
          if (entry.cycle != sb.cycle) begin
            sb.fail("test", $sformatf(
                    "grant monitor: core%0d message of cycle %0d read in cycle %0d",
                    core,
                    entry.cycle,
                    sb.cycle
                    ));
            failed = 1;
          end
          if (!from_slice(entry) || entry.op != "RspGrant") continue;
          list = retry_list_of(entry);
          arrived[list]++;
          if (grant_waits[core][list].size() == 0) begin
            sb.fail("test", $sformatf(
                    "core%0d got a Grant of pool %s from slice %0d with no Retry pending",
                    core,
                    entry.pool.name(),
                    entry.src - NodeSliceBase
                    ));
            failed = 1;
            continue;
          end
          waiting = grant_waits[core][list].pop_front();
          waited  = grant_total[list] - waiting.grants + 1;
          if (waiting.exempt) continue;
          grant_checked++;
          if (waited * grant_worst_rank > grant_worst * waiting.rank) begin
            grant_worst = waited;
            grant_worst_rank = waiting.rank;
            grant_worst_request = $sformatf(
                "core%0d's txn %0d of slice %0d, Retry at cycle %0d, Grant at cycle %0d",
                core,
                waiting.txn,
                entry.src - NodeSliceBase,
                waiting.cycle,
                entry.cycle
            );
          end
          if (waited > GrantRound * waiting.rank) begin
            sb.fail("test", $sformatf(
                    "core%0d's txn %0d, retried by slice %0d in pool %s at cycle %0d with rank %0d, was granted at cycle %0d as Grant %0d of its pool after the Retry, over %0d",
                    core,
                    waiting.txn,
                    entry.src - NodeSliceBase,
                    entry.pool.name(),
                    waiting.cycle,
                    waiting.rank,
                    entry.cycle,
                    waited,
                    GrantRound * waiting.rank
                    ));
            failed = 1;
          end
        end
      end
      foreach (grant_total[list]) grant_total[list] += arrived[list];

      // Retries after the Grants of their cycle
      foreach (seen[core]) begin
        for (int index = seen[core]; index < env.port_log[core].size(); index++) begin
          crw_env::port_msg_t entry;
          int unsigned        list;
          entry = env.port_log[core][index];
          if (!from_slice(entry) || entry.op != "RspRetry") continue;
          list = retry_list_of(entry);
          grant_waits[core][list].push_back('{entry.cycle, grant_total[list],
                                            grant_waits[core][list].size() + 1, entry.txn,
                                            grant_held[core]});
        end
        seen[core] = env.port_log[core].size();
      end

      // Retries that can no longer be granted in time
      foreach (grant_waits[core, list]) begin
        foreach (grant_waits[core][list][index]) begin
          retry_wait_t waiting;
          waiting = grant_waits[core][list][index];
          if (waiting.exempt || failed) continue;
          if (grant_total[list] - waiting.grants >= GrantRound * waiting.rank) begin
            sb.fail("test", $sformatf(
                    "core%0d's txn %0d, retried by slice %0d in pool %0d at cycle %0d with rank %0d, has no Grant after %0d Grants of its pool",
                    core,
                    waiting.txn,
                    list / NumRetryPools,
                    list % NumRetryPools,
                    waiting.cycle,
                    waiting.rank,
                    grant_total[list] - waiting.grants
                    ));
            failed = 1;
          end
        end
      end
    end
    if (failed) stop_hung();
  endtask
endclass
