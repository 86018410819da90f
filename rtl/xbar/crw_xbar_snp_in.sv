// =============================================================================
// crw_xbar_snp_in.sv : Snoop slots of one slice link with multicast release
// =============================================================================

module crw_xbar_snp_in #(
    parameter  type         data_t       = logic,
    parameter  int unsigned Depth        = 48,
    parameter  int unsigned NumTgt       = 16,
    localparam int unsigned NumPositions = Depth + 1,
    localparam int unsigned DataWidth    = $bits(data_t),
    localparam int unsigned OwedWidth    = $clog2(Depth + 1)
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
    // targets left out of every snoop held here
    input  logic  [NumTgt-1:0] drop_i,
    // SNP credit to the slice
    output logic               credit_o
);

  // Targets still to take each position, and the positions as bit vectors
  typedef logic [NumPositions-1:0][NumTgt-1:0] tgt_map_t;
  typedef logic [NumPositions-1:0] pos_vec_t;

  // ===========================================================================
  // Slots
  // ===========================================================================

  // Slots are kept in age order, oldest at 0. A slot is live while any target is left, and the
  // slots above the lowest free one move down one place per cycle.
  logic     [Depth-1:0][   NumTgt-1:0] slot_left_q;
  logic     [Depth-1:0][DataWidth-1:0] slot_data_q;

  // Every slot plus the arrival, which sits above the youngest slot
  tgt_map_t                            pos_left;
  logic     [  Depth:0][DataWidth-1:0] pos_data;

  // Snoops to a dropped target are removed before any offer, so a slot whose last target is
  // dropped frees at once
  tgt_map_t                            pos_held;
  pos_vec_t                            pos_dropped;

  assign pos_held = {(arrival_valid_i ? arrival_tgt_i : NumTgt'(0)), slot_left_q};
  assign pos_left = pos_held & {NumPositions{~drop_i}};
  assign pos_data = {arrival_i, slot_data_q};

  always_comb begin
    for (int pos = 0; pos < NumPositions; pos++) begin
      pos_dropped[pos] = (pos_held[pos] != '0) && (pos_left[pos] == '0);
    end
  end

  // Set bit i when any bit below i is set, in log2(N) OR levels
  function automatic pos_vec_t below_any(pos_vec_t value);
    pos_vec_t spread;
    spread = value << 1;
    for (int shift = 1; shift < NumPositions; shift = shift * 2) begin
      spread = spread | (spread << shift);
    end
    return spread;
  endfunction

  // The same for every target at once: a target's bit is set at a position when an older
  // position still waits for that target
  function automatic tgt_map_t older_of(tgt_map_t value);
    tgt_map_t spread;
    spread = value << NumTgt;
    for (int shift = 1; shift < NumPositions; shift = shift * 2) begin
      spread = spread | (spread << (NumTgt * shift));
    end
    return spread;
  endfunction

  function automatic tgt_map_t spread_pos(pos_vec_t value);
    tgt_map_t result;
    for (int pos = 0; pos < NumPositions; pos++) begin
      result[pos] = {NumTgt{value[pos]}};
    end
    return result;
  endfunction

  // ===========================================================================
  // Oldest snoop per target
  // ===========================================================================

  // Only the oldest position that waits for a target is eligible for it, which keeps the snoops
  // of this slice to one core in order
  tgt_map_t elig;
  tgt_map_t ready;
  pos_vec_t offer;
  pos_vec_t pick;
  tgt_map_t pick_map;

  assign elig  = pos_left & ~older_of(pos_left);
  assign ready = elig & {NumPositions{allow_i}};

  always_comb begin
    for (int pos = 0; pos < NumPositions; pos++) begin
      offer[pos] = (ready[pos] != '0);
    end
  end

  // The oldest position that some target can take now is offered, so a target without credit
  // never holds back the others
  assign pick     = offer & ~below_any(offer);
  assign pick_map = spread_pos(pick);

  always_comb begin
    req_o      = '0;
    req_data_o = '0;
    for (int pos = 0; pos < NumPositions; pos++) begin
      req_o |= ready[pos] & pick_map[pos];
      if (pick[pos]) begin
        req_data_o |= pos_data[pos];
      end
    end
  end

  // ===========================================================================
  // Delivery and release
  // ===========================================================================

  tgt_map_t taken;
  tgt_map_t left_after;
  logic     consumed;

  assign taken      = pick_map & {NumPositions{gnt_i}};
  assign left_after = pos_left & ~taken;
  assign consumed   = (pick != '0) && ((pos_left & pick_map & ~taken) == '0);

  // ===========================================================================
  // Credit return
  // ===========================================================================

  // Credits owed to the slice, every slot at reset. A drop can free many slots in one cycle,
  // and their credits then leave one per cycle.
  logic [OwedWidth-1:0] owed_q;
  logic [OwedWidth-1:0] freed;

  always_comb begin
    freed = OwedWidth'(consumed);
    for (int pos = 0; pos < NumPositions; pos++) begin
      freed += OwedWidth'(pos_dropped[pos]);
    end
  end

  assign credit_o = (owed_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= OwedWidth'(Depth);
    end else begin
      owed_q <= owed_q + freed - OwedWidth'(credit_o);
    end
  end

  // ===========================================================================
  // Compaction and arrival store
  // ===========================================================================

  // A slot moves down when it or any slot below it is free
  function automatic logic [Depth-1:0] at_or_above(logic [Depth-1:0] value);
    logic [Depth-1:0] spread;
    spread = value;
    for (int shift = 1; shift < Depth; shift = shift * 2) begin
      spread = spread | (spread << shift);
    end
    return spread;
  endfunction

  logic [Depth-1:0]             free;
  logic [Depth-1:0]             move;
  logic [Depth-1:0][NumTgt-1:0] move_map;
  logic [Depth-1:0][NumTgt-1:0] left_above;

  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      free[slot]     = (slot_left_q[slot] == '0);
      move_map[slot] = {NumTgt{move[slot]}};
    end
  end

  assign move       = at_or_above(free);
  assign left_above = left_after[NumPositions-1:1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_left_q <= '0;
    end else begin
      slot_left_q <= move_map & left_above | ~move_map & left_after[Depth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < Depth; slot++) begin
      if (move[slot]) begin
        slot_data_q[slot] <= pos_data[slot+1];
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (gnt_i & ~req_o) == '0);
  a_req_allowed :
  assert property (@(posedge clk) disable iff (!rst_n) (req_o & ~allow_i) == '0);
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  a_arrival_has_target :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid_i |-> arrival_tgt_i != '0);
  a_owed_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(owed_q) <= Depth);
  // An arrival that is not taken at once needs the top slot, which is free whenever any slot is,
  // so a full set of slots here means the slice overran its credits
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) left_after[Depth] != '0 |-> move[Depth-1]);
  /* verilator lint_on SYNCASYNCNET */

endmodule
