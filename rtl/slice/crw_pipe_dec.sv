// =============================================================================
// crw_pipe_dec.sv : Home pipeline P4 decision
// =============================================================================

module crw_pipe_dec
  import crw_pkg::*;
(
    // pass in P4
    input  logic         valid_i,
    input  logic         killed_i,
    input  logic         kind_read_i,
    input  logic         kind_fetch_i,
    input  logic         to_core_i,
    input  logic         kind_place_i,
    input  logic         kind_evict_i,
    input  logic         kind_victim_i,
    input  logic         kind_other_i,
    input  logic         cancel_i,
    input  logic         place_alloc_i,
    input  logic         place_dirty_i,
    input  logic         keep_hint_i,
    input  logic         evict_ok_i,
    input  logic         coh_abort_i,
    input  alloc_pol_e   alloc_i,
    input  logic         poison_sticky_i,
    // tag lookup, P3 flags registered into P4
    input  logic         hit_i,
    input  llc_way_t     hit_way_i,
    input  logic         hit_locked_i,
    input  logic         ue_dirty_i,
    input  logic         vic_valid_i,
    input  llc_way_t     vic_way_i,
    input  logic         vic_line_valid_i,
    input  logic         vic_dirty_i,
    // resources found in P4
    input  logic         rd_slot_ok_i,
    input  logic         wr_ok_i,
    // outcome
    output pass_status_e status_o,
    output logic         upd_valid_o,
    output tag_upd_t     upd_o,
    // slot A access in P5
    output logic         slot_a_valid_o,
    output logic         slot_a_write_o,
    output llc_way_t     slot_a_way_o,
    output dat_use_e     slot_a_use_o,
    // memory
    output logic         mem_rd_o,
    output logic         mem_wr_rsv_o,
    output logic         mem_wr_now_o,
    output logic         vic_rd_o,
    // deferred write of the locked way
    output logic         dw_valid_o,
    output logic         dw_fill_o,
    output logic         dw_alloc_o,
    output logic         dw_wait_vic_o,
    // completion sent by the pipe
    output logic         rsp_valid_o,
    output rsp_op_e      rsp_op_o,
    output resp_err_e    rsp_err_o,
    // delivery
    output logic         egr_keep_o,
    output logic         hdr_write_o,
    output logic         poison_o,
    // tracker expectations
    output logic         exp_dlv_o,
    output logic         exp_fill_o,
    output logic         exp_wdata_o,
    output logic         lock_o,
    output llc_way_t     lock_way_o
);

  logic alloc_fill;
  logic alloc_evict;
  logic vic_dirty;

  // Read side
  logic read_hit;
  logic read_miss;
  logic read_install;
  logic read_abort;

  // Placement side: WriteBack data, and data collected by a later pass
  logic place_live;
  logic place_hit;
  logic place_install;
  logic place_to_mem;
  logic place_abort;

  // EvictClean side
  logic evict_dbid;

  logic abort;
  logic done;

  assign alloc_fill = (alloc_i == AllocFill) || (alloc_i == AllocBoth);
  assign alloc_evict = (alloc_i == AllocEvict) || (alloc_i == AllocBoth);
  assign vic_dirty = vic_valid_i && vic_line_valid_i && vic_dirty_i;

  // ===========================================================================
  // Reads
  // ===========================================================================

  assign read_hit = kind_read_i && hit_i;
  assign read_miss = kind_read_i && !hit_i;
  // The old line of a merge is read for the home alone and never allocated,
  // because its result is placed like WriteUnique data
  assign read_install = read_miss && !kind_fetch_i && alloc_fill && vic_valid_i;
  assign read_abort   = (read_hit && hit_locked_i) ||
                        (read_miss && !rd_slot_ok_i) ||
                        (read_install && vic_dirty && !wr_ok_i);

  // ===========================================================================
  // Placement
  // ===========================================================================

  // Clean data that finds no room is dropped rather than waited for, because
  // the LLC or memory already holds its value
  assign place_live = kind_place_i && !cancel_i;
  assign place_hit = place_live && hit_i;
  assign place_install = place_live && !hit_i && place_alloc_i && vic_valid_i &&
                         (place_dirty_i || !vic_dirty || wr_ok_i);
  assign place_to_mem = place_live && !hit_i && !place_install && place_dirty_i;
  assign place_abort   = (place_hit && hit_locked_i) ||
                         ((place_to_mem || (place_install && vic_dirty)) && !wr_ok_i);

  // EvictClean data is optional, so a missing write-buffer entry turns DBID into Comp
  assign evict_dbid = kind_evict_i && evict_ok_i && !hit_i && alloc_evict && vic_valid_i &&
                      (!vic_dirty || wr_ok_i);

  // ===========================================================================
  // Status
  // ===========================================================================

  assign abort = !killed_i && (read_abort || place_abort || coh_abort_i);
  assign done = valid_i && !killed_i && !abort;

  always_comb begin
    if (killed_i) begin
      status_o = PassKilled;
    end else if (abort) begin
      status_o = PassAbort;
    end else begin
      status_o = PassDone;
    end
  end

  // ===========================================================================
  // Tag update
  // ===========================================================================

  always_comb begin
    upd_o = '{op: TagNone, way: '0, dirty: 1'b0, hint: 1'b0};
    if (read_hit) begin
      upd_o = '{op: TagTouch, way: hit_way_i, dirty: 1'b0, hint: to_core_i};
    end else if (read_install) begin
      upd_o = '{op: TagInstall, way: vic_way_i, dirty: 1'b0, hint: to_core_i};
    end else if (place_hit && place_dirty_i) begin
      upd_o = '{
          op: keep_hint_i ? TagSetDirty : TagSetDirtyNoHint,
          way: hit_way_i,
          dirty: 1'b1,
          hint: keep_hint_i
      };
    end else if (place_install) begin
      upd_o = '{op: TagInstall, way: vic_way_i, dirty: place_dirty_i, hint: keep_hint_i};
    end else if ((kind_evict_i || kind_victim_i || kind_place_i) && hit_i && !keep_hint_i) begin
      upd_o = '{op: TagClearHint, way: hit_way_i, dirty: 1'b0, hint: 1'b0};
    end
  end

  assign upd_valid_o = done && (upd_o.op != TagNone);

  // ===========================================================================
  // Data array and memory
  // ===========================================================================

  assign vic_rd_o = done && vic_dirty && (read_install || place_install);

  always_comb begin
    slot_a_valid_o = 1'b0;
    slot_a_write_o = 1'b0;
    slot_a_way_o   = hit_way_i;
    slot_a_use_o   = DatUseHit;
    if (done) begin
      if (read_hit) begin
        slot_a_valid_o = 1'b1;
      end else if (place_hit) begin
        slot_a_valid_o = 1'b1;
        slot_a_write_o = 1'b1;
        slot_a_use_o   = DatUseWrite;
      end else if (vic_rd_o) begin
        slot_a_valid_o = 1'b1;
        slot_a_way_o   = vic_way_i;
        slot_a_use_o   = DatUseVictim;
      end else if (place_install) begin
        slot_a_valid_o = 1'b1;
        slot_a_write_o = 1'b1;
        slot_a_way_o   = vic_way_i;
        slot_a_use_o   = DatUseWrite;
      end
    end
  end

  assign mem_rd_o      = done && read_miss;
  assign mem_wr_now_o  = done && place_to_mem;
  assign mem_wr_rsv_o  = vic_rd_o || mem_wr_now_o;

  // ===========================================================================
  // Deferred writes
  // ===========================================================================

  // Every miss gets an entry, so that its fill is delivered even when nothing is allocated
  assign dw_valid_o    = done && (read_miss || (place_install && vic_dirty));
  assign dw_fill_o     = read_miss;
  assign dw_alloc_o    = read_miss ? read_install : 1'b1;
  assign dw_wait_vic_o = vic_rd_o;

  // ===========================================================================
  // Completion and expectations
  // ===========================================================================

  assign rsp_valid_o   = done && (kind_evict_i || kind_other_i);
  assign rsp_op_o      = evict_dbid ? RspDbid : RspComp;
  assign rsp_err_o     = kind_other_i ? RespErr : RespOk;

  assign egr_keep_o    = done && read_hit;
  assign hdr_write_o   = done && kind_read_i;
  assign poison_o      = ue_dirty_i || poison_sticky_i;

  assign exp_dlv_o     = done && kind_read_i && !kind_fetch_i;
  assign exp_fill_o    = done && read_miss;
  assign exp_wdata_o   = done && evict_dbid;

  always_comb begin
    lock_o     = 1'b0;
    lock_way_o = vic_way_i;
    if (done) begin
      if (read_hit) begin
        lock_o     = 1'b1;
        lock_way_o = hit_way_i;
      end else if (read_install || (place_install && vic_dirty)) begin
        lock_o = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Immediate checks, because the module has no clock. Each holds for any input.
  always_comb begin
    a_killed_status : assert (!killed_i || (status_o == PassKilled));
    a_work_when_done :
    assert (done || !(upd_valid_o || slot_a_valid_o || mem_rd_o || mem_wr_rsv_o || dw_valid_o ||
                      rsp_valid_o || egr_keep_o || hdr_write_o || exp_dlv_o || exp_fill_o ||
                      exp_wdata_o || lock_o));
    a_done_status : assert (!done || (status_o == PassDone));
    a_slot_a_write_valid : assert (!slot_a_write_o || slot_a_valid_o);
    a_locked_hit_untouched : assert (!(slot_a_valid_o && hit_i && hit_locked_i));
    a_mem_rd_miss : assert (!mem_rd_o || (kind_read_i && !hit_i && rd_slot_ok_i));
    a_mem_wr_room : assert (!mem_wr_rsv_o || wr_ok_i);
    a_mem_wr_dirty : assert (!mem_wr_now_o || (place_dirty_i && !cancel_i));
    a_mem_one_way : assert (!(mem_rd_o && mem_wr_now_o));
    a_cancel_unwritten : assert (!(kind_place_i && cancel_i && (slot_a_write_o || mem_wr_rsv_o)));
    a_fetch_no_install : assert (!(kind_fetch_i && upd_valid_o && (upd_o.op == TagInstall)));
    a_install_victim :
    assert (!(upd_valid_o && (upd_o.op == TagInstall)) || (vic_valid_i && !hit_i));
    a_egr_keep_hit : assert (!egr_keep_o || (kind_read_i && hit_i && !hit_locked_i));
    a_fill_is_read : assert (exp_fill_o == mem_rd_o);
    a_dw_fill_read : assert (!(dw_valid_o && dw_fill_o) || mem_rd_o);
    a_dbid_evict :
    assert (!(rsp_valid_o && (rsp_op_o == RspDbid)) || (kind_evict_i && exp_wdata_o));
    a_lock_way :
    assert (!lock_o || (read_hit ? (lock_way_o == hit_way_i) : (lock_way_o == vic_way_i)));
  end

endmodule
