// =============================================================================
// crw_io_issue.sv : I/O bridge issue slots, line queues and REQ
// =============================================================================

module crw_io_issue
  import crw_pkg::*;
  import crw_io_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  int unsigned IoIndex    = 0,
    parameter  int unsigned AxDepth    = 8,
    parameter  type         port_in_t  = crw_pkg::port_in_t,
    parameter  type         port_out_t = crw_pkg::port_out_t,
    localparam int unsigned PerSlice   = Cfg.TrkIo / Cfg.NumIo,
    localparam int unsigned IssueSlots = Cfg.NumSlices * PerSlice,
    localparam int unsigned IssueWidth = $clog2(IssueSlots),
    localparam int unsigned BurstWidth = $clog2(AxDepth)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  part_id_t                    part_i,
    // read half
    input  logic                        rd_push_valid_i,
    input  logic       [IssueWidth-1:0] rd_push_entry_i,
    input  line_addr_t                  rd_push_line_i,
    input  line_addr_t                  rd_entry_line_i   [IssueSlots],
    output logic                        rd_take_valid_o,
    output logic       [IssueWidth-1:0] rd_take_entry_o,
    output logic                        fill_valid_o,
    output logic       [IssueWidth-1:0] fill_entry_o,
    output logic                        fail_valid_o,
    output logic       [IssueWidth-1:0] fail_entry_o,
    // write half
    input  logic                        wr_push_valid_i,
    input  logic       [IssueWidth-1:0] wr_push_slot_i,
    input  line_addr_t                  wr_push_line_i,
    input  line_addr_t                  wr_slot_line_i    [IssueSlots],
    input  logic       [BurstWidth-1:0] wr_slot_burst_i   [IssueSlots],
    input  logic       [IssueSlots-1:0] wr_slot_full_i,
    input  logic       [IssueSlots-1:0] wr_slot_hold_i,
    output logic                        wr_take_valid_o,
    output logic       [IssueWidth-1:0] wr_take_slot_o,
    output logic                        comp_valid_o,
    output logic       [BurstWidth-1:0] comp_burst_o,
    output logic                        comp_err_o,
    output logic                        drop_valid_o,
    output logic                        dbid_valid_o,
    output logic       [IssueWidth-1:0] dbid_slot_o,
    output logic                        dat_credit_avail_o,
    input  logic                        dat_take_i,
    input  logic                        wdata_valid_i,
    input  dat_flit_t                   wdata_i,
    // crossbar port
    output port_in_t                    port_o,
    input  port_out_t                   port_i
);

  localparam int unsigned CreditWidth = 5;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned DatDepth = 8;
  localparam int unsigned TickWidth = 9;
  localparam int unsigned GenWidth = TxnIdWidth - $clog2(IssueSlots);
  localparam int unsigned MaxReserved = 2 ** GenWidth - 1;

  localparam node_id_t Node = node_id_t'(NodeIoBase + IoIndex);

  typedef logic [IssueWidth-1:0] issue_t;
  typedef logic [$clog2(Cfg.NumSlices)-1:0] slice_t;
  typedef logic [IssueWidth-1:0] entry_t;
  typedef logic [BurstWidth-1:0] burst_idx_t;
  typedef logic [GenWidth-1:0] gen_t;

  issue_t                         rsp_slot;
  issue_t                         dat_slot;
  logic                           rsp_comp;
  logic                           rsp_dbid;
  logic                           dat_fill;
  logic                           rd_comp;
  logic                           fwd_last;
  logic       [   IssueSlots-1:0] rsv_begin;
  logic       [   IssueSlots-1:0] hold_set;

  logic                           rd_take;
  entry_t                         rd_entry;
  logic                           fill_valid;
  entry_t                         fill_entry;
  logic                           fail_valid;
  entry_t                         fail_entry;
  logic                           wr_take;
  entry_t                         wr_entry;
  logic                           comp_valid;
  burst_idx_t                     comp_burst;
  logic                           comp_err;
  logic                           drop_valid;
  logic                           dbid_valid;
  entry_t                         dbid_slot;
  logic                           dat_credit_avail;

  // ===========================================================================
  // Issue slots, two per slice
  // ===========================================================================

  // Each slice holds two I/O trackers for this bridge. A request takes one of its slice's
  // slots, and a line already in a slot waits, so the bridge has one request per line.
  logic       [   IssueSlots-1:0] slot_valid_q;
  line_addr_t                     slot_line_q       [   IssueSlots];
  logic       [   IssueSlots-1:0] slot_write_q;
  logic       [   IssueSlots-1:0] slot_dbid_q;
  logic       [   IssueSlots-1:0] slot_fwd_data_q;
  logic       [   IssueSlots-1:0] slot_fwd_comp_q;
  logic       [   IssueSlots-1:0] slot_got_q        [ BeatsPerLine];
  gen_t                           slot_gen_q        [   IssueSlots];
  logic       [   IssueSlots-1:0] slot_hold_q;
  entry_t                         slot_ctx_q        [   IssueSlots];
  burst_idx_t                     slot_burst_q      [   IssueSlots];
  logic       [   IssueSlots-1:0] slot_free_set;

  logic       [Cfg.NumSlices-1:0] slice_room;
  logic       [Cfg.NumSlices-1:0] slice_pick;
  logic       [Cfg.NumSlices-1:0] rd_ready;
  logic       [Cfg.NumSlices-1:0] wr_ready;
  entry_t                         rd_pick           [Cfg.NumSlices];
  entry_t                         wr_pick           [Cfg.NumSlices];
  logic       [Cfg.NumSlices-1:0] rd_open;
  logic       [Cfg.NumSlices-1:0] wr_open;
  logic       [Cfg.NumSlices-1:0] rd_grant_unused;
  logic       [Cfg.NumSlices-1:0] wr_grant_unused;
  logic                           rd_push_wait;
  logic                           wr_push_wait;
  issue_t                         rd_push_wait_slot;
  issue_t                         wr_push_wait_slot;
  logic                           rd_any;
  logic                           wr_any;
  logic                           req_credit_avail;
  logic                           rd_first_q;
  logic                           issue;
  logic                           issue_read;
  slice_t                         rd_slice;
  slice_t                         wr_slice;
  slice_t                         issue_slice;
  issue_t                         issue_slot;
  line_addr_t                     issue_line;

  // A pushed line waits on the slot of its slice that holds a request for it, unless that
  // request ends in this cycle
  function automatic logic [IssueSlots-1:0] line_slot(line_addr_t line, logic [IssueSlots-1:0] busy,
                                                      line_addr_t lines[IssueSlots]);
    slice_t                  slice;
    logic   [IssueSlots-1:0] match;
    slice = slice_t'(slice_hash({line, LineOffWidth'(0)}));
    match = '0;
    for (int index = 0; index < PerSlice; index++) begin
      issue_t candidate;
      candidate        = issue_t'(slice * PerSlice + index);
      match[candidate] = busy[candidate] && (lines[candidate] == line);
    end
    return match;
  endfunction

  logic [IssueSlots-1:0] slot_busy;
  logic [IssueSlots-1:0] rd_push_match;
  logic [IssueSlots-1:0] wr_push_match;

  always_comb begin
    slot_busy         = slot_valid_q & ~slot_free_set;
    rd_push_match     = line_slot(rd_push_line_i, slot_busy, slot_line_q);
    wr_push_match     = line_slot(wr_push_line_i, slot_busy, slot_line_q);
    rd_push_wait      = |rd_push_match;
    wr_push_wait      = |wr_push_match;
    rd_push_wait_slot = '0;
    wr_push_wait_slot = '0;
    for (int slot = 0; slot < IssueSlots; slot++) begin
      rd_push_wait_slot |= rd_push_match[slot] ? issue_t'(slot) : '0;
      wr_push_wait_slot |= wr_push_match[slot] ? issue_t'(slot) : '0;
    end
  end

  crw_io_queue #(
      .Entries(IssueSlots),
      .Queues (Cfg.NumSlices),
      .Slots  (IssueSlots)
  ) u_rd_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid_i    (rd_push_valid_i),
      .push_queue_i    (slice_t'(slice_hash({rd_push_line_i, LineOffWidth'(0)}))),
      .push_entry_i    (rd_push_entry_i),
      .push_line_i     (rd_push_line_i),
      .push_wait_i     (rd_push_wait),
      .push_wait_slot_i(rd_push_wait_slot),
      .entry_line_i    (rd_entry_line_i),
      .hold_i          ('0),
      .issue_valid_i   (issue),
      .issue_line_i    (issue_line),
      .issue_slot_i    (issue_slot),
      .free_i          (slot_free_set),
      .pick_valid_o    (rd_ready),
      .pick_entry_o    (rd_pick),
      .pop_valid_i     (rd_take),
      .pop_queue_i     (rd_slice)
  );

  crw_io_queue #(
      .Entries(IssueSlots),
      .Queues (Cfg.NumSlices),
      .Slots  (IssueSlots)
  ) u_wr_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .push_valid_i    (wr_push_valid_i),
      .push_queue_i    (slice_t'(slice_hash({wr_push_line_i, LineOffWidth'(0)}))),
      .push_entry_i    (wr_push_slot_i),
      .push_line_i     (wr_push_line_i),
      .push_wait_i     (wr_push_wait),
      .push_wait_slot_i(wr_push_wait_slot),
      .entry_line_i    (wr_slot_line_i),
      .hold_i          (wr_slot_hold_i),
      .issue_valid_i   (issue),
      .issue_line_i    (issue_line),
      .issue_slot_i    (issue_slot),
      .free_i          (slot_free_set),
      .pick_valid_o    (wr_ready),
      .pick_entry_o    (wr_pick),
      .pop_valid_i     (wr_take),
      .pop_queue_i     (wr_slice)
  );

  // Free slot of each slice
  always_comb begin
    for (int slice = 0; slice < Cfg.NumSlices; slice++) begin
      slice_room[slice] = 1'b0;
      slice_pick[slice] = 1'b0;
      for (int index = PerSlice - 1; index >= 0; index--) begin
        if (!slot_valid_q[slice*PerSlice+index]) begin
          slice_room[slice] = 1'b1;
          slice_pick[slice] = index[0];
        end
      end
    end
    rd_open = rd_ready & slice_room;
    wr_open = wr_ready & slice_room;
  end

  // Round robin over the slices on each side
  crw_rr_arb #(
      .N(Cfg.NumSlices)
  ) u_rd_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (rd_open),
      .advance_i  (rd_take),
      .gnt_o      (rd_grant_unused),
      .gnt_idx_o  (rd_slice),
      .gnt_valid_o(rd_any)
  );

  crw_rr_arb #(
      .N(Cfg.NumSlices)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (wr_open),
      .advance_i  (wr_take),
      .gnt_o      (wr_grant_unused),
      .gnt_idx_o  (wr_slice),
      .gnt_valid_o(wr_any)
  );

  // Reads and writes alternate when both can go
  assign rd_entry    = rd_pick[rd_slice];
  assign wr_entry    = wr_pick[wr_slice];
  assign issue_read  = rd_any && (!wr_any || rd_first_q);
  assign issue       = req_credit_avail && (rd_any || wr_any);
  assign rd_take     = issue && issue_read;
  assign wr_take     = issue && !issue_read;
  assign issue_slice = issue_read ? rd_slice : wr_slice;
  assign issue_slot  = {issue_slice, slice_pick[issue_slice]};
  assign issue_line  = issue_read ? rd_entry_line_i[rd_entry] : wr_slot_line_i[wr_entry];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q    <= '0;
      slot_dbid_q     <= '0;
      slot_fwd_data_q <= '0;
      slot_fwd_comp_q <= '0;
      slot_got_q[0]   <= '0;
      slot_got_q[1]   <= '0;
      slot_hold_q     <= '0;
      for (int slot = 0; slot < IssueSlots; slot++) begin
        slot_gen_q[slot] <= '0;
      end
      rd_first_q <= 1'b1;
    end else begin
      if (fwd_last) begin
        slot_fwd_data_q[dat_slot] <= 1'b1;
      end
      if (rd_comp) begin
        slot_fwd_comp_q[rsp_slot] <= 1'b1;
      end
      if (fill_valid) begin
        slot_got_q[port_i.dat.beat][dat_slot] <= 1'b1;
      end
      slot_hold_q <= (slot_hold_q | hold_set) & ~slot_free_set;
      for (int slot = 0; slot < IssueSlots; slot++) begin
        if (rsv_begin[slot]) begin
          slot_gen_q[slot] <= slot_gen_q[slot] + 1'b1;
        end
      end
      if (issue) begin
        slot_dbid_q[issue_slot]     <= 1'b0;
        slot_fwd_data_q[issue_slot] <= 1'b0;
        slot_fwd_comp_q[issue_slot] <= 1'b0;
        slot_got_q[0][issue_slot]   <= 1'b0;
        slot_got_q[1][issue_slot]   <= 1'b0;
      end
      if (rsp_dbid) begin
        slot_dbid_q[rsp_slot] <= 1'b1;
      end
      slot_valid_q <= (slot_valid_q & ~slot_free_set) |
          (issue ? (IssueSlots'(1) << issue_slot) : '0);
      if (issue) begin
        rd_first_q <= !issue_read;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      slot_line_q[issue_slot]  <= issue_line;
      slot_write_q[issue_slot] <= !issue_read;
      slot_ctx_q[issue_slot]   <= issue_read ? rd_entry : wr_entry;
      slot_burst_q[issue_slot] <= wr_slot_burst_i[wr_entry];
    end
  end

  // ===========================================================================
  // REQ output
  // ===========================================================================

  logic      req_valid_q;
  req_flit_t req_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else begin
      req_valid_q <= issue;
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      req_q.op      <= issue_read ? ReqReadOnce :
          (wr_slot_full_i[wr_entry] ? ReqWriteUniqueFull : ReqWriteUniquePtl);
      req_q.src <= Node;
      req_q.txn <= {slot_gen_q[issue_slot], issue_slot};
      req_q.addr <= {issue_line, LineOffWidth'(0)};
      req_q.granted <= 1'b0;
      req_q.part <= part_i;
      req_q.atom_op <= AtomAdd;
      req_q.atom_dw <= 1'b0;
    end
  end

  logic [CreditWidth-1:0] req_count_unused;
  logic [CreditWidth-1:0] dat_count_unused;

  crw_credit #(
      .Width(CreditWidth)
  ) u_req_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (issue),
      .give_i (port_i.req_credit),
      .avail_o(req_credit_avail),
      .count_o(req_count_unused)
  );

  crw_credit #(
      .Width(CreditWidth)
  ) u_dat_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (dat_take_i),
      .give_i (port_i.dat_credit),
      .avail_o(dat_credit_avail),
      .count_o(dat_count_unused)
  );

  // ===========================================================================
  // RSP and DAT from the home
  // ===========================================================================


  assign rsp_slot   = issue_t'(port_i.rsp.txn);
  assign dat_slot   = issue_t'(port_i.dat.txn);
  assign rsp_comp   = port_i.rsp_valid && (port_i.rsp.op == RspComp);
  assign rsp_dbid   = port_i.rsp_valid && (port_i.rsp.op == RspDbid);

  assign comp_valid = rsp_comp && slot_write_q[rsp_slot];
  assign comp_burst = slot_burst_q[rsp_slot];
  assign comp_err   = (port_i.rsp.err != RespOk);
  assign dbid_valid = rsp_dbid;

  // An error completion may come without a DBID, and then no WriteData frees the data slot
  assign drop_valid = comp_valid && !slot_dbid_q[rsp_slot];
  assign dbid_slot  = slot_ctx_q[rsp_slot];

  // A read whose data a core forwarded also gets a Comp from the home, which
  // may arrive before or after the data. An error Comp ends a read alone.
  assign fail_valid = rsp_comp && !slot_write_q[rsp_slot] && comp_err;
  assign rd_comp    = rsp_comp && !slot_write_q[rsp_slot] && !comp_err;
  assign fail_entry = slot_ctx_q[rsp_slot];

  // ===========================================================================
  // Second CompData of a ReadOnce
  // ===========================================================================

  // A snoop that times out after its owner forwarded gives the read two CompData, the forward
  // and the home's poisoned copy, in either order. Each beat is taken from the first copy that
  // brings it. A poisoned home copy with no forward yet reserves the read's txn, because the
  // forward may still come, and the slot is reissued with its next generation. A reservation
  // made between two ticks ends at the second tick after it. The reserved generations of a
  // slot are the ones below its current one, and a slot that has run out keeps its read.
  logic                  dat_current;
  logic                  dat_reserved;
  logic                  dat_last;
  logic                  dat_forward;
  logic                  home_last;
  gen_t                  dat_age;
  logic [ TickWidth-1:0] tick_q;
  logic                  tick;
  gen_t                  rsv_new_q    [IssueSlots];
  gen_t                  rsv_old_q    [IssueSlots];
  logic [    GenWidth:0] rsv_count    [IssueSlots];
  logic [IssueSlots-1:0] rsv_room;

  always_comb begin
    for (int slot = 0; slot < IssueSlots; slot++) begin
      rsv_count[slot] = rsv_new_q[slot] + rsv_old_q[slot];
      rsv_room[slot]  = rsv_count[slot] < (GenWidth + 1)'(MaxReserved);
    end
  end

  assign dat_age      = slot_gen_q[dat_slot] - port_i.dat.txn[TxnIdWidth-1:IssueWidth];
  assign dat_current  = (dat_age == '0);
  assign dat_reserved = !dat_current && ((GenWidth + 1)'(dat_age) <= rsv_count[dat_slot]);
  assign dat_last     = port_i.dat_valid && (port_i.dat.op == DatCompData) && port_i.dat.last;
  assign dat_forward  = (port_i.dat.src < node_id_t'(NodeIoBase));
  assign dat_fill     = port_i.dat_valid && (port_i.dat.op == DatCompData) && dat_current;
  assign fwd_last     = dat_last && dat_current && dat_forward;
  assign home_last    = dat_last && dat_current && !dat_forward;
  assign fill_valid   = dat_fill && !slot_got_q[port_i.dat.beat][dat_slot];
  assign fill_entry   = slot_ctx_q[dat_slot];
  assign tick         = (tick_q == '1);

  always_comb begin
    rsv_begin = '0;
    hold_set  = '0;
    for (int slot = 0; slot < IssueSlots; slot++) begin
      if (slot_hold_q[slot] && rsv_room[slot] && !(fwd_last && (dat_slot == issue_t'(slot)))) begin
        rsv_begin[slot] = 1'b1;
      end
    end
    if (home_last && !slot_fwd_data_q[dat_slot] && port_i.dat.poison) begin
      if (rsv_room[dat_slot]) begin
        rsv_begin[dat_slot] = 1'b1;
      end else begin
        hold_set[dat_slot] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_q <= '0;
      for (int slot = 0; slot < IssueSlots; slot++) begin
        rsv_new_q[slot] <= '0;
        rsv_old_q[slot] <= '0;
      end
    end else begin
      tick_q <= tick_q + 1'b1;
      for (int slot = 0; slot < IssueSlots; slot++) begin
        if (tick) begin
          rsv_old_q[slot] <= rsv_new_q[slot];
          rsv_new_q[slot] <= gen_t'(rsv_begin[slot]);
        end else begin
          rsv_new_q[slot] <= rsv_new_q[slot] + gen_t'(rsv_begin[slot]);
        end
      end
    end
  end

  always_comb begin
    slot_free_set = '0;
    if ((rsp_comp && !rd_comp) || (rd_comp && slot_fwd_data_q[rsp_slot]) ||
        (rd_comp && fwd_last && (dat_slot == rsp_slot))) begin
      slot_free_set[rsp_slot] = 1'b1;
    end
    if ((home_last && (slot_fwd_data_q[dat_slot] || !port_i.dat.poison)) ||
        (fwd_last && (slot_fwd_comp_q[dat_slot] || slot_hold_q[dat_slot]))) begin
      slot_free_set[dat_slot] = 1'b1;
    end
    slot_free_set |= rsv_begin;
  end

  logic rsp_credit;
  logic dat_credit;

  crw_credit_init #(
      .Depth(RspDepth)
  ) u_rsp_return (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (1'b1),
      .consumed_i(port_i.rsp_valid),
      .credit_o  (rsp_credit)
  );

  crw_credit_init #(
      .Depth(DatDepth)
  ) u_dat_return (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable_i  (1'b1),
      .consumed_i(port_i.dat_valid),
      .credit_o  (dat_credit)
  );

  always_comb begin
    port_o            = '0;
    port_o.req_valid  = req_valid_q;
    port_o.req        = req_q;
    port_o.dat_valid  = wdata_valid_i;
    port_o.dat        = wdata_i;
    port_o.rsp_credit = rsp_credit;
    port_o.dat_credit = dat_credit;
  end

  logic unused_port;
  assign unused_port = ^{req_count_unused, dat_count_unused, port_i.snp_valid, port_i.snp,
                         port_i.rsp_credit, port_i.rsp, port_i.dat, port_i.fwd_credit};

  // ===========================================================================
  // Controls of the read and write halves
  // ===========================================================================

  assign rd_take_valid_o = rd_take;
  assign rd_take_entry_o = rd_entry;
  assign fill_valid_o = fill_valid;
  assign fill_entry_o = fill_entry;
  assign fail_valid_o = fail_valid;
  assign fail_entry_o = fail_entry;
  assign wr_take_valid_o = wr_take;
  assign wr_take_slot_o = wr_entry;
  assign comp_valid_o = comp_valid;
  assign comp_burst_o = comp_burst;
  assign comp_err_o = comp_err;
  assign drop_valid_o = drop_valid;
  assign dbid_valid_o = dbid_valid;
  assign dbid_slot_o = dbid_slot;
  assign dat_credit_avail_o = dat_credit_avail;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_i.rsp_valid |-> port_i.rsp.op inside {RspComp, RspDbid} &&
      slot_valid_q[rsp_slot] &&
      (port_i.rsp.txn[TxnIdWidth-1:IssueWidth] == slot_gen_q[rsp_slot]) &&
      port_i.rsp.tgt == Node);
  a_dbid_for_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_dbid |-> slot_write_q[rsp_slot] && !slot_dbid_q[rsp_slot]);
  a_drop_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) drop_valid |-> comp_err);
  a_dat_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      port_i.dat_valid |-> port_i.dat.op == DatCompData && port_i.dat.tgt == Node &&
      (dat_current ? (slot_valid_q[dat_slot] && !slot_write_q[dat_slot]) :
                     (dat_reserved && dat_forward)));
  a_home_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      home_last |-> !slot_hold_q[dat_slot] && !slot_fwd_comp_q[dat_slot]);
  a_hold_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      (slot_hold_q & ~(slot_valid_q & (~rsv_room | slot_free_set))) == '0);
  a_never_snooped :
  assert property (@(posedge clk) disable iff (!rst_n) !port_i.snp_valid);
  a_issue_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> !slot_valid_q[issue_slot]);
  for (genvar slot = 0; slot < IssueSlots; slot++) begin : g_slot_check
    a_issue_new_line :
    assert property (@(posedge clk) disable iff (!rst_n)
        issue && slot_valid_q[slot] |-> slot_line_q[slot] != issue_line);
    for (genvar other = slot + 1; other < IssueSlots; other++) begin : g_pair
      a_one_request_per_line :
      assert property (@(posedge clk) disable iff (!rst_n)
          slot_valid_q[slot] && slot_valid_q[other] |-> slot_line_q[slot] != slot_line_q[other]);
    end
  end

  if (PerSlice != 2 || Cfg.NumSlices != 2 ** $clog2(
          Cfg.NumSlices
      ) || IssueSlots != 2 ** IssueWidth || IssueSlots * 4 > 2 ** TxnIdWidth) begin : g_bad_cfg
    $error("crw_io_issue: expects two I/O trackers per bridge in every slice and spare txn bits");
  end

endmodule
