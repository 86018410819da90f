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
    input  logic                        clk,
    input  logic                        rst_n,
    // AXI read channels
    input  logic                        ar_valid_i,
    input  axi_ax_t                     ar_i,
    output logic                        ar_ready_o,
    output logic                        r_valid_o,
    output axi_r_t                      r_o,
    input  logic                        r_ready_i,
    // lines pushed into the slice queues
    output logic                        push_valid_o,
    output logic       [EntryWidth-1:0] push_entry_o,
    output line_addr_t                  push_line_o,
    output line_addr_t                  entry_line_o [RobLines],
    input  logic                        take_valid_i,
    input  logic       [EntryWidth-1:0] take_entry_i,
    // CompData beats and error completions
    input  logic                        fill_valid_i,
    input  logic       [EntryWidth-1:0] fill_entry_i,
    input  logic                        fill_beat_i,
    input  beat_t                       fill_data_i,
    input  logic                        fill_poison_i,
    input  logic                        fail_valid_i,
    input  logic       [EntryWidth-1:0] fail_entry_i
);

  localparam int unsigned PtrWidth = $clog2(ArDepth);
  localparam int unsigned CountWidth = $clog2(ArDepth + 1);
  localparam int unsigned RowWidth = EntryWidth + 1;
  localparam int unsigned RobRows = 2 * RobLines;
  localparam int unsigned RamWidth = BeatWidth + 1;
  localparam int unsigned RDepth = 4;
  localparam int unsigned RCountWidth = $clog2(RDepth + 1);

  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [ArDepth-1:0] burst_vec_t;
  typedef logic [RobLines-1:0] entry_vec_t;

  typedef struct packed {
    axi_id_t id;
    logic    last;
    logic    failed;
    logic    malformed;
  } r_side_t;

  // ===========================================================================
  // Burst table
  // ===========================================================================

  // An entry is live from its AR to its last R beat. Each entry records the live entries
  // accepted before it, of any ID and of its own ID.
  io_burst_t                   burst_q           [ArDepth];
  burst_vec_t                  live_q;
  burst_vec_t                  walked_q;
  burst_vec_t                  older_q           [ArDepth];
  burst_vec_t                  same_q            [ArDepth];
  burst_vec_t                  same_id;
  burst_vec_t                  alloc_here;
  burst_vec_t                  done_here;
  burst_vec_t                  rsp_grant;
  ptr_t                        alloc_burst;
  ptr_t                        walk_ptr;
  logic                        walk_empty;
  logic                        walk_full_unused;
  logic       [CountWidth-1:0] walk_count_unused;

  logic                        ar_fire;
  logic                        walk_start;
  logic                        walk_done;
  logic                        rsp_done;

  always_comb begin
    alloc_burst = '0;
    for (int entry = ArDepth - 1; entry >= 0; entry--) begin
      if (!live_q[entry]) begin
        alloc_burst = ptr_t'(entry);
      end
    end
    for (int entry = 0; entry < ArDepth; entry++) begin
      same_id[entry] = live_q[entry] && (burst_q[entry].id == ar_i.id);
    end
  end

  assign ar_ready_o = !(&live_q);
  assign ar_fire    = ar_valid_i && ar_ready_o;
  assign alloc_here = ar_fire ? (burst_vec_t'(1) << alloc_burst) : '0;
  assign done_here  = rsp_done ? rsp_grant : '0;

  always_ff @(posedge clk) begin
    if (ar_fire) begin
      burst_q[alloc_burst] <= burst_decode(ar_i);
    end
  end

  // A reused entry is younger than every live entry, so its column is cleared
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q   <= '0;
      walked_q <= '0;
      for (int entry = 0; entry < ArDepth; entry++) begin
        older_q[entry] <= '0;
        same_q[entry]  <= '0;
      end
    end else begin
      live_q <= (live_q & ~done_here) | alloc_here;
      if (ar_fire) begin
        walked_q[alloc_burst] <= 1'b0;
      end
      if (walk_done) begin
        walked_q[walk_ptr] <= 1'b1;
      end
      for (int entry = 0; entry < ArDepth; entry++) begin
        if (alloc_here[entry]) begin
          older_q[entry] <= live_q & ~done_here;
          same_q[entry]  <= same_id & ~done_here;
        end else begin
          older_q[entry] <= older_q[entry] & ~alloc_here;
          same_q[entry]  <= same_q[entry] & ~alloc_here;
        end
      end
    end
  end

  // Lines are walked in AR order
  crw_fifo #(
      .data_t(ptr_t),
      .Depth (ArDepth)
  ) u_walk_order (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (ar_fire),
      .push_data_i(alloc_burst),
      .full_o     (walk_full_unused),
      .pop_i      (walk_done),
      .pop_data_o (walk_ptr),
      .empty_o    (walk_empty),
      .count_o    (walk_count_unused)
  );

  // ===========================================================================
  // Line walker
  // ===========================================================================

  // The walker links each line's entry to the entry of the next line of its burst, and the
  // last line of a wrapping burst that revisits its first line back to that first entry.
  logic        walk_active_q;
  logic        walk_first_q;
  line_addr_t  walk_line_q;
  line_count_t walk_left_q;
  entry_t      walk_prev_q;
  entry_t      walk_head_q;
  io_burst_t   walk_burst;
  logic        walk_emit;
  logic        walk_link;
  logic        walk_wrap_back;
  entry_vec_t  entry_valid_q;
  line_addr_t  entry_line_q   [RobLines];
  ptr_t        entry_burst_q  [RobLines];
  entry_t      entry_next_q   [RobLines];
  entry_vec_t  entry_linked_q;
  entry_t      alloc_entry;
  entry_vec_t  release_mask;
  burst_vec_t  ctx_valid_q;

  always_comb begin
    alloc_entry = '0;
    for (int entry = RobLines - 1; entry >= 0; entry--) begin
      if (!entry_valid_q[entry]) begin
        alloc_entry = entry_t'(entry);
      end
    end
  end

  assign walk_burst = burst_q[walk_ptr];
  assign walk_start = !walk_active_q && !walk_empty;
  assign walk_emit = walk_active_q && !(&entry_valid_q);
  assign walk_done  = (walk_start && (walk_burst.lines == '0)) ||
      (walk_emit && (walk_left_q == line_count_t'(1)));

  // A burst whose response waits for its next line takes the entry directly instead of a link
  assign walk_link = walk_emit && ctx_valid_q[walk_ptr];
  assign walk_wrap_back = walk_burst.revisit && (walk_left_q == line_count_t'(1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_active_q  <= 1'b0;
      walk_first_q   <= 1'b0;
      walk_left_q    <= '0;
      walk_prev_q    <= '0;
      walk_head_q    <= '0;
      entry_valid_q  <= '0;
      entry_linked_q <= '0;
      for (int entry = 0; entry < RobLines; entry++) begin
        entry_burst_q[entry] <= '0;
        entry_next_q[entry]  <= '0;
      end
    end else begin
      if (walk_start) begin
        walk_active_q <= (walk_burst.lines != '0);
        walk_first_q  <= 1'b1;
        walk_left_q   <= walk_burst.lines;
      end else if (walk_emit) begin
        walk_first_q <= 1'b0;
        walk_left_q  <= walk_left_q - 1'b1;
        if (walk_left_q == line_count_t'(1)) begin
          walk_active_q <= 1'b0;
        end
      end
      entry_valid_q <= (entry_valid_q & ~release_mask) |
          (walk_emit ? (entry_vec_t'(1) << alloc_entry) : '0);
      if (walk_link) begin
        entry_next_q[walk_prev_q]   <= alloc_entry;
        entry_linked_q[walk_prev_q] <= 1'b1;
      end
      if (walk_emit) begin
        walk_prev_q                 <= alloc_entry;
        entry_burst_q[alloc_entry]  <= walk_ptr;
        entry_next_q[alloc_entry]   <= walk_head_q;
        entry_linked_q[alloc_entry] <= walk_wrap_back;
        if (walk_first_q) begin
          walk_head_q <= alloc_entry;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walk_start) begin
      walk_line_q <= walk_burst.addr[AddrWidth-1:LineOffWidth];
    end else if (walk_emit) begin
      walk_line_q <= line_next(walk_line_q, walk_burst);
    end
    if (walk_emit) begin
      entry_line_q[alloc_entry] <= walk_line_q;
    end
  end

  assign push_valid_o = walk_emit;
  assign push_entry_o = alloc_entry;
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
        beat_valid_q[0][alloc_entry] <= 1'b0;
        beat_valid_q[1][alloc_entry] <= 1'b0;
        failed_q[alloc_entry]        <= 1'b0;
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
  // Response pick
  // ===========================================================================

  // Every live burst keeps its own beat position and the entry of its current line. A burst
  // may send its next beat once that line has both beats and no older burst of its ID is
  // live, and the oldest such burst sends one beat per cycle.
  beat_pos_t        ctx_addr_q [ArDepth];
  logic       [7:0] ctx_beat_q [ArDepth];
  entry_t           ctx_entry_q[ArDepth];
  entry_vec_t       entry_done;
  burst_vec_t       line_ready;
  burst_vec_t       rsp_ready;
  ptr_t             rsp_ptr;
  logic             rsp_any;

  assign entry_done = entry_valid_q & beat_valid_q[0] & beat_valid_q[1];

  always_comb begin
    rsp_ptr = '0;
    for (int burst = 0; burst < ArDepth; burst++) begin
      line_ready[burst] = ctx_valid_q[burst] && entry_done[ctx_entry_q[burst]];
      rsp_ready[burst]  = live_q[burst] && ((same_q[burst] & live_q) == '0) &&
          (burst_q[burst].malformed ? walked_q[burst] : line_ready[burst]);
    end
    for (int burst = 0; burst < ArDepth; burst++) begin
      rsp_grant[burst] = rsp_ready[burst] && ((older_q[burst] & rsp_ready) == '0);
      rsp_ptr |= rsp_grant[burst] ? ptr_t'(burst) : '0;
    end
  end

  assign rsp_any = |rsp_ready;

  // ===========================================================================
  // Response step
  // ===========================================================================

  io_burst_t                    rsp_burst;
  beat_pos_t                    rsp_addr;
  beat_pos_t                    next_addr;
  entry_t                       rsp_entry;
  entry_t                       next_entry;
  logic                         next_valid;
  entry_vec_t                   rsp_of_burst;
  entry_vec_t                   rsp_hit;
  logic                         rsp_last;
  logic                         rsp_cross;
  logic                         rsp_step;
  logic                         r_room;
  logic                         side_valid_q [2];
  r_side_t                      side_q       [2];
  logic                         r_full;
  logic                         r_empty;
  logic       [RCountWidth-1:0] r_count;

  assign rsp_burst = burst_q[rsp_ptr];
  assign rsp_addr = ctx_addr_q[rsp_ptr];
  assign rsp_entry = ctx_entry_q[rsp_ptr];
  assign rsp_last = (ctx_beat_q[rsp_ptr] == rsp_burst.len);
  assign next_addr = beat_pos_t'(beat_next(addr_t'(rsp_addr), rsp_burst));

  // A beat step never spans a line, so a line is left exactly when the line's low address bit
  // changes. Every beat of a FIXED burst has a line entry of its own.
  assign rsp_cross = (rsp_burst.burst == AxiBurstFixed) ||
      (next_addr[LineOffWidth] != rsp_addr[LineOffWidth]);

  // The next line's entry comes from the link, or from the walker when it is placed this cycle
  assign next_valid = entry_linked_q[rsp_entry] || (walk_emit && (walk_ptr == rsp_ptr));
  assign next_entry = entry_linked_q[rsp_entry] ? entry_next_q[rsp_entry] : alloc_entry;

  always_comb begin
    for (int entry = 0; entry < RobLines; entry++) begin
      rsp_of_burst[entry] = entry_valid_q[entry] && (entry_burst_q[entry] == rsp_ptr);
    end
  end

  assign rsp_hit = entry_vec_t'(1) << rsp_entry;
  assign r_room       = (RCountWidth'(r_count) + RCountWidth'(side_valid_q[0]) +
                         RCountWidth'(side_valid_q[1])) < RCountWidth'(RDepth);
  assign rsp_step = rsp_any && r_room;
  assign rsp_done = rsp_step && rsp_last;
  assign rob_rd = rsp_step && !rsp_burst.malformed;
  assign rob_rd_row = {rsp_entry, rsp_addr[LineOffWidth-1]};

  // A line leaves the buffer only after both of its beats have arrived, even when the burst
  // reads one half, so no late beat lands in a reused entry. A wrapping burst may come back to
  // its first line, so it keeps every line until its last beat.
  always_comb begin
    release_mask = '0;
    if (rob_rd) begin
      if (rsp_last) begin
        release_mask = (rsp_burst.burst == AxiBurstWrap) ? rsp_of_burst : rsp_hit;
      end else if ((rsp_burst.burst != AxiBurstWrap) && rsp_cross) begin
        release_mask = rsp_hit;
      end
    end
  end

  // The walker only fills a context that waits for its line, and a waiting context never
  // steps, so the two writes below never meet on one burst
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_valid_q <= '0;
      for (int burst = 0; burst < ArDepth; burst++) begin
        ctx_beat_q[burst]  <= '0;
        ctx_entry_q[burst] <= '0;
      end
    end else begin
      for (int burst = 0; burst < ArDepth; burst++) begin
        if (alloc_here[burst]) begin
          ctx_valid_q[burst] <= 1'b0;
          ctx_beat_q[burst]  <= '0;
        end else if (rsp_step && rsp_grant[burst]) begin
          ctx_beat_q[burst] <= ctx_beat_q[burst] + 1'b1;
          if (rob_rd && rsp_cross) begin
            ctx_valid_q[burst] <= next_valid;
            ctx_entry_q[burst] <= next_entry;
          end
        end else if (walk_emit && !ctx_valid_q[burst] && (walk_ptr == ptr_t'(burst))) begin
          ctx_valid_q[burst] <= 1'b1;
          ctx_entry_q[burst] <= alloc_entry;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int burst = 0; burst < ArDepth; burst++) begin
      if (alloc_here[burst]) begin
        ctx_addr_q[burst] <= beat_pos_t'(ar_i.addr);
      end else if (rsp_step && rsp_grant[burst]) begin
        ctx_addr_q[burst] <= next_addr;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      side_valid_q[0] <= 1'b0;
      side_valid_q[1] <= 1'b0;
    end else begin
      side_valid_q[0] <= rsp_step;
      side_valid_q[1] <= side_valid_q[0];
    end
  end

  always_ff @(posedge clk) begin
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
      take_valid_i |-> entry_valid_q[take_entry_i] && !beat_valid_q[0][take_entry_i] &&
      !beat_valid_q[1][take_entry_i]);
  a_r_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) side_valid_q[1] |-> !r_full);
  a_fill_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_valid_i |-> !beat_valid_q[fill_beat_i][fill_entry_i] && entry_valid_q[fill_entry_i]);
  a_fail_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      fail_valid_i |-> !beat_valid_q[0][fail_entry_i] && !beat_valid_q[1][fail_entry_i] &&
      entry_valid_q[fail_entry_i]);
  a_release_own :
  assert property (@(posedge clk) disable iff (!rst_n) (release_mask & ~entry_valid_q) == '0);
  a_walk_live :
  assert property (@(posedge clk) disable iff (!rst_n) !walk_empty |-> live_q[walk_ptr]);
  a_pick_one :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_any |-> $onehot(rsp_grant));
  a_rsp_live :
  assert property (@(posedge clk) disable iff (!rst_n) rsp_step |-> live_q[rsp_ptr]);
  a_r_in_id_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_step |-> (same_q[rsp_ptr] & live_q) == '0);
  a_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
      rob_rd |-> entry_valid_q[rsp_entry] && (entry_burst_q[rsp_entry] == rsp_ptr));
  a_link_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_link |-> entry_valid_q[walk_prev_q] && (entry_burst_q[walk_prev_q] == walk_ptr));
  for (genvar burst = 0; burst < ArDepth; burst++) begin : g_burst_check
    a_line_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        live_q[burst] && ctx_valid_q[burst] |-> entry_valid_q[ctx_entry_q[burst]] &&
        (entry_burst_q[ctx_entry_q[burst]] == ptr_t'(burst)));
  end
  for (genvar entry = 0; entry < RobLines; entry++) begin : g_entry_check
    a_link_own :
    assert property (@(posedge clk) disable iff (!rst_n)
        entry_valid_q[entry] && entry_linked_q[entry] |-> entry_valid_q[entry_next_q[entry]] &&
        (entry_burst_q[entry_next_q[entry]] == entry_burst_q[entry]));
  end

  // A wrapping burst holds up to eight lines at once
  if (RobLines != 2 ** EntryWidth || ArDepth != 2 ** PtrWidth || RobLines < 8) begin : g_bad_depth
    $error("crw_io_rd: buffer depths must be powers of two, with eight lines or more");
  end

endmodule
