// =============================================================================
// tb_egress.sv : Slice link egress unit testbench
// =============================================================================

module tb_egress;
  import crw_pkg::*;

  localparam int NumNodes = NodeIoBase + MaxIo;
  localparam int RspDepth = 4;
  localparam int DatDepth = 8;
  localparam int Messages = 3000;
  localparam int DrainLimit = 5000;

  // ===========================================================================
  // Clock, reset and knobs
  // ===========================================================================

  logic  clk = 1'b0;
  logic  rst_n = 1'b0;
  string test = "drop_disabled";
  int    credit_pct = 90;
  int    gap_pct = 10;
  int    errors = 0;
  int    checks = 0;
  int    cycle = 0;

  always #5 clk = ~clk;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s (cycle %0d): %s", test, cycle, message);
  endtask

  function automatic bit chance(int pct);
    return $urandom_range(99) < pct;
  endfunction

  // ===========================================================================
  // Design under test
  // ===========================================================================

  core_vec_t disabled = '0;
  logic      trk_valid = 1'b0;
  rsp_flit_t trk_rsp = '0;
  logic      trk_ready;
  logic      egr_have = 1'b0;
  dat_flit_t egr_beat = '0;
  logic      egr_valid;
  logic      egr_ready;
  logic      rsp_credit = 1'b0;
  logic      dat_credit = 1'b0;
  logic      rsp_valid;
  rsp_flit_t rsp;
  logic      dat_valid;
  dat_flit_t dat;
  logic      rsv_ok;

  // The data egress offers a beat only while it is taken
  assign egr_valid = egr_have && egr_ready;

  crw_slice_egress #(
      .rsp_t(rsp_flit_t),
      .dat_t(dat_flit_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .disabled_i   (disabled),
      .pipe_rsv_i   (1'b0),
      .pipe_cancel_i(1'b0),
      .pipe_rsv_ok_o(rsv_ok),
      .pipe_valid_i (1'b0),
      .pipe_rsp_i   ('0),
      .trk_valid_i  (trk_valid),
      .trk_rsp_i    (trk_rsp),
      .trk_ready_o  (trk_ready),
      .egr_valid_i  (egr_valid),
      .egr_beat_i   (egr_beat),
      .egr_ready_o  (egr_ready),
      .rsp_credit_i (rsp_credit),
      .dat_credit_i (dat_credit),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .dat_valid_o  (dat_valid),
      .dat_o        (dat)
  );

  function automatic logic to_disabled(node_id_t tgt);
    return (tgt < node_id_t'(MaxCores)) && disabled[tgt[CoreIdxWidth-1:0]];
  endfunction

  // ===========================================================================
  // Stimulus
  // ===========================================================================

  rsp_flit_t rsp_sent     [$];
  dat_flit_t dat_sent     [$];
  int        rsp_made = 0;
  int        dat_made = 0;
  dat_flit_t dat_head;

  function automatic node_id_t random_tgt();
    return node_id_t'($urandom_range(NumNodes - 1));
  endfunction

  // Responses, and CompData lines of one or two beats, to random nodes
  bit pushed = 1'b0;

  always @(posedge clk) begin
    if (rst_n && trk_valid && trk_ready) begin
      rsp_sent.push_back(trk_rsp);
      rsp_made++;
      pushed = 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && (pushed || !trk_valid)) begin
      pushed = 1'b0;
      trk_valid <= 1'b0;
      if (rsp_made < Messages && !chance(gap_pct)) begin
        rsp_flit_t flit;
        flit      = '0;
        flit.op   = chance(50) ? RspDbid : RspComp;
        flit.tgt  = random_tgt();
        flit.txn  = txn_id_t'(rsp_made);
        flit.dbid = dbid_t'($urandom);
        trk_valid <= 1'b1;
        trk_rsp   <= flit;
      end
    end
  end

  bit taken = 1'b0;
  bit second = 1'b0;

  always @(posedge clk) begin
    if (rst_n && egr_valid) begin
      dat_sent.push_back(egr_beat);
      taken  = 1'b1;
      second = !egr_beat.last;
    end
  end

  // A beat is held until it is taken, and the second beat of a line follows
  // the first, after a gap or not
  always @(negedge clk) begin
    if (rst_n && (taken || !egr_have)) begin
      taken = 1'b0;
      egr_have <= 1'b0;
      if (second && !chance(gap_pct)) begin
        egr_beat      <= dat_head;
        egr_beat.beat <= 1'b1;
        egr_beat.last <= 1'b1;
        egr_beat.data <= beat_t'({$urandom, $urandom});
        egr_have      <= 1'b1;
        second = 1'b0;
      end else if (!second && dat_made < Messages && !chance(gap_pct)) begin
        dat_head      = '0;
        dat_head.op   = DatCompData;
        dat_head.tgt  = random_tgt();
        dat_head.txn  = txn_id_t'(dat_made);
        dat_head.last = chance(30);
        dat_head.data = beat_t'({$urandom, $urandom});
        egr_beat <= dat_head;
        egr_have <= 1'b1;
        dat_made++;
      end
    end
  end

  // Cores are disabled one by one and never enabled again
  always @(negedge clk) begin
    if (rst_n && cycle % 400 == 399) disabled[$urandom_range(MaxCores-1)] <= 1'b1;
  end

  // ===========================================================================
  // Link receiver: credits and checks
  // ===========================================================================

  int rsp_owed = RspDepth;
  int dat_owed = DatDepth;
  int rsp_held = 0;
  int dat_held = 0;
  int rsp_seen = 0;
  int dat_seen = 0;
  int rsp_dropped = 0;
  int dat_dropped = 0;
  bit dat_open = 1'b0;

  always @(negedge clk) begin
    rsp_credit <= 1'b0;
    dat_credit <= 1'b0;
    if (rst_n) begin
      if (rsp_owed > 0 && chance(credit_pct)) begin
        rsp_credit <= 1'b1;
        rsp_owed--;
        rsp_held++;
      end
      if (dat_owed > 0 && chance(credit_pct)) begin
        dat_credit <= 1'b1;
        dat_owed--;
        dat_held++;
      end
    end
  end

  // Every message to a node that is not disabled arrives in order. One that
  // is not delivered must have been addressed to a disabled core.
  always @(posedge clk) begin
    cycle++;
    if (rst_n && rsp_valid) begin
      checks++;
      if (rsp_held == 0) fail("RSP sent without a credit");
      rsp_held--;
      rsp_owed++;
      if (to_disabled(rsp.tgt))
        fail($sformatf("%s sent to disabled core %0d", rsp.op.name(), rsp.tgt));
      while (rsp_sent.size() != 0 && rsp_sent[0] != rsp && to_disabled(
          rsp_sent[0].tgt
      )) begin
        void'(rsp_sent.pop_front());
        rsp_dropped++;
      end
      if (rsp_sent.size() == 0 || rsp_sent[0] != rsp)
        fail($sformatf("RSP to node %0d txn %0d out of order or never offered", rsp.tgt, rsp.txn));
      else void'(rsp_sent.pop_front());
      rsp_seen++;
    end
    if (rst_n && dat_valid) begin
      checks++;
      if (dat_held == 0) fail("DAT beat sent without a credit");
      dat_held--;
      dat_owed++;
      if (to_disabled(dat.tgt) && !dat_open)
        fail($sformatf("CompData beat %0d started to disabled core %0d", dat.beat, dat.tgt));
      if (dat_open && !dat.beat) fail("a CompData started before the last one ended");
      while (dat_sent.size() != 0 && dat_sent[0] != dat && to_disabled(
          dat_sent[0].tgt
      ) && !dat_open) begin
        void'(dat_sent.pop_front());
        dat_dropped++;
      end
      if (dat_sent.size() == 0 || dat_sent[0] != dat)
        fail($sformatf(
             "CompData beat to node %0d txn %0d out of order or never offered", dat.tgt, dat.txn));
      else void'(dat_sent.pop_front());
      dat_open = !dat.last;
      dat_seen++;
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    void'($value$plusargs("test=%s", test));
    void'($value$plusargs("credit_pct=%d", credit_pct));
    void'($value$plusargs("gap_pct=%d", gap_pct));
    if (test != "drop_disabled") fail($sformatf("unknown test %s", test));
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (rsp_made >= Messages && dat_made >= Messages);
    for (
        int guard = 0; guard < DrainLimit && (u_dut.rspq_count != 0 || egr_have || second); guard++
    )
    @(negedge clk);
    repeat (50) @(negedge clk);

    // what is left was addressed to disabled cores
    foreach (rsp_sent[k]) begin
      checks++;
      if (!to_disabled(rsp_sent[k].tgt))
        fail($sformatf("RSP to node %0d never sent", rsp_sent[k].tgt));
      rsp_dropped++;
    end
    foreach (dat_sent[k]) begin
      checks++;
      if (!to_disabled(dat_sent[k].tgt))
        fail($sformatf("CompData beat to node %0d never sent", dat_sent[k].tgt));
      dat_dropped++;
    end
    if (rsp_dropped < 100 || dat_dropped < 100)
      fail($sformatf("only %0d responses and %0d beats were dropped", rsp_dropped, dat_dropped));
    if (disabled == '1 || disabled == '0) fail("the disabled cores did not change the mix");
    $display("%s: %0d RSP sent, %0d dropped, %0d DAT beats sent, %0d dropped, disabled %h", test,
             rsp_seen, rsp_dropped, dat_seen, dat_dropped, disabled);
    if (errors == 0 && checks > 1000) $display("TEST PASSED %s after %0d cycles", test, cycle);
    else if (errors == 0) fail($sformatf("only %0d checks", checks));
    $finish;
  end

endmodule
