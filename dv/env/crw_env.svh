// =============================================================================
// crw_env.svh : Testbench environment, clocking and reset
// =============================================================================

class crw_env;
  typedef struct {
    longint unsigned cycle;
    string           channel;
    string           op;
    int unsigned     txn;
    int unsigned     beat;
    node_id_t        src;
    logic            poison;
    pool_e           pool;
  } port_msg_t;

  crw_tb_cfg        cfg;
  crw_ref_model     ref_model;
  crw_scoreboard    sb;
  crw_core_bfm      cores         [   MaxCores];
  crw_mem_model     mems          [  MaxSlices];
  crw_axi_master    ios           [      MaxIo];
  crw_apb_master    apb;
  virtual crw_tb_if vif;
  crw_rng           rng;

  bit               in_reset;
  int unsigned      reset_left;
  longint unsigned  release_cycle;
  longint unsigned  ready_cycle;
  bit               used_lines    [line_addr_t];

  // Messages reaching each core port, and the cycle after which a disabled
  // core may be sent nothing more
  bit               log_ports;
  port_msg_t        port_log      [   MaxCores] [$];
  longint unsigned  mute_after    [   MaxCores];
  bit               muted         [   MaxCores];
  longint unsigned  late_messages [   MaxCores];

  function new(virtual crw_tb_if vif);
    this.vif = vif;
    cfg = new();
    ref_model = new(cfg);
    sb = new(cfg, ref_model);
    rng = new(cfg.stream("env", 0));
    for (int core = 0; core < MaxCores; core++) cores[core] = new(core, cfg, sb, vif);
    for (int slice = 0; slice < MaxSlices; slice++) mems[slice] = new(slice, cfg, sb, vif);
    for (int port = 0; port < MaxIo; port++) ios[port] = new(port, cfg, sb, vif);
    apb = new(cfg, sb, vif);
    in_reset = 1;
    reset_left = 4;
  endfunction

  // ===========================================================================
  // Clock process
  // ===========================================================================

  // Inputs change on the falling edge and outputs are sampled one time step
  // later, so a combinational ready from the design is seen as it will be at
  // the next rising edge.
  task run();
    forever begin
      @(negedge vif.clk);
      sb.cycle++;
      if (in_reset && reset_left > 0) begin
        if (--reset_left == 0) begin
          in_reset = 0;
          release_cycle = sb.cycle;
          sb.progress();
        end
      end
      vif.rst_n = !in_reset;
      foreach (cores[core]) cores[core].drive(in_reset);
      foreach (mems[slice]) mems[slice].drive(in_reset);
      foreach (ios[port]) ios[port].drive(in_reset);
      apb.drive(in_reset);
      #1;
      if (in_reset) check_reset_outputs();
      foreach (cores[core]) cores[core].sample(in_reset);
      if (!in_reset && !mems[0].home_ready) begin
        foreach (cores[core]) begin
          if (cores[core].first_credit >= 0) foreach (mems[slice]) mems[slice].home_ready = 1;
        end
      end
      foreach (mems[slice]) mems[slice].sample(in_reset);
      foreach (ios[port]) ios[port].sample(in_reset);
      apb.sample(in_reset);
      if (!in_reset) watch_ports();
      sb.tick();
      watch();
    end
  endtask

  // Every valid, credit return, PREADY and the interrupt are low in reset
  function void check_reset_outputs();
    foreach (cores[core]) begin
      port_out_t port;
      port = vif.core_out[core];
      if (port.snp_valid || port.rsp_valid || port.dat_valid || port.req_credit || port.rsp_credit ||
          port.dat_credit) begin
        sb.fail($sformatf("core%0d", core), "valid or credit asserted during reset");
      end
    end
    foreach (ios[port]) begin
      if (vif.io_rsp[port].b_valid || vif.io_rsp[port].r_valid)
        sb.fail($sformatf("io%0d", port), "valid asserted during reset");
    end
    if (vif.apb_rsp.pready && cfg.check_apb_reset) sb.fail("apb", "PREADY asserted during reset");
    if (vif.irq) sb.fail("irq", "irq_o asserted during reset");
  endfunction

  function void watch();
    bit waiting;
    if (sb.cycle >= cfg.watchdog) begin
      report_hang();
      $display("TEST FAILED %s: cycle watchdog at %0d cycles", cfg.test, sb.cycle);
      $fatal(1, "watchdog");
    end
    waiting = 0;
    foreach (cores[core]) if (cores[core].busy > 0) waiting = 1;
    foreach (ios[port]) if (!ios[port].idle()) waiting = 1;
    if (!waiting || in_reset) sb.progress();
    if (sb.cycle - sb.last_progress > cfg.hang_cycles) begin
      report_hang();
      $display("TEST FAILED %s: no request completed for %0d cycles", cfg.test, cfg.hang_cycles);
      $fatal(1, "hang");
    end
  endfunction

  function void report_hang();
    $display("  last completion at cycle %0d; %0d requests sent, %0d completed", sb.last_progress,
             sb.requests_sent, sb.completions);
    for (int slice = 0; slice < MaxSlices; slice++) begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        if (sb.retries_seen[slice][pool] > 0) begin
          $display("  slice %0d pool %0d: %0d Retry, %0d Grant", slice, pool,
                   sb.retries_seen[slice][pool], sb.grants_seen[slice][pool]);
        end
      end
      $display(
          "  mem%0d: %0d reads and %0d writes accepted, %0d reads and %0d writes open, %0d AW %0d W %0d B queued",
          slice, mems[slice].reads_accepted, mems[slice].writes_accepted, mems[slice].reads_open(),
          mems[slice].writes_open, mems[slice].aw_q.size(), mems[slice].w_q.size(),
          mems[slice].b_q.size());
    end
    foreach (cores[core]) begin
      foreach (cores[core].txns[index]) begin
        if (cores[core].txns[index].phase != crw_core_bfm::TxFree) begin
          $display("  core%0d txn %0d %s line %h slice %0d phase %s", core, index,
                   cores[core].txns[index].op.name(), cores[core].txns[index].line,
                   cores[core].txns[index].slice, cores[core].txns[index].phase.name());
        end
      end
      if (!cores[core].idle()) begin
        $display(
            "  core%0d not idle: busy %0d, queues req %0d rsp %0d dat %0d snp %0d, credits req %0d rsp %0d dat %0d",
            core, cores[core].busy, cores[core].req_q.size(), cores[core].rsp_q.size(),
            cores[core].dat_q.size(), cores[core].snp_q.size(), cores[core].req_credits,
            cores[core].rsp_credits, cores[core].dat_credits);
      end
      if (cores[core].req_q.size() > 0) begin
        $display("  core%0d has %0d requests queued, %0d REQ credits", core,
                 cores[core].req_q.size(), cores[core].req_credits);
      end
    end
    foreach (mems[slice]) begin
      if (!mems[slice].idle()) begin
        $display("  mem%0d: %0d reads, %0d writes open", slice, mems[slice].reads_open(),
                 mems[slice].writes_open);
      end
    end
  endfunction

  // ===========================================================================
  // Core port messages
  // ===========================================================================

  function void port_message(int unsigned core, string channel, string op, int unsigned txn,
                             int unsigned beat, node_id_t src, logic poison, pool_e pool = PoolGen);
    if (log_ports) port_log[core].push_back('{sb.cycle, channel, op, txn, beat, src, poison, pool});
    if (muted[core] && sb.cycle > mute_after[core]) begin
      late_messages[core]++;
      sb.fail($sformatf("core%0d", core), $sformatf(
              "%s %s txn %0d beat %0d from node %0d reached the snoop-disabled core %0d cycles after its bound",
              channel,
              op,
              txn,
              beat,
              src,
              sb.cycle - mute_after[core]
              ));
    end
  endfunction

  function void watch_ports();
    foreach (cores[core]) begin
      port_out_t port;
      port = vif.core_out[core];
      if (port.snp_valid) port_message(core, "SNP", port.snp.op.name(), 0, 0, port.snp.src, 1'b0);
      if (port.rsp_valid)
        port_message(core, "RSP", port.rsp.op.name(), port.rsp.txn, 0, port.rsp.src, 1'b0,
                     port.rsp.pool);
      if (port.dat_valid)
        port_message(core, "DAT", port.dat.op.name(), port.dat.txn, port.dat.beat, port.dat.src,
                     port.dat.poison);
    end
  endfunction

  // From the cycle after the bound, any message to the core is a failure
  function void mute_port(int unsigned core, longint unsigned bound_cycle);
    muted[core] = 1;
    mute_after[core] = bound_cycle;
    sb.info($sformatf("core%0d port must stay quiet after cycle %0d", core, bound_cycle));
  endfunction

  // CompData messages and beats that reached a core for one txn since a cycle
  function void compdata_count(int unsigned core, int unsigned txn, longint unsigned since,
                               output int unsigned messages, output int unsigned beats);
    messages = 0;
    beats = 0;
    foreach (port_log[core][index]) begin
      port_msg_t entry;
      entry = port_log[core][index];
      if (entry.cycle < since || entry.channel != "DAT" || entry.op != "DatCompData" ||
          entry.txn != txn)
        continue;
      beats++;
      if (entry.beat == 0) messages++;
    end
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================

  // Reset reaches the whole die at once: core caches are lost, memory keeps
  // what it has been given, and the reference takes memory as the truth.
  function void pulse_reset(int unsigned cycles);
    in_reset   = 1;
    reset_left = cycles;
    foreach (mems[slice]) mems[slice].home_ready = 0;
    foreach (cores[core]) cores[core].reset();
    foreach (mems[slice]) mems[slice].reset();
    foreach (ios[port]) ios[port].reset();
    apb.reset();
    foreach (muted[core]) muted[core] = 0;
    ref_model.forget_caches();
    foreach (ref_model.golden[line]) begin
      int unsigned slice;
      slice = crw_slice_of(line);
      ref_model.set_from_memory(line, mems[slice].peek(line), mems[slice].peek_poison(line),
                                mems[slice].store_lost.exists(line));
    end
  endfunction

  task wait_cycles(longint unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  // Wait for the home's credits on every port after reset
  task wait_ready();
    bit ready;
    do begin
      @(posedge vif.clk);
      ready = !in_reset;
      foreach (cores[core]) begin
        if (cores[core].req_credits == 0 || cores[core].rsp_credits == 0 || cores[core].dat_credits == 0) begin
          ready = 0;
        end
      end
    end while (!ready);
    ready_cycle = sb.cycle;
    sb.info($sformatf(
            "home ready: first REQ credit %0d cycles after reset release, all ports ready after %0d",
            cores[0].first_credit - longint'(release_cycle),
            ready_cycle - release_cycle
            ));
  endtask

  task start();
    pulse_reset(8);
    wait_ready();
  endtask

  function bit idle();
    foreach (cores[core]) if (!cores[core].idle()) return 0;
    foreach (mems[slice]) if (!mems[slice].idle()) return 0;
    foreach (ios[port]) if (!ios[port].idle()) return 0;
    return apb.idle();
  endfunction

  task wait_idle();
    do @(posedge vif.clk); while (!idle());
  endtask

  // Wait until the core has no transaction open for the line
  task wait_line(int unsigned core, line_addr_t line);
    do @(posedge vif.clk); while (cores[core].line_busy(line));
  endtask

  // The test has seen the home disable a core. Software would reset that
  // core, so its lines leave the single-writer check and the lines it may
  // have owned must be delivered poisoned.
  function void disable_core(int unsigned core);
    sb.info($sformatf("core%0d counted as snoop-disabled", core));
    cores[core].disabled = 1;
    cores[core].disabled_cycle = sb.cycle;
    foreach (cores[core].txns[index]) begin
      crw_core_bfm::txn_t txn;
      txn = cores[core].txns[index];
      if (txn.phase == crw_core_bfm::TxFree || txn.op != ReqWriteBack || txn.buf_cancel) continue;
      ref_model.lost_line(txn.line, 1'b0);
    end
    ref_model.disable_core(core);
  endfunction

  function void traffic(bit enable);
    foreach (cores[core]) cores[core].traffic = enable;
  endfunction

  // Empty every private cache through the home
  task drain();
    sb.info("drain");
    traffic(0);
    wait_idle();
    for (int round = 0; round < 8; round++) begin
      bit any;
      any = 0;
      foreach (cores[core]) begin
        if (cores[core].cache.num() > 0 && !cores[core].disabled) begin
          any = 1;
          cores[core].evict_all();
        end
      end
      if (!any) break;
      wait_idle();
    end
    wait_idle();
  endtask

  // Read every line the test touched and compare with the reference
  // Every line once unique in one core: a holder that the home did not
  // snoop is then caught by the single-writer check
  task sweep_unique(line_addr_t lines[$]);
    int unsigned next;
    sb.info($sformatf("unique sweep of %0d lines", lines.size()));
    next = 0;
    while (next < lines.size()) begin
      line_addr_t line;
      bit issued;
      @(posedge vif.clk);
      line   = lines[next];
      issued = 0;
      for (int step = 0; step < MaxCores && !issued; step++) begin
        int unsigned core;
        core = (next + step) % MaxCores;
        if (cores[core].disabled || cores[core].busy >= 8 || cores[core].line_busy(line)) continue;
        case (cores[core].state_of(
            line
        ))
          StI: issued = cores[core].read_unique(line, 1'b0) >= 0;
          StS: issued = cores[core].clean_unique(line, 1'b0) >= 0;
          StE, StM: issued = 1;
          default: ;
        endcase
      end
      if (issued) next++;
    end
    wait_idle();
  endtask

  task readback();
    line_addr_t  lines[$];
    int unsigned next;
    foreach (ref_model.golden[line]) lines.push_back(line);
    sb.info($sformatf("read-back of %0d lines", lines.size()));
    next = 0;
    foreach (cores[core]) cores[core].auto_drop = 1;
    while (next < lines.size()) begin
      @(posedge vif.clk);
      foreach (cores[core]) begin
        while (next < lines.size() && !cores[core].disabled && cores[core].busy < 8) begin
          if (cores[core].read_shared(lines[next]) < 0) break;
          next++;
        end
      end
    end
    wait_idle();
    foreach (cores[core]) cores[core].auto_drop = 0;
  endtask

  // ===========================================================================
  // Lines
  // ===========================================================================

  function line_addr_t fresh_line();
    line_addr_t line;
    do begin
      line = line_addr_t'({rng.next64() [25:0], 4'b0}) | line_addr_t'(rng.below(16));
    end while (used_lines.exists(
        line
    ));
    used_lines[line] = 1;
    return line;
  endfunction

  function line_addr_t line_in_slice(int unsigned slice);
    line_addr_t line;
    do begin
      line = line_addr_t'(rng.next64() [29:0]);
    end while (used_lines.exists(
        line
    ) || crw_slice_of(
        line
    ) != slice);
    used_lines[line] = 1;
    return line;
  endfunction

  // Lines of one slice that share one filter set
  function line_addr_t line_in_sf_set(int unsigned slice, int unsigned set);
    line_addr_t line;
    do begin
      line = {line_addr_t'(rng.next64() [17:0]), 12'(set)};
    end while (used_lines.exists(
        line
    ) || crw_slice_of(
        line
    ) != slice);
    used_lines[line] = 1;
    return line;
  endfunction

  // Lines of one slice that share one LLC set
  function line_addr_t line_in_set(int unsigned slice, int unsigned set);
    line_addr_t line;
    do begin
      line = {line_addr_t'(rng.next64() [18:0]), 11'(set)};
    end while (used_lines.exists(
        line
    ) || crw_slice_of(
        line
    ) != slice);
    used_lines[line] = 1;
    return line;
  endfunction

  // ===========================================================================
  // End of test
  // ===========================================================================

  function void finish();
    foreach (cores[core]) cores[core].final_check();
    foreach (mems[slice]) mems[slice].final_check();
    foreach (ios[port]) ios[port].final_check();
    check_latency_spread();
    summary();
    if (sb.errors == 0) begin
      $display("TEST PASSED %s", cfg.test);
      $finish;
    end else begin
      $display("TEST FAILED %s (%0d errors; first: %s)", cfg.test, sb.errors, sb.first_error);
      $fatal(1, "test failed");
    end
  endfunction

  // A run with a latency range must have seen reads complete out of order
  function void check_latency_spread();
    longint unsigned overtaking;
    if (cfg.mem_latency_max <= cfg.mem_latency) return;
    overtaking = 0;
    foreach (mems[slice]) overtaking += mems[slice].reads_overtaking;
    if (overtaking == 0) sb.fail("mem", "no read completed ahead of an older read");
  endfunction

  function void summary();
    longint unsigned reads;
    longint unsigned writes;
    longint unsigned read_errors;
    longint unsigned write_errors;
    longint unsigned retried;
    longint unsigned snoops;
    longint unsigned reads_overtaking;
    longint unsigned writes_overtaking;
    reads = 0;
    writes = 0;
    read_errors = 0;
    write_errors = 0;
    retried = 0;
    snoops = 0;
    reads_overtaking = 0;
    writes_overtaking = 0;
    foreach (mems[slice]) begin
      reads_overtaking += mems[slice].reads_overtaking;
      writes_overtaking += mems[slice].writes_overtaking;
      reads += mems[slice].reads_accepted;
      writes += mems[slice].writes_accepted;
      read_errors += mems[slice].read_errors;
      write_errors += mems[slice].write_errors;
    end
    foreach (cores[core]) begin
      retried += cores[core].retries;
      snoops += cores[core].snoops_seen;
    end
    sb.info($sformatf(
            "summary: %0d requests, %0d completions, %0d lines delivered, %0d stores, %0d snoops",
            sb.requests_sent,
            sb.completions,
            sb.lines_total(),
            ref_model.stores,
            snoops
            ));
    sb.info($sformatf(
            "summary: memory %0d reads (%0d errors), %0d writes (%0d errors), %0d retries, worst grant wait %0d",
            reads,
            read_errors,
            writes,
            write_errors,
            retried,
            sb.worst_grant_wait
            ));
    sb.info($sformatf(
            "summary: memory returned %0d reads and %0d B ahead of older ones",
            reads_overtaking,
            writes_overtaking
            ));
    sb.info($sformatf(
            "summary: %0d beats checked, %0d poisoned beats",
            ref_model.checked_beats,
            ref_model.poisoned_beats
            ));
    sb.info($sformatf(
            "summary: home RSP Comp %0d (EvictClean %0d, CleanUnique %0d), DBID %0d (WriteBack %0d, EvictClean %0d), Retry %0d, Grant %0d",
            sb.rsp_seen[RspComp],
            sb.comp_seen[ReqEvictClean],
            sb.comp_seen[ReqCleanUnique],
            sb.rsp_seen[RspDbid],
            sb.dbid_seen[ReqWriteBack],
            sb.dbid_seen[ReqEvictClean],
            sb.rsp_seen[RspRetry],
            sb.rsp_seen[RspGrant]
            ));
    if (ram_flips() > 0) begin
      int unsigned by_array[string];
      crw_ram_fault_pkg::flips_by_array(by_array);
      sb.info($sformatf("summary: RAM models injected %0d bit flips", ram_flips()));
      foreach (by_array[kind]) sb.info($sformatf("  %0d in %s", by_array[kind], kind));
    end
  endfunction
endclass
