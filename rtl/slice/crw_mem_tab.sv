// =============================================================================
// crw_mem_tab.sv : Memory read slot table and read error events
// =============================================================================

module crw_mem_tab
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg       = CrwCfgFull,
    parameter  int unsigned ArDepth   = 3,
    localparam int unsigned Slots     = Cfg.MemRd,
    localparam int unsigned SlotWidth = (Slots > 1) ? $clog2(Slots) : 1,
    localparam int unsigned ArCountW  = $clog2(ArDepth + 1)
) (
    input  logic                       clk,
    input  logic                       rst_n,
    // slot taken by a line read
    input  logic                       accept_i,
    input  logic       [SlotWidth-1:0] alloc_slot_i,
    input  line_addr_t                 line_i,
    input  dbid_t                      trk_i,
    // tracker of a slot
    input  logic       [SlotWidth-1:0] in_slot_i,
    output dbid_t                      in_trk_o,
    input  logic       [SlotWidth-1:0] r_slot_i,
    output dbid_t                      r_trk_o,
    input  logic       [SlotWidth-1:0] fill_slot_i,
    output dbid_t                      fill_trk_o,
    output dbid_t                      slot_trk_o      [Slots],
    // line lookups for AR
    input  logic                       ar_gnt_valid_i,
    input  logic       [SlotWidth-1:0] ar_gnt_idx_i,
    input  logic       [ ArCountW-1:0] ar_queue_count_i,
    output logic                       look_ar_o,
    output logic       [ ArCountW-1:0] ar_looks_o,
    output logic                       ar_push_o,
    output logic       [SlotWidth-1:0] ar_push_slot_o,
    output line_addr_t                 ar_push_line_o,
    output logic       [    Slots-1:0] tab_poison_o,
    // response errors
    input  logic                       rsp_err_push_i,
    input  logic       [SlotWidth-1:0] rsp_err_slot_i,
    input  axi_resp_e                  rsp_err_resp_i,
    output logic                       rsp_err_empty_o,
    output logic       [    Slots-1:0] rsp_pend_o,
    // read buffer reads and their errors
    input  logic                       rbuf_rd_valid_i,
    input  logic       [SlotWidth-1:0] rbuf_rd_slot_i,
    input  logic                       rbuf_err_valid_i,
    input  logic       [          1:0] rbuf_ce_i,
    input  logic       [          1:0] rbuf_ue_i,
    // error events
    output logic                       err_valid_o,
    output err_evt_t                   err_o,
    input  logic                       err_ready_i,
    // slot table errors that found their queue full
    output err_lost_t                  err_lost_o
);

  localparam int unsigned ErrDepth = 2;
  localparam int unsigned LineCheckW = crw_ecc_pkg::secded_check_bits(LineAddrWidth);
  localparam int unsigned LineCodeW = LineAddrWidth + LineCheckW;

  // ERR_SYND of a read buffer error: bit 6 marks a line buffer, bit 3 the slot table
  localparam logic [7:0] SyndReadBuffer = 8'h40;
  localparam logic [7:0] SyndSlotTable = 8'h48;

  typedef logic [SlotWidth-1:0] slot_t;

  typedef struct packed {
    slot_t     slot;
    axi_resp_e resp;
  } rsp_err_t;

  typedef enum logic [1:0] {
    LookNone,
    LookBuf,
    LookRsp,
    LookAr
  } look_e;

  // ===========================================================================
  // Response errors
  // ===========================================================================

  // The event waits with its slot and takes the line address from the slot
  // table. The line's fill is held back until that lookup.
  rsp_err_t rsp_err_push_data;
  rsp_err_t rsp_err_head;
  logic     rsp_err_full;
  logic     look_rsp;

  assign rsp_err_push_data.slot = rsp_err_slot_i;
  assign rsp_err_push_data.resp = rsp_err_resp_i;

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(rsp_err_t),
      .Depth (ErrDepth)
  ) u_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (rsp_err_push_i),
      .push_data_i(rsp_err_push_data),
      .full_o     (rsp_err_full),
      .pop_i      (look_rsp),
      .pop_data_o (rsp_err_head),
      .empty_o    (rsp_err_empty_o),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Line and tracker of each slot
  // ===========================================================================

  // The tracker of a slot is needed in the cycle its last beat arrives, so it
  // stays in flops. The line address is read two cycles ahead of its use: a
  // read buffer read looks up its slot for the error address, then a waiting
  // response error, then a waiting AR.
  look_e                       look;
  look_e                       look_q           [2];
  logic                        ar_look_ok;
  slot_t                       ar_slot_look_q   [2];
  line_addr_t                  line_rd;
  slot_t                       line_rd_slot;
  logic       [ LineCodeW-1:0] line_wr_code;
  logic       [ LineCodeW-1:0] line_rd_code;
  /* verilator lint_off UNUSEDSIGNAL */  // the event carries its own syndrome
  logic       [LineCheckW-1:0] line_rd_syndrome;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                        line_rd_ce;
  logic                        line_rd_ue;
  axi_resp_e                   rsp_look_resp_q  [2];
  logic       [           1:0] look_poison_q;
  logic                        rsp_busy;
  logic                        rsp_evt_valid_q;
  err_evt_t                    rsp_evt_q;
  logic                        rsp_evt_pop;
  logic       [     Slots-1:0] rsp_pend_q;
  logic       [     Slots-1:0] tab_poison_q;

  // A waiting slot reads its line from the slot table, and the line waits in
  // the AR queue, which the lookups in flight may not overfill
  assign ar_looks_o = ArCountW'(look_q[0] == LookAr) + ArCountW'(look_q[1] == LookAr);
  assign ar_look_ok = ar_gnt_valid_i && ((ar_queue_count_i + ar_looks_o) < ArCountW'(ArDepth));

  assign rsp_busy   = (look_q[0] == LookRsp) || (look_q[1] == LookRsp) || rsp_evt_valid_q;
  assign look_rsp   = !rbuf_rd_valid_i && !rsp_err_empty_o && !rsp_busy;
  assign look_ar_o  = !rbuf_rd_valid_i && !look_rsp && ar_look_ok;

  always_comb begin
    look         = LookNone;
    line_rd_slot = ar_gnt_idx_i;
    if (rbuf_rd_valid_i) begin
      look         = LookBuf;
      line_rd_slot = rbuf_rd_slot_i;
    end else if (look_rsp) begin
      look         = LookRsp;
      line_rd_slot = rsp_err_head.slot;
    end else if (look_ar_o) begin
      look = LookAr;
    end
  end

  crw_secded_enc #(
      .DataWidth(LineAddrWidth)
  ) u_line_enc (
      .data_i(line_i),
      .code_o(line_wr_code)
  );

  crw_ram_1r1w #(
      .Depth      (Slots),
      .Width      (LineCodeW),
      .ForceMacros(1'b1)
  ) u_slot_line (
      .clk      (clk),
      .rd_req_i (look != LookNone),
      .rd_addr_i(line_rd_slot),
      .rd_data_o(line_rd_code),
      .wr_req_i (accept_i),
      .wr_addr_i(alloc_slot_i),
      .wr_data_i(line_wr_code),
      .wr_mask_i('1)
  );

  crw_secded_dec #(
      .DataWidth(LineAddrWidth)
  ) u_line_dec (
      .code_i    (line_rd_code),
      .data_o    (line_rd),
      .syndrome_o(line_rd_syndrome),
      .ce_o      (line_rd_ce),
      .ue_o      (line_rd_ue)
  );

  assign ar_push_o      = (look_q[1] == LookAr);
  assign ar_push_slot_o = ar_slot_look_q[1];
  assign ar_push_line_o = line_rd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_q[0]  <= LookNone;
      look_q[1]  <= LookNone;
      rsp_pend_q <= '0;
    end else begin
      look_q[0] <= look;
      look_q[1] <= look_q[0];
      if (rsp_err_push_i) begin
        rsp_pend_q[rsp_err_slot_i] <= 1'b1;
      end
      if (look_rsp) begin
        rsp_pend_q[rsp_err_head.slot] <= 1'b0;
      end
    end
  end

  assign rsp_pend_o = rsp_pend_q;

  always_ff @(posedge clk) begin
    ar_slot_look_q[0]  <= ar_gnt_idx_i;
    ar_slot_look_q[1]  <= ar_slot_look_q[0];
    rsp_look_resp_q[0] <= rsp_err_head.resp;
    rsp_look_resp_q[1] <= rsp_look_resp_q[0];
    look_poison_q      <= {look_poison_q[0], tab_poison_q[line_rd_slot]};
  end

  // A double-bit error in the line read for AR sends AR to an unknown line,
  // so the slot's fill and read-buffer reads are poisoned until the slot is
  // taken again. A lookup made before AR is the only one that steers data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tab_poison_q <= '0;
    end else begin
      if ((look_q[1] == LookAr) && line_rd_ue) begin
        tab_poison_q[ar_slot_look_q[1]] <= 1'b1;
      end
      if (accept_i) begin
        tab_poison_q[alloc_slot_i] <= 1'b0;
      end
    end
  end

  assign tab_poison_o = tab_poison_q;

  // Response error event, complete once its line is read
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_evt_valid_q <= 1'b0;
    end else if (look_q[1] == LookRsp) begin
      rsp_evt_valid_q <= 1'b1;
    end else if (rsp_evt_pop) begin
      rsp_evt_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (look_q[1] == LookRsp) begin
      rsp_evt_q            <= '0;
      rsp_evt_q.src        <= ErrSrcMem;
      rsp_evt_q.sev        <= SevContained;
      rsp_evt_q.addr_valid <= !line_rd_ue;
      rsp_evt_q.addr       <= line_rd_ue ? '0 : {line_rd, LineOffWidth'(0)};
      rsp_evt_q.set        <= err_set_t'(llc_set_of({line_rd, LineOffWidth'(0)}));
      rsp_evt_q.syndrome   <= 8'(rsp_look_resp_q[1]);
    end
  end

  // The fill room of every slot needs its tracker in every cycle, so the
  // trackers are plain flops rather than a flop RAM behind read ports
  dbid_t slot_trk_q[Slots];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < Slots; slot++) begin
        slot_trk_q[slot] <= '0;
      end
    end else if (accept_i) begin
      slot_trk_q[alloc_slot_i] <= trk_i;
    end
  end

  assign in_trk_o   = slot_trk_q[in_slot_i];
  assign r_trk_o    = slot_trk_q[r_slot_i];
  assign fill_trk_o = slot_trk_q[fill_slot_i];
  assign slot_trk_o = slot_trk_q;

  // ===========================================================================
  // Slot table errors
  // ===========================================================================

  // A corrected address is logged with it. An uncorrectable one is
  // contained, because the line read for AR is poisoned, and a poisoned slot
  // does not log it again on its later lookups.
  logic     tab_err_push;
  err_evt_t tab_err_push_data;
  logic     tab_err_full;
  logic     tab_err_empty;
  logic     tab_err_pop;
  err_evt_t tab_err_head;
  logic     tab_err_lost;

  assign tab_err_push = (look_q[1] != LookNone) &&
                        (line_rd_ce || (line_rd_ue && !look_poison_q[1]));

  always_comb begin
    tab_err_push_data            = '0;
    tab_err_push_data.src        = ErrSrcMem;
    tab_err_push_data.sev        = line_rd_ue ? SevContained : SevCorrected;
    tab_err_push_data.addr_valid = !line_rd_ue;
    tab_err_push_data.addr       = line_rd_ue ? '0 : {line_rd, LineOffWidth'(0)};
    tab_err_push_data.set        = err_set_t'(llc_set_of({line_rd, LineOffWidth'(0)}));
    tab_err_push_data.syndrome   = SyndSlotTable;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (ErrDepth)
  ) u_tab_err (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (tab_err_push && !tab_err_lost),
      .push_data_i(tab_err_push_data),
      .full_o     (tab_err_full),
      .pop_i      (tab_err_pop),
      .pop_data_o (tab_err_head),
      .empty_o    (tab_err_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The lookups cannot stop, so an error that finds the queue full is not
  // kept. It is counted past the queue, as the tag, filter and data errors
  // are, so that it reaches the counters in time.
  assign tab_err_lost = tab_err_push && tab_err_full && !tab_err_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_lost_o <= '0;
    end else begin
      err_lost_o           <= '0;
      err_lost_o.ce        <= err_lost_count_t'(tab_err_lost && !line_rd_ue);
      err_lost_o.ue        <= err_lost_count_t'(tab_err_lost && line_rd_ue);
      err_lost_o.contained <= tab_err_lost && line_rd_ue;
    end
  end

  // ===========================================================================
  // Read buffer error events
  // ===========================================================================

  // These events go out ahead of the response errors. The pipe reads the
  // buffer at most every other cycle, which this queue covers, and the reads
  // cannot be stopped, so a faster error stream would overflow it.
  logic     buf_err_push;
  err_evt_t buf_err_push_data;
  logic     buf_err_full;
  logic     buf_err_empty;
  logic     buf_err_pop;
  err_evt_t buf_err_head;
  addr_t    rbuf_addr;

  // The slot can be freed and taken again before the read returns, so its
  // line address is looked up with the read. A lookup with a double-bit error
  // gives no address.
  assign rbuf_addr    = line_rd_ue ? '0 : {line_rd, LineOffWidth'(0)};
  assign buf_err_push = rbuf_err_valid_i && (|rbuf_ce_i || |rbuf_ue_i);

  always_comb begin
    buf_err_push_data            = '0;
    buf_err_push_data.src        = ErrSrcMem;
    buf_err_push_data.sev        = (|rbuf_ue_i) ? SevContained : SevCorrected;
    buf_err_push_data.addr_valid = !line_rd_ue;
    buf_err_push_data.addr       = rbuf_addr;
    buf_err_push_data.set        = err_set_t'(llc_set_of(rbuf_addr));
    buf_err_push_data.syndrome   = SyndReadBuffer;
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (ErrDepth)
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

  assign err_valid_o = !buf_err_empty || !tab_err_empty || rsp_evt_valid_q;
  assign buf_err_pop = err_ready_i && !buf_err_empty;
  assign tab_err_pop = err_ready_i && buf_err_empty && !tab_err_empty;
  assign rsp_evt_pop = err_ready_i && buf_err_empty && tab_err_empty && rsp_evt_valid_q;

  always_comb begin
    err_o = rsp_evt_q;
    if (!buf_err_empty) begin
      err_o = buf_err_head;
    end else if (!tab_err_empty) begin
      err_o = tab_err_head;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_rsp_err_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_err_push_i |-> !rsp_err_full || look_rsp);
  a_one_rsp_error_per_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_err_push_i |-> !rsp_pend_q[rsp_err_slot_i]);
  a_rsp_look_pending :
  assert property (@(posedge clk) disable iff (!rst_n) look_rsp |-> rsp_pend_q[rsp_err_head.slot]);
  a_buf_err_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) buf_err_push |-> !buf_err_full || buf_err_pop);
  a_tab_err_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      tab_err_lost |=> (err_lost_o.ce != '0) || (err_lost_o.ue != '0));

endmodule
