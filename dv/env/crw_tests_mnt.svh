// =============================================================================
// crw_tests_mnt.svh : Scrubber and maintenance reset tests
// =============================================================================

class crw_tests_mnt extends crw_tests_ras;
  function new(crw_env env, crw_tests tests);
    super.new(env, tests);
  endfunction

  task run_named(string name, output bit found);
    found = 1;
    case (name)
      "scrub_interval_floor_walk": scrub_interval_floor();
      "scrub_filter_tag_ce":     scrub_filter_tag_ce();
      "data_error_address":      data_error_address();
      "mnt_reset_during_range":  mnt_reset_during_range();
      "mnt_reset_during_setway": mnt_reset_during_setway();
      "mnt_reset_during_scrub":  mnt_reset_during_scrub();
      default:                   found = 0;
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================

  // Reset under way: every register returns to its reset value
  task reset_now(string what);
    env.pulse_reset(6);
    env.wait_ready();
    regs.reset();
    regs.init_done();
    settle_until = sb.cycle + 2;
    check_all(what);
  endtask

  // ===========================================================================
  // Scrubber
  // ===========================================================================

  // A pass is made every 16 cycles for each SCRUB_INTERVAL below 16. A tag
  // error is planted in LLC set 400, which pass 400 reads at about cycle
  // 16 * 401 after the enable. An interval of 15 would reach it 400 cycles
  // sooner, so the record must still be empty 100 cycles before 16 * 400.
  task scrub_interval_floor();
    int unsigned values[3];
    int unsigned slice;
    int unsigned set;
    values = '{0, 1, 15};
    slice = 4;
    set = 400;
    start();
    foreach (values[pick]) begin
      line_addr_t lines[$];
      longint unsigned enabled;
      xfer_t xfer;
      string what;
      what = $sformatf("SCRUB_INTERVAL %0d", values[pick]);
      if (pick > 0) reset_now($sformatf("after the reset before %s", what));
      fill_set(0, slice, set, 1, 1'b0, lines);
      regs.expect_event(slice);
      plant_tag(slice, set, 0, 5);
      write(crw_ref_regs::ScrubInterval, 32'(values[pick]), what);
      write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
      enabled = sb.cycle;

      // too early for a pass every 16 cycles
      while (sb.cycle < enabled + 16 * set - 100) @(posedge env.vif.clk);
      apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), xfer);
      if (xfer.data[0])
        sb.fail("test", $sformatf("%s: the error of set %0d was logged %0d cycles after the enable",
                                  what, set, sb.cycle - enabled));

      // due by now
      while (sb.cycle < enabled + 16 * (set + 1) + 100) @(posedge env.vif.clk);
      write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
      regs.log_error(slice, ErrSrcTag, SevCorrected, 1'b1, crw_line_addr(lines[0]), 1'b1, set, 0,
                     1'b0, 8'h00);
      settle_after_event(sb.cycle);
      env.wait_cycles(40);
      check_errors(slice, what);
    end
    env.drain();
    env.readback();
  endtask

  // The scrubber finds a single-bit error in the filter tag of a line that
  // core 1 holds. The entry is corrected in place, so nothing is snooped,
  // and core 1 stays recorded: a ReadUnique of core 2 snoops it, and its
  // pass finds no error left.
  task scrub_filter_tag_ce();
    crw_tests_coh                  coh;
    line_addr_t                    line;
    int                            ram;
    int unsigned                   lowest;
    int unsigned                   list[$];
    crw_ram_fault_pkg::change_t    found[$];
    int unsigned                   slice;
    int unsigned                   set;
    longint unsigned               mark;
    xfer_t                         xfer;
    start();
    coh = new(env);
    coh.log_all();
    slice = 6;
    set = 90;
    line = env.line_in_sf_set(slice, set);

    // The lowest bit that the new entry sets lies in the SECDED word of its tag
    coh.rams_of_depth(CrwCfgFull.SfSets, list);
    coh.snapshot_rams(list);
    issue(env.cores[1].read_unique(line, 1'b0) >= 0, "ReadUnique");
    wait_core(1);
    env.wait_idle();
    coh.diff_rams(list, found);
    ram = -1;
    foreach (found[index]) begin
      if (found[index].row != set) continue;
      if (ram < 0) begin
        ram = found[index].ram;
        lowest = found[index].bit_index;
      end else if (found[index].ram == ram && found[index].bit_index < lowest) begin
        lowest = found[index].bit_index;
      end
    end
    if (ram < 0) sb.fail("test", $sformatf("no filter row %0d changed for the new entry", set));
    regs.expect_event(slice);
    mark = sb.cycle;
    if (ram >= 0) coh.flip_ram(ram, set, lowest);

    write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * (set + 8) + 200);
    write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    env.wait_idle();
    regs.log_error(slice, ErrSrcSf, SevCorrected, 1'b1, crw_line_addr(line), 1'b0, 0, 0, 1'b0,
                   8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "filter tag error found by the scrubber");
    apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrLocOff), xfer);
    if (xfer.data[11:0] != 12'(set))
      sb.fail("test", $sformatf("ERR_LOC set %0d, expected filter set %0d", xfer.data[11:0], set));
    apb_read(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrSyndOff), xfer);
    if (xfer.data[7:0] == 8'h00)
      sb.fail("test", "ERR_SYND 0, which marks a parity error, for a filter tag error");
    coh.expect_vec(coh.snooped_any(line, mark), '0, "snoops after the corrected filter tag");
    if (env.cores[1].state_of(line) == StI)
      sb.fail("test", "core1 lost the line when its filter tag was corrected");

    mark = sb.cycle;
    issue(env.cores[2].read_unique(line, 1'b0) >= 0, "ReadUnique");
    wait_core(2);
    env.wait_idle();
    if (!coh.snooped_any(line, mark)[1])
      sb.fail("test", "the ReadUnique after the correction did not snoop core1");
    if (env.cores[1].state_of(line) != StI)
      sb.fail("test", "core1 still holds the line after the ReadUnique of core2");
    env.wait_cycles(40);
    check_errors(slice, "after a pass over the corrected entry");
    env.drain();
    env.readback();
  endtask

  // A data single-bit error is logged with the address of its line, first
  // as found by the scrubber and then by a hit read after the record is
  // cleared
  task data_error_address();
    line_addr_t scrubbed[$];
    line_addr_t read[$];
    int unsigned slice;
    start();
    slice = 2;
    fill_set(0, slice, 44, 1, 1'b0, scrubbed);
    fill_set(0, slice, 48, 1, 1'b0, read);
    regs.expect_event(slice);
    plant_data(slice, 44, 0, 200);
    write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(16 * 46 + 200);
    write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    regs.log_error(slice, ErrSrcDat, SevCorrected, 1'b1, crw_line_addr(scrubbed[0]), 1'b1, 44, 0,
                   1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "data error found by the scrubber");

    write(crw_ref_regs::err_reg(slice, crw_ref_regs::ErrStatusOff), 32'h1, "ERR_STATUS clear");
    regs.expect_event(slice);
    plant_data(slice, 48, 0, 77);
    issue(env.cores[1].read_shared(read[0]) >= 0, "ReadShared");
    wait_core(1);
    regs.log_error(slice, ErrSrcDat, SevCorrected, 1'b1, crw_line_addr(read[0]), 1'b1, 48, 0,
                   1'b0, 8'h00);
    settle_after_event(sb.cycle);
    env.wait_cycles(40);
    check_errors(slice, "data error found by a hit read");
    env.drain();
    env.readback();
  endtask

  // ===========================================================================
  // Reset during maintenance
  // ===========================================================================

  // CLEAN_INV_RANGE over 2^20 lines takes about 2^17 cycles per slice, so
  // the reset lands inside the walk
  task mnt_reset_during_range();
    line_addr_t first;
    start();
    tests.private_pools(24, 0);
    env.traffic(1);
    env.wait_cycles(2000);
    first = line_addr_t'(42'h2_0000_0000);
    mnt_setup_range(first, first + line_addr_t'((1 << 20) - 1));
    mnt_start(MntCleanInvRange);
    env.wait_cycles(1500);
    reset_now("after a reset during CLEAN_INV_RANGE");
    env.traffic(1);
    env.wait_cycles(2000);
    mnt_setup_range(first, first + line_addr_t'(4095));
    mnt_start(MntCleanInvRange);
    mnt_wait("CLEAN_INV_RANGE after the reset");
    env.drain();
    env.readback();
  endtask

  // A set/way command lasts tens of cycles, so the reset follows the
  // command write at once, with the way dirty in the LLC
  task mnt_reset_during_setway();
    line_addr_t lines[$];
    int unsigned slice;
    int unsigned set;
    int unsigned delays[3];
    slice = 1;
    set = 321;
    delays = '{0, 6, 20};
    start();
    foreach (delays[pick]) begin
      string what;
      what = $sformatf("CLEAN_INV_SETWAY reset after %0d cycles", delays[pick]);
      lines.delete();
      fill_set(0, slice, set, 4, 1'b1, lines);
      write(crw_ref_regs::MntSetWay, {5'b0, 3'(slice), 4'b0, 4'(2), 5'b0, 11'(set)},
            "MNT_SETWAY");
      mnt_start(MntCleanInvSetWay);
      env.wait_cycles(delays[pick]);
      reset_now($sformatf("after a reset during %s", what));
      set = set + 1;
    end
    tests.private_pools(24, 0);
    env.traffic(1);
    env.wait_cycles(1000);
    write(crw_ref_regs::MntSetWay, {5'b0, 3'(slice), 4'b0, 4'(2), 5'b0, 11'(set)}, "MNT_SETWAY");
    mnt_start(MntCleanInvSetWay);
    mnt_wait("CLEAN_INV_SETWAY after the resets");
    env.drain();
    env.readback();
  endtask

  // Scrub passes every 16 cycles under traffic when the reset arrives. The
  // scrubber is off after the reset, and an enabled one runs again.
  task mnt_reset_during_scrub();
    start();
    tests.private_pools(24, 0);
    env.traffic(1);
    write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(3000);
    reset_now("after a reset during scrubbing");
    env.traffic(1);
    write(crw_ref_regs::ScrubInterval, 32'd16, "SCRUB_INTERVAL");
    write(crw_ref_regs::ScrubCtrl, 32'd1, "scrubber on");
    env.wait_cycles(3000);
    write(crw_ref_regs::ScrubCtrl, 32'd0, "scrubber off");
    mnt_start(MntFlush);
    mnt_wait("flush after scrubbing");
    env.drain();
    env.readback();
  endtask

endclass
