// =============================================================================
// crw_err_queue.sv : Per-way error record queue and pick
// =============================================================================

module crw_err_queue
  import crw_pkg::*;
#(
    parameter  type         data_t   = logic,
    parameter  int unsigned Ways     = 16,
    parameter  int unsigned Kinds    = 2,
    parameter  int unsigned Depth    = 4,
    // events held at most, so that the last one leaves in time
    parameter  int unsigned Events   = 20,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                                clk,
    input  logic                                rst_n,
    // errors of one pass
    input  logic                                push_i,
    input  logic      [    Ways-1:0][Kinds-1:0] kind_i,
    input  data_t                               data_i,
    input  err_lost_t                           push_count_i,
    // head record and the event picked from it
    output data_t                               head_o,
    output logic      [WayWidth-1:0]            pick_way_o,
    output logic      [   Kinds-1:0]            pick_kind_o,
    input  err_evt_t                            event_i,
    // one event per cycle
    output logic                                err_valid_o,
    output err_evt_t                            err_o,
    // errors of a pass that found the queue full
    output err_lost_t                           lost_o
);

  localparam int unsigned Slots = Ways * Kinds;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned EventWidth = $clog2(Events + 1);
  localparam int unsigned AfterWidth = ErrLostWidth + 2;

  // Records behind the head wait in a ring of eight rows, so that it maps to
  // register-file macros. It never holds more than Depth minus the head.
  localparam int unsigned RamRows = 8;
  localparam int unsigned RowPtrWidth = $clog2(RamRows);

  typedef logic [RowPtrWidth-1:0] row_ptr_t;

  typedef struct packed {
    logic [Ways-1:0][Kinds-1:0] kind;
    data_t                      data;
  } record_t;

  record_t                   push_record;
  record_t                   head;
  record_t                   head_q;
  record_t                   ram_record;
  logic                      head_valid_q;
  logic     [           1:0] rd_valid_q;
  logic                      head_ready;
  logic                      head_busy;
  logic                      direct;
  logic                      ram_write;
  logic                      ram_read;
  row_ptr_t                  wr_ptr_q;
  row_ptr_t                  rd_ptr_q;
  logic     [CountWidth-1:0] stored_q;
  logic     [CountWidth-1:0] count_q;
  logic                      pop;
  logic     [     Slots-1:0] done_q;
  logic     [     Slots-1:0] pending;
  logic     [     Slots-1:0] pick;
  logic     [     Slots-1:0] rest;
  logic                      last_soon;
  logic                      full;
  logic                      accept;

  // The queue is full at Depth records, or when the record's errors would
  // take the events held past Events
  logic     [EventWidth-1:0] events_q;
  logic     [AfterWidth-1:0] events_after;

  // Counted from the error bits alone, which the severity split of the
  // lost count would only lengthen
  assign events_after = AfterWidth'(events_q) + AfterWidth'($countones(kind_i));
  assign push_record = '{kind: kind_i, data: data_i};
  assign full = (count_q == CountWidth'(Depth)) || (events_after > AfterWidth'(Events));
  assign accept = push_i && !full;

  // ===========================================================================
  // Record array
  // ===========================================================================

  crw_ram_1r1w #(
      .Depth(RamRows),
      .Width($bits(record_t))
  ) u_ram (
      .clk      (clk),
      .rd_req_i (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_record),
      .wr_req_i (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(push_record),
      .wr_mask_i('1)
  );

  // ===========================================================================
  // Head, prefetched
  // ===========================================================================

  // The head is the register or the array row arriving in this cycle. The
  // next row is read in the cycle before the head's last event, so that it
  // arrives as the head leaves.
  assign head_ready = head_valid_q || rd_valid_q[1];
  assign head_busy  = head_valid_q || (rd_valid_q != '0);
  assign head       = head_valid_q ? head_q : ram_record;
  assign head_o     = head.data;

  assign rest       = pending & ~pick;
  assign last_soon  = (rest & (rest - Slots'(1))) == '0;

  assign direct     = accept && (stored_q == '0) && !rd_valid_q[0] && (!head_ready || pop);
  assign ram_write  = accept && !direct;
  assign ram_read   = (stored_q != '0) && !rd_valid_q[0] && (head_ready ? last_soon : !head_busy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      count_q      <= '0;
      events_q     <= '0;
      head_valid_q <= 1'b0;
      rd_valid_q   <= '0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q   <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      count_q    <= count_q + CountWidth'(accept) - CountWidth'(pop);
      events_q   <= (accept ? EventWidth'(events_after) : events_q) - EventWidth'(pending != '0);
      rd_valid_q <= {rd_valid_q[0], ram_read};
      if (direct) begin
        head_valid_q <= 1'b1;
      end else if (rd_valid_q[1] && !pop) begin
        head_valid_q <= 1'b1;
      end else if (pop) begin
        head_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (direct) begin
      head_q <= push_record;
    end else if (rd_valid_q[1] && !pop) begin
      head_q <= ram_record;
    end
  end

  // ===========================================================================
  // Head record, lowest way and kind first
  // ===========================================================================

  assign pending = head_ready ? (head.kind & ~done_q) : '0;

  always_comb begin
    pick        = '0;
    pick_way_o  = '0;
    pick_kind_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      for (int k = Kinds - 1; k >= 0; k--) begin
        if (pending[w*Kinds+k]) begin
          pick            = '0;
          pick[w*Kinds+k] = 1'b1;
          pick_way_o      = WayWidth'(w);
          pick_kind_o     = '0;
          pick_kind_o[k]  = 1'b1;
        end
      end
    end
  end

  // The record leaves with its last event
  assign pop = (pending != '0) && (pending == pick);

  // ===========================================================================
  // Lost records
  // ===========================================================================

  // A record that finds the queue full is not kept. Its error counts leave
  // at once past the queue, so that they reach the counters in time.
  logic lost;

  assign lost = push_i && full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_o <= '0;
    end else begin
      lost_o <= lost ? push_count_i : '0;
    end
  end

  // ===========================================================================
  // Lane
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= '0;
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      done_q      <= pop ? '0 : (done_q | pick);
      err_valid_o <= (pending != '0);
      err_o       <= event_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost |=> (lost_o.ce != '0) || (lost_o.ue != '0));
  a_push_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n)
      push_i |-> 32'(push_count_i.ce) + 32'(push_count_i.ue) == $countones(
      kind_i
  ));
  a_push_has_error :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> kind_i != '0);
  a_events_empty :
  assert property (@(posedge clk) disable iff (!rst_n) count_q == '0 |-> events_q == '0);
  a_events_of_head :
  assert property (@(posedge clk) disable iff (!rst_n)
      (count_q == CountWidth'(1)) && head_ready |-> 32'(events_q) == $countones(
      pending
  ));
  a_events_bound :
  assert property (@(posedge clk) disable iff (!rst_n) int'(events_q) <= Events);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  a_records_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      stored_q + CountWidth'(head_valid_q) + CountWidth'(rd_valid_q[0]) +
      CountWidth'(rd_valid_q[1]) == count_q);
  a_arrival_after_head :
  assert property (@(posedge clk) disable iff (!rst_n) rd_valid_q[1] |-> !head_valid_q);
  a_head_when_queued :
  assert property (@(posedge clk) disable iff (!rst_n) count_q != '0 |-> head_busy);
  /* verilator lint_on SYNCASYNCNET */

endmodule
