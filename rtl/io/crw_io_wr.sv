// =============================================================================
// crw_io_wr.sv : I/O bridge write bursts, line assembly and WriteData
// =============================================================================

module crw_io_wr
  import crw_pkg::*;
  import crw_io_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  int unsigned WrSlots    = Cfg.NumSlices * Cfg.TrkIo / Cfg.NumIo,
    parameter  int unsigned AwDepth    = 8,
    localparam int unsigned SlotWidth  = $clog2(WrSlots),
    localparam int unsigned BurstWidth = $clog2(AwDepth)
) (
    input  logic                        clk,
    input  logic                        rst_n,
    input  node_id_t                    node_i,
    // AXI write channels
    input  logic                        aw_valid_i,
    input  axi_ax_t                     aw_i,
    output logic                        aw_ready_o,
    input  logic                        w_valid_i,
    input  axi_w_t                      w_i,
    output logic                        w_ready_o,
    output logic                        b_valid_o,
    output axi_b_t                      b_o,
    input  logic                        b_ready_i,
    // lines pushed into the slice queues, and their slot state
    output logic                        push_valid_o,
    output logic       [ SlotWidth-1:0] push_slot_o,
    output line_addr_t                  push_line_o,
    output line_addr_t                  slot_line_o [WrSlots],
    output logic       [BurstWidth-1:0] slot_burst_o[WrSlots],
    output logic       [   WrSlots-1:0] slot_full_o,
    output logic       [   WrSlots-1:0] slot_hold_o,
    input  logic                        take_valid_i,
    input  logic       [ SlotWidth-1:0] take_slot_i,
    // completions
    input  logic                        comp_valid_i,
    input  logic       [BurstWidth-1:0] comp_burst_i,
    input  logic                        comp_err_i,
    input  logic                        drop_valid_i,
    input  logic       [ SlotWidth-1:0] drop_slot_i,
    // DBID and WriteData
    input  logic                        dbid_valid_i,
    input  logic       [ SlotWidth-1:0] dbid_slot_i,
    input  dbid_t                       dbid_i,
    input  node_id_t                    dbid_src_i,
    input  txn_id_t                     dbid_txn_i,
    input  logic                        dat_credit_i,
    output logic                        dat_take_o,
    output logic                        dat_valid_o,
    output dat_flit_t                   dat_o
);

  localparam int unsigned CountWidth = $clog2(AwDepth + 1);
  localparam int unsigned Rows = 2 * WrSlots;
  localparam int unsigned RowWidth = SlotWidth + 1;

  typedef logic [BurstWidth-1:0] burst_idx_t;
  typedef logic [AwDepth-1:0] burst_vec_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WrSlots-1:0] slot_vec_t;

  function automatic beat_t bytes_to_bits(beat_be_t be);
    beat_t bits;
    for (int lane = 0; lane < BeatBytes; lane++) begin
      bits[8*lane+:8] = {8{be[lane]}};
    end
    return bits;
  endfunction

  // ===========================================================================
  // Burst table
  // ===========================================================================

  // An entry is live from its AW to its B. Each entry records the live entries of its ID that
  // were accepted before it, which gives the per-ID order of issue and of B.
  io_burst_t                    burst_q          [AwDepth];
  line_count_t                  pending_q        [AwDepth];
  burst_vec_t                   assembled_q;
  burst_vec_t                   err_q;
  burst_vec_t                   live_q;
  burst_vec_t                   before_q         [AwDepth];
  burst_vec_t                   complete;
  burst_vec_t                   same_id;
  burst_vec_t                   alloc_here;
  burst_vec_t                   b_here;
  burst_idx_t                   alloc_burst;
  burst_idx_t                   asm_ptr;
  logic                         asm_empty;
  logic        [CountWidth-1:0] asm_count_unused;
  logic                         asm_full_unused;

  logic                         aw_fire;
  logic                         asm_start;
  logic                         asm_end;
  logic                         b_load;
  burst_idx_t                   b_burst;

  always_comb begin
    alloc_burst = '0;
    for (int entry = AwDepth - 1; entry >= 0; entry--) begin
      if (!live_q[entry]) begin
        alloc_burst = burst_idx_t'(entry);
      end
    end
    for (int entry = 0; entry < AwDepth; entry++) begin
      complete[entry] = live_q[entry] && assembled_q[entry] && (pending_q[entry] == '0);
      same_id[entry]  = live_q[entry] && (burst_q[entry].id == aw_i.id);
    end
  end

  assign aw_ready_o = !(&live_q);
  assign aw_fire    = aw_valid_i && aw_ready_o;
  assign alloc_here = aw_fire ? (burst_vec_t'(1) << alloc_burst) : '0;
  assign b_here     = b_load ? (burst_vec_t'(1) << b_burst) : '0;

  always_ff @(posedge clk) begin
    if (aw_fire) begin
      burst_q[alloc_burst] <= burst_decode(aw_i);
    end
  end

  // A reused entry is younger than every live entry, so its column is cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      for (int entry = 0; entry < AwDepth; entry++) begin
        before_q[entry] <= '0;
      end
    end else begin
      live_q <= (live_q & ~b_here) | alloc_here;
      for (int entry = 0; entry < AwDepth; entry++) begin
        if (alloc_here[entry]) begin
          before_q[entry] <= same_id & ~b_here;
        end else begin
          before_q[entry] <= before_q[entry] & ~alloc_here;
        end
      end
    end
  end

  // W beats follow AW order
  crw_fifo #(
      .data_t(burst_idx_t),
      .Depth (AwDepth)
  ) u_asm_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (aw_fire),
      .push_data_i(alloc_burst),
      .full_o     (asm_full_unused),
      .pop_i      (asm_end),
      .pop_data_o (asm_ptr),
      .empty_o    (asm_empty),
      .count_o    (asm_count_unused)
  );

  // ===========================================================================
  // Line assembly, beat stage
  // ===========================================================================

  logic                     asm_active_q;
  addr_t                    asm_addr_q;
  logic       [        7:0] asm_beat_q;
  logic                     asm_open_q;
  logic                     asm_left_first_q;
  slot_t                    asm_slot_q;
  slot_t                    asm_first_slot_q;
  io_burst_t                asm_burst;
  addr_t                    asm_next_addr;
  logic                     asm_last;
  logic                     in_first_line;
  logic                     use_held;
  logic                     need_slot;
  logic                     line_end;
  logic                     hold_line;
  slot_t                    beat_slot;
  beat_be_t                 beat_be;
  logic                     w_fire;

  slot_vec_t                free_q;
  slot_vec_t                free_set;
  slot_t                    alloc_slot;
  logic                     alloc_any;

  line_addr_t               slot_line_q      [WrSlots];
  burst_idx_t               slot_burst_q     [WrSlots];
  logic       [WrSlots-1:0] slot_full_q;

  assign asm_burst = burst_q[asm_ptr];
  assign asm_start = !asm_active_q && !asm_empty;
  assign asm_next_addr = beat_next(asm_addr_q, asm_burst);
  assign asm_last = (asm_beat_q == asm_burst.len);

  // A wrapping burst that starts inside a line comes back to that line last, so the first
  // line stays open in its slot until then
  assign in_first_line = ((asm_addr_q[LineOffWidth+:WrapLinesWidth] ^
                           asm_burst.addr[LineOffWidth+:WrapLinesWidth]) &
                          asm_burst.wrap_lines) == '0;
  assign use_held = asm_burst.revisit && asm_left_first_q && in_first_line;
  assign need_slot = !asm_burst.malformed && !asm_open_q && !use_held;
  assign line_end      = asm_last || (asm_burst.burst == AxiBurstFixed) ||
      (asm_next_addr[AddrWidth-1:LineOffWidth] != asm_addr_q[AddrWidth-1:LineOffWidth]);
  assign hold_line = asm_burst.revisit && in_first_line && !asm_last;
  assign beat_slot = asm_open_q ? asm_slot_q : use_held ? asm_first_slot_q : alloc_slot;
  assign beat_be = beat_lanes(asm_addr_q, asm_burst.size) & w_i.strb;

  assign w_ready_o = asm_active_q && (!need_slot || alloc_any);
  assign w_fire = w_valid_i && w_ready_o;
  assign asm_end = w_fire && asm_last;

  always_comb begin
    alloc_slot = '0;
    alloc_any  = 1'b0;
    for (int slot = WrSlots - 1; slot >= 0; slot--) begin
      if (free_q[slot]) begin
        alloc_slot = slot_t'(slot);
        alloc_any  = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_active_q     <= 1'b0;
      asm_beat_q       <= '0;
      asm_open_q       <= 1'b0;
      asm_left_first_q <= 1'b0;
      free_q           <= '1;
    end else begin
      if (asm_start) begin
        asm_active_q     <= 1'b1;
        asm_beat_q       <= '0;
        asm_open_q       <= 1'b0;
        asm_left_first_q <= 1'b0;
      end else if (w_fire) begin
        asm_beat_q       <= asm_beat_q + 1'b1;
        asm_open_q       <= !line_end && !asm_burst.malformed;
        asm_left_first_q <= asm_left_first_q || (line_end && in_first_line);
        if (asm_last) begin
          asm_active_q <= 1'b0;
        end
      end
      free_q <= (free_q & ~((w_fire && need_slot) ? (slot_vec_t'(1) << alloc_slot) : '0)) |
          free_set;
    end
  end

  always_ff @(posedge clk) begin
    if (asm_start) begin
      asm_addr_q <= asm_burst.addr;
    end else if (w_fire) begin
      asm_addr_q <= asm_next_addr;
      asm_slot_q <= beat_slot;
      if (asm_beat_q == '0) begin
        asm_first_slot_q <= beat_slot;
      end
    end
    if (w_fire && need_slot) begin
      slot_line_q[alloc_slot]  <= asm_addr_q[AddrWidth-1:LineOffWidth];
      slot_burst_q[alloc_slot] <= asm_ptr;
    end
  end

  // ===========================================================================
  // Line assembly, merge stage
  // ===========================================================================

  logic             mrg_valid_q;
  slot_t            mrg_slot_q;
  logic             mrg_half_q;
  beat_be_t         mrg_be_q;
  beat_t            mrg_data_q;
  logic             mrg_user_q;
  logic             mrg_fresh_q;
  logic             mrg_close_q;
  logic             mrg_last_q;
  logic             mrg_err_q;
  logic             mrg_malformed_q;
  burst_idx_t       mrg_burst_q;
  line_addr_t       mrg_line_q;

  line_be_t         slot_be_q       [WrSlots];
  logic       [1:0] slot_pois_q     [WrSlots];
  line_be_t         mrg_be_line;
  line_be_t         mrg_be_total;
  logic       [1:0] mrg_pois_line;
  logic             mrg_write;
  logic             mrg_push;
  logic             mrg_drop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mrg_valid_q <= 1'b0;
    end else begin
      mrg_valid_q <= w_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (w_fire) begin
      mrg_slot_q      <= beat_slot;
      mrg_half_q      <= asm_addr_q[LineOffWidth-1];
      mrg_be_q        <= beat_be;
      mrg_data_q      <= w_i.data;
      mrg_user_q      <= w_i.user[0];
      mrg_fresh_q     <= need_slot;
      mrg_close_q     <= line_end && !hold_line && !asm_burst.malformed;
      mrg_last_q      <= asm_last;
      mrg_err_q       <= asm_burst.malformed || (w_i.last != asm_last);
      mrg_malformed_q <= asm_burst.malformed;
      mrg_burst_q     <= asm_ptr;
      mrg_line_q      <= asm_addr_q[AddrWidth-1:LineOffWidth];
    end
  end

  assign mrg_write = mrg_valid_q && !mrg_malformed_q;

  always_comb begin
    mrg_be_line   = mrg_half_q ? {mrg_be_q, beat_be_t'(0)} : {beat_be_t'(0), mrg_be_q};
    mrg_pois_line = (mrg_user_q && (mrg_be_q != '0)) ? (mrg_half_q ? 2'b10 : 2'b01) : 2'b00;
    mrg_be_total  = mrg_fresh_q ? mrg_be_line : (slot_be_q[mrg_slot_q] | mrg_be_line);
  end

  always_ff @(posedge clk) begin
    if (mrg_write) begin
      slot_be_q[mrg_slot_q] <= mrg_be_total;
      slot_pois_q[mrg_slot_q] <= mrg_fresh_q ? mrg_pois_line :
          (slot_pois_q[mrg_slot_q] | mrg_pois_line);
      if (mrg_close_q) begin
        slot_full_q[mrg_slot_q] <= &mrg_be_total;
      end
    end
  end

  // A line that the burst never strobes gets no request
  assign mrg_push = mrg_write && mrg_close_q && (mrg_be_total != '0);
  assign mrg_drop = mrg_write && mrg_close_q && (mrg_be_total == '0);

  logic  [RowWidth-1:0] data_rd_row;
  logic                 data_rd;
  beat_t                data_rd_data;

  crw_ram_1r1w #(
      .Depth(Rows),
      .Width(BeatWidth)
  ) u_data (
      .clk      (clk),
      .rd_req_i (data_rd),
      .rd_addr_i(data_rd_row),
      .rd_data_o(data_rd_data),
      .wr_req_i (mrg_write),
      .wr_addr_i({mrg_slot_q, mrg_half_q}),
      .wr_data_i(mrg_data_q),
      .wr_mask_i(bytes_to_bits(mrg_be_q))
  );

  // ===========================================================================
  // Burst status
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      assembled_q <= '0;
      err_q       <= '0;
      for (int entry = 0; entry < AwDepth; entry++) begin
        pending_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < AwDepth; entry++) begin
        pending_q[entry] <= pending_q[entry] +
            line_count_t'(mrg_push && (mrg_burst_q == burst_idx_t'(entry))) -
            line_count_t'(comp_valid_i && (comp_burst_i == burst_idx_t'(entry)));
      end
      if (aw_fire) begin
        assembled_q[alloc_burst] <= 1'b0;
        err_q[alloc_burst]       <= 1'b0;
      end
      if (mrg_valid_q && mrg_last_q) begin
        assembled_q[mrg_burst_q] <= 1'b1;
      end
      if (mrg_valid_q && mrg_err_q) begin
        err_q[mrg_burst_q] <= 1'b1;
      end
      if (comp_valid_i && comp_err_i) begin
        err_q[comp_burst_i] <= 1'b1;
      end
    end
  end

  // ===========================================================================
  // Issue hold
  // ===========================================================================

  // A burst is held while an older burst with its ID has a line without its Comp. The hold is
  // registered one cycle late, which is safe because an older burst only moves towards
  // completion and a new burst has no line in a queue before the fourth cycle after its AW.
  burst_vec_t held;
  burst_vec_t held_q;

  always_comb begin
    for (int entry = 0; entry < AwDepth; entry++) begin
      held[entry] = (before_q[entry] & live_q & ~complete) != '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= held;
    end
  end

  always_comb begin
    for (int slot = 0; slot < WrSlots; slot++) begin
      slot_hold_o[slot] = held_q[slot_burst_q[slot]];
    end
  end

  assign push_valid_o = mrg_push;
  assign push_slot_o  = mrg_slot_q;
  assign push_line_o  = mrg_line_q;
  assign slot_line_o  = slot_line_q;
  assign slot_burst_o = slot_burst_q;
  assign slot_full_o  = slot_full_q;

  // ===========================================================================
  // B responses, in order within each ID
  // ===========================================================================

  burst_vec_t b_ready;
  burst_vec_t b_grant_unused;
  logic       b_any;
  logic       b_valid_q;
  axi_b_t     b_q;

  always_comb begin
    for (int entry = 0; entry < AwDepth; entry++) begin
      b_ready[entry] = complete[entry] && ((before_q[entry] & live_q) == '0);
    end
  end

  crw_rr_arb #(
      .N(AwDepth)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (b_ready),
      .advance_i  (b_load),
      .gnt_o      (b_grant_unused),
      .gnt_idx_o  (b_burst),
      .gnt_valid_o(b_any)
  );

  assign b_load = b_any && (!b_valid_q || b_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else if (b_load) begin
      b_valid_q <= 1'b1;
    end else if (b_ready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      b_q.id   <= burst_q[b_burst].id;
      b_q.resp <= err_q[b_burst] ? AxiRespSlvErr : AxiRespOkay;
    end
  end

  assign b_valid_o = b_valid_q;
  assign b_o       = b_q;

  // ===========================================================================
  // WriteData sender
  // ===========================================================================

  logic  send_free;
  slot_t send_free_slot;
  slot_t send_slot;
  logic  send_beat;

  crw_io_wdata #(
      .WrSlots(WrSlots)
  ) u_wdata (
      .clk(clk),
      .rst_n(rst_n),
      .node_i(node_i),
      .dbid_valid_i(dbid_valid_i),
      .dbid_slot_i(dbid_slot_i),
      .dbid_i(dbid_i),
      .dbid_src_i(dbid_src_i),
      .dbid_txn_i(dbid_txn_i),
      .rd_valid_o(data_rd),
      .rd_slot_o(send_slot),
      .rd_beat_o(send_beat),
      .rd_be_i     (send_beat ? slot_be_q[send_slot][BeatBytes+:BeatBytes] :
                                slot_be_q[send_slot][BeatBytes-1:0]),
      .rd_poison_i(slot_pois_q[send_slot][send_beat]),
      .rd_data_i(data_rd_data),
      .free_valid_o(send_free),
      .free_slot_o(send_free_slot),
      .dat_credit_i(dat_credit_i),
      .dat_take_o(dat_take_o),
      .dat_valid_o(dat_valid_o),
      .dat_o(dat_o)
  );

  assign data_rd_row = {send_slot, send_beat};

  // The slot is free once its second beat has been read, or at an error Comp that came
  // without a DBID
  always_comb begin
    free_set = '0;
    if (send_free) begin
      free_set[send_free_slot] = 1'b1;
    end
    if (mrg_drop) begin
      free_set[mrg_slot_q] = 1'b1;
    end
    if (drop_valid_i) begin
      free_set[drop_slot_i] = 1'b1;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_b_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid_o && !b_ready_i |=> b_valid_o && $stable(
      b_o
  ));
  a_take_queued :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid_i |-> !free_q[take_slot_i] && !slot_hold_o[take_slot_i] &&
      live_q[slot_burst_q[take_slot_i]]);
  a_merge_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      mrg_push |-> slot_line_q[mrg_slot_q] == mrg_line_q);
  a_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire && need_slot |-> free_q[alloc_slot]);
  a_free_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (free_q & free_set) == '0);
  a_comp_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      comp_valid_i |-> live_q[comp_burst_i] && pending_q[comp_burst_i] != '0);
  a_pending_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) mrg_push |-> pending_q[mrg_burst_q] != '1);
  a_b_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n) b_load |-> !held[b_burst]);
  a_asm_live :
  assert property (@(posedge clk) disable iff (!rst_n) !asm_empty |-> live_q[asm_ptr]);
  a_w_burst_live :
  assert property (@(posedge clk) disable iff (!rst_n) w_fire |-> live_q[asm_ptr]);

  if (WrSlots != 2 ** SlotWidth || AwDepth != 2 ** BurstWidth) begin : g_bad_depth
    $error("crw_io_wr: slot and burst counts must be powers of two");
  end

endmodule
