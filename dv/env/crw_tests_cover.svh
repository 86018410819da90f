// =============================================================================
// crw_tests_cover.svh : Directed tests for cover bins of the test plan
// =============================================================================

class crw_tests_cover extends crw_tests_coh;
  // Partition that never allocates, so its reads miss and its data goes to
  // memory, and its ReadShared asks no copy of the owner
  localparam int unsigned NoAllocPart = 7;
  localparam int unsigned NoAllocFrom = 10;

  // Snoop answers held back while a race is set up
  localparam int unsigned AnswerHold = 60;

  crw_tests_ras ras;
  int unsigned  next_slice;
  int unsigned  next_id;

  function new(crw_env env);
    super.new(env);
    ras = new(env, this);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "cover_request_matrix": cover_request_matrix();
      "cover_snoop_states":   cover_snoop_states();
      "cover_crossings":      cover_crossings();
      "cover_flow_waits":     cover_flow_waits();
      "cover_atomic_sweep":   cover_atomic_sweep();
      "cover_io_shapes":      cover_io_shapes();
      "cover_filter_tag_ue":  cover_filter_tag_ue();
      "cover_tag_ue_clean":   cover_tag_ue_clean();
      default:                found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Cores 10 to 15 use the partition that never allocates
  task cover_start();
    ras.start();
    ras.part_set(NoAllocPart, 32'h0000_FFFF);
    for (int core = NoAllocFrom; core < MaxCores; core++)
      env.cores[core].part = part_id_t'(NoAllocPart);
    foreach (env.cores[core]) env.cores[core].record = 1;
    log_all();
  endtask

  function line_addr_t next_line();
    next_slice = (next_slice + 1) % MaxSlices;
    return env.line_in_slice(next_slice);
  endfunction

  function axi_id_t io_id();
    next_id = (next_id + 1) % 64;
    return axi_id_t'(next_id);
  endfunction

  task go(int unsigned core, int result, line_addr_t line, string what);
    issue(result >= 0, $sformatf("%s by core%0d", what, core));
    env.wait_line(core, line);
  endtask

  task wait_snooped(int unsigned core, longint unsigned earlier, string what);
    int unsigned guard;
    guard = 0;
    while (env.cores[core].snoops_seen == earlier && guard < 2000) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (env.cores[core].snoops_seen == earlier)
      sb.fail("test", $sformatf("%s: core%0d was not snooped", what, core));
  endtask

  task wait_sent(int unsigned core, int index);
    if (index < 0) return;
    while (env.cores[core].txns[index].phase == crw_core_bfm::TxQueued) @(posedge env.vif.clk);
    env.wait_cycles(8);
  endtask

  // The last completion of the line recorded by the core, checked for the
  // sender of its data: a core ID, or -1 for the home
  function void expect_source(int unsigned core, line_addr_t line, req_op_e op, int sender,
                              string what);
    crw_core_bfm::done_t done;
    bit found;
    found = 0;
    foreach (env.cores[core].done_q[index]) begin
      if (env.cores[core].done_q[index].line == line && env.cores[core].done_q[index].op == op) begin
        done  = env.cores[core].done_q[index];
        found = 1;
      end
    end
    if (!found) begin
      sb.fail("test", $sformatf("%s: core%0d recorded no %s of line %h", what, core, op.name(), line
              ));
      return;
    end
    if (sender >= 0 && done.data_src != node_id_t'(sender))
      sb.fail("test", $sformatf(
              "%s: data from node %0d, expected core%0d", what, done.data_src, sender));
    if (sender < 0 && done.data_src < NodeSliceBase)
      sb.fail("test", $sformatf("%s: data from core%0d, expected the home", what, done.data_src));
  endfunction

  function void expect_reads(longint unsigned earlier, line_addr_t line, bit miss, string what);
    longint unsigned reads;
    reads = sb.cov.mem_reads_of(line) - earlier;
    if (miss && reads == 0)
      sb.fail("test", $sformatf("%s: line %h was not read from memory", what, line));
    if (!miss && reads != 0)
      sb.fail("test", $sformatf("%s: line %h read from memory %0d times", what, line, reads));
  endfunction

  // One CLEAN_RANGE over a single line
  task clean_line(line_addr_t line, string what);
    ras.mnt_setup_range(line, line);
    ras.mnt_start(MntCleanRange);
    ras.mnt_wait(what);
  endtask

  // ===========================================================================
  // Requests by holders and data source
  // ===========================================================================

  // A read that is made while another core's ReadUnique of the line is in
  // flight finds no holder but is served after it, so the new owner forwards
  task read_behind_unique(bit unique_read, bit sharers);
    line_addr_t line;
    int         index;
    string      what;
    what = $sformatf(
        "%s behind a ReadUnique, %s before",
        unique_read ? "ReadUnique" : "ReadShared",
        sharers ? "sharers" : "no holder"
    );
    line = next_line();
    if (sharers) begin
      go(0, env.cores[0].read_shared(line), line, "ReadShared");
      go(1, env.cores[1].read_shared(line), line, "ReadShared");
      env.cores[0].snoop_extra = AnswerHold;
      env.cores[1].snoop_extra = AnswerHold;
    end
    index = env.cores[4].read_unique(line, 1'b1);
    issue(index >= 0, "ReadUnique");
    wait_sent(4, index);
    issue((unique_read ? env.cores[5].read_unique(line, 1'b0) : env.cores[5].read_shared(line
          )) >= 0, what);
    env.wait_idle();
    env.cores[0].snoop_extra = 0;
    env.cores[1].snoop_extra = 0;
    expect_source(5, line, unique_read ? ReqReadUnique : ReqReadShared, 4, what);
  endtask

  // The owner writes its line back between the read's request and its send,
  // so the read finds the written-back line in the LLC or in memory
  task read_behind_writeback(bit unique_read, bit miss);
    line_addr_t      line;
    int unsigned     owner;
    int unsigned     reader;
    longint unsigned reads;
    string           what;
    owner = miss ? NoAllocFrom : 0;
    reader = miss ? NoAllocFrom + 1 : 1;
    what = $sformatf(
        "%s behind the owner's WriteBack, %s",
        unique_read ? "ReadUnique" : "ReadShared",
        miss ? "memory" : "LLC"
    );
    line = next_line();
    go(owner, env.cores[owner].read_unique(line, 1'b1), line, "ReadUnique");
    env.cores[reader].hold_requests = 1;
    issue((unique_read ? env.cores[reader].read_unique(line, 1'b0) : env.cores[reader].read_shared(
          line)) >= 0, what);
    go(owner, env.cores[owner].write_back(line), line, "WriteBack");
    env.wait_cycles(40);
    reads = sb.cov.mem_reads_of(line);
    env.cores[reader].hold_requests = 0;
    env.wait_line(reader, line);
    expect_source(reader, line, unique_read ? ReqReadUnique : ReqReadShared, -1, what);
    expect_reads(reads, line, miss, what);
  endtask

  // Reads against sharers whose lines were never allocated: the owner
  // recorded holds S and does not forward, so the home reads memory
  task reads_of_unallocated_sharers();
    line_addr_t      line;
    longint unsigned reads;
    int unsigned     first;
    first = NoAllocFrom;
    line  = next_line();
    go(first, env.cores[first].read_shared(line), line, "ReadShared");
    go(first + 1, env.cores[first+1].read_shared(line), line, "ReadShared");
    reads = sb.cov.mem_reads_of(line);
    go(first + 2, env.cores[first+2].read_shared(line), line, "ReadShared");
    expect_source(first + 2, line, ReqReadShared, -1, "ReadShared of an owner holding S");
    expect_reads(reads, line, 1'b1, "ReadShared of an owner holding S");
    reads = sb.cov.mem_reads_of(line);
    go(first + 3, env.cores[first+3].read_unique(line, 1'b0), line, "ReadUnique");
    expect_source(first + 3, line, ReqReadUnique, -1, "ReadUnique against sharers in S");
    expect_reads(reads, line, 1'b1, "ReadUnique against sharers in S");
  endtask

  // The requester of a CleanUnique and the other holders: none (an E line
  // downgraded), sharers, or a dirty owner
  task upgrade_holders(line_addr_t line, int holders, bit allocate, output int unsigned requester);
    int unsigned base;
    base = allocate ? 0 : NoAllocFrom;
    case (holders)
      0: begin
        requester = base;
        go(base, env.cores[base].read_shared(line), line, "ReadShared");
        issue(env.cores[base].downgrade(line), "downgrade to S");
      end
      1: begin
        requester = base + 1;
        go(base, env.cores[base].read_shared(line), line, "ReadShared");
        go(base + 1, env.cores[base+1].read_shared(line), line, "ReadShared");
      end
      default: begin
        int unsigned owner;
        owner     = allocate ? 2 : NoAllocFrom + 3;
        requester = NoAllocFrom + 2;
        go(owner, env.cores[owner].read_unique(line, 1'b1), line, "ReadUnique");
        go(requester, env.cores[requester].read_shared(line), line, "ReadShared");
      end
    endcase
  endtask

  // The upgrade's own copy is invalidated while it waits behind another
  // request, so it is served as ReadUnique (CU3): by the new owner's forward
  // after a ReadUnique, or by the home after a WriteUniqueFull
  task upgrade_invalidated(int holders, int unsigned kind);
    line_addr_t      line;
    int unsigned     requester;
    longint unsigned seen;
    longint unsigned reads;
    string           what;
    what = $sformatf(
        "CleanUnique invalidated by %s, %0d holders kind",
        kind == 0 ? "a ReadUnique" : kind == 1 ? "an LLC write" : "a memory write",
        holders
    );
    line = next_line();
    upgrade_holders(line, holders, kind != 2, requester);
    foreach (env.cores[core]) env.cores[core].snoop_extra = AnswerHold;
    seen = env.cores[requester].snoops_seen;
    if (kind == 0) issue(env.cores[4].read_unique(line, 1'b1) >= 0, "ReadUnique");
    else io_write_line(0, io_id(), line);
    wait_snooped(requester, seen, what);
    reads = sb.cov.mem_reads_of(line);
    issue(env.cores[requester].clean_unique(line, 1'b0) >= 0, "CleanUnique");
    env.wait_idle();
    foreach (env.cores[core]) env.cores[core].snoop_extra = 0;
    expect_source(requester, line, ReqCleanUnique, kind == 0 ? 4 : -1, what);
    if (kind != 0) expect_reads(reads, line, kind == 2, what);
  endtask

  task upgrade_plain(int holders);
    line_addr_t  line;
    int unsigned requester;
    line = next_line();
    upgrade_holders(line, holders, 1'b1, requester);
    go(requester, env.cores[requester].clean_unique(line, 1'b0), line, "CleanUnique");
    if (env.cores[requester].state_of(line) != StE)
      sb.fail("test", $sformatf(
              "CleanUnique with %0d holders kind left core%0d in %s",
              holders,
              requester,
              crw_state_name(
                  env.cores[requester].state_of(line)
              )
              ));
  endtask

  // Evictions with no other holder, with sharers, and beside a dirty owner
  task evictions();
    line_addr_t line;
    line = next_line();
    go(0, env.cores[0].read_shared(line), line, "ReadShared");
    go(0, env.cores[0].evict_clean(line), line, "EvictClean");
    line = next_line();
    go(0, env.cores[0].read_shared(line), line, "ReadShared");
    go(1, env.cores[1].read_shared(line), line, "ReadShared");
    go(1, env.cores[1].evict_clean(line), line, "EvictClean");
    line = next_line();
    go(2, env.cores[2].read_unique(line, 1'b1), line, "ReadUnique");
    go(NoAllocFrom, env.cores[NoAllocFrom].read_shared(line), line, "ReadShared");
    go(NoAllocFrom, env.cores[NoAllocFrom].evict_clean(line), line, "EvictClean");
    line = next_line();
    go(2, env.cores[2].read_unique(line, 1'b1), line, "ReadUnique");
    go(NoAllocFrom, env.cores[NoAllocFrom].read_shared(line), line, "ReadShared");
    go(2, env.cores[2].write_back(line), line, "WriteBack");
  endtask

  // Atomics against no holder, sharers and an owner, served from the LLC or
  // memory, and misaligned ones that end in an error Comp
  task atomics_by_holders(int holders, bit miss, bit misaligned);
    line_addr_t      line;
    longint unsigned reads;
    int unsigned     base;
    int unsigned     requester;
    addr_t           addr;
    string           what;
    what = $sformatf(
        "Atomic, %0d holders kind, %s%s",
        holders,
        miss ? "memory" : "LLC",
        misaligned ? ", misaligned" : ""
    );
    base = miss ? NoAllocFrom : 0;
    requester = base + 4;
    line = next_line();
    case (holders)
      0: begin
        if (!miss) begin
          go(0, env.cores[0].read_shared(line), line, "ReadShared");
          go(0, env.cores[0].evict_clean(line), line, "EvictClean");
        end
      end
      1: begin
        go(base, env.cores[base].read_shared(line), line, "ReadShared");
        go(base + 1, env.cores[base+1].read_shared(line), line, "ReadShared");
      end
      default: begin
        if (miss) go(base, env.cores[base].read_shared(line), line, "ReadShared");
        else go(base, env.cores[base].read_unique(line, 1'b1), line, "ReadUnique");
      end
    endcase
    addr  = crw_line_addr(line) + addr_t'(misaligned ? 12 : 8);
    reads = sb.cov.mem_reads_of(line);
    if (misaligned) ras.regs.expect_event(crw_slice_of(line));
    go(requester, env.cores[requester].atomic(addr, AtomAdd, 1'b1, 64'd3, '0), line, what);
    if (!misaligned) begin
      expect_reads(reads, line, miss, what);
      return;
    end

    // protocol error 2, logged with the operand address (section 8.2)
    ras.regs.log_error(crw_slice_of(line), ErrSrcProt, SevContained, 1'b1, addr, 1'b0, 0, 0, 1'b1,
                       8'd2);
    ras.regs.forget(crw_ref_regs::err_reg(crw_slice_of(line), crw_ref_regs::ErrAddrLoOff), 32'h3F);
    ras.settle_after_event(sb.cycle);
    env.wait_cycles(40);
    ras.check_errors(crw_slice_of(line), what);
    ras.write(crw_ref_regs::err_reg(crw_slice_of(line), crw_ref_regs::ErrStatusOff), 32'h1,
              "record cleared");
    ras.write(crw_ref_regs::IrqStatus, 32'hFFFF_FFFF, "IRQ_STATUS cleared");
  endtask

  // Atomics from a core that holds the line itself, in each state
  task atomics_from_holder();
    line_addr_t line;
    for (int state = 0; state < 4; state++) begin
      int unsigned requester;
      line = next_line();
      requester = 0;
      case (state)
        0: go(0, env.cores[0].read_shared(line), line, "ReadShared");
        1: begin
          go(0, env.cores[0].read_shared(line), line, "ReadShared");
          go(1, env.cores[1].read_shared(line), line, "ReadShared");
          requester = 1;
        end
        2: go(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
        default: begin
          go(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
          go(NoAllocFrom, env.cores[NoAllocFrom].read_shared(line), line, "ReadShared");
        end
      endcase
      go(requester, env.cores[requester].atomic(
         crw_line_addr(line) + addr_t'(16), AtomXor, 1'b0, 64'h5A5A, '0), line,
         "Atomic from a holder");
      if (env.cores[requester].state_of(line) != StI)
        sb.fail("test", $sformatf("core%0d kept line %h after its own Atomic", requester, line));
    end
  endtask

  // Every opcode against each kind of other holder and each data source
  // that the flows of sections 4.8 and 4.9 allow
  task cover_request_matrix();
    cover_start();
    for (int sharers = 0; sharers < 2; sharers++) begin
      read_behind_unique(1'b0, sharers);
      read_behind_unique(1'b1, sharers);
    end
    for (int miss = 0; miss < 2; miss++) begin
      read_behind_writeback(1'b0, miss);
      read_behind_writeback(1'b1, miss);
    end
    reads_of_unallocated_sharers();
    for (int holders = 0; holders < 3; holders++) begin
      upgrade_plain(holders);
      for (int kind = 0; kind < 3; kind++) upgrade_invalidated(holders, kind);
    end
    evictions();
    for (int holders = 0; holders < 3; holders++) begin
      for (int miss = 0; miss < 2; miss++) atomics_by_holders(holders, miss, 1'b0);
      atomics_by_holders(holders, 1'b0, 1'b1);
    end
    atomics_from_holder();
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Snoops by state held
  // ===========================================================================

  // Core 0 is left the recorded owner of the line in the given state. O and
  // S need a second holder (core 10), whose ReadShared asks no copy.
  task make_owner(line_addr_t line, moesi_e state);
    case (state)
      StM: go(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
      StO: begin
        go(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
        go(NoAllocFrom, env.cores[NoAllocFrom].read_shared(line), line, "ReadShared");
      end
      StE: go(0, env.cores[0].read_shared(line), line, "ReadShared");
      StS: begin
        go(0, env.cores[0].read_shared(line), line, "ReadShared");
        go(NoAllocFrom, env.cores[NoAllocFrom].read_shared(line), line, "ReadShared");
      end
      default: begin
        go(0, env.cores[0].read_shared(line), line, "ReadShared");
        issue(env.cores[0].silent_drop(line), "silent drop");
      end
    endcase
    if (env.cores[0].state_of(line) != state)
      sb.fail("test", $sformatf(
              "owner set-up left core0 in %s, expected %s",
              crw_state_name(
                  env.cores[0].state_of(line)
              ),
              crw_state_name(
                  state
              )
              ));
  endtask

  // The request that makes the home send this snoop to the recorded owner
  // (sections 4.8 to 4.10 and 9)
  task snoop_trigger(line_addr_t line, snp_op_e op, bit copy, moesi_e state);
    case (op)
      SnpShared: begin
        int unsigned reader;
        reader = copy ? 1 : NoAllocFrom + 1;
        go(reader, env.cores[reader].read_shared(line), line, "ReadShared");
      end
      SnpUnique: begin
        if (state inside {StO, StS}) begin
          issue(env.cores[NoAllocFrom].silent_drop(line), "silent drop");
          go(NoAllocFrom, env.cores[NoAllocFrom].read_unique(line, 1'b0), line, "ReadUnique");
        end else begin
          go(1, env.cores[1].read_unique(line, 1'b0), line, "ReadUnique");
        end
      end
      SnpOnce: begin
        env.ios[0].read(io_id(), crw_line_addr(line), 2, 1'b1);
        io_wait();
      end
      SnpInvalidate:
      go(1, env.cores[1].atomic(crw_line_addr(line) + addr_t'(32), AtomOr, 1'b1, 64'h100, '0), line,
         "Atomic");
      SnpMakeInvalid: begin
        io_write_line(1, io_id(), line);
        io_wait();
      end
      default: clean_line(line, "CLEAN_RANGE of one line");
    endcase
    env.wait_idle();
  endtask

  // Final state of a snooped core, from the answer table of section 4.7
  function moesi_e answer_state(snp_op_e op, bit copy, moesi_e held);
    if (held == StI) return StI;
    case (op)
      SnpShared: return (!copy && crw_is_dirty(held)) ? StO : StS;
      SnpOnce:   return held;
      SnpClean:  return StS;
      default:   return StI;
    endcase
  endfunction

  // Every snoop against a recorded owner in each state
  task cover_snoop_states();
    snp_op_e ops[$];
    moesi_e states[$];
    ras.start();
    ras.part_set(NoAllocPart, 32'h0000_FFFF);
    for (int core = NoAllocFrom; core < MaxCores; core++)
      env.cores[core].part = part_id_t'(NoAllocPart);
    log_all();
    ops    = '{SnpShared, SnpShared, SnpUnique, SnpOnce, SnpInvalidate, SnpMakeInvalid, SnpClean};
    states = '{StM, StO, StE, StS, StI};
    foreach (ops[index]) begin
      foreach (states[state]) begin
        line_addr_t      line;
        longint unsigned started;
        core_vec_t       targets;
        bit              copy;
        string           what;
        copy = (index == 0);
        what = $sformatf(
            "%s%s to an owner in %s",
            ops[index].name(),
            ops[index] == SnpShared ? (copy ? " copy=1" : " copy=0") : "",
            crw_state_name(
                states[state]
            )
        );
        line = next_line();
        make_owner(line, states[state]);
        started = sb.cycle;
        snoop_trigger(line, ops[index], copy, states[state]);
        targets = snooped(line, ops[index], started);
        if (!targets[0]) sb.fail("test", $sformatf("%s: core0 not snooped", what));
        if (env.cores[0].state_of(line) != answer_state(ops[index], copy, states[state])) begin
          sb.fail("test", $sformatf(
                  "%s: core0 left in %s, expected %s",
                  what,
                  crw_state_name(
                      env.cores[0].state_of(line)
                  ),
                  crw_state_name(
                      answer_state(ops[index], copy, states[state])
                  )
                  ));
        end
      end
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Snoops crossing a WriteBack
  // ===========================================================================

  // Core 0 holds the line in M and sends its WriteBack after the snoop has
  // reached it but before it answers, so the WriteBack waits for its DBID
  // behind the snooping transaction and the answer comes from the
  // writeback buffer (section 4.13)
  task cross_before_dbid(snp_op_e op, bit copy);
    line_addr_t      line;
    longint unsigned seen;
    longint unsigned crossed;
    bit              ended;
    string           what;
    what = $sformatf(
        "%s%s crossing a WriteBack",
        op.name(),
        (op == SnpShared) ? (copy ? " copy=1" : " copy=0") : ""
    );
    line = next_line();
    go(0, env.cores[0].read_unique(line, 1'b1), line, "ReadUnique");
    seen    = env.cores[0].snoops_seen;
    crossed = env.cores[0].crossings;
    env.cores[0].snoop_extra = AnswerHold;
    ended = 0;
    fork
      begin
        snoop_trigger(line, op, copy, StM);
        ended = 1;
      end
    join_none
    wait_snooped(0, seen, what);
    issue(env.cores[0].write_back(line) >= 0, what);
    wait (ended);
    env.wait_idle();
    env.cores[0].snoop_extra = 0;
    if (env.cores[0].crossings == crossed)
      sb.fail("test", $sformatf("%s: the answer did not come from the writeback buffer", what));
  endtask

  // A back-invalidation after the DBID of a WriteBack whose WriteData is
  // held. The line's filter entry has one present core and every other
  // entry of its set two, so it is the victim of the 17th line.
  task cross_after_dbid();
    line_addr_t      lines      [$];
    int unsigned     set;
    int              index;
    longint unsigned dbid_cycle;
    core_vec_t       seen;
    set = rng.below(4096);
    for (int line = 0; line < 17; line++) lines.push_back(env.line_in_sf_set(6, set));
    go(0, env.cores[0].read_unique(lines[0], 1'b1), lines[0], "ReadUnique");
    for (int line = 1; line < 16; line++) begin
      go(2, env.cores[2].read_shared(lines[line]), lines[line], "ReadShared");
      go(3, env.cores[3].read_shared(lines[line]), lines[line], "ReadShared");
    end
    env.cores[0].wdata_extra = 400;
    index = env.cores[0].write_back(lines[0]);
    issue(index >= 0, "WriteBack");
    while (env.cores[0].txns[index].phase != crw_core_bfm::TxDataOut) @(posedge env.vif.clk);
    dbid_cycle = sb.cycle;
    env.cores[0].wdata_extra = 0;
    go(1, env.cores[1].read_shared(lines[16]), lines[16], "ReadShared");
    seen = '0;
    foreach (env.cores[0].snoop_log[entry]) begin
      if (env.cores[0].snoop_log[entry].line == lines[0] &&
          env.cores[0].snoop_log[entry].op == SnpInvalidate &&
          env.cores[0].snoop_log[entry].cycle > dbid_cycle &&
          env.cores[0].snoop_log[entry].cycle < dbid_cycle + 400)
        seen[0] = 1'b1;
    end
    if (!seen[0])
      sb.fail("test", "no back-invalidation reached core 0 between its DBID and its WriteData");
    env.wait_idle();
  endtask

  task cover_crossings();
    snp_op_e ops[$];
    ras.start();
    ras.part_set(NoAllocPart, 32'h0000_FFFF);
    for (int core = NoAllocFrom; core < MaxCores; core++)
      env.cores[core].part = part_id_t'(NoAllocPart);
    log_all();
    ops = '{SnpShared, SnpShared, SnpUnique, SnpOnce, SnpInvalidate, SnpMakeInvalid, SnpClean};
    foreach (ops[index]) cross_before_dbid(ops[index], index == 0);
    cross_after_dbid();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Retry and Grant
  // ===========================================================================

  // Every opcode retried in its pool. The general pool of slice 5 is held by
  // slow misses while 16 cores each add three more reads, so the last Grants
  // come more than 16 Grants after their Retry (section 4.15 allows 16k for
  // the k-th).
  task cover_flow_waits();
    localparam int unsigned Slice = 5;
    line_addr_t shared_line;
    line_addr_t clean_line_e;
    line_addr_t dirty_line;
    env.start();
    shared_line  = env.line_in_slice(Slice);
    clean_line_e = env.line_in_slice(Slice);
    dirty_line   = env.line_in_slice(Slice);
    go(14, env.cores[14].read_shared(shared_line), shared_line, "ReadShared");
    go(15, env.cores[15].read_shared(shared_line), shared_line, "ReadShared");
    go(13, env.cores[13].read_shared(clean_line_e), clean_line_e, "ReadShared");
    go(12, env.cores[12].read_unique(dirty_line, 1'b1), dirty_line, "ReadUnique");

    // general pool
    env.mems[Slice].extra_latency = 600;
    for (int core = 0; core < 8; core++) begin
      for (int index = 0; index < 4; index++)
      issue(env.cores[core].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    end
    env.wait_cycles(80);
    issue(env.cores[8].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    issue(env.cores[9].read_unique(env.line_in_slice(Slice), 1'b1) >= 0, "ReadUnique");
    issue(env.cores[14].clean_unique(shared_line, 1'b1) >= 0, "CleanUnique");
    issue(env.cores[11].atomic(crw_line_addr(env.line_in_slice(Slice)), AtomAdd, 1'b1, 64'd1, '0
          ) >= 0, "Atomic");
    for (int round = 0; round < 3; round++) begin
      foreach (env.cores[core])
      issue(env.cores[core].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    end
    env.wait_cycles(150);
    env.mems[Slice].extra_latency = 0;
    env.wait_idle();
    if (sb.worst_grant_wait <= 16)
      sb.fail("test", $sformatf("worst Grant wait %0d, expected more than 16", sb.worst_grant_wait
              ));

    // writeback pool
    hold_writeback_pool(Slice, 0, 400);
    issue(env.cores[12].write_back(dirty_line) >= 0, "WriteBack");
    issue(env.cores[13].evict_clean(clean_line_e) >= 0, "EvictClean");
    env.wait_idle();
    if (env.cores[12].retries == 0 || env.cores[13].retries == 0)
      sb.fail("test", "the WriteBack or the EvictClean was not retried");
    expect_eq(sb.grants_seen[Slice][PoolGen], sb.retries_seen[Slice][PoolGen],
              "general Grants against Retries");
    expect_eq(sb.grants_seen[Slice][PoolWb], sb.retries_seen[Slice][PoolWb],
              "writeback Grants against Retries");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Atomic operations
  // ===========================================================================

  // Operand and compare value that change, or keep, the old value
  function bit atomic_operands(atom_op_e op, logic dw, logic [63:0] old_value, bit change,
                               output logic [63:0] operand, output logic [63:0] compare);
    logic [63:0] mask;
    logic [63:0] values[$];
    mask = dw ? '1 : 64'hFFFF_FFFF;
    old_value &= mask;
    values = '{old_value, ~old_value & mask, 64'd0, mask, 64'd1, (mask >> 1) + 64'd1, mask >> 1};
    foreach (values[first_index]) begin
      foreach (values[second_index]) begin
        logic [63:0] result;
        result = crw_ref_model::atom_alu(op, dw, old_value, values[first_index],
                                         values[second_index]) & mask;
        if ((result != old_value) == change) begin
          operand = values[first_index];
          compare = values[second_index];
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // Every operation at both widths, changing and keeping the operand, on a
  // line in the LLC and on a line that only memory holds
  task cover_atomic_sweep();
    atom_op_e   ops  [$];
    line_addr_t lines[2];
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
    env.start();
    lines[0] = next_line();
    go(0, env.cores[0].read_shared(lines[0]), lines[0], "ReadShared");
    go(0, env.cores[0].evict_clean(lines[0]), lines[0], "EvictClean");
    lines[1] = next_line();
    foreach (ops[index]) begin
      for (int dw = 0; dw < 2; dw++) begin
        for (int change = 0; change < 2; change++) begin
          foreach (lines[which]) begin
            longint unsigned        reads;
            logic            [63:0] old_value;
            logic            [63:0] operand;
            logic            [63:0] compare;
            line_t                  value;
            value     = env.ref_model.value_of(lines[which]);
            old_value = value[127:64];
            if (!atomic_operands(ops[index], dw, old_value, change, operand, compare)) begin
              sb.info($sformatf(
                      "no operand of %s that %s %h",
                      ops[index].name(),
                      change ? "changes" : "keeps",
                      old_value
                      ));
              continue;
            end
            reads = sb.cov.mem_reads_of(lines[which]);
            go(5, env.cores[5].atomic(
               crw_line_addr(lines[which]) + addr_t'(8), ops[index], dw, operand, compare),
               lines[which], "Atomic");
            expect_reads(reads, lines[which], which == 1, $sformatf("Atomic %s", ops[index].name()
                         ));
          end
        end
      end
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Filter tag double-bit error
  // ===========================================================================

  // Two flips in the tag word of a filter entry, found by the scrubber, are
  // logged uncontained with set and way, and the entry is invalidated
  // (section 8.1). The holder drops its clean line first, so the entry only
  // over-reports and its loss leaves no core unrecorded.
  task cover_filter_tag_ue();
    localparam int unsigned Slice = 6;
    localparam int unsigned Set = 93;
    line_addr_t                 line;
    int                         ram;
    int unsigned                bits [$];
    int unsigned                list [$];
    crw_ram_fault_pkg::change_t found[$];
    crw_tests_ras::xfer_t       xfer;
    cover_start();
    line = env.line_in_sf_set(Slice, Set);

    // the two lowest bits that the new entry sets lie in the SECDED word of its tag
    rams_of_depth(CrwCfgFull.SfSets, list);
    snapshot_rams(list);
    go(1, env.cores[1].read_shared(line), line, "ReadShared");
    env.wait_idle();
    diff_rams(list, found);
    ram = -1;
    foreach (found[index]) begin
      if (found[index].row != Set || (ram >= 0 && found[index].ram != ram)) continue;
      ram = found[index].ram;
      bits.push_back(found[index].bit_index);
    end
    bits.sort();
    if (ram < 0 || bits.size() < 2) begin
      sb.fail("test", $sformatf(
              "filter row %0d changed in %0d bits for the new entry", Set, bits.size()));
      return;
    end
    issue(env.cores[1].silent_drop(line), "silent drop");
    ras.regs.expect_event(Slice);
    flip_ram(ram, Set, bits[0]);
    flip_ram(ram, Set, bits[1]);

    ras.write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    ras.write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * (Set + 8) + 200);
    ras.write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    env.wait_idle();
    ras.regs.log_error(Slice, ErrSrcSf, SevUncontained, 1'b0, '0, 1'b0, 0, 0, 1'b0, 8'h00);
    ras.settle_after_event(sb.cycle);
    env.wait_cycles(40);
    ras.check_errors(Slice, "filter tag double-bit error found by the scrubber");
    ras.apb_read(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrLocOff), xfer);
    if (xfer.data[11:0] != 12'(Set))
      sb.fail("test", $sformatf("ERR_LOC set %0d, expected filter set %0d", xfer.data[11:0], Set));
    ras.apb_read(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrSyndOff), xfer);
    if (xfer.data[7:0] == 8'h00) sb.fail("test", "ERR_SYND 0 for a filter tag double-bit error");

    // the line is served again from the LLC or memory
    go(2, env.cores[2].read_unique(line, 1'b1), line, "ReadUnique");
    ras.write(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrStatusOff), 32'h1, "record cleared");
    ras.write(crw_ref_regs::IrqStatus, 32'hFFFF_FFFF, "IRQ_STATUS cleared");
    env.drain();
    env.readback();
  endtask

  // A tag double-bit error on a clean way, alone in its record: the
  // scrubber invalidates the way, logs it contained with set and way, and
  // the line is read again from memory (section 8.1)
  task cover_tag_ue_clean();
    localparam int unsigned Slice = 3;
    localparam int unsigned Set = 120;
    line_addr_t lines[$];
    ras.start();
    ras.fill_set(0, Slice, Set, 1, 1'b0, lines);
    ras.regs.expect_event(Slice);
    ras.plant_tag(Slice, Set, 0, 3, 4, 2);
    ras.write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    ras.write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * (Set + 8) + 200);
    ras.write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    env.wait_idle();
    ras.regs.log_error(Slice, ErrSrcTag, SevContained, 1'b0, '0, 1'b1, Set, 0, 1'b0, 8'h00);
    ras.settle_after_event(sb.cycle);
    env.wait_cycles(40);
    ras.check_errors(Slice, "tag double-bit error on a clean way found by the scrubber");
    ras.part_read(1, lines[0], 1, "line whose way the scrubber invalidated");
    ras.write(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrStatusOff), 32'h1, "record cleared");
    ras.write(crw_ref_regs::IrqStatus, 32'hFFFF_FFFF, "IRQ_STATUS cleared");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // I/O burst shapes
  // ===========================================================================

  // One write and then one read of a shape, each checked by the reference
  // once the other has finished. Malformed shapes end in SLVERR and write
  // nothing.
  task io_shape(burst_t shape, int unsigned index);
    addr_t    region;
    addr_t    addr;
    beat_t    data   [$];
    beat_be_t strb   [$];
    bit       user   [$];
    region = io_region(256);
    addr   = region + addr_t'(shape.offset);
    io_beats(shape.beats, 60, data, strb);
    env.ios[index%2].write_burst(axi_id_t'(index % 64), addr, shape.size, shape.burst, 1'b0, data,
                                 strb, user);
    io_wait();
    env.ios[1-index%2].read_burst(axi_id_t'(index % 64), addr, shape.beats, shape.size, shape.burst,
                                  1'b0);
    io_wait();
  endtask

  // Every burst type at every AxSIZE, and every burst type at every length
  // group of the cover point, on both directions. Reserved bursts, sizes
  // above 32 bytes, WRAP of 1 or more than 16 beats and FIXED of more than
  // 16 beats are malformed (section 5.1).
  task cover_io_shapes();
    burst_t          shapes    [$];
    int unsigned     lengths   [$];
    int unsigned     malformed;
    longint unsigned slverr;
    env.start();
    lengths = '{1, 2, 4, 16, 200, 256};
    for (int burst = 0; burst < 4; burst++) begin
      for (int size = 0; size < 8; size++) begin
        int unsigned beats;
        beats = (burst == int'(AxiBurstWrap)) ? 4 : 3;
        shapes.push_back(burst_of(
                         axi_burst_e'(burst), 3'(size), beats, (size > 5) ? 0 : (1 << size) * 3));
      end
      foreach (lengths[index]) begin
        shapes.push_back(
            burst_of(axi_burst_e'(burst), (lengths[index] > 16) ? 3'd4 : 3'd5, lengths[index], 'h40
            ));
      end
    end
    malformed = 0;
    foreach (shapes[index]) begin
      if (crw_axi_master::malformed_shape(
              addr_t'(shapes[index].offset),
              shapes[index].beats,
              shapes[index].size,
              shapes[index].burst
          ))
        malformed++;
    end
    slverr = env.ios[0].slverr_beats + env.ios[1].slverr_beats;
    foreach (shapes[index]) io_shape(shapes[index], index);
    sb.info($sformatf("%0d burst shapes, %0d of them malformed", shapes.size(), malformed));
    expect_at_least(env.ios[0].b_seen + env.ios[1].b_seen, shapes.size(), "write bursts answered");
    expect_at_least(env.ios[0].slverr_beats + env.ios[1].slverr_beats - slverr, malformed,
                    "SLVERR beats and B of malformed bursts");
    env.drain();
    env.readback();
  endtask
endclass
