// =============================================================================
// tb_ingress.sv : Slice link ingress unit testbench
// =============================================================================

module tb_ingress;
  import crw_pkg::*;

  localparam cfg_t Cfg = CrwCfgFull;
  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;

  localparam logic [7:0] CodeOpcode = 8'd1;
  localparam logic [7:0] CodeMisaligned = 8'd2;
  localparam logic [7:0] CodeDisabled = 8'd4;
  localparam int Never = -1;

  // ===========================================================================
  // Clock, reset and checks
  // ===========================================================================

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  string  test = "req_refused";
  int     errors = 0;
  int     checks = 0;
  longint now = 0;

  always #5 clk = ~clk;

  always @(posedge clk) now++;

  task automatic fail(string message);
    errors++;
    $display("TEST FAILED %s (cycle %0d): %s", test, now, message);
  endtask

  task automatic expect_bit(logic seen, logic want, string what);
    checks++;
    if (seen !== want) fail($sformatf("%s: %0b, expected %0b", what, seen, want));
  endtask

  // ===========================================================================
  // Design under test
  // ===========================================================================

  core_vec_t       disabled = '0;
  slice_in_t       link = '0;
  dbid_vec_t       wdata_wait = '0;
  logic            snp_dat_accept = 1'b0;

  logic            req_valid;
  req_flit_t       req;
  logic            ack_valid;
  node_id_t        ack_src;
  txn_id_t         ack_txn;
  dbid_t           ack_dbid;
  logic            snp_rsp_valid;
  logic            snp_dat_valid;
  logic      [2:0] prot_valid;
  logic      [7:0] prot_code             [3];
  logic            ibuf_wr_valid;
  dbid_t           ibuf_wr_idx;
  logic            ibuf_wr_beat;
  beat_t           ibuf_wr_data;
  beat_be_t        ibuf_wr_be;
  logic            ibuf_wr_poison;
  logic            wdata_valid;
  dbid_t           wdata_trk;
  logic            wdata_cancel;
  logic            wdata_unexp;
  logic            req_credit;
  logic            rsp_credit;
  logic            dat_credit;

  crw_slice_ingress #(
      .Cfg(Cfg)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .init_done_i     (1'b1),
      .disabled_i      (disabled),
      .link_i          (link),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .ack_valid_o     (ack_valid),
      .ack_src_o       (ack_src),
      .ack_txn_o       (ack_txn),
      .ack_dbid_o      (ack_dbid),
      .snp_rsp_valid_o (snp_rsp_valid),
      .snp_dat_valid_o (snp_dat_valid),
      .snp_dat_accept_i(snp_dat_accept),
      .prot_valid_o    (prot_valid),
      .prot_code_o     (prot_code),
      .ibuf_wr_valid_o (ibuf_wr_valid),
      .ibuf_wr_idx_o   (ibuf_wr_idx),
      .ibuf_wr_beat_o  (ibuf_wr_beat),
      .ibuf_wr_data_o  (ibuf_wr_data),
      .ibuf_wr_be_o    (ibuf_wr_be),
      .ibuf_wr_poison_o(ibuf_wr_poison),
      .wdata_valid_o   (wdata_valid),
      .wdata_trk_o     (wdata_trk),
      .wdata_cancel_o  (wdata_cancel),
      .wdata_wait_i    (wdata_wait),
      .wdata_unexp_o   (wdata_unexp),
      .req_credit_o    (req_credit),
      .rsp_credit_o    (rsp_credit),
      .dat_credit_o    (dat_credit)
  );

  // ===========================================================================
  // Requests
  // ===========================================================================

  // One request for one cycle. A refused request must reach the tracker with
  // an undefined opcode, so that it takes the error Comp of one.
  task automatic check_req(logic [3:0] op, int src, int code, bit refused, string what);
    req_flit_t flit;
    flit         = '0;
    flit.op      = req_op_e'(op);
    flit.src     = node_id_t'(src);
    flit.txn     = txn_id_t'(src + 7);
    flit.addr    = 48'h1234_5678_9ac0;
    flit.atom_op = AtomAdd;
    flit.atom_dw = 1'b1;
    if (code == CodeMisaligned) flit.addr[2:0] = 3'd4;
    if (what == "unknown atom_op") flit.atom_op = atom_op_e'(4'd12);
    @(negedge clk);
    link.req_valid = 1'b1;
    link.req       = flit;
    #1;
    expect_bit(prot_valid[0], code != Never, {what, ", logged"});
    checks++;
    if (code != Never && prot_code[0] != 8'(code))
      fail($sformatf("%s: code %0d, expected %0d", what, prot_code[0], code));
    expect_bit(req_valid, !disabled[src%MaxCores] || src >= MaxCores, {what, ", to the tracker"});
    checks++;
    if (refused && int'(req.op) <= int'(ReqWriteUniquePtl))
      fail($sformatf("%s: passed on as opcode %0d, which is served", what, req.op));
    if (!refused && req.op != flit.op)
      fail($sformatf("%s: passed on as opcode %0d, sent %0d", what, req.op, flit.op));
    if (req.src != flit.src || req.txn != flit.txn || req.addr != flit.addr)
      fail($sformatf("%s: IDs or address changed on the way to the tracker", what));
    @(negedge clk);
    link.req_valid = 1'b0;
    link.req       = '0;
  endtask

  localparam int Core = 3;
  localparam int Bridge = NodeIoBase;
  localparam int Gone = 4;

  // Undefined opcodes from a core, a bridge and a disabled core, and bad atomics
  task automatic req_undefined();
    for (int op = 9; op < 16; op++) begin
      check_req(4'(op), Core, CodeOpcode, 1'b1, $sformatf("core, undefined opcode %0d", op));
      check_req(4'(op), Bridge, CodeOpcode, 1'b1, $sformatf("bridge, undefined opcode %0d", op));
    end
    check_req(ReqAtomic, Core, CodeMisaligned, 1'b0, "misaligned");
    check_req(ReqAtomic, Core, CodeOpcode, 1'b0, "unknown atom_op");

    // a disabled core's requests are dropped and logged under the lowest code
    disabled[Gone] = 1'b1;
    check_req(ReqReadShared, Gone, CodeDisabled, 1'b0, "disabled core, ReadShared");
    check_req(4'd11, Gone, CodeOpcode, 1'b1, "disabled core, undefined opcode 11");
    check_req(ReqAtomic, Gone, CodeMisaligned, 1'b0, "disabled core, misaligned");
    disabled[Gone] = 1'b0;
  endtask

  // Every opcode from the node that sends it, from the other kind of node and
  // from a node that sends no requests
  task automatic req_refused();
    req_op_e core_ops[6] = '{
        ReqReadShared,
        ReqReadUnique,
        ReqCleanUnique,
        ReqWriteBack,
        ReqEvictClean,
        ReqAtomic
    };
    req_op_e io_ops[3] = '{ReqReadOnce, ReqWriteUniqueFull, ReqWriteUniquePtl};

    foreach (core_ops[k]) begin
      check_req(core_ops[k], Core, Never, 1'b0, $sformatf("core, opcode %0d", core_ops[k]));
      check_req(core_ops[k], Bridge + 1, CodeOpcode, 1'b1, $sformatf(
                "bridge, opcode %0d", core_ops[k]));
    end
    foreach (io_ops[k]) begin
      check_req(io_ops[k], Bridge, Never, 1'b0, $sformatf("bridge, opcode %0d", io_ops[k]));
      check_req(io_ops[k], Core, CodeOpcode, 1'b1, $sformatf("core, opcode %0d", io_ops[k]));
      check_req(io_ops[k], 15, CodeOpcode, 1'b1, $sformatf("core 15, opcode %0d", io_ops[k]));
    end
    check_req(ReqReadShared, 20, CodeOpcode, 1'b1, "node 20, ReadShared");

    disabled[Gone] = 1'b1;
    check_req(ReqReadOnce, Gone, CodeOpcode, 1'b1, "disabled core, ReadOnce");
    disabled[Gone] = 1'b0;
  endtask

  // ===========================================================================
  // WriteData
  // ===========================================================================

  int ibuf_writes = 0;
  int unexp_seen = 0;
  int lines_done = 0;
  int last_trk = -1;

  always @(posedge clk) begin
    if (rst_n && ibuf_wr_valid) ibuf_writes++;
    if (rst_n && wdata_unexp) unexp_seen++;
    if (rst_n && wdata_valid) begin
      lines_done++;
      last_trk = int'(wdata_trk);
    end
  end

  // Two beats of one DAT message in consecutive cycles
  task automatic send_dat(dat_op_e op, int src, int dbid, int beats);
    for (int beat = 0; beat < beats; beat++) begin
      @(negedge clk);
      link.dat_valid = 1'b1;
      link.dat       = '0;
      link.dat.op    = op;
      link.dat.src   = node_id_t'(src);
      link.dat.tgt   = slice_node(3'd1);
      link.dat.dbid  = dbid_t'(dbid);
      link.dat.beat  = (beats == 2) && (beat == 1);
      link.dat.last  = beat == beats - 1;
      link.dat.be    = '1;
      link.dat.data  = {8{32'(dbid + beat)}};
    end
    @(negedge clk);
    link.dat_valid = 1'b0;
    link.dat       = '0;
  endtask

  task automatic expect_counts(int writes, int unexp, int lines, string what);
    repeat (2) @(negedge clk);
    checks++;
    if (ibuf_writes != writes || unexp_seen != unexp || lines_done != lines)
      fail($sformatf(
           "%s: %0d buffer writes, %0d unexpected, %0d lines, expected %0d %0d %0d",
           what,
           ibuf_writes,
           unexp_seen,
           lines_done,
           writes,
           unexp,
           lines
           ));
  endtask

  task automatic wdata_unexpected();
    localparam int Waiting = 33;
    localparam int Idle = 34;
    localparam int Gone = 6;

    wdata_wait[Waiting] = 1'b1;

    // the tracker that waits takes both beats and its line
    send_dat(DatWriteData, 2, Waiting, 2);
    expect_counts(2, 0, 1, "WriteData for a waiting tracker");
    checks++;
    if (last_trk != Waiting) fail($sformatf("line completed for tracker %0d", last_trk));

    // a tracker that has sent no DBID, and an index that names no tracker
    send_dat(DatWriteData, 2, Idle, 2);
    expect_counts(2, 1, 1, "two-beat WriteData for a tracker with no DBID");
    send_dat(DatWriteData, 2, Idle, 1);
    expect_counts(2, 2, 1, "one-beat WriteData for a tracker with no DBID");
    send_dat(DatWriteData, 2, 60, 2);
    expect_counts(2, 3, 1, "WriteData for index 60");

    // SnpRespData is taken whatever the WriteData wait
    snp_dat_accept = 1'b1;
    send_dat(DatSnpRespData, 2, Idle, 2);
    snp_dat_accept = 1'b0;
    expect_counts(4, 3, 1, "SnpRespData");

    // a disabled core's WriteData is logged as such
    disabled[Gone] = 1'b1;
    send_dat(DatWriteData, Gone, Waiting, 2);
    disabled[Gone] = 1'b0;
    expect_counts(4, 3, 1, "WriteData of a disabled core");

    // the waiting tracker takes a later line again
    send_dat(DatWriteData, 2, Waiting, 2);
    expect_counts(6, 3, 2, "second WriteData for the waiting tracker");
  endtask

  // ===========================================================================
  // Test sequence
  // ===========================================================================

  initial begin
    void'($value$plusargs("test=%s", test));
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    case (test)
      "req_undefined":    req_undefined();
      "req_refused":      req_refused();
      "wdata_unexpected": wdata_unexpected();
      default:            fail("unknown test");
    endcase
    repeat (4) @(negedge clk);
    if (checks == 0) fail("no check was made");
    if (errors == 0) $display("TEST PASSED %s, %0d checks", test, checks);
    $finish;
  end

endmodule
