// =============================================================================
// tb_ras.sv : Register block unit testbench
// =============================================================================

module tb_ras;

  import crw_pkg::*;
  import tb_ras_model::*;

  localparam cfg_t Cfg = CrwCfgFull;
  localparam int unsigned MaxCycles = 400000;
  localparam int unsigned ApbLimit = 16;
  // Events reach the registers within this many cycles
  localparam int unsigned Settle = 32;

  logic                         clk = 1'b0;
  logic                         rst_n;
  string                        test;
  int                           errors = 0;
  int                           checks = 0;
  int                           cycles = 0;

  apb_req_t                     apb_req;
  apb_rsp_t                     apb_rsp;
  logic                         irq;
  part_cfg_t                    part_cfg   [  NumPartsMax];
  part_id_t                     io_part    [    Cfg.NumIo];
  ras_ctl_t                     ras_ctl;
  slice_sts_t                   slice_sts  [Cfg.NumSlices];
  logic       [NumErrLanes-1:0] err_valid  [Cfg.NumSlices];
  err_evt_t                     err_evt    [Cfg.NumSlices] [NumErrLanes];
  err_lost_t                    err_lost   [Cfg.NumSlices] [  NumErrSrc];

  ras_model                     model;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles >= MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycles);
      $fatal(1, "watchdog");
    end
  end

  crw_ras #(
      .Cfg(Cfg)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .apb_req_i  (apb_req),
      .apb_rsp_o  (apb_rsp),
      .irq_o      (irq),
      .part_cfg_o (part_cfg),
      .io_part_o  (io_part),
      .ras_ctl_o  (ras_ctl),
      .slice_sts_i(slice_sts),
      .err_valid_i(err_valid),
      .err_evt_i  (err_evt),
      .err_lost_i (err_lost)
  );

  // The simulator stops at the first $error, so the verdict line goes first
  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s: %s", test, message);
    $error("%s", message);
  endtask

  task automatic check32(string what, logic [31:0] got, logic [31:0] exp);
    checks++;
    if (got !== exp) fail($sformatf("%s: got 0x%08x, expected 0x%08x", what, got, exp));
  endtask

  // ===========================================================================
  // APB requester
  // ===========================================================================

  int apb_gap_max = 2;

  task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output bit err);
    int setup_cycles;
    int gap;
    gap = $urandom_range(apb_gap_max, 0);
    repeat (gap) @(negedge clk);
    apb_req.psel    = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.pwrite  = write;
    apb_req.paddr   = addr;
    apb_req.pwdata  = write ? wdata : 32'($urandom);
    apb_req.pstrb   = write ? strb : 4'h0;
    apb_req.pprot   = 3'($urandom);
    @(negedge clk);
    apb_req.penable = 1'b1;
    setup_cycles    = 2;
    while (!apb_rsp.pready) begin
      if (setup_cycles > ApbLimit) begin
        fail($sformatf("APB access to 0x%04x not complete in %0d cycles", addr, ApbLimit));
        break;
      end
      @(negedge clk);
      setup_cycles++;
    end
    rdata = apb_rsp.prdata;
    err   = apb_rsp.pslverr;
    @(negedge clk);
    apb_req.psel    = 1'b0;
    apb_req.penable = 1'b0;
  endtask

  // Access checked against the model
  task automatic reg_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF);
    logic [31:0] rdata;
    bit          err;
    bit          exp_err;
    exp_err = model.write(addr, data, strb);
    apb_xfer(1'b1, addr, data, strb, rdata, err);
    checks++;
    if (err != exp_err) begin
      fail($sformatf("write 0x%04x = 0x%08x strb %b: PSLVERR %0d, expected %0d", addr, data,
                     strb, err, exp_err));
    end
    // irq_o follows IRQ_STATUS and IRQ_ENABLE within 4 cycles
    if (addr == 16'h0010 || addr == 16'h0014) begin
      repeat (3) @(negedge clk);
      checks++;
      if (irq !== model.irq()) fail($sformatf("irq_o %0d 4 cycles after a write of 0x%04x", irq, addr));
    end
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] rdata);
    bit          err;
    bit          exp_err;
    bit   [31:0] exp_data;
    exp_err = model.read(addr, exp_data);
    apb_xfer(1'b0, addr, 32'h0, 4'h0, rdata, err);
    checks++;
    if (err != exp_err) fail($sformatf("read 0x%04x: PSLVERR %0d, expected %0d", addr, err, exp_err));
    check32($sformatf("read 0x%04x", addr), rdata, exp_data);
  endtask

  task automatic reg_check(logic [15:0] addr);
    logic [31:0] rdata;
    reg_read(addr, rdata);
  endtask

  // Every register of the map and a sample of holes
  logic [15:0] map_addrs[$];

  function automatic void build_map();
    map_addrs = {16'h0000, 16'h0004, 16'h0010, 16'h0014, 16'h0020};
    for (int p = 0; p < 8; p++) map_addrs.push_back(16'(16'h0100 + 4 * p));
    map_addrs.push_back(16'h0120);
    map_addrs.push_back(16'h0140);
    map_addrs.push_back(16'h0144);
    for (int r = 0; r < 7; r++) map_addrs.push_back(16'(16'h0200 + 4 * r));
    for (int e = 0; e < 6; e++) map_addrs.push_back(16'(16'h0300 + 4 * e));
    for (int n = 0; n < 8; n++) begin
      for (int r = 0; r < 5; r++) map_addrs.push_back(16'(16'h1000 + 16'h100 * n + 4 * r));
      for (int e = 0; e < 6; e++) map_addrs.push_back(16'(16'h1020 + 16'h100 * n + 4 * e));
    end
  endfunction

  function automatic bit in_map(logic [15:0] addr);
    foreach (map_addrs[i]) if (map_addrs[i] == addr) return 1;
    return 0;
  endfunction

  task automatic check_all();
    foreach (map_addrs[i]) reg_check(map_addrs[i]);
  endtask

  // ===========================================================================
  // Slices
  // ===========================================================================

  task automatic clear_inputs();
    for (int n = 0; n < Cfg.NumSlices; n++) begin
      err_valid[n] = '0;
      slice_sts[n] = '0;
      for (int e = 0; e < NumErrLanes; e++) err_evt[n][e] = '0;
      for (int e = 0; e < NumErrSrc; e++) err_lost[n][e] = '0;
    end
  endtask

  function automatic event_t random_event(int sev_max = 2);
    event_t evt;
    evt.valid      = 1;
    evt.sev        = $urandom_range(sev_max, 0);
    evt.addr_valid = $urandom_range(1, 0);
    evt.addr       = {$urandom, $urandom} & 64'h0000_FFFF_FFFF_FFC0;
    evt.set        = $urandom_range(4095, 0);
    evt.way        = $urandom_range(15, 0);
    evt.synd       = $urandom_range(255, 0);
    return evt;
  endfunction

  // Drives one cycle of events. The model logs them at once, so checks wait
  // for the settling time.
  task automatic drive_events(event_t lanes[Cfg.NumSlices][NumErrLanes], bit log = 1);
    apply_events(lanes, log);
    @(negedge clk);
    for (int n = 0; n < Cfg.NumSlices; n++) begin
      err_valid[n] = '0;
    end
  endtask

  // Events of one cycle, left on the lanes until the next call or clear
  task automatic apply_events(event_t lanes[Cfg.NumSlices][NumErrLanes], bit log = 1);
    @(negedge clk);
    for (int n = 0; n < Cfg.NumSlices; n++) begin
      for (int e = 0; e < NumErrLanes; e++) begin
        // The extra protocol lanes carry contained errors only
        if (e >= NumErrSrc) lanes[n][e].sev = 1;
        err_valid[n][e] = lanes[n][e].valid;
        err_evt[n][e] = '{
            src: err_lane_src(e),
            sev: err_sev_e'(lanes[n][e].sev),
            addr_valid: lanes[n][e].addr_valid,
            addr: addr_t'(lanes[n][e].addr),
            set: err_set_t'(lanes[n][e].set),
            way: llc_way_t'(lanes[n][e].way),
            syndrome: 8'(lanes[n][e].synd)
        };
      end
      if (log) model.log_cycle(n, lanes[n]);
    end
  endtask

  task automatic one_event(int n, int e, event_t evt, bit log = 1);
    event_t lanes[Cfg.NumSlices][NumErrLanes];
    foreach (lanes[i, j]) lanes[i][j] = '{default: 0};
    lanes[n][e] = evt;
    drive_events(lanes, log);
  endtask

  task automatic settle();
    repeat (Settle) @(negedge clk);
  endtask

  // Outputs to the slices and the interrupt at a quiet point
  task automatic check_outputs();
    logic [31:0] interval;
    checks++;
    if (irq !== model.irq()) fail($sformatf("irq_o %0d, expected %0d", irq, model.irq()));
    for (int p = 0; p < NumPartsMax; p++) begin
      check32($sformatf("part_cfg[%0d]", p), 32'({part_cfg[p].alloc, part_cfg[p].way_mask}),
              model.part_cfg[p]);
    end
    for (int io = 0; io < Cfg.NumIo; io++) begin
      check32($sformatf("io_part[%0d]", io), 32'(io_part[io]), 32'(model.io_part[8*io+:3]));
    end
    interval = model.scrub_interval < 16 ? 16 : model.scrub_interval;
    check32("scrub_enable", 32'(ras_ctl.scrub_enable), model.scrub_ctrl);
    check32("scrub_interval", 32'(ras_ctl.scrub_interval), interval);
    check32("snp_disabled", 32'(ras_ctl.snp_disabled), model.snp_disable);
  endtask

  // ===========================================================================
  // Maintenance command monitor
  // ===========================================================================

  int mnt_pulses = 0;

  always @(posedge clk) begin
    if (rst_n && ras_ctl.mnt_start) begin
      mnt_pulses <= mnt_pulses + 1;
      if (ras_ctl.mnt_op !== mnt_op_e'(model.mnt_cmd[3:0])) fail("mnt_op differs from MNT_CMD");
      if (ras_ctl.mnt_first !== {model.shadow_start_hi[15:0], model.shadow_start_lo[31:6]}) begin
        fail("mnt_first differs from MNT_START");
      end
      if (ras_ctl.mnt_last !== {model.shadow_end_hi[15:0], model.shadow_end_lo[31:6]}) begin
        fail("mnt_last differs from MNT_END");
      end
      if ({ras_ctl.mnt_slice, ras_ctl.mnt_way, ras_ctl.mnt_set} !==
          {model.shadow_setway[26:24], model.shadow_setway[19:16], model.shadow_setway[10:0]}) begin
        fail("set/way fields differ from MNT_SETWAY");
      end
    end
  end

  // The sampled fields hold while the command runs
  always @(posedge clk) begin
    if (rst_n && model != null && model.mnt_busy && !ras_ctl.mnt_start && model.starts > 0 &&
        mnt_pulses == model.starts) begin
      if (ras_ctl.mnt_first !== {model.shadow_start_hi[15:0], model.shadow_start_lo[31:6]} ||
          ras_ctl.mnt_last !== {model.shadow_end_hi[15:0], model.shadow_end_lo[31:6]}) begin
        fail("range fields changed while the command runs");
      end
    end
  end

  task automatic slice_done(int n);
    @(negedge clk);
    slice_sts[n].mnt_done = 1'b1;
    slice_sts[n].mnt_busy = 1'b0;
    model.slice_done(n);
    @(negedge clk);
    slice_sts[n].mnt_done = 1'b0;
  endtask

  // ===========================================================================
  // Tests
  // ===========================================================================

  task automatic do_reset();
    apb_req = '0;
    clear_inputs();
    rst_n = 1'b0;
    repeat (5) begin
      @(negedge clk);
      checks++;
      if (apb_rsp.pready !== 1'b0 || irq !== 1'b0) fail("PREADY or irq_o not 0 during reset");
    end
    model.reset();
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  task automatic test_reset_values();
    check_all();
    check_outputs();
    // Reset values of the specification, independent of the model
    begin
      logic [15:0] addrs[5] = '{16'h0000, 16'h0004, 16'h0014, 16'h0144, 16'h011C};
      logic [31:0] values[5] = '{32'h484E_0100, 32'h4CB8_2810, 32'h00FF_FF00, 32'h0000_4000,
                                 32'h0003_FFFF};
      logic [31:0] value;
      bit          err;
      foreach (addrs[i]) begin
        apb_xfer(1'b0, addrs[i], 0, 0, value, err);
        check32($sformatf("reset value of 0x%04x", addrs[i]), value, values[i]);
        check32($sformatf("PSLVERR of 0x%04x", addrs[i]), 32'(err), 0);
      end
    end
  endtask

  // Random values with random byte lanes on every register
  task automatic test_access_types(int rounds);
    for (int round = 0; round < rounds; round++) begin
      foreach (map_addrs[i]) begin
        // A started command would make later writes fail, so OP stays 0 here
        if (map_addrs[i] == 16'h0214) continue;
        reg_write(map_addrs[i], $urandom, 4'($urandom_range(15, 0)));
        reg_check(map_addrs[i]);
      end
      check_outputs();
    end
    check_all();
  endtask

  task automatic test_pslverr();
    logic [15:0] addr;
    // Holes of the map, misaligned offsets and addresses past the blocks
    for (int a = 0; a < 16'h0400; a += 4) begin
      addr = 16'(a);
      if (!in_map(addr)) begin
        reg_check(addr);
        reg_write(addr, $urandom);
      end
    end
    for (int n = 0; n < 8; n++) begin
      for (int off = 0; off < 16'h100; off += 4) begin
        addr = 16'(16'h1000 + 16'h100 * n + off);
        if (!in_map(addr)) begin
          reg_check(addr);
          reg_write(addr, $urandom);
        end
      end
    end
    repeat (200) begin
      addr = 16'($urandom_range(16'hFFFF, 16'h1800));
      reg_check(addr);
      reg_write(addr, $urandom);
    end
    foreach (map_addrs[i]) begin
      for (int low = 1; low < 4; low++) begin
        reg_check(map_addrs[i] | 16'(low));
        reg_write(map_addrs[i] | 16'(low), $urandom);
      end
    end
    check_all();
    check_outputs();
  endtask

  // Random events, several per cycle and slice, with clears between bursts
  task automatic test_events(int bursts, int per_burst, int density);
    event_t lanes[Cfg.NumSlices][NumErrLanes];
    for (int e = 0; e < 6; e++) reg_write(16'(16'h0300 + 4 * e), $urandom_range(12, 0));
    reg_write(16'h0014, 32'h01FF_FFFF);
    for (int burst = 0; burst < bursts; burst++) begin
      repeat (per_burst) begin
        foreach (lanes[n, e]) begin
          lanes[n][e] = random_event();
          lanes[n][e].valid = ($urandom_range(99, 0) < density);
        end
        drive_events(lanes);
        repeat ($urandom_range(2, 0)) @(negedge clk);
      end
      settle();
      check_all();
      check_outputs();
      // Clear some records, counters and status bits
      for (int n = 0; n < 8; n++) begin
        if ($urandom_range(1, 0)) reg_write(16'(16'h1000 + 16'h100 * n), 32'h1);
        if ($urandom_range(3, 0) == 0) reg_write(16'(16'h1020 + 16'h100 * n + 4 * $urandom_range(5, 0)), 0);
      end
      reg_write(16'h0010, $urandom);
      check_outputs();
    end
  endtask

  // Lost errors of the tag, filter, data and memory sources beside the
  // lanes, with thresholds low enough that one bundle crosses them. The
  // memory slot table loses at most one error a cycle.
  task automatic test_lost(int rounds);
    event_t lanes   [Cfg.NumSlices][NumErrLanes];
    lost_t  lost    [Cfg.NumSlices][  NumErrSrc];
    int     bundles;
    bundles = 0;
    for (int e = 0; e < 6; e++) reg_write(16'(16'h0300 + 4 * e), $urandom_range(40, 0));
    reg_write(16'h0014, 32'h01FF_FFFF);
    for (int round = 0; round < rounds; round++) begin
      repeat ($urandom_range(
          12, 1
      )) begin
        @(negedge clk);
        foreach (lanes[n, e]) begin
          lanes[n][e] = random_event();
          lanes[n][e].valid = ($urandom_range(99, 0) < 20);
          if (e >= NumErrSrc) lanes[n][e].sev = 1;
        end
        foreach (lost[n, src]) begin
          lost[n][src] = '{default: 0};
          if (src <= ErrSrcMem && $urandom_range(99, 0) < 30) begin
            lost[n][src].ce = $urandom_range(
                src == ErrSrcTag ? 48 : (src == ErrSrcMem ? 1 : 32), 0
            );
            if ($urandom_range(1, 0)) begin
              lost[n][src].ue          = $urandom_range(src == ErrSrcMem ? 1 : 16, 1);
              lost[n][src].contained   = (src != ErrSrcSf) && $urandom_range(1, 0);
              lost[n][src].uncontained = (src < ErrSrcDat) && !lost[n][src].contained;
              if (src == ErrSrcMem) begin
                lost[n][src].ce          = 0;
                lost[n][src].contained   = 1;
                lost[n][src].uncontained = 0;
              end
              if (src == ErrSrcTag && lost[n][src].ue > 1 && $urandom_range(1, 0)) begin
                lost[n][src].contained   = 1;
                lost[n][src].uncontained = 1;
              end
            end
            if (lost[n][src].ce + lost[n][src].ue == 0) lost[n][src].ce = 1;
            bundles++;
          end
          err_lost[n][src] = '{
              ce: err_lost_count_t'(lost[n][src].ce),
              ue: err_lost_count_t'(lost[n][src].ue),
              contained: lost[n][src].contained,
              uncontained: lost[n][src].uncontained
          };
        end
        for (int n = 0; n < Cfg.NumSlices; n++) begin
          for (int e = 0; e < NumErrLanes; e++) begin
            err_valid[n][e] = lanes[n][e].valid;
            err_evt[n][e] = '{
                src: err_lane_src(e),
                sev: err_sev_e'(lanes[n][e].sev),
                addr_valid: lanes[n][e].addr_valid,
                addr: addr_t'(lanes[n][e].addr),
                set: err_set_t'(lanes[n][e].set),
                way: llc_way_t'(lanes[n][e].way),
                syndrome: 8'(lanes[n][e].synd)
            };
          end
          model.log_cycle_lost(n, lanes[n], lost[n]);
        end
      end
      @(negedge clk);
      clear_inputs();
      settle();
      check_all();
      check_outputs();
      for (int n = 0; n < 8; n++) begin
        if ($urandom_range(1, 0)) reg_write(16'(16'h1000 + 16'h100 * n), 32'h1);
        if ($urandom_range(3, 0) == 0)
          reg_write(16'(16'h1020 + 16'h100 * n + 4 * $urandom_range(2, 0)), $urandom);
      end
      reg_write(16'h0010, $urandom);
      check_outputs();
    end
    if (bundles < 100) fail($sformatf("only %0d lost bundles driven", bundles));
  endtask

  // CE threshold crossing raises CE[n] once
  task automatic test_threshold();
    event_t evt;
    logic [31:0] status;
    evt = random_event(0);
    reg_write(16'h0014, 32'h0000_00FF);
    for (int e = 0; e < 6; e++) begin
      reg_write(16'(16'h0300 + 4 * e), 16'(3 + e));
    end
    for (int n = 0; n < 8; n++) begin
      int e;
      e = n % 6;
      for (int count = 1; count <= 10; count++) begin
        one_event(n, e, evt);
        settle();
        reg_read(16'h0010, status);
        checks++;
        if (status[n] !== (count >= 3 + e)) fail($sformatf("CE[%0d] after %0d errors", n, count));
        check_outputs();
      end
      reg_write(16'h0010, 32'(1 << n));
      check_outputs();
      // A second crossing after a counter write raises it again
      reg_write(16'(16'h1020 + 16'h100 * n + 4 * e), 0);
      for (int count = 1; count <= 3 + e; count++) one_event(n, e, evt);
      settle();
      reg_check(16'h0010);
      check_outputs();
      reg_write(16'h0010, 32'hFFFF_FFFF);
    end
    // Threshold 0 never raises CE
    reg_write(16'h0300, 0);
    reg_write(16'h1020, 0);
    repeat (20) one_event(0, 0, evt);
    settle();
    reg_check(16'h0010);
    reg_check(16'h1020);
    check_outputs();
  endtask

  task automatic test_saturation();
    event_t ce_evt;
    event_t ue_evt;
    ce_evt = random_event(0);
    ue_evt = random_event(0);
    ue_evt.sev = 1;
    reg_write(16'h0300, 32'h0000_FFFF);
    reg_write(16'h0014, 32'h01FF_FFFF);
    for (int n = 0; n < 8; n++) begin
      for (int e = 0; e < 6; e++) begin
        reg_write(16'(16'h1020 + 16'h100 * n + 4 * e), 32'hFFFC_FFFC);
        repeat (6) begin
          event_t lanes[Cfg.NumSlices][NumErrLanes];
          foreach (lanes[i, j]) lanes[i][j] = '{default: 0};
          lanes[n][e] = $urandom_range(1, 0) ? ce_evt : ue_evt;
          drive_events(lanes);
          lanes[n][e] = (lanes[n][e].sev == 0) ? ue_evt : ce_evt;
          drive_events(lanes);
        end
        settle();
        reg_check(16'(16'h1020 + 16'h100 * n + 4 * e));
      end
    end
    check_all();
    check_outputs();
    // Partial writes of a counter
    reg_write(16'h1020, 32'h1234_5678, 4'b0101);
    reg_check(16'h1020);
    reg_write(16'h1020, 32'hABCD_EF01, 4'b1010);
    reg_check(16'h1020);
  endtask

  // Several events in one cycle in one slice
  task automatic test_records();
    event_t lanes[Cfg.NumSlices][NumErrLanes];
    reg_write(16'h0014, 32'h01FF_FFFF);
    repeat (300) begin
      int n;
      n = $urandom_range(7, 0);
      reg_write(16'(16'h1000 + 16'h100 * n), 32'h1);
      foreach (lanes[i, j]) lanes[i][j] = '{default: 0};
      for (int e = 0; e < 6; e++) begin
        lanes[n][e] = random_event();
        lanes[n][e].valid = $urandom_range(1, 0);
      end
      drive_events(lanes);
      if ($urandom_range(1, 0)) begin
        for (int e = 0; e < 6; e++) begin
          lanes[n][e] = random_event();
          lanes[n][e].valid = $urandom_range(3, 0) == 0;
        end
        drive_events(lanes);
      end
      settle();
      for (int r = 0; r < 5; r++) reg_check(16'(16'h1000 + 16'h100 * n + 4 * r));
      for (int e = 0; e < 6; e++) reg_check(16'(16'h1020 + 16'h100 * n + 4 * e));
      reg_check(16'h0010);
      check_outputs();
    end
  endtask

  // ===========================================================================
  // Same-cycle rules
  // ===========================================================================

  // The event is placed at every offset around the write. An event that
  // reaches the registers before the write is taken by the old rule, and one
  // that reaches them in the cycle of the write, or later, by the new rule.
  // The cycle of the write and of the event at the registers are taken from
  // the execute stage and the record stage of the design.
  int exe_cycle;
  int rec_cycle[8];

  int snp_cycle;
  int irq_cycle;

  always @(posedge clk) begin
    if (u_dut.exe_valid_q && u_dut.exe_write_q) exe_cycle <= cycles;
    if (u_dut.snp_set[0]) snp_cycle <= cycles;
    if (u_dut.irq_set != '0) irq_cycle <= cycles;
  end

  for (genvar n = 0; n < 8; n++) begin : g_rec_probe
    always @(posedge clk) begin
      if (u_dut.g_err[n].u_err.ev_any_q) rec_cycle[n] <= cycles;
    end
  end

  int events_before;

  // A negative offset places the event ahead of the write
  task automatic sweep_event_against_write(string kind, int offset, output bit coincident);
    event_t evt;
    event_t one[NumErrLanes];
    logic [31:0] rdata;
    bit err;
    bit event_first;
    int n;
    n   = $urandom_range(7, 0);
    evt = random_event(0);
    if (kind == "irq") evt.sev = 1 + $urandom_range(1, 0);
    fork
      begin
        repeat (offset < 0 ? -offset : 0) @(negedge clk);
        if (kind == "record") apb_xfer(1'b1, 16'(16'h1000 + 16'h100 * n), 32'h1, 4'hF, rdata, err);
        if (kind == "count") apb_xfer(1'b1, 16'(16'h1020 + 16'h100 * n), 32'h0000_0100, 4'hF, rdata, err);
        if (kind == "irq") apb_xfer(1'b1, 16'h0010, 32'h01FF_FFFF, 4'hF, rdata, err);
      end
      begin
        repeat (offset > 0 ? offset : 0) @(negedge clk);
        one_event(n, 0, evt, 0);
      end
    join
    settle();
    if (kind == "irq") begin
      event_first = irq_cycle < exe_cycle;
      coincident  = irq_cycle == exe_cycle;
    end else begin
      event_first = rec_cycle[n] < exe_cycle;
      coincident  = rec_cycle[n] == exe_cycle;
    end
    events_before += event_first;
    foreach (one[e]) one[e] = '{default: 0};
    one[0] = evt;
    // Apply the write and the event to the model in the order the rule gives
    if (event_first) begin
      model.log_cycle(n, one);
    end
    if (kind == "record") void'(model.write(16'(16'h1000 + 16'h100 * n), 32'h1, 4'hF));
    if (kind == "count") void'(model.write(16'(16'h1020 + 16'h100 * n), 32'h0000_0100, 4'hF));
    if (kind == "irq") void'(model.write(16'h0010, 32'h01FF_FFFF, 4'hF));
    if (!event_first) begin
      model.log_cycle(n, one);
    end
    for (int r = 0; r < 5; r++) reg_check(16'(16'h1000 + 16'h100 * n + 4 * r));
    reg_check(16'(16'h1020 + 16'h100 * n));
    reg_check(16'h0010);
    check_outputs();
  endtask

  // Each rule must have met its event in the write's own cycle at least once,
  // and must have seen events on both sides of the write.
  task automatic test_same_cycle();
    string kinds[3] = '{"record", "count", "irq"};
    reg_write(16'h0014, 32'h01FF_FFFF);
    reg_write(16'h0300, 32'h0000_0101);
    apb_gap_max = 0;
    foreach (kinds[k]) begin
      int hits;
      hits   = 0;
      events_before = 0;
      for (int offset = -10; offset < 6; offset++) begin
        bit coincident;
        // A full record shows whether the clear came first
        if (kinds[k] == "record") begin
          for (int n = 0; n < 8; n++) one_event(n, 1, random_event());
          settle();
        end
        sweep_event_against_write(kinds[k], offset, coincident);
        hits += coincident;
      end
      checks++;
      if (hits == 0) fail($sformatf("%s: no event met the write in its cycle", kinds[k]));
      checks++;
      if (events_before == 0 || events_before == 16) fail($sformatf("%s: events on one side only", kinds[k]));
    end
    apb_gap_max = 2;
  endtask

  // Protocol errors on all three protocol lanes of one slice in every cycle, the most that a
  // slice can report, with other sources beside them. After each stream the counters and
  // the record are read 24 cycles after the last event, so that with the slice's own
  // register stage every event is checked within 32 cycles of its detection. Each stream
  // starts on a cleared record, which must hold the details of its own first event.
  task automatic test_prot_lanes(int rounds);
    event_t lanes[Cfg.NumSlices][NumErrLanes];
    reg_write(16'h0014, 32'h01FF_FFFF);
    for (int round = 0; round < rounds; round++) begin
      int n;
      int length;
      n      = $urandom_range(7, 0);
      length = $urandom_range(80, 8);
      reg_write(16'(16'h1000 + 16'h100 * n), 32'h1);
      if ($urandom_range(1, 0)) reg_write(16'(16'h1020 + 16'h100 * n + 4 * 5), 32'h0000_0000);
      repeat (length) begin
        foreach (lanes[i, j]) lanes[i][j] = '{default: 0};
        for (int e = 0; e < NumErrLanes; e++) begin
          lanes[n][e] = random_event(1);
          lanes[n][e].valid = (e >= NumErrSrc - 1) || ($urandom_range(7, 0) == 0);
          if (e >= NumErrSrc - 1) lanes[n][e].sev = 1;
        end
        apply_events(lanes);
      end
      @(negedge clk);
      for (int i = 0; i < Cfg.NumSlices; i++) err_valid[i] = '0;
      repeat (23) @(negedge clk);
      reg_check(16'(16'h1020 + 16'h100 * n + 4 * 5));
      for (int r = 0; r < 5; r++) reg_check(16'(16'h1000 + 16'h100 * n + 4 * r));
      reg_check(16'h0010);
    end
    settle();
    check_all();
    check_outputs();
  endtask

  // SNP_DISABLE set by the slices and by writing 1, and cleared only by reset
  task automatic test_snp_disable();
    logic [31:0] rdata;
    bit err;
    int hits;
    repeat (40) begin
      int n;
      int cores;
      n = $urandom_range(7, 0);
      cores = $urandom_range(16'hFFFF, 0);
      @(negedge clk);
      slice_sts[n].snp_disable_set = core_vec_t'(cores);
      model.snp_disable |= cores;
      @(negedge clk);
      slice_sts[n].snp_disable_set = '0;
      settle();
      reg_check(16'h0020);
      check_outputs();
      reg_write(16'h0020, $urandom, 4'($urandom_range(15, 0)));
      reg_check(16'h0020);
      check_outputs();
      reg_write(16'h0020, 32'h0000_0000);
      reg_check(16'h0020);
    end

    // A write of 1 disables a core, and writes of 0 or 1 never enable one
    do_reset();
    reg_write(16'h0020, 32'h0000_0024);
    reg_check(16'h0020);
    check_outputs();
    reg_write(16'h0020, 32'h0000_0000);
    reg_write(16'h0020, 32'hFFFF_0000);
    reg_check(16'h0020);
    check_outputs();
    reg_read(16'h0020, rdata);
    check32("SNP_DISABLE after writes of 0", rdata, 32'h0000_0024);
    do_reset();
    reg_read(16'h0020, rdata);
    check32("SNP_DISABLE after reset", rdata, 32'h0000_0000);
    check_outputs();

    // A set pulse at every offset around a write of 0 leaves the bit set
    hits = 0;
    apb_gap_max = 0;
    for (int offset = 0; offset < 10; offset++) begin
      do_reset();
      fork
        apb_xfer(1'b1, 16'h0020, 32'h0000_0000, 4'hF, rdata, err);
        begin
          repeat (offset) @(negedge clk);
          slice_sts[0].snp_disable_set = 16'h0001;
          @(negedge clk);
          slice_sts[0].snp_disable_set = '0;
        end
      join
      settle();
      apb_xfer(1'b0, 16'h0020, 0, 0, rdata, err);
      check32($sformatf("SNP_DISABLE after a set at offset %0d", offset), rdata, 32'h0000_0001);
      hits += (snp_cycle == exe_cycle);
      model.snp_disable = rdata;
      check_outputs();
    end
    apb_gap_max = 2;
    checks++;
    if (hits == 0) fail("SNP_DISABLE: no set met the write in its cycle");
  endtask

  task automatic test_mnt();
    logic [31:0] rdata;
    // Reserved codes and OP 0
    for (int op = 8; op < 16; op++) reg_write(16'h0214, 32'(op));
    reg_write(16'h0214, 32'h0);
    reg_write(16'h0214, 32'h5, 4'b1110);
    reg_check(16'h0218);
    check32("starts with no command", 32'(mnt_pulses), 0);
    repeat (30) begin
      int op;
      op = $urandom_range(7, 1);
      reg_write(16'h0200, $urandom);
      reg_write(16'h0204, $urandom);
      reg_write(16'h0208, $urandom);
      reg_write(16'h020C, $urandom);
      reg_write(16'h0210, $urandom);
      reg_write(16'h0214, 32'(op) | ($urandom & 32'hFFFF_FFF0));
      settle();
      reg_check(16'h0218);
      reg_check(16'h0214);
      // Busy: every nonzero OP fails, and the range can be rewritten
      for (int other = 0; other < 16; other++) reg_write(16'h0214, 32'(other));
      reg_write(16'h0200, $urandom);
      reg_write(16'h020C, $urandom);
      // Slices finish in a random order
      begin
        int order[$] = '{0, 1, 2, 3, 4, 5, 6, 7};
        order.shuffle();
        foreach (order[i]) begin
          slice_done(order[i]);
          repeat ($urandom_range(20, 0)) @(negedge clk);
          if (i == 3) begin
            settle();
            reg_check(16'h0218);
          end
        end
      end
      settle();
      reg_check(16'h0218);
      reg_check(16'h0010);
      check_outputs();
      reg_write(16'h0014, $urandom);
      reg_write(16'h0010, 32'h0100_0000);
      check_outputs();
    end
    check32("one start pulse per command", 32'(mnt_pulses), 32'(model.starts));
    // INIT_DONE needs every slice
    for (int n = 0; n < 8; n++) begin
      slice_sts[n].init_done = 1'b1;
      settle();
      model.init_done = (n == 7);
      reg_check(16'h0218);
    end
  endtask

  task automatic test_random(int ops);
    event_t lanes[Cfg.NumSlices][NumErrLanes];
    repeat (ops) begin
      case ($urandom_range(5, 0))
        0, 1: reg_write(map_addrs[$urandom_range(map_addrs.size() - 1, 0)] & 16'hFFF0 | 16'($urandom_range(3, 0) * 4), $urandom, 4'($urandom));
        2: reg_check(map_addrs[$urandom_range(map_addrs.size() - 1, 0)]);
        3: begin
          foreach (lanes[n, e]) begin
            lanes[n][e] = random_event();
            lanes[n][e].valid = $urandom_range(9, 0) == 0;
          end
          drive_events(lanes);
          settle();
        end
        4: begin
          // A slice answers a command once, so only a slice still running it finishes
          if (model.mnt_busy) begin
            int n;
            n = $urandom_range(7, 0);
            if (!model.mnt_finished[n]) slice_done(n);
          end
          settle();
        end
        default: begin
          settle();
          check_outputs();
        end
      endcase
      if (model.mnt_busy) settle();
    end
    settle();
    check_all();
    check_outputs();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    bit [31:0] hn_cfg;
    if (!$value$plusargs("test=%s", test)) test = "all";
    hn_cfg = {
      4'($clog2(Cfg.LlcWays)),
      4'($clog2(Cfg.SfSets)),
      4'($clog2(Cfg.LlcSets)),
      4'(Cfg.NumParts),
      4'(Cfg.NumIo),
      4'(Cfg.NumSlices),
      8'(Cfg.NumCores)
    };
    model = new(hn_cfg);
    build_map();
    do_reset();
    case (test)
      "reset_values": test_reset_values();
      "access_types": test_access_types(20);
      "pslverr":      test_pslverr();
      "events":       test_events(40, 20, 15);
      "threshold":    test_threshold();
      "saturation":   test_saturation();
      "records":      test_records();
      "same_cycle":   test_same_cycle();
      "snp_disable":  test_snp_disable();
      "mnt":          test_mnt();
      "random":       test_random(3000);
      "prot_lanes":   test_prot_lanes(60);
      "lost":         test_lost(80);
      "reset_mid": begin
        test_events(2, 10, 30);
        reg_write(16'h0214, 32'h7);
        do_reset();
        test_reset_values();
      end
      default: fail($sformatf("unknown test %s", test));
    endcase
    if (checks < 50) fail($sformatf("only %0d checks", checks));
    if (errors == 0) $display("TEST PASSED %s: %0d checks", test, checks);
    $finish;
  end

endmodule
