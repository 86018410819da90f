// =============================================================================
// crw_slice_egress.sv : Slice link output queues and credits
// =============================================================================

module crw_slice_egress
  import crw_pkg::*;
#(
    parameter type rsp_t = crw_pkg::rsp_flit_t,
    parameter type dat_t = crw_pkg::dat_flit_t
) (
    input  logic      clk,
    input  logic      rst_n,
    input  core_vec_t disabled_i,
    // pipe completions, reserved in P0
    input  logic      pipe_rsv_i,
    input  logic      pipe_cancel_i,
    output logic      pipe_rsv_ok_o,
    input  logic      pipe_valid_i,
    input  rsp_t      pipe_rsp_i,
    // tracker responses
    input  logic      trk_valid_i,
    input  rsp_t      trk_rsp_i,
    output logic      trk_ready_o,
    // CompData beats from the data egress
    input  logic      egr_valid_i,
    input  dat_t      egr_beat_i,
    output logic      egr_ready_o,
    // link
    input  logic      rsp_credit_i,
    input  logic      dat_credit_i,
    output logic      rsp_valid_o,
    output rsp_t      rsp_o,
    output logic      dat_valid_o,
    output dat_t      dat_o
);

  localparam int unsigned RspDepth = 4;
  localparam int unsigned CountWidth = $clog2(RspDepth + 1);
  localparam int unsigned SumWidth = CountWidth + 1;
  localparam int unsigned CreditWidth = 5;

  function automatic logic to_disabled(node_id_t tgt, core_vec_t off);
    return (tgt < node_id_t'(MaxCores)) && off[tgt[CoreIdxWidth-1:0]];
  endfunction

  // ===========================================================================
  // RSP queue
  // ===========================================================================

  logic                   rspq_push;
  rsp_t                   rspq_push_data;
  logic                   rspq_pop;
  logic                   rspq_empty;
  logic                   rspq_full;
  logic [CreditWidth-1:0] unused_rsp_credits;
  logic [ CountWidth-1:0] rspq_count;
  logic [ CountWidth-1:0] rsv_q;
  logic                   rsp_credit_avail;

  // The tracker leaves one entry for a reservation made in the same cycle
  logic [   SumWidth-1:0] rspq_claimed;

  assign rspq_claimed   = SumWidth'(rspq_count) + SumWidth'(rsv_q);
  assign pipe_rsv_ok_o  = rspq_claimed < SumWidth'(RspDepth);
  assign trk_ready_o    = !pipe_valid_i && (rspq_claimed < SumWidth'(RspDepth - 1));

  assign rspq_push      = pipe_valid_i || (trk_valid_i && trk_ready_o);
  assign rspq_push_data = pipe_valid_i ? pipe_rsp_i : trk_rsp_i;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rsv_q <= '0;
    end else begin
      rsv_q <= rsv_q + CountWidth'(pipe_rsv_i) - CountWidth'(pipe_cancel_i) -
               CountWidth'(pipe_valid_i);
    end
  end

  crw_fifo #(
      .data_t(rsp_t),
      .Depth (RspDepth)
  ) u_rspq (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (rspq_push),
      .push_data_i(rspq_push_data),
      .full_o     (rspq_full),
      .pop_i      (rspq_pop),
      .pop_data_o (rsp_o),
      .empty_o    (rspq_empty),
      .count_o    (rspq_count)
  );

  crw_credit #(
      .Width(CreditWidth)
  ) u_rsp_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (rsp_valid_o),
      .give_i (rsp_credit_i),
      .avail_o(rsp_credit_avail),
      .count_o(unused_rsp_credits)
  );

  // A response to a snoop-disabled core is dropped at the head without a credit
  logic rsp_drop;

  assign rsp_drop    = !rspq_empty && to_disabled(rsp_o.tgt, disabled_i);
  assign rspq_pop    = !rspq_empty && (rsp_credit_avail || rsp_drop);
  assign rsp_valid_o = rspq_pop && !rsp_drop;

  // ===========================================================================
  // DAT beats
  // ===========================================================================

  logic                   dat_credit_avail;
  logic [CreditWidth-1:0] unused_dat_credits;
  logic                   dat_sent_open_q;
  logic                   dat_drop_open_q;
  logic                   dat_drop;

  // A CompData to a snoop-disabled core is dropped whole. One whose first beat
  // has left is finished, because the crossbar holds its route until the last beat.
  assign dat_drop = dat_drop_open_q || (!dat_sent_open_q && to_disabled(
      egr_beat_i.tgt, disabled_i
  ));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_sent_open_q <= 1'b0;
      dat_drop_open_q <= 1'b0;
    end else if (egr_valid_i) begin
      dat_sent_open_q <= !dat_drop && !egr_beat_i.last;
      dat_drop_open_q <= dat_drop && !egr_beat_i.last;
    end
  end

  crw_credit #(
      .Width(CreditWidth)
  ) u_dat_credit (
      .clk    (clk),
      .rst_n  (rst_n),
      .take_i (dat_valid_o),
      .give_i (dat_credit_i),
      .avail_o(dat_credit_avail),
      .count_o(unused_dat_credits)
  );

  assign egr_ready_o = dat_credit_avail || dat_drop;
  assign dat_valid_o = egr_valid_i && !dat_drop;
  assign dat_o       = egr_beat_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_pipe_push_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_valid_i |-> rsv_q != '0);
  a_cancel_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_cancel_i |-> rsv_q != '0);
  a_reserve_granted :
  assert property (@(posedge clk) disable iff (!rst_n) pipe_rsv_i |-> pipe_rsv_ok_o);
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_claimed <= SumWidth'(RspDepth));
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) rspq_push |-> !rspq_full);
  a_beat_ready :
  assert property (@(posedge clk) disable iff (!rst_n) egr_valid_i |-> egr_ready_o);
  a_send_credit :
  assert property (@(posedge clk) disable iff (!rst_n) dat_valid_o |-> dat_credit_avail);
  a_open_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(dat_sent_open_q && dat_drop_open_q));
  /* verilator lint_on SYNCASYNCNET */

endmodule
