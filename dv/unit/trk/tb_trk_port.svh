// =============================================================================
// tb_trk_port.svh : Directed cases of stray CompAck, WriteData wait and locks
// =============================================================================

  // ===========================================================================
  // Directed case: CompAck that names no waiting read
  // ===========================================================================

  int ack_miss_seen = 0;
  int dbid_value[NumSrc];

  always @(posedge clk) begin
    if (rst_n && ack_miss) ack_miss_seen++;
    if (rsp_valid && rsp_ready && (rsp.op == RspDbid) && (int'(rsp.tgt) < NumSrc))
      dbid_value[rsp.tgt] = int'(rsp.dbid);
  end

  task automatic send_ack_dbid(node_id_t src, txn_id_t txn, dbid_t dbid);
    @(negedge clk);
    stage_ack_valid = 1'b1;
    stage_ack_src   = src;
    stage_ack_txn   = txn;
    stage_ack_dbid  = dbid;
    @(negedge clk);
    stage_ack_valid = 1'b0;
    stage_ack_src   = '0;
    stage_ack_txn   = '0;
    stage_ack_dbid  = '0;
  endtask

  // One CompAck that misses every read must raise ack_miss exactly once
  task automatic expect_miss(node_id_t src, txn_id_t txn, dbid_t dbid, string what);
    int seen;
    seen = ack_miss_seen;
    send_ack_dbid(src, txn, dbid);
    repeat (3) @(negedge clk);
    if (ack_miss_seen != seen + 1)
      fail($sformatf("%s (dbid %0d): %0d CompAck misses flagged, expected 1", what, dbid,
                     ack_miss_seen - seen));
  endtask

  // Core 1's read of line A has its pass and waits for its CompAck. CompAcks
  // with an unused index, an empty CompAck-wait entry, a free tracker, and
  // the read's own index with another txn or source must each be flagged and
  // leave the read waiting. The read's own CompAck is not flagged and lets
  // core 2's read of A issue.
  task automatic compack_unmatched();
    localparam node_id_t Core = node_id_t'(1);
    localparam node_id_t Other = node_id_t'(2);
    localparam txn_id_t Txn = txn_id_t'(5);
    line_addr_t line;
    dbid_t      hold;
    dbid_t      empty_entry;
    dbid_t      free_trk;
    bit         found;

    directed_start();
    line = directed_line(7);
    send_read(Core, Txn, line);
    wait_passes(line, 1, 40, found);
    if (!found) fail("the read of line A was never issued");
    repeat (10) @(negedge clk);
    if (ack_miss_seen != 0) fail("a CompAck miss was flagged with no CompAck sent");
    hold = hold_of_line[line];
    if (int'(hold) >= NumTrk) begin
      empty_entry = dbid_t'(NumTrk + ((int'(hold) - NumTrk + 1) % NumAck));
      free_trk    = '0;
    end else begin
      empty_entry = dbid_t'(NumTrk);
      free_trk    = (hold == '0) ? dbid_t'(1) : '0;
    end

    expect_miss(Core, Txn, dbid_t'(63), "index above the CompAck-wait entries");
    expect_miss(Core, Txn, dbid_t'(NumTrk + NumAck), "first index above the entries");
    expect_miss(Core, Txn, empty_entry, "CompAck-wait entry that holds no read");
    expect_miss(Core, Txn, free_trk, "free tracker");
    expect_miss(Core, txn_id_t'(6), hold, "index of the read, another txn");
    expect_miss(node_id_t'(3), Txn, hold, "index of the read, another source");

    // the read still holds its line
    send_read(Other, txn_id_t'(9), line);
    repeat (20) @(negedge clk);
    if (passes_of(line) != 1) fail("a stray CompAck ended the read of line A");

    send_ack(Core, Txn, line);
    wait_passes(line, 2, 60, found);
    if (!found) fail("the read's own CompAck did not end it");
    send_ack(Other, txn_id_t'(9), line);
    repeat (10) @(negedge clk);
    if (ack_miss_seen != 6)
      fail($sformatf("%0d CompAck misses flagged in all, expected 6", ack_miss_seen));
    directed_end();
  endtask

  // ===========================================================================
  // Directed case: WriteData wait of a WriteBack
  // ===========================================================================

  // Core 1's WriteBack waits for its DBID, which the held response output
  // keeps in the tracker, and only the tracker whose DBID is offered there may
  // wait for WriteData. Once the DBID has left, its tracker waits until the
  // WriteData is in, and then passes and frees.
  task automatic wdata_wait_dbid();
    localparam int Src = 1;
    line_addr_t line;
    req_flit_t  flit;
    int         trk;
    bit         found;

    directed_start();
    line = directed_line(5);
    directed_rsp_stall = 1'b1;
    dbid_cycle[Src] = -1;
    script_res.push_back('0);
    flit      = '0;
    flit.op   = ReqWriteBack;
    flit.src  = node_id_t'(Src);
    flit.txn  = txn_id_t'(3);
    flit.addr = addr_t'({line, LineOffWidth'(0)});
    send_flit(flit);
    // the tracker counts its DBID as sent once the DBID is in its response output
    for (int cycle = 0; cycle < 20; cycle++) begin
      @(negedge clk);
      if (wdata_wait != '0 && !(rsp_valid && (rsp.op == RspDbid) &&
                                (wdata_wait == dbid_vec_t'(dbid_onehot(rsp.dbid)))))
        fail($sformatf("WriteData awaited by %h before the WriteBack's DBID was offered",
                       wdata_wait));
    end
    if (live_count != 1) fail($sformatf("%0d trackers live for one WriteBack", live_count));

    directed_rsp_stall = 1'b0;
    for (int cycle = 0; cycle < 20 && dbid_cycle[Src] < 0; cycle++) @(negedge clk);
    if (dbid_cycle[Src] < 0) fail("the WriteBack was never sent DBID");
    trk = dbid_value[Src];
    for (int cycle = 0; cycle < 10; cycle++) begin
      @(negedge clk);
      if (wdata_wait != dbid_vec_t'(dbid_onehot(dbid_t'(trk))))
        fail($sformatf("WriteData awaited by %h after DBID %0d left", wdata_wait, trk));
    end

    @(negedge clk);
    stage_wdata_valid = 1'b1;
    stage_wdata_trk   = dbid_t'(trk);
    @(negedge clk);
    stage_wdata_valid = 1'b0;
    stage_wdata_trk   = '0;
    repeat (2) @(negedge clk);
    if (wdata_wait != '0)
      fail($sformatf("WriteData still awaited by %h after it arrived", wdata_wait));
    wait_passes(line, 1, 40, found);
    if (!found) fail("the WriteBack never made its pass");
    directed_end();
  endtask

  // ===========================================================================
  // Directed case: way lock of a maintenance pass released during its snoop
  // ===========================================================================

  // A CLEAN_INV pass of line A reads its dirty LLC way, which stays locked
  // until the read is done, and snoops the sharers. The read returns clean
  // while the tracker still waits for the snoop answers, so the pipe releases
  // the lock then. The tracker completes on the snoop answer.
  task automatic mnt_unlock_in_snoop();
    localparam int Way = 2;
    line_addr_t line;
    pass_res_t  result;
    int         trk;
    bit         found;

    directed_start();
    line           = directed_line(11);
    result         = '0;
    result.exp_snp = 1'b1;
    result.lock    = 1'b1;
    result.lock_set = llc_set_t'(set_of_line(line));
    result.lock_way = llc_way_t'(Way);
    script_res.push_back(result);
    lk_set <= llc_set_t'(set_of_line(line));

    @(negedge clk);
    mnt_req   = '{kind: MntPassCleanInv, addr: addr_t'({line, LineOffWidth'(0)}), way: '0};
    mnt_valid = 1'b1;
    for (int cycle = 0; cycle < 20 && !mnt_ready; cycle++) @(negedge clk);
    if (!mnt_ready) fail("the maintenance request was never taken");
    @(negedge clk);
    mnt_valid = 1'b0;
    mnt_req   = '0;

    wait_passes(line, 1, 60, found);
    if (!found) fail("the maintenance pass of line A was never issued");
    trk = trk_of(line);
    if (trk < NumTrk - Cfg.TrkVic) fail($sformatf("maintenance pass made by tracker %0d", trk));
    if (!lk_mask[Way]) fail("the maintenance pass holds no lock on its way");

    // the data read returns clean during the snoop
    @(negedge clk);
    stage_unlock_valid = 1'b1;
    stage_unlock_trk   = dbid_t'(trk);
    @(negedge clk);
    stage_unlock_valid = 1'b0;
    stage_unlock_trk   = '0;
    repeat (3) @(negedge clk);
    if (lk_mask[Way]) fail("the way stays locked after its release");
    if (live_count != 1) fail("the maintenance tracker completed before its snoop answers");

    snoop_done(trk, 1'b0, 1'b0, 1'b0);
    repeat (10) @(negedge clk);
    if (passes_of(line) != 1)
      fail($sformatf("%0d passes of line A, expected 1", passes_of(line)));
    directed_end();
  endtask

  // ===========================================================================
  // Directed case: Atomic disabled while it waits for a merge buffer entry
  // ===========================================================================

  // Core 1's Atomic snoops line A and collects dirty data. No merge buffer
  // entry is free, so the Atomic waits in its tracker without sending DBID.
  // Core 1 is disabled there, so the Atomic is not performed, and the
  // collected line is placed unpoisoned with no read pass and no DBID.
  task automatic atomic_mbuf_wait();
    localparam int Src = 1;
    line_addr_t line;
    int         trk;

    directed_start();
    line = directed_line(6);
    dbid_cycle[Src] = -1;
    atomic_snooped(Src, txn_id_t'(8), line, trk);
    directed_mbuf_full = 1'b1;
    snoop_done(trk, 1'b0, 1'b1, 1'b0);
    repeat (10) @(negedge clk);
    if (dbid_cycle[Src] >= 0) fail("core 1's Atomic was sent DBID with no merge buffer entry");
    if (live_count != 1) fail("core 1's Atomic ended before its requester was disabled");
    disabled[Src] <= 1'b1;
    repeat (10) @(negedge clk);
    directed_mbuf_full = 1'b0;
    repeat (100) @(negedge clk);
    if (dbid_cycle[Src] >= 0) fail("core 1 was sent DBID after it was disabled");
    if (passes_in(line, PhRead) != 0)
      fail("core 1's Atomic fetched its old line after its requester was disabled");
    if (passes_in(line, PhPlace) != 1)
      fail($sformatf("core 1's Atomic made %0d placement passes, expected 1",
                     passes_in(line, PhPlace)));
    foreach (answered[p]) begin
      if (answered[p].line == line && answered[p].phase == PhPlace &&
          (answered[p].poison || !answered[p].wdata))
        fail($sformatf("core 1's placement pass has poison %0d and line %0d, expected 0 and 1",
                       answered[p].poison, answered[p].wdata));
    end
    if (live_count != 0) fail($sformatf("%0d trackers live after core 1's Atomic", live_count));
    directed_end();
  endtask
