// =============================================================================
// crw_sf_err.sv : Snoop filter error event queue
// =============================================================================

module crw_sf_err
  import crw_pkg::*;
#(
    parameter  int unsigned Ways       = 16,
    parameter  int unsigned SetWidth   = 12,
    parameter  int unsigned TagWidth   = 30,
    parameter  int unsigned CheckWidth = 7,
    parameter  int unsigned Depth      = 4,
    localparam int unsigned Kinds      = 2
) (
    input  logic                                    clk,
    input  logic                                    rst_n,
    // errors of one pass, per way: tag code, presence and owner parity
    input  logic                                    push_i,
    input  logic     [SetWidth-1:0]                 set_i,
    input  logic     [    Ways-1:0][  TagWidth-1:0] tag_i,
    input  logic     [    Ways-1:0][     Kinds-1:0] kind_i,
    input  logic     [    Ways-1:0]                 ue_i,
    input  logic     [    Ways-1:0][CheckWidth-1:0] syndrome_i,
    output logic                                    full_o,
    // one event per cycle
    output logic                                    err_valid_o,
    output err_evt_t                                err_o
);

  localparam int unsigned KindTag = 0;
  localparam int unsigned Slots = Ways * Kinds;
  localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned SyndromeWidth = $bits(err_o.syndrome);

  typedef struct packed {
    logic [SetWidth-1:0]             set;
    logic [Ways-1:0][TagWidth-1:0]   tag;
    logic [Ways-1:0][Kinds-1:0]      kind;
    logic [Ways-1:0]                 ue;
    logic [Ways-1:0][CheckWidth-1:0] syndrome;
  } record_t;

  record_t                   push_record;
  record_t                   head;
  logic                      empty;
  logic     [CountWidth-1:0] queued;
  logic                      pop;
  logic     [     Slots-1:0] done_q;
  logic     [     Slots-1:0] pending;
  logic     [     Slots-1:0] pick;
  logic     [  WayWidth-1:0] pick_way;
  logic     [     Kinds-1:0] pick_kind;
  err_evt_t                  event_d;

  assign push_record = '{set: set_i, tag: tag_i, kind: kind_i, ue: ue_i, syndrome: syndrome_i};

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

  // ===========================================================================
  // Head record, lowest way and kind first
  // ===========================================================================

  assign pending = empty ? '0 : (head.kind & ~done_q);

  always_comb begin
    pick      = '0;
    pick_way  = '0;
    pick_kind = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      for (int k = Kinds - 1; k >= 0; k--) begin
        if (pending[w*Kinds+k]) begin
          pick            = '0;
          pick[w*Kinds+k] = 1'b1;
          pick_way        = WayWidth'(w);
          pick_kind       = '0;
          pick_kind[k]    = 1'b1;
        end
      end
    end
  end

  assign pop = (pending != '0) && (pending == pick);

  // A double-bit tag error leaves no trusted address
  always_comb begin
    event_d            = '0;
    event_d.src        = ErrSrcSf;
    event_d.set        = err_set_t'(head.set);
    event_d.way        = llc_way_t'(pick_way);
    event_d.sev        = SevCorrected;
    event_d.addr_valid = 1'b1;
    event_d.addr       = addr_t'({head.tag[pick_way], head.set, LineOffWidth'(0)});
    if (pick_kind[KindTag]) begin
      event_d.syndrome = SyndromeWidth'(head.syndrome[pick_way]);
      if (head.ue[pick_way]) begin
        event_d.sev        = SevUncontained;
        event_d.addr_valid = 1'b0;
        event_d.addr       = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q      <= '0;
      err_valid_o <= 1'b0;
      err_o       <= '0;
    end else begin
      done_q      <= pop ? '0 : (done_q | pick);
      err_valid_o <= (pending != '0);
      err_o       <= event_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o);
  a_push_has_error :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> kind_i != '0);
  a_queued_empty :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (queued == '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule
