// =============================================================================
// crw_tests_release2.svh : CompAck matching, I/O read order, error latency
// =============================================================================

class crw_tests_release2 extends crw_tests_rules;
  typedef crw_ram_fault_pkg::read_note_t read_note_t;

  // Errors of one array read, with the cycle by which they must be counted
  typedef struct {
    longint unsigned detected;
    longint unsigned deadline;
    int unsigned     errors;
    int unsigned     ram;
    int unsigned     row;
  } owed_t;

  // The register block reads a counter in the execute stage of an access,
  // at most four cycles after its setup phase
  localparam int unsigned SampleSlack  = 4;

  // Port observations of the CompAck tests
  longint unsigned acks_seen  [$];
  longint unsigned fills_seen [int unsigned][$];

  // Error stream bookkeeping
  string           ram_kinds  [int unsigned];
  int              ram_slices [int unsigned];
  int unsigned     planted    [int unsigned][int unsigned];
  owed_t           owed       [MaxSlices][NumErrSrc][$];
  int unsigned     due        [MaxSlices][NumErrSrc];
  int unsigned     definite   [MaxSlices][NumErrSrc];
  int unsigned     rereads    [MaxSlices][NumErrSrc];
  int unsigned     buffer_reads;
  int unsigned     polls;
  int unsigned     late;
  int unsigned     unchecked;
  longint unsigned worst_gap;
  bit              polling;

  function new(crw_env env, crw_tests tests);
    super.new(env, tests);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "compack_four_reads_one_txn":        compack_reads_one_txn(4);
      "compack_five_reads_one_txn":        compack_reads_one_txn(5);
      "compack_illegal_reuse_logged":      compack_illegal_reuse_logged();
      "compack_legal_reuse_after_forward": compack_legal_reuse_after_forward();
      "io_r_other_ids_first":              io_r_other_ids_first();
      "error_stream_record_latency":       error_stream_record_latency();
      default:                             found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task check_all_records(string what);
    for (int slice = 0; slice < MaxSlices; slice++) check_errors(slice, what);
  endtask

  task wait_phase(int unsigned core, int index, crw_core_bfm::tx_phase_e phase,
                  int unsigned limit, string what);
    int unsigned guard;
    guard = 0;
    while (env.cores[core].txns[index].phase != phase && guard < limit) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (env.cores[core].txns[index].phase != phase)
      sb.fail("test", $sformatf(
              "%s: core%0d txn %0d in phase %s after %0d cycles, expected %s",
              what,
              core,
              index,
              env.cores[core].txns[index].phase.name(),
              limit,
              phase.name()
              ));
  endtask

  // Sampled after the inputs of the cycle are driven, as the ports will be
  // at the next rising edge
  task watch_ports(int unsigned core);
    forever begin
      @(negedge env.vif.clk);
      #2;
      if (env.in_reset) continue;
      if (env.vif.core_in[core].rsp_valid && env.vif.core_in[core].rsp.op == RspCompAck)
        acks_seen.push_back(sb.cycle);
      for (int other = 0; other < MaxCores; other++) begin
        if (env.vif.core_out[other].dat_valid && env.vif.core_out[other].dat.op == DatCompData &&
            env.vif.core_out[other].dat.last)
          fills_seen[other].push_back(sb.cycle);
      end
    end
  endtask

  // ===========================================================================
  // Reads of one txn behind held CompAcks
  // ===========================================================================

  // Core 6 reads lines of slice 4 one after another on one txn, each once the
  // CompData of the one before has arrived, and holds every CompAck. Another
  // core then asks for each line with ReadUnique. The CompAcks are released
  // in order, one every Spacing cycles, and no ReadUnique may get its data
  // before the CompAck of its own line has left core 6.
  task compack_reads_one_txn(int unsigned reads);
    localparam int unsigned     Slice      = 4;
    localparam int unsigned     Core       = 6;
    localparam int unsigned     FirstOther = 8;
    localparam int unsigned     Held       = 32'd1_000_000_000;
    localparam int unsigned     Quiet      = 300;
    localparam int unsigned     Spacing    = 150;
    localparam int unsigned     ServeLimit = 3000;
    line_addr_t lines [$];
    int         index [$];
    start();
    fork
      watch_ports(Core);
    join_none
    env.cores[Core].ack_extra = Held;

    // reads on one txn
    for (int read = 0; read < reads; read++) begin
      int issued;
      lines.push_back(env.line_in_slice(Slice));
      issued = env.cores[Core].read_shared(lines[read]);
      issue(issued >= 0, "ReadShared");
      if (issued < 0) return;
      if (read > 0) env.cores[Core].txn_alias[issued] = index[0];
      index.push_back(issued);
      wait_phase(Core, issued, crw_core_bfm::TxAckWait, ServeLimit, "read on the shared txn");
    end
    sb.info($sformatf("core%0d holds the CompAcks of %0d reads on txn %0d", Core, reads, index[0]));

    // every line asked for by another core
    fills_seen.delete();
    for (int read = 0; read < reads; read++)
      issue(env.cores[FirstOther+read].read_unique(lines[read], 1'b0) >= 0, "ReadUnique");
    env.wait_cycles(Quiet);
    for (int read = 0; read < reads; read++) begin
      if (fills_seen.exists(FirstOther + read))
        sb.fail("test", $sformatf(
                "line %0d: the ReadUnique of core%0d got its data while every CompAck was held",
                read,
                FirstOther + read
                ));
    end
    if (acks_seen.size() != 0)
      sb.fail("test", $sformatf("%0d CompAcks left before their release", acks_seen.size()));

    // release in order
    for (int read = 0; read < reads; read++) begin
      int unsigned guard;
      env.cores[Core].txns[index[read]].ack_cycle = sb.cycle;
      guard = 0;
      while (acks_seen.size() < read + 1 && guard < Spacing) begin
        @(posedge env.vif.clk);
        guard++;
      end
      if (acks_seen.size() < read + 1) begin
        sb.fail("test", $sformatf("CompAck %0d did not leave core%0d after its release", read, Core));
        break;
      end
      env.wait_cycles(Spacing);
    end
    for (int read = 0; read < reads; read++)
      wait_core_limit(FirstOther + read, ServeLimit, "ReadUnique behind a held CompAck");
    wait_core_limit(Core, ServeLimit, "reads on one txn");

    // each line kept until its own CompAck
    for (int read = 0; read < reads && read < acks_seen.size(); read++) begin
      int unsigned other;
      other = FirstOther + read;
      if (!fills_seen.exists(other)) begin
        sb.fail("test", $sformatf("line %0d: the ReadUnique of core%0d got no data", read, other));
        continue;
      end
      sb.info($sformatf(
              "MEASURE line %0d: CompAck at cycle %0d, CompData of core%0d at cycle %0d",
              read,
              acks_seen[read],
              other,
              fills_seen[other][0]
              ));
      if (fills_seen[other][0] <= acks_seen[read])
        sb.fail("test", $sformatf(
                "line %0d: core%0d got its CompData at cycle %0d, before CompAck %0d left at cycle %0d",
                read,
                other,
                fills_seen[other][0],
                read,
                acks_seen[read]
                ));
    end
    env.cores[Core].ack_extra = 0;
    env.wait_cycles(2 * LogLatency);
    check_all_records("reads on one txn with held CompAcks");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Reuse of a txn before the CompData of its read
  // ===========================================================================

  // Core 5 reads a line of slice 2 and, before any CompData of that read has
  // been sent, sends a ReadShared of another line of the slice on the same
  // txn. The slice logs protocol error 6 with the second request's address,
  // and both reads are served. In the first round the read waits on memory
  // after its pass. In the second it waits behind core 12's ReadUnique of the
  // line, whose memory read is slow, so it has made no pass that completes.
  // The reuse's own memory read is slower still, so its CompData comes last
  // and the core model gives each CompData to the right read.
  task compack_illegal_reuse_logged();
    localparam int unsigned Slice       = 2;
    localparam int unsigned Core        = 5;
    localparam int unsigned Blocker     = 12;
    localparam int unsigned BlockerWait = 800;
    localparam int unsigned ReuseWait   = 2500;
    localparam int unsigned Transit     = 20;
    localparam int unsigned Limit       = 8000;
    start();
    env.cores[Core].record = 1;
    for (int round = 0; round < 2; round++) begin
      line_addr_t      first;
      line_addr_t      second;
      int              held;
      int              reused;
      int unsigned     guard;
      longint unsigned reads;
      bit              served[line_addr_t];
      string           what;
      what = (round == 0) ? "read waiting on memory" : "read waiting behind another core";
      regs.expect_event(Slice);
      first  = env.line_in_slice(Slice);
      second = env.line_in_slice(Slice);
      env.cores[Core].done_q.delete();

      // the first read
      if (round == 1) begin
        reads = env.mems[Slice].reads_accepted;
        env.mems[Slice].extra_latency = BlockerWait;
        issue(env.cores[Blocker].read_unique(first, 1'b0) >= 0, "ReadUnique");
        guard = 0;
        while (env.mems[Slice].reads_accepted == reads && guard < Limit) begin
          @(posedge env.vif.clk);
          guard++;
        end
        env.mems[Slice].extra_latency = 0;
      end
      reads = env.mems[Slice].reads_accepted;
      held = env.cores[Core].read_shared(first);
      issue(held >= 0, "ReadShared");
      if (held < 0) break;
      if (round == 0) begin
        guard = 0;
        while (env.mems[Slice].reads_accepted == reads && guard < Limit) begin
          @(posedge env.vif.clk);
          guard++;
        end
        if (env.mems[Slice].reads_accepted == reads)
          sb.fail("test", "the first read reached no memory read");
      end else begin
        wait_sent(Core, held);
        env.wait_cycles(Transit);
      end

      // the reuse
      env.mems[Slice].extra_latency = ReuseWait;
      reused = env.cores[Core].read_shared(second);
      issue(reused >= 0, "ReadShared");
      if (reused < 0) break;
      env.cores[Core].txn_alias[reused] = held;
      wait_sent(Core, reused);
      sb.info($sformatf("core%0d sends txn %0d again, its %s", Core, held, what));
      if (env.cores[Core].txns[held].beats != 2'b00)
        sb.fail("test", $sformatf("%s: its data had arrived when the reuse was sent", what));
      reads = env.mems[Slice].reads_accepted;
      guard = 0;
      while (env.mems[Slice].reads_accepted == reads && guard < Limit) begin
        @(posedge env.vif.clk);
        guard++;
      end
      env.mems[Slice].extra_latency = 0;

      wait_core_limit(Core, Limit, "reads on one txn");
      wait_core_limit(Blocker, Limit, "ReadUnique ahead of the first read");
      foreach (env.cores[Core].done_q[index]) served[env.cores[Core].done_q[index].line] = 1;
      if (!served.exists(first) || !served.exists(second) || env.cores[Core].done_q.size() != 2)
        sb.fail("test", $sformatf(
                "%s: %0d reads completed, expected the two on txn %0d",
                what,
                env.cores[Core].done_q.size(),
                held
                ));

      env.wait_cycles(2 * LogLatency);
      regs.log_error(Slice, ErrSrcProt, SevContained, 1'b1, crw_line_addr(second), 1'b0, 0, 0,
                     1'b1, 8'd6);
      settle_after_event(sb.cycle);
      check_all_records($sformatf("txn reused, its %s", what));
      clear_record(Slice);
    end
    env.cores[Core].done_q.delete();
    env.cores[Core].record = 0;
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Legal reuse after a forwarded read
  // ===========================================================================

  // Core 2 holds a line of slice 3 dirty and forwards it to core 9, first for
  // a ReadShared and then for a ReadUnique. Core 2 keeps its SnpResp back, so
  // the home still waits for it when core 9, one cycle after its CompAck,
  // sends a read of another line of the slice on the same txn. That reuse is
  // legal and no slice may log anything.
  task compack_legal_reuse_after_forward();
    localparam int unsigned Slice    = 3;
    localparam int unsigned Owner    = 2;
    localparam int unsigned Reader   = 9;
    localparam int unsigned RespHold = 300;
    localparam int unsigned Limit    = 3000;
    req_op_e kinds[2];
    kinds = '{ReqReadShared, ReqReadUnique};
    start();
    env.cores[Reader].record = 1;
    foreach (kinds[round]) begin
      line_addr_t line;
      line_addr_t next;
      int         held;
      int         reused;
      line = env.line_in_slice(Slice);
      next = env.line_in_slice(Slice);
      issue(env.cores[Owner].read_unique(line, 1'b1) >= 0, "ReadUnique");
      wait_core_limit(Owner, Limit, "owner's ReadUnique");
      env.cores[Reader].done_q.delete();

      env.cores[Owner].hold_rsp = 1;
      held = (kinds[round] == ReqReadShared) ? env.cores[Reader].read_shared(line) :
          env.cores[Reader].read_unique(line, 1'b0);
      issue(held >= 0, kinds[round].name());
      if (held < 0) break;
      wait_phase(Reader, held, crw_core_bfm::TxFree, Limit, "forwarded read and its CompAck");
      reused = env.cores[Reader].read_shared(next);
      issue(reused >= 0, "ReadShared");
      if (reused < 0) break;
      env.cores[Reader].txn_alias[reused] = held;
      sb.info($sformatf(
              "core%0d reuses txn %0d after the CompAck of its forwarded %s", Reader, held,
              kinds[round].name()));

      env.wait_cycles(RespHold);
      if (env.cores[Owner].rsp_q.size() == 0)
        sb.fail("test", $sformatf("core%0d was not snooped for the %s", Owner, kinds[round].name()));
      env.cores[Owner].hold_rsp = 0;
      wait_core_limit(Reader, Limit, "read on the reused txn");
      wait_core_limit(Owner, Limit, "owner's SnpResp");
      if (env.cores[Reader].done_q.size() != 2)
        sb.fail("test", $sformatf("%0d reads of core%0d completed, expected 2", env.cores[Reader].done_q.size(), Reader));
      else if (env.cores[Reader].done_q[0].line != line ||
               env.cores[Reader].done_q[0].data_src != node_id_t'(Owner))
        sb.fail("test", $sformatf(
                "the %s of line %h was served by node %0d, not forwarded by core%0d",
                kinds[round].name(),
                line,
                env.cores[Reader].done_q[0].data_src,
                Owner
                ));
    end
    env.cores[Reader].done_q.delete();
    env.cores[Reader].record = 0;
    env.wait_cycles(2 * LogLatency);
    check_all_records("txn reused after a forwarded read");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // I/O reads of other IDs ahead of a slow line
  // ===========================================================================

  // I/O port 0 reads on eight IDs. ID 0 goes first, to slice 5, whose memory
  // holds the read SlowExtra cycles longer, and IDs 1 to 7 read one line each
  // of the other slices. ID 0 then reads a line of slice 0. Every other ID
  // must have its RLAST before ID 0's first burst, and ID 0's second burst
  // must follow its first. In the first round ID 0's first burst is the slow
  // line alone. In the second it is a four-beat burst whose first line is in
  // a fast slice and whose second line is slow.
  task io_r_other_ids_first();
    localparam int unsigned Port      = 0;
    localparam int unsigned SlowSlice = 5;
    localparam int unsigned SlowExtra = 3000;
    localparam int unsigned Ids       = 8;
    localparam int unsigned LineBeats = 2;
    start();
    for (int round = 0; round < 2; round++) begin
      line_addr_t      lines    [Ids];
      line_addr_t      later;
      longint unsigned finished [Ids];
      longint unsigned issued;
      longint unsigned later_finished;
      longint unsigned latest;
      int unsigned     slice;
      int unsigned     guard;
      int unsigned     slow_beats;
      string           what;
      if (round == 0) begin
        lines[0]   = env.line_in_slice(SlowSlice);
        slow_beats = LineBeats;
        what       = "slow line";
      end else begin
        do lines[0] = env.fresh_line();
        while (crw_slice_of(lines[0]) == SlowSlice || crw_slice_of(lines[0] + 1) != SlowSlice ||
               env.used_lines.exists(lines[0] + 1));
        env.used_lines[lines[0]+1] = 1;
        slow_beats = 2 * LineBeats;
        what       = "burst whose second line is slow";
      end
      slice = 0;
      for (int id = 1; id < Ids; id++) begin
        if (slice == SlowSlice) slice++;
        lines[id] = env.line_in_slice(slice);
        slice++;
      end
      later = env.line_in_slice(0);
      env.mems[SlowSlice].extra_latency = SlowExtra;

      env.ios[Port].done_q.delete();
      env.ios[Port].read(axi_id_t'(0), crw_line_addr(lines[0]), slow_beats, 1'b1);
      for (int id = 1; id < Ids; id++)
        env.ios[Port].read(axi_id_t'(id), crw_line_addr(lines[id]), LineBeats, 1'b1);
      env.ios[Port].read(axi_id_t'(0), crw_line_addr(later), LineBeats, 1'b1);
      guard = 0;
      while (!env.ios[Port].idle() && guard < SlowExtra + 3000) begin
        @(posedge env.vif.clk);
        guard++;
      end
      env.mems[SlowSlice].extra_latency = 0;
      if (!env.ios[Port].idle()) sb.fail("test", $sformatf("%s: the reads did not complete", what));

      foreach (finished[id]) finished[id] = 0;
      later_finished = 0;
      issued = 0;
      foreach (env.ios[Port].done_q[index]) begin
        crw_axi_master::done_t done;
        done = env.ios[Port].done_q[index];
        if (done.write) continue;
        if (done.addr == crw_line_addr(later)) later_finished = done.finished;
        else if (done.id < Ids && done.addr == crw_line_addr(lines[done.id])) begin
          finished[done.id] = done.finished;
          if (done.id == 0) issued = done.issued;
        end
      end
      if (env.ios[Port].done_q.size() != Ids + 1)
        sb.fail("test", $sformatf(
                "%s: %0d bursts completed, expected %0d", what, env.ios[Port].done_q.size(), Ids + 1
                ));
      if (finished[0] == 0 || later_finished == 0) begin
        sb.fail("test", $sformatf("%s: a burst of ID 0 was not seen to complete", what));
        continue;
      end
      if (finished[0] - issued < SlowExtra)
        sb.fail("test", $sformatf(
                "%s: %0d cycles from AR to RLAST, under the %0d added by its memory",
                what,
                finished[0] - issued,
                SlowExtra
                ));
      if (later_finished <= finished[0])
        sb.fail("test", $sformatf(
                "%s: the second burst of ID 0 ended at cycle %0d, not after the first at cycle %0d",
                what,
                later_finished,
                finished[0]
                ));
      latest = 0;
      for (int id = 1; id < Ids; id++) begin
        if (finished[id] == 0) begin
          sb.fail("test", $sformatf("%s: ID %0d not seen to complete", what, id));
          continue;
        end
        if (finished[id] > latest) latest = finished[id];
        if (finished[id] >= finished[0])
          sb.fail("test", $sformatf(
                  "%s: ID %0d (line %h, slice %0d) had RLAST at cycle %0d, after ID 0 at cycle %0d",
                  what,
                  id,
                  lines[id],
                  crw_slice_of(lines[id]),
                  finished[id],
                  finished[0]
                  ));
      end
      sb.info($sformatf(
              "MEASURE %s: last other RLAST %0d cycles after the AR of ID 0, ID 0 RLAST after %0d",
              what,
              latest - issued,
              finished[0] - issued
              ));
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Error records under a sustained error stream
  // ===========================================================================

  // Random single-bit flips in the tag, filter and data arrays of slice
  // StreamSlice come with traffic to that slice only. Every BurstEvery cycles
  // one bit of each of the 16 ways of BurstSets filled LLC sets is flipped,
  // and cores 8 to 15 read those sets together, so the passes' records meet a
  // full tag error queue.
  //
  // The fault models note each read of a row that holds a flip, and the
  // errors it shows are detected array_latency cycles later. ERR_COUNT of
  // their slice and source must include them 32 cycles after that, their
  // deadline. The counters are polled by APB at the deadlines, earliest
  // first, and a poll whose setup phase is at or after a deadline must find
  // CE at least the number of errors whose deadlines have passed. The count
  // is sampled up to SampleSlack cycles after the setup phase, and the gap
  // from a deadline to its poll is measured, so the check holds an error to
  // 32 cycles plus that gap plus the sample slack. A gap over MaxGap fails.
  // MaxGap allows a poll in flight and then one poll of each of the other
  // two sources, at six cycles per APB read.
  //
  // A read of a row whose errors have not reached their deadline moves the
  // deadline to the later read, because a pass killed before its decode
  // logs nothing. A later read of a flipped data row before its correction
  // is written back is not counted, because it may or may not log again.
  task error_stream_record_latency();
    localparam int unsigned StreamSlice   = 6;
    localparam int unsigned StreamCores   = 8;
    localparam int unsigned BurstCore     = 8;
    localparam int unsigned BurstSets     = 8;
    localparam int unsigned Ways          = 16;
    localparam int unsigned LinesEach     = 24;
    localparam int unsigned BurstEvery    = 2000;
    localparam int unsigned MaxGap        = 18;
    localparam int unsigned TagFlipOffset = 1;
    int unsigned     sets        [BurstSets];
    line_addr_t      set_lines   [BurstSets][$];
    int unsigned     tag_ram;
    int unsigned     bursts;
    int unsigned     overwritten;
    longint unsigned stop_at;
    reg_data_t       value;
    start();

    // arrays of the slice
    tag_ram = '1;
    for (int unsigned ram = 0; ram < crw_ram_fault_pkg::ram_count(); ram++) begin
      crw_ram_fault_pkg::ram_info_t info;
      info = crw_ram_fault_pkg::ram_info(ram);
      ram_kinds[ram]  = info.kind;
      ram_slices[ram] = info.slice;
      if (info.kind == "tag" && info.slice == StreamSlice && info.depth == 2048 &&
          info.width == Ways * tag_entry_width)
        tag_ram = ram;
    end
    if (tag_ram == '1) begin
      sb.fail("test", $sformatf("no tag array model of 2048 x %0d in slice %0d",
                                Ways * tag_entry_width, StreamSlice));
      return;
    end
    foreach (due[slice, source]) begin
      due[slice][source]      = 0;
      definite[slice][source] = 0;
      rereads[slice][source]  = 0;
    end
    buffer_reads = 0;
    polls        = 0;
    late         = 0;
    unchecked    = 0;
    worst_gap    = 0;
    crw_ram_fault_pkg::set_read_log(1);
    polling = 1;
    fork
      watch_reads();
      poll_counts(MaxGap);
    join_none

    // filled LLC sets, held by no core
    for (int index = 0; index < BurstSets; index++) begin
      sets[index] = 64 + 97 * index;
      for (int way = 0; way < Ways; way++)
        set_lines[index].push_back(env.line_in_set(StreamSlice, sets[index]));
    end
    for (int way = 0; way < Ways; way++) begin
      for (int index = 0; index < BurstSets; index++)
        issue(env.cores[BurstCore+index].read_shared(set_lines[index][way]) >= 0, "ReadShared");
      env.wait_idle();
      for (int index = 0; index < BurstSets; index++)
        issue(env.cores[BurstCore+index].evict_clean(set_lines[index][way]) >= 0, "EvictClean");
      env.wait_idle();
    end

    // traffic to the slice
    for (int core = 0; core < StreamCores; core++) begin
      env.cores[core].pool.delete();
      for (int index = 0; index < LinesEach; index++)
        env.cores[core].pool.push_back(env.line_in_slice(StreamSlice));
      env.cores[core].traffic = 1;
    end

    // bursts of multi-way records
    bursts = 0;
    overwritten = 0;
    stop_at = sb.cycle + cfg.cycles;
    while (sb.cycle < stop_at) begin
      env.wait_cycles(BurstEvery);
      for (int index = 0; index < BurstSets; index++) begin
        if (planted.exists(tag_ram) && planted[tag_ram].exists(sets[index])) overwritten++;
        for (int way = 0; way < Ways; way++)
          crw_ram_fault_pkg::request(tag_ram, crw_ram_fault_pkg::RamFlip, sets[index],
                                     way * tag_entry_width + TagFlipOffset);
        planted[tag_ram][sets[index]] = Ways;
      end
      env.wait_cycles(2);
      if (crw_ram_fault_pkg::pending() != 0) begin
        sb.fail("test", "planted tag flips were not served");
        crw_ram_fault_pkg::drop_requests();
      end
      for (int index = 0; index < BurstSets; index++)
        issue(env.cores[BurstCore+index].read_shared(set_lines[index][bursts%Ways]) >= 0,
              "ReadShared");
      for (int index = 0; index < BurstSets; index++) wait_core(BurstCore + index);
      for (int index = 0; index < BurstSets; index++)
        issue(env.cores[BurstCore+index].evict_clean(set_lines[index][bursts%Ways]) >= 0,
              "EvictClean");
      bursts++;
    end

    env.traffic(0);
    env.wait_idle();
    env.wait_cycles(2 * LogLatency + MaxGap);
    crw_ram_fault_pkg::set_hold(1);
    env.wait_cycles(8);
    while (owed_total() > 0) @(posedge env.vif.clk);
    polling = 0;
    env.wait_cycles(2 * LogLatency);
    crw_ram_fault_pkg::set_read_log(0);

    // totals
    // A flip planted into a row that a pass has read and not yet written
    // back is overwritten and never seen
    foreach (planted[ram]) overwritten += planted[ram].num();
    planted.delete();
    for (int source = ErrSrcTag; source <= ErrSrcDat; source++) begin
      int unsigned errors;
      read_reg(crw_ref_regs::err_count(StreamSlice, source), value);
      errors = definite[StreamSlice][source];
      sb.info($sformatf(
              "MEASURE slice %0d source %0d: %0d errors detected, %0d later reads of a flipped row, ERR_COUNT CE %0d UE %0d",
              StreamSlice,
              source,
              errors,
              rereads[StreamSlice][source],
              value[15:0],
              value[31:16]
              ));
      if (value[15:0] < errors || value[15:0] > errors + rereads[StreamSlice][source])
        sb.fail("test", $sformatf(
                "slice %0d source %0d: CE count %0d for %0d errors and %0d later reads of a flipped row",
                StreamSlice,
                source,
                value[15:0],
                errors,
                rereads[StreamSlice][source]
                ));
      if (value[31:16] != 0)
        sb.fail("test", $sformatf(
                "slice %0d source %0d: UE count %0d, but every flip was single", StreamSlice, source,
                value[31:16]));
    end
    for (int slice = 0; slice < MaxSlices; slice++) begin
      for (int source = ErrSrcTag; source <= ErrSrcDat; source++) begin
        if (slice != StreamSlice && definite[slice][source] > 0)
          sb.fail("test", $sformatf("%0d errors in slice %0d, which had no traffic",
                                    definite[slice][source], slice));
      end
    end
    read_reg(crw_ref_regs::err_reg(StreamSlice, crw_ref_regs::ErrStatusOff), value);
    if (value[1:0] != 2'b11)
      sb.fail("test", $sformatf("slice %0d ERR_STATUS %h, expected VALID and OVERFLOW", StreamSlice, value));
    sb.info($sformatf(
            "MEASURE error stream: %0d bursts (%0d rows overwritten), %0d polls, worst gap from a deadline to its poll %0d cycles, so each error held to %0d cycles, %0d late, %0d not polled in time",
            bursts,
            overwritten,
            polls,
            worst_gap,
            LogLatency + worst_gap + SampleSlack,
            late,
            unchecked
            ));
    if (buffer_reads != 0)
      sb.fail("test", $sformatf("%0d reads of flipped line-buffer rows, which the test does not count", buffer_reads));
    if (overwritten * 2 > bursts * BurstSets)
      sb.fail("test", $sformatf("%0d of %0d planted rows were overwritten before a read",
                                overwritten, bursts * BurstSets));
    if (definite[StreamSlice][ErrSrcTag] < (bursts * BurstSets - overwritten) * Ways)
      sb.fail("test", "fewer tag errors were detected than were planted and read");
    if (definite[StreamSlice][ErrSrcSf] == 0 || definite[StreamSlice][ErrSrcDat] == 0)
      sb.fail("test", "no random flip was made in the filter or data array");
    crw_ram_fault_pkg::set_hold(0);
    env.drain();
    env.readback();
  endtask

  function int unsigned owed_total();
    int unsigned total;
    total = 0;
    foreach (owed[slice, source]) total += owed[slice][source].size();
    return total;
  endfunction

  // Tag and filter rows are decoded in P2, two cycles after the read, and the
  // data array's result leaves three cycles after its access
  function int unsigned array_latency(int source);
    return (source == ErrSrcDat) ? 3 : 2;
  endfunction

  function int source_of(string kind);
    case (kind)
      "tag":   return ErrSrcTag;
      "sf":    return ErrSrcSf;
      "dat":   return ErrSrcDat;
      default: return -1;
    endcase
  endfunction

  task watch_reads();
    read_note_t notes[$];
    forever begin
      @(posedge env.vif.clk);
      #1;
      crw_ram_fault_pkg::take_reads(notes);
      foreach (notes[index]) note_read(notes[index], sb.cycle);
    end
  endtask

  function void note_read(read_note_t note, longint unsigned cycle);
    int    source;
    int    slice;
    owed_t entry;
    source = source_of(ram_kinds[note.ram]);
    slice  = ram_slices[note.ram];
    if (source < 0 || slice < 0) begin
      buffer_reads++;
      return;
    end

    // a row read again before its deadline
    foreach (owed[slice][source][index]) begin
      if (owed[slice][source][index].ram == note.ram && owed[slice][source][index].row == note.row &&
          !note.fresh) begin
        owed[slice][source][index].detected = cycle + array_latency(source);
        owed[slice][source][index].deadline = cycle + array_latency(source) + LogLatency;
        return;
      end
    end

    entry.ram      = note.ram;
    entry.row      = note.row;
    entry.detected = cycle + array_latency(source);
    entry.deadline = entry.detected + LogLatency;
    if (note.fresh) begin
      entry.errors = 1;
    end else if (planted.exists(note.ram) && planted[note.ram].exists(note.row)) begin
      entry.errors = planted[note.ram][note.row];
      planted[note.ram].delete(note.row);
      if (planted[note.ram].num() == 0) planted.delete(note.ram);
    end else begin
      rereads[slice][source]++;
      return;
    end
    definite[slice][source] += entry.errors;
    owed[slice][source].push_back(entry);
  endfunction

  // Earliest deadline first; a poll whose setup phase falls at or after a
  // deadline checks every error of its counter that is due by then
  task poll_counts(int unsigned max_gap);
    while (polling) begin
      longint unsigned earliest;
      int              slice;
      int              source;
      int unsigned     required;
      xfer_t           xfer;
      earliest = '1;
      slice    = -1;
      source   = -1;
      foreach (owed[pick_slice, pick_source]) begin
        foreach (owed[pick_slice][pick_source][index]) begin
          if (owed[pick_slice][pick_source][index].deadline < earliest) begin
            earliest = owed[pick_slice][pick_source][index].deadline;
            slice    = pick_slice;
            source   = pick_source;
          end
        end
      end
      if (slice < 0 || earliest > sb.cycle + 1) begin
        @(posedge env.vif.clk);
        continue;
      end

      apb_read(crw_ref_regs::err_count(slice, source), xfer);
      polls++;
      required = due[slice][source];
      for (int index = owed[slice][source].size() - 1; index >= 0; index--) begin
        owed_t entry;
        entry = owed[slice][source][index];
        if (entry.deadline > xfer.started) continue;
        required += entry.errors;
        if (xfer.started - entry.deadline > worst_gap) worst_gap = xfer.started - entry.deadline;
        if (xfer.started - entry.deadline > max_gap) begin
          unchecked++;
          if (unchecked <= 4)
            sb.fail("test", $sformatf(
                    "slice %0d source %0d: errors detected at cycle %0d were first polled %0d cycles after their deadline",
                    slice,
                    source,
                    entry.detected,
                    xfer.started - entry.deadline
                    ));
        end
        owed[slice][source].delete(index);
      end
      due[slice][source] = required;
      if (xfer.data[15:0] < required) begin
        late++;
        if (late <= 8)
          sb.fail("test", $sformatf(
                  "slice %0d source %0d: ERR_COUNT CE %0d at cycle %0d, expected at least %0d errors due 32 cycles after detection",
                  slice,
                  source,
                  xfer.data[15:0],
                  xfer.started,
                  required
                  ));
      end
    end
  endtask
endclass
