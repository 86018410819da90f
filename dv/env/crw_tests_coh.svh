// =============================================================================
// crw_tests_coh.svh : Top-level coherence, filter and snoop tests
// =============================================================================

class crw_tests_coh extends crw_tests;
  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "snoop_credit_withheld":                snoop_credit_withheld();
      "snoop_upgrade_retried_shared":         snoop_upgrade_retried_shared();
      "snoop_upgrade_retried_readunique":     snoop_upgrade_retried_readunique();
      "backinv_cross_wb_same_line":           backinv_cross_wb_same_line();
      "sf_parity_live_tracker":               sf_parity_live_tracker();
      "upgrade_retry_snoop_parity":           upgrade_retry_snoop_parity();
      "sf_parity_no_victim":                  sf_parity_no_victim();
      "sf_evict_fewest_sharers":              sf_evict_fewest_sharers();
      "sf_evict_unpassed":                    sf_evict_unpassed();
      "backinv_silent_sharer_clean":          backinv_silent_sharer_clean();
      "snoop_timeout_outstanding":            snoop_timeout_outstanding();
      "model_victim_behind_unpassed_request": model_victim_behind_unpassed_request();
      "model_pipe_victim_starved_by_replay":  model_pipe_victim_starved_by_replay();
      "model_parity_readshared_dirty_owner":  model_parity_readshared_dirty_owner();
      "model_parity_safe_form_then_upgrade":  model_parity_safe_form_then_upgrade();
      "sf_parity_readonce_upgrade":           sf_parity_readonce_upgrade();
      "model_parity_upgrade_as_readunique":   model_parity_upgrade_as_readunique();
      "model_snpshared_copy_clean_owner":     model_snpshared_copy_clean_owner();
      "model_invalidated_core_removed":       model_invalidated_core_removed();
      "model_upgrade_from_absent_core":       model_upgrade_from_absent_core();
      "model_evictclean_comp_in_flight":      model_evictclean_comp_in_flight();
      "model_pipe_sf_interlock":              model_pipe_sf_interlock();
      "model_wb_cross_snponce":               model_wb_cross_snponce();
      "model_readonce_forward_completion":    model_readonce_forward_completion();
      "model_clean_behind_unpassed_request":  model_clean_behind_unpassed_request();
      "model_aborted_pass_parity_rewrite":    model_aborted_pass_parity_rewrite();
      "model_pipe_abort_error_action":        model_pipe_abort_error_action();
      "ru_forward_sharer_no_credit":          ru_forward_sharer_no_credit();
      "evictclean_retried_invalidated":       evictclean_retried_invalidated();
      "llc_victim_correction":                llc_victim_correction();
      "mnt_clean_behind_writeback":           mnt_clean_behind_writeback();
      default:                                found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function void log_all();
    foreach (env.cores[core]) env.cores[core].log_snoops = 1;
  endfunction

  // Cores that received a snoop of this kind for the line after a cycle
  function core_vec_t snooped(line_addr_t line, snp_op_e op, longint unsigned after);
    core_vec_t seen;
    seen = '0;
    foreach (env.cores[core]) begin
      foreach (env.cores[core].snoop_log[index]) begin
        crw_core_bfm::snoop_seen_t entry;
        entry = env.cores[core].snoop_log[index];
        if (entry.line == line && entry.op == op && entry.cycle > after) seen[core] = 1'b1;
      end
    end
    return seen;
  endfunction

  function core_vec_t snooped_any(line_addr_t line, longint unsigned after);
    core_vec_t seen;
    seen = '0;
    foreach (env.cores[core]) begin
      foreach (env.cores[core].snoop_log[index]) begin
        if (env.cores[core].snoop_log[index].line == line &&
            env.cores[core].snoop_log[index].cycle > after)
          seen[core] = 1'b1;
      end
    end
    return seen;
  endfunction

  function void expect_vec(core_vec_t seen, core_vec_t expected, string what);
    if (seen != expected) sb.fail("test", $sformatf("%s: cores %h, expected %h", what, seen, expected));
  endfunction

  task issue_wait(int unsigned core, int result, line_addr_t line, string what);
    issue(result >= 0, what);
    env.wait_line(core, line);
  endtask

  // Reads that hold every general tracker of a slice until its memory answers
  task hold_general_pool(int unsigned slice, int unsigned count, int unsigned first_core,
                         int unsigned last_core, int unsigned latency);
    int unsigned core;
    int unsigned each;
    int unsigned issued[MaxCores];
    env.mems[slice].extra_latency = latency;
    each = (count + last_core - first_core) / (last_core - first_core + 1);
    foreach (issued[index]) issued[index] = 0;
    core = first_core;
    for (int index = 0; index < count; index++) begin
      while (issued[core] >= each) core = (core == last_core) ? first_core : core + 1;
      issue(env.cores[core].read_shared(env.line_in_slice(slice)) >= 0, "ReadShared");
      issued[core]++;
      core = (core == last_core) ? first_core : core + 1;
    end
    env.wait_cycles(150);
    env.mems[slice].extra_latency = 0;
  endtask

  // WriteBacks that hold every writeback tracker of a slice while their
  // WriteData waits
  task hold_writeback_pool(int unsigned slice, int unsigned first_core, int unsigned hold);
    line_addr_t lines[$];
    for (int index = 0; index < CrwCfgFull.TrkWb; index++) begin
      lines.push_back(env.line_in_slice(slice));
      issue(env.cores[first_core+index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    foreach (lines[index]) env.wait_line(first_core + index, lines[index]);
    foreach (lines[index]) begin
      env.cores[first_core+index].wdata_extra = hold;
      issue(env.cores[first_core+index].write_back(lines[index]) >= 0, "WriteBack");
    end
    foreach (lines[index]) begin
      while (env.cores[first_core+index].line_busy(lines[index]) &&
             env.cores[first_core+index].txns[env.cores[first_core+index].line_txn[lines[index]]].phase
             != crw_core_bfm::TxDataOut)
      @(posedge env.vif.clk);
    end
    for (int index = 0; index < CrwCfgFull.TrkWb; index++) env.cores[first_core+index].wdata_extra = 0;
  endtask

  // Fill one filter set with lines read by the given numbers of cores, taken
  // in turn from the core list. One reader leaves the line E, more leave S.
  task fill_sf_set(int unsigned slice, int unsigned set, int unsigned counts[$],
                   int unsigned cores[$], output line_addr_t lines[$], output core_vec_t present[$]);
    int unsigned rounds;
    lines.delete();
    present.delete();
    rounds = 0;
    foreach (counts[index]) begin
      lines.push_back(env.line_in_sf_set(slice, set));
      present.push_back('0);
      if (counts[index] > rounds) rounds = counts[index];
    end
    for (int round = 0; round < rounds; round++) begin
      foreach (lines[index]) begin
        int unsigned core;
        if (round >= counts[index]) continue;
        core = cores[(index + round) % cores.size()];
        while (env.cores[core].busy >= 8) @(posedge env.vif.clk);
        issue(env.cores[core].read_shared(lines[index]) >= 0, "ReadShared");
        present[index][core] = 1'b1;
      end
      foreach (lines[index]) begin
        if (round >= counts[index]) continue;
        env.wait_line(cores[(index+round)%cores.size()], lines[index]);
      end
    end
  endtask

  // ===========================================================================
  // RAM hooks
  // ===========================================================================

  function void rams_of_depth(int unsigned depth, output int unsigned list[$]);
    list.delete();
    for (int unsigned index = 0; index < crw_ram_fault_pkg::ram_count(); index++) begin
      if (crw_ram_fault_pkg::ram_info(index).depth == depth) list.push_back(index);
    end
  endfunction

  task hook_settle();
    int unsigned guard;
    guard = 0;
    while (crw_ram_fault_pkg::pending() != 0 && guard < 8) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (crw_ram_fault_pkg::pending() != 0)
      sb.fail("test", "RAM hook requests were not served by any RAM model");
  endtask

  task snapshot_rams(int unsigned list[$]);
    foreach (list[index]) crw_ram_fault_pkg::request(list[index], crw_ram_fault_pkg::RamSnapshot, 0, 0);
    hook_settle();
  endtask

  task diff_rams(int unsigned list[$], output crw_ram_fault_pkg::change_t found[$]);
    crw_ram_fault_pkg::clear_changes();
    foreach (list[index]) crw_ram_fault_pkg::request(list[index], crw_ram_fault_pkg::RamDiff, 0, 0);
    hook_settle();
    crw_ram_fault_pkg::get_changes(found);
  endtask

  task flip_ram(int unsigned ram, int unsigned row, int unsigned bit_index);
    sb.info($sformatf("flip bit %0d of row %0d of %s", bit_index, row,
                      crw_ram_fault_pkg::ram_info(ram).path));
    crw_ram_fault_pkg::request(ram, crw_ram_fault_pkg::RamFlip, row, bit_index);
    hook_settle();
  endtask

  // The filter bits that changed since sf_mark. A change of presence or owner
  // in an entry that keeps its tag touches only bits under the entry parity,
  // so any of them plants a parity error when flipped later.
  task sf_mark();
    int unsigned list[$];
    rams_of_depth(CrwCfgFull.SfSets, list);
    if (list.size() == 0) sb.fail("test", "no RAM model with the filter's depth was found");
    snapshot_rams(list);
  endtask

  task sf_changed(line_addr_t line, output int ram, output int unsigned row,
                  output int unsigned bits[$]);
    int unsigned list[$];
    crw_ram_fault_pkg::change_t found[$];
    rams_of_depth(CrwCfgFull.SfSets, list);
    diff_rams(list, found);
    ram = -1;
    row = line[MaxSfSetW-1:0];
    bits.delete();
    foreach (found[index]) begin
      if (found[index].row != row) continue;
      if (ram < 0) ram = found[index].ram;
      if (found[index].ram == ram) bits.push_back(found[index].bit_index);
    end
    if (ram < 0 || bits.size() == 0 || bits.size() > 16) begin
      sb.fail("test", $sformatf(
              "filter row %0d of line %h: %0d bits changed in the filter arrays, expected 1 to 16",
              row,
              line,
              bits.size()
              ));
      ram = -1;
    end
  endtask

  task sf_flip(int ram, int unsigned row, int unsigned bits[$]);
    if (ram < 0 || bits.size() == 0) return;
    flip_ram(ram, row, bits[0]);
  endtask

  // ===========================================================================
  // Snoop engine
  // ===========================================================================

  // Core 5 returns no SNP credit, so the home can never snoop it, while
  // the other cores are snooped for lines of the same slice
  task snoop_credit_withheld();
    line_addr_t held;
    line_addr_t lines[$];
    int unsigned slice;
    longint unsigned started;
    int reader;
    env.cores[5].hold_snp_credits = 1;
    env.start();
    log_all();
    slice = 2;
    held = env.line_in_slice(slice);
    issue_wait(5, env.cores[5].read_shared(held), held, "ReadShared");
    reader = env.cores[7].read_shared(held);
    issue(reader >= 0, "ReadShared");
    started = sb.cycle;
    for (int index = 0; index < 12; index++) lines.push_back(env.line_in_slice(slice));
    foreach (lines[index]) issue(env.cores[index%4].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    foreach (lines[index]) env.wait_line(index % 4, lines[index]);
    foreach (lines[index]) issue(env.cores[8+index%4].read_shared(lines[index]) >= 0, "ReadShared");
    foreach (lines[index]) env.wait_line(8 + index % 4, lines[index]);
    foreach (lines[index]) issue(env.cores[12+index%4].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    foreach (lines[index]) env.wait_line(12 + index % 4, lines[index]);
    foreach (lines[index]) begin
      if (snooped_any(lines[index], 0) == '0)
        sb.fail("test", $sformatf("line %h was never snooped", lines[index]));
    end
    sb.info($sformatf("snoops to the other cores done in %0d cycles while core 5 held its credits",
                      sb.cycle - started));
    if (!env.cores[7].line_busy(held)) sb.fail("test", "core 7 got the line without core 5 being snooped");
    if (sb.cycle - started > 3000)
      sb.fail("test", "the other cores' snoops waited for core 5's credits");
    env.cores[5].hold_snp_credits = 0;
    env.wait_line(7, held);
    if (snooped(held, SnpShared, 0) != core_vec_t'(1 << 5))
      sb.fail("test", "core 5 was not snooped with SnpShared for its E line");
    env.drain();
    env.readback();
  endtask

  // A snoop reaches a core whose CleanUnique was retried. Core 1 took the
  // line E and dropped to S silently, so it is still recorded as the owner.
  // Core 2's ReadShared snoops it (RS3) while its upgrade waits for Grant, and
  // it must answer from S with no data. The resent upgrade then finds core 2
  // present (CU2).
  task snoop_upgrade_retried_shared();
    line_addr_t line;
    env.start();
    log_all();
    line = env.line_in_slice(4);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    issue(env.cores[1].downgrade(line), "downgrade");
    hold_general_pool(4, CrwCfgFull.TrkGen - 1, 3, 9, 1500);
    env.cores[1].snoop_extra = 30;
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    env.wait_cycles(3);
    env.cores[1].record = 1;
    issue(env.cores[1].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    if (env.cores[1].retries == 0) sb.fail("test", "core 1's CleanUnique was not retried");
    if (!snooped(line, SnpShared, 0)[1]) sb.fail("test", "core 1 was not snooped while retried");
    if (env.cores[1].forwards != 0) sb.fail("test", "core 1 forwarded from S");
    check_done(1, ReqCleanUnique, StM, "retried CleanUnique after a SnpShared");
    if (env.cores[2].state_of(line) != StI) sb.fail("test", "core 2 kept the line after the upgrade");
    env.drain();
    env.readback();
  endtask

  // Core 0 dropped its S copy silently and reads the line unique (RU3),
  // invalidating core 1 whose CleanUnique waits for Grant; the resent upgrade
  // is then served as ReadUnique (CU3)
  task snoop_upgrade_retried_readunique();
    line_addr_t line;
    env.start();
    log_all();
    line = env.line_in_slice(6);
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    issue(env.cores[0].silent_drop(line), "silent drop");
    hold_general_pool(6, CrwCfgFull.TrkGen - 1, 3, 9, 1500);
    env.cores[1].snoop_extra = 20;
    issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
    env.wait_cycles(3);
    env.cores[1].record = 1;
    issue(env.cores[1].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    if (env.cores[1].retries == 0) sb.fail("test", "core 1's CleanUnique was not retried");
    if (!snooped(line, SnpInvalidate, 0)[1]) sb.fail("test", "core 1 was not invalidated");
    check_done(1, ReqCleanUnique, StM, "retried CleanUnique after an invalidation");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Back-invalidation
  // ===========================================================================

  // Filter set of 15 lines shared by cores 1 and 2 and one M line of core 0,
  // which is the only entry with one present core and so the victim. Its
  // WriteBack is sent with the evicting read, then, in a second round, retried
  // so that the SnpInvalidate finds it waiting for Grant.
  task backinv_cross_wb_same_line();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t victim;
    line_addr_t evictor;
    longint unsigned mark;
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int index = 0; index < 15; index++) counts.push_back(2);
    cores = '{1, 2};
    fill_sf_set(6, set, counts, cores, lines, present);
    victim = env.line_in_sf_set(6, set);
    issue_wait(0, env.cores[0].read_unique(victim, 1'b1), victim, "ReadUnique");

    // round 1: WriteBack and evicting read together
    mark = sb.cycle;
    evictor = env.line_in_sf_set(6, set);
    issue(env.cores[0].write_back(victim) >= 0, "WriteBack");
    issue(env.cores[3].read_shared(evictor) >= 0, "ReadShared");
    env.wait_idle();
    expect_vec(snooped(victim, SnpInvalidate, mark), core_vec_t'(1 << 0),
               "SnpInvalidate of the single-holder victim");
    foreach (lines[index]) begin
      if (snooped(lines[index], SnpInvalidate, mark) != '0)
        sb.fail("test", $sformatf("line %h with two holders was back-invalidated", lines[index]));
    end

    // round 2: the evictor line is now the single-holder entry
    issue(env.cores[3].store(evictor), "store");
    hold_writeback_pool(6, 8, 400);
    mark = sb.cycle;
    issue(env.cores[3].write_back(evictor) >= 0, "WriteBack");
    while (env.cores[3].retries == 0 && env.cores[3].line_busy(evictor)) @(posedge env.vif.clk);
    if (env.cores[3].retries == 0) sb.fail("test", "core 3's WriteBack was not retried");
    victim = evictor;
    evictor = env.line_in_sf_set(6, set);
    issue(env.cores[4].read_shared(evictor) >= 0, "ReadShared");
    env.wait_idle();
    expect_vec(snooped(victim, SnpInvalidate, mark), core_vec_t'(1 << 3),
               "SnpInvalidate of the retried WriteBack's line");
    if (env.cores[3].crossings == 0)
      sb.fail("test", "the back-invalidation did not find the WriteBack waiting for Grant");
    env.drain();
    env.readback();
  endtask

  // Evictions from one full filter set, each of the entry with the fewest
  // present cores, under private traffic of cores 10 to 15 elsewhere.
  // EvictClean removes presence and a silent drop leaves it.
  task sf_evict_fewest_sharers();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    int unsigned slice;
    int unsigned set;
    slice = 1;
    set = rng.below(CrwCfgFull.SfSets);
    env.start();
    log_all();
    for (int core = 10; core < MaxCores; core++) begin
      for (int index = 0; index < 24; index++) begin
        line_addr_t line;
        do line = env.fresh_line(); while (crw_slice_of(line) == slice && line[11:0] == set);
        env.cores[core].pool.push_back(line);
      end
      env.cores[core].traffic = 1;
    end
    counts = '{2, 3, 4, 5, 6, 7, 8, 9, 10, 10, 10, 10, 10, 10, 10, 10};
    for (int core = 0; core < 10; core++) cores.push_back(core);
    fill_sf_set(slice, set, counts, cores, lines, present);

    // EvictClean of all but one holder of line 7 leaves it the only entry
    // with one core; silent drops of line 0 leave its two bits
    for (int core = 0; core < 10; core++) begin
      if (present[7][core] && core != 7) begin
        issue(env.cores[core].evict_clean(lines[7]) >= 0, "EvictClean");
        present[7][core] = 1'b0;
      end
    end
    for (int core = 0; core < 10; core++) begin
      if (present[0][core]) issue(env.cores[core].silent_drop(lines[0]), "silent drop");
    end
    for (int core = 0; core < 10; core++) env.wait_line(core, lines[7]);

    for (int round = 0; round < 3; round++) begin
      int unsigned victim;
      int unsigned fewest;
      line_addr_t fresh;
      longint unsigned mark;
      core_vec_t readers;
      fewest = MaxCores + 1;
      victim = 0;
      foreach (present[index]) begin
        if ($countones(present[index]) < fewest) begin
          fewest = $countones(present[index]);
          victim = index;
        end
      end
      mark = sb.cycle;
      fresh = env.line_in_sf_set(slice, set);
      issue_wait(0 + round, env.cores[0+round].read_shared(fresh), fresh, "ReadShared");
      env.wait_cycles(200);
      expect_vec(snooped(lines[victim], SnpInvalidate, mark), present[victim], $sformatf(
                 "round %0d: SnpInvalidate of line %0d with %0d present cores", round, victim, fewest));
      foreach (lines[index]) begin
        if (index != victim && snooped(lines[index], SnpInvalidate, mark) != '0)
          sb.fail("test", $sformatf("round %0d: line %0d was back-invalidated, victim %0d", round,
                                    index, victim));
      end
      foreach (env.cores[core]) begin
        if (core < 10 && env.cores[core].state_of(lines[victim]) != StI)
          sb.fail("test", $sformatf("core%0d kept the back-invalidated line", core));
      end

      // the new entry takes the victim's place with ten readers
      readers = core_vec_t'(1 << round);
      for (int core = 0; core < 10; core++) begin
        if (core == round) continue;
        issue(env.cores[core].read_shared(fresh) >= 0, "ReadShared");
        readers[core] = 1'b1;
      end
      for (int core = 0; core < 10; core++) env.wait_line(core, fresh);
      lines[victim] = fresh;
      present[victim] = readers;
    end
    env.traffic(0);
    env.wait_idle();
    env.sweep_unique(lines);
    env.drain();
    env.readback();
  endtask

  // HN-R1 at full size: core 1 holds X in M with its CompAck held back,
  // core 2's ReadShared of X waits behind it without a pass, and a read of a
  // new line in X's full filter set evicts X's entry. The back-invalidation
  // must come before core 2's pass.
  task sf_evict_unpassed();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t line;
    line_addr_t evictor;
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int index = 0; index < 15; index++) counts.push_back(2);
    cores = '{4, 5};
    fill_sf_set(3, set, counts, cores, lines, present);
    line = env.line_in_sf_set(3, set);
    env.cores[1].ack_extra = 300;
    issue(env.cores[1].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_ack_pending(1);
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    env.wait_cycles(10);
    evictor = env.line_in_sf_set(3, set);
    issue(env.cores[3].read_shared(evictor) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    if (!snooped(line, SnpInvalidate, 0)[1]) sb.fail("test", "core 1 was not back-invalidated");
    env.drain();
    env.readback();
  endtask

  // HN-R19: cores 5 and 6 share X with no owner recorded, and X's entry has
  // the fewest sharers of its full set. Core 6 stops before a read of a new
  // line evicts X, so the back-invalidation times out on it. A sharer holds
  // only a clean copy, so the line must not be poisoned.
  task backinv_silent_sharer_clean();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t line;
    line_addr_t evictor;
    int unsigned set;
    int unsigned silent;
    crw_core_bfm::done_t done;
    env.start();
    log_all();
    silent = 6;
    set = rng.below(CrwCfgFull.SfSets);
    line = env.line_in_sf_set(2, set);
    issue_wait(5, env.cores[5].read_shared(line), line, "ReadShared");
    issue_wait(silent, env.cores[silent].read_shared(line), line, "ReadShared");
    for (int index = 0; index < 15; index++) counts.push_back(3);
    cores = '{10, 11, 12};
    fill_sf_set(2, set, counts, cores, lines, present);

    // core 6 stops, and the eviction's snoop to it times out
    env.cores[silent].stalled = 1;
    evictor = env.line_in_sf_set(2, set);
    issue_wait(13, env.cores[13].read_shared(evictor), evictor, "ReadShared");
    env.wait_cycles(CrwCfgFull.SnpTimeout + CrwCfgFull.SnpTimeout / 8 + 200);
    if (!snooped(line, SnpInvalidate, 0)[5]) sb.fail("test", "core 5 was not back-invalidated");
    env.disable_core(silent);
    env.cores[silent].abandon();

    env.cores[2].record = 1;
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    if (env.cores[2].done_q.size() == 0) begin
      sb.fail("test", "core 2 recorded no completion");
    end else begin
      done = env.cores[2].done_q.pop_front();
      if (done.poison != 2'b00)
        sb.fail("test", "a line back-invalidated with only a sharer silent was delivered poisoned");
    end

    // core 6 stays stopped, so the read-back, which reads through every core, is left out
    env.drain();
  endtask

  // Four single-holder lines of core 1 with their CompAcks held, each with a
  // queued read of core 2, and four reads of new lines that evict them. A
  // victim tracker queued behind core 2's read would wait for a pass that
  // itself needs a victim tracker.
  task model_victim_behind_unpassed_request();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t held[$];
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int index = 0; index < 12; index++) counts.push_back(3);
    cores = '{10, 11, 12};
    fill_sf_set(5, set, counts, cores, lines, present);
    env.cores[1].ack_extra = 600;
    for (int index = 0; index < 4; index++) begin
      held.push_back(env.line_in_sf_set(5, set));
      issue(env.cores[1].read_unique(held[index], 1'b1) >= 0, "ReadUnique");
    end
    while (env.cores[1].ack_q.size() < 4) @(posedge env.vif.clk);
    foreach (held[index]) issue(env.cores[2].read_shared(held[index]) >= 0, "ReadShared");
    env.wait_cycles(10);
    for (int index = 0; index < 4; index++) begin
      line_addr_t fresh;
      fresh = env.line_in_sf_set(5, set);
      issue_wait(3 + index, env.cores[3+index].read_shared(fresh), fresh, "ReadShared");
      issue_wait(7 + index, env.cores[7+index].read_shared(fresh), fresh, "ReadShared");
    end
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    foreach (held[index]) begin
      if (env.cores[2].state_of(held[index]) == StI && snooped(held[index], SnpInvalidate, 0) == '0)
        sb.fail("test", $sformatf("line %h was neither read by core 2 nor back-invalidated",
                                  held[index]));
    end
    env.drain();
    env.readback();
  endtask

  // Four back-invalidations of dirty lines whose holder answers late, so the
  // four victim trackers wait and then need passes to place the data, while
  // a fifth evicting read replays for lack of a victim tracker
  task model_pipe_victim_starved_by_replay();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t dirty[$];
    line_addr_t fresh[$];
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int index = 0; index < 12; index++) counts.push_back(3);
    cores = '{10, 11, 12};
    fill_sf_set(0, set, counts, cores, lines, present);
    for (int index = 0; index < 4; index++) begin
      dirty.push_back(env.line_in_sf_set(0, set));
      issue(env.cores[1].read_unique(dirty[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    env.cores[1].snoop_extra = 300;
    for (int index = 0; index < 5; index++) begin
      fresh.push_back(env.line_in_sf_set(0, set));
      issue(env.cores[3+index].read_shared(fresh[index]) >= 0, "ReadShared");
    end
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    begin
      int unsigned evicted;
      evicted = 0;
      foreach (dirty[index]) if (snooped(dirty[index], SnpInvalidate, 0) != '0) evicted++;
      foreach (fresh[index]) if (snooped(fresh[index], SnpInvalidate, 0) != '0) evicted++;
      foreach (lines[index]) if (snooped(lines[index], SnpInvalidate, 0) != '0) evicted++;
      expect_eq(evicted, 5, "back-invalidated lines for five evicting reads");
    end
    env.drain();
    env.readback();
  endtask

  // Two reads of lines in one filter set in consecutive cycles; both readers
  // must be recorded, which later unique reads check by snooping them
  task model_pipe_sf_interlock();
    line_addr_t first;
    line_addr_t second;
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int round = 0; round < 8; round++) begin
      first  = env.line_in_sf_set(round % MaxSlices, set);
      second = env.line_in_sf_set(round % MaxSlices, set);
      issue(env.cores[1].read_shared(first) >= 0, "ReadShared");
      issue(env.cores[2].read_shared(second) >= 0, "ReadShared");
      env.wait_idle();
      issue(env.cores[3].read_unique(first, 1'b1) >= 0, "ReadUnique");
      issue(env.cores[4].read_unique(second, 1'b1) >= 0, "ReadUnique");
      env.wait_idle();
      if (!snooped_any(first, 0)[1] || !snooped_any(second, 0)[2])
        sb.fail("test", $sformatf("round %0d: a reader of the filter set was not snooped", round));
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Filter parity errors
  // ===========================================================================

  // HN-R4 and HN-R5: line X's entry gets a parity error while core 2's read
  // of X waits for core 1's answer, and a read of line Y in the same set
  // finds it. Core 2 completes as decided, then every core is sent
  // SnpInvalidate for X.
  task sf_parity_live_tracker();
    line_addr_t line;
    line_addr_t other;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    env.start();
    log_all();
    line = env.line_in_slice(2);
    other = env.line_in_sf_set(2, line[11:0]);
    issue_wait(1, env.cores[1].read_unique(line, 1'b1), line, "ReadUnique");
    sf_mark();
    env.cores[1].snoop_extra = 300;
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    env.wait_cycles(40);
    sf_changed(line, ram, row, bits);
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    issue(env.cores[3].read_shared(other) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    if (env.cores[2].done_reqs == 0) sb.fail("test", "core 2's read did not complete");
    // The broadcast may not reach core 2 before its CompAck reaches the home,
    // so it arrives after the cores are idle
    for (int cycle = 0; cycle < 1000 && snooped(line, SnpInvalidate, mark) != '1; cycle++)
      @(posedge env.vif.clk);
    env.wait_idle();
    expect_vec(snooped(line, SnpInvalidate, mark), '1, "broadcast SnpInvalidate of the safe-form entry");
    foreach (env.cores[core]) begin
      if (env.cores[core].state_of(line) != StI)
        sb.fail("test", $sformatf("core%0d still holds the line after the broadcast", core));
    end
    issue_wait(4, env.cores[4].read_unique(line, 1'b1), line, "ReadUnique");
    env.drain();
    env.readback();
  endtask

  // HN-R5: the four victim trackers wait for held CompAcks when an evicting
  // read finds a parity error in another entry of the set and aborts. The
  // entry must be kept in its safe form, so every core is later sent
  // SnpInvalidate for it.
  task sf_parity_no_victim();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t held[$];
    line_addr_t target;
    line_addr_t fresh;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    for (int index = 0; index < 12; index++) counts.push_back(3);
    cores = '{10, 11, 12};
    fill_sf_set(4, set, counts, cores, lines, present);
    target = lines[5];
    sf_mark();
    issue_wait(13, env.cores[13].read_shared(target), target, "ReadShared");
    sf_changed(target, ram, row, bits);
    env.cores[1].ack_extra = 800;
    for (int index = 0; index < 4; index++) begin
      held.push_back(env.line_in_sf_set(4, set));
      issue(env.cores[1].read_unique(held[index], 1'b1) >= 0, "ReadUnique");
    end
    while (env.cores[1].ack_q.size() < 4) @(posedge env.vif.clk);
    for (int index = 0; index < 4; index++) begin
      fresh = env.line_in_sf_set(4, set);
      issue_wait(3 + index, env.cores[3+index].read_shared(fresh), fresh, "ReadShared");
      issue_wait(7 + index, env.cores[7+index].read_shared(fresh), fresh, "ReadShared");
    end
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    fresh = env.line_in_sf_set(4, set);
    issue(env.cores[2].read_shared(fresh) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[1].ack_extra = 0;

    // a safe-form entry that no victim tracker has taken yet is broadcast by
    // the next request for its line
    if (snooped(target, SnpInvalidate, mark) != '1) begin
      sb.info("no broadcast invalidation yet, reading the line");
      issue_wait(14, env.cores[14].read_shared(target), target, "ReadShared");
      expect_vec(snooped_any(target, mark) | core_vec_t'(1 << 14), '1,
                 "snoops of the safe-form entry");
    end
    env.drain();
    env.readback();
  endtask

  // HN-R4: cores 0 and 1 share X, core 1's CleanUnique is retried, and X's
  // entry gets a parity error before the resent request makes its pass. It
  // must be served as ReadUnique (CU3, RU4).
  task upgrade_retry_snoop_parity();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    longint unsigned comps;
    env.start();
    log_all();
    line = env.line_in_slice(4);
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    sf_mark();
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    issue(env.cores[2].silent_drop(line), "silent drop");
    hold_general_pool(4, CrwCfgFull.TrkGen, 3, 9, 1500);
    env.cores[1].record = 1;
    comps = sb.comp_seen[ReqCleanUnique];
    issue(env.cores[1].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    while (env.cores[1].retries == 0 && env.cores[1].line_busy(line)) @(posedge env.vif.clk);
    if (env.cores[1].retries == 0) sb.fail("test", "core 1's CleanUnique was not retried");
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    env.wait_idle();
    check_done(1, ReqCleanUnique, StM, "retried CleanUnique on a parity-error entry");
    expect_eq(sb.comp_seen[ReqCleanUnique] - comps, 0, "CleanUnique answered with Comp");
    expect_vec(snooped(line, SnpInvalidate, mark) | core_vec_t'(1 << 1), '1,
               "SnpInvalidate to every core but the requester");
    env.drain();
    env.readback();
  endtask

  // Core 1 holds X in M with an entry of its own, whose presence bits were
  // located by an earlier read of core 0. Core 2's ReadShared finds the
  // parity error (RS5): SnpInvalidate to every core but core 2, core 1's
  // dirty data collected by the home, and E granted to core 2.
  task model_parity_readshared_dirty_owner();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    env.start();
    log_all();
    line = env.line_in_slice(3);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    sf_mark();
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    issue(env.cores[0].silent_drop(line), "silent drop");
    issue_wait(1, env.cores[1].clean_unique(line, 1'b1), line, "CleanUnique");
    if (env.cores[1].state_of(line) != StM) sb.fail("test", "core 1 does not hold the line in M");
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    env.cores[2].record = 1;
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    check_done(2, ReqReadShared, StE, "ReadShared on a parity-error entry");
    expect_vec(snooped(line, SnpInvalidate, mark) | core_vec_t'(1 << 2), '1,
               "SnpInvalidate broadcast");
    foreach (env.cores[core]) begin
      foreach (env.cores[core].snoop_log[index]) begin
        if (env.cores[core].snoop_log[index].line == line &&
            env.cores[core].snoop_log[index].cycle > mark &&
            env.cores[core].snoop_log[index].op == SnpShared && !env.cores[core].snoop_log[index].copy)
          sb.fail("test", $sformatf("core%0d got SnpShared without a copy", core));
      end
    end
    if (env.cores[1].state_of(line) != StI) sb.fail("test", "core 1 still holds the line after the broadcast");
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    env.drain();
    env.readback();
  endtask

  // Cores 0 and 1 share X and both upgrade; core 1's passes and invalidates
  // core 0, whose CleanUnique was retried. Core 2's ReadShared gets in ahead
  // of core 0's resent upgrade and finds a parity error. Core 0 must then
  // receive CompData, never a Comp without data.
  task model_parity_safe_form_then_upgrade();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    env.start();
    log_all();
    line = env.line_in_slice(5);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    sf_mark();
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    hold_general_pool(5, CrwCfgFull.TrkGen - 1, 3, 9, 1500);
    issue(env.cores[1].clean_unique(line, 1'b0) >= 0, "CleanUnique");
    env.wait_cycles(3);
    issue(env.cores[0].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    while (env.cores[0].retries == 0 && env.cores[0].line_busy(line)) @(posedge env.vif.clk);
    if (env.cores[0].retries == 0) sb.fail("test", "core 0's CleanUnique was not retried");
    env.cores[0].hold_requests = 1;
    env.wait_line(1, line);
    sf_flip(ram, row, bits);
    env.cores[0].record = 1;
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    env.cores[0].hold_requests = 0;
    env.wait_idle();
    check_done(0, ReqCleanUnique, StM, "resent CleanUnique after the safe-form pass");
    env.drain();
    env.readback();
  endtask

  // As above, with an I/O ReadOnce taking the place of core 2's ReadShared.
  // The ReadOnce must invalidate every core and leave no entry, so core 0's
  // resent CleanUnique is served as ReadUnique with CompData.
  task sf_parity_readonce_upgrade();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    env.start();
    log_all();
    line = env.line_in_slice(6);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    sf_mark();
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    hold_general_pool(6, CrwCfgFull.TrkGen - 1, 3, 9, 1500);
    issue(env.cores[1].clean_unique(line, 1'b0) >= 0, "CleanUnique");
    env.wait_cycles(3);
    issue(env.cores[0].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    while (env.cores[0].retries == 0 && env.cores[0].line_busy(line)) @(posedge env.vif.clk);
    if (env.cores[0].retries == 0) sb.fail("test", "core 0's CleanUnique was not retried");
    env.cores[0].hold_requests = 1;
    env.wait_line(1, line);
    sf_flip(ram, row, bits);
    mark = sb.cycle;
    env.ios[0].read(6'd5, crw_line_addr(line), 2, 1'b1);
    do @(posedge env.vif.clk); while (!env.ios[0].idle());
    expect_vec(snooped(line, SnpInvalidate, mark), '1, "SnpInvalidate of the ReadOnce");
    expect_vec(snooped(line, SnpClean, mark), '0, "SnpClean of the ReadOnce");
    env.cores[0].record = 1;
    env.cores[0].hold_requests = 0;
    env.wait_idle();
    check_done(0, ReqCleanUnique, StM, "resent CleanUnique after the ReadOnce");
    env.drain();
    env.readback();
  endtask

  // Core 1 is in S (silent downgrade) and upgrades X while its entry has a
  // parity error: served as ReadUnique with CompData, entry {1} after
  task model_parity_upgrade_as_readunique();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    longint unsigned comps;
    env.start();
    log_all();
    line = env.line_in_slice(1);
    issue_wait(1, env.cores[1].read_unique(line, 1'b0), line, "ReadUnique");
    sf_mark();
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    issue(env.cores[0].silent_drop(line), "silent drop");
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    env.cores[1].record = 1;
    comps = sb.comp_seen[ReqCleanUnique];
    issue_wait(1, env.cores[1].clean_unique(line, 1'b1), line, "CleanUnique");
    check_done(1, ReqCleanUnique, StM, "CleanUnique on a parity-error entry");
    expect_eq(sb.comp_seen[ReqCleanUnique] - comps, 0, "CleanUnique answered with Comp");
    expect_vec(snooped(line, SnpInvalidate, mark) | core_vec_t'(1 << 1), '1,
               "SnpInvalidate to every core but the requester");
    mark = sb.cycle;
    issue_wait(0, env.cores[0].read_shared(line), line, "ReadShared");
    expect_vec(snooped_any(line, mark), core_vec_t'(1 << 1), "snoops after the entry became {1}");
    env.drain();
    env.readback();
  endtask

  // Core 1's EvictClean Comp is held in its port while core 0 reads X
  // unique and core 2's ReadShared finds a parity error: the broadcast must
  // draw at most one data message, and core 2 gets the current data
  task model_snpshared_copy_clean_owner();
    line_addr_t line;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    env.start();
    log_all();
    line = env.line_in_slice(7);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    env.cores[1].rsp_delay = 400;
    issue(env.cores[1].evict_clean(line) >= 0, "EvictClean");
    env.wait_cycles(30);
    issue_wait(0, env.cores[0].read_unique(line, 1'b0), line, "ReadUnique");
    sf_mark();
    issue_wait(3, env.cores[3].read_shared(line), line, "ReadShared");
    sf_changed(line, ram, row, bits);
    issue(env.cores[3].silent_drop(line), "silent drop");
    issue_wait(0, env.cores[0].clean_unique(line, 1'b0), line, "CleanUnique");
    sf_flip(ram, row, bits);
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    if (!env.cores[1].line_busy(line))
      sb.fail("test", "core 1's EvictClean was no longer outstanding at the broadcast");
    env.cores[1].rsp_delay = 0;
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // Core 1 is in S by a silent downgrade, core 2's ReadUnique invalidates
  // it while its CleanUnique waits behind; the upgrade must get CompData
  task model_invalidated_core_removed();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(2);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    issue(env.cores[1].downgrade(line), "downgrade");
    env.cores[1].snoop_extra = 20;
    issue(env.cores[2].read_unique(line, 1'b1) >= 0, "ReadUnique");
    env.wait_cycles(2);
    env.cores[1].record = 1;
    issue(env.cores[1].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    check_done(1, ReqCleanUnique, StM, "CleanUnique after an invalidation");
    env.drain();
    env.readback();
  endtask

  // Core 1 in S by a silent downgrade, core 2's Atomic invalidates it while
  // core 1's CleanUnique waits behind; core 1 gets the atomic's result
  task model_upgrade_from_absent_core();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(0);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    issue(env.cores[1].downgrade(line), "downgrade");
    env.cores[1].snoop_extra = 20;
    issue(env.cores[2].atomic(crw_line_addr(line) | 48'h10, AtomAdd, 1'b1, 64'd7, '0) >= 0,
          "Atomic");
    env.wait_cycles(2);
    env.cores[1].record = 1;
    issue(env.cores[1].clean_unique(line, 1'b0) >= 0, "CleanUnique");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    check_done(1, ReqCleanUnique, StE, "CleanUnique after an atomic");
    env.drain();
    env.readback();
  endtask

  // After core 1's EvictClean has made its pass, core 2's ReadUnique finds
  // no holder and core 1 receives no snoop, though its Comp is still held
  task model_evictclean_comp_in_flight();
    line_addr_t line;
    longint unsigned mark;
    env.start();
    log_all();
    for (int round = 0; round < 8; round++) begin
      line = env.line_in_slice(round);
      issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
      env.cores[1].rsp_delay = 50;
      issue(env.cores[1].evict_clean(line) >= 0, "EvictClean");
      env.wait_cycles(20);
      mark = sb.cycle;
      env.cores[2].record = 1;
      issue_wait(2, env.cores[2].read_unique(line, 1'b0), line, "ReadUnique");
      check_done(2, ReqReadUnique, StE, "ReadUnique after an EvictClean");
      if (snooped_any(line, mark)[1]) sb.fail("test", "core 1 was snooped after its EvictClean");
      env.cores[1].rsp_delay = 0;
      env.wait_idle();
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Snoop timeout
  // ===========================================================================

  // Core 3 holds X in M, has the CompData of Y without having sent its
  // CompAck, the DBID of its WriteBack of Z without having sent the
  // WriteData, and a retried read of W in another slice. It then stops.
  // Core 4's ReadUnique of X times out on it. Every slice must end what
  // waits on core 3 while cores 5 to 15 keep running.
  task snoop_timeout_outstanding();
    line_addr_t x, y, z, w;
    int unsigned silent;
    longint unsigned arrived;
    longint unsigned answered;
    longint unsigned retries;
    longint completed;
    int unsigned timeout;
    silent = 3;
    timeout = CrwCfgFull.SnpTimeout;
    env.start();
    log_all();
    x = env.line_in_slice(0);
    y = env.line_in_slice(1);
    z = env.line_in_slice(2);
    w = env.line_in_slice(3);
    issue_wait(silent, env.cores[silent].read_unique(x, 1'b1), x, "ReadUnique");
    issue_wait(silent, env.cores[silent].read_unique(z, 1'b1), z, "ReadUnique");

    // WriteBack of Z answered, WriteData held; CompData of Y, CompAck held
    env.cores[silent].wdata_extra = 1000000;
    issue(env.cores[silent].write_back(z) >= 0, "WriteBack");
    env.cores[silent].ack_extra = 1000000;
    issue(env.cores[silent].read_shared(y) >= 0, "ReadShared");
    hold_general_pool(3, CrwCfgFull.TrkGen, 5, 9, 600);
    issue(env.cores[silent].read_shared(w) >= 0, "ReadShared");
    while (env.cores[silent].retries == 0 || env.cores[silent].ack_q.size() == 0 ||
           env.cores[silent].wdata_q.size() == 0)
    @(posedge env.vif.clk);
    env.cores[silent].stalled = 1;
    env.ref_model.disable_core(silent);
    env.ref_model.lost_line(z, 1'b1);
    sb.info("core 3 stops answering and sending");

    // traffic of the other cores continues
    for (int core = 10; core < MaxCores; core++) begin
      for (int index = 0; index < 16; index++) env.cores[core].pool.push_back(env.fresh_line());
      env.cores[core].traffic = 1;
    end
    env.cores[4].record = 1;
    completed = 0;
    for (int core = 10; core < MaxCores; core++) completed += env.cores[core].done_reqs;
    issue(env.cores[4].read_unique(x, 1'b1) >= 0, "ReadUnique");
    issue(env.cores[5].read_shared(y) >= 0, "ReadShared");
    issue(env.cores[6].read_shared(z) >= 0, "ReadShared");
    env.wait_line(4, x);
    answered = sb.cycle;
    arrived = 0;
    foreach (env.cores[silent].snoop_log[index]) begin
      if (env.cores[silent].snoop_log[index].line == x && arrived == 0)
        arrived = env.cores[silent].snoop_log[index].cycle;
    end
    if (arrived == 0) sb.fail("test", "core 3 was never snooped for X");
    sb.info($sformatf("MEASURE snoop_timeout=%0d cycles from the snoop at core 3 to core 4's data",
                      answered - arrived));
    // The owner was asked to forward, so the home waits for core 4's CompAck
    // for 1,536 to 2,048 cycles after the timeout before it sends the data
    if (answered - arrived < timeout + 1536 - 8 || answered - arrived > timeout + 512 + 2048 + 64)
      sb.fail("test", $sformatf("timeout and CompAck wait after %0d cycles, expected %0d to %0d",
                                answered - arrived, timeout + 1536, timeout + 512 + 2048));
    env.disable_core(silent);
    for (int core = 10; core < MaxCores; core++) completed -= env.cores[core].done_reqs;
    if (completed >= 0) sb.fail("test", "cores 10 to 15 completed nothing while core 3 was silent");
    check_done(4, ReqReadUnique, StM, "ReadUnique of the silent core's line");
    env.wait_line(5, y);
    env.wait_line(6, z);

    // core 3 recovers and sends what it held; every message is dropped
    foreach (env.cores[silent].ack_q[index]) env.cores[silent].txns[env.cores[silent].ack_q[index]].ack_cycle = sb.cycle;
    foreach (env.cores[silent].wdata_q[index]) env.cores[silent].txns[env.cores[silent].wdata_q[index]].ack_cycle = sb.cycle;
    env.cores[silent].stalled = 0;
    env.wait_cycles(200);
    env.cores[silent].abandon();
    env.cores[silent].stalled = 1;
    env.traffic(0);
    env.wait_idle();

    // the general pool of slice 3 and the writeback pool of slice 2 are whole
    retries = sb.retries_seen[3][PoolGen];
    hold_general_pool(3, CrwCfgFull.TrkGen, 5, 9, 600);
    expect_eq(sb.retries_seen[3][PoolGen] - retries, 0, "Retries with the general pool of slice 3 free");
    retries = sb.retries_seen[2][PoolWb];
    hold_writeback_pool(2, 5, 100);
    expect_eq(sb.retries_seen[2][PoolWb] - retries, 0, "Retries with the writeback pool of slice 2 free");
    env.wait_idle();
    foreach (env.cores[core]) env.cores[core].wdata_extra = 0;

    // software has reset core 3, and a write of its bit leaves it disabled,
    // so the read-back runs on the other cores
    env.apb.write(crw_ref_regs::SnpDisable, 32'(1) << silent);
    apb_wait();
    env.wait_cycles(20);
    env.apb.done_q.delete();
    env.apb.read(crw_ref_regs::SnpDisable);
    apb_wait();
    if (env.apb.done_q.size() == 0 || !env.apb.done_q[0].data[silent])
      sb.fail("test", "core 3 was enabled again by a write of SNP_DISABLE");
    env.cores[silent].ack_extra = 0;
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Second plan review cases
  // ===========================================================================

  // Core 0 holds X in O and core 1 in S (partition 1 forwards without a
  // copy). Core 1 returns no SNP credit. Core 3's ReadUnique must not get
  // the line while core 1 still holds its S copy (RU3).
  task ru_forward_sharer_no_credit();
    line_addr_t line;
    longint unsigned started;
    longint unsigned forwards;
    env.cores[1].hold_snp_credits = 1;
    env.start();
    set_part_evict_only(1);
    env.cores[1].part = 3'd1;
    line = env.line_in_slice(3);
    issue_wait(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    if (env.cores[0].state_of(line) != StO) sb.fail("test", "core 0 is not in O");
    forwards = env.cores[0].forwards;
    env.cores[3].record = 1;
    issue(env.cores[3].read_unique(line, 1'b0) >= 0, "ReadUnique");
    env.wait_cycles(1500);
    if (!env.cores[3].line_busy(line))
      sb.fail("test", "core 3 completed its ReadUnique while core 1 could not be snooped");
    started = sb.cycle;
    env.cores[1].hold_snp_credits = 0;
    env.wait_idle();
    check_done(3, ReqReadUnique, StE, "ReadUnique with a dirty owner and a sharer");
    if (env.cores[0].forwards != forwards) sb.fail("test", "core 0 forwarded to the ReadUnique");
    env.drain();
    env.readback();
  endtask

  // Core 1's EvictClean of a clean line is retried and held until core 2 has
  // read the line unique, written it and written it back to memory. The
  // resent EvictClean must not put the old value into the LLC.
  task evictclean_retried_invalidated();
    line_addr_t line;
    longint unsigned dbids;
    env.start();
    env.apb.write(16'h0104, 32'h0002_FFFF);
    env.apb.write(16'h0108, 32'h0000_FFFF);
    apb_wait();
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].slverr)
        sb.fail("test", "PART_CFG write answered PSLVERR, so the LLC would hold the line");
    end
    env.wait_cycles(20);
    env.cores[1].part = 3'd1;
    env.cores[2].part = 3'd2;
    line = env.line_in_slice(4);
    issue_wait(1, env.cores[1].read_shared(line), line, "ReadShared");
    hold_writeback_pool(4, 8, 300);
    issue(env.cores[1].evict_clean(line) >= 0, "EvictClean");
    while (env.cores[1].retries == 0 && env.cores[1].line_busy(line)) @(posedge env.vif.clk);
    if (env.cores[1].retries == 0) sb.fail("test", "core 1's EvictClean was not retried");
    env.cores[1].hold_requests = 1;
    env.wait_cycles(400);
    issue_wait(2, env.cores[2].read_unique(line, 1'b1), line, "ReadUnique");
    issue_wait(2, env.cores[2].write_back(line), line, "WriteBack");
    env.wait_cycles(100);
    dbids = sb.dbid_seen[ReqEvictClean];
    env.cores[1].hold_requests = 0;
    env.wait_idle();
    expect_eq(sb.dbid_seen[ReqEvictClean] - dbids, 0, "DBID for the resent EvictClean");
    issue_wait(3, env.cores[3].read_shared(line), line, "ReadShared");
    env.drain();
    env.readback();
  endtask

  // Sixteen dirty lines of one LLC set, each with one flipped data bit,
  // then a fill that evicts one of them. The victim's correction must not be
  // written over the new line, which a second reader then gets from the LLC.
  task llc_victim_correction();
    line_addr_t lines[$];
    line_addr_t fill;
    int unsigned list[$];
    crw_ram_fault_pkg::change_t found[$];
    int unsigned flipped;
    int unsigned set;
    env.start();
    set = rng.below(CrwCfgFull.LlcSets);
    for (int index = 0; index < CrwCfgFull.LlcWays; index++) lines.push_back(env.line_in_set(5, set));
    foreach (lines[index]) issue_wait(0, env.cores[0].read_unique(lines[index], 1'b1), lines[index], "ReadUnique");
    foreach (lines[index]) issue_wait(0, env.cores[0].write_back(lines[index]), lines[index], "WriteBack");
    env.wait_idle();
    for (int unsigned index = 0; index < crw_ram_fault_pkg::ram_count(); index++) begin
      crw_ram_fault_pkg::ram_info_t info;
      info = crw_ram_fault_pkg::ram_info(index);
      if (info.width >= LineWidth && info.depth != CrwCfgFull.SfSets &&
          info.depth != CrwCfgFull.LlcSets)
        list.push_back(index);
    end
    snapshot_rams(list);
    foreach (lines[index]) issue_wait(1, env.cores[1].read_unique(lines[index], 1'b1), lines[index], "ReadUnique");
    foreach (lines[index]) issue_wait(1, env.cores[1].write_back(lines[index]), lines[index], "WriteBack");
    env.wait_idle();
    diff_rams(list, found);

    // one flip in each changed row, at a bit that a new value changed
    flipped = 0;
    begin
      bit done_row[string];
      foreach (found[index]) begin
        string key;
        key = $sformatf("%0d:%0d", found[index].ram, found[index].row);
        if (done_row.exists(key)) continue;
        done_row[key] = 1;
        flip_ram(found[index].ram, found[index].row, found[index].bit_index);
        flipped++;
      end
    end
    if (flipped < CrwCfgFull.LlcWays)
      sb.fail("test", $sformatf("%0d data rows changed for %0d rewritten lines", flipped,
                                CrwCfgFull.LlcWays));
    fill = env.line_in_set(5, set);
    issue_wait(2, env.cores[2].read_shared(fill), fill, "ReadShared");
    issue(env.cores[2].silent_drop(fill), "silent drop");
    issue_wait(3, env.cores[3].read_shared(fill), fill, "ReadShared");
    env.drain();
    env.readback();
  endtask

  // CLEAN_RANGE of X while core 0's WriteBack of X has its DBID and its
  // WriteData is still held. Memory must hold the written value when the
  // command completes.
  task mnt_clean_behind_writeback();
    line_addr_t line;
    addr_t addr;
    int unsigned guard;
    bit done;
    env.start();
    line = env.line_in_slice(6);
    addr = crw_line_addr(line);
    issue_wait(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
    env.cores[0].wdata_extra = 200;
    issue(env.cores[0].write_back(line) >= 0, "WriteBack");
    while (env.cores[0].wdata_q.size() == 0) @(posedge env.vif.clk);
    env.apb.write(16'h0200, addr[31:0]);
    env.apb.write(16'h0204, 32'(addr[47:32]));
    env.apb.write(16'h0208, addr[31:0]);
    env.apb.write(16'h020C, 32'(addr[47:32]));
    env.apb.write(16'h0214, 32'd1);
    apb_wait();
    done = 0;
    guard = 0;
    while (!done && guard < 100) begin
      env.apb.done_q.delete();
      env.apb.read(16'h0218);
      apb_wait();
      if (env.apb.done_q.size() > 0 && !env.apb.done_q[0].slverr && env.apb.done_q[0].data[1])
        done = 1;
      env.wait_cycles(20);
      guard++;
    end
    env.cores[0].wdata_extra = 0;
    if (!done) sb.fail("test", "CLEAN_RANGE never completed");
    else if (!env.mems[6].store.exists(line) || env.mems[6].store[line] !== env.ref_model.value_of(line))
      sb.fail("test", "memory does not hold the written value after CLEAN_RANGE");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Flows of units built elsewhere
  // ===========================================================================

  task start_clean_range(line_addr_t line);
    addr_t addr;
    addr = crw_line_addr(line);
    env.apb.write(16'h0200, addr[31:0]);
    env.apb.write(16'h0204, 32'(addr[47:32]));
    env.apb.write(16'h0208, addr[31:0]);
    env.apb.write(16'h020C, 32'(addr[47:32]));
    env.apb.write(16'h0214, 32'd1);
    apb_wait();
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].slverr) sb.fail("test", "maintenance register write answered PSLVERR");
    end
    env.apb.done_q.delete();
  endtask

  // MNT_STATUS polled until DONE
  task wait_mnt_done(string what);
    bit done;
    done = 0;
    for (int poll = 0; poll < 200 && !done; poll++) begin
      env.apb.done_q.delete();
      env.apb.read(16'h0218);
      apb_wait();
      if (env.apb.done_q.size() > 0 && !env.apb.done_q[0].slverr && env.apb.done_q[0].data[1])
        done = 1;
      else env.wait_cycles(20);
    end
    if (!done) sb.fail("test", $sformatf("%s never completed", what));
  endtask

  // ERR_COUNT of one slice and source, read through APB
  task read_err_count(int unsigned slice, int unsigned source, output logic [31:0] count);
    env.apb.done_q.delete();
    env.apb.read(16'h1020 + 16'(slice * 'h100) + 16'(source * 4));
    apb_wait();
    count = '0;
    if (env.apb.done_q.size() == 0 || env.apb.done_q[0].slverr)
      sb.fail("test", "ERR_COUNT read failed");
    else count = env.apb.done_q[0].data;
  endtask

  // Core 0 holds Y with its CompAck held, a clean by address of Y waits
  // behind it, and Y's entry gets a parity error. A read of X in the same
  // set then passes; the clean must snoop every core, so core 0 is never
  // dropped from the filter.
  task model_aborted_pass_parity_rewrite();
    line_addr_t y;
    line_addr_t x;
    int ram;
    int unsigned row;
    int unsigned bits[$];
    longint unsigned mark;
    logic [31:0] count;
    env.start();
    log_all();
    y = env.line_in_slice(1);
    x = env.line_in_sf_set(1, y[11:0]);
    issue_wait(4, env.cores[4].read_shared(y), y, "ReadShared");
    sf_mark();
    issue_wait(5, env.cores[5].read_shared(y), y, "ReadShared");
    sf_changed(y, ram, row, bits);
    env.cores[0].ack_extra = 100;
    issue(env.cores[0].read_shared(y) >= 0, "ReadShared");
    wait_ack_pending(0);
    start_clean_range(y);
    mark = sb.cycle;
    sf_flip(ram, row, bits);
    issue(env.cores[2].read_shared(x) >= 0, "ReadShared");

    // The clean may snoop Y only once core 0's CompAck has arrived (rule 2),
    // and the cores go idle when it is sent, so the snoops are checked after
    // the command has completed
    env.wait_idle();
    env.cores[0].ack_extra = 0;
    wait_mnt_done("CLEAN_RANGE of Y");
    expect_vec(snooped_any(y, mark), '1, "snoops of the safe-form entry by the clean");
    read_err_count(1, 1, count);
    expect_eq(count[15:0], 1, "corrected filter errors of slice 1");
    env.drain();
    env.readback();
  endtask

  // The four victim trackers wait for held CompAcks when the read of C, in
  // the same full filter set, finds a single-bit error in its LLC tag row
  // and aborts for lack of a victim tracker. The error is corrected and
  // logged exactly once, though the pass replays.
  task model_pipe_abort_error_action();
    line_addr_t lines[$];
    core_vec_t present[$];
    int unsigned counts[$];
    int unsigned cores[$];
    line_addr_t c;
    int unsigned list[$];
    crw_ram_fault_pkg::change_t found[$];
    logic [31:0] count;
    int unsigned set;
    env.start();
    log_all();
    set = rng.below(CrwCfgFull.SfSets);
    c = env.line_in_sf_set(2, set);
    issue_wait(13, env.cores[13].read_shared(c), c, "ReadShared");
    issue_wait(13, env.cores[13].evict_clean(c), c, "EvictClean");

    // C's tag row: the bits that a hit on C changes are in its own row
    rams_of_depth(CrwCfgFull.LlcSets, list);
    snapshot_rams(list);
    issue_wait(14, env.cores[14].read_shared(c), c, "ReadShared");
    issue_wait(14, env.cores[14].evict_clean(c), c, "EvictClean");
    diff_rams(list, found);

    for (int index = 0; index < 12; index++) counts.push_back(3);
    cores = '{10, 11, 12};
    fill_sf_set(2, set, counts, cores, lines, present);
    env.cores[1].ack_extra = 800;
    for (int index = 0; index < 4; index++) begin
      line_addr_t held;
      held = env.line_in_sf_set(2, set);
      issue(env.cores[1].read_unique(held, 1'b1) >= 0, "ReadUnique");
    end
    while (env.cores[1].ack_q.size() < 4) @(posedge env.vif.clk);
    for (int index = 0; index < 4; index++) begin
      line_addr_t fresh;
      fresh = env.line_in_sf_set(2, set);
      issue_wait(3 + index, env.cores[3+index].read_shared(fresh), fresh, "ReadShared");
      issue_wait(7 + index, env.cores[7+index].read_shared(fresh), fresh, "ReadShared");
    end
    if (found.size() == 0) sb.fail("test", "no LLC tag row changed for a hit");
    else flip_ram(found[0].ram, found[0].row, found[0].bit_index);
    issue(env.cores[15].read_shared(c) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    read_err_count(2, 0, count);
    expect_eq(count[15:0], 1, "corrected tag errors of slice 2");
    env.drain();
    env.readback();
  endtask

  // Core 1's WriteBack of X waits for DBID when an I/O read's SnpOnce
  // reaches it; it forwards and keeps the dirty data (cancel clear)
  task model_wb_cross_snponce();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(2);
    issue_wait(1, env.cores[1].read_unique(line, 1'b1), line, "ReadUnique");
    env.cores[1].snoop_extra = 20;
    env.ios[0].read(6'd1, crw_line_addr(line), 2, 1'b1);
    env.wait_cycles(6);
    issue(env.cores[1].write_back(line) >= 0, "WriteBack");
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    if (env.cores[1].crossings == 0) sb.fail("test", "the SnpOnce did not cross the WriteBack");
    issue_wait(2, env.cores[2].read_shared(line), line, "ReadShared");
    env.drain();
    env.readback();
  endtask

  // Core 1 forwards a ReadOnce at once and answers the home 100 cycles
  // later; the bridge's next read of the slice waits for the Comp
  task model_readonce_forward_completion();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(1);
    issue_wait(1, env.cores[1].read_unique(line, 1'b1), line, "ReadUnique");
    env.cores[1].snoop_extra = 100;
    env.ios[0].read(6'd2, crw_line_addr(line), 2, 1'b1);
    for (int index = 0; index < 4; index++)
      env.ios[0].read(6'(3 + index), crw_line_addr(env.line_in_slice(1)), 2, 1'b1);
    env.wait_idle();
    env.cores[1].snoop_extra = 0;
    env.drain();
    env.readback();
  endtask

  // A clean by address of X while core 2's ReadUnique of X waits for its
  // pass behind core 1's held CompAck
  task model_clean_behind_unpassed_request();
    line_addr_t line;
    addr_t addr;
    env.start();
    line = env.line_in_slice(3);
    addr = crw_line_addr(line);
    env.cores[1].ack_extra = 200;
    issue(env.cores[1].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_ack_pending(1);
    issue(env.cores[2].read_unique(line, 1'b1) >= 0, "ReadUnique");
    env.apb.write(16'h0200, addr[31:0]);
    env.apb.write(16'h0204, 32'(addr[47:32]));
    env.apb.write(16'h0208, addr[31:0]);
    env.apb.write(16'h020C, 32'(addr[47:32]));
    env.apb.write(16'h0214, 32'd1);
    apb_wait();
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].slverr) sb.fail("test", "maintenance register write answered PSLVERR");
    end
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    env.drain();
    env.readback();
  endtask
endclass
