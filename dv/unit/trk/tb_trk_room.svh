// =============================================================================
// tb_trk_room.svh : Directed case for a requester without egress room
// =============================================================================

// Core 1 has neither DAT nor RSP room. Its read, the DBID of its WriteBack
// and the pass of its EvictClean must wait, while the same requests of core
// 2 issue. Core 1's DBID is then loaded while the egress holds its response
// output, and loses its room there before it is taken, so it must give way
// to a later DBID of core 2. Once core 1's room returns, each of its
// requests goes out once and every tracker completes.
bit room_on = 1'b0;
int room_dbids[NumSrc];

always @(posedge clk) begin
  if (room_on && rst_n) begin
    if (iss_valid && !pass_fits(
            iss, port_has(dat_room, iss.req.src), port_has(rsp_room, iss.req.src)
        ))
      fail($sformatf(
           "%s pass of src %0d offered while its egress has no room", iss.phase.name(), iss.req.src
           ));
    if (rsp_valid && rsp_ready && (rsp.op == RspDbid) && (int'(rsp.tgt) < NumSrc))
      room_dbids[rsp.tgt]++;
  end
end

function automatic req_flit_t room_flit(req_op_e op, node_id_t src, txn_id_t txn, line_addr_t line);
  req_flit_t flit;
  flit      = '0;
  flit.op   = op;
  flit.src  = src;
  flit.txn  = txn;
  flit.addr = addr_t'({line, LineOffWidth'(0)});
  return flit;
endfunction

task automatic room_wdata(int trk);
  @(negedge clk);
  stage_wdata_valid = 1'b1;
  stage_wdata_trk   = dbid_t'(trk);
  @(negedge clk);
  stage_wdata_valid = 1'b0;
  stage_wdata_trk   = '0;
endtask

task automatic room_wait_dbids(int src, int count, int limit, string what);
  for (int cycle = 0; cycle < limit && room_dbids[src] < count; cycle++) @(negedge clk);
  if (room_dbids[src] < count)
    fail($sformatf(
         "%s: core %0d was sent %0d DBIDs in %0d cycles, expected %0d",
         what,
         src,
         room_dbids[src],
         limit,
         count
         ));
endtask

task automatic room_stall();
  localparam int Stalled = 1;
  localparam int Other = 2;
  line_addr_t read_stalled;
  line_addr_t read_other;
  line_addr_t wb_stalled;
  line_addr_t wb_other;
  line_addr_t wb_late;
  line_addr_t ec_stalled;
  line_addr_t ec_other;
  int         trk_stalled;
  int         trk_other;
  int         trk_late;
  bit         found;
  bit         shown;

  read_stalled = directed_line(3);
  read_other   = directed_line(6);
  wb_stalled   = directed_line(9);
  wb_other     = directed_line(12);
  wb_late      = directed_line(15);
  ec_stalled   = directed_line(18);
  ec_other     = directed_line(21);
  foreach (room_dbids[k]) room_dbids[k] = 0;
  script_line[wb_stalled] = '0;
  script_line[wb_other]   = '0;
  script_line[wb_late]    = '0;
  script_line[ec_stalled] = '0;
  script_line[ec_other]   = '0;

  directed_start();
  room_on = 1'b1;
  stage_dat_room[Stalled] = 1'b0;
  stage_rsp_room[Stalled] = 1'b0;
  repeat (2) @(negedge clk);

  // reads
  send_flit(room_flit(ReqReadShared, node_id_t'(Stalled), txn_id_t'(1), read_stalled));
  send_flit(room_flit(ReqReadShared, node_id_t'(Other), txn_id_t'(1), read_other));
  wait_passes(read_other, 1, 40, found);
  if (!found) fail("core 2's read did not issue while core 1 had no DAT room");
  if (passes_of(read_stalled) != 0) fail("core 1's read issued while it had no DAT room");

  // DBIDs
  send_flit(room_flit(ReqWriteBack, node_id_t'(Stalled), txn_id_t'(2), wb_stalled));
  repeat (10) @(negedge clk);
  send_flit(room_flit(ReqWriteBack, node_id_t'(Other), txn_id_t'(2), wb_other));
  room_wait_dbids(Other, 1, 40, "core 1 without RSP room");
  trk_other = dbid_value[Other];
  if (room_dbids[Stalled] != 0) fail("core 1 was sent a DBID while it had no RSP room");
  room_wdata(trk_other);
  wait_passes(wb_other, 1, 40, found);
  if (!found) fail("core 2's WriteBack did not issue after its WriteData");

  // EvictClean passes, which take a response slot
  send_flit(room_flit(ReqEvictClean, node_id_t'(Stalled), txn_id_t'(3), ec_stalled));
  send_flit(room_flit(ReqEvictClean, node_id_t'(Other), txn_id_t'(3), ec_other));
  wait_passes(ec_other, 1, 40, found);
  if (!found) fail("core 2's EvictClean did not issue while core 1 had no RSP room");
  if (passes_of(ec_stalled) != 0) fail("core 1's EvictClean issued while it had no RSP room");

  // core 1's DBID is loaded behind a held output, then loses its room
  directed_rsp_stall = 1'b1;
  stage_rsp_room[Stalled] = 1'b1;
  shown = 1'b0;
  for (int cycle = 0; cycle < 20 && !shown; cycle++) begin
    @(negedge clk);
    shown = rsp_valid && (rsp.op == RspDbid) && (int'(rsp.tgt) == Stalled);
  end
  if (!shown) fail("core 1's DBID was not offered once its RSP room returned");
  stage_rsp_room[Stalled] = 1'b0;
  send_flit(room_flit(ReqWriteBack, node_id_t'(Other), txn_id_t'(4), wb_late));
  repeat (4) @(negedge clk);
  directed_rsp_stall = 1'b0;
  room_wait_dbids(Other, 2, 40, "core 1's DBID held without RSP room");
  trk_late = dbid_value[Other];
  if (room_dbids[Stalled] != 0) fail("core 1 was sent a DBID after its RSP room was lost");
  room_wdata(trk_late);
  wait_passes(wb_late, 1, 40, found);
  if (!found) fail("core 2's second WriteBack did not issue after its WriteData");

  // core 1's room returns
  stage_dat_room[Stalled] = 1'b1;
  stage_rsp_room[Stalled] = 1'b1;
  room_wait_dbids(Stalled, 1, 40, "core 1 with its room back");
  trk_stalled = dbid_value[Stalled];
  wait_passes(read_stalled, 1, 60, found);
  if (!found) fail("core 1's read did not issue once its DAT room returned");
  wait_passes(ec_stalled, 1, 60, found);
  if (!found) fail("core 1's EvictClean did not issue once its RSP room returned");
  room_wdata(trk_stalled);
  wait_passes(wb_stalled, 1, 40, found);
  if (!found) fail("core 1's WriteBack did not issue after its WriteData");

  send_ack(node_id_t'(Stalled), txn_id_t'(1), read_stalled);
  send_ack(node_id_t'(Other), txn_id_t'(1), read_other);
  repeat (20) @(negedge clk);
  if (room_dbids[Stalled] != 1 || room_dbids[Other] != 2)
    fail($sformatf(
         "cores 1 and 2 were sent %0d and %0d DBIDs, expected 1 and 2",
         room_dbids[Stalled],
         room_dbids[Other]
         ));
  foreach (issued_lines[k]) begin
    if (passes_of(issued_lines[k]) != 1)
      fail($sformatf(
           "line %h made %0d passes, expected 1", issued_lines[k], passes_of(issued_lines[k])));
  end
  directed_end();
endtask
