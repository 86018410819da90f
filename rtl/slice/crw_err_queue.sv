// =============================================================================
// crw_err_queue.sv : Per-way error record queue and pick
// =============================================================================

module crw_err_queue
  import crw_pkg::*;
#(
    parameter  type         data_t    = logic,
    parameter  int unsigned Ways      = 16,
    parameter  int unsigned Kinds     = 2,
    parameter  int unsigned Depth     = 4,
    parameter  err_src_e    Source    = ErrSrcTag,
    parameter  int unsigned LostWidth = 16,
    localparam int unsigned WayWidth  = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // errors of one pass
    input  logic                               push_i,
    input  logic     [    Ways-1:0][Kinds-1:0] kind_i,
    input  data_t                              data_i,
    input  err_sev_e                           push_sev_i,
    // head record and the event picked from it
    output data_t                              head_o,
    output logic     [WayWidth-1:0]            pick_way_o,
    output logic     [   Kinds-1:0]            pick_kind_o,
    input  err_evt_t                           event_i,
    // one event per cycle
    output logic                               err_valid_o,
    output err_evt_t                           err_o
);

  localparam int unsigned Slots = Ways * Kinds;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  // Records behind the head wait in a ring of eight rows, so that it maps to
  // register-file macros. It never holds more than Depth minus the head.
  localparam int unsigned RamRows = 8;
  localparam int unsigned RowPtrWidth = $clog2(RamRows);

  typedef logic [RowPtrWidth-1:0] row_ptr_t;
  typedef logic [LostWidth-1:0] lost_count_t;

  localparam lost_count_t LostMax = '1;
  localparam int unsigned Sevs = 3;

  // ERR_SYND of a lost-error event, above the 7-bit tag syndromes
  localparam logic [7:0] SyndLost = 8'h80;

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

  assign push_record = '{kind: kind_i, data: data_i};
  assign full        = (count_q == CountWidth'(Depth));
  assign accept      = push_i && !full;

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

  // A record that finds the queue full is kept as a count by its most severe
  // error and leaves later as an event without location, so the record
  // counts it and flags the overflow. A count held at its maximum stops.
  lost_count_t            lost_q     [Sevs];
  logic                   lost;
  logic        [Sevs-1:0] lost_held;
  logic        [Sevs-1:0] lost_send;
  logic                   lost_valid;
  err_evt_t               lost_event;

  assign lost = push_i && full;

  always_comb begin
    for (int sev = 0; sev < Sevs; sev++) begin
      lost_held[sev] = (lost_q[sev] != '0);
    end
  end

  // Queued records go first, then the most severe count
  assign lost_valid = (count_q == '0) && (lost_held != '0);

  always_comb begin
    lost_send = '0;
    if (lost_valid) begin
      if (lost_held[SevUncontained]) begin
        lost_send[SevUncontained] = 1'b1;
      end else if (lost_held[SevContained]) begin
        lost_send[SevContained] = 1'b1;
      end else begin
        lost_send[SevCorrected] = 1'b1;
      end
    end
  end

  always_comb begin
    lost_event          = '0;
    lost_event.src      = Source;
    lost_event.syndrome = SyndLost;
    if (lost_send[SevUncontained]) begin
      lost_event.sev = SevUncontained;
    end else if (lost_send[SevContained]) begin
      lost_event.sev = SevContained;
    end else begin
      lost_event.sev = SevCorrected;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int sev = 0; sev < Sevs; sev++) begin
        lost_q[sev] <= '0;
      end
    end else begin
      for (int sev = 0; sev < Sevs; sev++) begin
        if (lost && (int'(push_sev_i) == sev) && !lost_send[sev]) begin
          lost_q[sev] <= (lost_q[sev] == LostMax) ? LostMax : lost_q[sev] + 1'b1;
        end else if (lost_send[sev] && !(lost && (int'(push_sev_i) == sev))) begin
          lost_q[sev] <= lost_q[sev] - 1'b1;
        end
      end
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
      err_valid_o <= (pending != '0) || lost_valid;
      err_o       <= (pending != '0) ? event_i : lost_event;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_lost_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      lost && (lost_q[push_sev_i] != LostMax) |=> lost_held != '0);
  a_lane_one_owner :
  assert property (@(posedge clk) disable iff (!rst_n) !((pending != '0) && lost_valid));
  a_push_sev_known :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> int'(push_sev_i) < Sevs);
  a_push_has_error :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> kind_i != '0);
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
