// =============================================================================
// crw_pipe_dlv.sv : Home pipeline delivery, write-back and egress room
// =============================================================================

module crw_pipe_dlv
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic      [SliceIdWidth-1:0] slice_id_i,
    input  logic                         phase_odd_i,
    // data array reads and the header of a hit
    input  logic                         rd_valid_i,
    input  dat_rd_t                      rd_i,
    input  node_id_t                     hit_tgt_i,
    input  txn_id_t                      hit_txn_i,
    input  logic                         hit_poison_i,
    input  moesi_e                       hit_state_i,
    input  dbid_t                        hit_dbid_i,
    // fill lines and atomic CompData
    input  logic                         fill_push_i,
    input  egr_line_t                    fill_line_i,
    input  logic                         atom_keep_i,
    input  dbid_t                        atom_trk_i,
    input  egr_line_t                    atom_line_i,
    output logic                         atom_dlv_o,
    output dbid_t                        atom_dlv_trk_o,
    // victim and maintenance reads decided in P4
    input  logic                         vic_rd_i,
    input  logic                         mnt_rd_i,
    input  logic                         mnt_rd_mem_i,
    input  logic                         mnt_rd_vic_addr_i,
    input  addr_t                        vic_addr_i,
    input  addr_t                        pass_addr_i,
    // unallocated WriteBack written from the ingress line in P5
    input  logic                         wb_valid_i,
    input  addr_t                        wb_addr_i,
    input  logic                         wb_poison_i,
    input  line_t                        ibuf_data_i,
    input  logic                         ibuf_poison_i,
    // egress room
    input  logic                         egr_take_i,
    input  logic                         egr_fill_rsv_i,
    input  logic                         egr_drop_pass_i,
    input  logic                         egr_drop_abort_i,
    input  logic      [             3:0] egr_free_i,
    input  logic                         mem_fill_valid_i,
    output logic                         egr_ok_pass_o,
    output logic                         egr_ok_fill_o,
    // egress and memory master
    output logic                         egr_push_o,
    output egr_line_t                    egr_line_o,
    output logic                         mem_wr_valid_o,
    output addr_t                        mem_wr_addr_o,
    output line_t                        mem_wr_data_o,
    output logic                         mem_wr_poison_o
);

  localparam int unsigned EgrWidth = 5;
  localparam int unsigned VicqDepth = 4;
  localparam int unsigned AtomDelay = 4;
  localparam int unsigned VicBase = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo;

  typedef struct packed {
    line_addr_t line;
    logic       write;
  } vicq_t;

  // ===========================================================================
  // P8 delivery and victim write-back
  // ===========================================================================

  logic                                hit_push;
  logic                                vic_wr;
  logic                                mnt_rd_done;
  vicq_t                               vicq_push_data;
  vicq_t                               vicq_head;
  logic                                vicq_empty;
  logic                                vicq_full;
  logic      [$clog2(VicqDepth+1)-1:0] unused_vicq_count;
  egr_line_t                           hit_line;

  // A hit read of a victim-pool tracker is a maintenance or scrub read. Its
  // line goes to memory or nowhere, never to a core.
  assign mnt_rd_done = rd_valid_i && (rd_i.use_kind == DatUseHit) && (rd_i.trk >= dbid_t'(VicBase));
  assign hit_push = rd_valid_i && (rd_i.use_kind == DatUseHit) && !mnt_rd_done;
  assign vic_wr   = (rd_valid_i && (rd_i.use_kind == DatUseVictim)) ||
                    (mnt_rd_done && vicq_head.write);

  always_comb begin
    vicq_push_data.line  = vic_addr_i[AddrWidth-1:LineOffWidth];
    vicq_push_data.write = 1'b1;
    if (mnt_rd_i) begin
      vicq_push_data.write = mnt_rd_mem_i;
      if (!mnt_rd_vic_addr_i) begin
        vicq_push_data.line = pass_addr_i[AddrWidth-1:LineOffWidth];
      end
    end
  end

  always_comb begin
    hit_line           = '0;
    hit_line.hdr.op    = DatCompData;
    hit_line.hdr.src   = slice_node(slice_id_i);
    hit_line.hdr.tgt   = hit_tgt_i;
    hit_line.hdr.txn   = hit_txn_i;
    hit_line.hdr.dbid  = hit_dbid_i;
    hit_line.hdr.state = hit_state_i;
    hit_line.hdr.err   = RespOk;
    hit_line.hdr.be    = '1;
    hit_line.one_beat  = 1'b0;
    hit_line.poison_lo = rd_i.poison || hit_poison_i;
    hit_line.poison_hi = rd_i.poison || hit_poison_i;
    hit_line.data      = rd_i.data;
  end

  // Atomic CompData, P5 to P8
  logic  [AtomDelay-1:0] atom_dlv_q;
  dbid_t                 atom_trk_q [AtomDelay];
  logic                  atom_push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atom_dlv_q <= '0;
      for (int stage = 0; stage < AtomDelay; stage++) begin
        atom_trk_q[stage] <= '0;
      end
    end else begin
      atom_dlv_q    <= {atom_dlv_q[AtomDelay-2:0], atom_keep_i};
      atom_trk_q[0] <= atom_trk_i;
      for (int stage = 1; stage < AtomDelay; stage++) begin
        atom_trk_q[stage] <= atom_trk_q[stage-1];
      end
    end
  end

  assign atom_push      = atom_dlv_q[AtomDelay-1];
  assign atom_dlv_o     = atom_push;
  assign atom_dlv_trk_o = atom_trk_q[AtomDelay-1];

  // Hit lines and atomic CompData are pushed in even cycles and fill lines in odd cycles
  assign egr_push_o     = hit_push || fill_push_i || atom_push;
  assign egr_line_o     = hit_push ? hit_line : (fill_push_i ? fill_line_i : atom_line_i);

  crw_fifo #(
      .data_t(vicq_t),
      .Depth (VicqDepth)
  ) u_vicq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (vic_rd_i || mnt_rd_i),
      .push_data_i(vicq_push_data),
      .full_o     (vicq_full),
      .pop_i      (vic_wr || mnt_rd_done),
      .pop_data_o (vicq_head),
      .empty_o    (vicq_empty),
      .count_o    (unused_vicq_count)
  );

  // Victims leave in even cycles and unallocated WriteBacks in odd cycles
  always_comb begin
    mem_wr_valid_o  = 1'b0;
    mem_wr_addr_o   = wb_addr_i;
    mem_wr_data_o   = ibuf_data_i;
    mem_wr_poison_o = ibuf_poison_i;
    if (vic_wr) begin
      mem_wr_valid_o  = 1'b1;
      mem_wr_addr_o   = {vicq_head.line, LineOffWidth'(0)};
      mem_wr_data_o   = rd_i.data;
      mem_wr_poison_o = rd_i.poison;
    end else if (wb_valid_i) begin
      mem_wr_valid_o  = 1'b1;
      mem_wr_poison_o = ibuf_poison_i || wb_poison_i;
    end
  end

  // ===========================================================================
  // Egress room
  // ===========================================================================

  logic [EgrWidth-1:0] egr_rsv_q;
  logic [EgrWidth-1:0] egr_rsv_next;
  logic                egr_rsv_push;

  // A read keeps its line from its issue, and gives it back when P3 or P4
  // finds that it does not deliver in P8
  assign egr_rsv_push = hit_push || fill_push_i || atom_push;
  assign egr_rsv_next = egr_rsv_q + EgrWidth'(egr_take_i) + EgrWidth'(egr_fill_rsv_i);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_rsv_q <= '0;
    end else begin
      egr_rsv_q <= egr_rsv_next - EgrWidth'(egr_drop_pass_i) - EgrWidth'(egr_drop_abort_i) -
                   EgrWidth'(egr_rsv_push);
    end
  end

  // The room is registered from the free count and this cycle's takers. A
  // line freed in this cycle is seen a cycle later, so the room is never
  // overstated. A waiting fill keeps one line, so hits cannot starve memory
  // data.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      egr_ok_pass_o <= 1'b0;
      egr_ok_fill_o <= 1'b0;
    end else begin
      egr_ok_pass_o <= EgrWidth'(egr_free_i) > egr_rsv_next + EgrWidth'(mem_fill_valid_i);
      egr_ok_fill_o <= EgrWidth'(egr_free_i) > egr_rsv_next;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  logic unused_fields;
  assign unused_fields = ^{rd_i.set, rd_i.way, rd_i.ce, rd_i.ue, vic_addr_i[LineOffWidth-1:0],
                           pass_addr_i[LineOffWidth-1:0]};

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_push_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {hit_push, fill_push_i, atom_push}
  ));
  a_atom_push_even :
  assert property (@(posedge clk) disable iff (!rst_n) atom_push |-> !phase_odd_i);
  a_mem_wr_single :
  assert property (@(posedge clk) disable iff (!rst_n) !(vic_wr && wb_valid_i));
  a_victim_known :
  assert property (@(posedge clk) disable iff (!rst_n) (vic_wr || mnt_rd_done) |-> !vicq_empty);
  a_victim_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (vic_rd_i || mnt_rd_i) && vicq_full |-> vic_wr || mnt_rd_done);
  a_egr_one_taker :
  assert property (@(posedge clk) disable iff (!rst_n) !(egr_take_i && egr_fill_rsv_i));
  a_egr_rsv_floor :
  assert property (@(posedge clk) disable iff (!rst_n)
                   egr_rsv_next >= EgrWidth'(egr_drop_pass_i) + EgrWidth'(egr_drop_abort_i) +
                   EgrWidth'(egr_rsv_push));
  a_egr_rsv_room :
  assert property (@(posedge clk) disable iff (!rst_n) egr_rsv_q <= EgrWidth'(egr_free_i));
  a_egr_fits :
  assert property (@(posedge clk) disable iff (!rst_n) egr_push_o |-> egr_free_i != '0);
  /* verilator lint_on SYNCASYNCNET */

endmodule
