// =============================================================================
// crw_mem_wr.sv : Memory write buffer and AXI write engine
// =============================================================================

module crw_mem_wr
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg      = CrwCfgFull,
    localparam int unsigned Entries  = Cfg.MemWr,
    localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                      clk,
    input  logic                      rst_n,
    // line write with reservation
    output logic       [         4:0] wr_avail_o,
    input  logic                      wr_rsv_i,
    input  logic                      wr_valid_i,
    input  line_addr_t                wr_line_i,
    input  line_t                     wr_data_i,
    input  logic                      wr_poison_i,
    // read lookup against writes without a response
    input  line_addr_t                rd_line_i,
    output logic                      rd_hold_o,
    output logic       [IdxWidth-1:0] rd_hold_idx_o,
    output logic                      retire_valid_o,
    output logic       [IdxWidth-1:0] retire_idx_o,
    // AXI write channels
    output logic                      aw_valid_o,
    output axi_ax_t                   aw_o,
    input  logic                      aw_ready_i,
    output logic                      w_valid_o,
    output axi_w_t                    w_o,
    input  logic                      w_ready_i,
    input  logic                      b_valid_i,
    input  axi_b_t                    b_i,
    output logic                      b_ready_o,
    // error events
    output logic                      err_valid_o,
    output err_evt_t                  err_o,
    input  logic                      err_ready_i
);

  localparam int unsigned CountWidth = $clog2(Entries + 1);
  localparam int unsigned HeadDepth = 2;
  localparam int unsigned HeadCountW = $clog2(HeadDepth + 1);
  localparam int unsigned OwedWidth = $clog2(HeadDepth + 3);
  localparam int unsigned ErrDepth = 2;
  localparam int unsigned BufErrDepth = 4;

  // ERR_SYND: bit 7 a write, bit 6 a line buffer, bits 1:0 the BRESP
  localparam logic [7:0] SyndWrite = 8'h80;
  localparam logic [7:0] SyndWriteBuffer = 8'hC0;
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(WordWidth);
  localparam int unsigned BeatCodeW = (BeatWidth / WordWidth) * (WordWidth + CheckWidth);
  localparam int unsigned WbufWidth = BeatsPerLine * BeatCodeW;

  // Normal non-cacheable bufferable
  localparam logic [3:0] AxCacheNormal = 4'b0011;

  typedef logic [IdxWidth-1:0] idx_t;

  typedef enum logic [2:0] {
    WrFree,
    WrHold,
    WrReady,
    WrAwReg,
    WrSent
  } wr_state_e;

  wr_state_e                   state_q       [Entries];
  idx_t                        hold_idx_q    [Entries];
  logic       [   Entries-1:0] poison_q;
  line_addr_t                  entry_line    [Entries];

  logic       [CountWidth-1:0] avail_q;
  logic       [CountWidth-1:0] rsv_q;

  logic       [   Entries-1:0] free_vec;
  logic       [   Entries-1:0] ready_vec;
  idx_t                        alloc_idx;
  logic                        alloc_ok;
  logic                        alloc_hit;
  idx_t                        alloc_hit_idx;

  logic                        b_q_valid;
  axi_b_t                      b_q;
  logic                        retire;

  // ===========================================================================
  // Reservations and occupancy
  // ===========================================================================

  assign retire = b_q_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      avail_q <= CountWidth'(Entries);
      rsv_q   <= '0;
    end else begin
      avail_q <= avail_q + CountWidth'(retire) - CountWidth'(wr_rsv_i);
      rsv_q   <= rsv_q + CountWidth'(wr_rsv_i) - CountWidth'(wr_valid_i);
    end
  end

  assign wr_avail_o = 5'(avail_q);

  // ===========================================================================
  // Allocation and address CAM
  // ===========================================================================

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      free_vec[entry]  = (state_q[entry] == WrFree);
      ready_vec[entry] = (state_q[entry] == WrReady);
    end
  end

  always_comb begin
    alloc_idx = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (free_vec[entry]) begin
        alloc_idx = idx_t'(entry);
      end
    end
  end

  assign alloc_ok = |free_vec;

  crw_mem_cam #(
      .Entries(Entries)
  ) u_cam (
      .clk            (clk),
      .rst_n          (rst_n),
      .alloc_valid_i  (wr_valid_i),
      .alloc_idx_i    (alloc_idx),
      .alloc_line_i   (wr_line_i),
      .alloc_hit_o    (alloc_hit),
      .alloc_hit_idx_o(alloc_hit_idx),
      .retire_valid_i (retire),
      .retire_idx_i   (b_q.id[IdxWidth-1:0]),
      .rd_line_i      (rd_line_i),
      .rd_hit_o       (rd_hold_o),
      .rd_hit_idx_o   (rd_hold_idx_o),
      .line_o         (entry_line)
  );

  assign retire_valid_o = retire;
  assign retire_idx_o   = b_q.id[IdxWidth-1:0];

  // ===========================================================================
  // Line storage
  // ===========================================================================

  logic                 wbuf_rd_req;
  idx_t                 wbuf_rd_idx;
  logic [WbufWidth-1:0] wbuf_wr_row;
  logic [WbufWidth-1:0] wbuf_rd_row;

  // SECDED per word; the beat leaving is corrected, or poisoned on a double-bit error
  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_wbuf_enc
    crw_beat_enc u_enc (
        .data_i(wr_data_i[beat*BeatWidth+:BeatWidth]),
        .code_o(wbuf_wr_row[beat*BeatCodeW+:BeatCodeW])
    );
  end

  crw_ram_1r1w #(
      .Depth(Entries),
      .Width(WbufWidth)
  ) u_wbuf (
      .clk      (clk),
      .rd_req_i (wbuf_rd_req),
      .rd_addr_i(wbuf_rd_idx),
      .rd_data_o(wbuf_rd_row),
      .wr_req_i (wr_valid_i),
      .wr_addr_i(alloc_idx),
      .wr_data_i(wbuf_wr_row),
      .wr_mask_i('1)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      poison_q <= '0;
    end else if (wr_valid_i) begin
      poison_q[alloc_idx] <= wr_poison_i;
    end
  end

  // ===========================================================================
  // AW issue
  // ===========================================================================

  logic       [Entries-1:0] aw_gnt;
  idx_t                     aw_gnt_idx;
  logic                     aw_gnt_valid;
  logic                     aw_load;
  logic                     aw_fire;
  idx_t                     aw_idx_q;
  line_addr_t               aw_line_q;

  crw_rr_arb #(
      .N(Entries)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (ready_vec),
      .advance_i  (aw_load),
      .gnt_o      (aw_gnt),
      .gnt_idx_o  (aw_gnt_idx),
      .gnt_valid_o(aw_gnt_valid)
  );

  assign aw_fire = aw_valid_o && aw_ready_i;
  assign aw_load = aw_gnt_valid && (!aw_valid_o || aw_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_o <= 1'b0;
      aw_idx_q   <= '0;
    end else if (aw_load) begin
      aw_valid_o <= 1'b1;
      aw_idx_q   <= aw_gnt_idx;
    end else if (aw_fire) begin
      aw_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_line_q <= entry_line[aw_gnt_idx];
    end
  end

  always_comb begin
    aw_o       = '0;
    aw_o.id    = axi_id_t'(aw_idx_q);
    aw_o.addr  = {aw_line_q, LineOffWidth'(0)};
    aw_o.len   = 8'(BeatsPerLine - 1);
    aw_o.size  = 3'($clog2(BeatBytes));
    aw_o.burst = AxiBurstIncr;
    aw_o.cache = AxCacheNormal;
  end

  // ===========================================================================
  // W data, in AW order
  // ===========================================================================

  idx_t                    order_head;
  logic                    order_empty;
  logic                    order_pop;
  logic                    rd_beat_q;
  logic   [           1:0] beat_valid_q;
  logic   [           1:0] beat_index_q;
  logic   [           1:0] beat_poison_q;
  logic                    beat_arrive;
  axi_w_t                  beat_arrive_data;
  logic                    w_fire;
  logic   [ OwedWidth-1:0] beats_owed;
  idx_t                    beat_entry_q     [        2];
  logic                    buf_err_empty;
  axi_w_t                  head_q           [HeadDepth];
  logic   [HeadCountW-1:0] head_count_q;
  logic                    head_empty;
  logic                    head_push;
  logic                    head_pop;

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(idx_t),
      .Depth (Entries)
  ) u_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (aw_load),
      .push_data_i(aw_gnt_idx),
      .full_o     (),
      .pop_i      (order_pop),
      .pop_data_o (order_head),
      .empty_o    (order_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Beats held at the head or still in the buffer read. A beat leaving in
  // this cycle frees its place, so reads follow one per cycle while W is ready.
  assign beats_owed = OwedWidth'(head_count_q) + OwedWidth'($countones(beat_valid_q));
  assign wbuf_rd_req = !order_empty && (beats_owed - OwedWidth'(w_fire) < OwedWidth'(HeadDepth)) &&
                       buf_err_empty;
  assign wbuf_rd_idx = order_head;
  assign order_pop = wbuf_rd_req && rd_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_beat_q    <= 1'b0;
      beat_valid_q <= '0;
    end else begin
      if (wbuf_rd_req) begin
        rd_beat_q <= !rd_beat_q;
      end
      beat_valid_q <= {beat_valid_q[0], wbuf_rd_req};
    end
  end

  always_ff @(posedge clk) begin
    beat_index_q  <= {beat_index_q[0], rd_beat_q};
    beat_poison_q <= {beat_poison_q[0], poison_q[order_head]};
    beat_entry_q  <= '{order_head, beat_entry_q[0]};
  end

  assign beat_arrive = beat_valid_q[1];

  logic  [BeatCodeW-1:0] beat_code;
  beat_t                 beat_data;
  logic                  beat_ce;
  logic                  beat_ue;

  assign beat_code = beat_index_q[1] ? wbuf_rd_row[BeatCodeW+:BeatCodeW] : wbuf_rd_row[0+:BeatCodeW];

  crw_beat_dec u_beat_dec (
      .code_i   (beat_code),
      .word_en_i('1),
      .data_o   (beat_data),
      .ce_o     (beat_ce),
      .ue_o     (beat_ue)
  );

  always_comb begin
    beat_arrive_data = '0;
    beat_arrive_data.data = beat_data;
    beat_arrive_data.strb = '1;
    beat_arrive_data.last = beat_index_q[1];
    beat_arrive_data.user = AxiUserWidth'(beat_poison_q[1] || beat_ue);
  end

  // ===========================================================================
  // W head
  // ===========================================================================

  // The write buffer is the beat store. A beat leaves from the buffer read
  // when nothing waits ahead of it, and otherwise from the two head
  // registers, which the read credit above keeps from overflowing.
  assign head_empty = (head_count_q == '0);
  assign w_valid_o  = !head_empty || beat_arrive;
  assign w_o        = head_empty ? beat_arrive_data : head_q[0];
  assign w_fire     = w_valid_o && w_ready_i;
  assign head_pop   = !head_empty && w_ready_i;
  assign head_push  = beat_arrive && !(head_empty && w_ready_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_count_q <= '0;
    end else begin
      head_count_q <= head_count_q + HeadCountW'(head_push) - HeadCountW'(head_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop) begin
      head_q[0] <= (head_push && (head_count_q == HeadCountW'(1))) ? beat_arrive_data : head_q[1];
    end else if (head_push && head_empty) begin
      head_q[0] <= beat_arrive_data;
    end
    if (head_push && (head_count_q == HeadCountW'(head_pop ? 2 : 1))) begin
      head_q[1] <= beat_arrive_data;
    end
  end

  // ===========================================================================
  // Write response
  // ===========================================================================

  logic     err_fifo_empty;
  logic     err_push;
  err_evt_t err_push_data;
  err_evt_t rsp_err_head;
  addr_t    b_addr;

  // Responses stop while an error event waits, so none is lost
  assign b_ready_o = err_fifo_empty;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_q_valid <= 1'b0;
    end else begin
      b_q_valid <= b_valid_i && b_ready_o;
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid_i && b_ready_o) begin
      b_q <= b_i;
    end
  end

  assign b_addr   = {entry_line[b_q.id[IdxWidth-1:0]], LineOffWidth'(0)};
  assign err_push = b_q_valid && b_q.resp[1];

  always_comb begin
    err_push_data            = '0;
    err_push_data.src        = ErrSrcMem;
    err_push_data.sev        = SevUncontained;
    err_push_data.addr_valid = 1'b1;
    err_push_data.addr       = b_addr;
    err_push_data.set        = err_set_t'(llc_set_of(b_addr));
    err_push_data.syndrome   = SyndWrite | 8'(b_q.resp);
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (ErrDepth)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (err_push),
      .push_data_i(err_push_data),
      .full_o     (),
      .pop_i      (err_ready_i && buf_err_empty && !err_fifo_empty),
      .pop_data_o (rsp_err_head),
      .empty_o    (err_fifo_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Write buffer error events
  // ===========================================================================

  // Buffer reads stop while an event waits. The two reads already in flight
  // can add two more, which the queue depth allows for.
  logic     buf_err_push;
  err_evt_t buf_err_push_data;
  logic     buf_err_full;
  logic     buf_err_pop;
  err_evt_t buf_err_head;
  addr_t    beat_addr;

  assign beat_addr    = {entry_line[beat_entry_q[1]], LineOffWidth'(0)};
  assign buf_err_push = beat_valid_q[1] && (beat_ce || beat_ue);

  always_comb begin
    buf_err_push_data            = '0;
    buf_err_push_data.src        = ErrSrcMem;
    buf_err_push_data.sev        = beat_ue ? SevContained : SevCorrected;
    buf_err_push_data.addr_valid = 1'b1;
    buf_err_push_data.addr       = beat_addr;
    buf_err_push_data.set        = err_set_t'(llc_set_of(beat_addr));
    buf_err_push_data.syndrome   = SyndWriteBuffer;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (BufErrDepth)
  ) u_buf_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (buf_err_push),
      .push_data_i(buf_err_push_data),
      .full_o     (buf_err_full),
      .pop_i      (buf_err_pop),
      .pop_data_o (buf_err_head),
      .empty_o    (buf_err_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign err_valid_o = !buf_err_empty || !err_fifo_empty;
  assign err_o       = !buf_err_empty ? buf_err_head : rsp_err_head;
  assign buf_err_pop = err_ready_i && !buf_err_empty;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < Entries; entry++) begin
        state_q[entry]    <= WrFree;
        hold_idx_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        case (state_q[entry])
          WrFree: begin
            if (wr_valid_i && (alloc_idx == idx_t'(entry))) begin
              state_q[entry]    <= alloc_hit ? WrHold : WrReady;
              hold_idx_q[entry] <= alloc_hit_idx;
            end
          end
          WrHold: begin
            if (retire && (retire_idx_o == hold_idx_q[entry])) begin
              state_q[entry] <= WrReady;
            end
          end
          WrReady: begin
            if (aw_load && aw_gnt[entry]) begin
              state_q[entry] <= WrAwReg;
            end
          end
          WrAwReg: begin
            if (aw_fire && (aw_idx_q == idx_t'(entry))) begin
              state_q[entry] <= WrSent;
            end
          end
          WrSent: begin
            if (retire && (retire_idx_o == idx_t'(entry))) begin
              state_q[entry] <= WrFree;
            end
          end
          default: state_q[entry] <= WrFree;
        endcase
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic [Entries-1:0] aw_out_q;
  logic [CountWidth-1:0] aw_out_count_q;
  logic [CountWidth-1:0] w_done_q;

  // Independent record of IDs between AW and B, and of finished W bursts
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_out_q       <= '0;
      aw_out_count_q <= '0;
      w_done_q       <= '0;
    end else begin
      if (aw_fire) begin
        aw_out_q[aw_idx_q] <= 1'b1;
      end
      if (retire) begin
        aw_out_q[retire_idx_o] <= 1'b0;
      end
      aw_out_count_q <= aw_out_count_q + CountWidth'(aw_fire) - CountWidth'(retire);
      w_done_q <= w_done_q + CountWidth'(w_valid_o && w_ready_i && w_o.last) - CountWidth'(retire);
    end
  end

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));
  a_aw_id_unique :
  assert property (@(posedge clk) disable iff (!rst_n) aw_fire |-> !aw_out_q[aw_idx_q]);
  a_b_id_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> aw_out_q[retire_idx_o]);
  a_b_after_w :
  assert property (@(posedge clk) disable iff (!rst_n) retire |-> w_done_q != '0);
  a_b_id_range :
  assert property (@(posedge clk) disable iff (!rst_n) b_q_valid |-> int'(b_q.id) < Entries);
  a_aw_outstanding_limit :
  assert property (@(posedge clk) disable iff (!rst_n) aw_out_count_q <= CountWidth'(Cfg.MemWr));
  a_write_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> alloc_ok);
  a_write_has_reservation :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> (rsv_q != '0) || wr_rsv_i);
  a_reserve_available :
  assert property (@(posedge clk) disable iff (!rst_n) wr_rsv_i |-> avail_q != '0);
  a_beat_credit :
  assert property (@(posedge clk) disable iff (!rst_n) beats_owed <= OwedWidth'(HeadDepth));
  a_head_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_push |-> (head_count_q < HeadCountW'(HeadDepth)) || head_pop);
  a_buf_err_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) buf_err_push |-> !buf_err_full || buf_err_pop);

endmodule
