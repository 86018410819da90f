// =============================================================================
// crw_tests_rules.svh : Directed tests of release rules at the ports
// =============================================================================

class crw_tests_rules extends crw_tests_ras;
  typedef crw_ram_fault_pkg::change_t change_t;

  // Line buffers of a slice, as rows x bits of their RAM models. The ingress
  // row holds 64 SECDED(13,8) bytes and one SECDED(40,33) word of enables and
  // poison per beat, and the read buffer is one RAM per beat.
  localparam int unsigned IbufLines    = 48;
  localparam int unsigned IbufWidth    = 912;
  localparam int unsigned RbufLines    = 32;
  localparam int unsigned WbufLines    = 16;
  localparam int unsigned MemBufWidth  = 576;
  localparam int unsigned MemBeatBits  = 288;

  // Merge buffer WriteData files, one per beat, of four SECDED(80,72) words
  // that each hold 64 data bits and their eight enables
  localparam int unsigned MbufEntries  = 4;
  localparam int unsigned MbufBeatBits = 320;
  localparam int unsigned MbufWordBits = 80;

  // Errors reach the registers within 32 cycles of detection, and a message
  // is allowed this many cycles from its core port to its slice
  localparam int unsigned LogLatency   = 32;
  localparam int unsigned Transit      = 16;

  // A disabled core's waits end within 16 cycles of its SNP_DISABLE bit
  localparam int unsigned ReleaseLimit = 16;

  // Partition that allocates on private eviction only
  localparam int unsigned ForwardPart  = 2;

  // Partitions of the hint and stream steps, and the core that probes the LLC
  localparam int unsigned HintPart     = 4;
  localparam int unsigned ProbePart    = 5;
  localparam int unsigned StreamPart   = 6;
  localparam int unsigned HintProbe    = 9;

  crw_tests_coh    coh;
  bit              monitor_on;
  longint unsigned prot_sent  [$];
  longint unsigned poll_cycle [$];
  int unsigned     poll_count [$];

  function new(crw_env env, crw_tests tests);
    super.new(env, tests);
    coh = new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "owed_poison_two_requests":          owed_poison_two_requests();
      "atomic_visibility_aw_backpressure": atomic_visibility_aw_backpressure();
      "readonce_hint":                     readonce_hint();
      "prot_granted_unreserved":           prot_granted_unreserved();
      "snp_prot_overload":                 snp_prot_overload();
      "retry_release_rate":                retry_release_rate();
      "sf_safe_form_own_pass":             sf_safe_form_own_pass();
      "compack_id_reuse":                  compack_id_reuse();
      "compack_reuse_ahead":               compack_reuse_ahead();
      "linebuf_ingress_errors":            linebuf_ingress_errors();
      "linebuf_mem_read_errors":           linebuf_mem_read_errors();
      "linebuf_mem_write_errors":          linebuf_mem_write_errors();
      "linebuf_merge_errors":              linebuf_merge_errors();
      "flush_under_traffic":               flush_under_traffic();
      default:                             found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task read_reg(reg_addr_t addr, output reg_data_t value);
    xfer_t xfer;
    apb_read(addr, xfer);
    value = xfer.data;
  endtask

  task clear_record(int unsigned slice);
    write(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), 32'h1, "record cleared");
    write(crw_ref_regs::IrqStatus, 32'hFFFF_FFFF, "IRQ_STATUS cleared");
  endtask

  task wait_sent(int unsigned core, int index);
    while (env.cores[core].txns[index].phase == crw_core_bfm::TxQueued) @(posedge env.vif.clk);
  endtask

  task wait_core_limit(int unsigned core, int unsigned limit, string what);
    int unsigned guard;
    guard = 0;
    while (!env.cores[core].idle() && guard < limit) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (!env.cores[core].idle())
      sb.fail("test", $sformatf("%s: core%0d still busy after %0d cycles", what, core, limit));
  endtask

  function void rams_of(string kind, int slice, int unsigned depth, int unsigned width,
                        output int unsigned list[$]);
    list.delete();
    for (int unsigned index = 0; index < crw_ram_fault_pkg::ram_count(); index++) begin
      crw_ram_fault_pkg::ram_info_t info;
      info = crw_ram_fault_pkg::ram_info(index);
      if (info.kind == kind && info.slice == slice && info.depth == depth &&
          (width == 0 || info.width == width))
        list.push_back(index);
    end
  endfunction

  // The one line buffer RAM of a slice with this shape, or -1
  function int buffer_ram(int unsigned slice, int unsigned depth, int unsigned width, string what);
    int unsigned list[$];
    rams_of("buf", slice, depth, width, list);
    if (list.size() != 1) begin
      sb.fail("test", $sformatf(
              "%s: %0d RAM models of %0d x %0d in slice %0d, expected 1",
              what,
              list.size(),
              depth,
              width,
              slice
              ));
      return -1;
    end
    return int'(list[0]);
  endfunction

  // The beat 0 RAM of a buffer built one RAM per beat, whose instance path
  // sorts first, or -1
  function int beat_ram(int unsigned slice, int unsigned depth, int unsigned width, string what);
    int unsigned list[$];
    rams_of("buf", slice, depth, width, list);
    if (list.size() == 2 && crw_ram_fault_pkg::ram_info(list[1]).path <
                            crw_ram_fault_pkg::ram_info(list[0]).path)
      list.reverse();
    if (list.size() != 2) begin
      sb.fail("test", $sformatf(
              "%s: %0d RAM models of %0d x %0d in slice %0d, expected 2",
              what,
              list.size(),
              depth,
              width,
              slice
              ));
      return -1;
    end
    return int'(list[0]);
  endfunction

  // Poll one RAM until rows differ from its snapshot, and return each
  // changed row with its lowest changed bit. Fewer than required rows fail.
  task wait_rows(int ram, int unsigned wanted, int unsigned required, int unsigned limit,
                 output int unsigned rows[$], output int unsigned lowest[$]);
    int unsigned list  [$];
    change_t     found [$];
    bit          seen  [int unsigned];
    int unsigned guard;
    rows.delete();
    lowest.delete();
    if (ram < 0) return;
    list.push_back(ram);
    guard = 0;
    do begin
      @(posedge env.vif.clk);
      guard++;
      coh.diff_rams(list, found);
      rows.delete();
      lowest.delete();
      seen.delete();
      foreach (found[index]) begin
        if (seen.exists(found[index].row)) continue;
        seen[found[index].row] = 1;
        rows.push_back(found[index].row);
        lowest.push_back(found[index].bit_index);
      end
    end while (rows.size() < wanted && guard < limit);
    if (rows.size() < required)
      sb.fail("test", $sformatf(
              "%0d rows of %s were written within %0d cycles, expected %0d",
              rows.size(),
              crw_ram_fault_pkg::ram_info(ram).path,
              limit,
              required
              ));
  endtask

  // A single flip at the lowest written bit, or a double flip in the word
  // that holds bits 0 and 1 of the row when that word was written
  task plant_buffer(int ram, int unsigned row, int unsigned written, int unsigned word_bits,
                    bit twice);
    int unsigned first;
    if (ram < 0) return;
    first = (written < word_bits) ? 0 : written;
    coh.flip_ram(ram, row, twice ? first - first % word_bits : written);
    if (twice) coh.flip_ram(ram, row, first - first % word_bits + 1);
  endtask

  function int unsigned count_of(reg_data_t value, bit uncorrected);
    return uncorrected ? value[31:16] : value[15:0];
  endfunction

  // ===========================================================================
  // Owed poison after a forwarded read
  // ===========================================================================

  // A possibly dirty tag double-bit error is found by the filter pass of a
  // ReadUnique whose data the owner forwards. The owner's copy is current, so
  // that read is served unpoisoned (interface section 8.1).
  // Reads of other lines of the slice then reuse every general tracker, and
  // none of them may be delivered poisoned.
  task owed_poison_two_requests();
    localparam int unsigned Slice = 5;
    localparam int unsigned Set = 777;
    localparam int unsigned Owner = 2;
    localparam int unsigned Reader = 9;
    localparam int unsigned PerCore = 8;
    line_addr_t          lines  [$];
    line_addr_t          hits   [$];
    line_addr_t          misses [$];
    line_addr_t          line;
    crw_core_bfm::done_t done;
    int unsigned         served;
    start();

    // clean LLC lines of the slice for the later hits
    for (int core = 10; core < 16; core++) begin
      for (int index = 0; index < PerCore; index++) begin
        hits.push_back(env.line_in_slice(Slice));
        issue(env.cores[core].read_shared(hits[$]) >= 0, "ReadShared");
      end
    end
    env.wait_idle();
    foreach (hits[index])
      issue(env.cores[10+index/PerCore].evict_clean(hits[index]) >= 0, "EvictClean");
    env.wait_idle();
    for (int index = 0; index < 6 * PerCore; index++) misses.push_back(env.line_in_slice(Slice));

    // dirty LLC way 0 of the set, then held M by the owner
    fill_set(0, Slice, Set, 1, 1'b1, lines);
    line = lines[0];
    issue(env.cores[Owner].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(Owner);
    env.wait_cycles(20);
    env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(Slice);
    plant_tag(Slice, Set, 0, 1, 2, 2);

    env.cores[Reader].record = 1;
    issue(env.cores[Reader].read_unique(line, 1'b0) >= 0, "ReadUnique");
    wait_core(Reader);
    done = env.cores[Reader].done_q.pop_front();
    env.cores[Reader].record = 0;
    if (done.data_src != node_id_t'(Owner))
      sb.fail(
          "test", $sformatf(
          "the ReadUnique was served by node %0d, not forwarded by core %0d", done.data_src, Owner
          ));
    if (done.poison != 2'b00)
      sb.fail("test",
              "the read that the owner forwarded in the erroring pass was served poisoned");
    regs.log_error(Slice, ErrSrcTag, SevUncontained, 1'b0, '0, 1'b1, Set, 0, 1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(Slice, "double-bit tag error found by a forwarded read");

    // back-to-back hits and misses of other lines of the slice
    for (int core = 10; core < 16; core++) env.cores[core].record = 1;
    begin
      int unsigned next_hit;
      int unsigned next_miss;
      next_hit  = 0;
      next_miss = 0;
      while (next_hit < hits.size() || next_miss < misses.size()) begin
        @(posedge env.vif.clk);
        for (int core = 10; core < 16; core++) begin
          if (env.cores[core].busy >= 4) continue;
          if (next_hit < hits.size() && env.cores[core].read_shared(hits[next_hit]) >= 0)
            next_hit++;
          if (next_miss < misses.size() && env.cores[core].read_shared(misses[next_miss]) >= 0)
            next_miss++;
        end
      end
    end
    env.wait_idle();
    served = 0;
    for (int core = 10; core < 16; core++) begin
      foreach (env.cores[core].done_q[index]) begin
        served++;
        if (env.cores[core].done_q[index].poison != 2'b00)
          sb.fail("test", $sformatf(
                  "read of line %h by core%0d, after the poisoned read, delivered with poison %b",
                  env.cores[core].done_q[index].line,
                  core,
                  env.cores[core].done_q[index].poison
                  ));
      end
      env.cores[core].done_q.delete();
      env.cores[core].record = 0;
    end
    sb.info($sformatf("%0d reads of other lines of slice %0d after the poisoned read", served, Slice
            ));
    expect_eq(served, hits.size() + misses.size(), "reads completed after the poisoned read");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Atomic result visibility under AW backpressure
  // ===========================================================================

  // An atomic misses the LLC while memory refuses every AW. In the cycle
  // after its CompData a core and an I/O port read the line together, and
  // both must see the result, however long the memory write waits.
  task atomic_visibility_aw_backpressure();
    localparam int unsigned Slice = 3;
    localparam int unsigned Rounds = 4;
    localparam int unsigned Hold = 400;
    start();
    for (int round = 0; round < Rounds; round++) begin
      line_addr_t      line;
      addr_t           addr;
      longint unsigned checked;
      line = env.line_in_slice(Slice);
      addr = crw_line_addr(line) | addr_t'(8 * round);
      env.mems[Slice].hold_aw = 1'b1;
      issue(env.cores[2].atomic(addr, AtomAdd, 1'b1, 64'h1111 + round, '0) >= 0, "Atomic");
      wait_core(2);

      checked = env.ios[0].beats_checked;
      issue(env.cores[6].read_shared(line) >= 0, "ReadShared");
      env.ios[0].read(6'(round), crw_line_addr(line), 2, 1'b1);
      env.wait_cycles(Hold);
      env.mems[Slice].hold_aw = 1'b0;
      env.wait_idle();
      if (env.cores[6].state_of(line) == StI) begin
        sb.fail("test", $sformatf("round %0d: core 6 holds no copy of line %h", round, line));
      end else if (env.cores[6].cache[line].data !== env.ref_model.value_of(line)) begin
        sb.fail("test", $sformatf(
                "round %0d: core 6 read version %0d of line %h, the atomic's result is version %0d",
                round,
                env.ref_model.version_seen(
                    line, env.cores[6].cache[line].data
                ),
                line,
                env.ref_model.version_of(
                    line
                )
                ));
      end
      if (env.ios[0].beats_checked < checked + 2)
        sb.fail("test", $sformatf("round %0d: the I/O read of line %h was not checked", round, line
                ));
      if (env.mems[Slice].peek(line) !== env.ref_model.value_of(line))
        sb.fail("test", $sformatf(
                "round %0d: memory lacks the atomic's result for line %h", round, line));
      issue(env.cores[6].silent_drop(line), "silent drop");
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // ReadOnce and the private-resident hint
  // ===========================================================================

  // Ways 0 to 2 of one set are the only ones that HintPart allocates into.
  // Way 0 holds the line under test, way 1 a line hit and then evicted by its
  // core, so its hint is clear, and way 2 a line installed last and kept by a
  // core. Both hits leave RRPV 0, so the next install replaces way 2 and ages
  // ways 0 and 1 alike. The install after it then finds them with the same
  // RRPV and takes way 0 on the tie, unless the hint of way 0 is set, which
  // sends it to way 1. Steps wait for the slice to go idle, so no way is
  // locked when a victim is chosen.
  task hint_victim(int unsigned slice, int unsigned set, bit by_core, string what);
    line_addr_t      lines[$];
    line_addr_t      fresh;
    longint unsigned reads;
    fill_set(0, slice, set, 2, 1'b0, lines);

    // way 2 installed and kept
    fresh = env.line_in_set(slice, set);
    issue(env.cores[1].read_shared(fresh) >= 0, "ReadShared");
    wait_core(1);

    // hits of ways 1 and 0
    reads = mem_reads();
    issue(env.cores[2].read_shared(lines[1]) >= 0, "ReadShared");
    wait_core(2);
    issue(env.cores[2].evict_clean(lines[1]) >= 0, "EvictClean");
    wait_core(2);
    if (by_core) begin
      issue(env.cores[3].read_shared(lines[0]) >= 0, "ReadShared");
      wait_core(3);
    end else begin
      io_read_line(0, lines[0]);
    end
    env.wait_cycles(20);
    expect_eq(mem_reads() - reads, 0, $sformatf("%s: memory reads of the two hits", what));

    // aging install, then the install that the hint decides
    for (int core = 4; core < 6; core++) begin
      fresh = env.line_in_set(slice, set);
      issue(env.cores[core].read_shared(fresh) >= 0, "ReadShared");
      wait_core(core);
      env.wait_cycles(20);
    end

    // The core that holds the way 0 line gives it up first, because a read
    // of a held line can be served by its holder whether or not the LLC has it
    if (by_core) begin
      issue(env.cores[3].evict_clean(lines[0]) >= 0, "EvictClean");
      wait_core(3);
      env.wait_cycles(20);
    end
    part_read(HintProbe, lines[0], by_core ? 0 : 1, $sformatf("%s: read of the way 0 line", what));
    part_read(HintProbe, lines[1], by_core ? 1 : 0, $sformatf("%s: read of the way 1 line", what));
  endtask

  // A core's hit sets the hint and moves the victim to way 1, and a ReadOnce
  // hit must leave it clear, so the victim stays in way 0
  task readonce_hint();
    localparam int unsigned Slice = 1;
    start();
    part_set(HintPart, 32'h0001_0007);
    part_set(ProbePart, 32'h0000_FFFF);
    for (int core = 0; core < 6; core++) env.cores[core].part = 3'(HintPart);
    env.cores[HintProbe].part = 3'(ProbePart);
    hint_victim(Slice, 1501, 1'b1, "core hit");
    hint_victim(Slice, 1500, 1'b0, "ReadOnce hit");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Protocol errors
  // ===========================================================================

  // A ReadShared sent with granted set while the core holds no reservation
  // is logged with code 5 and then served as a new request, once into an
  // idle pool and once into a full pool, where it is retried and granted
  task prot_granted_unreserved();
    localparam int unsigned Slice = 6;
    localparam int unsigned Core = 12;
    line_addr_t      line;
    int              index;
    longint unsigned retries;
    start();
    env.cores[Core].record = 1;
    for (int round = 0; round < 2; round++) begin
      string what;
      what = round == 0 ? "granted set, idle pool" : "granted set, full pool";
      if (round == 1) tests.fill_general_pool(Slice, CrwCfgFull.TrkGen);
      line = env.line_in_slice(Slice);
      retries = env.cores[Core].retries;
      regs.expect_event(Slice);
      index = env.cores[Core].read_shared(line);
      issue(index >= 0, "ReadShared");
      env.cores[Core].txns[index].granted = 1'b1;
      wait_sent(Core, index);
      env.cores[Core].txns[index].granted = 1'b0;
      wait_core_limit(Core, 4000, what);
      if (round == 1 && env.cores[Core].retries == retries)
        sb.fail("test", $sformatf(
                "%s: the request was not retried, so the case was not exercised", what));
      tests.check_done(Core, ReqReadShared, StE, what);
      regs.log_error(Slice, ErrSrcProt, SevContained, 1'b1, crw_line_addr(line), 1'b0, 0, 0, 1'b1,
                     8'd5);
      settle_after_event(sb.cycle);
      env.wait_cycles(40);
      check_errors(Slice, what);
      clear_record(Slice);
      env.wait_idle();
    end
    env.cores[Core].record = 0;
    env.drain();
    env.readback();
  endtask

  // Send cycles of protocol-error messages to one slice, seen at the ports
  task watch_prot(int unsigned slice);
    while (monitor_on) begin
      @(posedge env.vif.clk);
      for (int core = 0; core < MaxCores; core++) begin
        port_in_t port;
        port = env.vif.core_in[core];
        if (port.rsp_valid && port.rsp.op == RspSnpResp && port.rsp.tgt == slice_node(3'(slice)))
          prot_sent.push_back(sb.cycle);
        if (port.req_valid && port.req.op == ReqAtomic && crw_slice_of(
                port.req.addr[AddrWidth-1:LineOffWidth]
            ) == slice)
          prot_sent.push_back(sb.cycle);
      end
    end
  endtask

  task poll_prot(int unsigned slice);
    while (monitor_on) begin
      xfer_t xfer;
      apb_read(crw_ref_regs::err_count(slice, ErrSrcProt), xfer);
      poll_cycle.push_back(xfer.finished);
      poll_count.push_back(xfer.data[31:16]);
    end
  endtask

  // SnpResp that no tracker expects, one per cycle from cores 0 to 7 in turn,
  // together with a misaligned atomic every two cycles from cores 8 to 15,
  // which is the most the slice's links carry. Each error must be counted
  // within 32 cycles of its detection, taken as its send cycle plus Transit.
  // The record must hold the first error of a burst, which is sent alone.
  task snp_prot_overload();
    localparam int unsigned Slice = 2;
    localparam int unsigned Cycles = 300;
    localparam int unsigned Bursts = 2;
    reg_data_t status;
    reg_data_t value;
    start();
    regs.expect_event(Slice);
    for (int burst = 0; burst < Bursts; burst++) begin
      int unsigned base;
      int unsigned sent;
      int unsigned worst;
      int unsigned late;
      line_addr_t  first_line;
      addr_t       first_addr;
      read_reg(crw_ref_regs::err_count(Slice, ErrSrcProt), value);
      base = value[31:16];
      prot_sent.delete();
      poll_cycle.delete();
      poll_count.delete();
      monitor_on = 1;
      fork
        watch_prot(Slice);
        poll_prot(Slice);
      join_none

      // the first error of the burst alone: an atomic, then a SnpResp
      first_line = env.line_in_slice(Slice);
      first_addr = crw_line_addr(first_line) | 48'h3;
      if (burst == 0) begin
        issue(env.cores[8].atomic(first_addr, AtomAdd, 1'b1, 64'h1, '0) >= 0, "Atomic");
      end else begin
        rsp_flit_t rsp;
        rsp = '0;
        rsp.op = RspSnpResp;
        rsp.src = node_id_t'(0);
        rsp.tgt = slice_node(3'(Slice));
        rsp.dbid = dbid_t'(5);
        rsp.state = StI;
        env.cores[0].push_rsp(rsp, -1);
      end
      env.wait_cycles(100);

      for (int cycle = 0; cycle < Cycles; cycle++) begin
        rsp_flit_t rsp;
        rsp = '0;
        rsp.op = RspSnpResp;
        rsp.src = node_id_t'(cycle % 8);
        rsp.tgt = slice_node(3'(Slice));
        rsp.txn = txn_id_t'(cycle);
        rsp.dbid = dbid_t'(cycle % CrwCfgFull.TrkGen);
        rsp.state = StI;
        env.cores[cycle%8].push_rsp(rsp, -1);
        if (cycle % 2 == 0) begin
          line_addr_t line;
          line = env.line_in_slice(Slice);
          issue(env.cores[8+(cycle/2)%8].atomic(
                crw_line_addr(line) | 48'h5, AtomAdd, 1'b1, 64'h1, '0) >= 0, "Atomic");
        end
        @(posedge env.vif.clk);
      end
      env.wait_idle();
      env.wait_cycles(2 * LogLatency + Transit);
      monitor_on = 0;
      env.wait_cycles(20);

      // every poll must count the errors sent Transit + 32 cycles before it
      worst = 0;
      late  = 0;
      foreach (poll_cycle[index]) begin
        int unsigned due;
        due = 0;
        foreach (prot_sent[event_index]) begin
          if (prot_sent[event_index] + Transit + LogLatency + 2 <= poll_cycle[index]) due++;
        end
        if (poll_count[index] - base < due) begin
          late++;
          if (due - (poll_count[index] - base) > worst) worst = due - (poll_count[index] - base);
        end
      end
      sent = prot_sent.size();
      sb.info($sformatf(
              "MEASURE burst %0d: %0d protocol errors sent in %0d cycles, %0d of %0d reads behind, at most %0d errors late",
              burst,
              sent,
              Cycles + 100,
              late,
              poll_cycle.size(),
              worst
              ));
      if (late != 0)
        sb.fail("test", $sformatf(
                "burst %0d: %0d counter reads were behind the errors sent %0d cycles earlier, by up to %0d",
                burst,
                late,
                Transit + LogLatency,
                worst
                ));
      read_reg(crw_ref_regs::err_count(Slice, ErrSrcProt), value);
      expect_eq(value[31:16] - base, sent, $sformatf("burst %0d: protocol errors counted", burst));

      // the record holds the first error, with its own details
      read_reg(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrStatusOff), status);
      if (status[6:4] != 3'(ErrSrcProt) || status[3:2] != 2'(SevContained) || !status[1] || !status[0])
        sb.fail("test", $sformatf(
                "burst %0d: ERR_STATUS %h, expected a protocol error with OVERFLOW", burst, status
                ));
      read_reg(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrSyndOff), value);
      if (burst == 0) begin
        expect_eq(value[7:0], 2, "burst 0: syndrome of the first error, a misaligned atomic");
        if (!status[7])
          sb.fail("test", "burst 0: the first error, a misaligned atomic, has no address");
        read_reg(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrAddrLoOff), value);
        if (value[31:6] != first_addr[31:6])
          sb.fail("test", $sformatf(
                  "burst 0: ERR_ADDR_LO %h, the first error was at %h", value, first_addr));
      end else begin
        expect_eq(value[7:0], 3, "burst 1: syndrome of the first error, an unexpected SnpResp");
        if (status[7])
          sb.fail("test", "burst 1: the first error, an unexpected SnpResp, logged an address");
      end
      write(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrStatusOff), 32'h1, "record cleared");
      regs.expect_event(Slice);
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Release of a disabled core's reservations
  // ===========================================================================

  function int unsigned waiting_grants(int unsigned first, int unsigned last, int unsigned slice);
    int unsigned total;
    total = 0;
    for (int core = first; core <= last; core++)
    total += env.cores[core].retry_q[slice*NumRetryPools+int'(PoolGen)].size();
    return total;
  endfunction

  // Core 8 holds 28 reservations of the general pool of slice 4 without
  // resending, while cores 9 to 15 wait for Grants of that pool. A snoop that
  // core 8 never answers disables it, and every waiting core must then be
  // granted within 16 cycles of the SNP_DISABLE bit. GrantTransit allows for
  // the crossbar's register stages between the slice and the core port. The
  // bit is read on APB, so the cycle it was set is at or before the read.
  task retry_release_rate();
    localparam int unsigned Slice = 4;
    localparam int unsigned Holder = 8;
    localparam int unsigned Held = 28;
    localparam int unsigned GrantTransit = 6;
    localparam int unsigned Reader = 7;
    line_addr_t      snooped_line;
    longint unsigned grants_before;
    longint unsigned retries_before;
    longint unsigned set_cycle;
    longint unsigned released_cycle;
    longint unsigned polled;
    int unsigned     waiting;
    reg_data_t       value;
    xfer_t           xfer;
    start();
    snooped_line = env.line_in_slice(0);
    issue(env.cores[Holder].read_shared(snooped_line) >= 0, "ReadShared");
    wait_core(Holder);

    // cores 0 to 7 hold the general pool
    env.mems[Slice].extra_latency = 3000;
    for (int index = 0; index < CrwCfgFull.TrkGen; index++)
      issue(env.cores[index%8].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    env.wait_cycles(120);
    env.mems[Slice].extra_latency = 0;
    retries_before = 0;
    for (int core = 0; core < 8; core++) retries_before += env.cores[core].retries;
    expect_eq(retries_before, 0, "retries of the reads that fill the pool");

    // core 8 is retried and takes every Grant, which it never uses
    grants_before = sb.grants_seen[Slice][PoolGen];
    for (int index = 0; index < Held; index++)
      issue(env.cores[Holder].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    for (int guard = 0; guard < 400 && env.cores[Holder].retries < Held; guard++)
      @(posedge env.vif.clk);
    expect_eq(env.cores[Holder].retries, Held, "retries of core 8");
    env.cores[Holder].hold_requests = 1;
    for (
        int guard = 0;
        guard < 6000 && sb.grants_seen[Slice][PoolGen] - grants_before < Held;
        guard++
    )
      @(posedge env.vif.clk);
    expect_eq(sb.grants_seen[Slice][PoolGen] - grants_before, Held, "Grants to core 8");

    // cores 9 to 15 take the rest of the pool and wait for Grants
    env.wait_cycles(50);
    env.mems[Slice].extra_latency = 9000;
    for (int core = 9; core < 16; core++) begin
      for (int index = 0; index < 4; index++)
      issue(env.cores[core].read_shared(env.line_in_slice(Slice)) >= 0, "ReadShared");
    end
    env.wait_cycles(150);
    env.mems[Slice].extra_latency = 0;
    waiting = waiting_grants(9, 15, Slice);
    sb.info(
        $sformatf(
        "%0d retried reads of cores 9 to 15 wait behind core 8's %0d reservations", waiting, Held));
    if (waiting == 0)
      sb.fail("test", "no other core waits for a Grant, so the case was not exercised");

    // core 8 leaves a snoop unanswered and is disabled
    env.cores[Holder].snoop_extra = 6000;
    env.ref_model.disable_core(Holder);
    regs.expect_event(0);
    issue(env.cores[Reader].read_shared(snooped_line) >= 0, "ReadShared");
    released_cycle = 0;
    polled = sb.cycle;
    do begin
      apb_read(crw_ref_regs::SnpDisable, xfer);
      if (released_cycle == 0 && waiting_grants(9, 15, Slice) == 0) released_cycle = sb.cycle;
    end while (!xfer.data[Holder] && sb.cycle - polled < 8000);
    set_cycle = xfer.finished;
    if (!xfer.data[Holder]) sb.fail("test", "core 8 was never snoop-disabled");
    if (released_cycle != 0)
      sb.fail("test", "the other cores were granted before core 8 was disabled");
    for (int guard = 0; guard < 2000 && waiting_grants(9, 15, Slice) != 0; guard++)
      @(posedge env.vif.clk);
    released_cycle = sb.cycle;
    sb.info($sformatf(
            "MEASURE release: the last of %0d waiting reads granted %0d cycles after SNP_DISABLE read set",
            waiting,
            released_cycle - set_cycle
            ));
    if (released_cycle > set_cycle + ReleaseLimit + GrantTransit)
      sb.fail("test", $sformatf(
              "the waiting reads were granted %0d cycles after core 8's SNP_DISABLE bit was read set, limit %0d + %0d",
              released_cycle - set_cycle,
              ReleaseLimit,
              GrantTransit
              ));

    // end the timed-out read, then reset core 8, which a write of its bit
    // leaves disabled
    wait_core_limit(Reader, 6000, "read of the snooped line");
    env.disable_core(Holder);
    env.cores[Holder].abandon();
    env.cores[Holder].hold_requests = 0;
    env.wait_idle();
    env.cores[Holder].snoop_extra = 0;
    apb_write(crw_ref_regs::SnpDisable, 32'h1 << Holder, 4'hF, xfer);
    env.wait_cycles(20);
    apb_read(crw_ref_regs::SnpDisable, xfer);
    if (!xfer.data[Holder]) sb.fail("test", "core 8 was enabled again by a write of SNP_DISABLE");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Safe-form filter entry left by a pass of its own line
  // ===========================================================================

  // The filter entry of a line held by two cores gets a parity error, and
  // the next pass of that line is a WriteBack or an EvictClean, which sends
  // no snoop. No other request uses the filter set afterwards. The broadcast
  // invalidation must still reach every core.
  task safe_form_case(int unsigned slice, int unsigned first, int unsigned second, bit dirty,
                      longint unsigned window);
    line_addr_t      line;
    int              ram;
    int unsigned     row;
    int unsigned     bits [$];
    longint unsigned mark;
    longint unsigned seen;
    string           what;
    what = dirty ? "WriteBack" : "EvictClean";
    line = env.line_in_slice(slice);

    // A reader of a partition that allocates only on private eviction gets
    // the owner's data forwarded without a copy, so the owner keeps it in O
    env.cores[second].part = dirty ? 3'(ForwardPart) : '0;
    if (dirty) coh.issue_wait(first, env.cores[first].read_unique(line, 1'b1), line, "ReadUnique");
    else coh.issue_wait(first, env.cores[first].read_shared(line), line, "ReadShared");
    coh.sf_mark();
    coh.issue_wait(second, env.cores[second].read_shared(line), line, "ReadShared");
    env.wait_cycles(40);
    coh.sf_changed(line, ram, row, bits);
    coh.sf_flip(ram, row, bits);
    regs.expect_event(slice);
    mark = sb.cycle;
    if (dirty) issue(env.cores[first].write_back(line) >= 0, "WriteBack");
    else issue(env.cores[second].evict_clean(line) >= 0, "EvictClean");
    env.wait_idle();
    seen = 0;
    for (int cycle = 0; cycle < window; cycle++) begin
      if (coh.snooped(line, SnpInvalidate, mark) == '1) begin
        seen = sb.cycle;
        break;
      end
      @(posedge env.vif.clk);
    end
    if (seen == 0) begin
      sb.fail("test", $sformatf(
              "%s with a parity error in its filter entry: broadcast SnpInvalidate reached cores %h within %0d cycles",
              what,
              coh.snooped(
                  line, SnpInvalidate, mark
              ),
              window
              ));
    end else begin
      sb.info($sformatf(
              "MEASURE %s: broadcast complete %0d cycles after the request", what, seen - mark));
    end
    env.wait_idle();
  endtask

  task sf_safe_form_own_pass();
    localparam longint unsigned Window = 2000;
    start();
    coh.log_all();
    part_set(ForwardPart, 32'h0002_FFFF);
    env.wait_cycles(20);
    safe_form_case(2, 3, 4, 1'b1, Window);
    safe_form_case(5, 5, 6, 1'b0, Window);
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Transaction ID reused before CompAck
  // ===========================================================================

  // Core 11 sends a ReadShared of another line of the same slice with the txn
  // of a ReadShared whose data is still on its way. That CompAck cannot have
  // been sent, so the slice must log a protocol error.
  task compack_id_reuse();
    localparam int unsigned Slice = 7;
    localparam int unsigned Core = 11;
    line_addr_t      first;
    line_addr_t      second;
    int              held;
    int              reused;
    longint unsigned reads;
    reg_data_t       value;
    reg_data_t       status;
    start();
    regs.expect_event(Slice);
    first = env.line_in_slice(Slice);
    second = env.line_in_slice(Slice);
    reads = env.mems[Slice].reads_accepted;
    held = env.cores[Core].read_shared(first);
    issue(held >= 0, "ReadShared");

    // The first read has made its pass once its memory read is accepted, and
    // its CompData leaves the slice about 50 cycles later
    while (env.mems[Slice].reads_accepted == reads) @(posedge env.vif.clk);
    reused = env.cores[Core].read_shared(second);
    issue(reused >= 0, "ReadShared");
    env.cores[Core].txn_alias[reused] = held;
    sb.info($sformatf("core%0d sends txn %0d again before the data of its read", Core, held));
    wait_core_limit(Core, 3000, "reads with one txn");
    env.wait_cycles(2 * LogLatency);
    read_reg(crw_ref_regs::err_count(Slice, ErrSrcProt), value);
    read_reg(crw_ref_regs::err_reg(Slice, crw_ref_regs::ErrStatusOff), status);
    sb.info($sformatf("slice %0d: ERR_STATUS %h, protocol ERR_COUNT %h", Slice, status, value));
    if (value[31:16] == 0)
      sb.fail("test", "the reuse of a txn before its read's data was not counted as a protocol error");
    if (!status[0] || status[6:4] != 3'(ErrSrcProt))
      sb.fail("test", $sformatf("ERR_STATUS %h holds no protocol error", status));
    if (!env.cores[Core].idle()) env.cores[Core].abandon();
    env.drain();
    env.readback();
  endtask

  // The CompAck of a read is held at the core, as the crossbar may hold it,
  // while a second read with the same txn is sent, so the home holds both
  // reads when the first CompAck arrives. That CompAck must end the older read
  // alone. The newer one keeps its line until its own CompAck, so a ReadUnique
  // of another core snoops the requester only after it, and nothing is logged.
  task compack_reuse_ahead();
    localparam int unsigned Slice = 7;
    localparam int unsigned Core = 11;
    localparam int unsigned Other = 12;
    localparam int unsigned AckHold = 300;
    line_addr_t first;
    line_addr_t second;
    int         held;
    int         reused;
    reg_data_t  count_before;
    reg_data_t  count_after;
    start();
    first = env.line_in_slice(Slice);
    second = env.line_in_slice(Slice);
    read_reg(crw_ref_regs::err_count(Slice, ErrSrcProt), count_before);
    env.cores[Core].ack_extra = AckHold;
    held = env.cores[Core].read_shared(first);
    issue(held >= 0, "ReadShared");
    while (env.cores[Core].txns[held].phase != crw_core_bfm::TxAckWait) @(posedge env.vif.clk);

    // Second read with the same txn, whose CompAck is held longer
    env.cores[Core].ack_extra = 2 * AckHold;
    reused = env.cores[Core].read_shared(second);
    issue(reused >= 0, "ReadShared");
    env.cores[Core].txn_alias[reused] = held;
    sb.info($sformatf("core%0d sends txn %0d again ahead of its CompAck", Core, held));
    while (env.cores[Core].txns[reused].phase != crw_core_bfm::TxAckWait) @(posedge env.vif.clk);
    if (env.cores[Core].txns[held].phase != crw_core_bfm::TxAckWait)
      sb.fail("test", "the first CompAck left before the second read had its data");

    // Another core asks for the second line once the first CompAck is home
    while (env.cores[Core].txns[held].phase == crw_core_bfm::TxAckWait) @(posedge env.vif.clk);
    env.wait_cycles(Transit);
    issue(env.cores[Other].read_unique(second, 1'b0) >= 0, "ReadUnique");
    wait_core_limit(Other, 3000, "ReadUnique behind the reused txn");
    wait_core_limit(Core, 3000, "reads with one txn");
    env.cores[Core].ack_extra = 0;
    env.wait_cycles(2 * LogLatency);
    read_reg(crw_ref_regs::err_count(Slice, ErrSrcProt), count_after);
    sb.info($sformatf("slice %0d: protocol ERR_COUNT %h before, %h after", Slice, count_before,
                      count_after));
    if (count_after != count_before)
      sb.fail("test", "a legal reuse of a txn was logged as a protocol error");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Line-buffer errors
  // ===========================================================================

  // WriteData of a WriteBack stops after its first beat, so the ingress line
  // holds that beat when the flip is made. The placement pass reads the line
  // after the second beat.
  task ingress_case(int unsigned slice, int unsigned core, int unsigned reader, bit twice);
    line_addr_t          line;
    int                  ram;
    int unsigned         rows  [$];
    int unsigned         lowest[$];
    int unsigned         list  [$];
    reg_data_t           value;
    crw_core_bfm::done_t done;
    string               what;
    what = twice ? "ingress buffer double-bit" : "ingress buffer single-bit";
    line = env.line_in_slice(slice);
    issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(core);
    ram = buffer_ram(slice, IbufLines, IbufWidth, what);
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.cores[core].split_dat = 1;
    if (twice) env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(slice);
    issue(env.cores[core].write_back(line) >= 0, "WriteBack");
    wait_rows(ram, 1, 1, 400, rows, lowest);
    if (rows.size() > 0) plant_buffer(ram, rows[0], lowest[0], 13, twice);
    env.cores[core].split_dat = 0;
    wait_core(core);
    env.wait_idle();
    env.wait_cycles(60);
    regs.log_error(slice, ErrSrcDat, twice ? SevContained : SevCorrected, 1'b0, '0, 1'b1,
                   rows.size() > 0 ? rows[0] : 0, 0, 1'b1, 8'h00);
    regs.forget(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrLocOff), 32'h000F_0000);
    regs.forget(crw_ref_regs::err_count(slice, ErrSrcDat), '1);
    check_errors(slice, what);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcDat), value);
    if (count_of(value, twice) == 0) sb.fail("test", $sformatf("%s: not counted", what));
    if (twice) begin
      env.cores[reader].record = 1;
      issue(env.cores[reader].read_shared(line) >= 0, "ReadShared");
      wait_core(reader);
      done = env.cores[reader].done_q.pop_front();
      env.cores[reader].record = 0;
      if (done.poison != 2'b11)
        sb.fail("test", $sformatf(
                "%s: the line placed from it was read back with poison %b", what, done.poison));
    end
    clear_record(slice);
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcDat), value, '1);
  endtask

  // WriteBacks of a partition that allocates nowhere go to memory, which
  // takes no AW or W. Sixteen fill the write buffer, and the last eight keep
  // their data in the ingress lines of the writeback trackers while their
  // passes find no write-buffer entry. Each of those lines gets a single-bit
  // flip, and once memory is released the eight passes read them back to back.
  task ingress_stream(int unsigned slice);
    line_addr_t  lines  [$];
    int          ram;
    int unsigned rows   [$];
    int unsigned lowest [$];
    int unsigned list   [$];
    reg_data_t   counted;
    reg_data_t   value;
    reg_data_t   status;
    part_set(StreamPart, 32'h0000_FFFF);
    for (int core = 0; core < CrwCfgFull.TrkWb; core++) env.cores[core].part = 3'(StreamPart);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcDat), counted);
    for (int index = 0; index < WbufLines + CrwCfgFull.TrkWb; index++) begin
      lines.push_back(env.line_in_slice(slice));
      issue(env.cores[index%CrwCfgFull.TrkWb].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    ram = buffer_ram(slice, IbufLines, IbufWidth, "ingress stream");
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.mems[slice].hold_aw = 1;
    env.mems[slice].hold_w  = 1;
    regs.expect_event(slice);
    foreach (lines[index])
      issue(env.cores[index%CrwCfgFull.TrkWb].write_back(lines[index]) >= 0, "WriteBack");

    // every WriteData sent, so only the waiting trackers hold ingress lines
    for (int core = 0; core < CrwCfgFull.TrkWb; core++)
      wait_core_limit(core, 4000, "ingress stream WriteBacks");
    env.wait_cycles(40);
    wait_rows(ram, CrwCfgFull.TrkWb, CrwCfgFull.TrkWb, 4, rows, lowest);
    if (rows.size() != CrwCfgFull.TrkWb)
      sb.fail("test", $sformatf(
              "ingress stream: %0d ingress lines written, expected one per writeback tracker (%0d)",
              rows.size(),
              CrwCfgFull.TrkWb
              ));
    foreach (rows[index]) plant_buffer(ram, rows[index], lowest[index], 13, 1'b0);
    env.wait_cycles(100);

    env.mems[slice].hold_aw = 0;
    env.mems[slice].hold_w  = 0;
    env.wait_idle();
    env.wait_cycles(100);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcDat), value);
    read_reg(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), status);
    sb.info($sformatf(
            "ingress stream: %0d flips, data CE count %0d to %0d, ERR_STATUS %h",
            rows.size(),
            counted[15:0],
            value[15:0],
            status
            ));
    if (value[15:0] - counted[15:0] < rows.size())
      sb.fail("test", $sformatf(
              "ingress stream: %0d of %0d single-bit errors counted",
              value[15:0] - counted[15:0],
              rows.size()
              ));
    if (!status[0] || !status[1] || status[6:4] != 3'(ErrSrcDat))
      sb.fail("test", $sformatf(
              "ingress stream: ERR_STATUS %h, expected a data error with OVERFLOW", status));
    for (int core = 0; core < CrwCfgFull.TrkWb; core++) env.cores[core].part = '0;
  endtask

  task linebuf_ingress_errors();
    localparam int unsigned Slice = 0;
    start();
    ingress_case(Slice, 1, 2, 1'b0);
    ingress_case(Slice, 3, 4, 1'b1);
    ingress_stream(Slice);
    env.drain();
    env.readback();
  endtask

  // The memory returns the first beat of a miss and holds the second, so the
  // read buffer holds the first beat when the flip is made
  task read_buffer_case(int unsigned slice, int unsigned core, bit twice);
    line_addr_t          line;
    int                  ram;
    int unsigned         rows  [$];
    int unsigned         lowest[$];
    int unsigned         list  [$];
    reg_data_t           value;
    crw_core_bfm::done_t done;
    string               what;
    what = twice ? "memory read buffer double-bit" : "memory read buffer single-bit";
    line = env.line_in_slice(slice);
    ram  = beat_ram(slice, RbufLines, MemBeatBits, what);
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.mems[slice].split_r = 1;
    if (twice) env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(slice);
    env.cores[core].record = 1;
    issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
    wait_rows(ram, 1, 1, 400, rows, lowest);
    if (rows.size() > 0) plant_buffer(ram, rows[0], lowest[0], 72, twice);
    env.mems[slice].split_r = 0;
    wait_core(core);
    done = env.cores[core].done_q.pop_front();
    env.cores[core].record = 0;
    if (twice && done.poison == 2'b00)
      sb.fail("test", $sformatf("%s: the line was delivered unpoisoned", what));
    if (!twice && done.poison != 2'b00)
      sb.fail("test", $sformatf("%s: the line was delivered poisoned", what));
    env.wait_cycles(60);
    regs.log_error(slice, ErrSrcMem, twice ? SevContained : SevCorrected, 1'b1, crw_line_addr(line),
                   1'b0, 0, 0, 1'b1, 8'h40);
    regs.forget(crw_ref_regs::err_count(slice, ErrSrcMem), '1);
    check_errors(slice, what);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcMem), value);
    if (count_of(value, twice) == 0) sb.fail("test", $sformatf("%s: not counted", what));
    clear_record(slice);
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcMem), value, '1);
    issue(env.cores[core].silent_drop(line), "silent drop");
  endtask

  task linebuf_mem_read_errors();
    localparam int unsigned Slice = 3;
    start();
    read_buffer_case(Slice, 1, 1'b0);
    read_buffer_case(Slice, 2, 1'b1);
    env.drain();
    env.readback();
  endtask

  // Reads of flipped rows in the line buffers of a slice
  function int unsigned rereads_of(int unsigned slice);
    return crw_ram_fault_pkg::rereads_of("buf", int'(slice));
  endfunction

  // Lines of a partition that allocates nowhere go from WriteBack to memory,
  // which takes no AW and no W. The write buffer reads at most two beats
  // ahead of W, so with several lines queued the row of the last one waits
  // unread until memory is released, and the flip is made there.
  task write_buffer_case(int unsigned slice, bit twice);
    localparam int unsigned Queued = 4;
    line_addr_t  lines  [$];
    line_addr_t  line;
    int          ram;
    int unsigned rows   [$];
    int unsigned lowest [$];
    int unsigned list   [$];
    int unsigned row;
    int unsigned written;
    int unsigned reread;
    bit          known  [int unsigned];
    reg_data_t   value;
    string       what;
    what = twice ? "memory write buffer double-bit" : "memory write buffer single-bit";
    for (int index = 0; index < Queued; index++) begin
      lines.push_back(env.line_in_slice(slice));
      issue(env.cores[1+index].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    line = lines[Queued-1];
    ram  = buffer_ram(slice, WbufLines, MemBufWidth, what);
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.mems[slice].hold_aw = 1;
    env.mems[slice].hold_w  = 1;
    if (twice) env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(slice);

    // one WriteBack at a time, so the last new row is the last line's
    row = 0;
    written = 0;
    foreach (lines[index]) begin
      issue(env.cores[1+index].write_back(lines[index]) >= 0, "WriteBack");
      wait_core(1 + index);
      wait_rows(ram, index + 1, index + 1, 400, rows, lowest);
      foreach (rows[entry]) begin
        if (known.exists(rows[entry])) continue;
        known[rows[entry]] = 1;
        row = rows[entry];
        written = lowest[entry];
      end
    end
    env.wait_cycles(20);
    reread = rereads_of(slice);
    if (known.num() == Queued) plant_buffer(ram, row, written, 72, twice);
    env.mems[slice].hold_aw = 0;
    env.mems[slice].hold_w  = 0;
    env.wait_idle();
    env.wait_cycles(60);
    if (rereads_of(slice) == reread)
      sb.fail("test", $sformatf("%s: row %0d was not read after the flip", what, row));
    if (twice && env.mems[slice].peek_poison(line) == 2'b00)
      sb.fail("test", $sformatf("%s: memory took the line without WUSER poison", what));
    if (!twice && env.mems[slice].peek(line) !== env.ref_model.value_of(line))
      sb.fail("test", $sformatf("%s: memory holds an uncorrected line", what));
    regs.log_error(slice, ErrSrcMem, twice ? SevContained : SevCorrected, 1'b1, crw_line_addr(line),
                   1'b0, 0, 0, 1'b1, 8'hC0);
    regs.forget(crw_ref_regs::err_count(slice, ErrSrcMem), '1);
    check_errors(slice, what);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcMem), value);
    if (count_of(value, twice) == 0) sb.fail("test", $sformatf("%s: not counted", what));
    clear_record(slice);
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcMem), value, '1);
  endtask

  // Sixteen WriteBacks fill the write buffer while memory takes no AW or W,
  // and both beats of every row get a single-bit flip. Two beats at most
  // were read ahead of W, so every other beat leaves with its error once W
  // runs at one beat per cycle.
  task write_buffer_stream(int unsigned slice);
    line_addr_t  lines   [$];
    int          ram;
    int unsigned rows    [$];
    int unsigned lowest  [$];
    int unsigned list    [$];
    int unsigned expected;
    reg_data_t   counted;
    reg_data_t   value;
    reg_data_t   status;
    read_reg(crw_ref_regs::err_count(slice, ErrSrcMem), counted);
    for (int index = 0; index < WbufLines; index++) begin
      lines.push_back(env.line_in_slice(slice));
      issue(env.cores[index/2].read_unique(lines[index], 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    ram = buffer_ram(slice, WbufLines, MemBufWidth, "write buffer stream");
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.mems[slice].hold_aw = 1;
    env.mems[slice].hold_w  = 1;
    regs.expect_event(slice);
    foreach (lines[index]) issue(env.cores[index/2].write_back(lines[index]) >= 0, "WriteBack");
    wait_rows(ram, WbufLines, CrwCfgFull.TrkWb, 600, rows, lowest);
    env.wait_cycles(20);
    foreach (rows[index]) begin
      coh.flip_ram(ram, rows[index], 0);
      coh.flip_ram(ram, rows[index], MemBeatBits);
    end
    expected = (rows.size() > 0) ? 2 * rows.size() - 2 : 0;
    env.mems[slice].hold_aw = 0;
    env.mems[slice].hold_w  = 0;
    env.wait_idle();
    env.wait_cycles(100);
    foreach (lines[index]) begin
      if (env.mems[slice].peek(lines[index]) !== env.ref_model.value_of(lines[index]))
        sb.fail("test", $sformatf(
                "write buffer stream: memory holds an uncorrected line %h", lines[index]));
    end
    read_reg(crw_ref_regs::err_count(slice, ErrSrcMem), value);
    read_reg(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), status);
    sb.info($sformatf(
            "write buffer stream: %0d beats flipped, memory CE count %0d to %0d, ERR_STATUS %h",
            2 * rows.size(),
            counted[15:0],
            value[15:0],
            status
            ));
    if (value[15:0] - counted[15:0] < expected)
      sb.fail("test", $sformatf(
              "write buffer stream: %0d single-bit errors counted, expected at least %0d of %0d",
              value[15:0] - counted[15:0],
              expected,
              2 * rows.size()
              ));
    if (!status[0] || !status[1] || status[6:4] != 3'(ErrSrcMem))
      sb.fail("test", $sformatf(
              "write buffer stream: ERR_STATUS %h, expected a memory error with OVERFLOW", status));
  endtask

  // The memory holds the second R beat of the old line, so the WriteData row
  // of the merge entry waits unread when the flip is made. An atomic takes
  // its operand from beat 0, and a partial write from the I/O port writes
  // some bytes of beat 0.
  task merge_case(int unsigned slice, int unsigned core, int unsigned reader, bit atomic,
                  bit twice);
    line_addr_t          line;
    int                  ram;
    int unsigned         rows   [$];
    int unsigned         lowest [$];
    int unsigned         list   [$];
    reg_data_t           value;
    crw_core_bfm::done_t done;
    beat_t               data   [$];
    beat_be_t            strb   [$];
    bit                  user   [$];
    string               what;
    what = $sformatf("merge buffer %s, %s", twice ? "double-bit" : "single-bit",
                     atomic ? "atomic" : "partial write");
    line = env.line_in_slice(slice);
    ram  = beat_ram(slice, MbufEntries, MbufBeatBits, what);
    if (ram < 0) return;
    list.push_back(ram);
    coh.snapshot_rams(list);
    env.mems[slice].split_r = 1;
    if (twice) env.ref_model.lost_line(line, 1'b0);
    regs.expect_event(slice);
    if (atomic) begin
      issue(env.cores[core].atomic(
            crw_line_addr(line) | 48'h8, AtomAdd, 1'b1, 64'h0123_4567_89AB_CDEF, '0) >= 0,
            "Atomic");
    end else begin
      data.push_back(rng.line_value() [BeatWidth-1:0]);
      strb.push_back(32'h00FF_F00F);
      env.ios[0].write_burst(axi_id_t'(core), crw_line_addr(line), 3'd5, AxiBurstIncr, 1'b0, data,
                             strb, user);
    end
    wait_rows(ram, 1, 1, 400, rows, lowest);
    if (rows.size() > 0) plant_buffer(ram, rows[0], lowest[0], MbufWordBits, twice);
    env.wait_cycles(4);
    env.mems[slice].split_r = 0;
    if (atomic) wait_core(core);
    else while (!env.ios[0].idle()) @(posedge env.vif.clk);
    env.wait_idle();
    env.wait_cycles(60);
    if (twice && atomic && env.ref_model.io_must_of(line) != 2'b11)
      sb.fail("test", $sformatf("%s: the CompData was not poisoned", what));
    regs.log_error(slice, ErrSrcDat, twice ? SevContained : SevCorrected, 1'b0, '0, 1'b1,
                   rows.size() > 0 ? rows[0] : 0, 0, 1'b1, 8'hC0);
    regs.forget(crw_ref_regs::err_count(slice, ErrSrcDat), '1);
    check_errors(slice, what);
    read_reg(crw_ref_regs::err_count(slice, ErrSrcDat), value);
    if (count_of(value, twice) == 0) sb.fail("test", $sformatf("%s: not counted", what));
    env.cores[reader].record = 1;
    issue(env.cores[reader].read_shared(line) >= 0, "ReadShared");
    wait_core(reader);
    done = env.cores[reader].done_q.pop_front();
    env.cores[reader].record = 0;
    if (twice && done.poison == 2'b00)
      sb.fail("test", $sformatf("%s: the merged line was read back unpoisoned", what));
    if (!twice && done.poison != 2'b00)
      sb.fail("test", $sformatf("%s: the merged line was read back poisoned", what));
    clear_record(slice);
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcDat), value, '1);
    issue(env.cores[reader].silent_drop(line), "silent drop");
  endtask

  task linebuf_merge_errors();
    localparam int unsigned Slice = 2;
    start();
    merge_case(Slice, 1, 2, 1'b1, 1'b0);
    merge_case(Slice, 3, 4, 1'b1, 1'b1);
    merge_case(Slice, 5, 6, 1'b0, 1'b0);
    merge_case(Slice, 7, 8, 1'b0, 1'b1);
    env.drain();
    env.readback();
  endtask

  task linebuf_mem_write_errors();
    localparam int unsigned Slice = 6;
    localparam int unsigned Part = 3;
    start();
    part_set(Part, 32'h0000_FFFF);
    for (int core = 0; core < 8; core++) env.cores[core].part = 3'(Part);
    write_buffer_case(Slice, 1'b0);
    write_buffer_case(Slice, 1'b1);
    write_buffer_stream(Slice);
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Flush under traffic
  // ===========================================================================

  // Every core runs random traffic on its own lines while a FLUSH walks the
  // filter and the LLC. Lines of a range that no traffic touches are set up
  // first, and memory must hold each of them when the flush completes.
  task flush_under_traffic();
    localparam longint unsigned Limit = 400000;
    line_addr_t      lines    [$];
    int unsigned     holder   [$];
    longint unsigned started;
    longint unsigned finished;
    start();
    make_targets(line_addr_t'(42'h3_0000_0000), 1 << 20, 64, lines, holder);
    tests.private_pools(24, 0);
    write(crw_ref_regs::IrqEnable, 32'h01FF_FF00, "MNT_DONE enabled");
    env.traffic(1);
    env.wait_cycles(500);
    mnt_start(MntFlush);
    started = sb.cycle;
    while (!env.vif.irq && sb.cycle - started < Limit) @(posedge env.vif.clk);
    finished = sb.cycle;
    if (!env.vif.irq)
      sb.fail("test", $sformatf("the flush did not complete within %0d cycles", Limit));
    mnt_wait("flush under traffic");
    sb.info($sformatf(
            "MEASURE flush_cycles=%0d from the MNT_CMD write to irq_o, 16 cores of random traffic",
            finished - started
            ));
    check_memory(lines, "flush under traffic");
    foreach (lines[index]) begin
      if (holder[index] < MaxCores && env.cores[holder[index]].state_of(lines[index]) != StI)
        sb.fail("test", $sformatf(
                "flush under traffic: core %0d still holds line %h", holder[index], lines[index]));
    end
    env.drain();
    env.readback();
  endtask
endclass
