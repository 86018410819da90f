// =============================================================================
// crw_pipe_dwq.sv : Deferred writes, fills and data-array slot B
// =============================================================================

module crw_pipe_dwq
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         phase_odd_i,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    // entry of a pass, written in P4
    input  logic                         dw_valid_i,
    input  dbid_t                        dw_trk_i,
    input  logic                         dw_fill_i,
    input  logic                         dw_alloc_i,
    input  logic                         dw_wait_vic_i,
    input  logic                         dw_poison_i,
    input  llc_set_t                     dw_set_i,
    input  llc_way_t                     dw_way_i,
    // data-array read results and corrections
    input  logic                         rd_valid_i,
    input  dat_rd_t                      rd_i,
    input  logic                         corr_req_i,
    output logic                         corr_gnt_o,
    input  logic                         corr_done_i,
    input  dbid_t                        corr_done_trk_i,
    // memory fills
    input  logic                         fill_valid_i,
    output logic                         fill_ready_o,
    input  logic      [             4:0] fill_slot_i,
    input  dbid_t                        fill_trk_i,
    input  logic                         fill_poison_i,
    input  logic                         fill_direct_i,
    input  line_t                        fill_line_i,
    output logic                         rbuf_rd_valid_o,
    output logic      [             4:0] rbuf_rd_slot_o,
    input  logic                         rbuf_rd_valid_i,
    input  line_t                        rbuf_rd_data_i,
    input  logic      [             1:0] rbuf_rd_poison_i,
    output logic                         rbuf_free_o,
    output logic      [             4:0] rbuf_free_slot_o,
    // fill delivery into the egress
    input  logic                         egr_ok_i,
    output logic                         egr_rsv_o,
    output dbid_t                        hdr_trk_o,
    input  node_id_t                     hdr_tgt_i,
    input  txn_id_t                      hdr_txn_i,
    input  logic                         hdr_poison_i,
    input  moesi_e                       hdr_state_i,
    input  dbid_t                        hdr_dbid_i,
    output logic                         egr_push_o,
    output egr_line_t                    egr_line_o,
    // ingress buffer read for buffered writes
    output logic                         ibuf_rd_valid_o,
    output dbid_t                        ibuf_rd_idx_o,
    input  logic                         ibuf_rd_valid_i,
    input  line_t                        ibuf_rd_data_i,
    input  logic                         ibuf_rd_poison_i,
    // slot B access
    output logic                         acc_valid_o,
    output dat_acc_t                     acc_o,
    // lock releases
    output logic      [             1:0] unlock_valid_o,
    output dbid_t                        unlock_trk_o    [2]
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;
  localparam int unsigned TrkWidth = $clog2(NumTrk);

  typedef logic [TrkWidth-1:0] trk_idx_t;

  typedef enum logic [1:0] {
    DwNone = 2'd0,
    DwFill = 2'd1,
    DwBuf  = 2'd2
  } dw_kind_e;

  // Slot-B work decided in an odd cycle, three cycles before its slot
  typedef struct packed {
    logic       valid;
    logic       array;
    dbid_t      trk;
    logic [4:0] slot;
    logic       pushed;
    llc_set_t   set;
    llc_way_t   way;
    logic       poison;
  } job_t;

  // ===========================================================================
  // Entry table
  // ===========================================================================

  dw_kind_e              kind_q        [NumTrk];
  logic     [NumTrk-1:0] alloc_q;
  logic     [NumTrk-1:0] wait_vic_q;
  logic     [NumTrk-1:0] busy_q;
  logic     [NumTrk-1:0] poison_q;
  logic     [NumTrk-1:0] corr_vic_q;
  llc_set_t              set_q         [NumTrk];
  llc_way_t              way_q         [NumTrk];

  trk_idx_t              dw_idx;
  trk_idx_t              rd_idx;
  trk_idx_t              corr_idx;
  trk_idx_t              fill_idx;
  trk_idx_t              fill_done_idx;
  trk_idx_t              buf_done_idx;
  trk_idx_t              buf_gnt_idx;

  logic                  vic_clean;
  logic                  vic_corr;
  logic                  corr_done_vic;

  logic                  fill_go;
  logic                  fill_now;
  logic                  fill_late;
  logic                  fill_array;
  logic                  buf_go;
  dbid_t                 buf_trk;
  job_t                  fill_q        [     3];
  job_t                  buf_q         [     3];
  logic     [       2:0] corr_q;
  logic                  done_valid_q;
  dbid_t                 done_trk_q;

  assign dw_idx        = trk_idx_t'(dw_trk_i);
  assign rd_idx        = trk_idx_t'(rd_i.trk);
  assign corr_idx      = trk_idx_t'(corr_done_trk_i);
  assign fill_idx      = trk_idx_t'(fill_trk_i);
  assign fill_done_idx = trk_idx_t'(fill_q[2].trk);
  assign buf_done_idx  = trk_idx_t'(buf_q[2].trk);

  // Tracker numbers above the table exist only in the type, in reduced builds
  logic unused_index;
  assign unused_index = ^dw_trk_i;

  assign vic_clean = rd_valid_i && (rd_i.use_kind == DatUseVictim) && !rd_i.ce && !rd_i.ue;
  assign vic_corr = rd_valid_i && (rd_i.use_kind == DatUseVictim) && (rd_i.ce || rd_i.ue);
  assign corr_done_vic = corr_done_i && corr_vic_q[corr_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int trk = 0; trk < NumTrk; trk++) begin
        kind_q[trk] <= DwNone;
        set_q[trk]  <= '0;
        way_q[trk]  <= '0;
      end
      alloc_q    <= '0;
      wait_vic_q <= '0;
      busy_q     <= '0;
      poison_q   <= '0;
      corr_vic_q <= '0;
    end else begin
      // New entry
      if (dw_valid_i) begin
        kind_q[dw_idx]     <= dw_fill_i ? DwFill : DwBuf;
        alloc_q[dw_idx]    <= dw_alloc_i;
        wait_vic_q[dw_idx] <= dw_wait_vic_i;
        busy_q[dw_idx]     <= 1'b0;
        poison_q[dw_idx]   <= dw_poison_i;
        set_q[dw_idx]      <= dw_set_i;
        way_q[dw_idx]      <= dw_way_i;
      end

      // Victim read resolved, directly or after its correction write-back
      if (vic_clean) begin
        wait_vic_q[rd_idx] <= 1'b0;
      end
      if (vic_corr) begin
        corr_vic_q[rd_idx] <= 1'b1;
      end
      if (corr_done_vic) begin
        wait_vic_q[corr_idx] <= 1'b0;
        corr_vic_q[corr_idx] <= 1'b0;
      end

      // Work taken for a slot
      if (fill_go) begin
        if (fill_array) begin
          busy_q[fill_idx] <= 1'b1;
        end else begin
          kind_q[fill_idx] <= DwNone;
        end
      end
      if (buf_go) begin
        busy_q[buf_gnt_idx] <= 1'b1;
      end
      if (fill_q[2].valid && fill_q[2].array) begin
        kind_q[fill_done_idx] <= DwNone;
        busy_q[fill_done_idx] <= 1'b0;
      end
      if (buf_q[2].valid) begin
        kind_q[buf_done_idx] <= DwNone;
        busy_q[buf_done_idx] <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Slot B decision (odd cycles)
  // ===========================================================================

  logic [NumTrk-1:0] buf_req;
  logic [NumTrk-1:0] buf_gnt;
  logic              buf_any;
  logic              fill_cand;
  logic              slot_free;
  logic              prefer_fill_q;

  always_comb begin
    for (int trk = 0; trk < NumTrk; trk++) begin
      buf_req[trk] = (kind_q[trk] == DwBuf) && !wait_vic_q[trk] && !busy_q[trk];
    end
  end

  crw_rr_arb #(
      .N(NumTrk)
  ) u_buf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req_i      (buf_req),
      .advance_i  (buf_go),
      .gnt_o      (buf_gnt),
      .gnt_idx_o  (buf_gnt_idx),
      .gnt_valid_o(buf_any)
  );

  assign buf_trk = dbid_t'(buf_gnt_idx);

  // Corrections take the slot first; fills and buffered writes then alternate
  assign slot_free = !corr_req_i;
  assign fill_cand  = fill_valid_i && egr_ok_i && (kind_q[fill_idx] == DwFill) &&
                      !wait_vic_q[fill_idx] && !busy_q[fill_idx];
  assign fill_array = alloc_q[fill_idx];
  assign fill_go    = phase_odd_i && fill_cand &&
                      (!fill_array || (slot_free && (prefer_fill_q || !buf_any)));
  assign buf_go = phase_odd_i && buf_any && slot_free && !(fill_go && fill_array);

  // A fill whose line is offered with it goes into the egress at once, unless
  // the slot is taken by a fill that read the buffer two cycles earlier
  assign fill_late = fill_q[1].valid && !fill_q[1].pushed;
  assign fill_now = fill_go && fill_direct_i && !fill_late;

  assign fill_ready_o = fill_go;
  assign egr_rsv_o = fill_go;
  assign rbuf_rd_valid_o = fill_go;
  assign rbuf_rd_slot_o = fill_slot_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_fill_q <= 1'b1;
    end else if (fill_go && fill_array) begin
      prefer_fill_q <= 1'b0;
    end else if (buf_go) begin
      prefer_fill_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Job pipeline
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 3; stage++) begin
        fill_q[stage] <= '0;
        buf_q[stage]  <= '0;
      end
      corr_q       <= '0;
      done_valid_q <= 1'b0;
      done_trk_q   <= '0;
    end else begin
      fill_q[0] <= '{
          valid: fill_go,
          array: fill_array,
          trk: fill_trk_i,
          slot: fill_slot_i,
          pushed: fill_now,
          set: set_q[fill_idx],
          way: way_q[fill_idx],
          poison: fill_poison_i || (fill_now && hdr_poison_i)
      };
      buf_q[0] <= '{
          valid: buf_go,
          array: 1'b1,
          trk: buf_trk,
          slot: '0,
          pushed: 1'b0,
          set: set_q[buf_gnt_idx],
          way: way_q[buf_gnt_idx],
          poison: poison_q[buf_gnt_idx]
      };
      fill_q[1] <= fill_q[0];
      buf_q[1] <= buf_q[0];
      corr_q <= {corr_q[1:0], phase_odd_i && corr_req_i};
      done_valid_q <= (fill_q[2].valid && fill_q[2].array) || buf_q[2].valid;
      done_trk_q <= (fill_q[2].valid && fill_q[2].array) ? fill_q[2].trk : buf_q[2].trk;

      // Fill line lands in the slot-B register one cycle before its slot
      fill_q[2] <= fill_q[1];
      buf_q[2] <= buf_q[1];
    end
  end

  // Buffered write reads the ingress buffer in the even cycle after the decision
  assign ibuf_rd_valid_o = buf_q[0].valid;
  assign ibuf_rd_idx_o   = buf_q[0].trk;

  // ===========================================================================
  // Fill delivery (odd cycles)
  // ===========================================================================

  logic  fill_hdr_poison;
  logic  fill_line_poison_lo;
  logic  fill_line_poison_hi;
  line_t fill_data_q;
  logic  fill_poison_q;

  // The header is looked up from registers only, so that the push decision
  // stays off the table read. A fill pushed at once keeps the header poison
  // in its job for the LLC copy, because the table then serves the next fill.
  assign hdr_trk_o           = fill_late ? fill_q[1].trk : fill_trk_i;
  assign fill_hdr_poison     = fill_late && hdr_poison_i;
  assign fill_line_poison_lo = rbuf_rd_poison_i[0] || fill_q[1].poison || fill_hdr_poison;
  assign fill_line_poison_hi = rbuf_rd_poison_i[1] || fill_q[1].poison || fill_hdr_poison;

  assign egr_push_o          = fill_late || fill_now;

  always_comb begin
    egr_line_o           = '0;
    egr_line_o.hdr.op    = DatCompData;
    egr_line_o.hdr.src   = slice_node(slice_id_i);
    egr_line_o.hdr.tgt   = hdr_tgt_i;
    egr_line_o.hdr.txn   = hdr_txn_i;
    egr_line_o.hdr.dbid  = hdr_dbid_i;
    egr_line_o.hdr.state = hdr_state_i;
    egr_line_o.hdr.err   = RespOk;
    egr_line_o.hdr.be    = '1;
    egr_line_o.one_beat  = 1'b0;
    egr_line_o.poison_lo = fill_late ? fill_line_poison_lo : (fill_poison_i || hdr_poison_i);
    egr_line_o.poison_hi = fill_late ? fill_line_poison_hi : (fill_poison_i || hdr_poison_i);
    egr_line_o.data      = fill_late ? rbuf_rd_data_i : fill_line_i;
  end

  assign rbuf_free_o      = fill_q[1].valid;
  assign rbuf_free_slot_o = fill_q[1].slot;

  always_ff @(posedge clk) begin
    if (fill_q[1].valid && fill_q[1].array) begin
      fill_data_q   <= rbuf_rd_data_i;
      fill_poison_q <= fill_line_poison_lo || fill_line_poison_hi;
    end
  end

  // ===========================================================================
  // Slot B access (even cycles)
  // ===========================================================================

  // The slot is kept for corrections, and left empty when an earlier slot drained the queue
  assign corr_gnt_o = corr_q[2] && corr_req_i;

  always_comb begin
    acc_valid_o    = 1'b0;
    acc_o          = '0;
    acc_o.write    = 1'b1;
    acc_o.use_kind = DatUseWrite;
    if (fill_q[2].valid && fill_q[2].array) begin
      acc_valid_o = 1'b1;
      acc_o.set = fill_q[2].set;
      acc_o.way = fill_q[2].way;
      acc_o.trk = fill_q[2].trk;
      acc_o.poison = fill_poison_q;
      acc_o.data = fill_data_q;
    end else if (buf_q[2].valid) begin
      acc_valid_o  = 1'b1;
      acc_o.set    = buf_q[2].set;
      acc_o.way    = buf_q[2].way;
      acc_o.trk    = buf_q[2].trk;
      acc_o.poison = buf_q[2].poison || ibuf_rd_poison_i;
      acc_o.data   = ibuf_rd_data_i;
    end
  end

  // ===========================================================================
  // Lock releases
  // ===========================================================================

  logic hit_clean;

  assign hit_clean = rd_valid_i && (rd_i.use_kind == DatUseHit) && !rd_i.ce && !rd_i.ue;

  // Port 0 takes clean hit reads in even cycles and finished slot-B writes in
  // odd cycles. The releases are registered, so that a data array read or a
  // correction never reaches the tracker's completion and line CAM in its own
  // cycle, and a way stays locked one cycle longer for it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unlock_valid_o  <= '0;
      unlock_trk_o[0] <= '0;
      unlock_trk_o[1] <= '0;
    end else begin
      unlock_valid_o[0] <= done_valid_q || hit_clean;
      unlock_trk_o[0]   <= done_valid_q ? done_trk_q : rd_i.trk;
      unlock_valid_o[1] <= corr_done_i && !corr_vic_q[corr_idx];
      unlock_trk_o[1]   <= corr_done_trk_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_rd;

  assign unused_rd = ^{rd_i.set, rd_i.way, rd_i.poison, rd_i.data, buf_gnt};

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */

  a_entry_free :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid_i |-> kind_q[dw_idx] == DwNone);
  a_fill_has_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fill_go |-> kind_q[fill_idx] == DwFill);
  a_slot_b_even :
  assert property (@(posedge clk) disable iff (!rst_n) (acc_valid_o || corr_gnt_o) |-> phase_odd_i == 1'b0);
  a_slot_b_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(acc_valid_o && corr_gnt_o));
  a_slot_b_one_job :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !(fill_q[2].valid && fill_q[2].array && buf_q[2].valid));
  a_corrections_first :
  assert property (@(posedge clk) disable iff (!rst_n)
                   phase_odd_i && corr_req_i |-> ##3 (corr_gnt_o || !corr_req_i));
  a_slot_b_kept :
  assert property (@(posedge clk) disable iff (!rst_n) corr_q[2] |-> !acc_valid_o);
  a_gnt_has_req :
  assert property (@(posedge clk) disable iff (!rst_n) corr_gnt_o |-> corr_req_i);
  a_rbuf_data :
  assert property (@(posedge clk) disable iff (!rst_n) fill_q[1].valid |-> rbuf_rd_valid_i);
  a_ibuf_data :
  assert property (@(posedge clk) disable iff (!rst_n) buf_q[2].valid |-> ibuf_rd_valid_i);
  a_unlock_port0_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(done_valid_q && hit_clean));
  a_vic_read_awaited :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (vic_clean || vic_corr) |-> wait_vic_q[rd_idx]);
  a_fill_now_offered :
  assert property (@(posedge clk) disable iff (!rst_n) fill_now |-> fill_valid_i && phase_odd_i);
  a_fill_late_odd :
  assert property (@(posedge clk) disable iff (!rst_n) fill_late |-> phase_odd_i);
  a_fill_odd :
  assert property (@(posedge clk) disable iff (!rst_n) fill_ready_o |-> phase_odd_i);
  /* verilator lint_on SYNCASYNCNET */

endmodule
