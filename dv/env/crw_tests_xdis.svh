// =============================================================================
// crw_tests_xdis.svh : Top-level tests of stalled and disabled cores
// =============================================================================

class crw_tests_xdis extends crw_tests_coh;
  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "snoop_stalled_core_disable": snoop_stalled_core_disable();
      "disabled_read_before_pass":  disabled_read_before_pass();
      "disable_every_stage":        disable_every_stage();
      "disabled_atomic_operand":    disabled_atomic_operand();
      default:                      found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // A request that does not complete in time ends the test with the hang report
  task wait_line_limit(int unsigned core, line_addr_t line, longint unsigned limit, string what);
    longint unsigned started;
    started = sb.cycle;
    while (env.cores[core].line_busy(line) && sb.cycle - started < limit) @(posedge env.vif.clk);
    if (env.cores[core].line_busy(line)) begin
      sb.fail("test", $sformatf("%s: core%0d's request of line %h not completed %0d cycles after %0d",
                                what, core, line, limit, started));
      stop_hung();
    end
  endtask

  function void stop_hung();
    env.report_hang();
    env.finish();
  endfunction

  // ===========================================================================
  // Disable rules
  // ===========================================================================

  // No message reaches the port of a disabled core later than QuietBound
  // cycles after its SNP_DISABLE bit is set (section 8.3)
  localparam int unsigned QuietBound = 1;

  task read_disable(output crw_apb_master::xfer_t xfer);
    int unsigned queued;
    queued = env.apb.done_q.size();
    env.apb.read(crw_ref_regs::SnpDisable);
    do @(posedge env.vif.clk); while (env.apb.done_q.size() <= queued);
    xfer = env.apb.done_q[queued];
  endtask

  task write_disable(logic [31:0] data, output crw_apb_master::xfer_t xfer);
    int unsigned queued;
    queued = env.apb.done_q.size();
    env.apb.write(crw_ref_regs::SnpDisable, data);
    do @(posedge env.vif.clk); while (env.apb.done_q.size() <= queued);
    xfer = env.apb.done_q[queued];
  endtask

  // The port of a core that the test has seen disabled must stay quiet from
  // QuietBound cycles after the cycle the bit was known to be set
  function void count_disabled(int unsigned core, longint unsigned set_cycle);
    env.mute_port(core, set_cycle + QuietBound);
    env.disable_core(core);
  endfunction

  // Software disables the core. The write takes effect before PREADY, so the
  // bound starts at the completion of the access.
  task soft_disable(int unsigned core, output longint unsigned set_cycle);
    crw_apb_master::xfer_t xfer;
    write_disable(32'(1) << core, xfer);
    set_cycle = xfer.finished;
    count_disabled(core, set_cycle);
    read_disable(xfer);
    if (!xfer.data[core])
      sb.fail("test", $sformatf("a write of 1 to SNP_DISABLE bit %0d did not set it (read %h)", core,
                                xfer.data));
    sb.info($sformatf("core%0d snoop-disabled by software at cycle %0d", core, set_cycle));
  endtask

  // Polls SNP_DISABLE until a timeout has set the core's bit. The bit was set
  // at or before the read that first returns it.
  task await_disable(int unsigned core, longint unsigned limit, string what,
                     output longint unsigned set_cycle);
    crw_apb_master::xfer_t xfer;
    longint unsigned started;
    started = sb.cycle;
    do read_disable(xfer); while (!xfer.data[core] && sb.cycle - started < limit);
    if (!xfer.data[core]) begin
      sb.fail("test", $sformatf("%s: core%0d was not snoop-disabled within %0d cycles", what, core,
                                limit));
      stop_hung();
    end
    set_cycle = xfer.finished;
    count_disabled(core, set_cycle);
    sb.info($sformatf("core%0d snoop-disabled, seen %0d cycles after the wait began", core,
                      set_cycle - started));
  endtask

  // Only a reset of the block clears a bit. A write of 0 leaves it set, and
  // with ones_too so must a write of 1 to that bit.
  task check_sticky(int unsigned core, bit ones_too);
    crw_apb_master::xfer_t xfer;
    write_disable(32'h0, xfer);
    read_disable(xfer);
    if (!xfer.data[core])
      sb.fail("test", $sformatf("a write of 0 to SNP_DISABLE cleared core%0d's bit (read %h)", core,
                                xfer.data));
    if (!ones_too) return;
    write_disable(32'(1) << core, xfer);
    read_disable(xfer);
    if (!xfer.data[core])
      sb.fail("test", $sformatf("a write of 1 to SNP_DISABLE cleared core%0d's bit (read %h)", core,
                                xfer.data));
  endtask

  // Software resets a core that stays disabled. Its lost requests and lines
  // stay lost, and it takes no part in the rest of the test.
  function void reset_disabled(int unsigned core);
    env.cores[core].abandon(1'b1);
    env.cores[core].stalled = 0;
    env.cores[core].snoop_mute = 0;
    env.cores[core].hold_requests = 0;
    env.cores[core].hold_snp_credits = 0;
    env.cores[core].hold_rsp_credits = 0;
    env.cores[core].hold_dat_credits = 0;
    env.cores[core].hold_atomic_operand = 0;
    env.cores[core].fwd_resp_withheld = 0;
    env.cores[core].ack_extra = 0;
    env.cores[core].wdata_extra = 0;
    env.cores[core].pool.delete();
    sb.info($sformatf("core%0d reset, still snoop-disabled", core));
  endfunction

  // Snoop traffic of cores 0 to 3 and 8 to 15 on fresh lines of one slice: every line is
  // read unique, then shared, then unique again, so each step snoops the last holder
  task other_core_snoops(int unsigned slice, int unsigned limit, string what);
    line_addr_t lines[$];
    longint unsigned started;
    started = sb.cycle;
    for (int index = 0; index < 12; index++) lines.push_back(env.line_in_slice(slice));
    foreach (lines[index]) issue(env.cores[index%4].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    foreach (lines[index]) env.wait_line(index % 4, lines[index]);
    foreach (lines[index]) issue(env.cores[8+index%4].read_shared(lines[index]) >= 0, "ReadShared");
    foreach (lines[index]) env.wait_line(8 + index % 4, lines[index]);
    foreach (lines[index]) issue(env.cores[12+index%4].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    foreach (lines[index]) env.wait_line(12 + index % 4, lines[index]);
    foreach (lines[index]) begin
      if (snooped_any(lines[index], started) == '0)
        sb.fail("test", $sformatf("%s: line %h was never snooped", what, lines[index]));
    end
    sb.info($sformatf("MEASURE %s: snoop traffic of the other cores took %0d cycles", what,
                      sb.cycle - started));
    if (sb.cycle - started > limit)
      sb.fail("test", $sformatf("%s: the other cores' snoops took %0d cycles, limit %0d", what,
                                sb.cycle - started, limit));
  endtask

  // ===========================================================================
  // Stalled core, snoop slots and re-enable
  // ===========================================================================

  // Core 5 shares 16 lines of slice 2 with core 4 and then stops returning SNP credits. Cores
  // 6 and 7 read those lines unique, so 16 SnpInvalidate for core 5 wait in the crossbar's
  // snoop slots while cores 0 to 3 and 8 to 15 keep snooping each other through the same
  // slice. The snoops time out and core 5 is disabled. Its held snoops must then leave the
  // slots without being delivered: core 5 later returns its credits, and any snoop that
  // reaches it is a failure. Software then resets core 5, which stays disabled, and nothing
  // may reach it from then on. Core 4's requests to slice 2, retried while its general pool
  // is held, must be granted and completed.
  task snoop_stalled_core_disable();
    int unsigned slice;
    int unsigned stalled;
    int unsigned timeout;
    int unsigned retried;
    line_addr_t shared_lines[$];
    line_addr_t fresh[$];
    longint unsigned started;
    longint unsigned finished;
    longint unsigned seen_before;
    longint unsigned retries_before;
    int unsigned waiting;
    slice = 2;
    stalled = 5;
    timeout = CrwCfgFull.SnpTimeout;
    env.start();
    log_all();

    for (int index = 0; index < 16; index++) begin
      shared_lines.push_back(env.line_in_slice(slice));
      issue_wait(4, env.cores[4].read_shared(shared_lines[index]), shared_lines[index], "ReadShared");
      issue_wait(stalled, env.cores[stalled].read_shared(shared_lines[index]),
                 shared_lines[index], "ReadShared");
    end

    // Core 5 stops taking snoops. The reference model stops tracking its lines, as software
    // would once the home disables it.
    env.cores[stalled].hold_snp_credits = 1;
    env.ref_model.disable_core(stalled);
    sb.info("core 5 stops returning SNP credits");
    started = sb.cycle;
    env.cores[6].record = 1;
    env.cores[7].record = 1;
    foreach (shared_lines[index]) begin
      issue(env.cores[6+index%2].read_unique(shared_lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_cycles(50);
    other_core_snoops(slice, 3000, "core 5 stalled");

    // Core 5 takes as many snoops as it had credits and answers them, and the others wait
    waiting = 0;
    foreach (shared_lines[index]) if (env.cores[6+index%2].line_busy(shared_lines[index])) waiting++;
    sb.info($sformatf("%0d of 16 reads wait for core 5 after the other cores' traffic", waiting));
    if (waiting < 16 - cfg.snp_depth)
      sb.fail("test", $sformatf("only %0d reads waited for core 5, expected at least %0d", waiting,
                                16 - cfg.snp_depth));

    // The timeout disables core 5 and ends every read
    foreach (shared_lines[index]) env.wait_line(6 + index % 2, shared_lines[index]);
    finished = sb.cycle;
    sb.info($sformatf("MEASURE stalled_reads=%0d cycles from the first ReadUnique to the last completion",
                      finished - started));
    if (finished - started < timeout)
      sb.fail("test", $sformatf("the reads ended after %0d cycles, before the timeout", finished - started));
    foreach (shared_lines[index]) check_done(6 + index % 2, ReqReadUnique, StM, "ReadUnique of a line core 5 shared");
    env.disable_core(stalled);

    // Core 5 returns its credits. The snoops it never took must be gone.
    env.wait_cycles(100);
    seen_before = env.cores[stalled].snoops_seen;
    env.cores[stalled].hold_snp_credits = 0;
    env.wait_cycles(1000);
    expect_eq(env.cores[stalled].snoops_seen - seen_before, 0,
              "snoops delivered to core 5 after it was disabled");
    other_core_snoops(slice, 3000, "core 5 disabled");

    // Software resets core 5, which stays disabled and is sent nothing more
    reset_disabled(stalled);
    env.mute_port(stalled, sb.cycle);
    env.wait_idle();
    check_sticky(stalled, 1'b1);

    // the retry manager of slice 2 still serves the other cores
    retried = 4;
    hold_general_pool(slice, CrwCfgFull.TrkGen, 8, 15, 600);
    retries_before = env.cores[retried].retries;
    env.cores[retried].record = 1;
    for (int index = 0; index < 4; index++) begin
      fresh.push_back(env.line_in_slice(slice));
      issue(env.cores[retried].read_unique(fresh[index], 1'b1) >= 0, "ReadUnique");
    end
    foreach (fresh[index]) env.wait_line(retried, fresh[index]);
    if (env.cores[retried].retries == retries_before)
      sb.fail("test", "core 4's requests with the pool held were not retried");
    foreach (fresh[index]) check_done(retried, ReqReadUnique, StM, "ReadUnique of core 4 after the disable");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Disabled core with a read that has not made its pass
  // ===========================================================================

  // Core 2's ReadUnique of a line waits for memory for a snoop timeout and
  // 1,300 cycles, and core 1's ReadShared of that line queues behind it. The
  // memory wait stays inside the completion bound of the slice properties.
  // Core 1 then stops, and core 4's ReadUnique of a line that core 1 shares
  // with core 3 times out on it, which disables core 1. Software resets
  // core 1 while core 2's read still waits, and its writes to SNP_DISABLE
  // leave the bit set. Core 1's read must then end without a pass that
  // reaches it, and the line must serve core 2 and four other cores, each
  // within a snoop timeout, while core 1's port stays quiet.
  task disabled_read_before_pass();
    localparam int unsigned Reset = 1;
    localparam int unsigned First = 2;
    localparam int unsigned Sharer = 3;
    localparam int unsigned Snooper = 4;
    localparam int unsigned LineSlice = 0;
    localparam int unsigned SnoopSlice = 5;
    int unsigned timeout;
    line_addr_t line;
    line_addr_t snooped;
    longint unsigned reads_before;
    longint unsigned limit;
    longint unsigned set_cycle;
    int unsigned later[$];
    timeout = CrwCfgFull.SnpTimeout;
    limit = timeout + 1000;
    env.start();
    log_all();
    line = env.line_in_slice(LineSlice);
    snooped = env.line_in_slice(SnoopSlice);
    issue_wait(Reset, env.cores[Reset].read_shared(snooped), snooped, "ReadShared");
    issue_wait(Sharer, env.cores[Sharer].read_shared(snooped), snooped, "ReadShared");

    // core 2's read waits for memory
    reads_before = env.mems[LineSlice].reads_accepted;
    env.mems[LineSlice].extra_latency = timeout + 1300;
    issue(env.cores[First].read_unique(line, 1'b1) >= 0, "ReadUnique");
    for (int guard = 0; guard < 500 && env.mems[LineSlice].reads_accepted == reads_before; guard++)
      @(posedge env.vif.clk);
    env.mems[LineSlice].extra_latency = 0;
    if (env.mems[LineSlice].reads_accepted == reads_before)
      sb.fail("test", "core 2's read never reached memory");

    // core 1's read queues behind it
    issue(env.cores[Reset].read_shared(line) >= 0, "ReadShared");
    env.wait_cycles(100);
    expect_eq(env.cores[Reset].retries, 0, "Retries of core 1's read");

    // core 1 stops, and a snoop of the shared line disables it
    env.cores[Reset].stalled = 1;
    env.ref_model.disable_core(Reset);
    sb.info("core 1 stops answering and sending");
    issue(env.cores[Snooper].read_unique(snooped, 1'b1) >= 0, "ReadUnique");
    await_disable(Reset, timeout + 1000, "snoop of the shared line", set_cycle);
    wait_line_limit(Snooper, snooped, 200, "ReadUnique that timed out on core 1");

    // software resets core 1 before core 2's read is served
    if (!env.cores[First].line_busy(line))
      sb.fail("test", "core 2's read completed before core 1 was reset, so the case was not made");
    reset_disabled(Reset);
    check_sticky(Reset, 1'b1);
    if (!env.cores[First].line_busy(line))
      sb.fail("test", "core 2's read completed before the writes to SNP_DISABLE");

    // the line is served again, and core 1 is not among its users
    wait_line_limit(First, line, timeout + 2000, "ReadUnique ahead of the reset core's read");
    later = '{5, 6, 7, 9, First};
    foreach (later[index]) begin
      int unsigned core;
      core = later[index];
      if (index == 2 || core == First)
        issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique after the reset");
      else if (env.cores[core].state_of(line) == StI)
        issue(env.cores[core].read_shared(line) >= 0, "ReadShared after the reset");
      wait_line_limit(core, line, limit, "request of the line after the reset");
    end
    issue(env.cores[8].atomic(crw_line_addr(line) | 48'h8, AtomAdd, 1'b1, 64'h5, '0) >= 0, "Atomic");
    wait_line_limit(8, line, limit, "Atomic of the line after the reset");
    sb.info($sformatf("MEASURE stale_messages=%0d messages of the lost read sunk by core 1",
                      env.cores[Reset].stale_messages));
    env.wait_idle();
    env.drain();
    env.readback();
    check_sticky(Reset, 1'b0);
  endtask

  // ===========================================================================
  // Disabled core with an Atomic whose WriteData never comes
  // ===========================================================================

  // Core 1 shares a line with core 3 and stops answering snoops. Core 4's
  // ReadUnique of the line times out on core 1 and stores, and core 1's
  // Atomic of the line queues behind it. Core 1 then stops altogether, so the
  // Atomic is served while core 1 is disabled and its WriteData never comes.
  // The line must keep core 4's store, poisoned or not, for core 5, for
  // core 6 after core 1's reset and in memory. Core 1 stays disabled after
  // its reset, and its port must stay quiet.
  task disabled_atomic_operand();
    localparam int unsigned Victim = 1;
    localparam int unsigned Sharer = 3;
    localparam int unsigned Writer = 4;
    localparam int unsigned Reader = 5;
    localparam int unsigned Later = 6;
    int unsigned timeout;
    line_addr_t line;
    longint unsigned set_cycle;
    timeout = CrwCfgFull.SnpTimeout;
    env.start();
    log_all();
    line = env.line_in_slice(2);
    issue_wait(Victim, env.cores[Victim].read_shared(line), line, "ReadShared");
    issue_wait(Sharer, env.cores[Sharer].read_shared(line), line, "ReadShared");

    env.cores[Victim].snoop_mute = 1;
    env.ref_model.disable_core(Victim);
    issue(env.cores[Writer].read_unique(line, 1'b1) >= 0, "ReadUnique");
    env.wait_cycles(50);
    issue(env.cores[Victim].atomic(crw_line_addr(line) | 48'h10, AtomAdd, 1'b1, 64'h1, '0) >= 0,
          "Atomic");
    env.wait_cycles(50);
    env.cores[Victim].stalled = 1;
    sb.info("core 1 stops answering and sending, with its Atomic queued");

    await_disable(Victim, timeout + 1000, "snoop of the shared line", set_cycle);
    env.ref_model.lost_line(line, 1'b0);
    wait_line_limit(Writer, line, 200, "ReadUnique that timed out on core 1");
    env.wait_cycles(300);
    sb.info($sformatf("core 1's Atomic is %s", env.cores[Victim].line_busy(line) ?
                      env.cores[Victim].txns[env.cores[Victim].line_txn[line]].phase.name() : "done"));

    issue(env.cores[Reader].read_shared(line) >= 0, "ReadShared");
    wait_line_limit(Reader, line, timeout + 1000, "ReadShared after the Atomic");
    reset_disabled(Victim);
    check_sticky(Victim, 1'b1);
    issue(env.cores[Later].read_shared(line) >= 0, "ReadShared after the reset");
    wait_line_limit(Later, line, timeout + 1000, "ReadShared after core 1's reset");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Disabled core with requests in every stage under shared traffic
  // ===========================================================================

  typedef struct {
    string                 what;
    int unsigned           core;
    line_addr_t            line;
    crw_core_bfm::tx_phase_e phase;
  } stage_t;

  function bit in_stage(stage_t stage);
    if (!env.cores[stage.core].line_busy(stage.line)) return 0;
    return env.cores[stage.core].txns[env.cores[stage.core].line_txn[stage.line]].phase == stage.phase;
  endfunction

  function int unsigned other_core(int unsigned victim, int unsigned step);
    return (victim + 1 + step) % MaxCores;
  endfunction

  function addr_t operand_addr(line_addr_t line);
    return crw_line_addr(line) | addr_t'(rng.below(8) * 8);
  endfunction

  // Every core runs random shared traffic with atomics. The victim core is
  // given requests in each stage below and then stops answering snoops, and
  // later stops altogether. Requests of other cores that snoop it time out
  // and disable it. Its requests end while it is disabled, software resets
  // it, and it stays disabled and is sent nothing after the bound. Every
  // request of every other core must complete, and the lines of the stages
  // must serve two other cores after the reset.
  task disable_every_stage();
    int unsigned     victim;
    int unsigned     partner;
    int unsigned     slow;
    int unsigned     busy;
    int unsigned     quiet;
    int unsigned     timeout;
    line_addr_t      pool[$];
    line_addr_t      shared_lines[4];
    line_addr_t      dirty_lines[2];
    line_addr_t      blocked;
    line_addr_t      reads[3];
    line_addr_t      retry_lines[3];
    stage_t          stages[$];
    stage_t          blockers[$];
    longint unsigned reads_before;
    longint unsigned retries_before;
    longint unsigned muted;
    longint unsigned set_cycle;
    string           inventory;
    timeout = CrwCfgFull.SnpTimeout;
    env.start();
    log_all();
    victim  = rng.below(MaxCores);
    partner = other_core(victim, 0);
    slow    = rng.below(MaxSlices);
    busy    = (slow + 1 + rng.below(MaxSlices - 1)) % MaxSlices;
    sb.info($sformatf("victim core%0d, slow memory at slice %0d, full general pool at slice %0d",
                      victim, slow, busy));
    shared_pool(cfg.lines_per_core);
    pool = env.cores[0].pool;
    env.traffic(1);
    env.wait_cycles(rng.between(2000, 4000));

    // lines of the stages, shared with the partner or held dirty
    env.cores[victim].traffic = 0;
    foreach (shared_lines[index]) begin
      shared_lines[index] = env.line_in_slice(index == 3 ? busy : rng.below(MaxSlices));
      issue_wait(victim, env.cores[victim].read_shared(shared_lines[index]), shared_lines[index],
                 "ReadShared");
      issue_wait(partner, env.cores[partner].read_shared(shared_lines[index]), shared_lines[index],
                 "ReadShared");
    end
    foreach (dirty_lines[index]) begin
      dirty_lines[index] = env.line_in_slice(rng.below(MaxSlices));
      issue_wait(victim, env.cores[victim].read_unique(dirty_lines[index], 1'b1),
                 dirty_lines[index], "ReadUnique");
    end
    blocked = env.line_in_slice(slow);
    quiet = rng.below(MaxSlices);
    while (quiet == slow || quiet == busy) quiet = rng.below(MaxSlices);
    foreach (reads[index]) reads[index] = env.line_in_slice(index == 2 ? quiet : slow);
    foreach (retry_lines[index]) retry_lines[index] = env.line_in_slice(busy);

    // the victim stops answering snoops, and other cores' requests wait for it
    env.cores[victim].snoop_mute = 1;
    env.ref_model.disable_core(victim);
    muted = sb.cycle;
    sb.info($sformatf("core%0d stops answering snoops", victim));
    issue(env.cores[other_core(victim, 1)].read_unique(shared_lines[0], 1'b1) >= 0, "ReadUnique");
    issue(env.cores[other_core(victim, 2)].read_unique(shared_lines[1], 1'b1) >= 0, "ReadUnique");
    issue(env.cores[other_core(victim, 3)].read_shared(dirty_lines[0]) >= 0, "ReadShared");
    blockers.push_back('{"ReadUnique snooping the victim", other_core(victim, 1), shared_lines[0],
                         crw_core_bfm::TxSent});
    blockers.push_back('{"ReadUnique snooping the victim", other_core(victim, 2), shared_lines[1],
                         crw_core_bfm::TxSent});
    blockers.push_back('{"ReadShared snooping the victim", other_core(victim, 3), dirty_lines[0],
                         crw_core_bfm::TxSent});

    // reads that wait for memory until after the disable
    reads_before = env.mems[slow].reads_accepted;
    env.mems[slow].extra_latency = timeout + 1500;
    issue(env.cores[other_core(victim, 4)].read_unique(blocked, 1'b1) >= 0, "ReadUnique");
    blockers.push_back('{"ReadUnique waiting for memory", other_core(victim, 4), blocked,
                         crw_core_bfm::TxSent});
    issue(env.cores[victim].read_shared(reads[0]) >= 0, "ReadShared");
    issue(env.cores[victim].atomic(operand_addr(reads[1]), AtomAdd, 1'b1, 64'h3, '0) >= 0, "Atomic");
    stages.push_back('{"ReadShared waiting for memory", victim, reads[0], crw_core_bfm::TxSent});
    stages.push_back('{"Atomic waiting for memory", victim, reads[1], crw_core_bfm::TxSent});
    env.wait_cycles(200);
    env.mems[slow].extra_latency = 0;
    if (env.mems[slow].reads_accepted < reads_before + 3)
      sb.fail("test", "the reads waiting for memory did not all reach it");

    // requests of the victim queued behind those
    env.wait_cycles(20);
    issue(env.cores[victim].read_shared(blocked) >= 0, "ReadShared");
    issue(env.cores[victim].clean_unique(shared_lines[0], 1'b0) >= 0, "CleanUnique");
    issue(env.cores[victim].atomic(operand_addr(shared_lines[1]), AtomXor, 1'b1, 64'h55, '0) >= 0,
          "Atomic");
    issue(env.cores[victim].write_back(dirty_lines[0]) >= 0, "WriteBack");
    stages.push_back('{"ReadShared queued behind a read", victim, blocked, crw_core_bfm::TxSent});
    stages.push_back('{"CleanUnique queued behind a snoop of the victim", victim, shared_lines[0],
                       crw_core_bfm::TxSent});
    stages.push_back('{"Atomic queued behind a snoop of the victim", victim, shared_lines[1],
                       crw_core_bfm::TxSent});
    stages.push_back('{"WriteBack queued behind a snoop of the victim", victim, dirty_lines[0],
                       crw_core_bfm::TxSent});

    // requests answered, whose CompAck or WriteData the victim holds
    env.cores[victim].ack_extra = 1000000;
    env.cores[victim].wdata_extra = 1000000;
    issue(env.cores[victim].read_unique(reads[2], 1'b0) >= 0, "ReadUnique");
    issue(env.cores[victim].clean_unique(shared_lines[2], 1'b0) >= 0, "CleanUnique");
    issue(env.cores[victim].write_back(dirty_lines[1]) >= 0, "WriteBack");
    stages.push_back('{"ReadUnique holding its CompAck", victim, reads[2], crw_core_bfm::TxAckWait});
    stages.push_back('{"CleanUnique holding its CompAck", victim, shared_lines[2],
                       crw_core_bfm::TxAckWait});
    stages.push_back('{"WriteBack holding its WriteData", victim, dirty_lines[1],
                       crw_core_bfm::TxDataOut});
    for (int guard = 0; guard < 1500 && !(in_stage(stages[$-2]) && in_stage(stages[$-1]) &&
         in_stage(stages[$])); guard++)
      @(posedge env.vif.clk);

    // requests retried at a slice whose general pool is full
    env.mems[busy].extra_latency = 600;
    for (int index = 0; index < CrwCfgFull.TrkGen; index++)
      issue(env.cores[other_core(victim, 5 + index % 8)].read_shared(env.line_in_slice(busy)) >= 0,
            "ReadShared");
    env.wait_cycles(40);
    retries_before = env.cores[victim].retries;
    issue(env.cores[victim].read_shared(retry_lines[0]) >= 0, "ReadShared");
    issue(env.cores[victim].atomic(operand_addr(retry_lines[1]), AtomUmax, 1'b0, 64'h77, '0) >= 0,
          "Atomic");
    issue(env.cores[victim].clean_unique(shared_lines[3], 1'b0) >= 0, "CleanUnique");
    for (int guard = 0; guard < 400 && env.cores[victim].req_q.size() > 0; guard++)
      @(posedge env.vif.clk);
    for (int guard = 0; guard < 400 && env.cores[victim].retries < retries_before + 3; guard++)
      @(posedge env.vif.clk);
    env.cores[victim].hold_requests = 1;
    env.mems[busy].extra_latency = 0;
    stages.push_back('{"ReadShared retried", victim, retry_lines[0], crw_core_bfm::TxRetried});
    stages.push_back('{"Atomic retried", victim, retry_lines[1], crw_core_bfm::TxRetried});
    stages.push_back('{"CleanUnique retried", victim, shared_lines[3], crw_core_bfm::TxRetried});

    // the victim stops; every stage must be in place
    env.wait_cycles(20);
    env.cores[victim].stalled = 1;
    inventory = "";
    foreach (stages[index]) begin
      crw_core_bfm::tx_phase_e seen;
      bit open;
      open = env.cores[victim].line_busy(stages[index].line);
      seen = open ? env.cores[victim].txns[env.cores[victim].line_txn[stages[index].line]].phase
                  : crw_core_bfm::TxFree;
      // a Grant that has arrived leaves the retried request queued, held back
      if (stages[index].phase == crw_core_bfm::TxRetried && seen == crw_core_bfm::TxQueued)
        seen = crw_core_bfm::TxRetried;
      if (seen != stages[index].phase)
        sb.fail("test", $sformatf("%s: line %h is in phase %s when the victim stops, expected %s",
                                  stages[index].what, stages[index].line, seen.name(),
                                  stages[index].phase.name()));
    end
    foreach (env.cores[victim].txns[index]) begin
      if (env.cores[victim].txns[index].phase != crw_core_bfm::TxFree)
        inventory = {inventory, $sformatf(" %s/%s", env.cores[victim].txns[index].op.name(),
                                          env.cores[victim].txns[index].phase.name())};
    end
    sb.info($sformatf("MEASURE victim_open=%0d requests when it stops:%s", env.cores[victim].busy,
                      inventory));

    // the disable, seen on APB
    await_disable(victim, timeout + 1500 - (sb.cycle - muted), "snoops of the victim's lines",
                  set_cycle);
    foreach (env.cores[victim].txns[index]) begin
      if (env.cores[victim].txns[index].phase != crw_core_bfm::TxFree)
        env.ref_model.lost_line(env.cores[victim].txns[index].line, 1'b0);
    end

    // the other cores' requests end, and the victim's are served while it is disabled
    foreach (blockers[index])
      wait_line_limit(blockers[index].core, blockers[index].line, timeout + 3000,
                      blockers[index].what);
    env.wait_cycles(500);
    reset_disabled(victim);
    check_sticky(victim, 1'b1);

    // the lines of the stages serve a reader and then a writer
    foreach (stages[index]) begin
      int unsigned core;
      int unsigned reader;
      line_addr_t line;
      line = stages[index].line;
      core = other_core(victim, 6 + index % 8);
      reader = other_core(victim, 14);
      if (env.cores[reader].line_busy(line))
        wait_line_limit(reader, line, timeout + 1000, "open request");
      if (env.cores[reader].state_of(line) == StI) begin
        issue(env.cores[reader].read_shared(line) >= 0, "ReadShared after the reset");
        wait_line_limit(reader, line, timeout + 1000, {stages[index].what, ", read again"});
      end
      if (env.cores[core].line_busy(line)) wait_line_limit(core, line, timeout + 1000, "open request");
      if (env.cores[core].state_of(line) == StI) begin
        issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique after the reset");
        wait_line_limit(core, line, timeout + 1000, {stages[index].what, ", written by another core"});
      end
    end
    env.wait_cycles(cfg.cycles);
    env.traffic(0);
    env.wait_idle();
    env.sweep_unique(pool);
    env.drain();
    env.readback();
    sb.info($sformatf("MEASURE stale_messages=%0d messages of lost requests sunk by the victim",
                      env.cores[victim].stale_messages));
  endtask
endclass
