// =============================================================================
// crw_tests.svh : Top-level directed, random and target tests
// =============================================================================

typedef class crw_tests_coh;
typedef class crw_tests_xdis;
typedef class crw_tests_release;
typedef class crw_tests_atomio;
typedef class crw_tests_mnt;
typedef class crw_tests_rules;
typedef class crw_tests_cover;
typedef class crw_tests_release2;
typedef class crw_tests_ports;
typedef class crw_tests_proterr;
typedef class crw_tests_stall;
typedef class crw_tests_share;
typedef class crw_tests_hold;

class crw_tests;
  crw_env        env;
  crw_tb_cfg     cfg;
  crw_scoreboard sb;
  crw_rng        rng;

  function new(crw_env env);
    this.env = env;
    cfg = env.cfg;
    sb = env.sb;
    rng = new(cfg.stream("test", 0));
  endfunction

  task run();
    sb.info($sformatf("test %s seed %0d", cfg.test, cfg.seed));
    case (cfg.test)
      "read_shared_miss_hit":                read_shared_miss_hit();
      "read_unique_writeback":               read_unique_writeback();
      "clean_unique_upgrade":                clean_unique_upgrade();
      "evict_clean_hit":                     evict_clean_hit();
      "dirty_victim_to_memory":              dirty_victim_to_memory();
      "victim_reread_before_b":              victim_reread_before_b();
      "mem_read_error_poison":               mem_read_error_poison();
      "retry_grant_general":                 retry_grant_general();
      "retry_grant_writeback":               retry_grant_writeback();
      "reset_walk_credits":                  reset_walk_credits();
      "io_apb_idle":                         io_apb_idle();
      "random_private":                      random_private();
      "perf_hit_latency":                    perf_hit_latency();
      "perf_hit_throughput":                 perf_hit_throughput();
      "perf_miss_stream":                    perf_miss_stream();
      "snoop_read_shared_owner":             snoop_read_shared_owner(1'b1);
      "snoop_read_shared_nocopy":            snoop_read_shared_owner(1'b0);
      "snoop_read_unique_forward":           snoop_read_unique_forward();
      "snoop_dirty_forward_latency":         snoop_dirty_forward_latency();
      "snoop_upgrade_retried":               snoop_upgrade_retried();
      "wb_cross_snpshared_nocopy":           wb_cross_snpshared_nocopy();
      "backinv_cross_writeback":             backinv_cross_writeback();
      "atomic_ops":                          atomic_ops();
      "atomic_dirty_owner":                  atomic_dirty_owner();
      "io_read_write":                       io_read_write();
      "apb_registers":                       apb_registers();
      "random_shared":                       random_shared();
      "error_injection":                     error_injection();
      "model_grant_before_retry":            model_grant_before_retry();
      "model_wb_cross_snpunique":            model_wb_cross_snpunique();
      "model_wb_cross_snpshared_nocopy":     model_wb_cross_snpshared_nocopy();
      "model_compack_before_next_snoop":     model_compack_before_next_snoop();
      "model_readunique_owner_with_sharers": model_readunique_owner_with_sharers();
      "model_pipe_compack_wait_in_cam":      model_pipe_compack_wait_in_cam();
      "compack_delay_other_line":            compack_delay_other_line();
      default: begin
        crw_tests_ras ras;
        crw_tests_coh coh;
        crw_tests_xdis xdis;
        crw_tests_release release_tests;
        crw_tests_atomio atomio;
        crw_tests_mnt mnt;
        crw_tests_rules rules;
        crw_tests_cover cover_tests;
        crw_tests_release2 release2;
        crw_tests_ports ports;
        crw_tests_proterr proterr;
        crw_tests_stall stall;
        crw_tests_share share;
        crw_tests_hold hold;
        bit found;
        coh = new(env);
        coh.run_named(cfg.test, found);
        if (!found) begin
          xdis = new(env);
          xdis.run_named(cfg.test, found);
        end
        if (!found) begin
          release_tests = new(env);
          release_tests.run_named(cfg.test, found);
        end
        if (!found && io_has_test(cfg.test)) begin
          io_run_test(cfg.test);
          found = 1'b1;
        end
        if (!found) begin
          ras = new(env, this);
          ras.run(cfg.test, found);
        end
        if (!found) begin
          atomio = new(env, this);
          atomio.run_named(cfg.test, found);
        end
        if (!found) begin
          mnt = new(env, this);
          mnt.run_named(cfg.test, found);
        end
        if (!found) begin
          rules = new(env, this);
          rules.run_named(cfg.test, found);
        end
        if (!found) begin
          cover_tests = new(env);
          cover_tests.run_named(cfg.test, found);
        end
        if (!found) begin
          release2 = new(env, this);
          release2.run_named(cfg.test, found);
        end
        if (!found) begin
          ports = new(env);
          ports.run_named(cfg.test, found);
        end
        if (!found) begin
          proterr = new(env, this);
          proterr.run_named(cfg.test, found);
        end
        if (!found) begin
          stall = new(env);
          stall.run_named(cfg.test, found);
        end
        if (!found) begin
          share = new(env);
          share.run_named(cfg.test, found);
        end
        if (!found) begin
          hold = new(env);
          hold.run_named(cfg.test, found);
        end
        if (!found) begin
          $display("TEST FAILED %s: no such test", cfg.test);
          $fatal(1, "unknown test");
        end
      end
    endcase
    env.finish();
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function longint unsigned mem_reads();
    longint unsigned total;
    total = 0;
    foreach (env.mems[slice]) total += env.mems[slice].reads_accepted;
    return total;
  endfunction

  function longint unsigned mem_writes();
    longint unsigned total;
    total = 0;
    foreach (env.mems[slice]) total += env.mems[slice].writes_accepted;
    return total;
  endfunction

  function void expect_eq(longint unsigned seen, longint unsigned expected, string what);
    if (seen != expected)
      sb.fail("test", $sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  // Issue and wait; a refused issue is a testbench error
  task issue(bit ok, string what);
    if (!ok) sb.fail("test", $sformatf("could not issue %s", what));
  endtask

  task wait_core(int unsigned core);
    do @(posedge env.vif.clk); while (!env.cores[core].idle());
  endtask

  function void check_done(int unsigned core, req_op_e op, moesi_e state, string what);
    crw_core_bfm::done_t done;
    if (env.cores[core].done_q.size() == 0) begin
      sb.fail("test", $sformatf("%s: core%0d recorded no completion", what, core));
      return;
    end
    done = env.cores[core].done_q.pop_front();
    if (done.op != op || done.state != state) begin
      sb.fail("test", $sformatf(
              "%s: core%0d completed %s in %s, expected %s in %s",
              what,
              core,
              done.op.name(),
              crw_state_name(
                  done.state
              ),
              op.name(),
              crw_state_name(
                  state
              )
              ));
    end
  endfunction

  // Private pools of fresh lines, optionally squeezed into a few LLC sets
  function void private_pools(int unsigned lines_each, int unsigned set_spread);
    int unsigned sets[$];
    for (int index = 0; index < set_spread; index++) sets.push_back(rng.below(2048));
    foreach (env.cores[core]) begin
      env.cores[core].pool.delete();
      for (int index = 0; index < lines_each; index++) begin
        if (set_spread == 0) env.cores[core].pool.push_back(env.fresh_line());
        else
          env.cores[core].pool.push_back(env.line_in_set(
                                         rng.below(MaxSlices), sets[rng.below(sets.size())]));
      end
    end
  endfunction

  function void shared_pool(int unsigned lines);
    line_addr_t pool[$];
    for (int index = 0; index < lines; index++) pool.push_back(env.fresh_line());
    foreach (env.cores[core]) env.cores[core].pool = pool;
  endfunction

  function void apb_check(int unsigned index, logic [31:0] expected, logic slverr, string what);
    crw_apb_master::xfer_t xfer;
    if (index >= env.apb.done_q.size()) begin
      sb.fail("test", $sformatf("%s: APB access %0d did not complete", what, index));
      return;
    end
    xfer = env.apb.done_q[index];
    if (xfer.slverr != slverr)
      sb.fail("test", $sformatf("%s: PSLVERR %0d, expected %0d", what, xfer.slverr, slverr));
    if (!xfer.write && xfer.data !== expected)
      sb.fail("test", $sformatf("%s: read %h, expected %h", what, xfer.data, expected));
    if (xfer.finished - xfer.started > 17) begin
      sb.fail("test", $sformatf("%s: access took %0d cycles", what, xfer.finished - xfer.started));
    end
  endfunction

  task apb_wait();
    int unsigned guard;
    guard = 0;
    while (!env.apb.idle() && guard < 200) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (!env.apb.idle()) sb.fail("test", "APB access never completed");
  endtask

  // ===========================================================================
  // Directed tests of the current build
  // ===========================================================================

  // Misses fill the LLC on memory fill (PART_CFG reset value AllocBoth), so a
  // second read of a dropped line must not reach memory
  task read_shared_miss_hit();
    line_addr_t lines[$];
    longint unsigned reads;
    env.start();
    env.cores[0].record = 1;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      lines.push_back(env.line_in_slice(slice));
      lines.push_back(env.line_in_slice(slice));
    end

    foreach (lines[index]) issue(env.cores[0].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) check_done(0, ReqReadShared, StE, "miss");
    expect_eq(mem_reads(), lines.size(), "memory reads after the misses");

    foreach (lines[index]) issue(env.cores[0].silent_drop(lines[index]), "silent drop");
    reads = mem_reads();
    foreach (lines[index]) issue(env.cores[0].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) check_done(0, ReqReadShared, StE, "hit");
    expect_eq(mem_reads(), reads, "memory reads for hits");

    foreach (lines[index]) begin
      if (index % 2 == 0) issue(env.cores[0].evict_clean(lines[index]) >= 0, "EvictClean");
      else issue(env.cores[0].silent_drop(lines[index]), "silent drop");
    end
    env.wait_idle();
    env.cores[0].done_q.delete();
    foreach (lines[index]) issue(env.cores[0].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    expect_eq(mem_reads(), reads, "memory reads after EvictClean");
    env.drain();
  endtask

  // WriteBack data of a line the LLC holds updates its way, so memory sees no write
  task read_unique_writeback();
    line_addr_t lines[MaxCores][$];
    env.start();
    for (int core = 1; core <= 4; core++) begin
      env.cores[core].record = 1;
      for (int index = 0; index < 4; index++)
      lines[core].push_back(env.line_in_slice((core * 4 + index) % MaxSlices));
      foreach (lines[core][index])
      issue(env.cores[core].read_unique(lines[core][index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    for (int core = 1; core <= 4; core++) begin
      foreach (lines[core][index]) check_done(core, ReqReadUnique, StM, "ReadUnique and store");
      foreach (lines[core][index])
      issue(env.cores[core].write_back(lines[core][index]) >= 0, "WriteBack");
    end
    env.wait_idle();
    for (int core = 1; core <= 4; core++) begin
      foreach (lines[core][index]) begin
        crw_core_bfm::done_t done;
        done = env.cores[core].done_q.pop_front();
        if (!done.by_dbid)
          sb.fail("test", $sformatf("WriteBack of line %h not answered with DBID", done.line));
      end
    end
    expect_eq(mem_writes(), 0, "memory writes for WriteBacks that hit the LLC");
    for (int core = 1; core <= 4; core++) begin
      foreach (lines[core][index])
      issue(env.cores[core+4].read_shared(lines[core][index]) >= 0, "ReadShared");
    end
    env.wait_idle();
    expect_eq(mem_reads(), 16, "memory reads");
    env.drain();
  endtask

  task clean_unique_upgrade();
    line_addr_t lines[$];
    env.start();
    env.cores[2].record = 1;
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));
    foreach (lines[index]) issue(env.cores[2].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    foreach (lines[index]) issue(env.cores[2].downgrade(lines[index]), "downgrade");
    foreach (lines[index]) issue(env.cores[2].clean_unique(lines[index], 1'b1) >= 0, "CleanUnique");
    env.wait_idle();
    foreach (lines[index]) check_done(2, ReqReadShared, StE, "ReadShared");
    foreach (lines[index]) check_done(2, ReqCleanUnique, StM, "CleanUnique and store");
    foreach (lines[index]) issue(env.cores[2].write_back(lines[index]) >= 0, "WriteBack");
    env.wait_idle();
    env.readback();
  endtask

  // EvictClean of a line that the LLC holds is answered with Comp
  task evict_clean_hit();
    line_addr_t lines[$];
    longint unsigned reads;
    env.start();
    env.cores[5].record = 1;
    for (int index = 0; index < 16; index++) lines.push_back(env.line_in_slice(index % MaxSlices));
    foreach (lines[index]) issue(env.cores[5].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[5].done_q.delete();
    foreach (lines[index]) issue(env.cores[5].evict_clean(lines[index]) >= 0, "EvictClean");
    env.wait_idle();
    foreach (lines[index]) begin
      crw_core_bfm::done_t done;
      done = env.cores[5].done_q.pop_front();
      if (done.by_dbid)
        sb.fail("test", $sformatf("EvictClean of line %h, held by the LLC, answered DBID", done.line
                ));
    end
    reads = mem_reads();
    foreach (lines[index]) issue(env.cores[5].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    expect_eq(mem_reads(), reads, "memory reads after EvictClean");
    env.drain();
  endtask

  // Twenty dirty lines through one 16-way set: the last four fills each evict
  // one dirty line, which must reach memory with its written value
  task dirty_victim_to_memory();
    line_addr_t lines[$];
    int unsigned written;
    env.start();
    for (int index = 0; index < 20; index++) lines.push_back(env.line_in_set(3, 77));
    foreach (lines[index]) begin
      int unsigned core;
      core = index % 4;
      issue(env.cores[core].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
      env.wait_idle();
      issue(env.cores[core].write_back(lines[index]) >= 0, "WriteBack");
      env.wait_idle();
    end
    expect_eq(mem_writes(), 4, "dirty victims written to memory");
    written = 0;
    foreach (lines[index]) begin
      if (env.mems[3].store.exists(lines[index])) begin
        written++;
        if (env.mems[3].store[lines[index]] !== env.ref_model.value_of(lines[index])) begin
          sb.fail("test", $sformatf(
                  "victim line %h reached memory with version %0d, expected %0d",
                  lines[index],
                  env.ref_model.version_seen(
                      lines[index], env.mems[3].store[lines[index]]
                  ),
                  env.ref_model.version_of(
                      lines[index]
                  )
                  ));
        end
      end
    end
    expect_eq(written, 4, "lines of the set held by memory");
    env.readback();
  endtask

  // Reads of evicted dirty lines while their writes wait for B: the memory
  // model fails any AR of a line whose write has no B yet
  task victim_reread_before_b();
    line_addr_t  lines  [$];
    int unsigned reread;
    env.start();
    reread = 0;
    for (int index = 0; index < 20; index++) lines.push_back(env.line_in_set(4, 301));
    foreach (lines[index]) begin
      int unsigned core;
      core = index % 4;
      issue(env.cores[core].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
      wait_core(core);
      issue(env.cores[core].write_back(lines[index]) >= 0, "WriteBack");
      wait_core(core);
      if (index < 16) continue;
      for (int victim = 0; victim < index; victim++) begin
        if (env.mems[4].writing.exists(lines[victim])) reread++;
        issue(env.cores[8].read_shared(lines[victim]) >= 0, "ReadShared");
        wait_core(8);
        void'(env.cores[8].silent_drop(lines[victim]));
      end
    end
    sb.info($sformatf("%0d reads of a line whose memory write waited for B", reread));
    if (reread == 0) sb.fail("test", "no line was read while its memory write was in flight");
    env.wait_idle();
    env.readback();
  endtask

  // SLVERR or DECERR on a read poisons both beats of the line, and the LLC
  // copy made from it; RUSER poison marks at least its own beat
  task mem_read_error_poison();
    line_addr_t lines[$];
    longint unsigned reads;
    env.start();
    env.cores[6].record = 1;
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));
    for (int index = 0; index < 4; index++) env.mems[index].force_error[lines[index]] = 1;
    for (int index = 4; index < 6; index++) env.mems[index].force_poison[lines[index]] = 1;
    foreach (lines[index]) issue(env.cores[6].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    for (int round = 0; round < 2; round++) begin
      // Lines of different slices may complete in any order, so each
      // completion is matched to its line
      for (int count = 0; count < 8; count++) begin
        crw_core_bfm::done_t done;
        int index;
        done  = env.cores[6].done_q.pop_front();
        index = -1;
        foreach (lines[candidate]) if (lines[candidate] == done.line) index = candidate;
        if (index < 0) begin
          sb.fail("test", $sformatf("completion of line %h, which was not read", done.line));
        end
        if (index >= 0 && index < 4 && done.poison != 2'b11) begin
          sb.fail("test", $sformatf(
                  "line %h after a read error delivered with poison %b, round %0d",
                  done.line,
                  done.poison,
                  round
                  ));
        end
        if (index >= 4 && index < 6 && done.poison == 2'b00) begin
          sb.fail("test", $sformatf(
                  "line %h with RUSER poison delivered unpoisoned, round %0d", done.line, round));
        end
        if (index >= 6 && done.poison != 2'b00) begin
          sb.fail("test", $sformatf("clean line %h delivered with poison %b", done.line, done.poison
                  ));
        end
      end
      if (round == 0) begin
        foreach (lines[index]) issue(env.cores[6].silent_drop(lines[index]), "silent drop");
        reads = mem_reads();
        foreach (lines[index]) issue(env.cores[6].read_shared(lines[index]) >= 0, "ReadShared");
        env.wait_idle();
        expect_eq(mem_reads(), reads, "memory reads for hits on poisoned lines");
      end
    end
    // a whole-line store clears the poison
    foreach (lines[index]) begin
      issue(env.cores[6].store(lines[index]), "store");
      issue(env.cores[6].write_back(lines[index]) >= 0, "WriteBack");
    end
    env.wait_idle();
    env.cores[6].done_q.delete();
    foreach (lines[index]) issue(env.cores[7].read_shared(lines[index]) >= 0, "ReadShared");
    env.wait_idle();
    env.drain();
  endtask

  // 64 misses to one slice against 32 general trackers, with slow memory
  task retry_grant_general();
    env.start();
    for (int core = 0; core < 8; core++) begin
      for (int index = 0; index < 8; index++)
      issue(env.cores[core].read_shared(env.line_in_slice(5)) >= 0, "ReadShared");
    end
    env.wait_idle();
    sb.info($sformatf(
            "general pool of slice 5: %0d Retry, %0d Grant, worst wait %0d grants",
            sb.retries_seen[5][PoolGen],
            sb.grants_seen[5][PoolGen],
            sb.worst_grant_wait
            ));
    if (sb.retries_seen[5][PoolGen] == 0)
      sb.fail("test", "no request was retried, so Retry and Grant were not exercised");
    expect_eq(sb.grants_seen[5][PoolGen], sb.retries_seen[5][PoolGen], "Grants against Retries");
    env.drain();
  endtask

  // 32 WriteBacks to one slice at once against 8 writeback trackers
  task retry_grant_writeback();
    line_addr_t lines[MaxCores][$];
    env.start();
    for (int core = 8; core < 16; core++) begin
      for (int index = 0; index < 4; index++) begin
        lines[core].push_back(env.line_in_slice(5));
        issue(env.cores[core].read_unique(lines[core][index], 1'b1) >= 0, "ReadUnique");
      end
    end
    env.wait_idle();
    for (int core = 8; core < 16; core++) begin
      foreach (lines[core][index])
      issue(env.cores[core].write_back(lines[core][index]) >= 0, "WriteBack");
    end
    env.wait_idle();
    sb.info($sformatf(
            "writeback pool of slice 5: %0d Retry, %0d Grant, worst wait %0d grants",
            sb.retries_seen[5][PoolWb],
            sb.grants_seen[5][PoolWb],
            sb.worst_grant_wait
            ));
    if (sb.retries_seen[5][PoolWb] == 0)
      sb.fail("test", "no WriteBack was retried, so the writeback pool was not exercised");
    expect_eq(sb.grants_seen[5][PoolWb], sb.retries_seen[5][PoolWb], "Grants against Retries");
    env.readback();
  endtask

  // Credits come after the walk of max(LlcSets, SfSets) sets; the current
  // build walks only the tags, so the window starts at LlcSets
  task reset_walk_credits();
    for (int round = 0; round < 2; round++) begin
      longint first;
      env.start();
      first = env.cores[0].first_credit - longint'(env.release_cycle);
      foreach (env.cores[core]) begin
        longint delay;
        delay = env.cores[core].first_credit - longint'(env.release_cycle);
        if (delay < CrwCfgFull.LlcSets || delay > CrwCfgFull.SfSets + 64 + 4) begin
          sb.fail("test", $sformatf(
                  "core%0d got its first credit %0d cycles after reset release", core, delay));
        end
      end
      env.wait_cycles(64);
      foreach (env.cores[core]) begin
        expect_eq(env.cores[core].req_credits, CrwCfgFull.XbarReqDepth, $sformatf(
                  "core%0d REQ credits", core));
        expect_eq(env.cores[core].rsp_credits, CrwCfgFull.XbarRspDepth, $sformatf(
                  "core%0d RSP credits", core));
        expect_eq(env.cores[core].dat_credits, CrwCfgFull.XbarDatDepth, $sformatf(
                  "core%0d DAT credits", core));
      end
      sb.info($sformatf("round %0d: first credit %0d cycles after reset release", round, first));
      for (int slice = 0; slice < MaxSlices; slice++)
      issue(env.cores[slice].read_shared(env.line_in_slice(slice)) >= 0, "ReadShared");
      env.wait_idle();
    end
    env.drain();
  endtask

  // I/O requests answered with errors by the slices, registers as specified
  task io_apb_idle();
    beat_t data[$];
    beat_be_t strb[$];
    env.start();
    data.push_back('1);
    data.push_back('0);
    strb.push_back('1);
    strb.push_back('1);
    env.ios[0].read(6'd1, 48'h1000, 2, 1'b0);
    env.ios[1].write(6'd2, 48'h2000, data, strb);
    env.apb.read(16'h0000);
    env.apb.write(16'h0100, 32'h0001_00FF);
    env.apb.read(16'h0100);
    for (int cycle = 0; cycle < 400; cycle++) begin
      @(posedge env.vif.clk);
      if (env.vif.irq) sb.fail("test", "irq_o asserted");
    end
    // The self-test home has no I/O path
`ifndef CRW_TB_SELFTEST
    io_wait();
    expect_eq(env.ios[0].slverr_beats, 0, "io0 SLVERR beats of a two-beat read");
    expect_eq(env.ios[1].b_seen, 1, "io1 B responses");
    apb_check(0, 32'h484E_0100, 1'b0, "HN_ID");
    apb_check(1, 32'h0, 1'b0, "PART_CFG[0] write");
    apb_check(2, 32'h0001_00FF, 1'b0, "PART_CFG[0] read-back");
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].finished - env.apb.done_q[index].started > 16) begin
        sb.fail("test", $sformatf(
                "APB access %0d completed %0d cycles after its setup phase, limit 16",
                index,
                env.apb.done_q[index].finished - env.apb.done_q[index].started
                ));
      end
    end
`else
    // the behavioural home has no register block and answers PSLVERR
    for (int index = 0; index < 3; index++) apb_check(index, 32'h0, 1'b1, "APB access");
    foreach (env.ios[port]) env.ios[port].reset();
`endif
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  // Each core keeps to its own lines, because the current build keeps no
  // coherence between cores
  task random_private();
    longint unsigned reset_at[$];
    longint unsigned stop;
    env.start();
    private_pools(cfg.lines_per_core, cfg.set_spread);
    for (int index = 0; index < cfg.resets; index++)
      reset_at.push_back(env.sb.cycle + rng.between(2000, cfg.cycles));
    reset_at.sort();
    stop = sb.cycle + cfg.cycles;
    env.traffic(1);
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      if (reset_at.size() > 0 && sb.cycle >= reset_at[0]) begin
        void'(reset_at.pop_front());
        sb.info("reset under traffic");
        env.pulse_reset(rng.between(2, 12));
        env.wait_ready();
        env.traffic(1);
      end
    end
    env.drain();
    env.readback();
    if ($test$plusargs("ram_flip_every") && ram_flips() == 0)
      sb.fail("test", "no bit flip was injected");
  endtask

  // Shared lines, optionally squeezed into a few filter sets of one slice
  // and started from a random spread of states
  task random_shared();
    longint unsigned reset_at[$];
    longint unsigned stop;
    line_addr_t pool[$];
    env.start();
    if (cfg.sf_spread == 0) begin
      shared_pool(cfg.lines_per_core);
    end else begin
      int unsigned sets  [$];
      int unsigned slice;
      slice = rng.below(MaxSlices);
      for (int index = 0; index < cfg.sf_spread; index++) sets.push_back(rng.below(4096));
      for (int index = 0; index < cfg.lines_per_core; index++)
      pool.push_back(env.line_in_sf_set(slice, sets[index%sets.size()]));
      foreach (env.cores[core]) env.cores[core].pool = pool;
    end
    pool = env.cores[0].pool;
    if (cfg.init_random) random_start(pool);
    for (int index = 0; index < cfg.resets; index++)
      reset_at.push_back(env.sb.cycle + rng.between(2000, cfg.cycles));
    reset_at.sort();
    stop = sb.cycle + cfg.cycles;
    env.traffic(1);
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      if (reset_at.size() > 0 && sb.cycle >= reset_at[0]) begin
        void'(reset_at.pop_front());
        sb.info("reset under traffic");
        env.traffic(0);
        env.pulse_reset(rng.between(2, 12));
        env.wait_ready();
        if (cfg.init_random) random_start(pool);
        env.traffic(1);
      end
    end
    env.traffic(0);
    env.wait_idle();
    env.sweep_unique(pool);
    env.drain();
    env.readback();
  endtask

  // Random states before traffic: dirty and clean lines in one core, shared
  // lines, dirty LLC lines, O owners and stale filter bits from silent drops
  task random_start(line_addr_t lines[$]);
    int unsigned plan [$];
    int unsigned owner[$];
    sb.info($sformatf("random start state of %0d lines", lines.size()));
    foreach (lines[index]) begin
      plan.push_back(rng.below(7));
      owner.push_back(rng.below(MaxCores));
    end
    for (int step = 0; step < 3; step++) begin
      foreach (lines[index]) begin
        int unsigned core;
        int unsigned other;
        line_addr_t  line;
        line  = lines[index];
        core  = owner[index];
        other = (core + 1 + index % (MaxCores - 1)) % MaxCores;
        while (env.cores[core].busy >= 8 || env.cores[other].busy >= 8) @(posedge env.vif.clk);
        case (plan[index])
          1: if (step == 0) void'(env.cores[core].read_unique(line, 1'b1));
          2: begin
            if (step == 0) void'(env.cores[core].read_unique(line, 1'b1));
            if (step == 1) void'(env.cores[core].write_back(line));
          end
          3: begin
            if (step == 0) void'(env.cores[core].read_shared(line));
            if (step == 1) void'(env.cores[other].read_shared(line));
            if (step == 2) void'(env.cores[(other+1)%MaxCores].read_shared(line));
          end
          4: begin
            if (step == 0) void'(env.cores[core].read_shared(line));
            if (step == 1) void'(env.cores[core].evict_clean(line));
          end
          5: begin
            if (step == 0) void'(env.cores[core].read_unique(line, 1'b1));
            if (step == 1) void'(env.cores[other].read_shared(line));
          end
          6: begin
            if (step == 0) void'(env.cores[core].read_shared(line));
            if (step == 1) begin
              if (rng.percent(50)) void'(env.cores[core].downgrade(line));
              else void'(env.cores[core].silent_drop(line));
            end
          end
          default: ;
        endcase
      end
      env.wait_idle();
    end
  endtask

  // ===========================================================================
  // Targets
  // ===========================================================================

  // Random private traffic with the RAM injectors at the plusarg rate. The
  // runner compares the throughput with the same run without flips, and the
  // error counters must account for every injected flip.
  task error_injection();
    longint unsigned start_lines;
    longint unsigned logged;
    real rate;
    env.start();
    private_pools(cfg.lines_per_core, 0);
    start_lines = sb.lines_total();
    env.traffic(1);
    env.wait_cycles(cfg.cycles);
    rate = real'(sb.lines_total() - start_lines) / real'(cfg.cycles);
    sb.info($sformatf(
            "MEASURE throughput=%0.4f lines per cycle over %0d cycles of random traffic",
            rate,
            cfg.cycles
            ));
    env.drain();
    env.readback();
    if (!$test$plusargs("ram_flip_every")) return;
    if (ram_flips() == 0) sb.fail("test", "no bit flip was injected");
    for (int slice = 0; slice < MaxSlices; slice++) begin
      for (int source = 0; source < NumErrSrc; source++)
      env.apb.read(16'h1020 + 16'(slice * 'h100) + 16'(source * 4));
    end
    apb_wait();
    logged = 0;
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].slverr)
        sb.fail("test", $sformatf(
                "ERR_COUNT read at %h answered PSLVERR", env.apb.done_q[index].addr));
      logged += env.apb.done_q[index].data[15:0] + env.apb.done_q[index].data[31:16];
    end
    sb.info($sformatf(
            "MEASURE errors_logged=%0d flips_in_logged_arrays=%0d flips_injected=%0d",
            logged,
            logged_array_flips(),
            ram_flips()
            ));
    if (logged != logged_array_flips()) begin
      sb.fail("target", $sformatf(
              "%0d errors counted for %0d flips in the data, tag and filter arrays",
              logged,
              logged_array_flips()
              ));
    end
  endtask

  // Line-buffer errors are corrected but not logged, so only flips in the
  // data, tag and filter arrays must show in the counters
  function int unsigned logged_array_flips();
    string logged_kinds[$];
    int unsigned total;
    int unsigned by_array[string];
    logged_kinds = '{"u_dat.u_arr.g_bank", "u_tag.", "u_sf."};
    total = 0;
    crw_ram_fault_pkg::flips_by_array(by_array);
    foreach (by_array[kind]) begin
      bit counted;
      counted = 0;
      foreach (logged_kinds[pick]) begin
        for (int index = 0; index + logged_kinds[pick].len() <= kind.len(); index++) begin
          if (!counted && kind.substr(
                  index, index + logged_kinds[pick].len() - 1
              ) == logged_kinds[pick]) begin
            total += by_array[kind];
            counted = 1;
          end
        end
      end
    end
    return total;
  endfunction

  // Lines are filled by a first read (allocation on memory fill), then
  // released by EvictClean so that no core is recorded as a holder
  task preload(int unsigned core, line_addr_t lines[$]);
    foreach (lines[index]) begin
      while (env.cores[core].busy >= 8) @(posedge env.vif.clk);
      issue(env.cores[core].read_shared(lines[index]) >= 0, "ReadShared");
    end
    wait_core(core);
    foreach (lines[index]) issue(env.cores[core].evict_clean(lines[index]) >= 0, "EvictClean");
    wait_core(core);
  endtask

  // Every core reads its whole pool, eight at a time, then releases it
  task preload_all();
    int unsigned next[MaxCores];
    bit pending;
    foreach (next[core]) next[core] = 0;
    do begin
      @(posedge env.vif.clk);
      pending = 0;
      foreach (env.cores[core]) begin
        while (next[core] < env.cores[core].pool.size() && env.cores[core].busy < 8) begin
          issue(env.cores[core].read_shared(env.cores[core].pool[next[core]]) >= 0, "ReadShared");
          next[core]++;
        end
        if (next[core] < env.cores[core].pool.size()) pending = 1;
      end
    end while (pending);
    env.wait_idle();
    foreach (env.cores[core]) begin
      foreach (env.cores[core].pool[index]) begin
        while (env.cores[core].busy >= 8) @(posedge env.vif.clk);
        issue(env.cores[core].evict_clean(env.cores[core].pool[index]) >= 0, "EvictClean");
      end
    end
    env.wait_idle();
  endtask

  task perf_hit_latency();
    line_addr_t lines[$];
    longint unsigned worst;
    longint unsigned total;
    longint unsigned reads;
    env.start();
    for (int index = 0; index < 32; index++) lines.push_back(env.line_in_slice(index % MaxSlices));
    sb.info(
        "preload: ReadShared miss fills the LLC (PART_CFG AllocBoth), then EvictClean releases the line");
    preload(0, lines);
    env.wait_idle();
    reads = mem_reads();
    env.cores[0].record = 1;
    env.cores[0].done_q.delete();
    worst = 0;
    total = 0;
    foreach (lines[index]) begin
      crw_core_bfm::done_t done;
      env.wait_cycles(40 + index % 2);
      if (index % 2 == 0) issue(env.cores[0].read_shared(lines[index]) >= 0, "ReadShared");
      else issue(env.cores[0].read_unique(lines[index], 1'b0) >= 0, "ReadUnique");
      wait_core(0);
      done = env.cores[0].done_q.pop_front();
      if (done.latency > worst) worst = done.latency;
      total += done.latency;
      issue(env.cores[0].evict_clean(lines[index]) >= 0, "EvictClean");
      wait_core(0);
      void'(env.cores[0].done_q.pop_front());
    end
    expect_eq(mem_reads(), reads, "memory reads during the hit measurement");
    sb.info($sformatf(
            "MEASURE hit_latency_max=%0d hit_latency_mean=%0.2f cycles over %0d hits (target at most 18)",
            worst,
            real'(total) / lines.size(),
            lines.size()
            ));
    if (worst > 18)
      sb.fail("target", $sformatf("read hit latency %0d cycles, target at most 18", worst));
    env.drain();
  endtask

  task perf_hit_throughput();
    longint unsigned start_lines;
    longint unsigned start_reads;
    longint unsigned window;
    real rate;
    window = 4000;
    env.start();
    private_pools(64, 0);
    sb.info(
        "preload: each core reads its 64 lines once (the misses fill the LLC, PART_CFG AllocBoth), then EvictClean");
    preload_all();
    foreach (env.cores[core]) begin
      env.cores[core].stream_reads = 1;
      env.cores[core].stream_depth = 8;
      env.cores[core].auto_drop = 1;
    end
    env.traffic(1);
    env.wait_cycles(500);
    start_lines = sb.lines_total();
    start_reads = mem_reads();
    env.wait_cycles(window);
    rate = real'(sb.lines_total() - start_lines) / real'(window);
    expect_eq(mem_reads(), start_reads, "memory reads during the hit stream");
    sb.info($sformatf(
            "MEASURE hit_throughput=%0.3f lines per cycle over %0d cycles, 16 cores x 8 hits, core DAT buffers of %0d beats (target at least 3.6)",
            rate,
            window,
            cfg.dat_depth
            ));
    if (rate < 3.6)
      sb.fail("target", $sformatf("hit throughput %0.3f lines per cycle, target at least 3.6", rate
              ));
    env.traffic(0);
    env.wait_idle();
    foreach (env.cores[core]) env.cores[core].stream_reads = 0;
    env.drain();
  endtask

  task perf_miss_stream();
    longint unsigned start_lines;
    longint unsigned window;
    real rate;
    real open_mean;
    window = 3000;
    env.start();
    for (int core = 0; core < cfg.stream_cores; core++) begin
      for (int index = 0; index < 600; index++)
      env.cores[core].pool.push_back(env.line_in_slice(2));
      env.cores[core].stream_fresh = 1;
      env.cores[core].stream_depth = cfg.stream_depth;
      env.cores[core].auto_drop = 1;
    end
    env.traffic(1);
    env.wait_cycles(400);
    start_lines = sb.lines_from_slice[2];
    env.mems[2].open_sum = 0;
    env.mems[2].open_cycles = 0;
    env.mems[2].max_reads_open = 0;
    env.wait_cycles(window);
    rate = real'(sb.lines_from_slice[2] - start_lines) / real'(window);
    open_mean = real'(env.mems[2].open_sum) / real'(env.mems[2].open_cycles);
    sb.info($sformatf(
            "MEASURE miss_stream=%0.3f lines per cycle (%0.2f cycles per request), %0d cores x %0d misses, reads in flight mean %0.1f max %0d (target one request every 2 cycles)",
            rate,
            1.0 / rate,
            cfg.stream_cores,
            cfg.stream_depth,
            open_mean,
            env.mems[2].max_reads_open
            ));
    if (rate < 0.5)
      sb.fail("target", $sformatf("miss streaming %0.3f lines per cycle, target at least 0.5", rate
              ));
    if (env.mems[2].max_reads_open < 24)
      sb.fail("target", $sformatf("only %0d reads in flight", env.mems[2].max_reads_open));
    env.traffic(0);
    env.wait_idle();
    foreach (env.cores[core]) env.cores[core].stream_fresh = 0;
    env.drain();
  endtask

  // ===========================================================================
  // Protocol model cases (dv/tests/cases/model_*.txt)
  // ===========================================================================

  // Fill the general pool of one slice with slow misses from cores 2 to 7
  task fill_general_pool(int unsigned slice, int unsigned count);
    int unsigned fill;
    fill = 0;
    for (int core = 2; core < 8; core++) begin
      for (int index = 0; index < 6 && fill < count; index++, fill++) begin
        issue(env.cores[core].read_shared(env.line_in_slice(slice)) >= 0, "ReadShared");
      end
    end
    env.wait_cycles(60);
  endtask

  task wait_ack_pending(int unsigned core);
    int unsigned guard;
    guard = 0;
    while (env.cores[core].ack_q.size() == 0 && guard < 5000) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (env.cores[core].ack_q.size() == 0)
      sb.fail("test", $sformatf("core%0d never got its CompData", core));
  endtask

  task model_grant_before_retry();
    env.start();
    fill_general_pool(6, CrwCfgFull.TrkGen);
    issue(env.cores[0].read_shared(env.line_in_slice(6)) >= 0, "ReadShared");
    env.wait_idle();
    if (env.cores[0].retries == 0) sb.fail("test", "core 0's ReadShared was not retried");
    env.drain();
  endtask

  task model_wb_cross_snpunique();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(3);
    issue(env.cores[0].read_shared(line) >= 0, "ReadShared");
    wait_core(0);
    issue(env.cores[0].store(line), "store");
    issue(env.cores[2].read_unique(line, 1'b1) >= 0, "ReadUnique");
    env.wait_cycles(1);
    issue(env.cores[0].write_back(line) >= 0, "WriteBack");
    env.wait_idle();
    if (env.cores[0].crossings == 0) sb.fail("test", "the SnpUnique did not cross the WriteBack");
    if (env.cores[2].state_of(line) != StM) sb.fail("test", "core 2 does not hold the line in M");
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // Partition 2 allocates neither on fill nor on eviction
  task model_wb_cross_snpshared_nocopy();
    line_addr_t line;
    env.start();
    env.apb.write(16'h0108, 32'h0000_FFFF);
    apb_wait();
    env.wait_cycles(20);
    env.cores[1].part = 3'd2;
    line = env.line_in_slice(5);
    issue(env.cores[0].read_shared(line) >= 0, "ReadShared");
    wait_core(0);
    issue(env.cores[0].store(line), "store");
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    env.wait_cycles(1);
    issue(env.cores[0].write_back(line) >= 0, "WriteBack");
    env.wait_idle();
    if (env.cores[0].crossings == 0) sb.fail("test", "the SnpShared did not cross the WriteBack");
    issue(env.cores[1].silent_drop(line), "silent drop");
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  task model_compack_before_next_snoop();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(1);
    env.cores[1].ack_extra = 40;
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    wait_ack_pending(1);
    issue(env.cores[0].read_unique(line, 1'b0) >= 0, "ReadUnique");
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    if (env.cores[1].snoops_seen == 0) sb.fail("test", "core 1 was never snooped");
    env.drain();
    env.readback();
  endtask

  // Core 0 and core 2 use partition 2, which allocates neither on fill nor
  // on eviction, so the ReadShared forward goes without a copy
  task model_readunique_owner_with_sharers();
    line_addr_t line;
    env.start();
    env.apb.write(16'h0108, 32'h0000_FFFF);
    apb_wait();
    env.wait_cycles(20);
    env.cores[0].part = 3'd2;
    env.cores[2].part = 3'd2;
    line = env.line_in_slice(7);
    issue(env.cores[1].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(1);
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    wait_core(2);
    if (env.cores[1].state_of(line) != StO)
      sb.fail("test", "core 1 is not in O after the forward without a copy");
    env.cores[2].snoop_extra = 200;
    env.cores[0].record = 1;
    issue(env.cores[0].read_unique(line, 1'b0) >= 0, "ReadUnique");
    env.wait_idle();
    env.cores[2].snoop_extra = 0;
    check_done(0, ReqReadUnique, StE, "ReadUnique with a dirty owner and a sharer");
    if (env.cores[1].forwards > 1) sb.fail("test", "core 1 forwarded to the ReadUnique");
    env.drain();
    env.readback();
  endtask

  task model_pipe_compack_wait_in_cam();
    line_addr_t line;
    env.start();
    line = env.line_in_slice(0);
    env.cores[1].ack_extra = 100;
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    wait_ack_pending(1);
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    env.wait_idle();
    env.cores[1].ack_extra = 0;
    if (env.cores[2].last_fill_cycle <= env.cores[1].last_ack_sent) begin
      sb.fail("test", $sformatf(
              "core 2 got the line in cycle %0d, before core 1's CompAck in cycle %0d",
              env.cores[2].last_fill_cycle,
              env.cores[1].last_ack_sent
              ));
    end
    env.drain();
    env.readback();
  endtask

  // Core 0 holds the CompAck of a ReadUnique while it reads another line of
  // the same slice, in the same LLC and filter set on odd rounds. That read
  // must be served while the CompAck is held, and core 1's read of the first
  // line must wait for the CompAck (rule 2).
  task compack_delay_other_line();
    env.start();
    for (int round = 0; round < 8; round++) begin
      line_addr_t      first;
      line_addr_t      second;
      int              first_txn;
      int              second_txn;
      int unsigned     set;
      longint unsigned ack_at;
      set = rng.below(4096);
      first = env.line_in_sf_set(round, set);
      second = round[0] ? env.line_in_sf_set(round, set) : env.line_in_slice(round);
      env.cores[0].ack_extra = 600;
      first_txn = env.cores[0].read_unique(first, 1'b1);
      issue(first_txn >= 0, "ReadUnique");
      wait_ack_pending(0);
      env.cores[0].ack_extra = 0;
      ack_at = env.cores[0].txns[first_txn].ack_cycle;

      second_txn = round[1] ? env.cores[0].read_unique(second, 1'b1) :
          env.cores[0].read_shared(second);
      issue(second_txn >= 0, "read of the second line");
      issue(env.cores[1].read_shared(first) >= 0, "ReadShared");
      while (sb.cycle + 1 < ack_at &&
             env.cores[0].txns[second_txn].phase inside {crw_core_bfm::TxQueued,
                                                         crw_core_bfm::TxSent,
                                                         crw_core_bfm::TxRetried})
      @(posedge env.vif.clk);
      if (env.cores[0].txns[second_txn].phase inside {crw_core_bfm::TxQueued, crw_core_bfm::TxSent,
                                                      crw_core_bfm::TxRetried}) begin
        sb.fail(
            "test", $sformatf(
            "round %0d: the read of line %h waited for the CompAck of line %h", round, second, first
            ));
      end
      wait_core(1);
      if (env.cores[1].last_fill_cycle <= ack_at) begin
        sb.fail("test", $sformatf(
                "round %0d: core 1 got line %h in cycle %0d, before core 0's CompAck was due in cycle %0d",
                round,
                first,
                env.cores[1].last_fill_cycle,
                ack_at
                ));
      end
      env.wait_idle();
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Flows of units not built yet
  // ===========================================================================

  // Partition 1 allocates on private eviction only, so SnpShared goes
  // without a copy (RS4)
  task set_part_evict_only(int unsigned part);
    env.apb.write(16'h0100 + 16'(4 * part), 32'h0002_FFFF);
    apb_wait();
    env.wait_cycles(20);
  endtask

  // RS3 or RS4: core 0 holds M, core 1 reads, then core 2 reads. Without a
  // copy core 1's read leaves core 0 recorded as the owner of its O line, so
  // core 2's read is forwarded by core 0 as well.
  task snoop_read_shared_owner(bit copy);
    line_addr_t line;
    env.start();
    if (!copy) begin
      set_part_evict_only(1);
      env.cores[1].part = 3'd1;
    end
    env.cores[1].record = 1;
    for (int index = 0; index < 8; index++) begin
      line = env.line_in_slice(index);
      issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(0);
      issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
      wait_core(1);
      check_done(1, ReqReadShared, StS, "ReadShared of an M line");
      if (env.cores[0].state_of(line) != (copy ? StS : StO)) begin
        sb.fail("test", $sformatf(
                "owner left in %s after SnpShared copy=%0d",
                crw_state_name(
                    env.cores[0].state_of(line)
                ),
                copy
                ));
      end
      issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
      wait_core(2);
    end
    if (env.cores[0].forwards != (copy ? 8 : 16))
      sb.fail("test", $sformatf(
              "owner forwarded %0d times, expected %0d", env.cores[0].forwards, copy ? 8 : 16));
    env.drain();
    env.readback();
  endtask

  // RU2: core 0 holds M, core 1 ReadUnique gets M forwarded
  task snoop_read_unique_forward();
    line_addr_t line;
    env.start();
    env.cores[1].record = 1;
    for (int index = 0; index < 8; index++) begin
      line = env.line_in_slice(index);
      issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(0);
      issue(env.cores[1].read_unique(line, 1'b0) >= 0, "ReadUnique");
      wait_core(1);
      check_done(1, ReqReadUnique, StM, "ReadUnique of an M line");
      if (env.cores[0].state_of(line) != StI)
        sb.fail("test", "owner kept the line after SnpUnique");
    end
    env.drain();
    env.readback();
  endtask

  // Forward latency less the owner's own hold of the snoop
  task snoop_dirty_forward_latency();
    longint unsigned worst;
    env.start();
    env.cores[1].record = 1;
    worst = 0;
    for (int index = 0; index < 16; index++) begin
      line_addr_t line;
      crw_core_bfm::done_t done;
      longint unsigned net;
      line = env.line_in_slice(index % MaxSlices);
      issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(0);
      env.wait_cycles(40);
      issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
      wait_core(1);
      done = env.cores[1].done_q.pop_front();
      if (done.data_src != node_id_t'(0))
        sb.fail("test", $sformatf("line %h not forwarded by its owner", line));
      net = done.latency - env.cores[0].last_fwd_hold;
      if (net > worst) worst = net;
    end
    sb.info($sformatf(
            "MEASURE dirty_forward_latency_max=%0d cycles, owner delay excluded (target at most 30)",
            worst
            ));
    if (worst > 30)
      sb.fail("target", $sformatf("dirty forward latency %0d cycles, target at most 30", worst));
    env.drain();
  endtask

  // Corner case: a snoop reaches a core whose upgrade was retried. The pool
  // is held full by slow misses, core 0 takes the last entry, core 1 is
  // retried, and core 0's CleanUnique invalidates core 1 (CU2). Core 1's
  // resent CleanUnique must then be served as ReadUnique with data (CU3).
  task snoop_upgrade_retried();
    line_addr_t  line;
    int unsigned fill;
    env.start();
    line = env.line_in_slice(4);
    issue(env.cores[0].read_shared(line) >= 0, "ReadShared");
    wait_core(0);
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    wait_core(1);
    fill = 0;
    for (int core = 2; core < 8; core++) begin
      for (int index = 0; index < 6 && fill < CrwCfgFull.TrkGen - 1; index++, fill++) begin
        issue(env.cores[core].read_shared(env.line_in_slice(4)) >= 0, "ReadShared");
      end
    end
    env.wait_cycles(60);
    env.cores[1].record = 1;
    issue(env.cores[0].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    env.wait_cycles(3);
    issue(env.cores[1].clean_unique(line, 1'b1) >= 0, "CleanUnique");
    env.wait_idle();
    if (env.cores[1].retries == 0) sb.fail("test", "core 1's CleanUnique was not retried");
    check_done(1, ReqCleanUnique, StM, "retried CleanUnique");
    env.drain();
    env.readback();
  endtask

  // HN-R6: a SnpShared without a copy crossing a WriteBack leaves the core
  // owning the dirty data, so its WriteData is real
  task wb_cross_snpshared_nocopy();
    env.start();
    set_part_evict_only(1);
    env.cores[1].part = 3'd1;
    for (int index = 0; index < 8; index++) begin
      line_addr_t line;
      line = env.line_in_slice(index);
      issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(0);
      issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
      env.wait_cycles(1);
      issue(env.cores[0].write_back(line) >= 0, "WriteBack");
      env.wait_idle();
    end
    if (env.cores[0].crossings == 0) sb.fail("test", "no snoop crossed a WriteBack");
    env.drain();
    env.readback();
  endtask

  // Corner case: back-invalidation crossing a WriteBack. Sixteen M lines of
  // core 0 fill one filter set, one at a time so that the first line takes
  // way 0, which is the victim of the tie. Core 1's read of a seventeenth line
  // then evicts it while core 0 writes all sixteen back, the first line last,
  // so its WriteBack still waits for DBID when the back-invalidation arrives.
  task backinv_cross_writeback();
    line_addr_t  lines  [$];
    int unsigned sf_set;
    env.start();
    sf_set = rng.below(4096);
    for (int index = 0; index < 17; index++) begin
      line_addr_t line;
      do
      line = {line_addr_t'(rng.next64() [17:0]), 12'(sf_set)};
      while (env.used_lines.exists(
          line
      ) || crw_slice_of(
          line
      ) != 6);
      env.used_lines[line] = 1;
      lines.push_back(line);
    end
    for (int index = 0; index < 16; index++) begin
      issue(env.cores[0].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
      wait_core(0);
    end
    env.wait_idle();
    issue(env.cores[1].read_shared(lines[16]) >= 0, "ReadShared");
    for (int index = 15; index >= 0; index--)
      issue(env.cores[0].write_back(lines[index]) >= 0, "WriteBack");
    env.wait_idle();
    if (env.cores[0].snoops_seen == 0) sb.fail("test", "no back-invalidation reached core 0");
    if (env.cores[0].crossings == 0) sb.fail("test", "the back-invalidation crossed no WriteBack");
    env.drain();
    env.readback();
  endtask

  task atomic_ops();
    atom_op_e ops[$];
    int unsigned count;
    env.start();
    ops = '{
        AtomAdd,
        AtomAnd,
        AtomOr,
        AtomXor,
        AtomSwap,
        AtomCas,
        AtomSmin,
        AtomSmax,
        AtomUmin,
        AtomUmax
    };
    count = 0;
    foreach (ops[index]) begin
      for (int width = 0; width < 2; width++) begin
        line_addr_t line;
        addr_t addr;
        logic [63:0] compare;
        line = env.line_in_slice(count % MaxSlices);
        addr = crw_line_addr(line) | addr_t'((rng.below(64) & (width ? 56 : 60)));
        compare = (rng.percent(50)) ? (env.ref_model.value_of(line) >> (addr[5:0] * 8)) :
            rng.next64();
        issue(env.cores[3].atomic(addr, ops[index], width[0], rng.next64(), compare) >= 0,
              "Atomic");
        wait_core(3);
        count++;
      end
    end
    // misaligned: Comp with RespErr and no effect
    issue(env.cores[3].atomic(crw_line_addr(env.line_in_slice(1)) | 48'h3, AtomAdd, 1'b0, 64'h1, '0
          ) >= 0, "Atomic");
    wait_core(3);
    env.drain();
    env.readback();
  endtask

  task atomic_dirty_owner();
    env.start();
    for (int index = 0; index < 8; index++) begin
      line_addr_t line;
      line = env.line_in_slice(index);
      issue(env.cores[0].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core(0);
      issue(env.cores[1].atomic(crw_line_addr(line) | 48'h8, AtomAdd, 1'b1, 64'h5, '0) >= 0,
            "Atomic");
      wait_core(1);
      if (env.cores[0].state_of(line) != StI)
        sb.fail("test", "dirty owner kept the line after an atomic");
    end
    env.drain();
    env.readback();
  endtask

  task io_read_write();
    line_addr_t lines[$];
    beat_t data[$];
    beat_be_t strb[$];
    env.start();
    for (int index = 0; index < 8; index++) lines.push_back(env.line_in_slice(index));
    // full-line writes, then reads
    foreach (lines[index]) begin
      data.delete();
      strb.delete();
      data.push_back(rng.line_value() [255:0]);
      data.push_back(rng.line_value() [255:0]);
      strb.push_back('1);
      strb.push_back('1);
      env.ios[index%2].write(6'(index), crw_line_addr(lines[index]), data, strb);
    end
    env.wait_idle();
    foreach (lines[index]) env.ios[index%2].read(6'(index), crw_line_addr(lines[index]), 2, 1'b1);
    env.wait_idle();
    // partial writes to lines a core holds dirty, then reads
    foreach (lines[index]) begin
      issue(env.cores[index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    foreach (lines[index]) env.ios[0].read(6'(index), crw_line_addr(lines[index]), 2, 1'b1);
    env.wait_idle();
    foreach (lines[index]) begin
      data.delete();
      strb.delete();
      data.push_back(rng.line_value() [255:0]);
      strb.push_back(32'h0F0F_00FF);
      env.ios[1].write(6'd3, crw_line_addr(lines[index]) + 48'h20, data, strb);
    end
    env.wait_idle();
    foreach (lines[index]) env.ios[0].read(6'(index), crw_line_addr(lines[index]), 2, 1'b1);
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  task apb_registers();
    cfg.check_apb_reset = 1;
    env.start();
    env.apb.read(16'h0000);
    env.apb.read(16'h0004);
    env.apb.read(16'h0014);
    env.apb.read(16'h0100);
    env.apb.read(16'h011C);
    env.apb.read(16'h0144);
    env.apb.read(16'h0218);
    env.apb.read(16'h0002);
    env.apb.read(16'h0008);
    env.apb.write(16'h010C, 32'h0001_00FF);
    env.apb.read(16'h010C);
    env.apb.write(16'h0120, 32'hFFFF_FFFF);
    env.apb.read(16'h0120);
    apb_wait();
    apb_check(0, 32'h484E_0100, 1'b0, "HN_ID");
    apb_check(1, 32'h4CB8_2810, 1'b0, "HN_CFG");
    apb_check(2, 32'h00FF_FF00, 1'b0, "IRQ_ENABLE");
    apb_check(3, 32'h0003_FFFF, 1'b0, "PART_CFG[0]");
    apb_check(4, 32'h0003_FFFF, 1'b0, "PART_CFG[7]");
    apb_check(5, 32'h0000_4000, 1'b0, "SCRUB_INTERVAL");
    apb_check(6, 32'h0000_0004, 1'b0, "MNT_STATUS after the walk");
    apb_check(7, 32'h0, 1'b1, "misaligned access");
    apb_check(8, 32'h0, 1'b1, "unmapped address");
    apb_check(9, 32'h0, 1'b0, "PART_CFG[3] write");
    apb_check(10, 32'h0001_00FF, 1'b0, "PART_CFG[3] read-back");
    apb_check(11, 32'h0, 1'b0, "IO_PART write");
    apb_check(12, 32'h0000_0707, 1'b0, "IO_PART read-back");
  endtask

  `include "crw_tests_io.svh"
endclass
