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
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input  logic                               clk,
    input  logic                               rst_n,
    // errors of one pass
    input  logic                               push_i,
    input  logic     [    Ways-1:0][Kinds-1:0] kind_i,
    input  data_t                              data_i,
    output logic                               full_o,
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

  typedef struct packed {
    logic [Ways-1:0][Kinds-1:0] kind;
    data_t                      data;
  } record_t;

  record_t                  push_record;
  record_t                  head;
  logic                     empty;
  logic    [CountWidth-1:0] queued;
  logic                     pop;
  logic    [     Slots-1:0] done_q;
  logic    [     Slots-1:0] pending;
  logic    [     Slots-1:0] pick;

  assign push_record = '{kind: kind_i, data: data_i};

  crw_fifo #(
      .data_t(record_t),
      .Depth (Depth)
  ) u_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_i),
      .push_data_i(push_record),
      .full_o     (full_o),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (empty),
      .count_o    (queued)
  );

  assign head_o  = head.data;

  // ===========================================================================
  // Head record, lowest way and kind first
  // ===========================================================================

  assign pending = empty ? '0 : (head.kind & ~done_q);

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
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o);
  a_push_has_error :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> kind_i != '0);
  a_queued_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (queued == '0));
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  /* verilator lint_on SYNCASYNCNET */

endmodule
