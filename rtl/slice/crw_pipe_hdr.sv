// =============================================================================
// crw_pipe_hdr.sv : Per-tracker CompData header table
// =============================================================================

module crw_pipe_hdr
  import crw_pkg::*;
#(
    parameter cfg_t Cfg = CrwCfgFull
) (
    input  logic      clk,
    input  logic      rst_n,
    // header of a read pass, written in P4
    input  logic      wr_valid_i,
    input  dbid_t     wr_trk_i,
    input  node_id_t  wr_tgt_i,
    input  txn_id_t   wr_txn_i,
    input  logic      wr_poison_i,
    input  moesi_e    wr_state_i,
    // CompAck-wait entry reserved by a filter pass, in P5
    input  logic      hold_set_i,
    input  dbid_t     hold_trk_i,
    input  dbid_t     hold_dbid_i,
    // poison owed to a request whose pass saw a possibly dirty tag error and did not complete
    input  dbid_t     owed_trk_i,
    output logic      owed_o,
    input  logic      owed_set_i,
    input  logic      owed_clear_i,
    input  dbid_vec_t release_i,
    // hit delivery
    input  dbid_t     hit_trk_i,
    output node_id_t  hit_tgt_o,
    output txn_id_t   hit_txn_o,
    output logic      hit_poison_o,
    output moesi_e    hit_state_o,
    output dbid_t     hit_dbid_o,
    // fill delivery
    input  dbid_t     fill_trk_i,
    output node_id_t  fill_tgt_o,
    output txn_id_t   fill_txn_o,
    output logic      fill_poison_o,
    output moesi_e    fill_state_o,
    output dbid_t     fill_dbid_o
);

  localparam int unsigned NumTrk = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic;

  typedef struct packed {
    node_id_t tgt;
    txn_id_t  txn;
    logic     poison;
    moesi_e   state;
  } hdr_t;

  localparam int unsigned TrkWidth = $clog2(NumTrk);

  typedef logic [TrkWidth-1:0] trk_idx_t;

  hdr_t                  table_q    [NumTrk];
  logic     [NumTrk-1:0] owed_q;
  trk_idx_t              wr_idx;
  trk_idx_t              owed_idx;
  trk_idx_t              hit_idx;
  trk_idx_t              fill_idx;
  logic     [NumTrk-1:0] hold_q;
  dbid_t                 hold_dbid_q[NumTrk];
  trk_idx_t              hold_idx;

  assign wr_idx   = trk_idx_t'(wr_trk_i);
  assign owed_idx = trk_idx_t'(owed_trk_i);
  assign hit_idx  = trk_idx_t'(hit_trk_i);
  assign fill_idx = trk_idx_t'(fill_trk_i);
  assign hold_idx = trk_idx_t'(hold_trk_i);

  // ===========================================================================
  // Header entries
  // ===========================================================================

  // Data only; an entry is always written by the pass before it is read
  always_ff @(posedge clk) begin
    if (wr_valid_i) begin
      table_q[wr_idx] <= '{
          tgt: wr_tgt_i,
          txn: wr_txn_i,
          poison: wr_poison_i,
          state: wr_state_i
      };
    end
  end

  assign hit_tgt_o     = table_q[hit_idx].tgt;
  assign hit_txn_o     = table_q[hit_idx].txn;
  assign hit_poison_o  = table_q[hit_idx].poison;
  assign hit_state_o   = table_q[hit_idx].state;
  assign fill_tgt_o    = table_q[fill_idx].tgt;
  assign fill_txn_o    = table_q[fill_idx].txn;
  assign fill_poison_o = table_q[fill_idx].poison;
  assign fill_state_o  = table_q[fill_idx].state;

  // ===========================================================================
  // CompData index
  // ===========================================================================

  // A read that reserved a CompAck-wait entry sends that entry's index, and
  // every other CompData the tracker's own. The reservation is written after
  // the header, a cycle before any delivery of the pass can read it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_q <= '0;
      for (int i = 0; i < NumTrk; i++) begin
        hold_dbid_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumTrk; i++) begin
        if (hold_set_i && (hold_idx == trk_idx_t'(i))) begin
          hold_q[i]      <= 1'b1;
          hold_dbid_q[i] <= hold_dbid_i;
        end else if (release_i[i]) begin
          hold_q[i] <= 1'b0;
        end
      end
    end
  end

  assign hit_dbid_o  = hold_q[hit_idx] ? hold_dbid_q[hit_idx] : hit_trk_i;
  assign fill_dbid_o = hold_q[fill_idx] ? hold_dbid_q[fill_idx] : fill_trk_i;

  // ===========================================================================
  // Owed poison
  // ===========================================================================

  // A tracker that frees drops its owed poison, because a read that an owner forwarded
  // makes no later pass that would clear it
  logic [NumTrk-1:0] owed_next;

  always_comb begin
    owed_next = owed_q;
    if (owed_set_i) begin
      owed_next[owed_idx] = 1'b1;
    end else if (owed_clear_i) begin
      owed_next[owed_idx] = 1'b0;
    end
    owed_next = owed_next & ~release_i[NumTrk-1:0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      owed_q <= owed_next;
    end
  end

  // Entries above the tracker count never free
  logic unused_release;
  assign unused_release = ^release_i[$bits(dbid_vec_t)-1:NumTrk];

  assign owed_o = owed_q[owed_idx];

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_wr_range :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid_i |-> int'(wr_trk_i) < NumTrk);
  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (owed_set_i || owed_clear_i) |-> int'(owed_trk_i) < NumTrk);
  a_hold_range :
  assert property (@(posedge clk) disable iff (!rst_n)
                   hold_set_i |-> (int'(hold_trk_i) < NumTrk) && (int'(hold_dbid_i) >= NumTrk));
  a_hold_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) hold_set_i |-> !hold_q[hold_idx]);
  a_owed_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) !(owed_set_i && owed_clear_i));
  /* verilator lint_on SYNCASYNCNET */

endmodule
