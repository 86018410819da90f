// =============================================================================
// crw_slice_props.sv : Slice properties bound into every crw_slice
// =============================================================================

module crw_slice_props
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg         = CrwCfgFull,
    parameter  type         slice_in_t  = crw_pkg::slice_in_t,
    parameter  type         slice_out_t = crw_pkg::slice_out_t,
    parameter  type         axi_req_t   = crw_pkg::axi_req_t,
    parameter  type         axi_rsp_t   = crw_pkg::axi_rsp_t,
    // Cycles from the last event of a request's line to its completion, which
    // may include a snoop timeout of another line's victim, and after a silent
    // forwarding owner the wait of up to 2,048 cycles for the read's CompAck
    parameter  int unsigned Bound       = Cfg.SnpTimeout + 2000,
    localparam int unsigned NumTrk      = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumVic      = Cfg.TrkVic,
    localparam int unsigned NumAck      = Cfg.AckWait
) (
    input logic                          clk,
    input logic                          rst_n,
    input logic       [SliceIdWidth-1:0] slice_id_i,
    input slice_in_t                     link_in_i,
    input slice_out_t                    link_out_i,
    input axi_req_t                      mem_req_i,
    input axi_rsp_t                      mem_rsp_i,
    input ras_ctl_t                      ras_ctl_i,
    input slice_sts_t                    sts_i
);

  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;
  localparam int unsigned NumReq = MaxCores + MaxIo;
  localparam int unsigned NumSlots = NumReq << TxnIdWidth;
  localparam int unsigned SetWidth = $clog2(Cfg.SfSets);
  localparam int unsigned TagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned CodeWidth = TagWidth + crw_ecc_pkg::secded_check_bits(TagWidth);
  localparam int unsigned StateWidth = $bits(sf_state_t);
  localparam int unsigned EntryWidth = CodeWidth + StateWidth + 1;
  localparam int unsigned Ways = Cfg.SfWays;

  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [NumTrk-1:0] trk_vec_t;

  // Tracker entry states, as crw_trk_entry encodes them
  localparam logic [3:0] TrkFree = 4'd0;
  localparam logic [3:0] TrkLink = 4'd1;
  localparam logic [3:0] TrkWait = 4'd2;

  // ===========================================================================
  // Classes of requests and passes
  // ===========================================================================

  function automatic pool_e pool_of(req_op_e op);
    return ((op == ReqWriteBack) || (op == ReqEvictClean)) ? PoolWb : PoolGen;
  endfunction

  function automatic logic read_op(req_op_e op);
    return op inside {ReqReadShared, ReqReadUnique, ReqCleanUnique};
  endfunction

  function automatic logic write_unique_op(req_op_e op);
    return op inside {ReqWriteUniqueFull, ReqWriteUniquePtl};
  endfunction

  // Victim-pool work with a place in its line's order, and maintenance work,
  // for which a WriteBack or EvictClean that was sent DBID has passed
  function automatic logic line_kind(mnt_pass_e kind);
    return kind inside {MntPassNone, MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  function automatic logic mnt_order(mnt_pass_e kind);
    return kind inside {MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  function automatic int unsigned slot_of(node_id_t src, txn_id_t txn);
    return (int'(src) << TxnIdWidth) | int'(txn);
  endfunction

  // ===========================================================================
  // Slice state read through the hierarchy
  // ===========================================================================

  logic       [       3:0] trk_state     [NumTrk];
  line_addr_t              trk_line      [NumTrk];
  trk_vec_t                trk_busy;
  trk_vec_t                trk_passed;
  trk_vec_t                trk_dbid;
  trk_vec_t                trk_iss;
  trk_vec_t                trk_vic_alloc;
  trk_vec_t                trk_mnt_alloc;
  logic                    trk_acc_valid;
  dbid_t                   trk_acc_idx;
  logic       [NumAck-1:0] ack_live;
  line_addr_t              ack_line      [NumAck];
  mnt_pass_e               vic_kind      [NumVic];
  core_vec_t               vic_tgt       [NumVic];
  line_addr_t              vic_new       [NumVic];

  for (genvar i = 0; i < NumTrk; i++) begin : g_trk
    assign trk_state[i] = u_trk.u_state.g_entry[i].u_entry.state_q;
    assign trk_line[i]  = u_trk.line_vec[i];
  end

  for (genvar k = 0; k < NumAck; k++) begin : g_ack
    assign ack_line[k] = u_trk.u_queue.u_ackw.line_q[k];
  end

  for (genvar k = 0; k < NumVic; k++) begin : g_vic
    assign vic_kind[k] = u_trk.u_vic.vic_kind_q[k];
    assign vic_tgt[k]  = u_trk.u_vic.vic_tgt_q[k];
    assign vic_new[k]  = u_trk.vic_alloc_line[k];
  end

  assign trk_busy      = u_trk.busy_vec;
  assign trk_passed    = u_trk.passed_vec;
  assign trk_dbid      = u_trk.dbid_sent_vec;
  assign trk_iss       = u_trk.iss_vec;
  assign trk_vic_alloc = u_trk.vic_alloc_vec;
  assign trk_mnt_alloc = u_trk.mnt_alloc_vec;
  assign trk_acc_valid = u_trk.acc_valid;
  assign trk_acc_idx   = u_trk.acc_idx;
  assign ack_live      = u_trk.u_queue.u_ackw.valid_q;

  // Filter row write, and passes that found a double-bit tag error
  logic                          sf_write;
  sf_set_t                       sf_write_set;
  logic    [Ways*EntryWidth-1:0] sf_write_row;
  logic                          sf_ue_found;
  sf_set_t                       sf_ue_set;

  assign sf_write     = u_sf.u_set.ram_req && u_sf.u_set.ram_we && !u_sf.init_valid_i;
  assign sf_write_set = sf_set_t'(u_sf.u_set.ram_addr);
  assign sf_write_row = u_sf.u_set.ram_wdata;
  assign sf_ue_found  = u_sf.p3_valid_q && (u_sf.u_set.p3_ue_q != '0);
  assign sf_ue_set    = sf_set_t'(u_sf.p3_set_q);

  // ===========================================================================
  // Filter entries, as the pipeline wrote them
  // ===========================================================================

  // Rows are kept as written, because the array model writes with a blocking
  // assignment that races with this module at the clock edge. A bit flip that a
  // pass has not yet found is not seen, and a pass that finds one writes the row
  // back repaired or in its safe form.
  typedef logic [Ways*EntryWidth-1:0] row_t;

  row_t sf_rows[sf_set_t];

  function automatic row_t row_of(sf_set_t set);
    return sf_rows.exists(set) ? sf_rows[set] : '0;
  endfunction

  function automatic logic entry_valid(entry_t entry);
    sf_state_t state;
    state = entry[EntryWidth-1-:StateWidth];
    return state.presence != '0;
  endfunction

  function automatic line_addr_t entry_line(entry_t entry, sf_set_t set);
    return line_addr_t'({entry[TagWidth-1:0], set[SetWidth-1:0]});
  endfunction

  function automatic logic filter_covers(line_addr_t line, int unsigned core);
    row_t      row;
    entry_t    entry;
    sf_state_t state;
    row = row_of(sf_set_t'(line[SetWidth-1:0]));
    for (int w = 0; w < Ways; w++) begin
      entry = row[w*EntryWidth+:EntryWidth];
      state = entry[EntryWidth-1-:StateWidth];
      if ((entry[TagWidth-1:0] == tag_t'(line >> SetWidth)) && (state.presence != '0) &&
          (state.presence[core] || (state.own == SfOwnUnknown))) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A victim parked on a node keeps its targets there, and the node's line is the victim's
  function automatic logic victim_covers(line_addr_t line, int unsigned core);
    for (int k = 0; k < NumVic; k++) begin
      if (trk_busy[VicBase+k] && (trk_line[VicBase+k] == line) && vic_tgt[k][core]) return 1'b1;
    end
    for (int n = 0; n < NumTrk + NumAck; n++) begin
      if (u_trk.u_vic.park_q[n] && (u_trk.node_line[n] == line) && u_trk.u_vic.rec_tgt_q[n][core])
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic snoop_covers(line_addr_t line, int unsigned core);
    for (int t = 0; t < NumTrk; t++) begin
      if (u_snp.active_q[t] && u_snp.pend_q[t][core] && (u_snp.line_q[t] == line)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic covered(line_addr_t line, int unsigned core);
    return filter_covers(line, core) || victim_covers(line, core) || snoop_covers(line, core);
  endfunction

  // ===========================================================================
  // Bookkeeping from the ports
  // ===========================================================================

  typedef enum logic [2:0] {
    SlotIdle    = 3'd0,
    SlotPend    = 3'd1,
    SlotRetried = 3'd2,
    SlotAck     = 3'd3,
    SlotData    = 3'd4,
    SlotLost    = 3'd5
  } slot_e;

  // One request per requester and txn. A forwarded read whose CompAck came
  // before the owner's SnpResp may have its txn reused, and it waits as a ghost.
  // A read whose forwarding owner went silent before its SnpResp is completed
  // by its CompAck, which the requester sends only for a forward it received.
  typedef struct packed {
    slot_e      st;
    req_op_e    op;
    line_addr_t line;
    logic       dbid_seen;
    logic       wdata_seen;
    logic       ack_seen;
    logic       fwd_seen;
    logic       fwd_lost;
    logic [7:0] gen;
    logic       ghost;
    logic [7:0] ghost_gen;
  } slot_t;

  typedef struct packed {
    line_addr_t line;
    snp_op_e    op;
    node_id_t   fwd_tgt;
    txn_id_t    fwd_txn;
    logic [7:0] fwd_gen;
    core_idx_t  fwd_src;
    logic       fwd_open;
  } snp_rec_t;

  slot_t                              slot         [       NumSlots];
  snp_rec_t                           snp_rec      [ 1 << DbidWidth];
  line_addr_t                         rd_line      [1 << AxiIdWidth];
  line_addr_t                         wr_line      [1 << AxiIdWidth];
  core_vec_t                          holders      [    line_addr_t];
  core_vec_t                          evicted      [    line_addr_t];
  line_addr_t                         check_q      [              $];
  core_vec_t                          disabled_q;

  // Requests waiting for their completion, by tracker
  // Accepted requests not yet completed, by slot, and ghosts past NumSlots
  int unsigned                        wait_age     [int unsigned];
  line_addr_t                         wait_line    [int unsigned];
  int unsigned                        gap_max;
  int unsigned                        bound;
  int                                 trace_slice;
  bit                                 txn_check;
  bit                                 stray_ack_ok;

  // CompAcks owed by index, from the completions that name an entry. Keyed by
  // index rather than by requester and txn, so they hold with txn reuse too. A
  // read that passes after its core was disabled and enabled again ends at its
  // pass, so the CompAcks of a core that was ever disabled are not checked.
  logic        [(1 << DbidWidth)-1:0] owe_valid;
  node_id_t                           owe_src      [ 1 << DbidWidth];
  txn_id_t                            owe_txn      [ 1 << DbidWidth];
  core_vec_t                          was_disabled;

  function automatic logic ack_checked(node_id_t src);
    return (src < node_id_t'(MaxCores)) && !was_disabled[src[CoreIdxWidth-1:0]];
  endfunction

  function automatic void owe(dbid_t dbid, node_id_t src, txn_id_t txn);
    if (owe_valid[dbid] && ack_checked(
            owe_src[dbid]
        ) && ((owe_src[dbid] != src) || (owe_txn[dbid] != txn))) begin
      fail(FailAck, $sformatf(
           "index %0d named for node %0d txn %0d while node %0d txn %0d owes its CompAck",
           dbid,
           src,
           txn,
           owe_src[dbid],
           owe_txn[dbid]
           ), '0, int'(src));
    end
    owe_valid[dbid] = 1'b1;
    owe_src[dbid]   = src;
    owe_txn[dbid]   = txn;
  endfunction

  // A test that reuses a txn on purpose, to see the home log it, turns off the
  // checks keyed by requester and txn (reuse and one completion per request)
  // with +slice_props_reuse_ok, because two requests then share one key.
  initial begin
    txn_check = !$test$plusargs("slice_props_reuse_ok");
    // A test that sends CompAcks for indexes that owe none, to see the home
    // log them, keeps the check for indexes that do owe one
    stray_ack_ok = $test$plusargs("slice_props_stray_ack_ok");
    bound = Bound;
    void'($value$plusargs("slice_bound=%d", bound));
    trace_slice = -1;
    void'($value$plusargs("slice_props_trace=%d", trace_slice));
  end

  // Line order state
  logic        [NumTrk-1:0] active_q;
  logic        [NumAck-1:0] ack_q;
  logic        [NumVic-1:0] vic_issued;
  trk_vec_t                 ahead_pass       [NumVic];
  trk_vec_t                 ahead_dbid       [NumVic];

  // Failures, one flag per property and the line or request that failed
  logic                     fail_active_q;
  logic                     fail_vic_after_q;
  logic                     fail_vic_ahead_q;
  logic                     fail_superset_q;
  logic                     fail_comp_q;
  logic                     fail_txn_q;
  logic                     fail_ack_q;
  logic                     fail_bound_q;
  line_addr_t               fail_line_q;
  int unsigned              fail_core_q;
  string                    fail_text_q;

  core_vec_t                disabled;
  logic                     req_in;

  assign disabled = ras_ctl_i.snp_disabled | sts_i.snp_disable_set;

  function automatic logic from_disabled(node_id_t src);
    return (src < node_id_t'(MaxCores)) && disabled[src[CoreIdxWidth-1:0]];
  endfunction

  assign req_in = link_in_i.req_valid && !from_disabled(link_in_i.req.src);

  // Holders of a line, from grants, snoop answers and evictions
  function automatic void hold(line_addr_t line, node_id_t core, logic held);
    core_vec_t cores;
    if (core >= node_id_t'(MaxCores)) return;
    cores = holders.exists(line) ? holders[line] : '0;
    cores[core[CoreIdxWidth-1:0]] = held;
    if (cores == '0) begin
      if (holders.exists(line)) holders.delete(line);
    end else begin
      holders[line] = cores;
    end
  endfunction

  // A core whose last request of the line was an EvictClean holds I
  function automatic logic evicted_by(line_addr_t line, node_id_t core);
    if (core >= node_id_t'(MaxCores) || !evicted.exists(line)) return 1'b0;
    return evicted[line][core[CoreIdxWidth-1:0]];
  endfunction

  // Resets the waits of the requests of one line
  function automatic void touch(line_addr_t line);
    foreach (wait_age[t]) begin
      if (wait_line[t] == line) wait_age[t] = 0;
    end
  endfunction

  typedef enum int unsigned {
    FailActive,
    FailVicAfter,
    FailVicAhead,
    FailSuperset,
    FailComp,
    FailTxn,
    FailAck,
    FailBound
  } fail_e;

  function automatic void fail(fail_e kind, string text, line_addr_t line, int unsigned core);
    case (kind)
      FailActive:   fail_active_q = 1'b1;
      FailVicAfter: fail_vic_after_q = 1'b1;
      FailVicAhead: fail_vic_ahead_q = 1'b1;
      FailSuperset: fail_superset_q = 1'b1;
      FailComp:     fail_comp_q = 1'b1;
      FailTxn:      fail_txn_q = 1'b1;
      FailAck:      fail_ack_q = 1'b1;
      default:      fail_bound_q = 1'b1;
    endcase
    fail_text_q = text;
    fail_line_q = line;
    fail_core_q = core;
  endfunction

  // Event trace of one slice, for diagnosis
  function automatic void note(string text);
    if (int'(slice_id_i) == trace_slice)
      $display("[%0t] slice %0d props: %s", $time, slice_id_i, text);
  endfunction

  // Ends the wait of a request at its completion
  function automatic void stop_wait(int unsigned key);
    if (wait_age.exists(key)) begin
      if (wait_age[key] > gap_max) gap_max = wait_age[key];
      wait_age.delete(key);
      wait_line.delete(key);
    end
  endfunction

  function automatic void completed(int unsigned index);
    stop_wait(index);
    if (slot[index].ack_seen || !read_op(slot[index].op)) begin
      slot[index].st = SlotIdle;
    end else begin
      slot[index].st = SlotAck;
    end
  endfunction

  // The owner asked to forward went silent before its SnpResp. A requester
  // that has sent its CompAck received the forward. One that has not is
  // completed by its CompAck if it then sends one, or by the home's CompData.
  function automatic void forward_lost(snp_rec_t rec);
    int unsigned index;
    if (int'(rec.fwd_tgt) >= NumReq || from_disabled(rec.fwd_tgt)) return;
    index = slot_of(rec.fwd_tgt, rec.fwd_txn);
    if (slot[index].ghost && slot[index].ghost_gen == rec.fwd_gen) begin
      slot[index].ghost = 1'b0;
      stop_wait(index + NumSlots);
    end else if (slot[index].st == SlotPend && slot[index].gen == rec.fwd_gen &&
                 !slot[index].fwd_seen && read_op(slot[index].op)) begin
      if (slot[index].ack_seen) completed(index);
      else slot[index].fwd_lost = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Per-cycle checks and updates
  // ===========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NumSlots; s++) slot[s] = '0;
      for (int t = 0; t < (1 << DbidWidth); t++) snp_rec[t] = '0;
      holders.delete();
      evicted.delete();
      check_q.delete();
      sf_rows.delete();
      disabled_q = '0;
      wait_age.delete();
      wait_line.delete();
      gap_max          = 0;
      active_q         = '0;
      ack_q            = '0;
      vic_issued       = '0;
      fail_active_q    = 1'b0;
      fail_vic_after_q = 1'b0;
      fail_vic_ahead_q = 1'b0;
      fail_superset_q  = 1'b0;
      fail_comp_q      = 1'b0;
      fail_txn_q       = 1'b0;
      fail_ack_q       = 1'b0;
      fail_bound_q     = 1'b0;
      owe_valid        = '0;
      was_disabled     = '0;
    end else begin
      fail_active_q    = 1'b0;
      fail_vic_after_q = 1'b0;
      fail_vic_ahead_q = 1'b0;
      fail_superset_q  = 1'b0;
      fail_comp_q      = 1'b0;
      fail_txn_q       = 1'b0;
      fail_ack_q       = 1'b0;
      fail_bound_q     = 1'b0;

      // -----------------------------------------------------------------------
      // 2. Superset on the lines queued in the last cycle
      // -----------------------------------------------------------------------

      while (check_q.size() != 0) begin
        line_addr_t line;
        line = check_q.pop_front();
        if (holders.exists(line)) begin
          for (int c = 0; c < MaxCores; c++) begin
            if (holders[line][c] && !covered(line, c)) begin
              fail(FailSuperset, "held line not recorded", line, c);
            end
          end
        end
      end

      // -----------------------------------------------------------------------
      // Disabled cores: their requests and lines are no longer followed
      // -----------------------------------------------------------------------

      if (disabled != disabled_q) begin
        foreach (wait_age[key]) wait_age[key] = 0;
        was_disabled = was_disabled | disabled;
        for (int d = 0; d < (1 << DbidWidth); d++) begin
          if (owe_valid[d] && from_disabled(owe_src[d])) owe_valid[d] = 1'b0;
        end
        for (int c = 0; c < MaxCores; c++) begin
          if (disabled[c] && !disabled_q[c]) begin
            for (int txn = 0; txn < (1 << TxnIdWidth); txn++) begin
              int unsigned index;
              index = slot_of(node_id_t'(c), txn_id_t'(txn));
              stop_wait(index);
              stop_wait(index + NumSlots);
              if (slot[index].st != SlotIdle) slot[index].st = SlotLost;
              slot[index].ghost = 1'b0;
            end
            foreach (holders[line]) begin
              core_vec_t cores;
              cores = holders[line];
              cores[c] = 1'b0;
              holders[line] = cores;
            end
            for (int t = 0; t < (1 << DbidWidth); t++) begin
              if (snp_rec[t].fwd_open && (snp_rec[t].fwd_src == core_idx_t'(c))) begin
                snp_rec[t].fwd_open = 1'b0;
                forward_lost(snp_rec[t]);
              end
            end
          end
        end
        disabled_q = disabled;
      end

      // A filter entry lost to a double-bit tag error leaves its holders unrecorded
      if (sf_ue_found) begin
        foreach (holders[line]) begin
          if (line[SetWidth-1:0] == sf_ue_set[SetWidth-1:0]) holders[line] = '0;
        end
      end

      // -----------------------------------------------------------------------
      // 3. Requests accepted and retried
      // -----------------------------------------------------------------------

      if (req_in) begin
        int unsigned index;
        slot_t       entry;
        index = slot_of(link_in_i.req.src, link_in_i.req.txn);
        entry = slot[index];
        if (entry.st == SlotPend && entry.ack_seen && read_op(entry.op)) begin
          entry.ghost     = 1'b1;
          entry.ghost_gen = entry.gen;
          if (wait_age.exists(index)) begin
            wait_age[index+NumSlots]  = wait_age[index];
            wait_line[index+NumSlots] = wait_line[index];
          end
        end else if (entry.st == SlotPend) begin
          // A request may overtake the WriteData or CompAck that freed its txn, but never
          // the completion
          fail(FailTxn, "request reuses the txn of an outstanding request",
               link_in_i.req.addr[AddrWidth-1:LineOffWidth], int'(link_in_i.req.src));
        end
        if (entry.st != SlotRetried) entry.gen = entry.gen + 8'd1;
        entry.st         = SlotPend;
        entry.op         = link_in_i.req.op;
        entry.line       = link_in_i.req.addr[AddrWidth-1:LineOffWidth];
        entry.dbid_seen  = 1'b0;
        entry.wdata_seen = 1'b0;
        entry.ack_seen   = 1'b0;
        entry.fwd_seen   = 1'b0;
        entry.fwd_lost   = 1'b0;
        if (link_out_i.rej_valid) begin
          entry.st = SlotRetried;
        end else begin
          wait_age[index]  = 0;
          wait_line[index] = entry.line;
        end
        note($sformatf(
             "REQ node %0d txn %0d op %s line %h %s %0d",
             link_in_i.req.src,
             link_in_i.req.txn,
             entry.op.name(),
             entry.line,
             (entry.st == SlotRetried) ? "retried, tracker" : "tracker",
             trk_acc_idx
             ));
        slot[index] = entry;
        // The clean line leaves with the EvictClean. A SnpResp or forward of the line that
        // arrives after the EvictClean was sent ahead of it on another channel, so it leaves
        // no holder. A WriteBack keeps its line in the core's buffer until the DBID.
        if (entry.op == ReqEvictClean) hold(entry.line, link_in_i.req.src, 1'b0);
        if (link_in_i.req.src < node_id_t'(MaxCores)) begin
          core_vec_t cores;
          cores = evicted.exists(entry.line) ? evicted[entry.line] : '0;
          cores[link_in_i.req.src[CoreIdxWidth-1:0]] = (entry.op == ReqEvictClean);
          if (cores == '0) evicted.delete(entry.line);
          else evicted[entry.line] = cores;
        end
      end

      // -----------------------------------------------------------------------
      // Snoops, their answers and forwarded completions
      // -----------------------------------------------------------------------

      if (link_out_i.snp_valid) begin
        snp_flit_t flit;
        flit = link_out_i.snp.flit;
        snp_rec[flit.htid].line = flit.addr[AddrWidth-1:LineOffWidth];
        snp_rec[flit.htid].op = flit.op;
        snp_rec[flit.htid].fwd_tgt = flit.fwd ? flit.fwd_tgt : node_id_t'('1);
        snp_rec[flit.htid].fwd_txn = flit.fwd_txn;
        snp_rec[flit.htid].fwd_gen = (flit.fwd && int'(flit.fwd_tgt) < NumReq) ?
            slot[slot_of(flit.fwd_tgt, flit.fwd_txn)].gen : 8'd0;
        snp_rec[flit.htid].fwd_open = flit.fwd && int'(flit.fwd_tgt) < NumReq;
        snp_rec[flit.htid].fwd_src = '0;
        for (int c = MaxCores - 1; c >= 0; c--) begin
          if (link_out_i.snp.targets[c]) snp_rec[flit.htid].fwd_src = core_idx_t'(c);
        end
        if (flit.fwd && !from_disabled(flit.fwd_tgt) && (flit.fwd_tgt < node_id_t'(MaxCores))) begin
          owe(flit.htid, flit.fwd_tgt, flit.fwd_txn);
        end
      end

      if (link_in_i.rsp_valid && (link_in_i.rsp.op == RspSnpResp) && !from_disabled(
              link_in_i.rsp.src
          )) begin
        snp_rec_t rec;
        logic     stale;
        rec   = snp_rec[link_in_i.rsp.dbid];
        stale = evicted_by(rec.line, link_in_i.rsp.src);
        snp_rec[link_in_i.rsp.dbid].fwd_open = 1'b0;
        note($sformatf(
             "SnpResp node %0d htid %0d state %s fwded %0d line %h%s",
             link_in_i.rsp.src,
             link_in_i.rsp.dbid,
             link_in_i.rsp.state.name(),
             link_in_i.rsp.fwded,
             rec.line,
             stale ? " after its EvictClean" : ""
             ));
        touch(rec.line);
        if (link_in_i.rsp.state == StI || stale) begin
          hold(rec.line, link_in_i.rsp.src, 1'b0);
        end else begin
          hold(rec.line, link_in_i.rsp.src, 1'b1);
          check_q.push_back(rec.line);
        end
        if (link_in_i.rsp.fwded) begin
          int unsigned index;
          logic        found;
          found = 1'b0;
          if (int'(rec.fwd_tgt) < NumReq && !from_disabled(rec.fwd_tgt)) begin
            index = slot_of(rec.fwd_tgt, rec.fwd_txn);
            if (slot[index].ghost && slot[index].ghost_gen == rec.fwd_gen) begin
              found = 1'b1;
              slot[index].ghost = 1'b0;
              stop_wait(index + NumSlots);
            end else if (slot[index].st == SlotPend && slot[index].gen == rec.fwd_gen &&
                         !slot[index].fwd_seen &&
                         (read_op(
                    slot[index].op
                ) || slot[index].op == ReqReadOnce)) begin
              found = 1'b1;
              slot[index].fwd_seen = 1'b1;
              if (read_op(slot[index].op)) begin
                completed(index);
              end
            end
            if (found && rec.op != SnpOnce && !evicted_by(rec.line, rec.fwd_tgt)) begin
              hold(rec.line, rec.fwd_tgt, 1'b1);
              check_q.push_back(rec.line);
            end
          end else begin
            found = from_disabled(rec.fwd_tgt);
          end
          if (!found) begin
            fail(FailComp, "forwarded CompData for no outstanding request", rec.line,
                 int'(rec.fwd_tgt));
          end
        end
      end

      if (link_in_i.dat_valid && (link_in_i.dat.op == DatSnpRespData) && link_in_i.dat.last &&
          !from_disabled(
              link_in_i.dat.src
          )) begin
        touch(snp_rec[link_in_i.dat.dbid].line);
      end

      // -----------------------------------------------------------------------
      // 3. Completions from the slice
      // -----------------------------------------------------------------------

      if (link_out_i.rsp_valid && (link_out_i.rsp.op == RspComp) &&
          (link_out_i.rsp.tgt < node_id_t'(MaxCores)) && !from_disabled(
              link_out_i.rsp.tgt
          ) && (link_out_i.rsp.state == StE) && (link_out_i.rsp.err == RespOk)) begin
        owe(link_out_i.rsp.dbid, link_out_i.rsp.tgt, link_out_i.rsp.txn);
      end

      if (link_out_i.rsp_valid && (link_out_i.rsp.op inside {RspComp, RspDbid}) &&
          int'(link_out_i.rsp.tgt) < NumReq && !from_disabled(
              link_out_i.rsp.tgt
          )) begin
        int unsigned index;
        slot_t       entry;
        logic        ok;
        index = slot_of(link_out_i.rsp.tgt, link_out_i.rsp.txn);
        entry = slot[index];
        ok    = (entry.st == SlotPend);
        note($sformatf(
             "%s node %0d txn %0d dbid %0d slot %s",
             link_out_i.rsp.op.name(),
             link_out_i.rsp.tgt,
             link_out_i.rsp.txn,
             link_out_i.rsp.dbid,
             entry.st.name()
             ));
        if (ok && link_out_i.rsp.op == RspDbid) begin
          ok = !entry.dbid_seen && (entry.op inside {ReqWriteBack, ReqEvictClean, ReqAtomic,
                                                     ReqWriteUniqueFull, ReqWriteUniquePtl});
          slot[index].dbid_seen = 1'b1;
          if (ok && entry.op inside {ReqWriteBack, ReqEvictClean}) begin
            completed(index);
            slot[index].st = SlotData;
            // The line is I at the core from the DBID of its WriteBack
            hold(entry.line, link_out_i.rsp.tgt, 1'b0);
          end
        end else if (ok) begin
          if (link_out_i.rsp.err == RespErr) begin
            ok = !write_unique_op(entry.op) || !entry.dbid_seen;
          end else if (entry.op == ReqCleanUnique) begin
            ok = (link_out_i.rsp.state == StE);
          end else if (entry.op == ReqReadOnce) begin
            ok = entry.fwd_seen;
          end else if (write_unique_op(entry.op)) begin
            ok = entry.dbid_seen && entry.wdata_seen;
          end else begin
            ok = (entry.op == ReqEvictClean);
          end
          if (ok) begin
            completed(index);
            if (entry.op == ReqCleanUnique && link_out_i.rsp.err != RespErr) begin
              hold(entry.line, link_out_i.rsp.tgt, 1'b1);
              check_q.push_back(entry.line);
            end
          end
        end
        if (!ok) begin
          fail(FailComp,
               (link_out_i.rsp.op == RspDbid) ? "DBID for no request that takes one"
                                                          : "Comp for no request that takes one",
               entry.line, int'(link_out_i.rsp.tgt));
        end
      end

      if (link_out_i.dat_valid && (link_out_i.dat.op == DatCompData) && link_out_i.dat.last &&
          link_out_i.dat.beat && (link_out_i.dat.tgt < node_id_t'(MaxCores)) &&
          !from_disabled(
              link_out_i.dat.tgt
          )) begin
        owe(link_out_i.dat.dbid, link_out_i.dat.tgt, link_out_i.dat.txn);
      end

      if (link_out_i.dat_valid && (link_out_i.dat.op == DatCompData) &&
          int'(link_out_i.dat.tgt) < NumReq && !from_disabled(
              link_out_i.dat.tgt
          )) begin
        int unsigned index;
        slot_t       entry;
        index = slot_of(link_out_i.dat.tgt, link_out_i.dat.txn);
        entry = slot[index];
        note($sformatf(
             "CompData node %0d txn %0d dbid %0d beat %0d slot %s",
             link_out_i.dat.tgt,
             link_out_i.dat.txn,
             link_out_i.dat.dbid,
             link_out_i.dat.beat,
             entry.st.name()
             ));
        if (!(entry.st == SlotPend && !entry.fwd_seen && (read_op(
                entry.op
            ) || entry.op inside {ReqAtomic, ReqReadOnce}))) begin
          fail(FailComp, "CompData for no outstanding request", entry.line,
               int'(link_out_i.dat.tgt));
        end else begin
          if (read_op(entry.op) && link_out_i.dat.state != StI) begin
            hold(entry.line, link_out_i.dat.tgt, 1'b1);
            check_q.push_back(entry.line);
          end
          if (link_out_i.dat.last) completed(index);
        end
      end

      // -----------------------------------------------------------------------
      // CompAck and WriteData
      // -----------------------------------------------------------------------

      if (link_in_i.rsp_valid && (link_in_i.rsp.op == RspCompAck) && !from_disabled(
              link_in_i.rsp.src
          ) && int'(link_in_i.rsp.src) < NumReq) begin
        int unsigned index;
        index = slot_of(link_in_i.rsp.src, link_in_i.rsp.txn);
        note($sformatf(
             "CompAck node %0d txn %0d slot %s",
             link_in_i.rsp.src,
             link_in_i.rsp.txn,
             slot[index].st.name()
             ));
        if (slot[index].st inside {SlotAck, SlotPend}) begin
          touch(slot[index].line);
        end
        if (ack_checked(
                link_in_i.rsp.src
            ) && (owe_valid[link_in_i.rsp.dbid] ?
                  ((owe_src[link_in_i.rsp.dbid] != link_in_i.rsp.src) ||
                   (owe_txn[link_in_i.rsp.dbid] != link_in_i.rsp.txn)) : !stray_ack_ok)) begin
          fail(FailAck, $sformatf(
               "CompAck of node %0d txn %0d names index %0d, which owes it none",
               link_in_i.rsp.src,
               link_in_i.rsp.txn,
               link_in_i.rsp.dbid
               ), slot[index].line, int'(link_in_i.rsp.src));
        end
        owe_valid[link_in_i.rsp.dbid] = 1'b0;
        if (slot[index].st == SlotAck) begin
          slot[index].st = SlotIdle;
        end else if (slot[index].st == SlotPend && read_op(slot[index].op)) begin
          slot[index].ack_seen = 1'b1;
          if (slot[index].fwd_lost) completed(index);
        end
      end

      if (link_in_i.dat_valid && (link_in_i.dat.op == DatWriteData) && link_in_i.dat.last &&
          !from_disabled(
              link_in_i.dat.src
          ) && int'(link_in_i.dat.src) < NumReq) begin
        int unsigned index;
        index = slot_of(link_in_i.dat.src, link_in_i.dat.txn);
        note($sformatf(
             "WriteData node %0d txn %0d slot %s",
             link_in_i.dat.src,
             link_in_i.dat.txn,
             slot[index].st.name()
             ));
        if (slot[index].st inside {SlotData, SlotPend}) touch(slot[index].line);
        if (slot[index].st == SlotData) begin
          slot[index].st = SlotIdle;
        end else if (slot[index].st == SlotPend) begin
          slot[index].wdata_seen = 1'b1;
        end
      end

      // -----------------------------------------------------------------------
      // Memory events of a line
      // -----------------------------------------------------------------------

      if (mem_req_i.ar_valid && mem_rsp_i.ar_ready) begin
        rd_line[mem_req_i.ar.id] = mem_req_i.ar.addr[AddrWidth-1:LineOffWidth];
        touch(rd_line[mem_req_i.ar.id]);
      end
      if (mem_rsp_i.r_valid && mem_req_i.r_ready && mem_rsp_i.r.last) begin
        touch(rd_line[mem_rsp_i.r.id]);
      end
      if (mem_req_i.aw_valid && mem_rsp_i.aw_ready) begin
        wr_line[mem_req_i.aw.id] = mem_req_i.aw.addr[AddrWidth-1:LineOffWidth];
        touch(wr_line[mem_req_i.aw.id]);
      end
      if (mem_rsp_i.b_valid && mem_req_i.b_ready) begin
        touch(wr_line[mem_rsp_i.b.id]);
      end

      // -----------------------------------------------------------------------
      // 4. Completion bound
      // -----------------------------------------------------------------------

      begin
        int unsigned late[$];
        foreach (wait_age[key]) begin
          wait_age[key] = wait_age[key] + 1;
          if (wait_age[key] > bound) begin
            fail(FailBound, "request not completed within the bound", wait_line[key],
                 (key % NumSlots) >> TxnIdWidth);
            late.push_back(key);
          end
        end
        foreach (late[index]) begin
          wait_age.delete(late[index]);
          wait_line.delete(late[index]);
        end
      end

      // -----------------------------------------------------------------------
      // 2. Filter rows written: lines whose entry changed are checked next cycle
      // -----------------------------------------------------------------------

      if (sf_write) begin
        row_t   old_row;
        entry_t old_entry;
        entry_t new_entry;
        old_row = row_of(sf_write_set);
        sf_rows[sf_write_set] = sf_write_row;
        for (int w = 0; w < Ways; w++) begin
          old_entry = old_row[w*EntryWidth+:EntryWidth];
          new_entry = sf_write_row[w*EntryWidth+:EntryWidth];
          if (old_entry != new_entry) begin
            if (entry_valid(old_entry)) check_q.push_back(entry_line(old_entry, sf_write_set));
            if (entry_valid(new_entry)) check_q.push_back(entry_line(new_entry, sf_write_set));
          end
        end
      end

      // A victim tracker that frees no longer covers its targets
      for (int k = 0; k < NumVic; k++) begin
        if (trk_busy[VicBase+k] && u_trk.free_vec[VicBase+k]) begin
          check_q.push_back(trk_line[VicBase+k]);
        end
      end

      // -----------------------------------------------------------------------
      // 1. One active transaction per line
      // -----------------------------------------------------------------------

      begin
        logic [NumTrk-1:0] active;
        for (int i = 0; i < NumTrk; i++) begin
          active[i] = (i < VicBase) && !(trk_state[i] inside {TrkFree, TrkLink, TrkWait});
        end
        for (int i = 0; i < NumTrk; i++) begin
          if (active[i] && !active_q[i]) begin
            for (int j = 0; j < NumTrk; j++) begin
              if (j != i && active[j] && trk_line[j] == trk_line[i]) begin
                fail(FailActive, "two trackers of one line active", trk_line[i], j);
              end
            end
            for (int k = 0; k < NumAck; k++) begin
              if (ack_live[k] && ack_line[k] == trk_line[i]) begin
                fail(FailActive, "tracker active beside a CompAck-wait entry", trk_line[i], i);
              end
            end
          end
        end
        for (int k = 0; k < NumAck; k++) begin
          if (ack_live[k] && !ack_q[k]) begin
            for (int j = 0; j < NumTrk; j++) begin
              if (active[j] && trk_line[j] == ack_line[k]) begin
                fail(FailActive, "CompAck-wait entry beside an active tracker", ack_line[k], j);
              end
            end
            for (int m = 0; m < NumAck; m++) begin
              if (m != k && ack_live[m] && ack_line[m] == ack_line[k]) begin
                fail(FailActive, "two CompAck-wait entries of one line", ack_line[k], m);
              end
            end
          end
        end
        active_q = active;
        ack_q    = ack_live;
      end

      // -----------------------------------------------------------------------
      // 1. Victim trackers after passed and ahead of unpassed trackers
      // -----------------------------------------------------------------------

      for (int k = 0; k < NumVic; k++) begin
        int unsigned vic;
        logic        ordered;
        logic        maint;
        vic     = VicBase + k;
        ordered = trk_busy[vic] && line_kind(vic_kind[k]);
        maint   = mnt_order(vic_kind[k]);
        if (trk_vic_alloc[vic] || trk_mnt_alloc[vic]) begin
          for (int i = 0; i < VicBase; i++) begin
            // A pass outcome or a DBID in the cycle of the allocation is ahead of the victim
            ahead_pass[k][i] = trk_busy[i] && trk_line[i] == vic_new[k] &&
                (trk_passed[i] || u_trk.res_vec[i]);
            ahead_dbid[k][i] = trk_busy[i] && trk_line[i] == vic_new[k] &&
                (trk_dbid[i] || u_trk.dbid_vec[i]);
          end
          vic_issued[k] = 1'b0;
        end else if (ordered) begin
          for (int i = 0; i < VicBase; i++) begin
            if (!trk_busy[i]) begin
              ahead_pass[k][i] = 1'b0;
              ahead_dbid[k][i] = 1'b0;
            end else if (trk_line[i] == trk_line[vic]) begin
              if (trk_passed[i] && !(ahead_pass[k][i] || (maint && ahead_dbid[k][i]))) begin
                fail(FailVicAhead, "tracker passed while a victim of its line was live",
                     trk_line[vic], i);
              end
              if (maint && trk_dbid[i] && !ahead_dbid[k][i]) begin
                fail(FailVicAhead, "DBID sent while a maintenance tracker of its line was live",
                     trk_line[vic], i);
              end
              if ((vic_issued[k] || trk_iss[vic]) && (trk_passed[i] || (maint && trk_dbid[i]))) begin
                fail(FailVicAfter, "victim pass beside a passed tracker of its line", trk_line[vic],
                     i);
              end
            end
          end
          for (int a = 0; a < NumAck; a++) begin
            if ((vic_issued[k] || trk_iss[vic]) && ack_live[a] && ack_line[a] == trk_line[vic]) begin
              fail(FailVicAfter, "victim pass beside a CompAck-wait entry of its line",
                   trk_line[vic], a);
            end
          end
          if (trk_iss[vic]) vic_issued[k] = 1'b1;
        end else if (!trk_busy[vic]) begin
          vic_issued[k] = 1'b0;
        end
      end
    end
  end

  final begin
    if (gap_max != 0) begin
      $display("crw_slice_props: slice %0d longest wait for a completion %0d cycles (bound %0d)",
               slice_id_i, gap_max, bound);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_one_active_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_active_q)
  else
    $error("slice %0d line %h: %s (node %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_victim_after_passed :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_vic_after_q)
  else
    $error("slice %0d line %h: %s (node %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_victim_ahead_of_unpassed :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_vic_ahead_q)
  else
    $error(
        "slice %0d line %h: %s (tracker %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q
    );
  a_filter_superset :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_superset_q)
  else
    $error("slice %0d line %h: %s (core %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_req_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
                   req_in |-> trk_acc_valid || link_out_i.rej_valid)
  else
    $error(
        "slice %0d: request of node %0d txn %0d neither accepted nor retried",
        slice_id_i,
        link_in_i.req.src,
        link_in_i.req.txn
    );
  a_retry_names_request :
  assert property (@(posedge clk) disable iff (!rst_n)
                   link_out_i.rej_valid |-> req_in && (link_out_i.rej.src == link_in_i.req.src) &&
                                            (link_out_i.rej.txn == link_in_i.req.txn) &&
                                            (link_out_i.rej.pool == pool_of(
      link_in_i.req.op
  )))
  else
    $error(
        "slice %0d: Retry of node %0d txn %0d names no request of this cycle",
        slice_id_i,
        link_out_i.rej.src,
        link_out_i.rej.txn
    );
  a_one_completion :
  assert property (@(posedge clk) disable iff (!rst_n) !(fail_comp_q && txn_check))
  else
    $error("slice %0d line %h: %s (node %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_txn_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(fail_txn_q && txn_check))
  else
    $error("slice %0d line %h: %s (node %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_compack_index :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_ack_q)
  else
    $error("slice %0d line %h: %s (node %0d)", slice_id_i, fail_line_q, fail_text_q, fail_core_q);
  a_completion_bound :
  assert property (@(posedge clk) disable iff (!rst_n) !fail_bound_q)
  else
    $error(
        "slice %0d line %h: %s of %0d cycles (node %0d)",
        slice_id_i,
        fail_line_q,
        fail_text_q,
        bound,
        fail_core_q
    );
  /* verilator lint_on SYNCASYNCNET */

endmodule

bind crw_slice crw_slice_props #(
    .Cfg        (Cfg),
    .slice_in_t (slice_in_t),
    .slice_out_t(slice_out_t),
    .axi_req_t  (axi_req_t),
    .axi_rsp_t  (axi_rsp_t)
) u_props (
    .clk       (clk),
    .rst_n     (rst_n),
    .slice_id_i(slice_id_i),
    .link_in_i (link_i),
    .link_out_i(link_o),
    .mem_req_i (mem_axi_req_o),
    .mem_rsp_i (mem_axi_rsp_i),
    .ras_ctl_i (ras_ctl_i),
    .sts_i     (sts_o)
);
