// =============================================================================
// crw_trk_ackw.sv : CompAck-wait entries held in the line CAM
// =============================================================================

module crw_trk_ackw
  import crw_pkg::*;
#(
    parameter  cfg_t        Cfg     = CrwCfgFull,
    localparam int unsigned NumAck  = Cfg.AckWait,
    localparam int unsigned AckIdxW = (NumAck > 1) ? $clog2(NumAck) : 1
) (
    input  logic                     clk,
    input  logic                     rst_n,
    // tracker moving in
    input  logic                     move_valid_i,
    input  line_addr_t               move_line_i,
    input  node_id_t                 move_src_i,
    input  txn_id_t                  move_txn_i,
    input  logic                     move_has_succ_i,
    input  dbid_t                    move_succ_i,
    input  ack_skip_t                move_skip_i,
    output logic                     free_valid_o,
    output logic       [AckIdxW-1:0] free_idx_o,
    // CompAck from the RSP ingress
    input  logic                     ack_valid_i,
    input  node_id_t                 ack_src_i,
    input  txn_id_t                  ack_txn_i,
    input  core_vec_t                disabled_i,
    output logic       [ NumAck-1:0] hit_o,
    // entries that a new request's CompAck must wait for
    input  node_id_t                 req_src_i,
    input  txn_id_t                  req_txn_i,
    output ack_skip_t                elders_o,
    // line queue
    input  logic       [ NumAck-1:0] link_i,
    input  dbid_t                    link_succ_i,
    output logic       [ NumAck-1:0] live_o,
    output line_addr_t               line_o         [NumAck],
    output logic       [ NumAck-1:0] has_succ_o,
    output dbid_t                    succ_o         [NumAck]
);

  localparam int unsigned Leaves = 1 << $clog2(NumAck);

  logic       [NumAck-1:0] valid_q;
  line_addr_t              line_q     [NumAck];
  node_id_t                src_q      [NumAck];
  txn_id_t                 txn_q      [NumAck];
  logic       [NumAck-1:0] has_succ_q;
  dbid_t                   succ_q     [NumAck];
  ack_skip_t               skip_q     [NumAck];
  logic       [NumAck-1:0] move_vec;
  logic       [NumAck-1:0] ack_id;
  logic       [NumAck-1:0] ack_hit;
  logic       [NumAck-1:0] src_dis;
  logic       [NumAck-1:0] elder;

  // ===========================================================================
  // Free entry and CompAck match
  // ===========================================================================

  // Lowest free entry through a prefix OR
  always_comb begin
    logic [NumAck-1:0] free;
    logic [NumAck-1:0] below;
    free = ~valid_q;
    below = NumAck'(or_below(dbid_vec_t'(free)));
    free_idx_o = '0;
    for (int k = 0; k < NumAck; k++) begin
      free_idx_o = free_idx_o | ((free[k] && !below[k]) ? AckIdxW'(k) : '0);
    end
  end

  assign free_valid_o = !(&valid_q);

  // An entry with older reads of its IDs lets their CompAcks pass first
  always_comb begin
    for (int k = 0; k < NumAck; k++) begin
      ack_id[k] = ack_valid_i && valid_q[k] && (src_q[k] == ack_src_i) && (txn_q[k] == ack_txn_i);
      ack_hit[k] = ack_id[k] && (skip_q[k] == '0);
      // A snoop-disabled core never sends its CompAck, so its entries end at once
      src_dis[k]  = valid_q[k] && (src_q[k] < node_id_t'(MaxCores)) &&
                    disabled_i[src_q[k][CoreIdxWidth-1:0]];
      hit_o[k] = ack_hit[k] || src_dis[k];
      move_vec[k] = move_valid_i && (free_idx_o == AckIdxW'(k));
      elder[k] = valid_q[k] && !hit_o[k] && (src_q[k] == req_src_i) && (txn_q[k] == req_txn_i);
    end
  end

  // Saturating count over a balanced tree
  always_comb begin
    ack_skip_t sum[Leaves];
    for (int k = 0; k < Leaves; k++) begin
      sum[k] = (k < NumAck) ? ack_skip_t'(elder[k]) : '0;
    end
    for (int width = Leaves / 2; width >= 1; width = width >> 1) begin
      for (int k = 0; k < width; k++) begin
        sum[k] = ack_skip_add(sum[2*k], sum[2*k+1]);
      end
    end
    elders_o = sum[0];
  end

  // ===========================================================================
  // Entries
  // ===========================================================================

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q    <= '0;
      has_succ_q <= '0;
      for (int k = 0; k < NumAck; k++) begin
        succ_q[k] <= '0;
        skip_q[k] <= '0;
      end
    end else begin
      for (int k = 0; k < NumAck; k++) begin
        if (move_vec[k]) begin
          skip_q[k] <= move_skip_i;
        end else if (ack_id[k] && (skip_q[k] != '0)) begin
          skip_q[k] <= skip_q[k] - 1'b1;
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
  assert property (@(posedge clk) disable iff (!rst_n) move_valid_i |-> free_valid_o);
  a_link_live_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
    (link_i & ~(valid_q & ~has_succ_q & ~hit_o)) == '0);
  a_link_single :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(link_i));
  a_elders_counted :
  assert property (@(posedge clk) disable iff (!rst_n) $countones(elder) <= int'(ack_skip_t'('1)));
  /* verilator lint_on SYNCASYNCNET */

endmodule
