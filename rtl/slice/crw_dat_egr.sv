// =============================================================================
// crw_dat_egr.sv : CompData egress line FIFO with bypass
// =============================================================================

module crw_dat_egr
  import crw_pkg::*;
#(
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic            clk,
    input  logic            rst_n,
    input  logic            push_i,
    input  egr_line_t       line_i,
    output logic      [3:0] free_o,
    output logic            valid_o,
    output dat_flit_t       beat_o,
    input  logic            ready_i,
    output logic            last_o,
    output dbid_t           last_trk_o
);

  logic                       fifo_empty;
  logic                       fifo_push;
  logic                       fifo_pop;
  logic      [CountWidth-1:0] fifo_count;
  egr_line_t                  head;

  // Beat of the head line that goes next
  logic                       next_beat_q;

  egr_line_t                  current;
  logic                       have_line;
  logic                       bypass;
  logic                       beat_index;
  logic                       beat_last;
  logic                       send;

  // ===========================================================================
  // Line storage
  // ===========================================================================

  /* verilator lint_off PINCONNECTEMPTY */  // the pipe counts free lines instead
  crw_fifo #(
      .data_t(egr_line_t),
      .Depth (Depth)
  ) u_lines (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (fifo_push),
      .push_data_i(line_i),
      .full_o     (),
      .pop_i      (fifo_pop),
      .pop_data_o (head),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_o     = 4'(Depth) - 4'(fifo_count);

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  // An empty FIFO presents the incoming line at once
  assign bypass     = fifo_empty && push_i;
  assign have_line  = !fifo_empty || push_i;
  assign current    = fifo_empty ? line_i : head;

  // A one-beat line sends the beat its header names
  assign beat_index = current.one_beat ? current.hdr.beat : next_beat_q;
  assign beat_last  = current.one_beat || beat_index;
  assign send       = have_line && ready_i;

  always_comb begin
    beat_o        = current.hdr;
    beat_o.beat   = beat_index;
    beat_o.last   = beat_last;
    beat_o.poison = beat_index ? current.poison_hi : current.poison_lo;
    beat_o.data   = beat_index ? current.data[BeatWidth+:BeatWidth] : current.data[0+:BeatWidth];
  end

  assign valid_o    = send;
  assign last_o     = send && beat_last;
  assign last_trk_o = current.hdr.dbid;

  // ===========================================================================
  // Queue control
  // ===========================================================================

  // A bypassed line that leaves whole in its arrival cycle is never stored
  assign fifo_push  = push_i && !(bypass && send && beat_last);
  assign fifo_pop   = !fifo_empty && send && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_beat_q <= 1'b0;
    end else if (send) begin
      next_beat_q <= !beat_last;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_second_beat_two_beat_line :
  assert property (@(posedge clk) disable iff (!rst_n) next_beat_q |-> !fifo_empty && !head.one_beat);

endmodule
