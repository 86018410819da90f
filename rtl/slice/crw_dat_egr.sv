// =============================================================================
// crw_dat_egr.sv : CompData egress line FIFO with bypass
// =============================================================================

module crw_dat_egr
  import crw_pkg::*;
#(
    parameter  int unsigned Depth      = 4,
    localparam int unsigned CountWidth = $clog2(Depth + 1),
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1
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

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  logic      [  PtrWidth-1:0] wr_ptr_q;
  logic      [  PtrWidth-1:0] rd_ptr_q;
  logic      [CountWidth-1:0] count_q;
  logic                       fifo_full;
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

  crw_ram_flop #(
      .data_t(egr_line_t),
      .Depth (Depth)
  ) u_lines (
      .clk      (clk),
      .rst_n    (rst_n),
      .wr_en_i  (fifo_push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(line_i),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(head)
  );

  assign fifo_count = count_q;
  assign fifo_full  = (count_q == CountWidth'(Depth));
  assign fifo_empty = (count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (fifo_push) begin
        wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (fifo_pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (fifo_push && !fifo_pop) begin
        count_q <= count_q + 1'b1;
      end else if (fifo_pop && !fifo_push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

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

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> !fifo_full || fifo_pop);
  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> !fifo_empty);
  a_ptr_agree :
  assert property (@(posedge clk) disable iff (!rst_n)
                   fifo_empty || fifo_full |-> wr_ptr_q == rd_ptr_q);
  a_depth_fits :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_count <= CountWidth'(Depth));
  a_second_beat_two_beat_line :
  assert property (@(posedge clk) disable iff (!rst_n) next_beat_q |-> !fifo_empty && !head.one_beat);

endmodule
