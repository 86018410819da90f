// =============================================================================
// crw_tests_hold.svh : Top-level tests of pools held by stalled cores
// =============================================================================

class crw_tests_hold extends crw_tests_share;

  // One pass slot of a slice (Microarchitecture, section 8.2)
  localparam int unsigned PassSlot = 2;

  // Cycles from a Grant at the core model to its resend on core_in_i
  localparam int unsigned CoreTurn = 2;

  // A rejection is decided before the pass, so its Retry takes no longer
  // than a hit's first beat, after every rejection queued ahead of it
  localparam int unsigned RetryBound = HitLatency + RetryQueue;

  // Cycles of one Retry and Grant round trip of a request that is retried
  // once. The Retry reaches the core within RetryBound cycles of the REQ. With
  // one Retry pending, the Grant is at most the 16th Grant of the pool after
  // it (Interface Specification, section 4.15). At the pace of hits an entry
  // frees at least once per pass slot, so those Grants take at most
  // GrantRound pass slots, and the core resends in CoreTurn cycles.
  localparam int unsigned GrantTrip = RetryBound + GrantRound * PassSlot + CoreTurn;

  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "stalled_requester_pool_dat": stalled_requester_pool_dat();
      "stalled_requester_pool_rsp": stalled_requester_pool_rsp();
      "stalled_cores_store_rsp":    stalled_cores_store_rsp();
      "victim_evict_stalled_read":  victim_wait_stalled_read(1'b1);
      default:                      found = 0;
    endcase
  endtask

  function int unsigned retries_since(int unsigned core, int unsigned txn, longint unsigned since);
    return rsp_count(core, txn, "RspRetry", since);
  endfunction

  // ===========================================================================
  // General pool held by a requester that stops consuming DAT
  // ===========================================================================

  // Core 2 reads line h0 of slice 6 into E and evicts it, so the LLC holds h0
  // and no core does. Core 10 takes two CompData of slice 1 into its 4-beat
  // DAT buffer, stops consuming DAT and sends ReadShared for TrkGen + 4 fresh
  // lines of slice 6, ReadGap cycles apart. Quiet cycles after the last of
  // them core 11 reads h0. While core 10 still holds its credits, the read
  // must deliver its last beat within a hit and one Retry and Grant round
  // trip of its first REQ. Core 10 then consumes again, and every read of
  // both cores must complete once, unpoisoned and with the reference data.
  task stalled_requester_pool_dat();
    localparam int unsigned Stalled = 10;
    localparam int unsigned Reader = 11;
    localparam int unsigned Filler = 2;
    localparam int unsigned LineSlice = 6;
    localparam int unsigned FillSlice = 1;
    localparam int unsigned ReadGap = 4;
    localparam int unsigned Quiet = 400;
    localparam int unsigned Hold = 1000;
    localparam int unsigned ReadBound = HitLatency + 1 + GrantTrip;

    int unsigned stalled_reads;
    line_addr_t hit_line;
    line_addr_t filled[2];
    line_addr_t stalled_lines[$];
    int stalled_txns[$];
    longint unsigned stalled_since;
    longint unsigned last_read;
    longint unsigned resumed;
    int read_txn;
    longint unsigned read_sent;
    longint unsigned latency;
    bit read_late;
    logic [31:0] data;

    stalled_reads = BuildCfg.TrkGen + 4;
    env.start();
    env.log_ports = 1;
    env.cores[Reader].record = 1;
    if (cfg.dat_depth != 4)
      sb.fail("test", $sformatf(
              "the stalled core's DAT buffer is %0d beats, the case needs 4", cfg.dat_depth));

    // lines of distinct LLC sets
    hit_line = env.line_in_set(LineSlice, 0);
    for (int index = 0; index < stalled_reads; index++)
      stalled_lines.push_back(env.line_in_set(LineSlice, 1 + index));

    // h0 in the LLC with no holder
    issue_wait(Filler, env.cores[Filler].read_shared(hit_line), hit_line, "ReadShared of h0");
    expect_state(Filler, hit_line, StE, "ReadShared of h0");
    issue_wait(Filler, env.cores[Filler].evict_clean(hit_line), hit_line, "EvictClean of h0");
    expect_state(Filler, hit_line, StI, "EvictClean of h0");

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

    // the stalled core's reads of slice 6
    env.cores[Stalled].record = 1;
    stalled_since = sb.cycle;
    foreach (stalled_lines[index]) begin
      int txn;
      txn = env.cores[Stalled].read_shared(stalled_lines[index]);
      issue(txn >= 0, "ReadShared of core 10");
      stalled_txns.push_back(txn);
      env.wait_cycles(ReadGap);
    end
    last_read = sb.cycle;
    while (sb.cycle < last_read + Quiet) @(posedge env.vif.clk);
    sb.info($sformatf(
            "core %0d holds its DAT credits since cycle %0d and sent %0d ReadShared of slice %0d, %0d still open",
            Stalled,
            stalled_since,
            stalled_reads,
            LineSlice,
            env.cores[Stalled].busy
            ));
    if (env.cores[Stalled].busy == 0 && !unstalled())
      sb.fail("test", "every read of the stalled core completed, so nothing was held");

    // core 11 reads h0
    timed_read(Reader, hit_line, ReadBound, "ReadShared of h0", read_txn, read_sent, latency,
               read_late);
    if (read_late)
      sb.fail("test", $sformatf(
              "core %0d's ReadShared of h0 (line %h) sent at cycle %0d has no whole CompData %0d cycles later (%0d Retries), while core %0d holds %0d reads of slice %0d without DAT credits",
              Reader,
              hit_line,
              read_sent,
              ReadBound,
              retries_since(
                  Reader, read_txn, read_sent
              ),
              Stalled,
              env.cores[Stalled].busy,
              LineSlice
              ));
    else
      sb.info($sformatf(
              "MEASURE pool_dat_hit=%0d cycles from the first REQ to the last beat, %0d Retries, %0d Grants (bound %0d)",
              latency,
              retries_since(
                  Reader, read_txn, read_sent
              ),
              grant_count(
                  Reader, read_sent
              ),
              ReadBound
              ));

    // the stalled core consumes again once the read is done
    while (sb.cycle < stalled_since + Hold || (sb.cycle < stalled_since + 2 * Hold &&
                                               env.cores[Reader].line_busy(
        hit_line
    )))
      @(posedge env.vif.clk);
    env.cores[Stalled].hold_dat_credits = 0;
    resumed = sb.cycle;
    sb.info($sformatf(
            "core %0d consumes DAT again at cycle %0d with %0d reads open",
            Stalled,
            resumed,
            env.cores[Stalled].busy
            ));
    wait_core_limit(Stalled, ServiceBound, "ReadShared of core 10");
    wait_core_limit(Reader, ServiceBound, "ReadShared of core 11");
    if (read_late) begin
      longint unsigned last;
      last = last_beat_cycle(Reader, read_txn, read_sent);
      sb.info($sformatf(
              "MEASURE pool_dat_held_hit=%0d cycles from the first REQ at %0d to the last beat at %0d, %0d Retries, %0d Grants, last beat %0d cycles after core %0d consumed again",
              last - read_sent,
              read_sent,
              last,
              retries_since(
                  Reader, read_txn, read_sent
              ),
              grant_count(
                  Reader, read_sent
              ),
              longint'(last) - longint'(resumed),
              Stalled
              ));
    end

    // one whole clean CompData for every read
    foreach (stalled_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Stalled, stalled_txns[index], stalled_since, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                stalled_lines[index],
                messages,
                beats,
                Stalled
                ));
      expect_poison(Stalled, stalled_lines[index], 2'b00, "ReadShared of core 10");
    end
    begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Reader, read_txn, read_sent, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                hit_line,
                messages,
                beats,
                Reader
                ));
    end
    expect_poison(Reader, hit_line, 2'b00, "ReadShared of h0");
    expect_eq(grant_count(Reader, read_sent), retries_since(Reader, read_txn, read_sent),
              "Grants against Retries of core 11");
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Writeback pool held by a requester that stops consuming RSP
  // ===========================================================================

  // Core 6 holds line x of slice 3 in E. Core 9 holds rsp_depth +
  // link_rsp_cap + TrkWb + 4 fresh lines of slice 3 in E, stops returning RSP
  // credits and sends an EvictClean for each line, EvictGap cycles apart,
  // so its Comps fill its RSP buffer and its part of the slice link and can
  // hold every writeback entry. Quiet cycles after the last of them core 6
  // evicts x. While core 9 still holds its credits, the Comp must reach core
  // 6 within an unloaded EvictClean and one Retry and Grant round trip of its
  // first REQ. Core 9 then consumes again, and every EvictClean of both cores
  // must get one Comp.
  task stalled_requester_pool_rsp();
    localparam int unsigned Stalled = 9;
    localparam int unsigned Reader = 6;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned EvictGap = 2;
    localparam int unsigned Quiet = 300;
    localparam int unsigned Hold = 1000;

    // An EvictClean is answered in its own pass (section 4.9), and its Comp,
    // decided no later than P8, takes the crossbar path of a hit's first beat
    localparam int unsigned CompBound = HitLatency;
    localparam int unsigned EvictBound = CompBound + GrantTrip;

    int unsigned evictions;
    line_addr_t held_line;
    line_addr_t probe_line;
    line_addr_t stalled_lines[$];
    int stalled_txns[$];
    longint unsigned stalled_since;
    longint unsigned last_evict;
    longint unsigned resumed;
    int evict_txn;
    longint unsigned evict_sent;
    longint unsigned latency;
    bit evict_late;
    int probe_txn;
    longint unsigned probe_sent;
    bit probe_late;
    logic [31:0] data;

    evictions = cfg.rsp_depth + link_rsp_cap(BuildCfg) + BuildCfg.TrkWb + 4;
    env.start();
    env.log_ports = 1;
    env.cores[Reader].record = 1;
    if (cfg.rsp_depth != 4)
      sb.fail("test", $sformatf(
              "the stalled core's RSP buffer is %0d entries, the case needs 4", cfg.rsp_depth));

    // lines of distinct LLC sets
    held_line  = env.line_in_set(LineSlice, 0);
    probe_line = env.line_in_set(LineSlice, 1);
    for (int index = 0; index < evictions; index++)
      stalled_lines.push_back(env.line_in_set(LineSlice, 2 + index));

    // x and the probe line in E at core 6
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

    // core 6 evicts x
    timed_evict(Reader, held_line, EvictBound, "EvictClean of x", evict_txn, evict_sent, latency,
                evict_late);
    if (evict_late)
      sb.fail("test", $sformatf(
              "core %0d's EvictClean of x (line %h) sent at cycle %0d has no Comp %0d cycles later (%0d Retries), while core %0d holds %0d EvictCleans of slice %0d without RSP credits",
              Reader,
              held_line,
              evict_sent,
              EvictBound,
              retries_since(
                  Reader, evict_txn, evict_sent
              ),
              Stalled,
              env.cores[Stalled].busy,
              LineSlice
              ));
    else
      sb.info($sformatf(
              "MEASURE pool_rsp_evict=%0d cycles from the first REQ to Comp, %0d Retries, %0d Grants (bound %0d)",
              latency,
              retries_since(
                  Reader, evict_txn, evict_sent
              ),
              grant_count(
                  Reader, evict_sent
              ),
              EvictBound
              ));

    // core 9 consumes again once the EvictClean is done
    while (sb.cycle < stalled_since + Hold || (sb.cycle < stalled_since + 2 * Hold &&
                                               env.cores[Reader].line_busy(
        held_line
    )))
      @(posedge env.vif.clk);
    env.cores[Stalled].hold_rsp_credits = 0;
    resumed = sb.cycle;
    sb.info($sformatf(
            "core %0d consumes RSP again at cycle %0d with %0d EvictCleans open",
            Stalled,
            resumed,
            env.cores[Stalled].busy
            ));
    wait_core_limit(Stalled, ServiceBound, "EvictClean of core 9");
    wait_core_limit(Reader, ServiceBound, "EvictClean of core 6");
    if (evict_late) begin
      longint unsigned comp;
      comp = rsp_cycle(Reader, evict_txn, "RspComp", evict_sent);
      sb.info($sformatf(
              "MEASURE pool_rsp_held_evict=%0d cycles from the first REQ at %0d to Comp at %0d, %0d Retries, %0d Grants, Comp %0d cycles after core %0d consumed again",
              comp - evict_sent,
              evict_sent,
              comp,
              retries_since(
                  Reader, evict_txn, evict_sent
              ),
              grant_count(
                  Reader, evict_sent
              ),
              longint'(comp) - longint'(resumed),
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
      expect_state(Stalled, stalled_lines[index], StI, "core 9's line after its EvictClean");
    end
    expect_eq(rsp_count(Reader, evict_txn, "RspComp", evict_sent), 1,
              "Comps of core 6's EvictClean");
    expect_eq(grant_count(Reader, evict_sent), retries_since(Reader, evict_txn, evict_sent),
              "Grants against Retries of core 6");
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Rejection store with twelve stalled cores
  // ===========================================================================

  // Cores 1 to 12 stop returning RSP credits and each sends ReadShared for
  // TrkGen / 2 + 8 fresh lines of slice 3 at once, so the general pool fills
  // and the slice retries many of them. Memory answers in the mem_latency of
  // the test. ReaderDelay cycles after the first of those REQs core 14 reads
  // 4 fresh lines of slice 3, ReaderGap cycles apart. While the twelve hold
  // their credits, each of core 14's reads must be answered with Retry
  // within RetryBound cycles when it is retried, be granted by the rule of
  // section 4.15 (grant_monitor) and complete within read_bound cycles of the
  // first REQ, and while a read of core 14 waits at the slice some message of
  // the slice must reach it within gap_bound cycles (gap_monitor). The twelve
  // then consume again and every read must complete once.
  task stalled_cores_store_rsp();
    localparam int unsigned StalledCores = 12;
    localparam int unsigned FirstStalled = 1;
    localparam int unsigned Reader = 14;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned ReaderReads = 4;
    localparam int unsigned ReaderDelay = 60;
    localparam int unsigned ReaderGap = 2;

    int unsigned stalled_reads;
    int unsigned competing;
    int unsigned retry_bound;
    int unsigned rounds;
    longint unsigned read_bound;
    longint unsigned resume_bound;
    longint unsigned hold;
    line_addr_t stalled_lines[StalledCores][$];
    line_addr_t reader_lines[$];
    int stalled_txns[StalledCores][$];
    int reader_txns[$];
    longint unsigned reader_sent[$];
    longint unsigned first_sent;
    longint unsigned finished;
    longint unsigned resumed;
    int unsigned open_stalled;
    int unsigned stalled_retries;
    int unsigned reader_retries;
    int unsigned reader_grants;
    bit open;
    string outcome;
    logic [31:0] data;

    stalled_reads = BuildCfg.TrkGen / 2 + 8;

    // The first wave of the stalled cores' reads fills the pool, one pass per
    // pass slot, and frees it after a miss. The stalled cores have had no RSP
    // credit for far more than 32 cycles by then, so section 4.15 passes them
    // over and every entry that frees is granted to core 14 while it has a
    // Retry pending. A round is a Retry, a Grant and a miss of core 14.
    //
    // In a control run the twelve consume, so their reads compete for every
    // entry and their Retries can fill the rejection store ahead of core
    // 14's (architecture, section 4.3: 4 shares + XbarReqDepth + 4 entries).
    competing = ReaderReads + (unstalled() ? StalledCores * stalled_reads : 0);
    retry_bound = unstalled() ?
        HitLatency + 4 * (BuildCfg.XbarReqDepth + 2) + BuildCfg.XbarReqDepth + 4 : RetryBound;
    rounds = (competing + BuildCfg.TrkGen - 1) / BuildCfg.TrkGen;
    read_bound = miss_latency() + PassSlot * BuildCfg.TrkGen +
        rounds * (retry_bound + miss_latency()) + ReaderGap * ReaderReads;
    hold = read_bound + 500;

    // After the resume every read is retried at most once per round of the
    // whole pool
    resume_bound = (StalledCores * stalled_reads / BuildCfg.TrkGen + 1) *
        (RetryBound + miss_latency() + PassSlot * BuildCfg.TrkGen);
    gap_bound = stall_gap_bound();

    env.start();
    env.log_ports = 1;
    env.cores[Reader].record = 1;
    if (cfg.mem_latency < 2 * MissMemory)
      sb.fail("test", $sformatf(
              "memory latency %0d is too short for the stalled cores' reads to hold the pool",
              cfg.mem_latency
              ));
    if (cfg.core_bp != 0 || cfg.mem_bp != 0 || cfg.mem_latency_max != 0)
      sb.fail("test",
              "the gap bound holds only without back-pressure and with a fixed memory latency");

    for (int index = 0; index < ReaderReads; index++)
      reader_lines.push_back(env.line_in_set(LineSlice, index));
    for (int stalled = 0; stalled < StalledCores; stalled++)
      for (int index = 0; index < stalled_reads; index++)
        stalled_lines[stalled].push_back(env.line_in_set(
                                         LineSlice, ReaderReads + stalled * stalled_reads + index));

    // monitors
    foreach (gap_stalled[core]) gap_stalled[core] = 0;
    for (int stalled = 0; stalled < StalledCores; stalled++) gap_stalled[FirstStalled+stalled] = 1;
    gap_watch = 1;
    gap_worst = 0;
    gap_worst_request = "none";
    fork
      gap_monitor();
    join_none
    start_grant_monitor();

    // the stalled cores stop consuming RSP and send their reads at once
    for (int stalled = 0; stalled < StalledCores; stalled++) begin
      env.cores[FirstStalled+stalled].hold_rsp_credits = !unstalled();
      grant_hold(FirstStalled + stalled, !unstalled());
    end
    for (int stalled = 0; stalled < StalledCores; stalled++) begin
      for (int index = 0; index < stalled_lines[stalled].size(); index++) begin
        int txn;
        txn = env.cores[FirstStalled+stalled].read_shared(stalled_lines[stalled][index]);
        issue(txn >= 0, "ReadShared of a stalled core");
        stalled_txns[stalled].push_back(txn);
      end
    end
    wait_sent_once(FirstStalled, stalled_txns[0][0], "first ReadShared of a stalled core",
                   first_sent);
    sb.info($sformatf(
            "cores %0d to %0d hold their RSP credits and send %0d ReadShared each to slice %0d from cycle %0d, core %0d's reads are due by cycle %0d, gap bound %0d cycles",
            FirstStalled,
            FirstStalled + StalledCores - 1,
            stalled_reads,
            LineSlice,
            first_sent,
            Reader,
            first_sent + read_bound,
            gap_bound
            ));

    // core 14's reads
    while (sb.cycle < first_sent + ReaderDelay) @(posedge env.vif.clk);
    foreach (reader_lines[index]) begin
      int txn;
      txn = env.cores[Reader].read_shared(reader_lines[index]);
      issue(txn >= 0, "ReadShared of core 14");
      reader_txns.push_back(txn);
      reader_sent.push_back(0);
      env.wait_cycles(ReaderGap);
    end

    // core 14's reads complete while the twelve hold their credits
    do begin
      @(posedge env.vif.clk);
      foreach (reader_txns[index]) begin
        if (reader_sent[index] == 0 && reader_txns[index] >= 0 &&
            env.cores[Reader].txns[reader_txns[index]].phase != crw_core_bfm::TxQueued)
          reader_sent[index] = env.cores[Reader].txns[reader_txns[index]].sent_cycle;
      end
      open = 0;
      foreach (reader_lines[index]) if (env.cores[Reader].line_busy(reader_lines[index])) open = 1;
    end while (open && sb.cycle <= first_sent + read_bound);
    finished = sb.cycle;
    reader_retries = 0;
    foreach (reader_txns[index]) begin
      longint unsigned retry;
      if (reader_sent[index] == 0) begin
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h was not sent by cycle %0d",
                Reader,
                reader_lines[index],
                finished
                ));
        continue;
      end
      retry = rsp_cycle(Reader, reader_txns[index], "RspRetry", reader_sent[index]);
      if (retry != 0) reader_retries++;
      if (retry != 0 && retry - reader_sent[index] > retry_bound)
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
                "core %0d's ReadShared of line %h sent at cycle %0d (%s) not completed by cycle %0d, %0d cycles after the first REQ of the stalled cores",
                Reader,
                reader_lines[index],
                reader_sent[index],
                retry != 0 ? $sformatf(
                    "Retry at %0d", retry
                ) : "no Retry",
                finished,
                read_bound
                ));
    end
    reader_grants = grant_count(Reader, first_sent);
    outcome = "done";
    if (open) outcome = "not done";
    sb.info($sformatf(
            "MEASURE store_rsp: core %0d got %0d Retries and %0d Grants, reads %s %0d cycles after the first REQ of the stalled cores (bound %0d)",
            Reader,
            reader_retries,
            reader_grants,
            outcome,
            finished - first_sent,
            read_bound
            ));
    if (!open && reader_retries == 0)
      sb.fail("test", "no read of core 14 was retried, so the pool was never full for it");

    // the stalled cores consume again
    while (sb.cycle < first_sent + hold) @(posedge env.vif.clk);
    open_stalled = 0;
    for (int stalled = 0; stalled < StalledCores; stalled++)
      open_stalled += env.cores[FirstStalled+stalled].busy;
    if (open_stalled == 0 && !unstalled())
      sb.fail("test", "every read of the stalled cores completed, so nothing was held");
    for (int stalled = 0; stalled < StalledCores; stalled++) begin
      env.cores[FirstStalled+stalled].hold_rsp_credits = 0;
      grant_hold(FirstStalled + stalled, 1'b0);
    end
    resumed = sb.cycle;
    sb.info($sformatf(
            "the stalled cores consume RSP again at cycle %0d with %0d reads open, all due by cycle %0d",
            resumed,
            open_stalled,
            resumed + resume_bound
            ));
    for (int stalled = 0; stalled < StalledCores; stalled++)
      wait_core_limit(FirstStalled + stalled,
                      sb.cycle < resumed + resume_bound ? resumed + resume_bound - sb.cycle : 1,
                      "ReadShared of a stalled core");
    wait_core_limit(Reader, ServiceBound, "ReadShared of core 14");
    gap_watch = 0;
    stop_grant_monitor();
    sb.info($sformatf(
            "MEASURE worst_gap=%0d cycles without a message from a slice to a waiting core (bound %0d), %s",
            gap_worst,
            gap_bound,
            gap_worst_request
            ));
    if (grant_checked == 0) sb.fail("test", "the grant monitor checked no Grant");

    // every stalled core was retried, and every Retry of core 14 granted
    stalled_retries = 0;
    for (int stalled = 0; stalled < StalledCores; stalled++) begin
      int unsigned retries;
      retries = rsp_ops_since(FirstStalled + stalled, "RspRetry", first_sent);
      stalled_retries += retries;
    end
    sb.info($sformatf("the stalled cores got %0d Retries in all", stalled_retries));
    if (stalled_retries == 0) sb.fail("test", "no read of the stalled cores was retried");
    expect_eq(grant_count(Reader, first_sent), rsp_ops_since(Reader, "RspRetry", first_sent),
              "Grants against Retries of core 14");

    // one whole clean CompData for every read
    for (int stalled = 0; stalled < StalledCores; stalled++) begin
      for (int index = 0; index < stalled_lines[stalled].size(); index++) begin
        int unsigned messages;
        int unsigned beats;
        env.compdata_count(FirstStalled + stalled, stalled_txns[stalled][index], first_sent,
                           messages, beats);
        if (messages != 1 || beats != 2)
          sb.fail("test", $sformatf(
                  "line %h: %0d CompData messages and %0d beats to core %0d",
                  stalled_lines[stalled][index],
                  messages,
                  beats,
                  FirstStalled + stalled
                  ));
      end
    end
    foreach (reader_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Reader, reader_txns[index], first_sent, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                reader_lines[index],
                messages,
                beats,
                Reader
                ));
      expect_poison(Reader, reader_lines[index], 2'b00, "ReadShared of core 14");
    end
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask
endclass
