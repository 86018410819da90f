// =============================================================================
// crw_trk_vic.sv : Victim-pool trackers, ordering and maintenance intake
// =============================================================================

module crw_trk_vic
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  type         pass_res_t = crw_pkg::pass_res_t,
    parameter  type         mnt_req_t  = crw_pkg::mnt_req_t,
    localparam int unsigned NumTrk     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumAck     = Cfg.AckWait,
    localparam int unsigned NumNode    = NumTrk + Cfg.AckWait,
    localparam int unsigned NumVic     = Cfg.TrkVic,
    localparam int unsigned VicIdxW    = (NumVic > 1) ? $clog2(NumVic) : 1,
    localparam int unsigned NodeIdxW   = $clog2(NumNode)
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // tracker and line queue state
    input  logic       [      NumTrk-1:0] busy_i,
    input  logic       [      NumTrk-1:0] pass_i,
    input  logic       [      NumTrk-1:0] passed_i,
    input  logic       [      NumTrk-1:0] dbid_sent_i,
    input  logic       [      NumTrk-1:0] done_i,
    input  logic       [     NumNode-1:0] node_live_i,
    input  line_addr_t                    node_line_i  [NumNode],
    input  logic       [      NumAck-1:0] ackw_live_i,
    input  logic                          iss_fire_i,
    // ends of the line's nodes, and trackers moving to CompAck-wait entries
    input  logic       [      NumTrk-1:0] trk_end_i,
    input  logic       [      NumAck-1:0] ackw_end_i,
    input  logic       [      NumTrk-1:0] vic_state_i,
    input  logic       [      NumTrk-1:0] move_i,
    input  dbid_t                         hold_i       [ NumTrk],
    // pass outcome, and the filter entry evicted by it
    input  logic                          res_valid_i,
    input  pass_res_t                     res_i,
    input  addr_t                         vic_addr_i,
    input  core_vec_t                     vic_targets_i,
    input  sf_own_e                       vic_own_i,
    input  core_idx_t                     vic_owner_i,
    output logic                          vic_free_o,
    output dbid_t                         vic_trk_o,
    // maintenance and scrub passes
    input  logic                          mnt_valid_i,
    input  mnt_req_t                      mnt_req_i,
    output logic                          mnt_ready_o,
    output logic                          mnt_live_o,
    // allocation and hand-over
    output logic       [      NumTrk-1:0] vic_alloc_o,
    output logic       [      NumTrk-1:0] mnt_alloc_o,
    output line_addr_t                    alloc_line_o [ NumVic],
    output logic       [      NumTrk-1:0] self_o,
    output logic       [      NumTrk-1:0] resume_o,
    output mnt_pass_e                     res_kind_o,
    // ordering against the trackers of the line
    output logic       [      NumTrk-1:0] vic_wait_o,
    output logic       [      NumTrk-1:0] blocked_o,
    output logic       [      NumTrk-1:0] vic_hold_o,
    output logic       [      NumTrk-1:0] line_vic_o,
    output logic       [      NumVic-1:0] vic_live_o,
    output line_addr_t                    vic_line_o   [ NumVic],
    output logic       [      NumTrk-1:0] vic_first_o,
    // victim records parked on the node that their tracker waited for
    output logic       [      NumTrk-1:0] park_o,
    output logic       [      NumTrk-1:0] trk_hold_o,
    output logic       [      NumAck-1:0] ackw_hold_o,
    // fields of one victim tracker for its pass
    input  logic       [     VicIdxW-1:0] sel_i,
    output logic       [LineOffWidth-1:0] sel_offset_o,
    output core_vec_t                     sel_targets_o,
    output sf_own_e                       sel_own_o,
    output core_idx_t                     sel_owner_o,
    output mnt_pass_e                     sel_kind_o,
    output llc_way_t                      sel_way_o,
    // maintenance intake, for the checks of the tracker
    output logic                          claim_o
);

  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;

  typedef logic [NumTrk-1:0] trk_vec_t;
  typedef logic [LineOffWidth-1:0] line_off_t;

  function automatic trk_vec_t range_mask(int unsigned base, int unsigned size);
    trk_vec_t mask;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      mask[i] = (i >= base) && (i < base + size);
    end
    return mask;
  endfunction

  localparam trk_vec_t VicMask = range_mask(VicBase, NumVic);

  typedef logic [NumNode-1:0] node_vec_t;
  typedef logic [NodeIdxW-1:0] node_idx_t;

  // Nodes that can hold a parked victim record: core requests and CompAck-wait
  // entries. An I/O request is left out, because its end must free the entry
  // that its bridge counts on (I/O requests are never retried).
  localparam trk_vec_t IoMask = range_mask(Cfg.TrkGen + Cfg.TrkWb, Cfg.TrkIo);
  localparam node_vec_t HolderMask = {{NumAck{1'b1}}, ~(VicMask | IoMask)};

  function automatic logic one_hot(node_vec_t vec);
    return (vec != '0) && ((vec & (vec - node_vec_t'(1))) == '0);
  endfunction

  // Maintenance keeps one victim tracker for filter evictions and for the
  // victims that the filter walk hands over, except in a one-tracker pool
  localparam int unsigned MntSpare = (NumVic > 1) ? 1 : 0;

  // Passes ordered in the line of their address
  function automatic logic line_kind(mnt_pass_e kind);
    return kind inside {MntPassNone, MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  // Maintenance trackers, for which a WriteBack or EvictClean sent DBID has passed
  function automatic logic mnt_order(mnt_pass_e kind);
    return kind inside {MntPassClean, MntPassInv, MntPassCleanInv, MntPassFlushVic};
  endfunction

  core_vec_t                             vic_tgt_q     [ NumVic];
  sf_own_e                               vic_own_q     [ NumVic];
  core_idx_t                             vic_owner_q   [ NumVic];
  mnt_pass_e                             vic_kind_q    [ NumVic];
  llc_way_t                              vic_way_q     [ NumVic];
  line_off_t                             vic_off_q     [ NumVic];
  logic       [ NumVic-1:0]              walk_resume_q;

  logic       [ NumVic-1:0]              vic_live;
  line_addr_t                            vic_line      [ NumVic];
  logic       [ NumVic-1:0][NumNode-1:0] vic_match;
  logic       [ NumVic-1:0]              vic_wait;
  logic       [NumNode-1:0]              node_passed;
  logic       [ NumVic-1:0]              vic_mnt_order;
  logic       [NumNode-1:0]              node_dbid;
  logic       [NumNode-1:0]              node_passing;
  trk_vec_t                              vic_hold;
  trk_vec_t                              vic_hold_q;
  trk_vec_t                              blocked;
  trk_vec_t                              blocked_new;
  trk_vec_t                              blocked_q;
  trk_vec_t                              vic_alloc_vec;
  trk_vec_t                              mnt_alloc_vec;
  logic       [ NumVic-1:0]              vic_free_vec;
  logic       [VicIdxW-1:0]              vic_free_idx;
  line_addr_t                            vic_new_line;
  line_addr_t                            mnt_new_line;
  logic       [ NumVic-1:0]              vic_idle;
  logic       [ NumVic-1:0]              vic_rsv;
  logic       [ NumVic-1:0]              vic_open;

  // parked victim records
  node_vec_t                             node_end;
  node_vec_t                             park_q;
  core_vec_t                             rec_tgt_q     [NumNode];
  sf_own_e                               rec_own_q     [NumNode];
  core_idx_t                             rec_owner_q   [NumNode];
  node_vec_t                             wait_node     [ NumVic];
  logic       [ NumVic-1:0]              park_ok;
  logic       [ NumVic-1:0]              park_sel;
  logic                                  park_valid;
  node_vec_t                             park_node;
  node_vec_t                             park_dst;
  core_vec_t                             park_tgt;
  sf_own_e                               park_own;
  core_idx_t                             park_owner;
  node_vec_t                             xfer_dst;
  core_vec_t                             xfer_tgt;
  sf_own_e                               xfer_own;
  core_idx_t                             xfer_owner;
  node_vec_t                             pend;

  // victim tracker taken again for a parked record whose holder would end
  logic                                  take_valid_q;
  node_idx_t                             take_node_q;
  logic       [VicIdxW-1:0]              take_vic_q;
  node_idx_t                             rr_q;
  logic                                  take_now;
  trk_vec_t                              take_vec;
  logic                                  take_new;
  node_idx_t                             take_node;
  logic       [VicIdxW-1:0]              take_vic;

  assign vic_new_line = vic_addr_i[AddrWidth-1:LineOffWidth];
  assign mnt_new_line = mnt_req_i.addr[AddrWidth-1:LineOffWidth];

  // ===========================================================================
  // Order against the line
  // ===========================================================================

  // A victim waits for every passed transaction of its line, and blocks every
  // one that has not passed. The trackers of the line are compared each cycle.
  // A node whose parked victim is about to take a tracker again has ended its
  // transaction and is not waited for.
  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_live[k]      = busy_i[VicBase+k] && line_kind(vic_kind_q[k]);
      vic_line[k]      = node_line_i[VicBase+k];
      vic_mnt_order[k] = mnt_order(vic_kind_q[k]);
    end
    node_end     = {ackw_end_i, trk_end_i & ~VicMask};
    node_passed  = {ackw_live_i, busy_i & passed_i & ~VicMask} & ~(park_q & node_end);
    node_dbid    = {{NumAck{1'b0}}, busy_i & dbid_sent_i & ~VicMask};
    node_passing = {{NumAck{1'b0}}, pass_i & ~VicMask};
    for (int k = 0; k < NumVic; k++) begin
      for (int n = 0; n < NumNode; n++) begin
        vic_match[k][n] = vic_live[k] && node_live_i[n] && (node_line_i[n] == vic_line[k]);
      end
      vic_wait[k] = |(vic_match[k] & (node_passed | (vic_mnt_order[k] ? node_dbid : '0)));
    end
    vic_wait_o = '0;
    vic_hold   = '0;
    for (int k = 0; k < NumVic; k++) begin
      vic_wait_o[VicBase+k] = vic_wait[k];
      vic_hold[VicBase+k]   = vic_wait[k] || |(vic_match[k] & node_passing);
    end
    for (int i = 0; i < NumTrk; i++) begin
      blocked[i] = 1'b0;
      for (int k = 0; k < NumVic; k++) begin
        blocked[i] = blocked[i] | (vic_match[k][i] && !(vic_mnt_order[k] && dbid_sent_i[i]));
      end
      blocked[i] = blocked[i] && !passed_i[i];
    end
  end

  // Trackers with a live victim tracker of their line, or with a victim parked on them
  always_comb begin
    line_vic_o = park_q[NumTrk-1:0];
    for (int i = 0; i < NumTrk; i++) begin
      for (int k = 0; k < NumVic; k++) begin
        line_vic_o[i] = line_vic_o[i] | vic_match[k][i];
      end
    end
  end

  // ===========================================================================
  // Parked victims
  // ===========================================================================

  // A filter victim that waits for one passed node, which has not ended yet,
  // leaves its presence and owner fields on that node and frees its tracker.
  // The node then holds its line until the record has a tracker again, so the
  // line's unpassed transactions stay queued behind it. One victim parks per
  // cycle, onto a node with no record.
  always_comb begin
    park_sel = '0;
    for (int k = 0; k < NumVic; k++) begin
      wait_node[k] = vic_match[k] & node_passed;
      park_ok[k]   = vic_state_i[VicBase+k] && (vic_kind_q[k] == MntPassNone) &&
                     !walk_resume_q[k] && one_hot(wait_node[k]) &&
          ((wait_node[k] & (node_end | park_q | ~HolderMask)) == '0);
    end
    for (int k = NumVic - 1; k >= 0; k--) begin
      if (park_ok[k]) park_sel = NumVic'(1) << k;
    end
    park_valid = |park_sel;
    park_node  = '0;
    park_tgt   = '0;
    park_own   = SfOwnNone;
    park_owner = '0;
    for (int k = 0; k < NumVic; k++) begin
      park_node  = park_node | (park_sel[k] ? wait_node[k] : '0);
      park_tgt   = park_tgt | (park_sel[k] ? vic_tgt_q[k] : '0);
      park_own   = sf_own_e'(park_own | (park_sel[k] ? vic_own_q[k] : SfOwnNone));
      park_owner = park_owner | (park_sel[k] ? vic_owner_q[k] : '0);
    end
  end

  // A tracker that moves into its CompAck-wait entry takes its record along,
  // and a record parked on a tracker in its move cycle goes to that entry
  always_comb begin
    park_dst   = park_node;
    xfer_dst   = '0;
    xfer_tgt   = '0;
    xfer_own   = SfOwnNone;
    xfer_owner = '0;
    for (int i = 0; i < NumTrk; i++) begin
      if (move_i[i]) begin
        park_dst[i] = 1'b0;
        for (int k = 0; k < NumAck; k++) begin
          if (hold_i[i] == dbid_t'(NumTrk + k)) begin
            park_dst[NumTrk+k] = park_dst[NumTrk+k] | park_node[i];
            xfer_dst[NumTrk+k] = xfer_dst[NumTrk+k] | park_q[i];
          end
        end
        xfer_tgt   = xfer_tgt | rec_tgt_q[i];
        xfer_own   = sf_own_e'(xfer_own | rec_own_q[i]);
        xfer_owner = xfer_owner | rec_owner_q[i];
      end
    end
  end

  assign park_o      = trk_vec_t'(park_sel) << VicBase;
  assign trk_hold_o  = park_q[NumTrk-1:0];
  assign ackw_hold_o = park_q[NumNode-1:NumTrk];

  // A holder that would end asks for a victim tracker, in round-robin order
  // over the nodes. The tracker is reserved for one cycle and taken in the
  // next, because a pass in P4 may still claim the free tracker offered
  // before the reservation. A claimed reservation is made again. The record
  // is cleared as its tracker is taken, and the holder ends one cycle later,
  // once the tracker holds the line.
  assign pend        = park_q & node_end;

  always_comb begin
    node_vec_t later;
    for (int n = 0; n < NumNode; n++) begin
      later[n] = pend[n] && (node_idx_t'(n) > rr_q);
    end
    take_node = '0;
    for (int n = NumNode - 1; n >= 0; n--) begin
      if (pend[n]) take_node = node_idx_t'(n);
    end
    for (int n = NumNode - 1; n >= 0; n--) begin
      if (later[n]) take_node = node_idx_t'(n);
    end
  end

  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_idle[k] = !busy_i[VicBase+k] && !vic_alloc_vec[VicBase+k];
    end
    take_now = take_valid_q && vic_idle[take_vic_q];
    take_new = !take_valid_q && (pend != '0) && (vic_idle != '0);
    take_vic = '0;
    for (int k = 0; k < NumVic; k++) begin
      if (vic_idle[k]) take_vic = VicIdxW'(k);
    end
    take_vec = '0;
    for (int k = 0; k < NumVic; k++) begin
      take_vec[VicBase+k] = take_now && (take_vic_q == VicIdxW'(k));
      vic_rsv[k] = (take_valid_q && (take_vic_q == VicIdxW'(k))) ||
                   (take_new && (take_vic == VicIdxW'(k)));
      vic_open[k] = vic_idle[k] && !vic_rsv[k];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_valid_q <= 1'b0;
      take_node_q  <= '0;
      take_vic_q   <= '0;
      rr_q         <= '0;
    end else begin
      take_valid_q <= take_new;
      if (take_new) begin
        take_node_q <= take_node;
        take_vic_q  <= take_vic;
      end
      if (take_now) begin
        rr_q <= take_node_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      park_q <= '0;
      for (int n = 0; n < NumNode; n++) begin
        rec_tgt_q[n]   <= '0;
        rec_own_q[n]   <= SfOwnNone;
        rec_owner_q[n] <= '0;
      end
    end else begin
      for (int n = 0; n < NumNode; n++) begin
        if (!HolderMask[n]) begin
          park_q[n] <= 1'b0;
        end else if (take_now && (take_node_q == node_idx_t'(n))) begin
          park_q[n] <= 1'b0;
        end else if ((n < NumTrk) && move_i[n%NumTrk]) begin
          park_q[n] <= 1'b0;
        end else if (park_valid && park_dst[n]) begin
          park_q[n]      <= 1'b1;
          rec_tgt_q[n]   <= park_tgt;
          rec_own_q[n]   <= park_own;
          rec_owner_q[n] <= park_owner;
        end else if (xfer_dst[n]) begin
          park_q[n]      <= 1'b1;
          rec_tgt_q[n]   <= xfer_tgt;
          rec_own_q[n]   <= xfer_own;
          rec_owner_q[n] <= xfer_owner;
        end
      end
    end
  end

  // The hold is registered to keep the line compare off the issue path. A
  // victim allocated in this cycle holds its line's trackers from the next
  // cycle, which is before any pass for that filter set may issue.
  always_comb begin
    for (int i = 0; i < NumTrk; i++) begin
      blocked_new[i] = ((|vic_alloc_vec) && busy_i[i] && !VicMask[i] &&
                        (node_line_i[i] == vic_new_line)) ||
                       ((|mnt_alloc_vec) && line_kind(mnt_req_i.kind) && busy_i[i] && !VicMask[i] &&
          !(mnt_order(mnt_req_i.kind) && dbid_sent_i[i]) && (node_line_i[i] == mnt_new_line));
    end
  end

  // A victim that left TrkVic is held again while a tracker of its line
  // passes. The hold is registered as well, and it counts a pass in flight,
  // because that pass sets its passed flag only in the cycle after its P5.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_q  <= '0;
      vic_hold_q <= '0;
    end else begin
      blocked_q  <= blocked | blocked_new;
      vic_hold_q <= vic_hold;
    end
  end

  assign blocked_o  = blocked_q;
  assign vic_hold_o = vic_hold_q;
  assign vic_live_o = vic_live;
  assign vic_line_o = vic_line;

  // Victim trackers issue ahead of the others, so that a pass that aborted
  // for lack of a victim tracker cannot take the slot of the victim it waits for.
  // Walk, set/way and scrub passes take turns with the requests, except while no
  // victim tracker is free, because those aborting requests would then starve them.
  always_comb begin
    vic_first_o = '0;
    for (int k = 0; k < NumVic; k++) begin
      vic_first_o[VicBase+k] = line_kind(vic_kind_q[k]) || !vic_free_o;
    end
  end

  // ===========================================================================
  // Maintenance intake
  // ===========================================================================

  // Maintenance takes the highest idle victim tracker, and only in a cycle
  // with no pass in P4, because such a pass may claim the registered free
  // tracker. A pass issued four cycles ago is in P4 now.
  logic [       3:0] claim_q;
  logic [NumVic-1:0] mnt_pick;
  logic              mnt_room;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else begin
      claim_q <= {claim_q[2:0], iss_fire_i};
    end
  end

  assign claim_o = claim_q[3];

  // A tracker reserved for a parked victim is left out
  always_comb begin
    mnt_pick = '0;
    for (int k = 0; k < NumVic; k++) begin
      if (vic_open[k]) mnt_pick = NumVic'(1) << k;
    end
    if (MntSpare != 0) begin
      mnt_room = (vic_open & (vic_open - NumVic'(1))) != '0;
    end else begin
      mnt_room = vic_open != '0;
    end
  end

  assign mnt_ready_o = mnt_room && !claim_q[3];

  always_comb begin
    mnt_alloc_vec = '0;
    for (int k = 0; k < NumVic; k++) begin
      mnt_alloc_vec[VicBase+k] = mnt_valid_i && mnt_ready_o && mnt_pick[k];
    end
  end

  // Command trackers still live, for the end of a command
  always_comb begin
    mnt_live_o = 1'b0;
    for (int k = 0; k < NumVic; k++) begin
      mnt_live_o = mnt_live_o || (busy_i[VicBase+k] && (vic_kind_q[k] != MntPassNone) &&
                                  (vic_kind_q[k] != MntPassScrub));
    end
  end

  // ===========================================================================
  // Filter victims
  // ===========================================================================

  // Lowest free victim tracker, registered for the P4 decision
  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      vic_free_vec[k] = vic_open[k] && !mnt_alloc_vec[VicBase+k];
    end
    vic_free_idx = '0;
    for (int k = NumVic - 1; k >= 0; k--) begin
      if (vic_free_vec[k]) vic_free_idx = VicIdxW'(k);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      vic_free_o <= 1'b0;
      vic_trk_o  <= '0;
    end else begin
      vic_free_o <= |vic_free_vec;
      vic_trk_o  <= dbid_t'(VicBase) + dbid_t'(vic_free_idx);
    end
  end

  // A victim that the filter walk hands over is a flush victim
  always_comb begin
    res_kind_o = MntPassNone;
    for (int k = 0; k < NumVic; k++) begin
      if (res_i.trk == dbid_t'(VicBase + k)) res_kind_o = vic_kind_q[k];
    end
  end

  always_comb begin
    vic_alloc_vec = '0;
    for (int k = 0; k < NumVic; k++) begin
      vic_alloc_vec[VicBase+k] = res_valid_i && (res_i.status == PassDone) && res_i.vic_alloc &&
          (res_i.vic_trk == dbid_t'(VicBase + k));
    end
  end

  // A filter walk pass that finds no free victim tracker hands its entry to
  // its own tracker, which returns to the walk of the set once that flush
  // victim is done, so that a one-tracker pool still completes a flush
  always_comb begin
    self_o   = vic_alloc_vec & busy_i;
    resume_o = '0;
    for (int k = 0; k < NumVic; k++) begin
      resume_o[VicBase+k] = walk_resume_q[k] && done_i[VicBase+k];
    end
  end

  assign vic_alloc_o = vic_alloc_vec | take_vec;
  assign mnt_alloc_o = mnt_alloc_vec;

  always_comb begin
    for (int k = 0; k < NumVic; k++) begin
      if (vic_alloc_vec[VicBase+k]) begin
        alloc_line_o[k] = vic_new_line;
      end else if (take_vec[VicBase+k]) begin
        alloc_line_o[k] = node_line_i[take_node_q];
      end else begin
        alloc_line_o[k] = mnt_new_line;
      end
    end
  end

  // ===========================================================================
  // Fields
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_resume_q <= '0;
      for (int k = 0; k < NumVic; k++) begin
        vic_tgt_q[k]   <= '0;
        vic_own_q[k]   <= SfOwnNone;
        vic_owner_q[k] <= '0;
        vic_kind_q[k]  <= MntPassNone;
        vic_way_q[k]   <= '0;
        vic_off_q[k]   <= '0;
      end
    end else begin
      for (int k = 0; k < NumVic; k++) begin
        if (vic_alloc_vec[VicBase+k]) begin
          vic_tgt_q[k]     <= vic_targets_i;
          vic_own_q[k]     <= vic_own_i;
          vic_owner_q[k]   <= vic_owner_i;
          vic_kind_q[k]    <= (res_kind_o == MntPassSfWalk) ? MntPassFlushVic : MntPassNone;
          vic_off_q[k]     <= vic_addr_i[LineOffWidth-1:0];
          walk_resume_q[k] <= self_o[VicBase+k];
        end else if (take_vec[VicBase+k]) begin
          vic_tgt_q[k]     <= rec_tgt_q[take_node_q];
          vic_own_q[k]     <= rec_own_q[take_node_q];
          vic_owner_q[k]   <= rec_owner_q[take_node_q];
          vic_kind_q[k]    <= MntPassNone;
          vic_off_q[k]     <= '0;
          walk_resume_q[k] <= 1'b0;
        end else if (mnt_alloc_vec[VicBase+k]) begin
          vic_tgt_q[k]     <= '0;
          vic_own_q[k]     <= SfOwnNone;
          vic_owner_q[k]   <= '0;
          vic_kind_q[k]    <= mnt_req_i.kind;
          vic_way_q[k]     <= mnt_req_i.way;
          vic_off_q[k]     <= mnt_req_i.addr[LineOffWidth-1:0];
          walk_resume_q[k] <= 1'b0;
        end else if (resume_o[VicBase+k]) begin
          vic_kind_q[k]    <= MntPassSfWalk;
          vic_off_q[k]     <= '0;
          walk_resume_q[k] <= 1'b0;
        end
      end
    end
  end

  assign sel_offset_o  = vic_off_q[sel_i];
  assign sel_targets_o = vic_tgt_q[sel_i];
  assign sel_own_o     = vic_own_q[sel_i];
  assign sel_owner_o   = vic_owner_q[sel_i];
  assign sel_kind_o    = vic_kind_q[sel_i];
  assign sel_way_o     = vic_way_q[sel_i];

  // Only the tracker, status and victim fields of the outcome are read here
  logic unused_res;
  assign unused_res = ^res_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  trk_vec_t res_hit;

  always_comb begin
    res_hit = '0;
    for (int i = 0; i < NumTrk; i++) begin
      res_hit[i] = res_valid_i && (res_i.trk == dbid_t'(i));
    end
  end

  /* verilator lint_off SYNCASYNCNET */
  a_victim_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_alloc_vec & busy_i & ~res_hit) == '0);
  a_self_handoff_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    self_o != '0 |-> (res_kind_o == MntPassSfWalk));
  a_resume_walk :
  assert property (@(posedge clk) disable iff (!rst_n)
    (walk_resume_q & ~busy_i[VicBase+:NumVic]) == '0);
  a_mnt_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    (mnt_alloc_vec & (busy_i | vic_alloc_vec)) == '0);
  a_mnt_alloc_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(mnt_alloc_vec));
  a_mnt_alloc_no_claim :
  assert property (@(posedge clk) disable iff (!rst_n) (mnt_alloc_vec != '0) |-> !claim_q[3]);
  node_vec_t pend_kept_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_kept_q <= '0;
    end else begin
      pend_kept_q <= pend & ~(take_now ? node_vec_t'(1) << take_node_q : '0);
    end
  end

  a_parked_live :
  assert property (@(posedge clk) disable iff (!rst_n) (park_q & ~node_live_i) == '0);
  a_park_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
    park_valid |-> ((park_dst & park_q) == '0) && one_hot(
      park_dst
  ));
  a_take_pending :
  assert property (@(posedge clk) disable iff (!rst_n) take_now |-> pend[take_node_q]);
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (take_vec & (busy_i | vic_alloc_vec | mnt_alloc_vec)) == '0);
  a_pend_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (pend_kept_q & ~pend) == '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
