// =============================================================================
// crw_dat_egr.sv : CompData egress with line RAM and bypass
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
    output dbid_t           last_trk_o,
    // buffer error of a line read from the array
    output logic            err_valid_o,
    output err_evt_t        err_o
);

  // Two data slots ahead of the array cover its two-cycle read at one line
  // per cycle, so the ring never holds more than Depth minus the slots
  localparam int unsigned Slots = 2;
  localparam int unsigned RamRows = 2 ** $clog2(Depth - Slots);
  localparam int unsigned RowPtrWidth = $clog2(RamRows);
  localparam int unsigned WindowWidth = $clog2(Slots + 1);
  localparam int unsigned HdrWidth = $bits(dat_flit_t) - BeatWidth;
  localparam int unsigned CheckWidth = crw_ecc_pkg::secded_check_bits(WordWidth);
  localparam int unsigned BeatCodeW = BeatWidth / WordWidth * (WordWidth + CheckWidth);
  localparam int unsigned LineCodeW = BeatsPerLine * BeatCodeW;

  // ERR_SYND of an egress buffer error, next to the ingress buffer's 0x00
  localparam logic [7:0] SyndEgress = 8'h40;

  typedef logic [RowPtrWidth-1:0] row_ptr_t;
  typedef logic [WindowWidth-1:0] window_t;
  typedef logic [BeatsPerLine-1:0] beat_vec_t;

  // Flit fields above the beat data, with the line's beat flags
  typedef struct packed {
    logic [HdrWidth-1:0] hdr;
    logic                one_beat;
    logic                poison_lo;
    logic                poison_hi;
  } head_t;

  // ===========================================================================
  // Headers, one per line held
  // ===========================================================================

  head_t                  push_head;
  head_t                  fifo_head;
  head_t                  current;
  logic                   fifo_empty;
  logic                   fifo_push;
  logic                   fifo_pop;
  logic  [CountWidth-1:0] fifo_count;

  assign push_head = '{
          hdr: line_i.hdr[$bits(dat_flit_t)-1:BeatWidth],
          one_beat: line_i.one_beat,
          poison_lo: line_i.poison_lo,
          poison_hi: line_i.poison_hi
      };

  /* verilator lint_off PINCONNECTEMPTY */  // the pipe counts free lines instead
  crw_fifo #(
      .data_t(head_t),
      .Depth (Depth)
  ) u_heads (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (fifo_push),
      .push_data_i(push_head),
      .full_o     (),
      .pop_i      (fifo_pop),
      .pop_data_o (fifo_head),
      .empty_o    (fifo_empty),
      .count_o    (fifo_count)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign free_o = 4'(Depth) - 4'(fifo_count);

  // ===========================================================================
  // Line array
  // ===========================================================================

  logic                       ram_write;
  logic                       ram_read;
  row_ptr_t                   wr_ptr_q;
  row_ptr_t                   rd_ptr_q;
  logic      [CountWidth-1:0] stored_q;
  logic      [ LineCodeW-1:0] wr_code;
  logic      [ LineCodeW-1:0] rd_code;
  line_t                      rd_data;
  beat_vec_t                  rd_ce;
  beat_vec_t                  rd_ue;

  for (genvar beat = 0; beat < BeatsPerLine; beat++) begin : g_code
    crw_beat_enc u_enc (
        .data_i(line_i.data[beat*BeatWidth+:BeatWidth]),
        .code_o(wr_code[beat*BeatCodeW+:BeatCodeW])
    );

    crw_beat_dec u_dec (
        .code_i   (rd_code[beat*BeatCodeW+:BeatCodeW]),
        .word_en_i('1),
        .data_o   (rd_data[beat*BeatWidth+:BeatWidth]),
        .ce_o     (rd_ce[beat]),
        .ue_o     (rd_ue[beat])
    );
  end

  crw_ram_1r1w #(
      .Depth      (RamRows),
      .Width      (LineCodeW),
      .ForceMacros(1'b1)
  ) u_ram (
      .clk      (clk),
      .rd_req_i (ram_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(rd_code),
      .wr_req_i (ram_write),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(wr_code),
      .wr_mask_i('1)
  );

  // ===========================================================================
  // Data slots
  // ===========================================================================

  logic      [Slots-1:0] slot_valid_q;
  line_t                 slot_data_q   [Slots];
  beat_vec_t             slot_ue_q     [Slots];
  logic                  head_slot_q;
  window_t               window_q;
  logic      [      1:0] rd_valid_q;
  logic                  rd_slot_q     [    2];
  row_ptr_t              rd_row_q      [    2];

  logic                  head_stored;
  logic                  head_arrives;
  logic                  bypass;
  logic                  have_line;
  line_t                 head_data;
  beat_vec_t             head_ue;
  dat_flit_t             current_flit;
  logic                  beat_index;
  logic                  beat_last;
  logic                  send;
  logic                  finish;
  logic                  finish_window;
  window_t               window_left;
  logic                  window_room;
  logic                  direct;
  logic                  store_direct;
  logic                  alloc_slot;
  logic                  next_beat_q;

  assign head_stored  = slot_valid_q[head_slot_q];
  assign head_arrives = rd_valid_q[1] && (rd_slot_q[1] == head_slot_q);

  // An empty egress presents the incoming line at once
  assign bypass       = fifo_empty && push_i;
  assign have_line    = head_stored || head_arrives || bypass;
  assign current      = fifo_empty ? push_head : fifo_head;

  always_comb begin
    if (head_stored) begin
      head_data = slot_data_q[head_slot_q];
      head_ue   = slot_ue_q[head_slot_q];
    end else if (head_arrives) begin
      head_data = rd_data;
      head_ue   = rd_ue;
    end else begin
      head_data = line_i.data;
      head_ue   = '0;
    end
  end

  // ===========================================================================
  // Beat selection
  // ===========================================================================

  // A one-beat line sends the beat its header names
  assign current_flit = {current.hdr, beat_t'(0)};
  assign beat_index = current.one_beat ? current_flit.beat : next_beat_q;
  assign beat_last = current.one_beat || beat_index;
  assign send = have_line && ready_i;

  always_comb begin
    beat_o = current_flit;
    beat_o.beat = beat_index;
    beat_o.last = beat_last;
    beat_o.poison = beat_index ? (current.poison_hi || head_ue[1]) : (current.poison_lo || head_ue[0]);
    beat_o.data = beat_index ? head_data[BeatWidth+:BeatWidth] : head_data[0+:BeatWidth];
  end

  assign valid_o = send;

  // The last beat is reported to the tracker a cycle after it leaves. A line
  // bypassed in its push cycle would otherwise carry the pipe's push through
  // to the tracker's completion.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_o     <= 1'b0;
      last_trk_o <= '0;
    end else begin
      last_o     <= send && beat_last;
      last_trk_o <= beat_o.dbid;
    end
  end

  // ===========================================================================
  // Queue control
  // ===========================================================================

  // Lines take a slot directly while no older line waits in the array, and
  // a bypassed line that leaves whole in its arrival cycle is never stored.
  assign finish        = send && beat_last;
  assign finish_window = finish && !bypass;
  assign window_left   = window_q - window_t'(finish_window);
  assign window_room   = window_left < window_t'(Slots);
  assign ram_read      = (stored_q != '0) && window_room;
  assign direct        = push_i && (stored_q == '0) && window_room;
  assign store_direct  = direct && !(bypass && finish);
  assign ram_write     = push_i && !direct;
  assign alloc_slot    = head_slot_q ^ window_q[0];

  assign fifo_push     = push_i && !(bypass && finish);
  assign fifo_pop      = !fifo_empty && finish;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      stored_q     <= '0;
      window_q     <= '0;
      head_slot_q  <= 1'b0;
      slot_valid_q <= '0;
      rd_valid_q   <= '0;
      next_beat_q  <= 1'b0;
    end else begin
      if (ram_write) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (ram_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      stored_q <= stored_q + CountWidth'(ram_write) - CountWidth'(ram_read);
      window_q <= window_left + window_t'(ram_read) + window_t'(store_direct);
      if (finish_window) begin
        head_slot_q <= !head_slot_q;
      end
      rd_valid_q <= {rd_valid_q[0], ram_read};

      // Arrival, then the finished head, then a line written directly
      if (rd_valid_q[1]) begin
        slot_valid_q[rd_slot_q[1]] <= 1'b1;
      end
      if (finish_window) begin
        slot_valid_q[head_slot_q] <= 1'b0;
      end
      if (store_direct) begin
        slot_valid_q[alloc_slot] <= 1'b1;
      end

      if (send) begin
        next_beat_q <= !beat_last;
      end
    end
  end

  always_ff @(posedge clk) begin
    rd_slot_q[0] <= alloc_slot;
    rd_row_q[0]  <= rd_ptr_q;
    rd_slot_q[1] <= rd_slot_q[0];
    rd_row_q[1]  <= rd_row_q[0];
    if (rd_valid_q[1]) begin
      slot_data_q[rd_slot_q[1]] <= rd_data;
      slot_ue_q[rd_slot_q[1]]   <= rd_ue;
    end
    if (store_direct) begin
      slot_data_q[alloc_slot] <= line_i.data;
      slot_ue_q[alloc_slot]   <= '0;
    end
  end

  // ===========================================================================
  // Error events
  // ===========================================================================

  always_comb begin
    err_o          = '0;
    err_o.src      = ErrSrcDat;
    err_o.sev      = (|rd_ue) ? SevContained : SevCorrected;
    err_o.set      = err_set_t'(rd_row_q[1]);
    err_o.syndrome = SyndEgress;
  end

  assign err_valid_o = rd_valid_q[1] && (|rd_ce || |rd_ue);

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_second_beat_two_beat_line :
  assert property (@(posedge clk) disable iff (!rst_n) next_beat_q |-> !fifo_empty && !fifo_head.one_beat);
  a_head_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n) !fifo_empty |-> have_line);
  a_array_behind_full_window :
  assert property (@(posedge clk) disable iff (!rst_n) stored_q != '0 |-> window_q == window_t'(Slots));
  a_lines_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      CountWidth'(window_q) + stored_q == fifo_count);
  a_arrival_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid_q[1] |-> !slot_valid_q[rd_slot_q[1]]);
  a_direct_slot_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      store_direct |-> !slot_valid_q[alloc_slot] || (finish_window && alloc_slot == head_slot_q));
  a_no_push_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> fifo_count < CountWidth'(Depth));

endmodule
