// =============================================================================
// crw_tests_release.svh : Top-level tests of cores that stay disabled
// =============================================================================

class crw_tests_release extends crw_tests_xdis;
  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "disabled_read_compdata":           disabled_read_compdata();
      "disabled_dirty_owner_poison":      disabled_dirty_owner_poison();
      "disabled_atomic_dbid_owner":       disabled_atomic_after_dbid(1'b1);
      "disabled_atomic_dbid_sharer":      disabled_atomic_after_dbid(1'b0);
      "disabled_hung_core_queue":         disabled_hung_core_queue();
      "disabled_owner_after_forward":     disabled_owner_after_forward();
      default:                            found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // +disable_by_timeout makes the victim go silent and a snoop of a line it
  // shares time out on it, instead of the software write
  function bit by_timeout();
    return $test$plusargs("disable_by_timeout");
  endfunction

  // The victim shares a line of another slice with a partner, for the timeout
  task share_for_timeout(int unsigned victim, int unsigned partner, int unsigned slice,
                         output line_addr_t shared_line);
    shared_line = env.line_in_slice(slice);
    issue_wait(victim, env.cores[victim].read_shared(shared_line), shared_line, "ReadShared");
    issue_wait(partner, env.cores[partner].read_shared(shared_line), shared_line, "ReadShared");
  endtask

  // Disables the victim by software, or by a snoop timeout on its shared line
  task disable_victim(int unsigned victim, bit timeout_route, line_addr_t shared_line,
                      int unsigned snooper, output longint unsigned set_cycle);
    if (!timeout_route) begin
      soft_disable(victim, set_cycle);
      return;
    end
    env.cores[victim].snoop_mute = 1;
    env.ref_model.disable_core(victim);
    sb.info($sformatf("core%0d stops answering snoops", victim));
    issue(env.cores[snooper].read_unique(shared_line, 1'b1) >= 0, "ReadUnique");
    await_disable(victim, CrwCfgFull.SnpTimeout + 1000, "snoop of the shared line", set_cycle);
    wait_line_limit(snooper, shared_line, 200, "ReadUnique that timed out on the victim");
  endtask

  // The last completion of a core's line, which the test asked it to record
  function void expect_poison(int unsigned core, line_addr_t line, logic [1:0] poison,
                              string what);
    crw_core_bfm::done_t done;
    bit found;
    found = 0;
    foreach (env.cores[core].done_q[index]) begin
      if (env.cores[core].done_q[index].line == line) begin
        done = env.cores[core].done_q[index];
        found = 1;
      end
    end
    if (!found) begin
      sb.fail("test", $sformatf("%s: core%0d recorded no completion of line %h", what, core, line));
      return;
    end
    if (done.poison != poison)
      sb.fail("test", $sformatf("%s: core%0d got line %h with poison %b, expected %b", what, core,
                                line, done.poison, poison));
  endfunction

  function void expect_no_compdata(int unsigned core, int txn, longint unsigned since,
                                  string what);
    int unsigned messages;
    int unsigned beats;
    env.compdata_count(core, txn, since, messages, beats);
    if (beats != 0)
      sb.fail("test", $sformatf("%s: core%0d got %0d CompData beats for txn %0d", what, core, beats,
                                txn));
  endfunction

  function void expect_open(int unsigned core, line_addr_t line, string what);
    if (!env.cores[core].line_busy(line))
      sb.fail("test", $sformatf("%s: core%0d's request of line %h was answered", what, core, line));
  endfunction

  // Requests of a core that are open when it is disabled may leave their
  // lines owned by it at the home, which then poisons them
  function void lose_open_lines(int unsigned core);
    foreach (env.cores[core].txns[index]) begin
      if (env.cores[core].txns[index].phase != crw_core_bfm::TxFree)
        env.ref_model.lost_line(env.cores[core].txns[index].line, 1'b0);
    end
  endfunction

  task finish_quiet(int unsigned victim);
    sb.info($sformatf("MEASURE late_messages=%0d messages reached core%0d after its bound",
                      env.late_messages[victim], victim));
    env.wait_idle();
    env.drain();
    env.readback();
    check_sticky(victim, 1'b0);
  endtask

  // ===========================================================================
  // Disabled core with a passed read and a queued read
  // ===========================================================================

  // Core 1's ReadShared of line A misses and waits for memory, so it has
  // made its pass and its CompData is pending. Its ReadShared of line B
  // queues behind core 2's ReadUnique of B, which also waits for memory.
  // Core 1 is disabled while both wait. Neither read may send core 1
  // anything after the bound, both must end, and other cores' requests of
  // A and B must complete. A write of 0 must leave the bit set.
  task disabled_read_compdata();
    localparam int unsigned Victim = 1;
    localparam int unsigned First = 2;
    localparam int unsigned Partner = 3;
    localparam int unsigned Snooper = 4;
    localparam int unsigned SliceA = 0;
    localparam int unsigned SliceB = 3;
    localparam int unsigned SnoopSlice = 5;
    int unsigned timeout;
    line_addr_t line_a;
    line_addr_t line_b;
    line_addr_t shared_line;
    longint unsigned reads_before[2];
    longint unsigned wait_cycles;
    longint unsigned set_cycle;
    longint unsigned issued;
    int txn_a;
    int txn_b;
    int unsigned later[$];
    timeout = CrwCfgFull.SnpTimeout;
    wait_cycles = by_timeout() ? timeout + 1300 : 1500;
    env.start();
    log_all();
    env.log_ports = 1;
    env.cores[Victim].record = 1;
    line_a = env.line_in_slice(SliceA);
    line_b = env.line_in_slice(SliceB);
    share_for_timeout(Victim, Partner, SnoopSlice, shared_line);

    // both reads wait for memory
    reads_before[0] = env.mems[SliceA].reads_accepted;
    reads_before[1] = env.mems[SliceB].reads_accepted;
    env.mems[SliceA].extra_latency = wait_cycles;
    env.mems[SliceB].extra_latency = wait_cycles;
    issued = sb.cycle;
    txn_a = env.cores[Victim].read_shared(line_a);
    issue(txn_a >= 0, "ReadShared of line A");
    issue(env.cores[First].read_unique(line_b, 1'b1) >= 0, "ReadUnique of line B");
    for (int guard = 0; guard < 500 && (env.mems[SliceA].reads_accepted == reads_before[0] ||
         env.mems[SliceB].reads_accepted == reads_before[1]); guard++)
      @(posedge env.vif.clk);
    env.mems[SliceA].extra_latency = 0;
    env.mems[SliceB].extra_latency = 0;
    if (env.mems[SliceA].reads_accepted == reads_before[0])
      sb.fail("test", "core 1's read of line A never reached memory");
    if (env.mems[SliceB].reads_accepted == reads_before[1])
      sb.fail("test", "core 2's read of line B never reached memory");
    txn_b = env.cores[Victim].read_shared(line_b);
    issue(txn_b >= 0, "ReadShared of line B");
    env.wait_cycles(100);
    expect_eq(env.cores[Victim].retries, 0, "Retries of core 1's reads");

    // the disable, while both reads wait. The pass of line A records core 1
    // as its owner, so the home may poison line A.
    disable_victim(Victim, by_timeout(), shared_line, Snooper, set_cycle);
    lose_open_lines(Victim);
    check_sticky(Victim, 1'b1);
    expect_open(Victim, line_a, "ReadShared of line A at the disable");
    expect_open(Victim, line_b, "ReadShared of line B at the disable");
    if (!env.cores[First].line_busy(line_b))
      sb.fail("test", "core 2's read of line B completed before the disable, so the case was not made");

    // memory answers, and the lines serve the other cores
    wait_line_limit(First, line_b, wait_cycles + 1000, "ReadUnique of line B ahead of core 1's read");
    expect_open(Victim, line_a, "ReadShared of line A after memory answered");
    expect_open(Victim, line_b, "ReadShared of line B after core 2's read");
    later = '{5, 6, 7};
    foreach (later[index]) begin
      issue(env.cores[later[index]].read_shared(line_a) >= 0, "ReadShared of line A");
      issue(env.cores[later[index]+3].read_shared(line_b) >= 0, "ReadShared of line B");
      wait_line_limit(later[index], line_a, timeout + 1000, "ReadShared of line A after the disable");
      wait_line_limit(later[index] + 3, line_b, timeout + 1000,
                      "ReadShared of line B after the disable");
    end
    issue(env.cores[11].read_unique(line_a, 1'b1) >= 0, "ReadUnique of line A");
    issue(env.cores[12].atomic(crw_line_addr(line_b) | 48'h10, AtomAdd, 1'b1, 64'h9, '0) >= 0,
          "Atomic of line B");
    wait_line_limit(11, line_a, timeout + 1000, "ReadUnique of line A after the disable");
    wait_line_limit(12, line_b, timeout + 1000, "Atomic of line B after the disable");
    env.wait_cycles(200);
    expect_open(Victim, line_a, "ReadShared of line A at the end");
    expect_open(Victim, line_b, "ReadShared of line B at the end");
    expect_no_compdata(Victim, txn_a, issued, "ReadShared of line A");
    expect_no_compdata(Victim, txn_b, issued, "ReadShared of line B");
    reset_disabled(Victim);
    finish_quiet(Victim);
  endtask

  // ===========================================================================
  // Disabled dirty owner
  // ===========================================================================

  // Core 6 holds a line in M and is disabled. Every later reader must get
  // the line poisoned on both beats, never core 6's stale copy from the LLC
  // or memory unpoisoned. A write of 0 must leave the bit set.
  task disabled_dirty_owner_poison();
    localparam int unsigned Owner = 6;
    localparam int unsigned Partner = 7;
    localparam int unsigned Snooper = 13;
    localparam int unsigned LineSlice = 4;
    localparam int unsigned SnoopSlice = 1;
    int unsigned readers[$];
    line_addr_t line;
    line_addr_t shared_line;
    longint unsigned set_cycle;
    env.start();
    log_all();
    line = env.line_in_slice(LineSlice);
    share_for_timeout(Owner, Partner, SnoopSlice, shared_line);

    // an LLC copy that is older than the owner's store
    issue_wait(8, env.cores[8].read_shared(line), line, "ReadShared");
    issue_wait(Owner, env.cores[Owner].read_unique(line, 1'b1), line, "ReadUnique with store");
    if (env.cores[Owner].state_of(line) != StM)
      sb.fail("test", $sformatf("core 6 holds the line in %s, expected M",
                                crw_state_name(env.cores[Owner].state_of(line))));

    disable_victim(Owner, by_timeout(), shared_line, Snooper, set_cycle);
    check_sticky(Owner, 1'b1);

    // every later reader gets it poisoned
    readers = '{8, 9, 10};
    foreach (readers[index]) begin
      int unsigned core;
      core = readers[index];
      env.cores[core].record = 1;
      if (index == 2) issue(env.cores[core].read_unique(line, 1'b0) >= 0, "ReadUnique");
      else issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
      wait_line_limit(core, line, CrwCfgFull.SnpTimeout + 1000, "read of the disabled owner's line");
      expect_poison(core, line, 2'b11, "read of the disabled owner's line");
    end
    reset_disabled(Owner);
    finish_quiet(Owner);
  endtask

  // ===========================================================================
  // Atomic whose requester is disabled between DBID and WriteData
  // ===========================================================================

  // With from_owner set, core 1 holds the line in M and sends an Atomic of
  // it, and its own snoop answer gives the home the dirty line. Otherwise
  // the line is held in M by core 5 for core 1's Atomic, and a second line
  // shared by core 2 and core 6 through the LLC takes core 2's Atomic. Each
  // requester holds its WriteData after the DBID, and a snoop that times out
  // on a line the requesters share disables them. No requester may get a
  // CompData, and no atomic may be applied. Every snooped core answered, so
  // a later reader gets each line with the data its snoops collected,
  // unpoisoned.
  task disabled_atomic_after_dbid(bit from_owner);
    localparam int unsigned Partner = 3;
    localparam int unsigned Snooper = 4;
    localparam int unsigned Reader = 7;
    localparam int unsigned SnoopSlice = 6;
    int unsigned requesters[$];
    int unsigned indexes[$];
    line_addr_t lines[$];
    line_addr_t shared_line;
    longint unsigned set_cycle;
    longint unsigned issued;
    env.start();
    log_all();
    env.log_ports = 1;
    shared_line = env.line_in_slice(SnoopSlice);

    // the lines and their holders
    if (from_owner) begin
      requesters = '{1};
      lines.push_back(env.line_in_slice(2));
      issue_wait(1, env.cores[1].read_unique(lines[0], 1'b1), lines[0], "ReadUnique with store");
    end else begin
      requesters = '{1, 2};
      lines.push_back(env.line_in_slice(2));
      lines.push_back(env.line_in_slice(3));
      issue_wait(5, env.cores[5].read_unique(lines[0], 1'b1), lines[0], "ReadUnique with store");
      issue_wait(2, env.cores[2].read_shared(lines[1]), lines[1], "ReadShared");
      issue_wait(6, env.cores[6].read_shared(lines[1]), lines[1], "ReadShared");
    end
    foreach (requesters[index])
      issue_wait(requesters[index], env.cores[requesters[index]].read_shared(shared_line),
                 shared_line, "ReadShared");
    issue_wait(Partner, env.cores[Partner].read_shared(shared_line), shared_line, "ReadShared");

    // the Atomics reach their DBIDs and hold their WriteData
    issued = sb.cycle;
    foreach (requesters[index]) begin
      int unsigned core;
      int result;
      core = requesters[index];
      env.cores[core].hold_atomic_operand = 1;
      result = env.cores[core].atomic(crw_line_addr(lines[index]) | 48'h18, AtomAdd, 1'b1,
                                      64'h1234, '0);
      issue(result >= 0, "Atomic");
      indexes.push_back(result);
    end
    foreach (requesters[index]) begin
      int unsigned core;
      core = requesters[index];
      for (int guard = 0; guard < 2000 && env.cores[core].held_operands.size() == 0; guard++)
        @(posedge env.vif.clk);
      if (env.cores[core].held_operands.size() == 0) begin
        sb.fail("test", $sformatf("core%0d's Atomic got no DBID", core));
        stop_hung();
      end
    end
    sb.info("every Atomic holds its WriteData after its DBID");

    // the requesters go silent, and a snoop of their shared line disables them
    foreach (requesters[index]) begin
      env.cores[requesters[index]].snoop_mute = 1;
      env.ref_model.disable_core(requesters[index]);
    end
    issue(env.cores[Snooper].read_unique(shared_line, 1'b1) >= 0, "ReadUnique");
    foreach (requesters[index])
      await_disable(requesters[index], CrwCfgFull.SnpTimeout + 1000, "snoop of the shared line",
                    set_cycle);
    wait_line_limit(Snooper, shared_line, 200, "ReadUnique that timed out on the requesters");

    // no operation is applied
    foreach (requesters[index])
      env.ref_model.atomic_drop(crw_ref_model::atom_key(requesters[index], indexes[index]));
    env.wait_cycles(200);
    foreach (requesters[index]) begin
      expect_open(requesters[index], lines[index], "Atomic after the disable");
      expect_no_compdata(requesters[index], indexes[index], issued, "Atomic after the disable");
    end

    // later readers
    env.cores[Reader].record = 1;
    foreach (lines[index]) begin
      issue(env.cores[Reader].read_shared(lines[index]) >= 0, "ReadShared after the Atomic");
      wait_line_limit(Reader, lines[index], CrwCfgFull.SnpTimeout + 1000,
                      "ReadShared after the Atomic");
      expect_poison(Reader, lines[index], 2'b00, "ReadShared after the Atomic");
    end
    foreach (requesters[index]) reset_disabled(requesters[index]);
    env.wait_idle();
    env.drain();
    env.readback();
    foreach (requesters[index]) check_sticky(requesters[index], 1'b0);
  endtask

  // ===========================================================================
  // Hung core with messages queued in the crossbar
  // ===========================================================================

  // Core 3 sends reads to slice 5, whose CompData it never takes, and reads
  // to slice 1, whose general pool is held full so they are retried and
  // later granted. It then stops returning SNP, RSP and DAT credits and
  // answers nothing, so its CompData, Retries and Grants wait in the
  // crossbar. A snoop of a line it shares times out and disables it. The
  // other 15 cores run random traffic meanwhile and after, every request of
  // theirs must complete, and nothing may reach core 3 after the bound.
  task disabled_hung_core_queue();
    localparam int unsigned Hung = 3;
    localparam int unsigned Partner = 2;
    localparam int unsigned Snooper = 9;
    localparam int unsigned RetrySlice = 1;
    localparam int unsigned DataSlice = 5;
    localparam int unsigned SnoopSlice = 7;
    localparam int unsigned RetriedReads = 6;
    localparam int unsigned DataReads = 8;
    line_addr_t shared_line;
    line_addr_t pool[$];
    longint unsigned set_cycle;
    int unsigned waiting_data;
    int unsigned waiting_rsp;
    int unsigned retried;
    env.start();
    log_all();
    shared_pool(cfg.lines_per_core);
    pool = env.cores[0].pool;
    env.cores[Hung].pool.delete();
    share_for_timeout(Hung, Partner, SnoopSlice, shared_line);

    // the pool of the retry slice is held, and core 3's reads go out while it
    // keeps the credits of what reaches it
    hold_general_pool(RetrySlice, CrwCfgFull.TrkGen, 8, 15, 1200);
    env.cores[Hung].hold_snp_credits = 1;
    env.cores[Hung].hold_rsp_credits = 1;
    env.cores[Hung].hold_dat_credits = 1;
    for (int index = 0; index < RetriedReads; index++)
      issue(env.cores[Hung].read_shared(env.line_in_slice(RetrySlice)) >= 0, "ReadShared");
    for (int index = 0; index < DataReads; index++)
      issue(env.cores[Hung].read_shared(env.line_in_slice(DataSlice)) >= 0, "ReadShared");
    for (int guard = 0; guard < 400 && env.cores[Hung].req_q.size() > 0; guard++)
      @(posedge env.vif.clk);
    if (env.cores[Hung].req_q.size() > 0) sb.fail("test", "core 3 could not send its reads");

    // core 3 hangs
    env.cores[Hung].stalled = 1;
    env.ref_model.disable_core(Hung);
    lose_open_lines(Hung);
    sb.info("core 3 stops returning credits and answering");
    env.traffic(1);
    env.cores[Hung].traffic = 0;
    env.wait_cycles(300);

    // messages wait for core 3 in the crossbar
    waiting_data = 0;
    waiting_rsp = 0;
    retried = 0;
    foreach (env.cores[Hung].txns[index]) begin
      crw_core_bfm::txn_t txn;
      txn = env.cores[Hung].txns[index];
      if (txn.phase == crw_core_bfm::TxSent && txn.slice == DataSlice) waiting_data++;
      if (txn.phase == crw_core_bfm::TxSent && txn.slice == RetrySlice) waiting_rsp++;
      if (txn.phase == crw_core_bfm::TxRetried) retried++;
    end
    // a core that holds its RSP credits keeps the Retries that reached it unread
    foreach (env.cores[Hung].rsp_in_q[index])
      if (env.cores[Hung].rsp_in_q[index].op == RspRetry) retried++;
    sb.info($sformatf(
            "MEASURE hung_core: %0d reads wait for CompData, %0d for a Retry, %0d retried wait for a Grant",
            waiting_data, waiting_rsp, retried));
    if (waiting_data == 0) sb.fail("test", "no CompData waits for core 3, so the case was not made");
    if (waiting_rsp == 0) sb.fail("test", "no Retry waits for core 3, so the case was not made");
    if (retried == 0) sb.fail("test", "no Grant is due to core 3, so the case was not made");
    if (env.cores[Hung].rsp_free != 0 || env.cores[Hung].dat_free != 0)
      sb.fail("test", $sformatf("core 3 still has %0d RSP and %0d DAT credits at the home",
                                env.cores[Hung].rsp_free, env.cores[Hung].dat_free));

    // a snoop times out on core 3, and the others keep going
    issue(env.cores[Snooper].read_unique(shared_line, 1'b1) >= 0, "ReadUnique");
    await_disable(Hung, CrwCfgFull.SnpTimeout + 1000, "snoop of the shared line", set_cycle);
    wait_line_limit(Snooper, shared_line, 200, "ReadUnique that timed out on core 3");
    env.wait_cycles(cfg.cycles);
    env.traffic(0);
    reset_disabled(Hung);
    env.wait_idle();
    env.sweep_unique(pool);
    finish_quiet(Hung);
  endtask

  // ===========================================================================
  // Owner that forwards and then goes silent
  // ===========================================================================

  // Core 10 holds a line in M. Core 11's read of it is served by a
  // forwarding snoop, and core 10 forwards the CompData but never sends its
  // SnpResp. It is then disabled by software, or with +disable_by_timeout
  // the snoop times out on it. Core 11 must get exactly one CompData of two
  // beats for its read, also after the home's wait for its CompAck, and a
  // later reader must get the line poisoned, never stale.
  task disabled_owner_after_forward();
    localparam int unsigned Owner = 10;
    localparam int unsigned Requester = 11;
    localparam int unsigned Reader = 12;
    localparam int unsigned LineSlice = 6;
    localparam int unsigned BeatsPerRead = 2;
    // longest wait of the home for the CompAck of a read whose forwarding
    // owner went silent (section 8.3)
    localparam int unsigned ForwardWait = 2048;
    line_addr_t line;
    longint unsigned issued;
    longint unsigned set_cycle;
    int txn;
    int unsigned messages;
    int unsigned beats;
    env.start();
    log_all();
    env.log_ports = 1;
    line = env.line_in_slice(LineSlice);
    issue_wait(Owner, env.cores[Owner].read_unique(line, 1'b1), line, "ReadUnique with store");

    // the forward arrives, the SnpResp never leaves
    env.cores[Owner].fwd_resp_withheld = 1;
    env.cores[Requester].record = 1;
    issued = sb.cycle;
    txn = env.cores[Requester].read_shared(line);
    issue(txn >= 0, "ReadShared");
    wait_line_limit(Requester, line, 2000, "ReadShared served by the forward");
    if (env.cores[Owner].withheld_answers != 1)
      sb.fail("test", $sformatf("core 10 withheld %0d snoop answers, expected one forward",
                                env.cores[Owner].withheld_answers));
    expect_poison(Requester, line, 2'b00, "forwarded CompData");

    // core 10 is disabled
    if (by_timeout()) begin
      env.ref_model.disable_core(Owner);
      await_disable(Owner, CrwCfgFull.SnpTimeout + 1000, "forwarding snoop", set_cycle);
    end else begin
      soft_disable(Owner, set_cycle);
    end
    check_sticky(Owner, 1'b1);
    // Core 11's clean copy may later come back to the home by its
    // EvictClean, so only the next reader is held to the poison
    env.ref_model.lost_line(line, 1'b0);
    while (sb.cycle < set_cycle + ForwardWait + QuietBound + 200) @(posedge env.vif.clk);

    // one CompData for the read
    env.compdata_count(Requester, txn, issued, messages, beats);
    sb.info($sformatf("MEASURE requester_compdata=%0d messages, %0d beats for txn %0d", messages,
                      beats, txn));
    expect_eq(messages, 1, "CompData messages to core 11 for its read");
    expect_eq(beats, BeatsPerRead, "CompData beats to core 11 for its read");

    // a later reader
    env.cores[Reader].record = 1;
    issue(env.cores[Reader].read_shared(line) >= 0, "ReadShared after the forward");
    wait_line_limit(Reader, line, CrwCfgFull.SnpTimeout + 1000, "ReadShared after the forward");
    expect_poison(Reader, line, 2'b11, "ReadShared after the forward");
    reset_disabled(Owner);
    finish_quiet(Owner);
  endtask
endclass
