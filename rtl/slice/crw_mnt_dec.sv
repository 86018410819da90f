// =============================================================================
// crw_mnt_dec.sv : Decisions of maintenance and scrub passes
// =============================================================================

module crw_mnt_dec
  import crw_pkg::*;
(
    // P3: filter entry of a range line
    input  mnt_pass_e   p3_kind_i,
    input  pass_phase_e p3_phase_i,
    input  logic        sf_hit_i,
    input  sf_state_t   sf_state_i,
    input  logic        sf_unknown_i,
    output logic        p3_own_o,
    output logic        snp_valid_o,
    output snp_req_t    snp_o,
    output logic        sf_upd_valid_o,
    output sf_upd_t     sf_upd_o,
    // P4: pass and its tag lookup
    input  logic        valid_i,
    input  logic        killed_i,
    input  mnt_pass_e   kind_i,
    input  pass_phase_e phase_i,
    input  logic        cancel_i,
    input  logic        snp_valid_i,
    input  logic        hit_i,
    input  llc_way_t    hit_way_i,
    input  logic        hit_locked_i,
    input  logic        hit_dirty_i,
    input  logic        vic_valid_i,
    input  llc_way_t    vic_way_i,
    input  logic        vic_line_valid_i,
    input  logic        vic_dirty_i,
    input  logic        tag_more_i,
    input  logic        sf_more_i,
    // P4 resources
    input  logic        snp_ok_i,
    input  logic        wr_ok_i,
    // P4 outcome
    output logic        own_o,
    output logic        abort_o,
    output logic        upd_valid_o,
    output tag_upd_t    upd_o,
    output logic        rd_o,
    output llc_way_t    rd_way_o,
    output logic        rd_mem_o,
    output logic        rd_vic_addr_o,
    output logic        mem_wr_now_o,
    output logic        mem_wr_rsv_o,
    output logic        more_o
);

  // ===========================================================================
  // Pass kinds
  // ===========================================================================

  function automatic logic is_range(mnt_pass_e kind);
    return kind inside {MntPassClean, MntPassInv, MntPassCleanInv};
  endfunction

  function automatic logic is_setway(mnt_pass_e kind);
    return kind inside {MntPassWayClean, MntPassWayInv, MntPassWayCleanInv};
  endfunction

  function automatic logic cleans(mnt_pass_e kind);
    return kind inside {MntPassClean, MntPassCleanInv, MntPassWayClean, MntPassWayCleanInv};
  endfunction

  function automatic logic invalidates(mnt_pass_e kind);
    return kind inside {MntPassInv, MntPassCleanInv, MntPassWayInv, MntPassWayCleanInv};
  endfunction

  // ===========================================================================
  // P3 snoop and filter entry of a range line
  // ===========================================================================

  core_vec_t held;
  logic      owner;

  // Every kind but the flush victim replaces the coherence decision. A flush
  // victim snoops its targets like a back-invalidation.
  assign p3_own_o = (p3_kind_i != MntPassNone) && (p3_kind_i != MntPassFlushVic);

  // An unknown entry counts as held by every core
  assign held = sf_unknown_i ? '1 : sf_state_i.presence;
  assign owner = !sf_unknown_i &&
                 ((sf_state_i.own == SfOwnUnique) || (sf_state_i.own == SfOwnOwned));

  always_comb begin
    snp_valid_o = 1'b0;
    snp_o = '{
        op: SnpClean,
        targets: '0,
        copy: 1'b0,
        fwd: 1'b0,
        fwd_tgt: '0,
        fwd_txn: '0,
        owner_valid: owner,
        owner: sf_state_i.owner,
        unknown: sf_unknown_i
    };
    sf_upd_valid_o = 1'b0;
    sf_upd_o = '{op: SfClear, sel: SfSelHit, state: '0};
    if (sf_hit_i && (p3_phase_i == PhDecide)) begin
      unique case (p3_kind_i)
        MntPassClean: begin
          if (sf_unknown_i || owner) begin
            snp_valid_o    = 1'b1;
            snp_o.targets  = sf_unknown_i ? '1 : (core_vec_t'(1) << sf_state_i.owner);
            sf_upd_valid_o = 1'b1;
            sf_upd_o.op    = SfWrite;
            sf_upd_o.state = '{presence: held, own: SfOwnNone, owner: '0};
          end
        end
        MntPassInv: begin
          snp_valid_o    = 1'b1;
          snp_o.op       = SnpMakeInvalid;
          snp_o.targets  = held;
          sf_upd_valid_o = 1'b1;
        end
        MntPassCleanInv: begin
          snp_valid_o    = 1'b1;
          snp_o.op       = SnpInvalidate;
          snp_o.targets  = held;
          sf_upd_valid_o = 1'b1;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // P4 tag, data and memory
  // ===========================================================================

  logic decide;
  logic place;
  logic line_valid;
  logic line_dirty;
  logic locked;
  logic read;
  logic need_wr;
  logic abort;
  logic done;

  assign own_o  = (kind_i != MntPassNone);
  assign decide = (phase_i == PhDecide);
  assign place  = (phase_i == PhPlace) && !cancel_i &&
                  (is_range(kind_i) || (kind_i == MntPassFlushVic));

  // A range line is found by its tag, a set/way or scrub pass by its forced
  // way, which the tag unit reports as the only victim candidate
  always_comb begin
    line_valid = 1'b0;
    line_dirty = 1'b0;
    locked     = 1'b0;
    read       = 1'b0;
    rd_way_o   = vic_way_i;
    rd_mem_o   = 1'b1;
    upd_o      = '{op: TagNone, way: vic_way_i, dirty: 1'b0, hint: 1'b0};
    more_o     = 1'b0;
    if (is_range(kind_i) && decide) begin
      line_valid = hit_i;
      line_dirty = hit_i && hit_dirty_i;
      locked     = hit_i && hit_locked_i;
      read       = line_dirty && cleans(kind_i);
      rd_way_o   = hit_way_i;
      upd_o.way  = hit_way_i;
    end else if (is_setway(kind_i)) begin
      line_valid = vic_valid_i && vic_line_valid_i;
      line_dirty = line_valid && vic_dirty_i;
      locked     = !vic_valid_i;
      read       = line_dirty && cleans(kind_i);
    end else if (kind_i == MntPassScrub) begin
      // A scrub that finds its way locked or invalid reads nothing
      read     = vic_valid_i && vic_line_valid_i;
      rd_mem_o = 1'b0;
    end else if (kind_i == MntPassLlcWalk) begin
      line_valid = vic_valid_i;
      read       = vic_valid_i;
      more_o     = tag_more_i;
    end else if (kind_i == MntPassSfWalk) begin
      more_o = sf_more_i;
    end else if (place) begin
      line_valid = hit_i;
      locked     = hit_i && hit_locked_i;
      upd_o.way  = hit_way_i;
    end

    if (line_valid && (invalidates(kind_i) || (kind_i == MntPassLlcWalk) || place)) begin
      upd_o.op = TagInvalidate;
    end else if (line_dirty && cleans(kind_i)) begin
      upd_o.op = TagClean;
    end
  end

  // Collected dirty data goes to memory, except for INV_RANGE, which discards it
  assign need_wr = (read && rd_mem_o) || (place && (kind_i != MntPassInv));
  assign abort = locked || (snp_valid_i && !snp_ok_i) || (need_wr && !wr_ok_i);
  assign abort_o = valid_i && own_o && !killed_i && abort;
  assign done = valid_i && own_o && !killed_i && !abort;

  assign rd_o          = done && read;
  assign rd_vic_addr_o = !is_range(kind_i);
  assign mem_wr_now_o  = done && place && (kind_i != MntPassInv);
  assign mem_wr_rsv_o  = done && need_wr;

  // The flush walk writes its row in every completed pass, so that the clean
  // ways go with it even when no dirty way is left
  assign upd_valid_o = done && ((upd_o.op != TagNone) || (kind_i == MntPassLlcWalk));

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Deferred, so that they judge the settled decision of each cycle
  always_comb begin
    if (snp_valid_o) begin
      a_snp_range :
      assert final (is_range(p3_kind_i) && sf_hit_i && (p3_phase_i == PhDecide));
      a_snp_targets :
      assert final (snp_o.targets != '0);
      a_snp_with_entry :
      assert final (sf_upd_valid_o);
    end
    if (sf_upd_valid_o) begin
      a_entry_with_snp :
      assert final (snp_valid_o);
    end
    if (valid_i && own_o) begin
      a_abort_or_done :
      assert final (!(abort_o && (rd_o || upd_valid_o || mem_wr_rsv_o)));
      a_write_reserved :
      assert final (!mem_wr_now_o || mem_wr_rsv_o);
      a_read_reserved :
      assert final (!(rd_o && rd_mem_o) || mem_wr_rsv_o);
      a_scrub_quiet :
      assert final (!((kind_i == MntPassScrub) && (upd_valid_o || mem_wr_rsv_o || more_o)));
      a_inv_discards :
      assert final (!((kind_i inside {MntPassInv, MntPassWayInv}) && mem_wr_rsv_o));
      a_more_walks :
      assert final (!more_o || (kind_i inside {MntPassSfWalk, MntPassLlcWalk}));
    end
    if (!valid_i || killed_i || !own_o) begin
      a_idle_quiet :
      assert final (!(abort_o || rd_o || upd_valid_o || mem_wr_now_o || mem_wr_rsv_o));
    end
  end

endmodule
