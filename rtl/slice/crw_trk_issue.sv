// =============================================================================
// crw_trk_issue.sv : Tracker request table, pass issue and DBID responses
// =============================================================================

module crw_trk_issue
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  type         req_t      = crw_pkg::req_flit_t,
    parameter  type         rsp_t      = crw_pkg::rsp_flit_t,
    parameter  type         pass_req_t = crw_pkg::pass_req_t,
    localparam int unsigned NumTrk     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumVic     = Cfg.TrkVic,
    localparam int unsigned VicIdxW    = (NumVic > 1) ? $clog2(NumVic) : 1,
    localparam int unsigned SetW       = $clog2(Cfg.LlcSets)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic         [SliceIdWidth-1:0] slice_id_i,
    // request arriving now, and its entry
    input  req_t                            req_i,
    input  logic                            acc_valid_i,
    input  dbid_t                           acc_idx_i,
    // request accepted in the previous cycle
    input  logic                            link_valid_i,
    input  dbid_t                           link_idx_i,
    input  req_t                            link_req_i,
    input  logic                            link_spec_i,
    input  logic                            link_match_i,
    // LLC sets of passes that have not written their row
    input  logic         [             1:0] busy_valid_i,
    input  logic         [        SetW-1:0] busy_set_i      [     2],
    // entry fields and state
    input  logic         [      NumTrk-1:0] busy_i,
    input  logic         [      NumTrk-1:0] queued_i,
    input  line_addr_t                      line_i          [NumTrk],
    input  req_op_e                         op_i            [NumTrk],
    input  node_id_t                        src_i           [NumTrk],
    input  txn_id_t                         txn_i           [NumTrk],
    input  pass_phase_e                     phase_i         [NumTrk],
    input  moesi_e                          grant_i         [NumTrk],
    input  logic         [      NumTrk-1:0] merge_i,
    input  logic         [      NumTrk-1:0] replay_i,
    input  logic         [      NumTrk-1:0] wdata_i,
    input  logic         [      NumTrk-1:0] cancel_i,
    input  logic         [      NumTrk-1:0] as_read_i,
    input  logic         [      NumTrk-1:0] poison_i,
    input  logic         [      NumTrk-1:0] gone_i,
    input  logic         [      NumTrk-1:0] dbid_req_i,
    input  logic         [      NumTrk-1:0] comp_req_i,
    input  logic         [      NumTrk-1:0] lock_i,
    input  logic         [        SetW-1:0] lock_set_i      [NumTrk],
    input  llc_way_t                        lock_way_i      [NumTrk],
    // victim pool: live lines, issue order and the candidate's fields
    input  logic         [      NumVic-1:0] vic_live_i,
    input  line_addr_t                      vic_line_i      [NumVic],
    input  logic         [      NumTrk-1:0] vic_first_i,
    output logic         [     VicIdxW-1:0] vic_sel_o,
    input  logic         [LineOffWidth-1:0] vic_offset_i,
    input  core_vec_t                       vic_targets_i,
    input  sf_own_e                         vic_own_i,
    input  core_idx_t                       vic_owner_i,
    input  mnt_pass_e                       vic_kind_i,
    input  llc_way_t                        vic_way_i,
    // pass to P0, the pipe's resources, and the source that was taken
    output logic                            iss_valid_o,
    output pass_req_t                       iss_o,
    input  logic                            iss_ready_i,
    input  logic                            iss_egr_ok_i,
    input  logic                            iss_rsp_ok_i,
    output logic                            iss_fire_o,
    output logic                            link_iss_o,
    output logic                            spec_iss_o,
    output logic         [      NumTrk-1:0] stored_iss_o,
    // egress room per port, and the requester of the offered fill
    input  port_vec_t                       dat_room_i,
    input  port_vec_t                       rsp_room_i,
    input  dbid_t                           fill_trk_i,
    output node_id_t                        fill_src_o,
    output logic         [      NumTrk-1:0] fill_room_o,
    // DBID and upgrade Comp responses
    output logic         [      NumTrk-1:0] dbid_o,
    output logic         [      NumTrk-1:0] comp_o,
    output logic                            mbuf_alloc_o,
    output dbid_t                           mbuf_alloc_trk_o,
    output req_t                            mbuf_alloc_req_o,
    output logic                            mbuf_poison_o,
    output logic                            rsp_valid_o,
    output rsp_t                            rsp_o,
    input  logic                            rsp_ready_i,
    // way-lock mask of one set
    input  llc_set_t                        lk_set_i,
    output llc_way_vec_t                    lk_mask_o,
    // occupancy
    output logic         [             7:0] live_count_o
);

  localparam int unsigned TrkIdxW = (NumTrk > 1) ? $clog2(NumTrk) : 1;
  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [SetW-1:0] set_idx_t;
  typedef logic [TrkIdxW-1:0] trk_idx_t;
  typedef logic [LineOffWidth-1:0] line_off_t;

  // Request fields that no per-cycle decision reads
  typedef struct packed {
    line_off_t offset;
    logic      granted;
    part_id_t  part;
    atom_op_e  atom_op;
    logic      atom_dw;
  } req_rest_t;

  localparam int unsigned TableIss = 0;
  localparam int unsigned TableRsp = 1;
  localparam int unsigned TableReads = 2;

  typedef enum logic [1:0] {
    IssStored = 2'd0,
    IssLink   = 2'd1,
    IssSpec   = 2'd2
  } iss_src_e;

  localparam trk_vec_t VicMask = ((trk_vec_t'(1) << NumVic) - trk_vec_t'(1)) << VicBase;

  function automatic set_idx_t set_of(addr_t addr);
    return set_idx_t'(llc_set_of(addr));
  endfunction

  function automatic logic set_busy(set_idx_t set, logic [1:0] valid, set_idx_t busy[2]);
    return hits_busy(llc_set_t'(set), valid, llc_set_t'(busy[0]), llc_set_t'(busy[1]));
  endfunction

  function automatic logic victim_line(line_addr_t line, logic [NumVic-1:0] live,
                                       line_addr_t lines[NumVic]);
    logic hit;
    hit = 1'b0;
    for (int k = 0; k < NumVic; k++) begin
      hit = hit | (live[k] && (lines[k] == line));
    end
    return hit;
  endfunction

  // Room of one port. Node ids past the ports have none.
  function automatic logic port_room(port_vec_t room, node_id_t node);
    logic [(1 << NodeIdWidth)-1:0] wide;
    wide = '0;
    wide[MaxPorts-1:0] = room;
    return wide[node];
  endfunction

  // Passes an entry can make next, decoded from its operation and phase alone.
  // An atomic's decision pass is counted as a response, because an atomic
  // that is answered with an error Comp is known only from its table row.
  function automatic logic may_egr(req_op_e op, pass_phase_e phase);
    logic read_op;
    logic merge_kind;
    read_op = (op == ReqReadShared) || (op == ReqReadUnique) || (op == ReqCleanUnique) ||
        (op == ReqReadOnce);
    merge_kind = (op == ReqAtomic) || (op == ReqWriteUniquePtl);
    return (read_op && (phase != PhPlace)) || (merge_kind && (phase == PhRead)) ||
        ((op == ReqAtomic) && (phase == PhPlace));
  endfunction

  function automatic logic may_rsp(req_op_e op, pass_phase_e phase);
    return (phase == PhDecide) && ((op == ReqEvictClean) || (op == ReqAtomic));
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================

  // egress room of each entry's requester
  trk_vec_t                   dat_room_trk;
  trk_vec_t                   rsp_room_trk;
  trk_vec_t                   room_ok;

  // issue
  trk_vec_t                   ready;
  trk_vec_t                   iss_wait;
  trk_vec_t                   pick_vec;
  trk_idx_t                   pick_idx;
  logic                       pick_valid;
  req_t                       pick_req;
  logic                       link_busy;
  logic                       spec_busy;
  logic                       link_offer;
  logic                       link_ready;
  logic                       link_room;
  logic                       pick_dat_room;
  logic                       pick_rsp_room;
  logic                       link_dat_room;
  logic                       link_rsp_room;
  logic                       spec_dat_room;
  logic                       spec_rsp_room;
  trk_vec_t                   link_next;
  logic                       spec_offer;
  pass_req_t                  pick_pass;
  pass_req_t                  link_pass;
  pass_req_t                  spec_pass;
  logic                       pick_fits;
  logic                       link_fits;
  logic                       spec_fits;
  logic                       iss_fit;
  iss_src_e                   iss_src;

  // request table
  req_rest_t                  table_wr;
  trk_idx_t  [TableReads-1:0] table_rd_idx;
  req_rest_t [TableReads-1:0] table_rd;

  // DBID and Comp responses
  trk_vec_t                   rsp_req;
  trk_vec_t                   rsp_loaded;
  trk_vec_t                   rsp_cand;
  trk_idx_t                   rsp_idx;
  logic                       rsp_any;
  logic                       rsp_load;
  logic                       rsp_comp;
  dbid_t                      dbid_trk;
  logic                       rsp_live;
  logic                       rsp_take;
  logic                       rsp_valid_q;
  trk_idx_t                   rsp_trk_q;
  logic                       rsp_comp_q;
  rsp_t                       rsp_q;

  // ===========================================================================
  // Request table
  // ===========================================================================

  // The line, the requester and the operation stay in the entries for the
  // line CAM, the CompAck match and the entry state. The other fields are
  // written here at acceptance and read only at the registered index of a
  // candidate, one cycle after it was picked.
  assign table_wr = '{
          offset: req_i.addr[LineOffWidth-1:0],
          granted: req_i.granted,
          part: req_i.part,
          atom_op: req_i.atom_op,
          atom_dw: req_i.atom_dw
      };

  crw_ram_flop #(
      .data_t   (req_rest_t),
      .Depth    (NumTrk),
      .ReadPorts(TableReads)
  ) u_req_table (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en_i  (acc_valid_i),
      .wr_addr_i(trk_idx_t'(acc_idx_i)),
      .wr_data_i(table_wr),
      .rd_addr_i(table_rd_idx),
      .rd_data_o(table_rd)
  );

  assign table_rd_idx[TableIss] = pick_idx;
  assign table_rd_idx[TableRsp] = rsp_trk_q;

  // Request of a tracker, from its entry and one table read. A victim tracker
  // has no table row, and only its line offset is kept.
  function automatic req_t req_of(trk_idx_t idx, req_rest_t rest, line_off_t vic_off);
    req_t flit;
    flit     = '0;
    flit.op  = op_i[idx];
    flit.src = src_i[idx];
    flit.txn = txn_i[idx];
    if (VicMask[idx]) begin
      flit.addr = {line_i[idx], vic_off};
    end else begin
      flit.addr    = {line_i[idx], rest.offset};
      flit.granted = rest.granted;
      flit.part    = rest.part;
      flit.atom_op = rest.atom_op;
      flit.atom_dw = rest.atom_dw;
    end
    return flit;
  endfunction

  // ===========================================================================
  // Egress room
  // ===========================================================================

  // An entry whose next pass could take an egress line or a response slot for
  // a requester without room is not a candidate, so a stalled port never holds
  // the picks of other requesters. Victim trackers send nothing to a port.
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      dat_room_trk[i] = VicMask[i] || port_room(dat_room_i, src_i[i]);
      rsp_room_trk[i] = VicMask[i] || port_room(rsp_room_i, src_i[i]);
      room_ok[i] = VicMask[i] || ((!may_egr(op_i[i], phase_i[i]) || dat_room_trk[i]) &&
                                  (!may_rsp(op_i[i], phase_i[i]) || rsp_room_trk[i]));
    end
  end

  assign fill_room_o = dat_room_trk;
  assign fill_src_o = src_i[trk_idx_t'(fill_trk_i)];

  // ===========================================================================
  // Issue
  // ===========================================================================

  // The candidate is picked a cycle ahead, so that its request is read from
  // the table at a registered index. It is checked against ready again in
  // the cycle it is offered. A request whose link offer the pipe does not
  // take becomes ready in the next cycle, so it is picked while in its link
  // stage. Picked from ready alone it would be offered a cycle later, and
  // in a miss stream that cycle is the pipe's next slot.
  assign link_ready = link_valid_i && !link_spec_i && !link_match_i &&
      (link_req_i.op != ReqWriteBack) && link_room;
  assign link_next = link_ready ? trk_vec_t'(dbid_onehot(link_idx_i)) : '0;

  // A queued entry whose set has a pass in P1 to P4 waits. An entry without
  // room does not count as waiting, so it is neither marked starved nor held
  // as a starved candidate.
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      iss_wait[i] = queued_i[i] && room_ok[i];
      ready[i] = queued_i[i] && !set_busy(set_idx_t'(line_i[i]), busy_valid_i, busy_set_i) &&
          room_ok[i];
    end
  end

  crw_trk_cand #(
      .N   (NumTrk),
      .Fair(1'b1)
  ) u_iss_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (ready),
      .first_i     (vic_first_i),
      .next_i      (link_next),
      .wait_i      (iss_wait),
      .take_i      (iss_fire_o && (iss_src == IssStored)),
      .cand_valid_o(pick_valid),
      .cand_o      (pick_vec),
      .cand_idx_o  (pick_idx)
  );

  assign vic_sel_o = VicIdxW'(pick_idx - trk_idx_t'(VicBase));
  assign pick_req = req_of(pick_idx, table_rd[TableIss], vic_offset_i);

  assign link_busy = set_busy(set_of(link_req_i.addr), busy_valid_i, busy_set_i);
  assign link_offer = link_valid_i && !link_spec_i && !link_match_i &&
      (link_req_i.op != ReqWriteBack) && link_room && !link_busy && !victim_line(
      link_req_i.addr[AddrWidth-1:LineOffWidth], vic_live_i, vic_line_i
  );

  assign spec_busy = set_busy(set_of(req_i.addr), busy_valid_i, busy_set_i);
  assign spec_offer = acc_valid_i && (req_i.op != ReqWriteBack) && !spec_busy && !victim_line(
      req_i.addr[AddrWidth-1:LineOffWidth], vic_live_i, vic_line_i
  );

  // Pass of each source
  always_comb begin
    pick_pass              = '0;
    pick_pass.trk          = dbid_t'(pick_idx);
    pick_pass.req          = pick_req;
    pick_pass.replay       = replay_i[pick_idx];
    pick_pass.wdata_valid  = wdata_i[pick_idx];
    pick_pass.wdata_cancel = cancel_i[pick_idx];
    pick_pass.phase        = phase_i[pick_idx];
    pick_pass.victim       = VicMask[pick_idx];
    pick_pass.as_read      = as_read_i[pick_idx];
    pick_pass.grant        = grant_i[pick_idx];
    pick_pass.poison       = poison_i[pick_idx];
    pick_pass.src_gone     = gone_i[pick_idx];
    if (VicMask[pick_idx]) begin
      pick_pass.targets   = vic_targets_i;
      pick_pass.vic_own   = vic_own_i;
      pick_pass.vic_owner = vic_owner_i;
      pick_pass.mnt       = vic_kind_i;
      pick_pass.mnt_way   = vic_way_i;
    end
  end

  always_comb begin
    link_pass     = '0;
    link_pass.trk = link_idx_i;
    link_pass.req = link_req_i;
  end

  always_comb begin
    spec_pass      = '0;
    spec_pass.trk  = acc_idx_i;
    spec_pass.req  = req_i;
    spec_pass.spec = 1'b1;
  end

  // Each source is checked against the pipe's resources and its requester's
  // room ahead of the select, so that no pass decode follows the select on the
  // way to the entries. The arriving request adds one room mux on its source,
  // beside the decode of its operation.
  assign pick_dat_room = port_room(dat_room_i, pick_pass.req.src);
  assign pick_rsp_room = port_room(rsp_room_i, pick_pass.req.src);
  assign link_dat_room = port_room(dat_room_i, link_req_i.src);
  assign link_rsp_room = port_room(rsp_room_i, link_req_i.src);
  assign spec_dat_room = port_room(dat_room_i, req_i.src);
  assign spec_rsp_room = port_room(rsp_room_i, req_i.src);

  assign link_room = pass_fits(link_pass, link_dat_room, link_rsp_room);
  assign pick_fits = pass_fits(
      pick_pass, iss_egr_ok_i && pick_dat_room, iss_rsp_ok_i && pick_rsp_room
  );
  assign link_fits = pass_fits(
      link_pass, iss_egr_ok_i && link_dat_room, iss_rsp_ok_i && link_rsp_room
  );
  assign spec_fits = pass_fits(
      spec_pass, iss_egr_ok_i && spec_dat_room, iss_rsp_ok_i && spec_rsp_room
  );

  // Stored entries go first, then the request that arrived last cycle once
  // its CAM result is known clean, then the request arriving now. A source
  // that lacks a pipe resource holds back the ones below it. A linked request
  // without room at its requester is left to its entry, so that it holds back
  // no other requester, and a stored candidate always has room.
  always_comb begin
    if (pick_valid) begin
      iss_src = IssStored;
      iss_o   = pick_pass;
      iss_fit = pick_fits;
    end else if (link_offer) begin
      iss_src = IssLink;
      iss_o   = link_pass;
      iss_fit = link_fits;
    end else begin
      iss_src = IssSpec;
      iss_o   = spec_pass;
      iss_fit = spec_offer && spec_fits;
    end
  end

  // An offer is made only when the pipe takes it
  assign iss_fire_o = iss_ready_i && iss_fit;
  assign iss_valid_o = iss_fire_o;
  assign link_iss_o = iss_fire_o && (iss_src == IssLink);
  assign spec_iss_o = iss_fire_o && (iss_src == IssSpec);
  assign stored_iss_o = (iss_fire_o && (iss_src == IssStored)) ? pick_vec : '0;

  // ===========================================================================
  // DBID and upgrade Comp responses
  // ===========================================================================

  // Upgrade completions go ahead of DBIDs. The response is picked a cycle
  // ahead from the entries whose requester has room, and loaded while the
  // candidate is still eligible, so that its fields are read at a registered
  // index. The entry is told, and a merge takes its buffer entry, only when
  // the egress takes the response.
  assign rsp_loaded = rsp_valid_q ? trk_vec_t'(1) << rsp_trk_q : '0;
  assign rsp_req = (dbid_req_i | comp_req_i) & rsp_room_trk & ~rsp_loaded;

  crw_trk_cand #(
      .N(NumTrk)
  ) u_rsp_cand (
      .clk         (clk),
      .rst_n       (rst_n),
      .req_i       (rsp_req),
      .first_i     (comp_req_i),
      .next_i      ('0),
      .wait_i      (rsp_req),
      .take_i      (rsp_load),
      .cand_valid_o(rsp_any),
      .cand_o      (rsp_cand),
      .cand_idx_o  (rsp_idx)
  );

  // The loaded response is offered only while its entry still asks for it,
  // because a victim hold, a disabled requester or a full merge buffer can
  // take the request back. A response that is not taken is replaced by the
  // next candidate, and its entry stays a candidate, so a port without room
  // never holds back responses to other ports.
  assign rsp_live = rsp_valid_q && (rsp_comp_q ? comp_req_i[rsp_trk_q] : dbid_req_i[rsp_trk_q]);
  assign rsp_take = rsp_live && rsp_ready_i;
  assign rsp_load = rsp_any;
  assign rsp_comp = comp_req_i[rsp_idx];
  assign dbid_trk = dbid_t'(rsp_idx);
  assign dbid_o = (rsp_take && !rsp_comp_q) ? rsp_loaded : '0;
  assign comp_o = (rsp_take && rsp_comp_q) ? rsp_loaded : '0;

  // A merge takes its buffer entry with the DBID
  assign mbuf_alloc_o = rsp_take && !rsp_comp_q && merge_i[rsp_trk_q];
  assign mbuf_alloc_trk_o = dbid_t'(rsp_trk_q);
  assign mbuf_alloc_req_o = req_of(rsp_trk_q, table_rd[TableRsp], '0);
  assign mbuf_poison_o = poison_i[rsp_trk_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_valid_q <= 1'b0;
      rsp_trk_q   <= '0;
      rsp_comp_q  <= 1'b0;
    end else if (rsp_load) begin
      rsp_valid_q <= 1'b1;
      rsp_trk_q   <= rsp_idx;
      rsp_comp_q  <= rsp_comp;
    end else if (rsp_take || !rsp_live) begin
      rsp_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_load) begin
      rsp_q      <= '0;
      rsp_q.src  <= slice_node(slice_id_i);
      rsp_q.tgt  <= src_i[rsp_idx];
      rsp_q.txn  <= txn_i[rsp_idx];
      rsp_q.dbid <= dbid_trk;
      if (rsp_comp) begin
        rsp_q.op    <= RspComp;
        rsp_q.state <= (op_i[rsp_idx] == ReqCleanUnique) ? StE : StI;
        rsp_q.pool  <= PoolGen;
      end else begin
        rsp_q.op   <= RspDbid;
        rsp_q.pool <= PoolWb;
      end
    end
  end

  assign rsp_valid_o = rsp_live;
  assign rsp_o       = rsp_q;

  // ===========================================================================
  // Way locks
  // ===========================================================================

  always_comb begin
    lk_mask_o = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (lock_i[i] && (lock_set_i[i] == set_idx_t'(lk_set_i))) begin
        lk_mask_o[lock_way_i[i]] = 1'b1;
      end
    end
  end

  // Reduced builds compare fewer set bits than the port carries
  logic unused_lk_set;
  assign unused_lk_set = ^lk_set_i;

  // ===========================================================================
  // Occupancy
  // ===========================================================================

  // Balanced adder tree over 64 leaves
  always_comb begin
    logic [63:0] leaves;
    logic [ 7:0] sum    [64];
    leaves = 64'(busy_i);
    for (int i = 0; i < 64; i++) begin
      sum[i] = 8'(leaves[i]);
    end
    for (int width = 32; width >= 1; width = width >> 1) begin
      for (int i = 0; i < width; i++) begin
        sum[i] = sum[2*i] + sum[2*i+1];
      end
    end
    live_count_o = sum[0];
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic iss_busy;

  assign iss_busy = set_busy(set_of(iss_o.req.addr), busy_valid_i, busy_set_i);

  /* verilator lint_off SYNCASYNCNET */
  a_iss_set_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   pick_valid || link_offer || spec_offer |-> !iss_busy);
  a_pick_room :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> pass_fits(
      pick_pass, pick_dat_room, pick_rsp_room
  ));
  a_iss_room :
  assert property (@(posedge clk) disable iff (!rst_n) iss_valid_o |-> pass_fits(
      iss_o, port_room(dat_room_i, iss_o.req.src), port_room(rsp_room_i, iss_o.req.src)
  ));
  a_rsp_load_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_load |-> ((rsp_cand & ~rsp_room_trk) == '0) && ((rsp_cand & rsp_loaded) == '0));
  a_rsp_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    rsp_live && !rsp_ready_i && !rsp_load |=> rsp_valid_q && (rsp_q == $past(
      rsp_q
  )) && (rsp_trk_q == $past(
      rsp_trk_q
  )));
  /* verilator lint_on SYNCASYNCNET */

endmodule
