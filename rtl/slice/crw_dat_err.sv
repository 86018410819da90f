// =============================================================================
// crw_dat_err.sv : Data unit error lane and lost-error count
// =============================================================================

module crw_dat_err
  import crw_pkg::*;
#(
    parameter int unsigned Depth = 4,
    parameter int unsigned Bufs  = 3
) (
    input  logic                 clk,
    input  logic                 rst_n,
    // data array, which owns the lane in its cycles
    input  logic                 arr_valid_i,
    input  err_evt_t             arr_err_i,
    // line buffers, queued
    input  logic      [Bufs-1:0] buf_valid_i,
    input  err_evt_t             buf_err_i  [Bufs],
    // lane to the error record
    output logic                 err_valid_o,
    output err_evt_t             err_o,
    // buffer errors that found the queue full
    output err_lost_t            lost_o
);

  localparam int unsigned BufCountW = $clog2(Bufs + 1);

  typedef logic [BufCountW-1:0] buf_count_t;

  logic       queue_push;
  err_evt_t   queue_push_data;
  logic       queue_full;
  logic       queue_empty;
  logic       queue_pop;
  err_evt_t   queue_head;
  logic       queue_free;
  buf_count_t lost_ce;
  buf_count_t lost_ue;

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

  // An error that finds no room leaves at once as a count past the queue
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_o <= '0;
    end else begin
      lost_o.ce          <= err_lost_count_t'(lost_ce);
      lost_o.ue          <= err_lost_count_t'(lost_ue);
      lost_o.contained   <= lost_ue != '0;
      lost_o.uncontained <= 1'b0;
    end
  end

  // ===========================================================================
  // Lane
  // ===========================================================================

  // The array owns the lane in its cycles. It reads only every other cycle
  // (slot A), and each of its errors takes a correction write in a later
  // cycle, so the queue head never waits more than a few cycles.
  assign queue_pop   = !arr_valid_i && !queue_empty;
  assign err_valid_o = arr_valid_i || !queue_empty;
  assign err_o       = arr_valid_i ? arr_err_i : queue_head;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // Cycles the queue head has waited for the lane
  localparam int unsigned HeadWaitMax = 16;

  logic [4:0] head_wait_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_wait_q <= '0;
    end else if (queue_empty || queue_pop) begin
      head_wait_q <= '0;
    end else if (head_wait_q != '1) begin
      head_wait_q <= head_wait_q + 1'b1;
    end
  end

  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      (lost_ce != '0) || (lost_ue != '0) |=> (lost_o.ce != '0) || (lost_o.ue != '0));
  a_head_wait :
  assert property (@(posedge clk) disable iff (!rst_n) head_wait_q < 5'(HeadWaitMax));
  a_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> !queue_full || queue_pop);

endmodule
