// =============================================================================
// crw_mem_rd.sv : Memory read slots, read buffer and AXI read engine
// =============================================================================

module crw_mem_rd
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    localparam int unsigned Slots      = Cfg.MemRd,
    localparam int unsigned SlotWidth  = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned WrIdxWidth = (Cfg.MemWr > 1) ? $clog2(Cfg.MemWr) : 1,
    localparam int unsigned NumTrk     = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic
) (
    input  logic                        clk,
    input  logic                        rst_n,
    // line read
    input  logic                        rd_valid_i,
    output logic                        rd_ready_o,
    input  line_addr_t                  rd_line_i,
    input  dbid_t                       rd_trk_i,
    output logic       [           4:0] rd_slot_o,
    // write hazard from the write buffer
    input  logic                        hold_i,
    input  logic       [WrIdxWidth-1:0] hold_idx_i,
    input  logic                        retire_valid_i,
    input  logic       [WrIdxWidth-1:0] retire_idx_i,
    // fill notification
    output logic                        fill_valid_o,
    input  logic                        fill_ready_i,
    output logic       [           4:0] fill_slot_o,
    output dbid_t                       fill_trk_o,
    output logic                        fill_poison_o,
    output logic                        fill_direct_o,
    output line_t                       fill_line_o,
    input  logic       [    NumTrk-1:0] fill_room_i,
    // read buffer port and release
    input  logic                        rbuf_rd_valid_i,
    input  logic       [           4:0] rbuf_rd_slot_i,
    output logic                        rbuf_rd_valid_o,
    output line_t                       rbuf_rd_data_o,
    output logic       [           1:0] rbuf_rd_poison_o,
    input  logic                        rbuf_free_i,
    input  logic       [           4:0] rbuf_free_slot_i,
    // AXI read channels
    output logic                        ar_valid_o,
    output axi_ax_t                     ar_o,
    input  logic                        ar_ready_i,
    input  logic                        r_valid_i,
    input  axi_r_t                      r_i,
    output logic                        r_ready_o,
    // error events
    output logic                        err_valid_o,
    output err_evt_t                    err_o,
    input  logic                        err_ready_i,
    output err_lost_t                   err_lost_o
);

  localparam int unsigned CountWidth = $clog2(Slots + 1);
  localparam int unsigned ArDepth = 3;
  localparam int unsigned ArCountW = $clog2(ArDepth + 1);
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(WordWidth);
  localparam int unsigned BeatCodeW = (BeatWidth / WordWidth) * (WordWidth + CheckWidth);
  localparam int unsigned RbufWidth = BeatsPerLine * BeatCodeW;

  // Normal non-cacheable bufferable
  localparam logic [3:0] AxCacheNormal = 4'b0011;

  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [WrIdxWidth-1:0] wr_idx_t;

  typedef struct packed {
    slot_t      slot;
    line_addr_t line;
  } ar_entry_t;

  typedef enum logic [2:0] {
    SlotFree,
    SlotHold,
    SlotReady,
    SlotArReg,
    SlotData,
    SlotFilled,
    SlotFillReg,
    SlotDone
  } slot_state_e;

  slot_state_e             state_q       [Slots];
  wr_idx_t                 hold_idx_q    [Slots];
  logic        [Slots-1:0] beat_q;
  axi_resp_e               resp_q        [Slots];
  logic        [Slots-1:0] poison_lo_q;
  logic        [Slots-1:0] poison_hi_q;
  logic        [Slots-1:0] rsp_pend;
  logic        [Slots-1:0] tab_poison;
  dbid_t                   fill_slot_trk;
  dbid_t                   r_slot_trk;
  dbid_t                   in_slot_trk;
  dbid_t                   slot_trk      [Slots];
  logic        [Slots-1:0] slot_room;

  logic        [Slots-1:0] free_vec;
  logic        [Slots-1:0] ready_vec;
  logic        [Slots-1:0] filled_vec;
  slot_t                   alloc_slot;
  logic                    accept;

  logic                    look_ar;

  // ===========================================================================
  // Slot allocation
  // ===========================================================================

  // Room of a tracker. Indices past the trackers have none.
  function automatic logic room_of(logic [NumTrk-1:0] room, dbid_t trk);
    logic [(1 << DbidWidth)-1:0] wide;
    wide = '0;
    wide[NumTrk-1:0] = room;
    return wide[trk];
  endfunction

  // A filled slot whose tracker has no room waits in the read buffer
  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      slot_room[slot]  = room_of(fill_room_i, slot_trk[slot]);
      free_vec[slot]   = (state_q[slot] == SlotFree);
      ready_vec[slot]  = (state_q[slot] == SlotReady);
      filled_vec[slot] = (state_q[slot] == SlotFilled) && !rsp_pend[slot] && slot_room[slot];
    end
  end

  always_comb begin
    alloc_slot = '0;
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (free_vec[slot]) begin
        alloc_slot = slot_t'(slot);
      end
    end
  end

  assign rd_ready_o = |free_vec;
  assign rd_slot_o  = 5'(alloc_slot);
  assign accept     = rd_valid_i && rd_ready_o;

  // ===========================================================================
  // AR issue
  // ===========================================================================

  logic       [   Slots-1:0] ar_gnt;
  slot_t                     ar_gnt_idx;
  logic                      ar_gnt_valid;
  logic                      ar_load;
  logic                      ar_direct;
  logic                      ar_fire;
  slot_t                     ar_slot_q;
  line_addr_t                ar_line_q;
  logic       [ArCountW-1:0] ar_looks;
  logic                      ar_queue_push;
  slot_t                     ar_push_slot;
  line_addr_t                ar_push_line;
  ar_entry_t                 ar_queue_push_data;
  ar_entry_t                 ar_queue_head;
  logic                      ar_queue_empty;
  logic       [ArCountW-1:0] ar_queue_count;

  crw_rr_arb #(
      .N(Slots)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (ready_vec),
      .advance_i  (look_ar),
      .gnt_o      (ar_gnt),
      .gnt_idx_o  (ar_gnt_idx),
      .gnt_valid_o(ar_gnt_valid)
  );

  assign ar_queue_push_data.slot = ar_push_slot;
  assign ar_queue_push_data.line = ar_push_line;

  /* verilator lint_off PINCONNECTEMPTY */  // full is covered by the lookup count
  crw_fifo #(
      .data_t(ar_entry_t),
      .Depth (ArDepth)
  ) u_ar_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (ar_queue_push),
      .push_data_i(ar_queue_push_data),
      .full_o     (),
      .pop_i      (ar_load),
      .pop_data_o (ar_queue_head),
      .empty_o    (ar_queue_empty),
      .count_o    (ar_queue_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign ar_fire = ar_valid_o && ar_ready_i;
  assign ar_load = !ar_queue_empty && (!ar_valid_o || ar_ready_i);

  // A read accepted with no hold and nothing waiting loads AR in the same cycle
  assign ar_direct = accept && !hold_i && !ar_gnt_valid && ar_queue_empty && (ar_looks == '0) &&
                     (!ar_valid_o || ar_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_o <= 1'b0;
      ar_slot_q  <= '0;
    end else if (ar_load) begin
      ar_valid_o <= 1'b1;
      ar_slot_q  <= ar_queue_head.slot;
    end else if (ar_direct) begin
      ar_valid_o <= 1'b1;
      ar_slot_q  <= alloc_slot;
    end else if (ar_fire) begin
      ar_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_line_q <= ar_queue_head.line;
    end else if (ar_direct) begin
      ar_line_q <= rd_line_i;
    end
  end

  always_comb begin
    ar_o       = '0;
    ar_o.id    = axi_id_t'(ar_slot_q);
    ar_o.addr  = {ar_line_q, LineOffWidth'(0)};
    ar_o.len   = 8'(BeatsPerLine - 1);
    ar_o.size  = 3'($clog2(BeatBytes));
    ar_o.burst = AxiBurstIncr;
    ar_o.cache = AxCacheNormal;
  end

  // ===========================================================================
  // R beats into the read buffer
  // ===========================================================================

  logic                      r_q_valid;
  axi_r_t                    r_q;
  slot_t                     r_slot;
  logic                      r_second;
  logic                      r_beat_err;
  axi_resp_e                 r_line_resp;
  logic                      r_line_err;
  logic                      r_done;
  logic                      r_done_late;
  logic                      r_last_in;
  slot_t                     r_in_slot;
  logic                      r_in_beat0_q;
  logic                      r_in_err;
  logic                      r_in_poison;
  logic      [BeatCodeW-1:0] rbuf_wr_code;
  logic      [RbufWidth-1:0] rbuf_rd_row;
  logic      [RbufWidth-1:0] rbuf_rd_code;
  logic      [          1:0] rbuf_rd_ce;
  logic      [          1:0] rbuf_rd_ue;

  logic                      err_fifo_empty;
  logic                      err_push;

  // Beats stop while an error event waits, so none is lost
  assign r_ready_o = err_fifo_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_q_valid <= 1'b0;
    end else begin
      r_q_valid <= r_valid_i && r_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (r_valid_i && r_ready_o) begin
      r_q <= r_i;
    end
  end

  assign r_slot = r_q.id[SlotWidth-1:0];
  assign r_second = beat_q[r_slot];
  assign r_beat_err = r_q.resp[1];
  assign r_line_resp = r_beat_err ? r_q.resp : resp_q[r_slot];
  assign r_line_err = r_line_resp[1];
  assign r_done = r_q_valid && r_second;
  assign r_done_late = r_done && (state_q[r_slot] == SlotData);

  // Last beat at the port, with the line poison known from the beat in flight
  assign r_last_in = r_valid_i && r_ready_o && r_i.last;
  assign r_in_slot = r_i.id[SlotWidth-1:0];
  assign r_in_beat0_q = r_q_valid && !r_second && (r_slot == r_in_slot);
  assign r_in_poison = (r_in_beat0_q ? (r_q.user[0] || r_q.resp[1]) :
                        (poison_lo_q[r_in_slot] || resp_q[r_in_slot][1])) ||
                       r_i.user[0] || r_i.resp[1] || tab_poison[r_in_slot];
  assign r_in_err = (r_in_beat0_q ? r_q.resp[1] : resp_q[r_in_slot][1]) || r_i.resp[1];

  // SECDED per word, corrected on read and poisoned per beat on a double-bit error
  crw_beat_enc u_rbuf_enc (
      .data_i(r_q.data),
      .code_o(rbuf_wr_code)
  );

  // One RAM per beat, so that the beat selects a RAM and no write mask
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_rbuf
    crw_ram_1r1w #(
        .Depth(Slots),
        .Width(BeatCodeW)
    ) u_rbuf (
        .clk      (clk),
        .rd_req_i (rbuf_rd_valid_i),
        .rd_addr_i(slot_t'(rbuf_rd_slot_i)),
        .rd_data_o(rbuf_rd_row[beat*BeatCodeW+:BeatCodeW]),
        .wr_req_i (r_q_valid && (r_second == 1'(beat))),
        .wr_addr_i(r_slot),
        .wr_data_i(rbuf_wr_code),
        .wr_mask_i('1)
    );
  end

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_rbuf_dec
    crw_beat_dec u_dec (
        .code_i   (rbuf_rd_code[beat*BeatCodeW+:BeatCodeW]),
        .word_en_i('1),
        .data_o   (rbuf_rd_data_o[beat*BeatWidth+:BeatWidth]),
        .ce_o     (rbuf_rd_ce[beat]),
        .ue_o     (rbuf_rd_ue[beat])
    );
  end

  // Beat poison, and the whole line on an error response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q      <= '0;
      poison_lo_q <= '0;
      poison_hi_q <= '0;
      for (int slot = 0; slot < Slots; slot++) begin
        resp_q[slot] <= AxiRespOkay;
      end
    end else begin
      if (accept) begin
        resp_q[alloc_slot] <= AxiRespOkay;
      end
      if (r_q_valid) begin
        beat_q[r_slot] <= !r_second;
        if (!r_second) begin
          poison_lo_q[r_slot] <= r_q.user[0];
          resp_q[r_slot]      <= r_q.resp;
        end else begin
          poison_lo_q[r_slot] <= poison_lo_q[r_slot] || r_line_err;
          poison_hi_q[r_slot] <= r_q.user[0] || r_line_err;
        end
      end
    end
  end

  // ===========================================================================
  // Fill notification
  // ===========================================================================

  logic  [Slots-1:0] fill_gnt;
  slot_t             fill_gnt_idx;
  logic              fill_gnt_valid;
  logic              fill_load;
  logic              fill_direct;
  logic              fill_early;
  logic              fill_fire;
  logic              fill_valid_q;
  logic              fill_withdraw;
  slot_t             fill_slot_q;
  logic  [Slots-1:0] line_poison;

  crw_rr_arb #(
      .N(Slots)
  ) u_fill_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (filled_vec),
      .advance_i  (fill_load),
      .gnt_o      (fill_gnt),
      .gnt_idx_o  (fill_gnt_idx),
      .gnt_valid_o(fill_gnt_valid)
  );

  // The offer holds until it is taken, and is withdrawn in the first cycle its
  // tracker has no room, because the egress counts a fill's line only at the
  // take. The slot then goes back to filled and is offered again from the read
  // buffer.
  assign fill_valid_o = fill_valid_q && room_of(fill_room_i, fill_trk_o);
  assign fill_withdraw = fill_valid_q && !fill_valid_o;
  assign fill_fire = fill_valid_o && fill_ready_i;
  assign line_poison = poison_lo_q | poison_hi_q | tab_poison;
  assign fill_load = fill_gnt_valid && (!fill_valid_o || fill_ready_i);

  // A line whose last beat is taken at the port with nothing else waiting is
  // offered in the next cycle, while that beat is still being written. A line
  // that could not go early is offered after its last beat is written. A line
  // with an error response waits until its event has read the slot's line
  // address, so that the slot cannot be freed and taken again before that.
  assign fill_direct = r_done_late && !r_line_err && slot_room[r_slot] && !fill_gnt_valid &&
                       (!fill_valid_o || fill_ready_i);
  assign fill_early  = r_last_in && !r_in_err && slot_room[r_in_slot] && !fill_gnt_valid &&
                       !fill_direct && (!fill_valid_o || fill_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_valid_q  <= 1'b0;
      fill_slot_q   <= '0;
      fill_trk_o    <= '0;
      fill_poison_o <= 1'b0;
    end else if (fill_load) begin
      fill_valid_q  <= 1'b1;
      fill_slot_q   <= fill_gnt_idx;
      fill_trk_o    <= fill_slot_trk;
      fill_poison_o <= line_poison[fill_gnt_idx];
    end else if (fill_direct) begin
      fill_valid_q  <= 1'b1;
      fill_slot_q   <= r_slot;
      fill_trk_o    <= r_slot_trk;
      fill_poison_o <= poison_lo_q[r_slot] || r_line_err || r_q.user[0] || tab_poison[r_slot];
    end else if (fill_early) begin
      fill_valid_q  <= 1'b1;
      fill_slot_q   <= r_in_slot;
      fill_trk_o    <= in_slot_trk;
      fill_poison_o <= r_in_poison;
    end else if (fill_fire || fill_withdraw) begin
      fill_valid_q <= 1'b0;
    end
  end

  assign fill_slot_o = 5'(fill_slot_q);

  // Line of an early fill from the beat registers
  logic  direct_q;
  beat_t direct_lo_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      direct_q <= 1'b0;
    end else if (fill_early) begin
      direct_q <= r_in_beat0_q;
    end else if (fill_fire || fill_withdraw || (r_valid_i && r_ready_o)) begin
      direct_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_early && r_in_beat0_q) begin
      direct_lo_q <= r_q.data;
    end
  end

  // The line is offered only while the register still holds its last beat,
  // which is the cycle after that beat is taken unless R stalls.
  assign fill_direct_o = fill_valid_o && direct_q;
  assign fill_line_o   = {r_q.data, direct_lo_q};

  // ===========================================================================
  // Read buffer port
  // ===========================================================================

  logic [          1:0] rbuf_valid_q;
  logic [          1:0] rbuf_poison_q[2];
  logic                 fwd_hit;
  logic [          1:0] fwd_valid_q;
  logic [BeatCodeW-1:0] fwd_code_q   [2];
  logic [          1:0] rd_poison;

  // An early fill reads its slot while the last beat is written, and the
  // RAM returns the old half. That beat and its poison are forwarded.
  assign fwd_hit = rbuf_rd_valid_i && r_q_valid && r_second && (r_slot == slot_t'(rbuf_rd_slot_i));

  always_comb begin
    rd_poison = {poison_hi_q[slot_t'(rbuf_rd_slot_i)], poison_lo_q[slot_t'(rbuf_rd_slot_i)]};
    if (fwd_hit) begin
      rd_poison = {r_q.user[0] || r_line_err, poison_lo_q[r_slot] || r_line_err};
    end
    rd_poison = rd_poison | {2{tab_poison[slot_t'(rbuf_rd_slot_i)]}};
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_valid_q <= '0;
      fwd_valid_q  <= '0;
    end else begin
      rbuf_valid_q <= {rbuf_valid_q[0], rbuf_rd_valid_i};
      fwd_valid_q  <= {fwd_valid_q[0], fwd_hit};
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_hit) begin
      fwd_code_q[0] <= rbuf_wr_code;
    end
    if (fwd_valid_q[0]) begin
      fwd_code_q[1] <= fwd_code_q[0];
    end
  end

  always_ff @(posedge clk) begin
    rbuf_poison_q[0] <= rd_poison;
    rbuf_poison_q[1] <= rbuf_poison_q[0];
  end

  assign rbuf_rd_code = fwd_valid_q[1] ? {fwd_code_q[1], rbuf_rd_row[BeatCodeW-1:0]} : rbuf_rd_row;

  assign rbuf_rd_valid_o = rbuf_valid_q[1];
  assign rbuf_rd_poison_o = rbuf_poison_q[1] | (rbuf_valid_q[1] ? rbuf_rd_ue : 2'b00);

  // ===========================================================================
  // Slot table and error events
  // ===========================================================================

  assign err_push = r_done && r_line_err;

  crw_mem_tab #(
      .Cfg    (Cfg),
      .ArDepth(ArDepth)
  ) u_tab (
      .clk             (clk),
      .rst_n           (rst_n),
      .accept_i        (accept),
      .alloc_slot_i    (alloc_slot),
      .line_i          (rd_line_i),
      .trk_i           (rd_trk_i),
      .in_slot_i       (r_in_slot),
      .in_trk_o        (in_slot_trk),
      .r_slot_i        (r_slot),
      .r_trk_o         (r_slot_trk),
      .fill_slot_i     (fill_gnt_idx),
      .fill_trk_o      (fill_slot_trk),
      .slot_trk_o      (slot_trk),
      .ar_gnt_valid_i  (ar_gnt_valid),
      .ar_gnt_idx_i    (ar_gnt_idx),
      .ar_queue_count_i(ar_queue_count),
      .look_ar_o       (look_ar),
      .ar_looks_o      (ar_looks),
      .ar_push_o       (ar_queue_push),
      .ar_push_slot_o  (ar_push_slot),
      .ar_push_line_o  (ar_push_line),
      .tab_poison_o    (tab_poison),
      .rsp_err_push_i  (err_push),
      .rsp_err_slot_i  (r_slot),
      .rsp_err_resp_i  (r_line_resp),
      .rsp_err_empty_o (err_fifo_empty),
      .rsp_pend_o      (rsp_pend),
      .rbuf_rd_valid_i (rbuf_rd_valid_i),
      .rbuf_rd_slot_i  (slot_t'(rbuf_rd_slot_i)),
      .rbuf_err_valid_i(rbuf_valid_q[1]),
      .rbuf_ce_i       (rbuf_rd_ce),
      .rbuf_ue_i       (rbuf_rd_ue),
      .err_valid_o     (err_valid_o),
      .err_o           (err_o),
      .err_ready_i     (err_ready_i),
      .err_lost_o      (err_lost_o)
  );

  // ===========================================================================
  // Slot state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        state_q[slot]    <= SlotFree;
        hold_idx_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < Slots; slot++) begin
        case (state_q[slot])
          SlotFree: begin
            if (accept && (alloc_slot == slot_t'(slot))) begin
              state_q[slot]    <= hold_i ? SlotHold : (ar_direct ? SlotArReg : SlotReady);
              hold_idx_q[slot] <= hold_idx_i;
            end
          end
          SlotHold: begin
            if (retire_valid_i && (retire_idx_i == hold_idx_q[slot])) begin
              state_q[slot] <= SlotReady;
            end
          end
          SlotReady: begin
            if (look_ar && ar_gnt[slot]) begin
              state_q[slot] <= SlotArReg;
            end
          end
          SlotArReg: begin
            if (ar_fire && (ar_slot_q == slot_t'(slot))) begin
              state_q[slot] <= SlotData;
            end
          end
          SlotData: begin
            if (fill_early && (r_in_slot == slot_t'(slot))) begin
              state_q[slot] <= SlotFillReg;
            end else if (r_done && (r_slot == slot_t'(slot))) begin
              state_q[slot] <= fill_direct ? SlotFillReg : SlotFilled;
            end
          end
          SlotFilled: begin
            if (fill_load && fill_gnt[slot]) begin
              state_q[slot] <= SlotFillReg;
            end
          end
          SlotFillReg: begin
            if (fill_fire && (fill_slot_q == slot_t'(slot))) begin
              state_q[slot] <= SlotDone;
            end else if (fill_withdraw && (fill_slot_q == slot_t'(slot))) begin
              state_q[slot] <= SlotFilled;
            end
          end
          SlotDone: begin
            if (rbuf_free_i && (slot_t'(rbuf_free_slot_i) == slot_t'(slot))) begin
              state_q[slot] <= SlotFree;
            end
          end
          default: state_q[slot] <= SlotFree;
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [     Slots-1:0] ar_out_q;
  logic [CountWidth-1:0] ar_out_count_q;
  logic                  r_fire_last;

  assign r_fire_last = r_valid_i && r_ready_o && r_i.last;

  // A slot is in SlotFillReg exactly while it is held in the offer register
  logic [Slots-1:0] fill_reg_vec;
  logic [Slots-1:0] fill_offer_vec;

  always_comb begin
    for (int slot = 0; slot < Slots; slot++) begin
      fill_reg_vec[slot]   = (state_q[slot] == SlotFillReg);
      fill_offer_vec[slot] = fill_valid_q && (fill_slot_q == slot_t'(slot));
    end
  end

  // Independent record of IDs between AR and the last R beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_out_q       <= '0;
      ar_out_count_q <= '0;
    end else begin
      if (ar_fire) begin
        ar_out_q[ar_slot_q] <= 1'b1;
      end
      if (r_fire_last) begin
        ar_out_q[r_i.id[SlotWidth-1:0]] <= 1'b0;
      end
      ar_out_count_q <= ar_out_count_q + CountWidth'(ar_fire) - CountWidth'(r_fire_last);
    end
  end

  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));
  a_fill_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_o && !fill_ready_i |=> fill_valid_q && $stable(
      fill_slot_o
  ) && $stable(
      fill_trk_o
  ) && $stable(
      fill_poison_o
  ));
  a_ar_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !ar_out_q[ar_slot_q]);
  a_r_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_i && r_ready_o |-> int'(r_i.id) < Slots && ar_out_q[r_i.id[SlotWidth-1:0]]);
  a_r_last_on_second :
  assert property (@(posedge clk) disable iff (!rst_n) r_q_valid |-> r_q.last == r_second);
  a_r_slot_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_q_valid |-> state_q[r_slot] == SlotData || (r_second && state_q[r_slot] == SlotFillReg));
  a_fwd_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_rd_valid_i && r_q_valid && (r_slot == slot_t'(rbuf_rd_slot_i)) |-> r_second);
  a_direct_line_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_direct_o |-> r_q.last && (r_slot == fill_slot_q));
  a_early_slot_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_last_in |-> state_q[r_in_slot] == SlotData);
  a_ar_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) ar_out_count_q <= CountWidth'(Cfg.MemRd));
  a_free_done_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_free_i |-> int'(rbuf_free_slot_i) < Slots &&
      state_q[slot_t'(rbuf_free_slot_i)] == SlotDone);
  a_ar_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      ar_queue_push |-> (ar_queue_count < ArCountW'(ArDepth)) || ar_load);
  a_fill_after_lookup :
  assert property (@(posedge clk) disable iff (!rst_n) fill_valid_o |-> !rsp_pend[fill_slot_q]);
  a_table_poison_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_o && tab_poison[fill_slot_q] |-> fill_poison_o);
  a_fill_reg_offer :
  assert property (@(posedge clk) disable iff (!rst_n) fill_reg_vec == fill_offer_vec);
  a_fill_trk_of_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_q |-> fill_trk_o == slot_trk[fill_slot_q]);
  a_fill_offer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      (fill_load |-> slot_room[fill_gnt_idx]) and (fill_direct |-> slot_room[r_slot]) and
      (fill_early |-> slot_room[r_in_slot]));
  a_withdraw_refilled :
  assert property (@(posedge clk) disable iff (!rst_n) fill_withdraw |=> state_q[$past(
      fill_slot_q
  )] == SlotFilled);
  a_rbuf_read_filled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_rd_valid_i |-> int'(rbuf_rd_slot_i) < Slots &&
      state_q[slot_t'(rbuf_rd_slot_i)] inside {SlotFillReg, SlotDone});

endmodule
