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
      default:                      found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task apb_write(logic [ApbAddrWidth-1:0] addr, logic [ApbDataWidth-1:0] data);
    env.apb.write(addr, data);
    do @(posedge env.vif.clk); while (!env.apb.idle());
  endtask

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
  // reaches it is a failure. Software then resets core 5 and clears its SNP_DISABLE bit, and
  // core 5's retried requests to slice 2 must be granted and completed.
  task snoop_stalled_core_disable();
    int unsigned slice;
    int unsigned stalled;
    int unsigned timeout;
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

    // Software resets core 5 and enables it again
    env.cores[stalled].abandon();
    env.wait_idle();
    apb_write(crw_ref_regs::SnpDisable, 32'(1) << stalled);
    env.wait_cycles(20);
    env.cores[stalled].disabled = 0;
    env.ref_model.disabled[stalled] = 0;
    sb.info("core 5 enabled again");

    // Its requests are retried and granted like any other core's
    hold_general_pool(slice, CrwCfgFull.TrkGen, 8, 15, 600);
    retries_before = env.cores[stalled].retries;
    env.cores[stalled].record = 1;
    for (int index = 0; index < 4; index++) begin
      fresh.push_back(env.line_in_slice(slice));
      issue(env.cores[stalled].read_unique(fresh[index], 1'b1) >= 0, "ReadUnique");
    end
    foreach (fresh[index]) env.wait_line(stalled, fresh[index]);
    if (env.cores[stalled].retries == retries_before) sb.fail("test", "core 5's requests after the re-enable were not retried");
    foreach (fresh[index]) check_done(stalled, ReqReadUnique, StM, "ReadUnique of core 5 after the re-enable");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask
endclass
