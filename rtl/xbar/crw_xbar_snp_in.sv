// =============================================================================
// crw_xbar_snp_in.sv : Snoop input queue with multicast release
// =============================================================================

module crw_xbar_snp_in #(
    parameter  type         data_t     = logic,
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned NumTgt     = 16,
    localparam int unsigned PtrWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic               clk,
    input  logic               rst_n,
    // snoop held in the stage-one register
    input  logic               arrival_valid_i,
    input  data_t              arrival_i,
    input  logic  [NumTgt-1:0] arrival_tgt_i,
    // SNP outputs of the targets
    input  logic  [NumTgt-1:0] allow_i,
    output logic  [NumTgt-1:0] req_o,
    output data_t              req_data_o,
    input  logic  [NumTgt-1:0] gnt_i,
    // snoop taken by its last target
    output logic               consumed_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);

  data_t                  slot_data_q[Depth];
  logic  [    NumTgt-1:0] slot_left_q[Depth];
  logic  [  PtrWidth-1:0] rd_ptr_q;
  logic  [  PtrWidth-1:0] wr_ptr_q;
  logic  [CountWidth-1:0] count_q;

  // ===========================================================================
  // Head snoop
  // ===========================================================================

  logic                   queued;
  logic                   head_valid;
  logic  [    NumTgt-1:0] head_left;
  logic  [    NumTgt-1:0] left_after;
  logic                   head_done;

  // Snoops leave in order, and an empty queue passes the arrival straight on
  assign queued     = (count_q != '0);
  assign head_valid = queued || arrival_valid_i;
  assign head_left  = queued ? slot_left_q[rd_ptr_q] : (arrival_valid_i ? arrival_tgt_i : '0);
  assign req_data_o = queued ? slot_data_q[rd_ptr_q] : arrival_i;
  assign req_o      = head_left & allow_i;
  assign left_after = head_left & ~gnt_i;
  assign head_done  = head_valid && (left_after == '0);
  assign consumed_o = head_done;

  // ===========================================================================
  // Queue
  // ===========================================================================

  logic push;
  logic pop;

  assign pop  = queued && head_done;
  assign push = arrival_valid_i && (queued || !head_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
      for (int slot = 0; slot < Depth; slot++) begin
        slot_left_q[slot] <= '0;
      end
    end else begin
      if (queued) begin
        slot_left_q[rd_ptr_q] <= left_after;
      end
      if (push) begin
        slot_left_q[wr_ptr_q] <= queued ? arrival_tgt_i : left_after;
        wr_ptr_q              <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      slot_data_q[wr_ptr_q] <= arrival_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_i & ~req_o) == '0);
  // A push into a full queue means the slice overran its credits
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> count_q != CountWidth'(Depth));
  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count_q <= CountWidth'(Depth));
  /* verilator lint_on SYNCASYNCNET */

endmodule
