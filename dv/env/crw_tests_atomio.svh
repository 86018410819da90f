// =============================================================================
// crw_tests_atomio.svh : Top-level tests of atomic throughput and errors
// =============================================================================

class crw_tests_atomio extends crw_tests_ras;
  function new(crw_env env, crw_tests tests);
    super.new(env, tests);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "perf_atomic_stream":       perf_atomic_stream();
      "atomic_snoop_data_tag_ue": atomic_snoop_data_tag_ue();
      "ras_atomic_retry_log":     ras_atomic_retry_log();
      default:                    found = 0;
    endcase
  endtask

  // ===========================================================================
  // Throughput
  // ===========================================================================

  // Atomics to different lines of one slice, every line an LLC hit that no
  // core holds. Each core keeps two atomics open on its own eight lines.
  task perf_atomic_stream();
    localparam int unsigned Slice = 3;
    localparam int unsigned Cores = 12;
    localparam int unsigned Depth = 2;
    localparam int unsigned LinesPerCore = 8;
    line_addr_t      lines   [Cores] [$];
    int unsigned     next    [Cores];
    longint unsigned stop;
    longint unsigned window;
    longint unsigned started;
    real             rate;
    window = 3000;
    env.start();

    // lines filled into the LLC and released
    for (int core = 0; core < Cores; core++) begin
      for (int index = 0; index < LinesPerCore; index++) begin
        line_addr_t line;
        line = env.line_in_slice(Slice);
        lines[core].push_back(line);
        issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
      end
      next[core] = 0;
    end
    env.wait_idle();
    for (int core = 0; core < Cores; core++) begin
      foreach (lines[core][index])
      issue(env.cores[core].evict_clean(lines[core][index]) >= 0, "EvictClean");
    end
    env.wait_idle();
    env.wait_cycles(100);

    // stream, with a warm-up before the window
    started = 0;
    stop = sb.cycle + 400 + window;
    while (sb.cycle < stop) begin
      @(posedge env.vif.clk);
      if (started == 0 && sb.cycle >= stop - window) started = env.ref_model.io_atomics;
      for (int core = 0; core < Cores; core++) begin
        line_addr_t line;
        if (env.cores[core].busy >= Depth) continue;
        line = lines[core][next[core]];
        if (env.cores[core].line_busy(line)) continue;
        next[core] = (next[core] + 1) % LinesPerCore;
        void'(env.cores[core].atomic(crw_line_addr(line), AtomAdd, 1'b1, 64'h1, '0));
      end
    end
    rate = real'(env.ref_model.io_atomics - started) / real'(window);
    sb.info($sformatf(
            "MEASURE atomic_stream=%0.3f atomics per cycle in slice %0d (%0.2f cycles per atomic), %0d cores x %0d open (target one per pass slot, 0.5 per cycle)",
            rate,
            Slice,
            1.0 / rate,
            Cores,
            Depth
            ));
    if (rate < 0.5)
      sb.fail("target", $sformatf(
              "atomic streaming %0.3f atomics per cycle, target at least 0.5", rate));
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Errors
  // ===========================================================================

  // A dirty LLC line that a core also holds M gets a double-bit tag error.
  // An atomic from another core finds it in its filter pass and takes the
  // old line from the owner's SnpRespData, and is still served poisoned.
  task atomic_snoop_data_tag_ue();
    line_addr_t          lines[$];
    line_addr_t          line;
    int unsigned         slice;
    int unsigned         set;
    crw_core_bfm::done_t done;
    start();
    slice = 5;
    set = 321;
    fill_set(0, slice, set, 1, 1'b1, lines);
    line = lines[0];
    issue(env.cores[2].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(2);
    env.wait_cycles(20);
    env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(slice);
    plant_tag(slice, set, 0, 1, 2, 2);

    env.cores[9].record = 1;
    issue(env.cores[9].atomic(crw_line_addr(line) | 48'h10, AtomAdd, 1'b1, 64'h5, '0) >= 0,
          "Atomic");
    wait_core(9);
    done = env.cores[9].done_q.pop_front();
    if (done.poison == 2'b00)
      sb.fail("test", "the atomic in the pass that found the tag error was served unpoisoned");
    expect_state(2, line, StI, "dirty owner after the atomic");
    regs.log_error(slice, ErrSrcTag, SevUncontained, 1'b0, '0, 1'b1, set, 0, 1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "double-bit tag error found by an atomic with snooped data");
    env.cores[9].record = 0;
    env.cores[9].done_q.delete();
    env.drain();
    env.readback();
  endtask

  // A misaligned atomic that the full general pool retries is logged once,
  // when its resend is accepted
  task ras_atomic_retry_log();
    int unsigned     slice;
    line_addr_t      line;
    addr_t           addr;
    longint unsigned retries;
    start();
    slice = 4;
    tests.fill_general_pool(slice, 32);
    line = env.line_in_slice(slice);
    addr = crw_line_addr(line) | 48'h3;
    retries = env.cores[10].retries;
    regs.expect_event(slice);
    issue(env.cores[10].atomic(addr, AtomAdd, 1'b1, 64'h1, '0) >= 0, "Atomic");
    wait_core(10);
    if (env.cores[10].retries == retries)
      sb.fail("test", "the misaligned atomic was not retried, so the case was not exercised");
    regs.log_error(slice, ErrSrcProt, SevContained, 1'b1, addr, 1'b0, 0, 0, 1'b1, 8'd2);
    regs.forget(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrAddrLoOff), 32'h3F);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "misaligned atomic retried and resent");
    env.wait_idle();
    check_all("end of test");
    env.drain();
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  function void expect_state(int unsigned core, line_addr_t line, moesi_e state, string what);
    if (env.cores[core].state_of(line) != state) begin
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
    end
  endfunction
endclass
