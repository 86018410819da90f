// =============================================================================
// crw_trk_ackw.sv : CompAck-wait entries held in the line CAM
// =============================================================================

module crw_trk_ackw
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg     = CrwCfgFull,
    localparam int unsigned NumTrk  = Cfg.TrkGen + Cfg.TrkWb + Cfg.TrkIo + Cfg.TrkVic,
    localparam int unsigned NumAck  = Cfg.AckWait,
    localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // entry reserved by a read's filter pass, and reservations given back
    output logic                     free_valid_o,
    output logic       [AckIdxW-1:0] free_idx_o,
    input  logic                     resv_valid_i,
    input  logic       [ NumAck-1:0] release_i,
    // tracker moving into its reserved entry
    input  logic                     move_valid_i,
    input  logic       [AckIdxW-1:0] move_dst_i,
    input  line_addr_t               move_line_i,
    input  node_id_t                 move_src_i,
    input  txn_id_t                  move_txn_i,
    input  logic                     move_has_succ_i,
    input  dbid_t                    move_succ_i,
    // CompAck from the RSP ingress
    input  logic                     ack_valid_i,
    input  node_id_t                 ack_src_i,
    input  txn_id_t                  ack_txn_i,
    input  dbid_t                    ack_dbid_i,
    input  core_vec_t                disabled_i,
    output logic       [ NumAck-1:0] hit_o,
    output logic                     ack_match_o,
    // entries with a filter victim parked on them, and entries that would end
    input  logic       [ NumAck-1:0] end_hold_i,
    output logic       [ NumAck-1:0] end_o,
    // line queue
    input  logic       [ NumAck-1:0] link_i,
    input  dbid_t                    link_succ_i,
    output logic       [ NumAck-1:0] live_o,
    output line_addr_t               line_o         [NumAck],
    output logic       [ NumAck-1:0] has_succ_o,
    output dbid_t                    succ_o         [NumAck]
);

  logic       [NumAck-1:0] valid_q;
  logic       [NumAck-1:0] resv_q;
  logic       [NumAck-1:0] acked_q;
  line_addr_t              line_q     [NumAck];
  node_id_t                src_q      [NumAck];
  txn_id_t                 txn_q      [NumAck];
  logic       [NumAck-1:0] has_succ_q;
  dbid_t                   succ_q     [NumAck];
  logic       [NumAck-1:0] move_vec;
  logic       [NumAck-1:0] resv_vec;
  logic       [NumAck-1:0] ack_hit;
  logic       [NumAck-1:0] src_dis;

  // ===========================================================================
  // Free entry and CompAck match
  // ===========================================================================

  // Lowest entry neither live nor reserved, through a prefix OR
  always_comb begin
    logic [NumAck-1:0] free;
    logic [NumAck-1:0] below;
    free = ~(valid_q | resv_q);
    below = NumAck'(or_below(dbid_vec_t'(free)));
    free_idx_o = '0;
    for (int k = 0; k < NumAck; k++) begin
      free_idx_o = free_idx_o | ((free[k] && !below[k]) ? AckIdxW'(k) : '0);
    end
  end

  assign free_valid_o = !(&(valid_q | resv_q));

  // Entry k is named by index NumTrk + k in CompData and CompAck. An entry
  // held for a parked victim keeps its line after the CompAck, and a second
  // CompAck with its IDs is then unmatched.
  always_comb begin
    for (int k = 0; k < NumAck; k++) begin
      ack_hit[k] = ack_valid_i && valid_q[k] && !acked_q[k] &&
                   (ack_dbid_i == dbid_t'(NumTrk + k)) && (src_q[k] == ack_src_i) &&
                   (txn_q[k] == ack_txn_i);
      // A snoop-disabled core never sends its CompAck, so its entries end at once
      src_dis[k]  = valid_q[k] && (src_q[k] < node_id_t'(MaxCores)) &&
                    disabled_i[src_q[k][CoreIdxWidth-1:0]];
      end_o[k] = ack_hit[k] || src_dis[k] || (valid_q[k] && acked_q[k]);
      hit_o[k] = end_o[k] && !end_hold_i[k];
      move_vec[k] = move_valid_i && (move_dst_i == AckIdxW'(k));
      resv_vec[k] = resv_valid_i && (free_idx_o == AckIdxW'(k));
    end
  end

  assign ack_match_o = |ack_hit;

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      resv_q     <= '0;
      acked_q    <= '0;
      has_succ_q <= '0;
      for (int k = 0; k < NumAck; k++) begin
        succ_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumAck; k++) begin
        if (resv_vec[k]) begin
          resv_q[k] <= 1'b1;
        end else if (move_vec[k] || release_i[k]) begin
          resv_q[k] <= 1'b0;
        end
        if (move_vec[k] || hit_o[k]) begin
          acked_q[k] <= 1'b0;
        end else if (end_o[k]) begin
          acked_q[k] <= 1'b1;
        end
        if (move_vec[k]) begin
          valid_q[k]    <= 1'b1;
          has_succ_q[k] <= move_has_succ_i;
          succ_q[k]     <= move_succ_i;
        end else if (hit_o[k]) begin
          valid_q[k]    <= 1'b0;
          has_succ_q[k] <= 1'b0;
        end else if (link_i[k]) begin
          has_succ_q[k] <= 1'b1;
          succ_q[k]     <= link_succ_i;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k = 0; k < NumAck; k++) begin
      if (move_vec[k]) begin
        line_q[k] <= move_line_i;
        src_q[k]  <= move_src_i;
        txn_q[k]  <= move_txn_i;
      end
    end
  end

  assign live_o     = valid_q;
  assign line_o     = line_q;
  assign has_succ_o = has_succ_q;
  assign succ_o     = succ_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  /* verilator lint_off SYNCASYNCNET */
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) resv_valid_i |-> free_valid_o);
  a_move_reserved :
  assert property (@(posedge clk) disable iff (!rst_n)
    move_valid_i |-> ((resv_q & ~valid_q & move_vec) != '0));
  a_release_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) (release_i & ~resv_q) == '0);
  a_release_not_moving :
  assert property (@(posedge clk) disable iff (!rst_n) (release_i & move_vec) == '0);
  a_link_live_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (link_i & ~(valid_q & ~has_succ_q & ~hit_o)) == '0);
  a_acked_live :
  assert property (@(posedge clk) disable iff (!rst_n) (acked_q & ~valid_q) == '0);
  a_link_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_i));
  /* verilator lint_on SYNCASYNCNET */

endmodule
