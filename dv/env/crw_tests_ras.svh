// =============================================================================
// crw_tests_ras.svh : Register, error record and maintenance tests
// =============================================================================

typedef class crw_tests;
typedef class crw_tests_coh;

class crw_tests_ras;
  typedef crw_ref_regs::reg_addr_t reg_addr_t;
  typedef crw_ref_regs::reg_data_t reg_data_t;
  typedef crw_apb_master::xfer_t xfer_t;

  crw_env          env;
  crw_tests        tests;
  crw_tb_cfg       cfg;
  crw_scoreboard   sb;
  crw_rng          rng;
  crw_ref_regs     regs;

  // The interrupt monitor compares irq_o with the model from this cycle on
  longint unsigned settle_until;
  int unsigned     irq_mismatches;

  // Memory port observation, by slice and AXI ID
  line_addr_t      ar_line         [MaxSlices][int unsigned];
  line_addr_t      aw_line         [MaxSlices][int unsigned];
  int unsigned     ar_count        [line_addr_t];
  int unsigned     rd_err_resp     [line_addr_t];
  longint unsigned rd_err_cycle    [line_addr_t];
  int unsigned     wr_err_resp     [line_addr_t];
  longint unsigned wr_err_cycle    [line_addr_t];

  // Tag rows hold one entry per way, with the SECDED word at the low end
  int unsigned     tag_entry_width;

  function new(crw_env env, crw_tests tests);
    this.env = env;
    this.tests = tests;
    cfg = env.cfg;
    sb = env.sb;
    rng = new(cfg.stream("ras", 0));
    regs = new();
    settle_until = '1;
    irq_mismatches = 0;
    tag_entry_width = 46;
    void'($value$plusargs("tag_entry_width=%d", tag_entry_width));
  endfunction

  task run(string name, output bit found);
    found = 1;
    case (name)
      "ras_reset_values":       ras_reset_values();
      "ras_access_rules":       ras_access_rules();
      "ras_mem_errors":         ras_mem_errors();
      "ras_clear_race":         ras_clear_race();
      "ras_ce_threshold":       ras_ce_threshold();
      "ras_part_cfg":           ras_part_cfg();
      "ras_io_part":            ras_io_part();
      "ras_snp_disable":        ras_snp_disable();
      "ras_mnt_cmd_rules":      ras_mnt_cmd_rules();
      "ras_error_injection":    ras_error_injection();
      "ras_error_stream":       ras_error_stream();
      "tag_ue_dirty":           tag_ue_dirty();
      "mnt_range_traffic":      mnt_range_traffic();
      "mnt_setway_traffic":     mnt_setway_traffic();
      "mnt_flush_traffic":      mnt_flush_traffic();
      "mnt_flush_atomic":       mnt_flush_atomic();
      "mnt_clean_vs_writeback": mnt_clean_vs_writeback();
      "mnt_reset_during":       mnt_reset_during();
      "mnt_reset_each":         mnt_reset_each();
      "scrub_interval_floor":   scrub_interval_floor();
      "scrub_errors":           scrub_errors();
      "scrub_filter_parity":    scrub_filter_parity();
      "ras_atomic_errors":      ras_atomic_errors();
      default:                  found = 0;
    endcase
  endtask

  // ===========================================================================
  // Port monitors
  // ===========================================================================

  // Sampled after the inputs of the cycle are driven, so a handshake seen
  // here takes place at the next rising edge
  task watch();
    forever begin
      @(negedge env.vif.clk);
      #2;
      if (env.in_reset) begin
        settle_until = '1;
        continue;
      end
      for (int slice = 0; slice < MaxSlices; slice++) begin
        axi_req_t req;
        axi_rsp_t rsp;
        req = env.vif.mem_req[slice];
        rsp = env.vif.mem_rsp[slice];
        if (req.ar_valid && rsp.ar_ready) begin
          line_addr_t line;
          line = req.ar.addr[AddrWidth-1:6];
          ar_line[slice][req.ar.id] = line;
          if (ar_count.exists(line)) ar_count[line]++;
          else ar_count[line] = 1;
        end
        if (req.aw_valid && rsp.aw_ready) aw_line[slice][req.aw.id] = req.aw.addr[AddrWidth-1:6];
        if (rsp.r_valid && req.r_ready && ar_line[slice].exists(rsp.r.id)) begin
          line_addr_t line;
          line = ar_line[slice][rsp.r.id];
          if (rsp.r.resp inside {AxiRespSlvErr, AxiRespDecErr}) begin
            if (rd_err_resp.exists(line)) rd_err_resp[line] |= 1 << rsp.r.resp;
            else rd_err_resp[line] = 1 << rsp.r.resp;
            rd_err_cycle[line] = sb.cycle;
          end else if (rd_err_resp.exists(line) && rsp.r.last) begin
            rd_err_cycle[line] = sb.cycle;
          end
        end
        if (rsp.b_valid && req.b_ready && aw_line[slice].exists(rsp.b.id)) begin
          if (rsp.b.resp inside {AxiRespSlvErr, AxiRespDecErr}) begin
            wr_err_resp[aw_line[slice][rsp.b.id]] = 1 << rsp.b.resp;
            wr_err_cycle[aw_line[slice][rsp.b.id]] = sb.cycle;
          end
        end
      end
      if (sb.cycle >= settle_until && regs.irq_known() && env.vif.irq !== regs.irq()) begin
        if (irq_mismatches++ < 4) begin
          sb.fail("irq", $sformatf(
                  "irq_o %b, expected %b (IRQ_STATUS %h, IRQ_ENABLE %h)",
                  env.vif.irq,
                  regs.irq(),
                  regs.value[crw_ref_regs::IrqStatus],
                  regs.value[crw_ref_regs::IrqEnable]
                  ));
        end
      end
    end
  endtask

  // irq_o must follow a register change within 4 cycles, so the check starts
  // at the fifth sample after the access completes
  function void settle_after_access(longint unsigned finished);
    settle_until = finished + 5;
  endfunction

  // An error reaches IRQ_STATUS within 32 cycles of its detection
  function void settle_after_event(longint unsigned detected);
    settle_until = detected + 32 + 6;
  endfunction

  task start();
    cfg.check_apb_reset = 1;
    fork
      watch();
    join_none
    env.start();
    regs.reset();
    regs.init_done();
    settle_until = sb.cycle + 2;
  endtask

  // ===========================================================================
  // APB helpers
  // ===========================================================================

  task apb_finish(int unsigned queued, output xfer_t xfer);
    int unsigned guard;
    guard = 0;
    while (env.apb.done_q.size() == queued && guard < 64) begin
      @(posedge env.vif.clk);
      guard++;
    end
    if (env.apb.done_q.size() == queued) begin
      sb.fail("apb", $sformatf(
              "access to %h did not complete within 64 cycles", env.apb.queue[0].addr));
      env.finish();
    end
    xfer = env.apb.done_q[queued];
    if (xfer.finished - xfer.started > 16) begin
      sb.fail("apb", $sformatf(
              "access to %h completed %0d cycles after its setup phase, limit 16",
              xfer.addr,
              xfer.finished - xfer.started
              ));
    end
  endtask

  task apb_read(reg_addr_t addr, output xfer_t xfer);
    int unsigned queued;
    queued = env.apb.done_q.size();
    env.apb.read(addr);
    env.apb.protect(3'(rng.below(8)));
    apb_finish(queued, xfer);
  endtask

  task apb_write(reg_addr_t addr, reg_data_t data, logic [3:0] strb, output xfer_t xfer);
    int unsigned queued;
    queued = env.apb.done_q.size();
    settle_until = '1;
    env.apb.write_strb(addr, data, strb);
    env.apb.protect(3'(rng.below(8)));
    apb_finish(queued, xfer);
  endtask

  // Read and compare with the register model
  task check_read(reg_addr_t addr, string what, output reg_data_t seen);
    xfer_t xfer;
    crw_ref_regs::expect_t want;
    want = regs.read(addr);
    apb_read(addr, xfer);
    seen = xfer.data;
    if (xfer.slverr !== want.slverr) begin
      sb.fail("apb", $sformatf(
              "%s: read of %s answered PSLVERR %b, expected %b",
              what,
              regs.name_of(
                  addr
              ),
              xfer.slverr,
              want.slverr
              ));
    end
    if ($isunknown(xfer.data) || ((xfer.data ^ want.value) & want.care) != '0) begin
      sb.fail("apb", $sformatf(
              "%s: %s read %h, expected %h (bits checked %h)",
              what,
              regs.name_of(
                  addr
              ),
              xfer.data,
              want.value,
              want.care
              ));
    end
  endtask

  task check(reg_addr_t addr, string what);
    reg_data_t seen;
    check_read(addr, what, seen);
  endtask

  // Write through the model and compare PSLVERR
  task check_write(reg_addr_t addr, reg_data_t data, logic [3:0] strb, string what);
    xfer_t xfer;
    bit want;
    apb_write(addr, data, strb, xfer);
    want = regs.write(addr, data, strb);
    settle_after_access(xfer.finished);
    if (xfer.slverr !== want) begin
      sb.fail("apb", $sformatf(
              "%s: write of %h (PSTRB %b) to %s answered PSLVERR %b, expected %b",
              what,
              data,
              strb,
              regs.name_of(
                  addr
              ),
              xfer.slverr,
              want
              ));
    end
  endtask

  task write(reg_addr_t addr, reg_data_t data, string what);
    check_write(addr, data, 4'hF, what);
  endtask

  task check_all(string what);
    reg_addr_t list[$];
    regs.all_addresses(list);
    foreach (list[index]) check(list[index], what);
  endtask

  task check_errors(int unsigned slice, string what);
    check(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), what);
    check(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrAddrLoOff), what);
    check(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrAddrHiOff), what);
    check(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrLocOff), what);
    check(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrSyndOff), what);
    for (int source = 0; source < NumErrSrc; source++)
    check(crw_ref_regs::err_count(slice, source), what);
    check(crw_ref_regs::IrqStatus, what);
  endtask

  task wait_core(int unsigned core);
    do @(posedge env.vif.clk); while (!env.cores[core].idle());
  endtask

  task issue(bit ok, string what);
    if (!ok) sb.fail("test", $sformatf("could not issue %s", what));
  endtask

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

  function int unsigned reads_of(line_addr_t line);
    return ar_count.exists(line) ? ar_count[line] : 0;
  endfunction

  function void expect_eq(longint unsigned seen, longint unsigned expected, string what);
    if (seen != expected)
      sb.fail("test", $sformatf("%s: expected %0d, seen %0d", what, expected, seen));
  endfunction

  // ===========================================================================
  // Error stimulus
  // ===========================================================================

  // A read of a fresh line whose memory read fails; returns after the
  // error has had time to reach the registers, which the model then holds
  task mem_read_error(int unsigned core, int unsigned slice, output line_addr_t line);
    longint unsigned resp_mask;
    line = env.line_in_slice(slice);
    env.mems[slice].force_error[line] = 1;
    regs.expect_event(slice);
    issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
    wait_core(core);
    env.wait_cycles(40);
    if (!rd_err_resp.exists(line)) begin
      sb.fail("test", $sformatf("no error response was seen for line %h", line));
      return;
    end
    log_mem_error(slice, line, 0, rd_err_resp[line]);
    settle_after_event(rd_err_cycle[line]);
    env.wait_cycles(40);
  endtask

  function void log_mem_error(int unsigned slice, line_addr_t line, bit is_write,
                              int unsigned resp_mask);
    bit known;
    logic [7:0] synd;
    known = (resp_mask == (1 << AxiRespSlvErr)) || (resp_mask == (1 << AxiRespDecErr));
    synd = (resp_mask == (1 << AxiRespSlvErr)) ? 8'd2 : 8'd3;
    if (is_write) synd |= 8'h80;
    regs.log_error(slice, ErrSrcMem, is_write ? SevUncontained : SevContained, 1'b1,
                   crw_line_addr(line), 1'b0, 0, 0, 1'b1, synd);
    if (!known) regs.forget(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrSyndOff), 32'h1);
  endfunction

  // One flip in row set of the tag array of a slice, inside the SECDED word
  // of the given way
  task plant_tag(int unsigned slice, int unsigned set, int unsigned way, int unsigned offset,
                 int unsigned second = 0, int unsigned count = 1);
    int unsigned applied;
    applied = crw_ram_fault_pkg::served();
    crw_ram_fault_pkg::plant("tag", slice, ".u_tag.", set, way * tag_entry_width + offset,
                             way * tag_entry_width + second, count);
    env.wait_cycles(3);
    if (crw_ram_fault_pkg::served() != applied + 1 || crw_ram_fault_pkg::pending() != 0) begin
      sb.fail("test", $sformatf(
              "tag flip in slice %0d set %0d was taken by %0d RAM models, expected 1",
              slice,
              set,
              crw_ram_fault_pkg::served() - applied
              ));
      crw_ram_fault_pkg::drop_requests();
    end
  endtask

  // Lines of one LLC set installed one after another into an empty set,
  // so that line i is placed in way i; each is left dirty or clean in the
  // LLC and held by no core
  task fill_set(int unsigned core, int unsigned slice, int unsigned set, int unsigned count,
                bit dirty, ref line_addr_t lines[$]);
    for (int index = 0; index < count; index++) begin
      line_addr_t line;
      line = env.line_in_set(slice, set);
      lines.push_back(line);
      if (dirty) begin
        issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique");
        wait_core(core);
        issue(env.cores[core].write_back(line) >= 0, "WriteBack");
      end else begin
        issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
        wait_core(core);
        issue(env.cores[core].evict_clean(line) >= 0, "EvictClean");
      end
      wait_core(core);
    end
    env.cores[core].done_q.delete();

    // The home places the data of a WriteBack or EvictClean after the core
    // has sent it, so the set is left to settle before a caller plants flips
    env.wait_cycles(100);
  endtask

  // ===========================================================================
  // Reset values and access rules
  // ===========================================================================

  // Every register at its reset value, during the reset-time walk and after
  // it, and again after a second reset that follows writes to every field
  task ras_reset_values();
    reg_addr_t list[$];
    reg_data_t seen;
    cfg.check_apb_reset = 1;
    fork
      watch();
    join_none
    env.pulse_reset(8);
    while (env.in_reset) @(posedge env.vif.clk);
    env.wait_cycles(4);
    regs.reset();
    regs.settle(crw_ref_regs::MntStatus, '0, crw_ref_regs::MntInitDone);
    check(crw_ref_regs::MntStatus, "MNT_STATUS during the reset-time walk");
    check(crw_ref_regs::HnId, "HN_ID during the reset-time walk");
    env.wait_ready();
    regs.init_done();
    settle_until = sb.cycle;
    check_all("reset value");

    regs.all_addresses(list);
    foreach (list[index]) begin
      if (list[index] == crw_ref_regs::MntCmd || list[index] == crw_ref_regs::ScrubCtrl) continue;
      write(list[index], rng.next64() [31:0], "write before reset");
    end
    check_all("value written");
    env.pulse_reset(rng.between(2, 12));
    env.wait_ready();
    regs.reset();
    regs.init_done();
    settle_until = sb.cycle;
    check_all("reset value after the second reset");
  endtask

  task ras_access_rules();
    reg_addr_t list[$];
    reg_addr_t holes[$];
    reg_addr_t lanes[$];
    start();
    regs.all_addresses(list);

    // all ones, zeros and a random value in every field
    foreach (list[index]) begin
      reg_addr_t addr;
      addr = list[index];
      if (addr == crw_ref_regs::MntCmd || addr == crw_ref_regs::ScrubCtrl) continue;
      write(addr, '1, "all ones");
      check(addr, "all ones");
      write(addr, '0, "zeros");
      check(addr, "zeros");
      write(addr, rng.next64() [31:0], "random value");
      check(addr, "random value");
    end
    write(crw_ref_regs::ScrubCtrl, 32'hFFFF_FFFF, "scrubber enable");
    check(crw_ref_regs::ScrubCtrl, "scrubber enable");
    write(crw_ref_regs::ScrubCtrl, 32'h0, "scrubber disable");
    check(crw_ref_regs::ScrubCtrl, "scrubber disable");

    // byte lanes
    lanes = '{
        crw_ref_regs::IrqEnable,
        crw_ref_regs::part_cfg(2),
        crw_ref_regs::IoPart,
        crw_ref_regs::ScrubInterval,
        crw_ref_regs::MntStartLo,
        crw_ref_regs::MntSetWay,
        crw_ref_regs::ce_thresh(4),
        crw_ref_regs::err_count(3, 1)
    };
    foreach (lanes[index]) begin
      write(lanes[index], '0, "lane test base");
      for (int lane = 0; lane < 4; lane++) begin
        check_write(lanes[index], '1, 4'(1 << lane), $sformatf("PSTRB lane %0d", lane));
        check(lanes[index], $sformatf("PSTRB lane %0d", lane));
      end
      check_write(lanes[index], 32'h5A5A_A5A5, 4'b0000, "PSTRB 0000");
      check(lanes[index], "PSTRB 0000");
      check_write(lanes[index], 32'h0000_0000, 4'b1010, "PSTRB 1010");
      check(lanes[index], "PSTRB 1010");
    end

    // misaligned accesses to mapped registers
    foreach (lanes[index]) begin
      for (int offset = 1; offset < 4; offset++) begin
        check(lanes[index] + reg_addr_t'(offset), "misaligned read");
        check_write(lanes[index] + reg_addr_t'(offset), '1, 4'hF, "misaligned write");
      end
      check(lanes[index], "after misaligned writes");
    end

    // addresses that hold no register, including those of a ninth slice and
    // of a seventh error source, which an incomplete decode would alias
    holes = '{
        16'h0008,
        16'h000C,
        16'h0018,
        16'h001C,
        16'h0024,
        16'h0080,
        16'h00FC,
        16'h0124,
        16'h013C,
        16'h0148,
        16'h01FC,
        16'h021C,
        16'h0220,
        16'h02FC,
        16'h0318,
        16'h0400,
        16'h0FFC,
        16'h1014,
        16'h1018,
        16'h101C,
        16'h1038,
        16'h1040,
        16'h10FC,
        16'h1738,
        16'h1800,
        16'h1820,
        16'h1900,
        16'h2000,
        16'h3020,
        16'h8000,
        16'h9020,
        16'hFFFC
    };
    foreach (holes[index]) begin
      check(holes[index], "unmapped read");
      check_write(holes[index], '1, 4'hF, "unmapped write");
    end

    // reserved command codes and OP 0
    for (int op = 8; op < 16; op++) write(crw_ref_regs::MntCmd, op, "reserved MNT_CMD code");
    write(crw_ref_regs::MntCmd, 32'hFFFF_FFF0, "MNT_CMD OP 0");
    check(crw_ref_regs::MntCmd, "MNT_CMD after refused writes");
    check(crw_ref_regs::MntStatus, "MNT_STATUS after refused writes");

    check_all("after the access checks");
  endtask

  // ===========================================================================
  // Error records, counters and interrupt
  // ===========================================================================

  task ras_mem_errors();
    line_addr_t first;
    line_addr_t line;
    longint unsigned reads;
    longint unsigned writes;
    start();

    // first error, then a hit on the poisoned copy, which logs nothing
    mem_read_error(0, 2, first);
    check_errors(2, "first memory read error");
    check_all("first memory read error");
    issue(env.cores[0].silent_drop(first), "silent drop");
    reads = mem_reads();
    issue(env.cores[0].read_shared(first) >= 0, "ReadShared");
    wait_core(0);
    env.wait_cycles(40);
    expect_eq(mem_reads(), reads, "memory reads for a hit on the poisoned copy");
    check_errors(2, "hit on a poisoned LLC copy");

    // second error in the slice, and one in another slice
    mem_read_error(1, 2, line);
    check_errors(2, "second error, record keeps the first");
    mem_read_error(2, 5, line);
    check_errors(5, "error in slice 5");

    // enable, partial strobes on W1C, clear
    write(crw_ref_regs::IrqEnable, '0, "interrupt masked");
    env.wait_cycles(8);
    write(crw_ref_regs::IrqEnable, 32'h1 << (crw_ref_regs::IrqUncorr + 5), "only UNCORR[5]");
    env.wait_cycles(8);
    check_write(crw_ref_regs::IrqStatus, 32'h1 << (crw_ref_regs::IrqUncorr + 5), 4'b1101,
                "W1C with its lane strobe clear");
    check(crw_ref_regs::IrqStatus, "W1C with its lane strobe clear");
    write(crw_ref_regs::IrqStatus, 32'h1 << (crw_ref_regs::IrqUncorr + 6), "W1C of a clear bit");
    write(crw_ref_regs::IrqStatus, 32'h1 << (crw_ref_regs::IrqUncorr + 5), "W1C of UNCORR[5]");
    env.wait_cycles(8);
    check(crw_ref_regs::IrqStatus, "after W1C of UNCORR[5]");
    write(crw_ref_regs::IrqEnable, 32'h00FF_FF00, "reset enables");
    env.wait_cycles(8);
    write(crw_ref_regs::IrqStatus, '1, "W1C of every bit");
    env.wait_cycles(8);

    // UNCORR is set again by an error that finds the record full
    mem_read_error(3, 2, line);
    check_errors(2, "error while the record is full");

    // record clear, then a new first error
    check_write(crw_ref_regs::err_reg(2, crw_ref_regs::ErrStatusOff), '1, 4'hE,
                "ERR_STATUS W1C with lane 0 clear");
    check_errors(2, "ERR_STATUS W1C with lane 0 clear");
    write(crw_ref_regs::err_reg(2, crw_ref_regs::ErrStatusOff), 32'h1, "ERR_STATUS clear");
    check_errors(2, "record cleared");
    mem_read_error(8, 2, line);
    check_errors(2, "new first error after the clear");

    // counter write and saturation
    write(crw_ref_regs::err_count(2, ErrSrcMem), 32'hFFFE_0007, "counter near saturation");
    check(crw_ref_regs::err_count(2, ErrSrcMem), "counter written");
    mem_read_error(4, 2, line);
    mem_read_error(5, 2, line);
    check_errors(2, "counter saturated");
    mem_read_error(6, 2, line);
    check_errors(2, "counter held at saturation");

    // memory write error: partition 1 allocates nothing, so the WriteBack
    // goes to memory
    write(crw_ref_regs::part_cfg(1), 32'h0000_0000, "PART_CFG[1] no allocation");
    env.wait_cycles(20);
    env.cores[7].part = 3'd1;
    line = env.line_in_slice(6);
    issue(env.cores[7].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(7);
    cfg.mem_wr_err = 10000;
    regs.expect_event(6);
    writes = env.mems[6].writes_accepted;
    issue(env.cores[7].write_back(line) >= 0, "WriteBack");
    wait_core(7);

    // The WriteBack is written to memory after its WriteData has left the
    // core, so the AW is awaited before the memory is drained
    for (int waited = 0; waited < 1000 && env.mems[6].writes_accepted == writes; waited++)
      @(posedge env.vif.clk);
    while (!env.mems[6].idle()) @(posedge env.vif.clk);
    cfg.mem_wr_err = 0;
    env.wait_cycles(40);
    if (!wr_err_resp.exists(line)) begin
      sb.fail("test", $sformatf("the WriteBack of line %h reached no memory write", line));
    end else begin
      log_mem_error(6, line, 1, wr_err_resp[line]);
      settle_after_event(wr_err_cycle[line]);
    end
    env.wait_cycles(40);
    check_errors(6, "memory write error");
    check_all("end of test");
    env.drain();
    env.readback();
  endtask

  // A clearing write and an error that land close together: whatever their
  // order, neither may be lost. The outcome at the ports is the same for an
  // error in the same cycle as the write and for one just after it, so the
  // same-cycle rule itself is not told apart from a later error here.
  task ras_clear_race();
    int unsigned flips_record;
    int unsigned flips_count;
    int unsigned slice;
    slice = 4;
    flips_record = 0;
    flips_count = 0;
    start();
    settle_until = '1;
    for (int trial = 0; trial < 80; trial++) begin
      line_addr_t line;
      line_addr_t old_line;
      int unsigned delay;
      xfer_t xfer;
      reg_data_t status;
      reg_data_t addr_lo;
      reg_data_t count;
      bit record_trial;
      delay = trial / 2;
      record_trial = (trial % 2) == 0;

      // the record holds an older error
      old_line = env.line_in_slice(slice);
      env.mems[slice].force_error[old_line] = 1;
      issue(env.cores[0].read_shared(old_line) >= 0, "ReadShared");
      wait_core(0);
      env.wait_cycles(40);
      apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), xfer);
      if (!xfer.data[0]) sb.fail("test", "setup error was not logged");
      issue(env.cores[0].silent_drop(old_line), "silent drop");

      // the error under test, and the write delay cycles after its last beat
      line = env.line_in_slice(slice);
      env.mems[slice].force_error[line] = 1;
      issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
      while (!rd_err_cycle.exists(line)) @(posedge env.vif.clk);
      env.wait_cycles(delay);
      if (record_trial)
        apb_write(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), 32'h1, 4'hF, xfer);
      else apb_write(crw_ref_regs::err_count(slice, ErrSrcMem), 32'h0100_0000, 4'hF, xfer);
      wait_core(1);
      issue(env.cores[1].silent_drop(line), "silent drop");
      env.wait_cycles(40);

      if (record_trial) begin
        apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), xfer);
        status = xfer.data;
        apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrAddrLoOff), xfer);
        addr_lo = xfer.data;
        if (status[0] && (status[1] || addr_lo != crw_line_addr(line) [31:0])) begin
          sb.fail("test", $sformatf(
                  "clear %0d cycles after the error beat: record %h address %h, expected empty or line %h alone",
                  delay,
                  status,
                  addr_lo,
                  crw_line_addr(
                      line
                  ) [31:0]
                  ));
        end
        if (status[0] && delay >= 33) begin
          sb.fail("test", $sformatf(
                  "error logged after a clear %0d cycles after its detection (limit 32)", delay));
        end
        if (!status[0]) flips_record++;
      end else begin
        apb_read(crw_ref_regs::err_count(slice, ErrSrcMem), xfer);
        count = xfer.data;
        if (count[31:16] != 16'h0100 && count[31:16] != 16'h0101) begin
          sb.fail("test", $sformatf(
                  "counter written 0x0100 %0d cycles after the error beat reads UE %h",
                  delay,
                  count[31:16]
                  ));
        end
        if (count[31:16] == 16'h0101 && delay >= 33) begin
          sb.fail("test", $sformatf(
                  "error counted after a write %0d cycles after its detection (limit 32)", delay));
        end
        if (count[31:16] == 16'h0100) flips_count++;
      end
      apb_write(crw_ref_regs::IrqStatus, '1, 4'hF, xfer);
    end
    sb.info($sformatf(
            "%0d of 40 record clears and %0d of 40 counter writes came after the error",
            flips_record,
            flips_count
            ));
    if (flips_record == 0 || flips_record == 40 || flips_count == 0 || flips_count == 40)
      sb.fail("test", "the sweep did not cross the cycle in which the error is logged");
    env.drain();
    env.readback();
  endtask

  // Single-bit tag errors against the corrected-error threshold
  task ras_ce_threshold();
    line_addr_t lines[$];
    int unsigned sets[$];
    int unsigned slice;
    reg_data_t seen;
    slice = 1;
    start();
    for (int index = 0; index < 8; index++) begin
      line_addr_t one[$];
      sets.push_back(100 + 37 * index);
      fill_set(0, slice, sets[index], 1, 1'b0, one);
      lines.push_back(one[0]);
    end
    write(crw_ref_regs::ce_thresh(ErrSrcTag), 32'd3, "CE_THRESH[tag] 3");
    write(crw_ref_regs::IrqEnable, 32'h00FF_FF00 | (32'h1 << slice), "CE[1] enabled");

    for (int index = 0; index < 8; index++) begin
      if (index == 3) begin
        write(crw_ref_regs::IrqStatus, 32'h1 << slice, "W1C of CE[1]");
      end
      if (index == 4) begin
        write(crw_ref_regs::err_count(slice, ErrSrcTag), 32'h0000_0002, "CE count back to 2");
      end
      if (index == 6) begin
        write(crw_ref_regs::ce_thresh(ErrSrcTag), 32'hFFFF, "CE_THRESH[tag] at saturation");
        write(crw_ref_regs::err_count(slice, ErrSrcTag), 32'h0000_FFFE, "CE count near saturation");
        write(crw_ref_regs::IrqStatus, 32'h1 << slice, "W1C of CE[1]");
      end
      if (index == 7) write(crw_ref_regs::IrqStatus, 32'h1 << slice, "W1C of CE[1]");
      regs.expect_event(slice);
      plant_tag(slice, sets[index], 0, rng.below(30));
      issue(env.cores[2].read_shared(lines[index]) >= 0, "ReadShared");
      wait_core(2);
      regs.log_error(slice, ErrSrcTag, SevCorrected, 1'b1, crw_line_addr(lines[index]), 1'b1,
                     sets[index], 0, 1'b0, 8'h00);
      settle_after_event(sb.cycle);
      env.wait_cycles(40);
      check_errors(slice, $sformatf("single-bit tag error %0d", index));
      if (index == 0) begin
        check_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrSyndOff), "tag syndrome", seen);
        if (seen == 0 || seen > 127)
          sb.fail("test", $sformatf("tag single-bit syndrome %h, expected 7 bits, nonzero", seen));
      end
      issue(env.cores[2].evict_clean(lines[index]) >= 0, "EvictClean");
      wait_core(2);
      issue(env.cores[3].read_shared(lines[index]) >= 0, "ReadShared");
      wait_core(3);
      env.wait_cycles(40);
      check(crw_ref_regs::err_count(slice, ErrSrcTag), "corrected row read again");
      issue(env.cores[3].evict_clean(lines[index]) >= 0, "EvictClean");
      wait_core(3);
    end
    check_all("end of test");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Partitions and I/O
  // ===========================================================================

  task part_read(int unsigned core, line_addr_t line, int unsigned misses, string what);
    longint unsigned reads;
    reads = mem_reads();
    issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
    wait_core(core);
    issue(env.cores[core].silent_drop(line), "silent drop");
    expect_eq(mem_reads() - reads, misses, what);
  endtask

  task part_set(int unsigned part, reg_data_t value);
    write(crw_ref_regs::part_cfg(part), value, $sformatf("PART_CFG[%0d]", part));
    env.wait_cycles(20);
  endtask

  task ras_part_cfg();
    line_addr_t line;
    line_addr_t group[$];
    int unsigned core;
    int unsigned set;
    crw_core_bfm::done_t done;
    core = 4;
    start();
    env.cores[core].part = 3'd1;

    // policy 0: nothing allocated
    part_set(1, 32'h0000_FFFF);
    line = env.line_in_slice(1);
    part_read(core, line, 1, "policy 0, first read");
    part_read(core, line, 1, "policy 0, second read");

    // policy 1: allocated on memory fill, EvictClean answered Comp
    part_set(1, 32'h0001_FFFF);
    line = env.line_in_slice(2);
    part_read(core, line, 1, "policy 1, first read");
    part_read(core, line, 0, "policy 1, second read");
    env.cores[core].record = 1;
    issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
    wait_core(core);
    issue(env.cores[core].evict_clean(line) >= 0, "EvictClean");
    wait_core(core);
    void'(env.cores[core].done_q.pop_front());
    done = env.cores[core].done_q.pop_front();
    if (done.by_dbid) sb.fail("test", "policy 1: EvictClean of an LLC line answered DBID");

    // policy 2: allocated on private eviction only
    part_set(1, 32'h0002_FFFF);
    line = env.line_in_slice(3);
    issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
    wait_core(core);
    issue(env.cores[core].evict_clean(line) >= 0, "EvictClean");
    wait_core(core);
    void'(env.cores[core].done_q.pop_front());
    done = env.cores[core].done_q.pop_front();
    if (!done.by_dbid) sb.fail("test", "policy 2: EvictClean of a line the LLC lacks answered Comp");
    part_read(core, line, 0, "policy 2, read after EvictClean");
    line = env.line_in_slice(3);
    part_read(core, line, 1, "policy 2, first read");
    part_read(core, line, 1, "policy 2, second read");
    env.cores[core].record = 0;
    env.cores[core].done_q.delete();

    // way mask of one way: the second line of a set replaces the first
    set = 1500;
    part_set(1, 32'h0003_0001);
    group.delete();
    for (int index = 0; index < 3; index++) group.push_back(env.line_in_set(4, set));
    part_read(core, group[0], 1, "mask 0x0001, first line");
    part_read(core, group[1], 1, "mask 0x0001, second line");
    part_read(core, group[0], 1, "mask 0x0001, first line again");

    // ways 1 and 2 keep two lines, and way 0 outside the mask still hits
    part_set(1, 32'h0003_0006);
    part_read(core, group[0], 0, "mask 0x0006, hit in way 0 outside the mask");
    part_read(core, group[2], 1, "mask 0x0006, third line");
    part_read(core, env.line_in_set(4, set), 1, "mask 0x0006, fourth line");
    part_read(core, group[2], 0, "mask 0x0006, third line kept");
    part_read(core, group[0], 0, "mask 0x0006, line in way 0 kept");

    // mask 0: nothing allocated, even with policy 3
    part_set(1, 32'h0003_0000);
    line = env.line_in_slice(5);
    part_read(core, line, 1, "mask 0, first read");
    part_read(core, line, 1, "mask 0, second read");

    // another partition is unaffected
    line = env.line_in_slice(5);
    part_read(0, line, 1, "partition 0, first read");
    part_read(0, line, 0, "partition 0, second read");
    check_all("end of test");
    env.drain();
    env.readback();
  endtask

  task io_read_line(int unsigned port, line_addr_t line);
    env.ios[port].read(6'(rng.below(64)), crw_line_addr(line), 2, 1'b1);
    do @(posedge env.vif.clk); while (!env.ios[port].idle());
  endtask

  task ras_io_part();
    line_addr_t line;
    longint unsigned reads;
    reg_data_t configs[2];
    start();
    configs = '{32'h0000_0005, 32'h0000_0500};
    write(crw_ref_regs::part_cfg(5), 32'h0000_FFFF, "PART_CFG[5] no allocation");
    foreach (configs[pick]) begin
      write(crw_ref_regs::IoPart, configs[pick], "IO_PART");
      env.wait_cycles(20);
      for (int port = 0; port < 2; port++) begin
        bit none;
        none = (port == 0) == (pick == 0);
        line = env.line_in_slice(rng.below(MaxSlices));
        reads = mem_reads();
        io_read_line(port, line);
        io_read_line(port, line);
        expect_eq(mem_reads() - reads, none ? 2 : 1, $sformatf(
                  "I/O %0d ReadOnce twice, IO_PART %h", port, configs[pick]));
      end
    end
    check_all("end of test");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Snoop timeout and disabled cores
  // ===========================================================================

  task ras_snp_disable();
    line_addr_t line;
    int unsigned slice;
    reg_data_t seen;
    start();
    slice = 3;
    line = env.line_in_slice(slice);
    issue(env.cores[1].read_unique(line, 1'b1) >= 0, "ReadUnique");
    wait_core(1);
    env.ref_model.mem_read_error(line);
    regs.expect_event(slice);
    // The late answer comes after the timeout and the home's CompAck wait
    env.cores[1].snoop_extra = 9000;
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    // Core 1 will be counted as having answered I (section 8.3), so it leaves the
    // single-writer check before core 2 gains the line
    env.ref_model.disable_core(1);
    env.wait_cycles(4096 + 512 + 64);
    wait_core(2);
    env.disable_core(1);
    regs.log_error(slice, ErrSrcSnp, SevContained, 1'b1, crw_line_addr(line), 1'b0, 0, 0, 1'b1,
                   8'd1);
    regs.snoop_disabled(1);
    settle_after_event(sb.cycle);
    check_errors(slice, "snoop timeout");
    check(crw_ref_regs::SnpDisable, "core 1 snoop-disabled");
    regs.expect_event(slice);
    wait_core(1);
    env.cores[1].snoop_extra = 0;
    env.wait_cycles(100);
    regs.log_error(slice, ErrSrcProt, SevContained, 1'b1, crw_line_addr(line), 1'b0, 0, 0, 1'b1,
                   8'd4);
    regs.forget(crw_ref_regs::err_count(slice, ErrSrcProt), '1);
    check_errors(slice, "late answer of a disabled core");
    check_read(crw_ref_regs::err_count(slice, ErrSrcProt), "protocol errors", seen);
    if (seen[31:16] == 0) sb.fail("test", "the late answer was not logged as a protocol error");
    write(crw_ref_regs::SnpDisable, 32'h0000_0002, "SNP_DISABLE write of 1");
    check(crw_ref_regs::SnpDisable, "SNP_DISABLE kept after a write of 1");
    write(crw_ref_regs::SnpDisable, 32'h0000_0000, "SNP_DISABLE write of 0");
    check(crw_ref_regs::SnpDisable, "SNP_DISABLE kept after a write of 0");

    // the reset core stays disabled, so its next request is dropped and logged
    env.cores[1].abandon();
    env.wait_cycles(20);
    check_read(crw_ref_regs::err_count(slice, ErrSrcProt), "protocol errors", seen);
    line = env.line_in_slice(slice);
    regs.expect_event(slice);
    issue(env.cores[1].read_unique(line, 1'b1) >= 0, "ReadUnique after the reset");
    env.wait_cycles(200);
    if (!env.cores[1].line_busy(line)) sb.fail("test", "the disabled core's ReadUnique was answered");
    begin
      reg_data_t after;
      regs.forget(crw_ref_regs::err_count(slice, ErrSrcProt), '1);
      check_read(crw_ref_regs::err_count(slice, ErrSrcProt), "protocol errors", after);
      if (after[31:16] <= seen[31:16])
        sb.fail("test", "the disabled core's ReadUnique was not logged as a protocol error");
    end
    env.cores[1].abandon();
    env.drain();
    env.readback();
  endtask

  // A misaligned atomic is logged as a protocol error with code 2, and one
  // with an operation that is not listed with code 1, in the record of the
  // slice that owns the line. The specification does not say whether
  // ERR_ADDR holds the operand address or its line, so bits 5:0 are not
  // compared.
  task ras_atomic_errors();
    start();
    for (int index = 0; index < 16; index++) begin
      line_addr_t  line;
      int unsigned slice;
      addr_t       addr;
      bit          undefined;
      slice = index % MaxSlices;
      undefined = index >= MaxSlices;
      line = env.line_in_slice(slice);
      if (undefined) begin
        addr = crw_line_addr(line) | 48'h8;
        issue(env.cores[index].atomic(addr, atom_op_e'(10 + index % 6), 1'b1, 64'h1, '0) >= 0,
              "Atomic");
      end else begin
        addr = crw_line_addr(line) | addr_t'(index[0] ? 6'h06 : 6'h3D);
        issue(env.cores[index].atomic(addr, AtomAdd, index[0], 64'h1, '0) >= 0, "Atomic");
      end
      regs.expect_event(slice);
      wait_core(index);
      regs.log_error(slice, ErrSrcProt, SevContained, 1'b1, addr, 1'b0, 0, 0, 1'b1,
                     undefined ? 8'd1 : 8'd2);
      regs.forget(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrAddrLoOff), 32'h3F);
      settle_after_event(sb.cycle);
      env.wait_cycles(40);
      check_errors(slice, undefined ? "atomic with an undefined operation" : "misaligned atomic");
      write(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), 32'h1, "record cleared");
      write(crw_ref_regs::IrqStatus, 32'hFFFF_FFFF, "IRQ_STATUS cleared");
    end
    check_all("end of test");
  endtask

  // ===========================================================================
  // Maintenance commands
  // ===========================================================================

  task mnt_setup_range(line_addr_t first, line_addr_t last);
    write(crw_ref_regs::MntStartLo, 32'({first[25:0], 6'b0}), "MNT_START_LO");
    write(crw_ref_regs::MntStartHi, 32'(first[41:26]), "MNT_START_HI");
    write(crw_ref_regs::MntEndLo, 32'({last[25:0], 6'b0}), "MNT_END_LO");
    write(crw_ref_regs::MntEndHi, 32'(last[41:26]), "MNT_END_HI");
  endtask

  task mnt_start(mnt_op_e op);
    write(crw_ref_regs::MntCmd, 32'(op), $sformatf("MNT_CMD %s", op.name()));
  endtask

  // Poll MNT_STATUS until DONE, then check the status and the interrupt bit
  task mnt_wait(string what, longint unsigned limit = 100000);
    xfer_t xfer;
    longint unsigned begun;
    begun = sb.cycle;
    do begin
      env.wait_cycles(50);
      apb_read(crw_ref_regs::MntStatus, xfer);
    end while (xfer.data[0] && sb.cycle - begun < limit);
    if (xfer.data[0]) begin
      sb.fail("test", $sformatf("%s: still busy after %0d cycles", what, limit));
      return;
    end
    regs.mnt_finished();
    settle_until = sb.cycle + 5;
    check(crw_ref_regs::MntStatus, what);
    check(crw_ref_regs::IrqStatus, what);
    sb.info($sformatf("%s: done after about %0d cycles", what, sb.cycle - begun));
    write(crw_ref_regs::IrqStatus, 32'h1 << crw_ref_regs::IrqMntDone, "W1C of MNT_DONE");
  endtask

  task ras_mnt_cmd_rules();
    start();
    write(crw_ref_regs::IrqEnable, 32'h01FF_FF00, "MNT_DONE enabled");
    check_write(crw_ref_regs::MntCmd, 32'h0000_0007, 4'b1110, "MNT_CMD with PSTRB[0] clear");
    check(crw_ref_regs::MntStatus, "MNT_STATUS after a write with PSTRB[0] clear");
    check(crw_ref_regs::MntCmd, "MNT_CMD after a write with PSTRB[0] clear");
    mnt_start(MntFlush);
    check(crw_ref_regs::MntCmd, "MNT_CMD during a flush");
    check(crw_ref_regs::MntStatus, "MNT_STATUS during a flush");
    for (int op = 1; op < 8; op++) begin
      write(crw_ref_regs::MntCmd, op, "command while busy");
      check(crw_ref_regs::MntCmd, "command refused while busy");
    end
    write(crw_ref_regs::MntCmd, 32'h9, "reserved code while busy");
    write(crw_ref_regs::MntCmd, 32'h0, "OP 0 while busy");
    mnt_setup_range(42'h123, 42'h456);
    check(crw_ref_regs::MntStartLo, "range rewritten while busy");
    mnt_wait("flush of an empty cache");

    // a range whose end is below its start completes at once
    mnt_setup_range(42'h2000, 42'h1000);
    mnt_start(MntCleanRange);
    mnt_wait("empty range", 2000);
    check(crw_ref_regs::MntCmd, "MNT_CMD reads the last command");
    write(crw_ref_regs::MntSetWay, {5'b0, 3'd6, 4'b0, 4'd9, 5'b0, 11'd2047}, "MNT_SETWAY");
    for (int op = 4; op < 7; op++) begin
      mnt_start(mnt_op_e'(op));
      mnt_wait($sformatf("set/way command %0d", op), 4000);
    end
    check_all("end of test");
  endtask

  // Lines of a range in every state: dirty in a core, dirty or clean in the
  // LLC only, or not cached. Range lines are taken from the bottom of the
  // range so that traffic lines, drawn at random, never fall in it.
  function line_addr_t range_line(line_addr_t first, int unsigned span);
    line_addr_t line;
    do line = first + line_addr_t'(rng.below(span)); while (env.used_lines.exists(line));
    env.used_lines[line] = 1;
    return line;
  endfunction

  task make_targets(line_addr_t first, int unsigned span, int unsigned count, ref line_addr_t lines[$],
                    ref int unsigned holder[$]);
    for (int index = 0; index < count; index++) begin
      line_addr_t line;
      int unsigned core;
      line = range_line(first, span);
      core = 12 + (index / 4) % 4;
      lines.push_back(line);
      case (index % 4)
        0: begin
          issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique");
          holder.push_back(core);
        end
        1: begin
          issue(env.cores[core].read_unique(line, 1'b1) >= 0, "ReadUnique");
          wait_core(core);
          issue(env.cores[core].write_back(line) >= 0, "WriteBack");
          holder.push_back(MaxCores);
        end
        2: begin
          issue(env.cores[core].read_shared(line) >= 0, "ReadShared");
          wait_core(core);
          issue(env.cores[core].evict_clean(line) >= 0, "EvictClean");
          holder.push_back(MaxCores);
        end
        default: holder.push_back(MaxCores);
      endcase
      wait_core(core);
    end
  endtask

  // Memory holds the current value of every line passed by a command
  function void check_memory(ref line_addr_t lines[$], input string what);
    foreach (lines[index]) begin
      int unsigned slice;
      slice = crw_slice_of(lines[index]);
      if (env.mems[slice].peek(lines[index]) !== env.ref_model.value_of(lines[index])) begin
        sb.fail("test", $sformatf(
                "%s: memory holds version %0d of line %h, current version %0d",
                what,
                env.ref_model.version_seen(
                    lines[index], env.mems[slice].peek(lines[index])
                ),
                lines[index],
                env.ref_model.version_of(
                    lines[index]
                )
                ));
      end
    end
  endfunction

  // After INV_RANGE or INV_SETWAY a line takes the value in memory, which
  // must still be a version that was written
  function void adopt_memory(line_addr_t line, string what);
    int unsigned slice;
    slice = crw_slice_of(line);
    if (env.mems[slice].peek_poison(line) == 2'b00 &&
        env.ref_model.version_seen(line, env.mems[slice].peek(line)) < 0)
      sb.fail("test", $sformatf("%s: memory holds data of no written version for line %h", what,
                                line));
    env.ref_model.set_from_memory(line, env.mems[slice].peek(line),
                                  env.mems[slice].peek_poison(line), 1'b0);
  endfunction

  // Every command of a range under traffic on lines outside it. A core
  // that holds a range line dirty gets the snoop of its command, and the
  // dirty data that INV_RANGE discards never reaches memory.
  task mnt_range_traffic();
    mnt_op_e ops[3];
    snp_op_e snoops[3];
    start();
    ops = '{MntCleanRange, MntInvRange, MntCleanInvRange};
    snoops = '{SnpClean, SnpMakeInvalid, SnpInvalidate};
    tests.private_pools(24, 0);
    for (int core = 12; core < 16; core++) env.cores[core].pool.delete();
    for (int core = 12; core < 16; core++) env.cores[core].log_snoops = 1;
    env.traffic(1);
    foreach (ops[pick]) begin
      line_addr_t first;
      line_addr_t lines[$];
      int unsigned holder[$];
      longint unsigned mark;
      first = line_addr_t'(42'h3_0000_0000) + line_addr_t'(pick) * 42'h10_0000;
      make_targets(first, 4096, 32, lines, holder);
      mark = sb.cycle;
      mnt_setup_range(first, first + 4095);
      mnt_start(ops[pick]);
      mnt_wait($sformatf("%s under traffic", ops[pick].name()));
      foreach (lines[index]) begin
        bit seen;

        // Snoops reach the recorded holder alone
        for (int core = 12; core < 16; core++) begin
          if (core == holder[index]) continue;
          foreach (env.cores[core].snoop_log[entry]) begin
            if (env.cores[core].snoop_log[entry].line == lines[index] &&
                env.cores[core].snoop_log[entry].cycle > mark)
              sb.fail("test", $sformatf(
                      "%s: core %0d holds no copy of line %h and was sent %s",
                      ops[pick].name(),
                      core,
                      lines[index],
                      env.cores[core].snoop_log[entry].op.name()
                      ));
          end
        end

        if (holder[index] >= MaxCores) continue;
        seen = 0;
        foreach (env.cores[holder[index]].snoop_log[entry]) begin
          if (env.cores[holder[index]].snoop_log[entry].line == lines[index] &&
              env.cores[holder[index]].snoop_log[entry].op == snoops[pick] &&
              env.cores[holder[index]].snoop_log[entry].cycle > mark)
            seen = 1;
        end
        if (!seen)
          sb.fail("test", $sformatf("%s: core %0d was sent no %s for line %h", ops[pick].name(),
                                    holder[index], snoops[pick].name(), lines[index]));
        if (ops[pick] == MntInvRange &&
            env.mems[crw_slice_of(lines[index])].peek(lines[index]) ===
            env.ref_model.value_of(lines[index]))
          sb.fail("test", $sformatf("INV_RANGE: the dirty data of line %h reached memory",
                                    lines[index]));
      end
      if (ops[pick] == MntInvRange) begin
        foreach (lines[index]) adopt_memory(lines[index], ops[pick].name());
      end else begin
        check_memory(lines, ops[pick].name());
      end
      foreach (lines[index]) begin
        moesi_e expected;
        expected = (ops[pick] == MntCleanRange && holder[index] < MaxCores) ? StS : StI;
        if (holder[index] < MaxCores && env.cores[holder[index]].state_of(lines[index]) != expected) begin
          sb.fail("test", $sformatf(
                  "%s: core %0d holds line %h in %s, expected %s",
                  ops[pick].name(),
                  holder[index],
                  lines[index],
                  crw_state_name(
                      env.cores[holder[index]].state_of(lines[index])
                  ),
                  crw_state_name(
                      expected
                  )
                  ));
        end
      end
      foreach (lines[index]) begin
        int unsigned reads;
        if (holder[index] < MaxCores && ops[pick] == MntCleanRange)
          issue(env.cores[holder[index]].silent_drop(lines[index]), "silent drop");
        reads = reads_of(lines[index]);
        issue(env.cores[8].read_shared(lines[index]) >= 0, "ReadShared");
        wait_core(8);
        issue(env.cores[8].silent_drop(lines[index]), "silent drop");
        if (ops[pick] != MntCleanRange && reads_of(lines[index]) == reads)
          sb.fail("test", $sformatf("%s: line %h was still in the LLC", ops[pick].name(),
                  lines[index]));
      end
    end
    env.drain();
    env.readback();
  endtask

  // Set/way commands on a set whose ways hold known dirty lines
  task mnt_setway_traffic();
    line_addr_t lines[$];
    int unsigned slice;
    int unsigned set;
    int unsigned ways[3];
    mnt_op_e ops[3];
    start();
    slice = 5;
    set = 777;
    ops = '{MntCleanSetWay, MntInvSetWay, MntCleanInvSetWay};
    ways = '{3, 9, 14};
    fill_set(0, slice, set, 16, 1'b1, lines);
    tests.private_pools(24, 0);
    env.cores[0].pool.delete();
    foreach (env.cores[core]) begin
      for (int index = env.cores[core].pool.size() - 1; index >= 0; index--) begin
        if (env.cores[core].pool[index][10:0] == 11'(set)) env.cores[core].pool.delete(index);
      end
    end
    env.traffic(1);
    foreach (ops[pick]) begin
      line_addr_t line;
      int unsigned reads;
      line = lines[ways[pick]];
      write(crw_ref_regs::MntSetWay, {5'b0, 3'(slice), 4'b0, 4'(ways[pick]), 5'b0, 11'(set)},
            "MNT_SETWAY");
      mnt_start(ops[pick]);
      mnt_wait(ops[pick].name());
      if (ops[pick] == MntInvSetWay) begin
        adopt_memory(line, ops[pick].name());
      end else begin
        line_addr_t one[$];
        one.push_back(line);
        check_memory(one, ops[pick].name());
      end
      reads = reads_of(line);
      issue(env.cores[0].read_shared(line) >= 0, "ReadShared");
      wait_core(0);
      issue(env.cores[0].silent_drop(line), "silent drop");
      expect_eq(reads_of(line) - reads, ops[pick] == MntCleanSetWay ? 0 : 1, $sformatf(
                "%s: memory reads for the way's line", ops[pick].name()));
    end
    env.drain();
    env.readback();
  endtask

  // Flush under traffic. Partition 3 allocates nothing, so the quiescent
  // lines of cores 12 to 15 have filter entries that the LLC does not match.
  task mnt_flush_traffic();
    line_addr_t lines[$];
    int unsigned holder[$];
    start();
    part_set(3, 32'h0000_FFFF);
    for (int core = 12; core < 14; core++) env.cores[core].part = 3'd3;
    make_targets(line_addr_t'(42'h2_0000_0000), 1 << 20, 64, lines, holder);
    tests.private_pools(24, 0);
    for (int core = 12; core < 16; core++) env.cores[core].pool.delete();
    env.traffic(1);
    env.wait_cycles(500);
    mnt_start(MntFlush);
    mnt_wait("flush under traffic");
    check_memory(lines, "flush");
    foreach (lines[index]) begin
      if (holder[index] < MaxCores && env.cores[holder[index]].state_of(lines[index]) != StI)
        sb.fail("test", $sformatf(
                "flush: core %0d still holds line %h", holder[index], lines[index]));
    end
    env.drain();
    env.readback();
  endtask

  // Far atomics to lines dirty in a core while a CLEAN_INV_RANGE and then a
  // FLUSH pass over them, spread over the walk
  task mnt_flush_atomic();
    start();
    for (int round = 0; round < 2; round++) begin
      line_addr_t lines[$];
      line_addr_t first;
      first = line_addr_t'(42'h1_0000_0000) + line_addr_t'(round) * 42'h100_0000;
      for (int index = 0; index < 16; index++) begin
        line_addr_t line;
        line = first + line_addr_t'(index * 4096 + rng.below(4096));
        env.used_lines[line] = 1;
        lines.push_back(line);
        issue(env.cores[index].read_unique(line, 1'b1) >= 0, "ReadUnique");
      end
      env.wait_idle();
      if (round == 0) begin
        mnt_setup_range(first, first + 16 * 4096 - 1);
        mnt_start(MntCleanInvRange);
      end else begin
        mnt_start(MntFlush);
      end
      foreach (lines[index]) begin
        int unsigned core;
        core = (index + 1) % 16;
        issue(env.cores[core].atomic(crw_line_addr(lines[index]) | 48'h10, AtomAdd, 1'b1, 64'h11,
                                     '0) >= 0, "Atomic");
        env.wait_cycles(round == 0 ? 512 : 600);
      end
      mnt_wait(round == 0 ? "CLEAN_INV_RANGE with atomics" : "FLUSH with atomics");
      env.wait_idle();
      foreach (lines[index]) begin
        if (env.cores[index].state_of(lines[index]) != StI)
          sb.fail("test", $sformatf("core %0d still holds line %h", index, lines[index]));
      end
    end
    env.drain();
    env.readback();
  endtask

  // A CLEAN_RANGE that meets a WriteBack whose DBID has been sent but whose
  // WriteData is late: memory must hold the written-back data at DONE
  task mnt_clean_vs_writeback();
    line_addr_t lines[$];
    start();
    for (int index = 0; index < 8; index++) begin
      line_addr_t line;
      line = line_addr_t'(42'h4_0000_0000) + line_addr_t'(index * 512 + rng.below(512));
      env.used_lines[line] = 1;
      lines.push_back(line);
      issue(env.cores[index].read_unique(line, 1'b1) >= 0, "ReadUnique");
    end
    env.wait_idle();
    cfg.wdata_delay = 300;
    foreach (lines[index]) issue(env.cores[index].write_back(lines[index]) >= 0, "WriteBack");
    env.wait_cycles(60);
    mnt_setup_range(lines[0] & ~line_addr_t'(4095), (lines[0] & ~line_addr_t'(4095)) + 4095);
    mnt_start(MntCleanRange);
    mnt_wait("CLEAN_RANGE against late WriteData");
    check_memory(lines, "CLEAN_RANGE against late WriteData");
    cfg.wdata_delay = 0;
    env.wait_idle();
    env.drain();
    env.readback();
  endtask

  // Reset in the middle of a flush: the command is lost, every register is
  // at its reset value, and the block serves traffic and a new command
  task mnt_reset_during();
    start();
    tests.private_pools(24, 0);
    env.traffic(1);
    env.wait_cycles(3000);
    mnt_start(MntFlush);
    env.wait_cycles(1500);
    env.pulse_reset(6);
    env.wait_ready();
    regs.reset();
    regs.init_done();
    settle_until = sb.cycle + 2;
    check_all("after a reset during a flush");
    env.traffic(1);
    env.wait_cycles(2000);
    mnt_start(MntFlush);
    mnt_wait("flush after the reset");
    env.drain();
    env.readback();
  endtask

  // Reset under traffic while each command runs. The registers must come
  // back at their reset values, and the command must then run to the end.
  // A set/way command on a dirty way may finish before MNT_STATUS can be
  // read, so only the range commands and the flush must be seen busy.
  task mnt_reset_each();
    mnt_op_e     ops   [7];
    int unsigned slice;
    int unsigned set;
    int unsigned caught;
    start();
    ops = '{MntCleanRange, MntInvRange, MntCleanInvRange, MntCleanSetWay, MntInvSetWay,
            MntCleanInvSetWay, MntFlush};
    slice = 3;
    set = 555;
    caught = 0;
    tests.private_pools(24, 0);
    env.cores[0].pool.delete();
    foreach (env.cores[core]) begin
      for (int index = env.cores[core].pool.size() - 1; index >= 0; index--) begin
        if (env.cores[core].pool[index][10:0] == 11'(set)) env.cores[core].pool.delete(index);
      end
    end
    foreach (ops[pick]) begin
      line_addr_t  first;
      line_addr_t  lines[$];
      xfer_t       status;
      bit          setway;
      int unsigned way;
      setway = ops[pick] inside {MntCleanSetWay, MntInvSetWay, MntCleanInvSetWay};
      first = line_addr_t'(42'h3_0000_0000) + line_addr_t'(pick) * 42'h10_0000;

      // dirty ways for the set/way commands, then private traffic
      env.traffic(0);
      env.wait_idle();
      if (setway) fill_set(0, slice, set, 16, 1'b1, lines);
      env.traffic(1);
      env.wait_cycles(rng.between(300, 1200));

      // command, then reset while it runs
      if (setway) begin
        way = rng.below(16);
        write(crw_ref_regs::MntSetWay, {5'b0, 3'(slice), 4'b0, 4'(way), 5'b0, 11'(set)},
              "MNT_SETWAY");
      end else begin
        mnt_setup_range(first, first + 65535);
      end
      mnt_start(ops[pick]);
      apb_read(crw_ref_regs::MntStatus, status);
      if (status.data[0]) caught++;
      else if (!setway) sb.fail("test", $sformatf("%s was not busy when read", ops[pick].name()));
      if (!setway) env.wait_cycles(rng.between(0, 400));
      sb.info($sformatf("reset during %s (BUSY read %0d)", ops[pick].name(), status.data[0]));
      env.pulse_reset(rng.between(2, 12));
      env.wait_ready();
      regs.reset();
      regs.init_done();
      settle_until = sb.cycle + 2;
      check_all($sformatf("after a reset during %s", ops[pick].name()));

      // the same command from the start
      env.traffic(0);
      env.wait_idle();
      if (setway) begin
        lines.delete();
        fill_set(0, slice, set, 16, 1'b1, lines);
        way = rng.below(16);
        write(crw_ref_regs::MntSetWay, {5'b0, 3'(slice), 4'b0, 4'(way), 5'b0, 11'(set)},
              "MNT_SETWAY");
      end else begin
        mnt_setup_range(first, first + 4095);
      end
      mnt_start(ops[pick]);
      mnt_wait($sformatf("%s after the reset", ops[pick].name()));
      if (ops[pick] == MntInvSetWay) adopt_memory(lines[way], ops[pick].name());
    end
    sb.info($sformatf("%0d of %0d commands read busy before the reset", caught, $size(ops)));
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Tag errors
  // ===========================================================================

  // Corner case: an uncorrectable tag error on a dirty LLC line. Every way
  // of the set holds a dirty line, so the double flip hits a dirty way, and
  // the read that detects it misses and must be served poisoned.
  task tag_ue_dirty();
    line_addr_t lines[$];
    line_addr_t fresh;
    int unsigned slice;
    int unsigned set;
    int unsigned way;
    crw_core_bfm::done_t done;
    xfer_t status;
    start();
    slice = 6;
    set = 1234;
    way = 7;
    fill_set(0, slice, set, 16, 1'b1, lines);
    env.ref_model.mem_write_error(lines[way]);
    regs.expect_event(slice);
    plant_tag(slice, set, way, 1, 2, 2);

    // no other pass may find the error ahead of the read
    env.wait_cycles(40);
    apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), status);
    if (status.data[0]) sb.fail("test", "the tag error was logged before the read was sent");

    fresh = env.line_in_set(slice, set);
    env.ref_model.mem_read_error(fresh);
    env.cores[1].record = 1;
    issue(env.cores[1].read_shared(fresh) >= 0, "ReadShared");
    wait_core(1);
    done = env.cores[1].done_q.pop_front();
    if (done.poison == 2'b00)
      sb.fail("test", "the read in the pass that found the tag error was served unpoisoned");
    regs.log_error(slice, ErrSrcTag, SevUncontained, 1'b0, '0, 1'b1, set, way, 1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "double-bit tag error on a dirty way");
    env.cores[1].record = 0;
    env.cores[1].done_q.delete();
    env.drain();
    env.readback();
  endtask

  // One or two flips in the data row of an LLC set and way: bank set[1:0],
  // row set[10:2] * ways + way, and eight 72-bit SECDED words from bit 0
  task plant_data(int unsigned slice, int unsigned set, int unsigned way, int unsigned first,
                  int unsigned second = 0, int unsigned count = 1);
    int unsigned applied;
    applied = crw_ram_fault_pkg::served();
    crw_ram_fault_pkg::plant("dat", slice, $sformatf(".g_bank[%0d].", set % 4),
                             (set / 4) * CrwCfgFull.LlcWays + way, first, second, count);
    env.wait_cycles(3);
    if (crw_ram_fault_pkg::served() != applied + 1 || crw_ram_fault_pkg::pending() != 0) begin
      sb.fail("test", $sformatf(
              "data flip in slice %0d set %0d way %0d was taken by %0d RAM models, expected 1",
              slice,
              set,
              way,
              crw_ram_fault_pkg::served() - applied
              ));
      crw_ram_fault_pkg::drop_requests();
    end
  endtask

  // The scrubber finds planted errors before any read: single-bit errors
  // are corrected in place, a double-bit tag error on a clean line
  // invalidates the way, and a double-bit data error poisons the line
  task scrub_errors();
    line_addr_t tag_single[$];
    line_addr_t dat_single[$];
    line_addr_t dat_double[$];
    line_addr_t tag_double[$];
    crw_core_bfm::done_t done;
    int unsigned slice;
    start();
    slice = 2;
    fill_set(0, slice, 40, 1, 1'b0, tag_single);
    fill_set(0, slice, 44, 1, 1'b0, dat_single);
    fill_set(0, slice, 48, 1, 1'b0, dat_double);
    fill_set(0, slice, 90, 1, 1'b0, tag_double);
    regs.expect_event(slice);
    plant_tag(slice, 40, 0, 5);
    plant_data(slice, 44, 0, 200);
    plant_data(slice, 48, 0, 3, 4, 2);
    plant_tag(slice, 90, 0, 3, 4, 2);
    env.ref_model.mem_read_error(dat_double[0]);
    write(crw_ref_regs::ScrubInterval, 32'd4, "SCRUB_INTERVAL below 16");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * 100 + 200);
    write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    regs.log_error(slice, ErrSrcTag, SevCorrected, 1'b1, crw_line_addr(tag_single[0]), 1'b1, 40,
                   0, 1'b0, 8'h00);
    regs.log_error(slice, ErrSrcDat, SevCorrected, 1'b1, crw_line_addr(dat_single[0]), 1'b1, 44,
                   0, 1'b0, 8'h00);
    regs.log_error(slice, ErrSrcDat, SevContained, 1'b1, crw_line_addr(dat_double[0]), 1'b1, 48,
                   0, 1'b0, 8'h00);
    regs.log_error(slice, ErrSrcTag, SevContained, 1'b0, '0, 1'b1, 90, 0, 1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "scrubbed errors");

    part_read(1, tag_single[0], 0, "line whose tag the scrubber corrected");
    part_read(1, dat_single[0], 0, "line whose data the scrubber corrected");
    part_read(1, tag_double[0], 1, "line whose way the scrubber invalidated");
    env.cores[1].record = 1;
    issue(env.cores[1].read_shared(dat_double[0]) >= 0, "ReadShared");
    wait_core(1);
    done = env.cores[1].done_q.pop_front();
    if (done.poison == 2'b00)
      sb.fail("test", "line with a scrubbed double-bit data error delivered unpoisoned");
    env.cores[1].record = 0;
    env.wait_cycles(40);
    check_errors(slice, "after reads of the scrubbed lines");
    env.drain();
    env.readback();
  endtask

  // Scrub pass k reads LLC set k, so from reset the scrubber reaches set
  // 150 about 150 intervals after it is enabled. An interval below 16 must
  // act as 16. The window allows one interval early and two late, plus an
  // eighth for passes that wait behind other passes.
  task scrub_interval_floor();
    int unsigned intervals[5];
    int unsigned slice;
    int unsigned set;
    start();
    intervals = '{0, 1, 15, 16, 40};
    slice = 4;
    set = 150;
    foreach (intervals[pick]) begin
      line_addr_t      lines[$];
      xfer_t           status;
      longint unsigned enabled;
      longint unsigned found;
      longint unsigned earliest;
      longint unsigned latest;
      int unsigned     effective;
      if (pick > 0) begin
        env.pulse_reset(rng.between(2, 12));
        env.wait_ready();
        regs.reset();
        regs.init_done();
        settle_until = sb.cycle + 2;
      end
      effective = (intervals[pick] < 16) ? 16 : intervals[pick];
      earliest = longint'(set - 1) * effective;
      latest = longint'(set + 2) * effective * 9 / 8 + 64;
      fill_set(0, slice, set, 1, 1'b0, lines);
      regs.expect_event(slice);
      plant_tag(slice, set, 0, 5);
      write(crw_ref_regs::ScrubInterval, 32'(intervals[pick]), "SCRUB_INTERVAL");
      write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
      enabled = sb.cycle;
      do begin
        env.wait_cycles(8);
        apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), status);
      end while (!status.data[0] && sb.cycle - enabled < latest + 200);
      found = sb.cycle - enabled;
      write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
      if (!status.data[0]) begin
        sb.fail("test", $sformatf("SCRUB_INTERVAL %0d: tag error in set %0d not logged after %0d cycles",
                                  intervals[pick], set, found));
        continue;
      end
      sb.info($sformatf("MEASURE scrub_interval_%0d: set %0d found %0d cycles after enable",
                        intervals[pick], set, found));
      if (found < earliest || found > latest) begin
        sb.fail("test", $sformatf(
                "SCRUB_INTERVAL %0d: tag error in set %0d found %0d cycles after enable, expected %0d to %0d (interval %0d)",
                intervals[pick], set, found, earliest, latest, effective));
      end
      regs.log_error(slice, ErrSrcTag, SevCorrected, 1'b1, crw_line_addr(lines[0]), 1'b1, set, 0,
                     1'b0, 8'h00);
      settle_after_event(sb.cycle);
      env.wait_cycles(40);
      check_errors(slice, $sformatf("SCRUB_INTERVAL %0d", intervals[pick]));
    end
    env.drain();
    env.readback();
  endtask

  // The scrubber finds a parity error in the filter entry of a line that
  // two cores share. It logs the error, and the broadcast invalidation of
  // the safe-form entry removes both copies with no request in flight.
  task scrub_filter_parity();
    crw_tests_coh    coh;
    line_addr_t      line;
    int              ram;
    int unsigned     row;
    int unsigned     bits[$];
    int unsigned     slice;
    int unsigned     set;
    longint unsigned mark;
    xfer_t           xfer;
    start();
    coh = new(env);
    coh.log_all();
    slice = 3;
    set = 60;
    line = env.line_in_sf_set(slice, set);
    issue(env.cores[1].read_shared(line) >= 0, "ReadShared");
    wait_core(1);
    coh.sf_mark();
    issue(env.cores[2].read_shared(line) >= 0, "ReadShared");
    wait_core(2);
    env.wait_idle();
    coh.sf_changed(line, ram, row, bits);
    regs.expect_event(slice);
    mark = sb.cycle;
    coh.sf_flip(ram, row, bits);

    // pass k reads filter set k, one pass every 16 cycles
    write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * (set + 8) + 200);
    write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    env.wait_idle();
    regs.log_error(slice, ErrSrcSf, SevCorrected, 1'b1, crw_line_addr(line), 1'b0, 0, 0, 1'b1,
                   8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "filter parity error found by the scrubber");
    apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrLocOff), xfer);
    if (xfer.data[11:0] != 12'(set))
      sb.fail("test", $sformatf("ERR_LOC set %0d, expected filter set %0d", xfer.data[11:0], set));
    coh.expect_vec(coh.snooped(line, SnpInvalidate, mark), '1,
                   "broadcast SnpInvalidate after the scrubbed parity error");
    for (int core = 1; core < 3; core++) begin
      if (env.cores[core].state_of(line) != StI)
        sb.fail("test", $sformatf("core%0d still holds the line after the broadcast", core));
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Error stream past full error queues
  // ===========================================================================

  // Every way of 48 tag rows and of their filter rows holds a single-bit
  // flip, and 16 cores read one line of each row in three rounds, so that
  // passes with 16 tag and 16 filter errors each come every few cycles and
  // most find their error queue full. Each error must be counted once. The
  // slice properties check that every error leaves its slice in time.
  task ras_error_stream();
    localparam int unsigned SfTagWidth = LineAddrWidth - MaxSfSetW;
    localparam int unsigned SfEntryWidth = SfTagWidth + crw_ecc_pkg::secded_check_bits(SfTagWidth) +
        $bits(sf_state_t) + 1;
    localparam int unsigned Rounds = 3;
    localparam int unsigned Ways = 16;
    int unsigned slice;
    int unsigned sets     [$];
    line_addr_t  lines    [$];
    bit          chosen   [int];
    int unsigned errors;
    int unsigned lost_tag;
    int unsigned lost_sf;
    reg_addr_t   status;
    start();
    slice = 5;
    write(crw_ref_regs::ce_thresh(ErrSrcTag), 32'd100, "CE_THRESH[tag] 100");
    while (sets.size() < Rounds * MaxCores) begin
      int unsigned set;
      set = rng.below(CrwCfgFull.LlcSets);
      if (chosen.exists(set)) continue;
      chosen[set] = 1;
      sets.push_back(set);
      lines.push_back(env.line_in_set(slice, set));
    end
    foreach (sets[index]) begin
      for (int way = 0; way < Ways; way++) begin
        int unsigned applied;
        plant_tag(slice, sets[index], way, 1 + way % 8);
        applied = crw_ram_fault_pkg::served();
        crw_ram_fault_pkg::plant("sf", slice, ".u_sf.", int'(lines[index][MaxSfSetW-1:0]),
                                 way * SfEntryWidth + 1 + way % 8);
        env.wait_cycles(3);
        if (crw_ram_fault_pkg::served() != applied + 1 || crw_ram_fault_pkg::pending() != 0) begin
          sb.fail("test", $sformatf("filter flip in slice %0d set %0d was taken by %0d models",
                                    slice, lines[index][MaxSfSetW-1:0],
                                    crw_ram_fault_pkg::served() - applied));
          crw_ram_fault_pkg::drop_requests();
        end
      end
    end

    for (int round = 0; round < Rounds; round++) begin
      for (int core = 0; core < MaxCores; core++) begin
        issue(env.cores[core].read_shared(lines[round*MaxCores+core]) >= 0, "ReadShared");
      end
      for (int core = 0; core < MaxCores; core++) wait_core(core);
    end
    for (int core = 0; core < MaxCores; core++) env.cores[core].done_q.delete();
    env.wait_cycles(100);

    // Every flip counted, the record holding one of them
    errors = sets.size() * Ways;
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcTag), 32'(errors), '1);
    regs.settle(crw_ref_regs::err_count(slice, ErrSrcSf), 32'(errors), '1);
    regs.settle(crw_ref_regs::IrqStatus, 32'h1 << (crw_ref_regs::IrqCe + slice),
                crw_ref_regs::event_bits(slice));
    status = crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff);
    regs.settle(status, 32'h0000_0003, 32'h0000_000F);
    regs.forget(status, 32'h0000_00F0);
    for (int offset = 4; offset <= 16; offset += 4)
    regs.forget(crw_ref_regs::err_reg(slice, reg_addr_t'(offset)), '1);
    settle_after_event(sb.cycle);
    check_errors(slice, "errors of full error queues");

    lost_tag = crw_ram_fault_pkg::lost_of("tag", slice);
    lost_sf  = crw_ram_fault_pkg::lost_of("sf", slice);
    sb.info($sformatf("MEASURE errors_per_source=%0d tag_past_queue=%0d sf_past_queue=%0d", errors,
                      lost_tag, lost_sf));
    if (lost_tag < errors / 2 || lost_sf < errors / 2) begin
      sb.fail("test", $sformatf("only %0d tag and %0d filter errors of %0d met a full queue",
                                lost_tag, lost_sf, errors));
    end
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Error injection target
  // ===========================================================================

  // Random private traffic with flips in the tag, filter and data arrays at
  // the rates of the plusargs. A flip is made in the row being read, in the
  // read itself, so every flip reaches a read port; no flip is made in a row
  // that still holds an earlier flip not yet overwritten, so each flip is
  // one single-bit error. Each must then be counted once as a corrected
  // error under the source of its array in the slice that holds it.
  task ras_error_injection();
    longint unsigned start_lines;
    real rate;
    string kinds[3];
    err_src_e sources[3];
    start();
    kinds = '{"tag", "sf", "dat"};
    sources = '{ErrSrcTag, ErrSrcSf, ErrSrcDat};
    tests.private_pools(cfg.lines_per_core, 0);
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
    crw_ram_fault_pkg::set_hold(1);
    env.wait_cycles(64);
    settle_until = sb.cycle;

    for (int slice = 0; slice < MaxSlices; slice++) begin
      int unsigned total;
      reg_addr_t status;
      total = 0;
      foreach (kinds[pick]) begin
        int unsigned flips;
        flips = crw_ram_fault_pkg::flips_of(kinds[pick], slice);
        total += flips;
        regs.settle(crw_ref_regs::err_count(slice, sources[pick]), 32'(flips), '1);
        sb.info($sformatf(
                "slice %0d %s: %0d flips, %0d reads of a row holding one, %0d flips withheld",
                slice,
                kinds[pick],
                flips,
                crw_ram_fault_pkg::rereads_of(kinds[pick], slice),
                crw_ram_fault_pkg::skipped_of(kinds[pick], slice)
                ));
      end
      for (int source = ErrSrcMem; source < NumErrSrc; source++)
      regs.settle(crw_ref_regs::err_count(slice, source), '0, '1);
      status = crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff);
      if (total == 0) begin
        regs.settle(status, '0, '1);
      end else begin
        regs.settle(status, {30'b0, total > 1, 1'b1}, 32'h0000_000F);
        regs.forget(status, 32'h0000_00F0);
        for (int offset = 4; offset <= 16; offset += 4)
        regs.forget(crw_ref_regs::err_reg(slice, reg_addr_t'(offset)), '1);
      end
      check_errors(slice, $sformatf("flip census of slice %0d", slice));
      if (total > 0) begin
        reg_data_t seen;
        check_read(status, "first error of the run", seen);
        if (!(seen[6:4] inside {ErrSrcTag, ErrSrcSf, ErrSrcDat}) ||
            crw_ram_fault_pkg::flips_of(kinds[seen[6:4]==ErrSrcTag ? 0 : seen[6:4]==ErrSrcSf ? 1 : 2],
                                        slice) == 0) begin
          sb.fail("test", $sformatf(
                  "slice %0d record names source %0d, in whose arrays no flip was made", slice,
                  seen[6:4]));
        end
      end
    end
    foreach (kinds[pick]) begin
      int unsigned flips;
      flips = 0;
      for (int slice = 0; slice < MaxSlices; slice++)
      flips += crw_ram_fault_pkg::flips_of(kinds[pick], slice);
      sb.info($sformatf("MEASURE flips_%s=%0d", kinds[pick], flips));
      if (flips == 0 && $test$plusargs({"ram_flip_every_", kinds[pick]}))
        sb.fail("test", $sformatf("no flip was made in the %s arrays", kinds[pick]));
    end
    if (crw_ram_fault_pkg::kind_flips("buf") != 0)
      sb.fail("test", "flips were made in line buffers, whose errors this test does not count");
  endtask
endclass
