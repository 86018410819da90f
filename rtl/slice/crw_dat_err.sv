// =============================================================================
// crw_dat_err.sv : Data unit error lane with lost-error count
// =============================================================================

module crw_dat_err
  import crw_pkg::*;
#(
    parameter int unsigned Depth     = 4,
    parameter int unsigned Bufs      = 3,
    parameter int unsigned LostWidth = 16
) (
    input  logic                clk,
    input  logic                rst_n,
    // data array, which owns the lane in its cycles
    input  logic                arr_valid_i,
    input  err_evt_t            arr_err_i,
    // line buffers, queued
    input  logic     [Bufs-1:0] buf_valid_i,
    input  err_evt_t            buf_err_i  [Bufs],
    // lane to the error record
    output logic                err_valid_o,
    output err_evt_t            err_o,
    // a buffer error that found the queue full
    output logic                lost_o
);

  localparam int unsigned BufCountW = $clog2(Bufs + 1);

  typedef logic [LostWidth-1:0] lost_count_t;
  typedef logic [BufCountW-1:0] buf_count_t;

  localparam lost_count_t LostMax = '1;

  // ERR_SYND of a lost-error event
  localparam logic [7:0] SyndLost = 8'h80;

  logic        queue_push;
  err_evt_t    queue_push_data;
  logic        queue_full;
  logic        queue_empty;
  logic        queue_pop;
  err_evt_t    queue_head;
  logic        queue_free;
  buf_count_t  lost_ce;
  buf_count_t  lost_ue;
  lost_count_t lost_ce_q;
  lost_count_t lost_ue_q;
  logic        lost_pop;
  err_evt_t    lost_head;

  // ===========================================================================
  // Buffer error queue
  // ===========================================================================

  // The lowest buffer goes first, and the others of the cycle are lost
  assign queue_free = !queue_full || queue_pop;
  assign queue_push = (|buf_valid_i) && queue_free;

  always_comb begin
    logic taken;
    taken           = !queue_free;
    queue_push_data = buf_err_i[0];
    lost_ce         = '0;
    lost_ue         = '0;
    for (int index = Bufs - 1; index >= 0; index--) begin
      if (buf_valid_i[index]) queue_push_data = buf_err_i[index];
    end
    for (int index = 0; index < Bufs; index++) begin
      if (buf_valid_i[index]) begin
        if (!taken) begin
          taken = 1'b1;
        end else if (buf_err_i[index].sev == SevCorrected) begin
          lost_ce = lost_ce + 1'b1;
        end else begin
          lost_ue = lost_ue + 1'b1;
        end
      end
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
  crw_fifo #(
      .data_t(err_evt_t),
      .Depth (Depth)
  ) u_queue (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (queue_push),
      .push_data_i(queue_push_data),
      .full_o     (queue_full),
      .pop_i      (queue_pop),
      .pop_data_o (queue_head),
      .empty_o    (queue_empty),
      .count_o    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // ===========================================================================
  // Lost errors
  // ===========================================================================

  // An error that finds no room is kept as a count by severity and leaves
  // later as an event without location, so the record counts it and flags
  // the overflow. A count held at its maximum stops as the record counters do.
  assign lost_o = (lost_ce != '0) || (lost_ue != '0);

  always_comb begin
    lost_head            = '0;
    lost_head.src        = ErrSrcDat;
    lost_head.sev        = (lost_ue_q != '0) ? SevContained : SevCorrected;
    lost_head.addr_valid = 1'b0;
    lost_head.syndrome   = SyndLost;
  end

  assign lost_pop = !arr_valid_i && queue_empty && ((lost_ce_q != '0) || (lost_ue_q != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_ce_q <= '0;
      lost_ue_q <= '0;
    end else begin
      lost_ce_q <= count_lost(lost_ce_q, lost_ce, lost_pop && (lost_ue_q == '0));
      lost_ue_q <= count_lost(lost_ue_q, lost_ue, lost_pop && (lost_ue_q != '0));
    end
  end

  function automatic lost_count_t count_lost(lost_count_t count, buf_count_t added, logic sent);
    logic [LostWidth+1:0] next;
    next = (LostWidth + 2)'(count) + (LostWidth + 2)'(added) - (LostWidth + 2)'(sent);
    return (next > (LostWidth + 2)'(LostMax)) ? LostMax : next[LostWidth-1:0];
  endfunction

  // ===========================================================================
  // Lane
  // ===========================================================================

  assign queue_pop   = !arr_valid_i && !queue_empty;
  assign err_valid_o = arr_valid_i || !queue_empty || lost_pop;
  assign err_o       = arr_valid_i ? arr_err_i : (!queue_empty ? queue_head : lost_head);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_lane_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !(queue_pop && lost_pop));
  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost_o && (lost_ce_q != LostMax) && (lost_ue_q != LostMax) |=>
      (lost_ce_q != '0) || (lost_ue_q != '0));
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full || queue_pop);

endmodule
