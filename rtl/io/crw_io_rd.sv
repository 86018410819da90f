// =============================================================================
// crw_io_rd.sv : I/O bridge read bursts and reorder buffer
// =============================================================================

module crw_io_rd
  import crw_pkg::*;
  import crw_io_pkg::*;
#(
    parameter  cfg_t        Cfg        = CrwCfgFull,
    parameter  int unsigned RobLines   = Cfg.NumSlices * Cfg.TrkIo / Cfg.NumIo,
    parameter  int unsigned ArDepth    = 8,
    localparam int unsigned EntryWidth = $clog2(RobLines)
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // AXI read channels
    input  logic                           ar_valid_i,
    input  axi_ax_t                        ar_i,
    output logic                           ar_ready_o,
    output logic                           r_valid_o,
    output axi_r_t                         r_o,
    input  logic                           r_ready_i,
    // lines pushed into the slice queues
    output logic                           push_valid_o,
    output logic       [   EntryWidth-1:0] push_entry_o,
    output line_addr_t                     push_line_o,
    output line_addr_t                     entry_line_o [RobLines],
    input  logic                           take_valid_i,
    input  logic       [   EntryWidth-1:0] take_entry_i,
    // CompData beats and error completions
    input  logic                           fill_valid_i,
    input  logic       [   EntryWidth-1:0] fill_entry_i,
    input  logic                           fill_beat_i,
    input  beat_t                          fill_data_i,
    input  logic                           fill_poison_i,
    input  logic                           fail_valid_i,
    input  logic       [   EntryWidth-1:0] fail_entry_i
);

  localparam int unsigned PtrWidth = $clog2(ArDepth);
  localparam int unsigned ArCountWidth = $clog2(ArDepth + 1);
  localparam int unsigned UsedWidth = $clog2(RobLines + 1);
  localparam int unsigned RowWidth = EntryWidth + 1;
  localparam int unsigned RobRows = 2 * RobLines;
  localparam int unsigned RamWidth = BeatWidth + 1;
  localparam int unsigned RDepth = 4;
  localparam int unsigned RCountWidth = $clog2(RDepth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [EntryWidth-1:0] entry_t;

  typedef struct packed {
    axi_id_t id;
    logic    last;
    logic    failed;
    logic    malformed;
  } r_side_t;

  // ===========================================================================
  // Burst table
  // ===========================================================================

  io_burst_t                    burst_q    [ArDepth];
  entry_t                       base_q     [ArDepth];
  logic      [     ArDepth-1:0] based_q;
  ptr_t                         wr_ptr_q;
  ptr_t                         req_ptr_q;
  ptr_t                         rsp_ptr_q;
  logic      [ArCountWidth-1:0] count_q;
  logic      [ArCountWidth-1:0] unwalked_q;

  logic                         ar_fire;
  logic                         walk_start;
  logic                         walk_done;
  logic                         rsp_done;

  assign ar_ready_o = (count_q != ArCountWidth'(ArDepth));
  assign ar_fire    = ar_valid_i && ar_ready_o;

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      burst_q[wr_ptr_q] <= burst_decode(ar_i);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q   <= '0;
      req_ptr_q  <= '0;
      rsp_ptr_q  <= '0;
      count_q    <= '0;
      unwalked_q <= '0;
    end else begin
      if (ar_fire) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (walk_done) begin
        req_ptr_q <= req_ptr_q + 1'b1;
      end
      if (rsp_done) begin
        rsp_ptr_q <= rsp_ptr_q + 1'b1;
      end
      count_q    <= count_q + ArCountWidth'(ar_fire) - ArCountWidth'(rsp_done);
      unwalked_q <= unwalked_q + ArCountWidth'(ar_fire) - ArCountWidth'(walk_done);
    end
  end

  // ===========================================================================
  // Line walker
  // ===========================================================================

  logic                        walk_active_q;
  line_addr_t                  walk_line_q;
  line_count_t                 walk_left_q;
  io_burst_t                   walk_burst;
  logic                        walk_emit;
  line_addr_t                  entry_line_q  [RobLines];
  entry_t                      alloc_ptr_q;
  entry_t                      head_ptr_q;
  logic        [UsedWidth-1:0] used_q;
  logic        [UsedWidth-1:0] release_count;

  assign walk_burst = burst_q[req_ptr_q];
  assign walk_start = !walk_active_q && (unwalked_q != '0);
  assign walk_emit = walk_active_q && (used_q != UsedWidth'(RobLines));
  assign walk_done  = (walk_start && (walk_burst.lines == '0)) ||
      (walk_emit && (walk_left_q == line_count_t'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_left_q   <= '0;
      based_q       <= '0;
      alloc_ptr_q   <= '0;
      head_ptr_q    <= '0;
      used_q        <= '0;
    end else begin
      if (walk_start) begin
        walk_active_q      <= (walk_burst.lines != '0);
        walk_left_q        <= walk_burst.lines;
        based_q[req_ptr_q] <= 1'b1;
      end else if (walk_emit) begin
        walk_left_q <= walk_left_q - 1'b1;
        if (walk_left_q == line_count_t'(1)) begin
          walk_active_q <= 1'b0;
        end
      end
      if (rsp_done) begin
        based_q[rsp_ptr_q] <= 1'b0;
      end

      if (walk_emit) begin
        alloc_ptr_q <= alloc_ptr_q + 1'b1;
      end
      head_ptr_q <= head_ptr_q + entry_t'(release_count);
      used_q     <= used_q + UsedWidth'(walk_emit) - release_count;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_line_q       <= walk_burst.addr[AddrWidth-1:LineOffWidth];
      base_q[req_ptr_q] <= alloc_ptr_q;
    end else if (walk_emit) begin
      walk_line_q <= line_next(walk_line_q, walk_burst);
    end
    if (walk_emit) begin
      entry_line_q[alloc_ptr_q] <= walk_line_q;
    end
  end

  assign push_valid_o = walk_emit;
  assign push_entry_o = alloc_ptr_q;
  assign push_line_o  = walk_line_q;
  assign entry_line_o = entry_line_q;

  // ===========================================================================
  // Reorder buffer
  // ===========================================================================

  logic [RobLines-1:0] beat_valid_q[2];
  logic [RobLines-1:0] failed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q[0] <= '0;
      beat_valid_q[1] <= '0;
      failed_q        <= '0;
    end else begin
      if (walk_emit) begin
        beat_valid_q[0][alloc_ptr_q] <= 1'b0;
        beat_valid_q[1][alloc_ptr_q] <= 1'b0;
        failed_q[alloc_ptr_q]        <= 1'b0;
      end
      if (fill_valid_i) begin
        beat_valid_q[fill_beat_i][fill_entry_i] <= 1'b1;
      end
      if (fail_valid_i) begin
        beat_valid_q[0][fail_entry_i] <= 1'b1;
        beat_valid_q[1][fail_entry_i] <= 1'b1;
        failed_q[fail_entry_i]        <= 1'b1;
      end
    end
  end

  logic                rob_rd;
  logic [RowWidth-1:0] rob_rd_row;
  logic [RamWidth-1:0] rob_rd_data;

  crw_ram_1r1w #(
      .Depth(RobRows),
      .Width(RamWidth)
  ) u_rob (
      .clk      (clk),
      .rd_req_i (rob_rd),
      .rd_addr_i(rob_rd_row),
      .rd_data_o(rob_rd_data),
      .wr_req_i (fill_valid_i),
      .wr_addr_i({fill_entry_i, fill_beat_i}),
      .wr_data_i({fill_poison_i, fill_data_i}),
      .wr_mask_i('1)
  );

  // ===========================================================================
  // Response walker
  // ===========================================================================

  logic                          rsp_active_q;
  addr_t                         rsp_addr_q;
  logic        [            7:0] rsp_beat_q;
  io_burst_t                     rsp_burst;
  line_count_t                   rsp_ordinal;
  line_count_t                   next_ordinal;
  addr_t                         next_addr;
  entry_t                        rsp_entry;
  logic                          rsp_last;
  logic                          rsp_start;
  logic                          rsp_step;
  logic                          rsp_allocated;
  logic                          row_ready;
  logic                          r_room;
  logic                          side_valid_q  [2];
  r_side_t                       side_q        [2];
  logic                          r_full;
  logic                          r_empty;
  logic        [RCountWidth-1:0] r_count;

  assign rsp_burst = burst_q[rsp_ptr_q];
  assign rsp_ordinal = line_ordinal(rsp_addr_q, rsp_burst, rsp_beat_q);
  assign next_addr = beat_next(rsp_addr_q, rsp_burst);
  assign next_ordinal = line_ordinal(next_addr, rsp_burst, rsp_beat_q + 1'b1);
  assign rsp_entry = base_q[rsp_ptr_q] + entry_t'(rsp_ordinal);
  assign rsp_last = (rsp_beat_q == rsp_burst.len);

  // Beat flags of a line not yet requested are left over from its previous use
  assign rsp_allocated = UsedWidth'(entry_t'(rsp_entry - head_ptr_q)) < used_q;
  assign rsp_start = !rsp_active_q && based_q[rsp_ptr_q];
  // A line leaves the buffer only after both of its beats have arrived, even when the burst
  // reads one half, so no late beat lands in a reused entry
  assign row_ready    = rsp_burst.malformed ||
      (beat_valid_q[0][rsp_entry] && beat_valid_q[1][rsp_entry] && rsp_allocated);
  assign r_room       = (RCountWidth'(r_count) + RCountWidth'(side_valid_q[0]) +
                         RCountWidth'(side_valid_q[1])) < RCountWidth'(RDepth);
  assign rsp_step = rsp_active_q && row_ready && r_room;
  assign rsp_done = rsp_step && rsp_last;
  assign rob_rd = rsp_step && !rsp_burst.malformed;
  assign rob_rd_row = {rsp_entry, rsp_addr_q[LineOffWidth-1]};

  // Lines leave the buffer in order. A wrapping burst may come back to its first line, so it
  // keeps every line until its last beat.
  always_comb begin
    release_count = '0;
    if (rsp_step && !rsp_burst.malformed) begin
      if (rsp_last) begin
        release_count = (rsp_burst.burst == AxiBurstWrap) ? UsedWidth'(rsp_burst.lines) :
            UsedWidth'(1);
      end else if ((rsp_burst.burst != AxiBurstWrap) && (next_ordinal != rsp_ordinal)) begin
        release_count = UsedWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsp_active_q    <= 1'b0;
      rsp_beat_q      <= '0;
      side_valid_q[0] <= 1'b0;
      side_valid_q[1] <= 1'b0;
    end else begin
      if (rsp_start) begin
        rsp_active_q <= 1'b1;
        rsp_beat_q   <= '0;
      end else if (rsp_step) begin
        rsp_beat_q <= rsp_beat_q + 1'b1;
        if (rsp_last) begin
          rsp_active_q <= 1'b0;
        end
      end
      side_valid_q[0] <= rsp_step;
      side_valid_q[1] <= side_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_start) begin
      rsp_addr_q <= rsp_burst.addr;
    end else if (rsp_step) begin
      rsp_addr_q <= next_addr;
    end
    side_q[0] <= '{
        id: rsp_burst.id,
        last: rsp_last,
        failed: failed_q[rsp_entry],
        malformed: rsp_burst.malformed
    };
    side_q[1] <= side_q[0];
  end

  // ===========================================================================
  // R output
  // ===========================================================================

  axi_r_t r_beat;
  logic   beat_poison;

  // An error completion carries no data, so its beats are marked poisoned as well
  always_comb begin
    beat_poison = rob_rd_data[BeatWidth] && !side_q[1].malformed;
    r_beat.id = side_q[1].id;
    r_beat.data = side_q[1].malformed ? '0 : rob_rd_data[BeatWidth-1:0];
    r_beat.resp = (beat_poison || side_q[1].failed || side_q[1].malformed) ? AxiRespSlvErr :
        AxiRespOkay;
    r_beat.last = side_q[1].last;
    r_beat.user = beat_poison || (side_q[1].failed && !side_q[1].malformed);
  end

  crw_fifo #(
      .data_t(axi_r_t),
      .Depth (RDepth)
  ) u_r_fifo (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (side_valid_q[1]),
      .push_data_i(r_beat),
      .full_o     (r_full),
      .pop_i      (r_valid_o && r_ready_i),
      .pop_data_o (r_o),
      .empty_o    (r_empty),
      .count_o    (r_count)
  );

  assign r_valid_o = !r_empty;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  a_r_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));
  a_take_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_valid_i |-> UsedWidth'(entry_t'(take_entry_i - head_ptr_q)) < used_q &&
      !beat_valid_q[0][take_entry_i] && !beat_valid_q[1][take_entry_i]);
  a_r_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid_q[1] |-> !r_full);
  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_i |-> !beat_valid_q[fill_beat_i][fill_entry_i] &&
      UsedWidth'(entry_t'(fill_entry_i - head_ptr_q)) < used_q);
  a_fail_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid_i |-> !beat_valid_q[0][fail_entry_i] && !beat_valid_q[1][fail_entry_i]);
  a_used_range :
  assert property (@(posedge clk) disable iff (!rst_n) used_q <= UsedWidth'(RobLines));
  a_release_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) release_count <= used_q);
  a_table_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_q <= ArCountWidth'(ArDepth) && unwalked_q <= count_q);
  a_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n) rob_rd |-> rsp_allocated);

  // A wrapping burst holds up to eight lines at once
  if (RobLines != 2 ** EntryWidth || ArDepth != 2 ** PtrWidth || RobLines < 8) begin : g_bad_depth
    $error("crw_io_rd: buffer depths must be powers of two, with eight lines or more");
  end

endmodule
