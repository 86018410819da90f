// =============================================================================
// tb_mnt.sv : crw_mnt command walks and scrubber against a tracker model
// =============================================================================

module tb_mnt;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgSmall;
  localparam int unsigned SfSetW = $clog2(Cfg.SfSets);
  localparam int unsigned MaxHeld = 3;

  logic                          clk;
  logic                          rst_n;
  logic     [SliceIdWidth-1:0]   slice_id;
  ras_ctl_t                      ctl;
  logic                          init_valid;
  logic                          init_tag_valid;
  sf_set_t                       init_set;
  logic                          init_done;
  logic                          req_valid;
  mnt_req_t                      req;
  logic                          req_ready;
  logic                          live;
  logic                          busy;
  logic                          done;

  crw_mnt #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .slice_id_i      (slice_id),
      .ras_ctl_i       (ctl),
      .init_valid_o    (init_valid),
      .init_tag_valid_o(init_tag_valid),
      .init_set_o      (init_set),
      .init_done_o     (init_done),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_ready_i     (req_ready),
      .live_i          (live),
      .busy_o          (busy),
      .done_o          (done)
  );

  initial clk = 1'b0;
  always #5 clk = !clk;

  // ===========================================================================
  // Tracker model
  // ===========================================================================

  // Granted trackers are held a random time; command kinds count as live
  int unsigned   ready_pct;
  int unsigned   hold_max;
  int unsigned   held_left [MaxHeld];
  mnt_pass_e     held_kind [MaxHeld];
  mnt_req_t      granted   [$];
  longint        grant_cycle [$];
  longint        cycle;
  int unsigned   errors;
  int unsigned   dones;
  string         test;

  function automatic int free_slot();
    for (int slot = 0; slot < MaxHeld; slot++) begin
      if (held_left[slot] == 0) return slot;
    end
    return -1;
  endfunction

  always_comb begin
    live = 1'b0;
    for (int slot = 0; slot < MaxHeld; slot++) begin
      live |= (held_left[slot] != 0) && (held_kind[slot] != MntPassScrub);
    end
  end

  always @(negedge clk) begin
    req_ready = rst_n && (free_slot() >= 0) && ($urandom_range(99) < ready_pct);
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    for (int slot = 0; slot < MaxHeld; slot++) begin
      if (held_left[slot] != 0) held_left[slot] <= held_left[slot] - 1;
    end
    if (rst_n && req_valid && req_ready) begin
      int slot;
      slot = free_slot();
      held_left[slot] <= 1 + $urandom_range(hold_max);
      held_kind[slot] <= req.kind;
      granted.push_back(req);
      grant_cycle.push_back(cycle);
      if (req.kind == MntPassLlcWalk) begin
        for (int other = 0; other < MaxHeld; other++) begin
          if (held_left[other] != 0 && held_kind[other] == MntPassSfWalk) begin
            fail("LLC walk granted while a filter walk tracker is live");
          end
        end
      end
    end
    if (rst_n && done) begin
      dones <= dones + 1;
      if (live) fail("done while a command tracker is live");
      if (req_valid) fail("done with a request pending");
    end
  end

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED %s: cycle %0d: %s", test, cycle, message);
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  task automatic reset_dut();
    rst_n = 1'b0;
    ctl = '0;
    for (int slot = 0; slot < MaxHeld; slot++) begin
      held_left[slot] = 0;
      held_kind[slot] = MntPassNone;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    while (!init_done) @(posedge clk);
  endtask

  task automatic start(mnt_op_e op);
    @(posedge clk);
    ctl.mnt_start <= 1'b1;
    ctl.mnt_op    <= op;
    @(posedge clk);
    ctl.mnt_start <= 1'b0;
  endtask

  task automatic wait_done(int unsigned limit);
    int unsigned waited;
    waited = 0;
    while (dones == 0 && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    if (dones == 0) fail("command never completed");
    repeat (4) @(posedge clk);
    if (dones > 1) fail($sformatf("%0d done pulses for one command", dones));
    if (busy) fail("busy after done");
  endtask

  function automatic mnt_pass_e kind_of(mnt_op_e op);
    unique case (op)
      MntCleanRange:     return MntPassClean;
      MntInvRange:       return MntPassInv;
      MntCleanInvRange:  return MntPassCleanInv;
      MntCleanSetWay:    return MntPassWayClean;
      MntInvSetWay:      return MntPassWayInv;
      MntCleanInvSetWay: return MntPassWayCleanInv;
      default:           return MntPassNone;
    endcase
  endfunction

  // Every line of the range that hashes to the slice, exactly once
  task automatic range_test(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      line_addr_t first;
      line_addr_t last;
      mnt_op_e op;
      bit expected[line_addr_t];
      first = {$urandom(), $urandom()};
      last = first + line_addr_t'($urandom_range(300)) - line_addr_t'(round % 7 == 0 ? 400 : 0);
      op = mnt_op_e'(1 + $urandom_range(2));
      slice_id = SliceIdWidth'($urandom_range(7));
      ctl.mnt_first = first;
      ctl.mnt_last = last;
      granted.delete();
      dones = 0;
      if (last >= first) begin
        for (line_addr_t line = first; line <= last; line++) begin
          if (slice_hash({line, 6'b0}) == slice_id) expected[line] = 1;
        end
      end
      start(op);
      wait_done(20000);
      foreach (granted[index]) begin
        line_addr_t line;
        line = granted[index].addr[AddrWidth-1:LineOffWidth];
        if (granted[index].kind != kind_of(op)) fail("wrong pass kind for a range line");
        if (!expected.exists(line)) begin
          fail($sformatf("line %h outside the range or the slice, or repeated", line));
        end else begin
          expected.delete(line);
        end
      end
      if (expected.size() != 0) fail($sformatf("%0d lines of the range never requested",
                                               expected.size()));
    end
  endtask

  // One request in the named slice, none in the others
  task automatic setway_test(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      mnt_op_e op;
      op = mnt_op_e'(4 + $urandom_range(2));
      slice_id = SliceIdWidth'($urandom_range(7));
      ctl.mnt_slice = (round % 2 == 0) ? slice_id : SliceIdWidth'(slice_id + 1);
      ctl.mnt_set = llc_set_t'($urandom_range(Cfg.LlcSets - 1));
      ctl.mnt_way = llc_way_t'($urandom_range(Cfg.LlcWays - 1));
      granted.delete();
      dones = 0;
      start(op);
      wait_done(1000);
      if (ctl.mnt_slice != slice_id) begin
        if (granted.size() != 0) fail("set/way request in a slice that the command does not name");
      end else if (granted.size() != 1) begin
        fail($sformatf("%0d set/way requests, expected 1", granted.size()));
      end else if (granted[0].kind != kind_of(op) || granted[0].way != ctl.mnt_way ||
                   granted[0].addr[LineOffWidth+:SfSetW] != SfSetW'(ctl.mnt_set)) begin
        fail("set/way request with the wrong kind, set or way");
      end
    end
  endtask

  // Every filter set, then every LLC set, each once and in order
  task automatic flush_test(int unsigned rounds);
    for (int round = 0; round < rounds; round++) begin
      granted.delete();
      dones = 0;
      slice_id = SliceIdWidth'($urandom_range(7));
      start(MntFlush);
      wait_done(20000);
      if (granted.size() != Cfg.SfSets + Cfg.LlcSets) begin
        fail($sformatf("%0d flush requests, expected %0d", granted.size(),
                       Cfg.SfSets + Cfg.LlcSets));
      end else begin
        foreach (granted[index]) begin
          mnt_pass_e kind;
          int unsigned set;
          kind = (index < Cfg.SfSets) ? MntPassSfWalk : MntPassLlcWalk;
          set  = (index < Cfg.SfSets) ? index : index - Cfg.SfSets;
          if (granted[index].kind != kind || granted[index].addr[LineOffWidth+:SfSetW] != set)
            fail($sformatf("flush request %0d is not the walk of set %0d", index, set));
        end
      end
    end
  endtask

  // One pass each interval while enabled, k stepping sets then ways
  task automatic scrub_test(int unsigned interval, int unsigned passes);
    ready_pct = 100;
    granted.delete();
    grant_cycle.delete();
    ctl.scrub_interval = ScrubIntervalWidth'(interval);
    @(posedge clk);
    ctl.scrub_enable <= 1'b1;
    repeat (interval * passes + interval / 2) @(posedge clk);
    ctl.scrub_enable <= 1'b0;
    repeat (interval + 4) @(posedge clk);
    if (granted.size() != passes) fail($sformatf("%0d scrub passes in %0d intervals",
                                                  granted.size(), passes));
    foreach (granted[index]) begin
      int unsigned k;
      k = index % (Cfg.SfSets * Cfg.LlcWays);
      if (granted[index].kind != MntPassScrub ||
          granted[index].addr[LineOffWidth+:SfSetW] != SfSetW'(k % Cfg.SfSets) ||
          granted[index].way != llc_way_t'(k / Cfg.SfSets))
        fail($sformatf("scrub pass %0d reads the wrong set or way", index));
      if (index > 0 && grant_cycle[index] - grant_cycle[index-1] != interval)
        fail($sformatf("scrub passes %0d cycles apart, interval %0d",
                       grant_cycle[index] - grant_cycle[index-1], interval));
    end
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int unsigned rounds;
    if (!$value$plusargs("test=%s", test)) test = "";
    if (!$value$plusargs("rounds=%d", rounds)) rounds = 20;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 50;
    if (!$value$plusargs("hold_max=%d", hold_max)) hold_max = 20;
    errors = 0;
    cycle = 0;
    dones = 0;
    slice_id = '0;
    reset_dut();
    unique case (test)
      "range":  range_test(rounds);
      "setway": setway_test(rounds);
      "flush":  flush_test(rounds);
      "scrub":  scrub_test(16 + $urandom_range(40), 3 * Cfg.SfSets * Cfg.LlcWays / 2);
      default:  fail($sformatf("unknown test '%s'", test));
    endcase
    if (errors == 0) $display("TEST PASSED %s", test);
    else $display("TEST FAILED %s: %0d errors", test, errors);
    $finish;
  end

  // Cycle watchdog
  localparam longint MaxCycles = 2_000_000;

  always @(posedge clk) begin
    if (cycle >= MaxCycles) begin
      $display("TEST FAILED: watchdog after %0d cycles", cycle);
      $fatal(1, "watchdog");
    end
  end

endmodule
