// =============================================================================
// crw_tests_ports.svh : Top-level tests of hung, slow and late core ports
// =============================================================================

class crw_tests_ports extends crw_tests_release;
`ifdef CRW_TB_CFG
  localparam cfg_t BuildCfg = `CRW_TB_CFG;
`else
  localparam cfg_t BuildCfg = CrwCfgFull;
`endif

  // Every slice ends what waits on a disabled core within this many cycles
  // of the bit being set (section 8.3)
  localparam int unsigned DisableBound = 16;

  // Longest wait of the home for the CompAck of a read whose forwarding owner
  // went silent (section 8.3)
  localparam int unsigned ForwardWait = 2048;

  // A request of an idle slice that waits on no disabled core. This is a
  // testbench figure, about twenty memory latencies of the default model.
  localparam int unsigned ServiceBound = 1000;

  localparam int unsigned SnoopSource = 4;
  localparam int unsigned ProtocolSource = 5;

  typedef struct {
    int unsigned     core;
    int              txn;
    req_op_e         op;
    line_addr_t      line;
    longint unsigned issued;
  } sent_t;

  function new(crw_env env);
    super.new(env);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "disabled_mid_snpdata":          disabled_mid_message(1'b0);
      "disabled_mid_fwd_compdata":     disabled_mid_message(1'b1);
      "slow_requester_forwards":       slow_requester_forwards();
      "stalled_requester_slice_dat":   stalled_requester_slice_dat();
      "snoop_answer_at_expiry":        snoop_answer_at_expiry(1'b0);
      "snoop_answer_at_expiry_victim": snoop_answer_at_expiry(1'b1);
      default:                         found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  task read_reg(logic [15:0] addr, output logic [31:0] data);
    int unsigned queued;
    queued = env.apb.done_q.size();
    env.apb.read(addr);
    do @(posedge env.vif.clk); while (env.apb.done_q.size() <= queued);
    data = env.apb.done_q[queued].data;
    if (env.apb.done_q[queued].slverr)
      sb.fail("test", $sformatf("read of register %h answered PSLVERR", addr));
  endtask

  task read_ue(int unsigned slice, int unsigned source, output int unsigned count);
    logic [31:0] data;
    read_reg(crw_ref_regs::err_count(slice, source), data);
    count = data[31:16];
  endtask

  // No slice holds an error record, and no interrupt status bit is set
  task expect_no_errors(string what);
    logic [31:0] data;
    for (int slice = 0; slice < BuildCfg.NumSlices; slice++) begin
      read_reg(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), data);
      if (data[0])
        sb.fail("test", $sformatf("%s: slice %0d logged an error (ERR_STATUS %h)", what, slice, data
                ));
    end
    read_reg(crw_ref_regs::IrqStatus, data);
    if (data != '0) sb.fail("test", $sformatf("%s: IRQ_STATUS is %h", what, data));
  endtask

  // Completions and DBIDs that reached a core for one txn since a cycle
  function void completions(int unsigned core, int unsigned txn, longint unsigned since,
                            output int unsigned comp, output int unsigned dbid,
                            output int unsigned data);
    comp = 0;
    dbid = 0;
    data = 0;
    foreach (env.port_log[core][index]) begin
      crw_env::port_msg_t entry;
      entry = env.port_log[core][index];
      if (entry.cycle < since || entry.txn != txn) continue;
      if (entry.channel == "RSP" && entry.op == "RspComp") comp++;
      if (entry.channel == "RSP" && entry.op == "RspDbid") dbid++;
      if (entry.channel == "DAT" && entry.op == "DatCompData" && entry.beat == 0) data++;
    end
  endfunction

  task send(int unsigned core, int txn, req_op_e op, line_addr_t line, ref sent_t list[$]);
    issue(txn >= 0, op.name());
    if (txn >= 0) list.push_back('{core, txn, op, line, sb.cycle});
  endtask

  // Every request ends within the limit of its issue with exactly one
  // completion (section 4.5)
  task wait_sent(sent_t list[$], longint unsigned limit, string what);
    bit open;
    do begin
      @(posedge env.vif.clk);
      open = 0;
      foreach (list[index]) begin
        if (!env.cores[list[index].core].line_busy(list[index].line)) continue;
        open = 1;
        if (sb.cycle - list[index].issued > limit) begin
          sb.fail("test", $sformatf(
                  "%s: core%0d's %s of line %h (txn %0d) not completed %0d cycles after %0d",
                  what,
                  list[index].core,
                  list[index].op.name(),
                  list[index].line,
                  list[index].txn,
                  limit,
                  list[index].issued
                  ));
          stop_hung();
        end
      end
    end while (open);
    foreach (list[index]) begin
      int unsigned comp;
      int unsigned dbid;
      int unsigned data;
      completions(list[index].core, list[index].txn, list[index].issued, comp, dbid, data);
      case (list[index].op)
        ReqWriteBack: begin
          if (dbid != 1 || comp != 0 || data != 0)
            sb.fail("test", $sformatf(
                    "%s: WriteBack of line %h got %0d DBID, %0d Comp, %0d CompData",
                    what,
                    list[index].line,
                    dbid,
                    comp,
                    data
                    ));
        end
        default: begin
          if (data != 1 || comp != 0)
            sb.fail("test", $sformatf(
                    "%s: %s of line %h got %0d CompData and %0d Comp",
                    what,
                    list[index].op.name(),
                    list[index].line,
                    data,
                    comp
                    ));
        end
      endcase
    end
  endtask

  function addr_t operand_of(line_addr_t line, int unsigned word);
    return crw_line_addr(line) | addr_t'(8 * (word % 8));
  endfunction

  // The first snoop of a line that reached a core after a cycle
  function longint unsigned snoop_arrival(int unsigned core, line_addr_t line,
                                          longint unsigned after, output snp_op_e op,
                                          output bit fwd, output bit copy);
    foreach (env.cores[core].snoop_log[index]) begin
      crw_core_bfm::snoop_seen_t entry;
      entry = env.cores[core].snoop_log[index];
      if (entry.line == line && entry.cycle > after) begin
        op   = entry.op;
        fwd  = entry.fwd;
        copy = entry.copy;
        return entry.cycle;
      end
    end
    op   = SnpShared;
    fwd  = 0;
    copy = 0;
    return 0;
  endfunction

  // Cycle of the last CompData beat that reached a core for one txn since a
  // cycle, or 0
  function longint unsigned last_beat_cycle(int unsigned core, int unsigned txn,
                                            longint unsigned since);
    foreach (env.port_log[core][index]) begin
      crw_env::port_msg_t entry;
      entry = env.port_log[core][index];
      if (entry.cycle >= since && entry.channel == "DAT" && entry.op == "DatCompData" &&
          entry.txn == txn && entry.beat == 1)
        return entry.cycle;
    end
    return 0;
  endfunction

  // One ReadShared, timed from its REQ to its last CompData beat at the core
  task timed_read(int unsigned core, line_addr_t line, longint unsigned bound, string what,
                  output int txn, output longint unsigned sent, output longint unsigned latency,
                  output bit late);
    longint unsigned last;
    sent = 0;
    latency = 0;
    late = 1;
    txn = env.cores[core].read_shared(line);
    issue(txn >= 0, what);
    if (txn < 0) return;
    for (int guard = 0; guard < 100; guard++) begin
      if (env.cores[core].txns[txn].phase != crw_core_bfm::TxQueued) break;
      @(posedge env.vif.clk);
    end
    if (env.cores[core].txns[txn].phase == crw_core_bfm::TxQueued) begin
      sb.fail("test", $sformatf("%s: core%0d's REQ for line %h was not sent", what, core, line));
      return;
    end
    sent = env.cores[core].txns[txn].sent_cycle;
    last = 0;
    while (last == 0 && sb.cycle <= sent + bound) begin
      @(posedge env.vif.clk);
      last = last_beat_cycle(core, txn, sent);
    end
    if (last == 0) return;
    latency = last - sent;
    late = latency > bound;
  endtask

  task start_range(line_addr_t line, logic [31:0] command);
    addr_t addr;
    addr = crw_line_addr(line);
    env.apb.write(crw_ref_regs::MntStartLo, addr[31:0]);
    env.apb.write(crw_ref_regs::MntStartHi, 32'(addr[47:32]));
    env.apb.write(crw_ref_regs::MntEndLo, addr[31:0]);
    env.apb.write(crw_ref_regs::MntEndHi, 32'(addr[47:32]));
    env.apb.write(crw_ref_regs::MntCmd, command);
    apb_wait();
    foreach (env.apb.done_q[index]) begin
      if (env.apb.done_q[index].slverr)
        sb.fail("test", "maintenance register write answered PSLVERR");
    end
    env.apb.done_q.delete();
  endtask

  // ===========================================================================
  // Core disabled between the beats of a two-beat message
  // ===========================================================================

  // Core 4 owns a line of slice 2 in M, and core 5 reads it. Core 4 answers
  // the SnpShared with SnpResp (fwded, copy), forwards both CompData beats to
  // core 5 and sends beat 0 of its SnpRespData, and then hangs: it sends
  // nothing more and returns no credit. With in_compdata it hangs after
  // beat 0 of the forwarded CompData instead. Software sets its SNP_DISABLE
  // bit a few cycles later, swept over 0 to 20. Core 5 must end with exactly
  // one whole CompData for its read, and later Atomics, WriteBacks and reads
  // of the slice by other cores, and reads of core 5, must each complete once
  // and in time. The line that core 4 held dirty is poisoned for a later
  // reader, because its SnpRespData never arrived whole.
  task disabled_mid_message(bit in_compdata);
    localparam int unsigned Hung = 4;
    int unsigned delays[$] = '{0, 1, 6, 13, 20};
    foreach (delays[index]) hang_point(delays[index], in_compdata);

    // Software resets the hung core, which stays disabled and quiet, so that
    // the beat it still holds is not counted as open work
    env.cores[Hung].abandon(1'b1);
    env.cores[Hung].stalled = 0;
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  task hang_point(int unsigned delay, bit in_compdata);
    localparam int unsigned Hung = 4;
    localparam int unsigned Requester = 5;
    localparam int unsigned Reader = 6;
    localparam int unsigned FirstUser = 8;
    localparam int unsigned Users = 6;
    localparam int unsigned LineSlice = 2;
    line_addr_t line;
    longint unsigned issued;
    longint unsigned arrived;
    longint unsigned hung_cycle;
    longint unsigned set_cycle;
    int unsigned left;
    int txn;
    int unsigned messages;
    int unsigned beats;
    snp_op_e op;
    bit fwd;
    bit copy;
    line_addr_t dirty[Users][2];
    line_addr_t operands[Users][2];
    line_addr_t reads[2];
    sent_t round[$];
    string where;

    where = in_compdata ? "forwarded CompData" : "SnpRespData";
    sb.info($sformatf(
            "point: core %0d hangs after beat 0 of its %s, disabled %0d cycles later",
            Hung,
            where,
            delay
            ));
    env.start();
    log_all();
    env.log_ports = 1;
    line = env.line_in_slice(LineSlice);
    issue_wait(Hung, env.cores[Hung].read_unique(line, 1'b1), line, "ReadUnique with store");
    if (env.cores[Hung].state_of(line) != StM)
      sb.fail("test", $sformatf(
              "core %0d holds the line in %s, not M",
              Hung,
              crw_state_name(
                  env.cores[Hung].state_of(line)
              )
              ));

    // the answer leaves one beat at a time, and core 4 stops after beat 0
    env.cores[Requester].record = 1;
    env.cores[Reader].record = 1;
    issued = sb.cycle;
    txn = env.cores[Requester].read_shared(line);
    issue(txn >= 0, "ReadShared");
    left = in_compdata ? 3 : 1;
    for (int guard = 0; guard < 500 && env.cores[Hung].dat_q.size() != left; guard++)
      @(posedge env.vif.clk);
    env.cores[Hung].stalled = 1;
    hung_cycle = sb.cycle;
    env.ref_model.lost_line(line, 1'b0);
    arrived = snoop_arrival(Hung, line, issued, op, fwd, copy);
    if (arrived == 0 || op != SnpShared || !fwd || !copy)
      sb.fail("test", $sformatf(
              "core %0d was not sent SnpShared with fwd and copy (arrival %0d, %s fwd %0d copy %0d)",
              Hung,
              arrived,
              op.name(),
              fwd,
              copy
              ));
    if (env.cores[Hung].dat_q.size() != left) begin
      sb.fail("test", $sformatf(
              "core %0d has %0d DAT beats left when it hangs, expected %0d",
              Hung,
              env.cores[Hung].dat_q.size(),
              left
              ));
      stop_hung();
    end
    if (env.cores[Hung].dat_q[0].op != (in_compdata ? DatCompData : DatSnpRespData) ||
        env.cores[Hung].dat_q[0].beat != 1'b1)
      sb.fail("test", $sformatf(
              "core %0d hangs before %s beat %0d, not beat 1 of its %s",
              Hung,
              env.cores[Hung].dat_q[0].op.name(),
              env.cores[Hung].dat_q[0].beat,
              where
              ));
    if (env.cores[Hung].rsp_q.size() != 0)
      sb.fail("test", $sformatf("core %0d hangs before its SnpResp left", Hung));
    sb.info($sformatf(
            "core %0d hangs at cycle %0d, %0d cycles after the snoop arrived",
            Hung,
            hung_cycle,
            hung_cycle - arrived
            ));

    // software disables core 4
    env.wait_cycles(delay);
    soft_disable(Hung, set_cycle);
    sb.info($sformatf(
            "SNP_DISABLE[%0d] set by cycle %0d, %0d cycles after the hang",
            Hung,
            set_cycle,
            set_cycle - hung_cycle
            ));

    // core 5's read ends with one whole line
    wait_line_limit(Requester, line, ForwardWait + DisableBound + 400,
                    "ReadShared of the hung core's line");
    env.wait_cycles(DisableBound);
    if (!in_compdata) expect_poison(Requester, line, 2'b00, "CompData forwarded before the hang");

    // later requests of the slice, none of which waits on core 4
    while (sb.cycle < set_cycle + DisableBound) @(posedge env.vif.clk);
    for (int user = 0; user < Users; user++) begin
      for (int index = 0; index < 2; index++) begin
        dirty[user][index] = env.line_in_slice(LineSlice);
        operands[user][index] = env.line_in_slice(LineSlice);
      end
    end
    foreach (reads[index]) reads[index] = env.line_in_slice(LineSlice);
    round.delete();
    send(Reader, env.cores[Reader].read_shared(line), ReqReadShared, line, round);
    foreach (reads[index])
      send(Requester, env.cores[Requester].read_shared(reads[index]), ReqReadShared, reads[index],
           round);
    for (int user = 0; user < Users; user++) begin
      int unsigned core;
      core = FirstUser + user;
      for (int index = 0; index < 2; index++) begin
        send(core, env.cores[core].read_unique(dirty[user][index], 1'b1), ReqReadUnique,
             dirty[user][index], round);
        send(core, env.cores[core].atomic(
             operand_of(operands[user][index], user), AtomAdd, 1'b1, 64'(user + 1), '0), ReqAtomic,
             operands[user][index], round);
      end
    end
    wait_sent(round, ServiceBound, "first round after the disable");
    expect_poison(Reader, line, 2'b11, "ReadShared of the line the hung core owned dirty");

    round.delete();
    send(FirstUser, env.cores[FirstUser].atomic(operand_of(line, 1), AtomAdd, 1'b1, 64'h11, '0),
         ReqAtomic, line, round);
    for (int user = 0; user < Users; user++) begin
      int unsigned core;
      core = FirstUser + user;
      for (int index = 0; index < 2; index++) begin
        send(core, env.cores[core].write_back(dirty[user][index]), ReqWriteBack, dirty[user][index],
             round);
        send(core, env.cores[core].atomic(
             operand_of(operands[user][index], user + 3), AtomXor, 1'b1, 64'h5A, '0), ReqAtomic,
             operands[user][index], round);
      end
    end
    wait_sent(round, ServiceBound, "second round after the disable");

    // one CompData for the read
    env.compdata_count(Requester, txn, issued, messages, beats);
    sb.info($sformatf(
            "MEASURE requester_compdata=%0d messages, %0d beats for txn %0d", messages, beats, txn
            ));
    expect_eq(messages, 1, "CompData messages to the requester for its read");
    expect_eq(beats, 2, "CompData beats to the requester for its read");
    if (env.cores[Requester].partial.num() != 0) sb.fail("test", "the requester holds a half line");
    sb.info($sformatf(
            "MEASURE late_messages=%0d messages reached core%0d after its bound",
            env.late_messages[Hung],
            Hung
            ));
    check_sticky(Hung, 1'b0);
  endtask

  // ===========================================================================
  // Forwards to a requester that stops consuming DAT
  // ===========================================================================

  // Core 6 owns XbarDatDepth / 2 + 1 lines of slice 3 in M. Core 7 takes two
  // CompData into its 4-beat DAT buffer and stops consuming DAT, so the home
  // has no DAT credit for it. Core 7 then reads core 6's lines 20 cycles
  // apart, and core 6 answers every SnpShared within 4 cycles with SnpResp
  // (fwded, copy), the CompData to core 7 and the SnpRespData to the slice.
  // Core 7 consumes again after 4,608 + 400 cycles. No snoop may time out,
  // core 6 must stay enabled, no error may be logged, and every read must
  // complete once with the data of core 6's store, unpoisoned.
  task slow_requester_forwards();
    localparam int unsigned Owner = 6;
    localparam int unsigned Requester = 7;
    localparam int unsigned Reader = 9;
    localparam int unsigned LineSlice = 3;
    localparam int unsigned AnswerDelay = 3;
    localparam int unsigned Spacing = 20;
    localparam int unsigned Hold = 4608 + 400;
    int unsigned count;
    line_addr_t lines[$];
    line_addr_t filled[2];
    int txns[$];
    longint unsigned issued[$];
    longint unsigned resumed;
    logic [31:0] data;
    int unsigned ue;
    int unsigned waiting;

    count = BuildCfg.XbarDatDepth / 2 + 1;
    env.start();
    log_all();
    env.log_ports = 1;
    if (cfg.dat_depth != 4)
      sb.fail("test", $sformatf(
              "the requester's DAT buffer is %0d beats, the case needs 4", cfg.dat_depth));
    for (int index = 0; index < count; index++) begin
      lines.push_back(env.line_in_slice(LineSlice));
      issue_wait(Owner, env.cores[Owner].read_unique(lines[index], 1'b1), lines[index],
                 "ReadUnique with store");
      if (env.cores[Owner].state_of(lines[index]) != StM)
        sb.fail("test", $sformatf(
                "core %0d holds line %h in %s, not M",
                Owner,
                lines[index],
                crw_state_name(
                    env.cores[Owner].state_of(lines[index])
                )
                ));
    end

    // the requester's DAT buffer fills and stays full
    env.cores[Requester].hold_dat_credits = 1;
    foreach (filled[index]) begin
      filled[index] = env.line_in_slice(LineSlice);
      issue_wait(Requester, env.cores[Requester].read_shared(filled[index]), filled[index],
                 "ReadShared into the DAT buffer");
    end
    if (env.cores[Requester].dat_free != 0 || env.cores[Requester].dat_owed != cfg.dat_depth)
      sb.fail("test", $sformatf(
              "core %0d holds %0d of its %0d DAT buffer beats, and the home %0d credits",
              Requester,
              env.cores[Requester].dat_owed,
              cfg.dat_depth,
              env.cores[Requester].dat_free
              ));

    // the reads of the owner's lines
    env.cores[Owner].snoop_extra = AnswerDelay;
    env.cores[Requester].record  = 1;
    foreach (lines[index]) begin
      issued.push_back(sb.cycle);
      txns.push_back(env.cores[Requester].read_shared(lines[index]));
      issue(txns[index] >= 0, "ReadShared of an owned line");
      env.wait_cycles(Spacing);
    end
    while (sb.cycle < issued[$] + Hold) @(posedge env.vif.clk);

    // every snoop was forwarded with a copy, and the owner has sent all it owes the home
    foreach (lines[index]) begin
      snp_op_e op;
      bit fwd;
      bit copy;
      if (snoop_arrival(
              Owner, lines[index], issued[index], op, fwd, copy
          ) == 0 || op != SnpShared || !fwd || !copy)
        sb.fail("test", $sformatf(
                "line %h: core %0d was not sent SnpShared with fwd and copy", lines[index], Owner));
    end
    waiting = 0;
    foreach (env.cores[Owner].dat_q[index])
      if (env.cores[Owner].dat_q[index].op == DatSnpRespData) waiting++;
    if (waiting != 0)
      sb.fail("test", $sformatf(
              "%0d SnpRespData beats of core %0d still wait for DAT credits after %0d cycles",
              waiting,
              Owner,
              Hold
              ));
    read_reg(crw_ref_regs::SnpDisable, data);
    if (data[Owner]) begin
      sb.fail("test", $sformatf(
              "core %0d was snoop-disabled while the requester held its DAT input", Owner));
      count_disabled(Owner, sb.cycle);
      foreach (lines[index]) env.ref_model.lost_line(lines[index], 1'b0);
    end
    read_ue(LineSlice, SnoopSource, ue);
    expect_eq(ue, 0, "snoop timeouts counted while the requester held its DAT input");
    expect_no_errors("requester holding its DAT input");

    // the requester consumes again
    env.cores[Requester].hold_dat_credits = 0;
    resumed = sb.cycle;
    foreach (lines[index])
      wait_line_limit(Requester, lines[index], ServiceBound, "ReadShared of an owned line");
    sb.info($sformatf(
            "MEASURE resumed_reads=%0d cycles from the requester's resume to its last read",
            sb.cycle - resumed
            ));
    env.wait_cycles(200);
    foreach (lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Requester, txns[index], issued[index], messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to the requester",
                lines[index],
                messages,
                beats
                ));
      expect_poison(Requester, lines[index], 2'b00, "ReadShared of an owned line");
    end

    // the owner's data reached the home
    env.cores[Reader].record = 1;
    foreach (lines[index]) begin
      issue(env.cores[Reader].read_shared(lines[index]) >= 0, "ReadShared after the forwards");
      wait_line_limit(Reader, lines[index], ServiceBound, "ReadShared after the forwards");
      expect_poison(Reader, lines[index], 2'b00, "ReadShared after the forwards");
    end
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Slice CompData behind a requester that stops consuming DAT
  // ===========================================================================

  // Core 10 takes two CompData of slice 1 into its 4-beat DAT buffer and
  // stops consuming DAT. It then reads XbarDatDepth / 2 + 2 fresh lines of
  // slice 6, alternately ReadShared and ReadUnique, which memory serves, so
  // their CompData can fill the slice link's DAT buffer and two lines are
  // left in the slice. Core 11 then reads, one at a time, lines of slice 6
  // that it left in the LLC with no holder. While core 10 still holds its
  // credits, each of those reads must deliver its last beat within
  // ReadBound cycles of its REQ. Core 10 consumes again Hold cycles after
  // the first of them, and then every read of both cores must complete once,
  // unpoisoned and with the reference data, and no error may be logged.
  task stalled_requester_slice_dat();
    localparam int unsigned Stalled = 10;
    localparam int unsigned Reader = 11;
    localparam int unsigned LineSlice = 6;
    localparam int unsigned FillSlice = 1;
    localparam int unsigned ReaderReads = 4;
    localparam int unsigned Hold = 1000;

    // An unloaded read hit reaches its first CompData beat within 18 cycles of
    // its REQ (section 1.3), and the egress sends the second beat in the next
    // cycle
    localparam int unsigned HitLatency = 18;
    localparam int unsigned ReadBound = HitLatency + 1;

    int unsigned stalled_reads;
    int unsigned kept;
    line_addr_t filled[2];
    line_addr_t stalled_lines[$];
    line_addr_t reader_lines[$];
    int stalled_txns[$];
    int reader_txns[$];
    longint unsigned reader_sent[$];
    longint unsigned stalled_since;
    longint unsigned first_read;
    longint unsigned resumed;
    longint unsigned base_reads;
    longint unsigned hit_reads;
    longint unsigned retries;
    longint unsigned worst;
    int held;
    logic [31:0] data;

    stalled_reads = BuildCfg.XbarDatDepth / 2 + 2;
    env.start();
    log_all();
    env.log_ports = 1;
    if (cfg.dat_depth != 4)
      sb.fail("test", $sformatf(
              "the stalled core's DAT buffer is %0d beats, the case needs 4", cfg.dat_depth));

    // The stalled reads keep a general tracker while their data is in the
    // slice or they find no CompAck-wait entry, and the reader needs one more
    kept = stalled_reads > BuildCfg.AckWait + 2 ? stalled_reads - BuildCfg.AckWait : 2;
    if (kept >= BuildCfg.TrkGen)
      sb.fail("test", $sformatf(
              "%0d stalled reads can hold %0d of the %0d general trackers of a slice",
              stalled_reads,
              kept,
              BuildCfg.TrkGen
              ));

    // lines of distinct LLC and filter sets, so no read evicts another
    for (int index = 0; index < ReaderReads; index++)
      reader_lines.push_back(env.line_in_set(LineSlice, index));
    for (int index = 0; index < stalled_reads; index++)
      stalled_lines.push_back(env.line_in_set(LineSlice, ReaderReads + index));

    // the reader's lines in the LLC (PART_CFG AllocBoth), with no holder
    preload(Reader, reader_lines);

    // the stalled core's DAT buffer fills and stays full
    env.cores[Stalled].hold_dat_credits = 1;
    foreach (filled[index]) begin
      filled[index] = env.line_in_slice(FillSlice);
      issue_wait(Stalled, env.cores[Stalled].read_shared(filled[index]), filled[index],
                 "ReadShared into the DAT buffer");
    end
    if (env.cores[Stalled].dat_free != 0 || env.cores[Stalled].dat_owed != cfg.dat_depth)
      sb.fail("test", $sformatf(
              "core %0d holds %0d of its %0d DAT buffer beats, and the home %0d credits",
              Stalled,
              env.cores[Stalled].dat_owed,
              cfg.dat_depth,
              env.cores[Stalled].dat_free
              ));

    // the stalled core's reads of slice 6
    env.cores[Stalled].record = 1;
    env.cores[Reader].record  = 1;
    env.cores[Reader].done_q.delete();
    stalled_since = sb.cycle;
    base_reads = env.mems[LineSlice].reads_accepted;
    retries = env.cores[Reader].retries;
    foreach (stalled_lines[index]) begin
      int txn;
      if (index % 2 == 0) txn = env.cores[Stalled].read_shared(stalled_lines[index]);
      else txn = env.cores[Stalled].read_unique(stalled_lines[index], 1'b0);
      issue(txn >= 0, "read of the stalled core");
      stalled_txns.push_back(txn);
    end
    for (int guard = 0; guard < 2000; guard++) begin
      if (env.mems[LineSlice].reads_accepted - base_reads == stalled_reads &&
          env.mems[LineSlice].reads_open() == 0)
        break;
      @(posedge env.vif.clk);
    end
    if (env.mems[LineSlice].reads_accepted - base_reads != stalled_reads ||
        env.mems[LineSlice].reads_open() != 0) begin
      sb.fail("test", $sformatf(
              "memory of slice %0d served %0d of the %0d reads of core %0d",
              LineSlice,
              env.mems[LineSlice].reads_accepted - base_reads,
              stalled_reads,
              Stalled
              ));
      stop_hung();
    end

    // fills into the egress and the slice link
    env.wait_cycles(50);
    foreach (stalled_lines[index]) begin
      expect_open(Stalled, stalled_lines[index], "read of the stalled core before the reader");
      expect_no_compdata(Stalled, stalled_txns[index], stalled_since,
                         "read of the stalled core before the reader");
    end
    sb.info($sformatf(
            "core %0d holds %0d reads of slice %0d (%0d beats) without a DAT credit since cycle %0d, memory answered them by cycle %0d",
            Stalled,
            stalled_reads,
            LineSlice,
            2 * stalled_reads,
            stalled_since,
            sb.cycle - 50
            ));

    // the reader's hits while the stalled core holds its credits
    hit_reads = env.mems[LineSlice].reads_accepted;
    first_read = sb.cycle;
    worst = 0;
    held = -1;
    foreach (reader_lines[index]) begin
      int txn;
      longint unsigned sent;
      longint unsigned latency;
      bit late;
      timed_read(Reader, reader_lines[index], ReadBound, "ReadShared of the reader", txn, sent,
                 latency, late);
      reader_txns.push_back(txn);
      reader_sent.push_back(sent);
      if (late) begin
        held = index;
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h sent at cycle %0d has no whole CompData %0d cycles later, while core %0d holds %0d reads of slice %0d without a DAT credit",
                Reader,
                reader_lines[index],
                sent,
                ReadBound,
                Stalled,
                stalled_reads,
                LineSlice
                ));
        break;
      end
      if (latency > worst) worst = latency;
      env.wait_cycles(10);
    end
    sb.info($sformatf(
            "MEASURE stalled_hits=%0d of %0d reads of core %0d within %0d cycles while core %0d held its DAT credits, worst %0d",
            held < 0 ? ReaderReads : held,
            ReaderReads,
            Reader,
            ReadBound,
            Stalled,
            worst
            ));

    // the stalled core has received nothing and consumes again
    while (sb.cycle < first_read + Hold) @(posedge env.vif.clk);
    foreach (stalled_lines[index])
      expect_no_compdata(Stalled, stalled_txns[index], stalled_since,
                         "read of the stalled core while it holds its credits");
    // The stalled core is held to its share of the pool (section 4.15), so only
    // its own requests may be retried
    expect_eq(env.cores[Reader].retries - retries, 0,
              "Retries of core 11 while core 10 held its DAT credits");
    if (held >= 0 && !env.cores[Reader].line_busy(reader_lines[held]))
      sb.info($sformatf(
              "core %0d's late read of line %h completed before cycle %0d",
              Reader,
              reader_lines[held],
              sb.cycle
              ));
    env.cores[Stalled].hold_dat_credits = 0;
    resumed = sb.cycle;
    sb.info($sformatf("core %0d consumes DAT again at cycle %0d", Stalled, resumed));
    foreach (stalled_lines[index])
      wait_line_limit(Stalled, stalled_lines[index], ServiceBound, "read of the stalled core");
    if (held >= 0) begin
      longint unsigned last;
      wait_line_limit(Reader, reader_lines[held], ServiceBound, "late ReadShared of the reader");
      last = last_beat_cycle(Reader, reader_txns[held], reader_sent[held]);
      sb.info($sformatf(
              "MEASURE held_read=%0d cycles from REQ at %0d to the last beat at %0d, %0d cycles after core %0d consumed again",
              last - reader_sent[held],
              reader_sent[held],
              last,
              last - resumed,
              Stalled
              ));
    end

    // the reads that were not sent, once the stalled core consumes
    for (int index = held + 1; held >= 0 && index < ReaderReads; index++) begin
      int txn;
      longint unsigned sent;
      longint unsigned latency;
      bit late;
      timed_read(Reader, reader_lines[index], ReadBound,
                 "ReadShared of the reader after the resume", txn, sent, latency, late);
      reader_txns.push_back(txn);
      reader_sent.push_back(sent);
      if (late)
        sb.fail("test", $sformatf(
                "core %0d's ReadShared of line %h sent at cycle %0d after the resume has no whole CompData %0d cycles later",
                Reader,
                reader_lines[index],
                sent,
                ReadBound
                ));
      env.wait_cycles(10);
    end
    foreach (reader_lines[index])
      wait_line_limit(Reader, reader_lines[index], ServiceBound, "ReadShared of the reader");
    expect_eq(env.mems[LineSlice].reads_accepted, hit_reads, "memory reads of the reader's hits");

    // one whole clean CompData for every read
    env.wait_cycles(100);
    foreach (stalled_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Stalled, stalled_txns[index], stalled_since, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                stalled_lines[index],
                messages,
                beats,
                Stalled
                ));
      expect_poison(Stalled, stalled_lines[index], 2'b00, "read of the stalled core");
    end
    foreach (reader_lines[index]) begin
      int unsigned messages;
      int unsigned beats;
      env.compdata_count(Reader, reader_txns[index], reader_sent[index], messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "line %h: %0d CompData messages and %0d beats to core %0d",
                reader_lines[index],
                messages,
                beats,
                Reader
                ));
      expect_poison(Reader, reader_lines[index], 2'b00, "ReadShared of the reader");
    end
    read_reg(crw_ref_regs::SnpDisable, data);
    expect_eq(data, 0, "SNP_DISABLE at the end");
    expect_no_errors("end of the test");
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Snoop answer in the cycle its snoop times out
  // ===========================================================================

  // Core 1 owns a line in M. Core 2 reads it, or with victim a CLEAN_INV_RANGE
  // of the line sends core 1 SnpInvalidate, and core 1 answers a swept number
  // of cycles after the snoop arrived, across the timeout window of the
  // build, so that its SnpResp reaches the slice before, in and after the
  // cycle in which the snoop times out. Each point starts from reset.
  // A snoop that timed out (SNP_DISABLE set) counts one snoop timeout in
  // ERR_COUNT of the line's slice, its record is that timeout, the answer is
  // dropped and logged as a protocol error (one error for each of its two
  // messages at most), and a later reader gets the line poisoned. A snoop
  // answered in time counts and logs nothing, and the line is read clean.
  task snoop_answer_at_expiry(bit victim);
    int unsigned first;
    int unsigned last;
    int unsigned expired;
    int unsigned answered;
    if (BuildCfg.SnpTimeout > 64) begin
      sb.fail("test", $sformatf(
              "the sweep is sized for a snoop timeout of at most 64 cycles, this build has %0d",
              BuildCfg.SnpTimeout
              ));
      env.finish();
    end
    first = BuildCfg.SnpTimeout - 4;
    last = BuildCfg.SnpTimeout * 9 / 8 + 8;
    expired = 0;
    answered = 0;
    for (int unsigned delay = first; delay <= last; delay++) begin
      bit timed_out;
      expiry_point(delay, victim, timed_out);
      if (timed_out) expired++;
      else answered++;
    end
    sb.info($sformatf(
            "MEASURE expiry_sweep=%0d points timed out, %0d answered in time", expired, answered));
    if (expired == 0 || answered == 0)
      sb.fail("test", $sformatf(
              "the sweep of %0d to %0d cycles did not straddle the timeout", first, last));
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  task expiry_point(int unsigned delay, bit victim, output bit timed_out);
    localparam int unsigned Owner = 1;
    localparam int unsigned Requester = 2;
    localparam int unsigned Reader = 3;
    localparam int unsigned LineSlice = 5;
    line_addr_t line;
    addr_t addr;
    longint unsigned since;
    longint unsigned arrived;
    snp_op_e op;
    bit fwd;
    bit copy;
    int txn;
    int unsigned snoop_ue;
    int unsigned protocol_ue;
    int unsigned messages;
    int unsigned beats;
    logic [31:0] data;
    logic [31:0] status;
    logic [31:0] synd;
    logic [31:0] addr_lo;
    logic [31:0] addr_hi;
    crw_apb_master::xfer_t xfer;

    env.start();
    log_all();
    env.log_ports = 1;
    line = env.line_in_slice(LineSlice);
    addr = crw_line_addr(line);
    issue_wait(Owner, env.cores[Owner].read_unique(line, 1'b1), line, "ReadUnique with store");

    // the line may be poisoned in the home before the test sees the timeout
    env.ref_model.lost_line(line, 1'b0);
    env.cores[Owner].snoop_extra = delay;
    since = sb.cycle;
    txn = -1;
    if (victim) begin
      start_range(line, 32'd3);
      wait_mnt_done("CLEAN_INV_RANGE of the owned line");
    end else begin
      env.cores[Requester].record = 1;
      txn = env.cores[Requester].read_shared(line);
      issue(txn >= 0, "ReadShared");
      wait_line_limit(Requester, line, ForwardWait + 1200, "ReadShared of the owned line");
    end
    env.wait_cycles(DisableBound);
    env.cores[Owner].snoop_extra = 0;
    arrived = snoop_arrival(Owner, line, since, op, fwd, copy);
    if (arrived == 0 || op != (victim ? SnpInvalidate : SnpShared) || (!victim && !(fwd && copy)))
      sb.fail("test", $sformatf(
              "core %0d was not sent %s as the case needs (arrival %0d, %s fwd %0d copy %0d)",
              Owner,
              victim ? "SnpInvalidate" : "SnpShared with fwd and copy",
              arrived,
              op.name(),
              fwd,
              copy
              ));

    read_disable(xfer);
    timed_out = xfer.data[Owner];
    if (timed_out) count_disabled(Owner, xfer.finished);
    read_ue(LineSlice, SnoopSource, snoop_ue);
    read_ue(LineSlice, ProtocolSource, protocol_ue);
    read_reg(crw_ref_regs::err_reg(LineSlice, crw_ref_regs::ErrStatusOff), status);
    read_reg(crw_ref_regs::err_reg(LineSlice, crw_ref_regs::ErrSyndOff), synd);
    read_reg(crw_ref_regs::err_reg(LineSlice, crw_ref_regs::ErrAddrLoOff), addr_lo);
    read_reg(crw_ref_regs::err_reg(LineSlice, crw_ref_regs::ErrAddrHiOff), addr_hi);
    sb.info($sformatf(
            "MEASURE expiry_point delay=%0d snoop at cycle %0d, SnpResp sent at %0d: %s, snoop UE %0d, protocol UE %0d, ERR_STATUS %h SYND %h",
            delay,
            arrived,
            arrived + delay,
            timed_out ? "timed out" : "answered",
            snoop_ue,
            protocol_ue,
            status,
            synd
            ));

    if (timed_out) begin
      if (snoop_ue != 1)
        sb.fail("test", $sformatf(
                "answer %0d cycles after the snoop: one timeout counted %0d times in ERR_COUNT[%0d][4]",
                delay,
                snoop_ue,
                LineSlice
                ));
      if (protocol_ue < 1 || protocol_ue > 2)
        sb.fail("test", $sformatf(
                "answer %0d cycles after the snoop: the late answer logged %0d protocol errors, expected 1 or 2",
                delay,
                protocol_ue
                ));
      if (!status[0] || status[6:4] != 3'(SnoopSource) || status[3:2] != 2'd1 || !status[7] ||
          synd[7:0] != 8'(Owner) || {addr_hi[15:0], addr_lo} != addr)
        sb.fail("test", $sformatf(
                "answer %0d cycles after the snoop: record %h synd %h address %h, expected the snoop timeout of core %0d at %h",
                delay,
                status,
                synd,
                {
                  addr_hi[15:0], addr_lo
                },
                Owner,
                addr
                ));
    end else begin
      if (snoop_ue != 0 || protocol_ue != 0 || status[0])
        sb.fail("test", $sformatf(
                "answer %0d cycles after the snoop, not timed out: snoop UE %0d, protocol UE %0d, ERR_STATUS %h",
                delay,
                snoop_ue,
                protocol_ue,
                status
                ));
    end
    if (!victim) begin
      env.compdata_count(Requester, txn, since, messages, beats);
      if (messages != 1 || beats != 2)
        sb.fail("test", $sformatf(
                "answer %0d cycles after the snoop: %0d CompData messages and %0d beats to the requester",
                delay,
                messages,
                beats
                ));
    end

    // the line of a dropped answer is poisoned, that of a taken answer clean
    env.cores[Reader].record = 1;
    issue(env.cores[Reader].read_shared(line) >= 0, "ReadShared after the answer");
    wait_line_limit(Reader, line, ServiceBound, "ReadShared after the answer");
    expect_poison(Reader, line, timed_out ? 2'b11 : 2'b00, "ReadShared after the answer");
  endtask
endclass
