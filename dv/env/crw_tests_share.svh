// =============================================================================
// crw_tests_share.svh : Top-level test of stalled cores' rejections
// =============================================================================

class crw_tests_share extends crw_tests_stall;

  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "stalled_cores_retry_share": stalled_cores_retry_share();
      default:                     found = 0;
    endcase
  endtask

  function int unsigned rsp_ops_since(int unsigned core, string op, longint unsigned since);
    int unsigned count;
    count = 0;
    foreach (env.port_log[core][index]) begin
      if (env.port_log[core][index].cycle >= since && env.port_log[core][index].channel == "RSP" &&
          env.port_log[core][index].op == op)
        count++;
    end
    return count;
  endfunction

  // ===========================================================================
  // Rejections of stalled cores beside retried cores
  // ===========================================================================

  // Cores 1, 5, 9 and 13 stop returning RSP credits and each sends
  // StalledReads ReadShared of fresh lines of slice 3 at once. The general
  // pool fills, and their later reads are rejected again and again while
  // their Retries cannot reach them. ReaderDelay cycles after the first of
  // those REQs, cores 0, 4, 8 and 12 each send ReaderReads ReadShared of
  // fresh lines of slice 3, ReaderGap cycles apart, into the full pool, so
  // they are retried and granted. While the four hold their credits, every
  // read of the other four must complete within read_bound cycles of the
  // first REQ, their Grants must keep the rule of section 4.15
  // (grant_monitor), and while a read of theirs waits at the slice some RSP
  // or DAT message of the slice must reach the core within gap_bound cycles
  // (gap_monitor). The four then consume again and every read must complete
  // once.
  task stalled_cores_retry_share();
    localparam int unsigned Groups = 4;
    localparam int unsigned StalledReads = 20;
    localparam int unsigned ReaderReads = 8;
    localparam int unsigned ReaderDelay = 60;
    localparam int unsigned ReaderGap = 2;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned RetryBound = HitLatency + RetryQueue;

    int unsigned stalled[Groups] = '{1, 5, 9, 13};
    int unsigned readers[Groups] = '{0, 4, 8, 12};
    int unsigned competing;
    int unsigned rounds;
    longint unsigned read_bound;
    longint unsigned hold;
    line_addr_t stalled_lines[Groups][$];
    line_addr_t reader_lines[Groups][$];
    int stalled_txns[Groups][$];
    int reader_txns[Groups][$];
    longint unsigned first_sent;
    longint unsigned finished;
    longint unsigned resumed;
    int unsigned open_stalled;
    int unsigned reader_retries;
    int unsigned reader_grants;
    int unsigned stalled_retries;
    bit open;
    string outcome;
    logic [31:0] data;

    // Once the first wave of the stalled cores' reads has left the pool, it
    // serves the other cores' reads and at most one REQ buffer of new reads
    // of each stalled core, one read per entry per round of Retry, Grant and
    // miss. In a control run the four resend every read.
    competing = Groups * ReaderReads +
        Groups * (unstalled() ? StalledReads : BuildCfg.XbarReqDepth);
    rounds = (competing + BuildCfg.TrkGen - 1) / BuildCfg.TrkGen;
    read_bound = miss_latency() + 2 * BuildCfg.TrkGen + rounds * (RetryBound + miss_latency()) +
        ReaderGap * ReaderReads;
    hold = read_bound + 500;
    gap_bound = stall_gap_bound();

    env.start();
    env.log_ports = 1;
    foreach (readers[group]) env.cores[readers[group]].record = 1;
    if (cfg.mem_latency < 2 * MissMemory)
      sb.fail("test", $sformatf(
              "memory latency %0d is too short for the stalled cores' reads to hold the pool",
              cfg.mem_latency
              ));
    if (cfg.core_bp != 0 || cfg.mem_bp != 0 || cfg.mem_latency_max != 0)
      sb.fail("test",
              "the gap bound holds only without back-pressure and with a fixed memory latency");

    for (int group = 0; group < Groups; group++) begin
      for (int index = 0; index < StalledReads; index++)
      stalled_lines[group].push_back(env.line_in_set(LineSlice, group * StalledReads + index));
      for (int index = 0; index < ReaderReads; index++)
      reader_lines[group].push_back(
          env.line_in_set(LineSlice, Groups * StalledReads + group * ReaderReads + index));
    end

    // monitors
    foreach (gap_stalled[core]) gap_stalled[core] = 0;
    foreach (stalled[group]) gap_stalled[stalled[group]] = 1;
    gap_watch = 1;
    gap_worst = 0;
    gap_worst_request = "none";
    fork
      gap_monitor();
    join_none
    start_grant_monitor();

    // the stalled cores stop consuming RSP and send their reads at once
    foreach (stalled[group]) begin
      env.cores[stalled[group]].hold_rsp_credits = !unstalled();
      grant_hold(stalled[group], !unstalled());
    end
    foreach (stalled[group]) begin
      foreach (stalled_lines[group][index]) begin
        int txn;
        txn = env.cores[stalled[group]].read_shared(stalled_lines[group][index]);
        issue(txn >= 0, "ReadShared of a stalled core");
        stalled_txns[group].push_back(txn);
      end
    end
    wait_sent_once(stalled[0], stalled_txns[0][0], "first ReadShared of a stalled core",
                   first_sent);
    sb.info($sformatf(
            "cores %0d, %0d, %0d and %0d hold their RSP credits and send %0d ReadShared each to slice %0d from cycle %0d, the other reads are due by cycle %0d, gap bound %0d cycles",
            stalled[0],
            stalled[1],
            stalled[2],
            stalled[3],
            StalledReads,
            LineSlice,
            first_sent,
            first_sent + read_bound,
            gap_bound
            ));

    // the other cores' reads into the full pool
    while (sb.cycle < first_sent + ReaderDelay) @(posedge env.vif.clk);
    for (int index = 0; index < ReaderReads; index++) begin
      foreach (readers[group]) begin
        int txn;
        txn = env.cores[readers[group]].read_shared(reader_lines[group][index]);
        issue(txn >= 0, "ReadShared of a reader");
        reader_txns[group].push_back(txn);
      end
      env.wait_cycles(ReaderGap);
    end

    // the other cores' reads complete while the four hold their credits
    do begin
      @(posedge env.vif.clk);
      open = 0;
      foreach (readers[group])
      foreach (reader_lines[group][index])
      if (env.cores[readers[group]].line_busy(reader_lines[group][index])) open = 1;
    end while (open && sb.cycle <= first_sent + read_bound);
    finished = sb.cycle;
    reader_retries = 0;
    reader_grants = 0;
    foreach (readers[group]) begin
      reader_retries += rsp_ops_since(readers[group], "RspRetry", first_sent);
      reader_grants += rsp_ops_since(readers[group], "RspGrant", first_sent);
      foreach (reader_lines[group][index]) begin
        if (env.cores[readers[group]].line_busy(reader_lines[group][index]))
          sb.fail("test", $sformatf(
                  "core %0d's ReadShared of line %h (txn %0d) not completed by cycle %0d, %0d cycles after the first REQ of the stalled cores",
                  readers[group],
                  reader_lines[group][index],
                  reader_txns[group][index],
                  finished,
                  read_bound
                  ));
      end
    end
    outcome = "done";
    if (open) outcome = "not done";
    sb.info($sformatf(
            "MEASURE retry_share: the other cores got %0d Retries and %0d Grants, reads %s %0d cycles after the first REQ of the stalled cores (bound %0d)",
            reader_retries,
            reader_grants,
            outcome,
            finished - first_sent,
            read_bound
            ));
    if (reader_retries == 0)
      sb.fail("test",
              "no read of the other cores was retried, so the pool was never full for them");

    // the stalled cores consume again
    while (sb.cycle < first_sent + hold) @(posedge env.vif.clk);
    open_stalled = 0;
    foreach (stalled[group]) open_stalled += env.cores[stalled[group]].busy;
    if (open_stalled == 0 && !unstalled())
      sb.fail("test", "every read of the stalled cores completed, so nothing was held");
    foreach (stalled[group]) begin
      env.cores[stalled[group]].hold_rsp_credits = 0;
      grant_hold(stalled[group], 1'b0);
    end
    resumed = sb.cycle;
    sb.info($sformatf(
            "the stalled cores consume RSP again at cycle %0d with %0d reads open",
            resumed,
            open_stalled
            ));
    foreach (stalled[group])
      wait_core_limit(stalled[group], 4 * ServiceBound, "ReadShared of a stalled core");
    foreach (readers[group])
      wait_core_limit(readers[group], ServiceBound, "ReadShared of a reader");
    gap_watch = 0;
    stop_grant_monitor();
    sb.info($sformatf(
            "MEASURE worst_gap=%0d cycles without a message from a slice to a waiting core (bound %0d), %s",
            gap_worst,
            gap_bound,
            gap_worst_request
            ));
    if (grant_checked == 0) sb.fail("test", "the grant monitor checked no Grant");

    // every stalled core was retried, and every Retry of a reader granted
    stalled_retries = 0;
    foreach (stalled[group]) begin
      int unsigned retries;
      retries = rsp_ops_since(stalled[group], "RspRetry", first_sent);
      stalled_retries += retries;
      if (retries == 0) sb.fail("test", $sformatf("core %0d was never retried", stalled[group]));
    end
    sb.info($sformatf("the stalled cores got %0d Retries in all", stalled_retries));
    reader_retries = 0;
    reader_grants  = 0;
    foreach (readers[group]) begin
      reader_retries += rsp_ops_since(readers[group], "RspRetry", first_sent);
      reader_grants += rsp_ops_since(readers[group], "RspGrant", first_sent);
    end
    expect_eq(reader_grants, reader_retries, "Grants against Retries of the other cores");

    // one whole clean CompData for every read
    foreach (stalled[group]) begin
      foreach (stalled_lines[group][index]) begin
        int unsigned messages;
        int unsigned beats;
        env.compdata_count(stalled[group], stalled_txns[group][index], first_sent, messages, beats);
        if (messages != 1 || beats != 2)
          sb.fail("test", $sformatf(
                  "line %h: %0d CompData messages and %0d beats to core %0d",
                  stalled_lines[group][index],
                  messages,
                  beats,
                  stalled[group]
                  ));
      end
    end
    foreach (readers[group]) begin
      foreach (reader_lines[group][index]) begin
        int unsigned messages;
        int unsigned beats;
        env.compdata_count(readers[group], reader_txns[group][index], first_sent, messages, beats);
        if (messages != 1 || beats != 2)
          sb.fail("test", $sformatf(
                  "line %h: %0d CompData messages and %0d beats to core %0d",
                  reader_lines[group][index],
                  messages,
                  beats,
                  readers[group]
                  ));
        expect_poison(readers[group], reader_lines[group][index], 2'b00, "ReadShared of a reader");
      end
    end
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask
endclass
