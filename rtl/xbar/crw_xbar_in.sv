// =============================================================================
// crw_xbar_in.sv : Shared input buffer with per-destination selection
// =============================================================================

module crw_xbar_in #(
    parameter  type         data_t     = logic,
    parameter  int unsigned Depth      = 4,
    parameter  int unsigned NumDest    = 8,
    // Most messages that one destination may hold, which the sender keeps to
    parameter  int unsigned DestDepth  = Depth,
    // Offer a second message, for another destination, at lower priority
    parameter  bit          DualOffer  = 1'b0,
    localparam int unsigned IdxWidth   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned RankWidth  = (DestDepth > 1) ? $clog2(DestDepth) : 1,
    localparam int unsigned CountWidth = $clog2(DestDepth + 1),
    localparam int unsigned SkipWidth  = 2,
    localparam int unsigned NumOpt     = 5
) (
    input  logic                clk,
    input  logic                rst_n,
    // message held in the stage-one register
    input  logic                arrival_valid_i,
    input  data_t               arrival_i,
    input  logic  [NumDest-1:0] arrival_dest_i,
    input  logic                arrival_last_i,
    // state of the outputs, registered there
    input  logic  [NumDest-1:0] allow_i,
    input  logic  [NumDest-1:0] busy_i,
    // primary offer, at most one destination
    output logic  [NumDest-1:0] req_o,
    output data_t               req_data_o,
    output logic                req_last_o,
    input  logic                gnt_i,
    // secondary offer, granted only where no primary asks
    output logic  [NumDest-1:0] req2_o,
    output data_t               req2_data_o,
    output logic                req2_last_o,
    input  logic                gnt2_i,
    // messages that left this cycle, two when both offers won, and their destinations
    output logic  [        1:0] consumed_o,
    output logic  [NumDest-1:0] left_o,
    // sender gone: a started message with no beat left here ends
    input  logic                stop_i,
    output logic  [NumDest-1:0] cut_o
);

  // ===========================================================================
  // State
  // ===========================================================================

  // Slot storage. slot_rank_q[e] counts the older slots with the destination of e, so the
  // oldest message of a destination has rank zero.
  logic  [     Depth-1:0] slot_valid_q;
  data_t                  slot_data_q  [  Depth];
  logic  [   NumDest-1:0] slot_dest_q  [  Depth];
  logic  [     Depth-1:0] slot_last_q;
  logic  [ RankWidth-1:0] slot_rank_q  [  Depth];
  logic  [CountWidth-1:0] dest_count_q [NumDest];

  // Offers chosen one cycle ahead
  logic                   prim_valid_q;
  logic  [  IdxWidth-1:0] prim_idx_q;
  logic  [   NumDest-1:0] prim_dest_q;
  logic                   sec_valid_q;
  logic  [  IdxWidth-1:0] sec_idx_q;
  logic  [   NumDest-1:0] sec_dest_q;

  // Destinations with a message whose last beat has not left, and pick pointer
  logic  [   NumDest-1:0] open_q;
  logic  [   NumDest-1:0] pointer_q;
  logic  [ SkipWidth-1:0] skip_q;

  // ===========================================================================
  // Offers of this cycle
  // ===========================================================================

  logic  [   NumDest-1:0] buffered;
  logic  [     Depth-1:0] prim_vec;
  logic  [     Depth-1:0] sec_vec;
  logic                   from_pick;
  logic                   from_arrival;
  logic                   prim_valid;
  logic  [   NumDest-1:0] prim_dest;
  logic                   prim_last;
  logic  [   NumDest-1:0] sec_dest;
  logic                   sec_last;

  always_comb begin
    for (int dest = 0; dest < NumDest; dest++) begin
      buffered[dest] = dest_count_q[dest] != '0;
    end
  end

  always_comb begin
    prim_vec             = '0;
    prim_vec[prim_idx_q] = prim_valid_q;
    sec_vec              = '0;
    sec_vec[sec_idx_q]   = sec_valid_q;
  end

  // The arrival goes straight out only when nothing is picked and nothing older shares its
  // destination
  assign from_pick    = prim_valid_q;
  assign from_arrival = !prim_valid_q && arrival_valid_i && ((buffered & arrival_dest_i) == '0);
  assign prim_valid   = from_pick || from_arrival;

  always_comb begin
    if (from_pick) begin
      prim_dest  = prim_dest_q;
      prim_last  = slot_last_q[prim_idx_q];
      req_data_o = slot_data_q[prim_idx_q];
    end else begin
      prim_dest  = from_arrival ? arrival_dest_i : '0;
      prim_last  = arrival_last_i;
      req_data_o = arrival_i;
    end
  end

  assign sec_dest    = sec_valid_q ? sec_dest_q : '0;
  assign sec_last    = slot_last_q[sec_idx_q];
  assign req2_data_o = slot_data_q[sec_idx_q];

  assign req_o       = prim_dest & allow_i;
  assign req_last_o  = prim_last;
  assign req2_o      = sec_dest & allow_i;
  assign req2_last_o = sec_last;

  // Both offers can win in one cycle, at two different outputs
  logic [NumDest-1:0] fired_dest;
  logic [NumDest-1:0] opened_dest;

  assign fired_dest = (gnt_i ? prim_dest : '0) | (gnt2_i ? sec_dest : '0);
  assign opened_dest = (gnt_i && !prim_last ? prim_dest : '0) |
                       (gnt2_i && !sec_last ? sec_dest : '0);
  assign consumed_o = 2'(gnt_i) + 2'(gnt2_i);
  assign left_o = fired_dest;

  // Open messages whose next beat is neither buffered nor arriving
  logic [NumDest-1:0] pending;

  assign pending = buffered | (arrival_valid_i ? arrival_dest_i : '0);
  assign cut_o   = stop_i ? (open_q & ~pending) : '0;

  // ===========================================================================
  // Slot writes
  // ===========================================================================

  logic [    Depth-1:0] free_vec;
  logic [ IdxWidth-1:0] free_idx;
  logic                 store_arrival;
  logic [    Depth-1:0] pop_vec;
  logic [  NumDest-1:0] pop_dest;
  logic [RankWidth-1:0] arrival_rank;

  // Lowest free slot. Credits guarantee one whenever the arrival must be stored.
  always_comb begin
    free_vec = '0;
    free_idx = '0;
    for (int slot = Depth - 1; slot >= 0; slot--) begin
      if (!slot_valid_q[slot]) begin
        free_vec       = '0;
        free_vec[slot] = 1'b1;
        free_idx       = IdxWidth'(slot);
      end
    end
  end

  assign store_arrival = arrival_valid_i && !(from_arrival && gnt_i);
  assign pop_vec       = (gnt2_i ? sec_vec : '0) | ((from_pick && gnt_i) ? prim_vec : '0);
  assign pop_dest      = (gnt2_i ? sec_dest : '0) | ((from_pick && gnt_i) ? prim_dest : '0);

  // The arrival ranks behind every stored message of its destination that stays
  always_comb begin
    arrival_rank = '0;
    for (int dest = 0; dest < NumDest; dest++) begin
      if (arrival_dest_i[dest]) begin
        arrival_rank |= RankWidth'(dest_count_q[dest] - CountWidth'(pop_dest[dest]));
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_last_q  <= '0;
      for (int slot = 0; slot < Depth; slot++) begin
        slot_dest_q[slot] <= '0;
        slot_rank_q[slot] <= '0;
      end
      for (int dest = 0; dest < NumDest; dest++) begin
        dest_count_q[dest] <= '0;
      end
    end else begin
      slot_valid_q <= (slot_valid_q & ~pop_vec) | (store_arrival ? free_vec : '0);
      // Only the oldest message of a destination leaves, so the others move up one rank
      for (int slot = 0; slot < Depth; slot++) begin
        if (!pop_vec[slot] && (slot_dest_q[slot] & pop_dest) != '0) begin
          slot_rank_q[slot] <= slot_rank_q[slot] - 1'b1;
        end
      end
      for (int dest = 0; dest < NumDest; dest++) begin
        dest_count_q[dest] <= dest_count_q[dest] + CountWidth'(store_arrival && arrival_dest_i[dest])
                              - CountWidth'(pop_dest[dest]);
      end
      if (store_arrival) begin
        slot_dest_q[free_idx] <= arrival_dest_i;
        slot_last_q[free_idx] <= arrival_last_i;
        slot_rank_q[free_idx] <= arrival_rank;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (store_arrival) begin
      slot_data_q[free_idx] <= arrival_i;
    end
  end

  // ===========================================================================
  // Messages behind the offers
  // ===========================================================================

  // Everything but the two offered messages. Each offered message is the oldest for its
  // destination, so the head left here for that destination is the one that follows it
  logic [  Depth-1:0] base_slots;
  logic               base_arrival;
  logic [  Depth-1:0] base_head;
  logic [NumDest-1:0] base_dest;
  logic [NumDest-1:0] offered_dest;
  logic [  Depth-1:0] prim_pos;
  logic [  Depth-1:0] prim_next;
  logic [  Depth-1:0] sec_next;

  assign base_slots   = slot_valid_q & ~prim_vec & ~sec_vec;
  assign base_arrival = arrival_valid_i && !from_arrival;
  assign prim_pos     = from_pick ? prim_vec : free_vec;
  assign offered_dest = (prim_valid_q ? prim_dest_q : '0) | (sec_valid_q ? sec_dest_q : '0);

  // Behind an offered message the head of its destination has rank one
  always_comb begin
    for (int slot = 0; slot < Depth; slot++) begin
      base_head[slot] = base_slots[slot] &&
                        (slot_rank_q[slot] == RankWidth'((slot_dest_q[slot] & offered_dest) != '0));
    end
    base_dest = base_arrival ? arrival_dest_i : '0;
    for (int dest = 0; dest < NumDest; dest++) begin
      if (dest_count_q[dest] > CountWidth'(offered_dest[dest])) begin
        base_dest[dest] = 1'b1;
      end
    end
  end

  // Oldest remaining message for one destination, the arrival when none is buffered
  function automatic logic [Depth-1:0] head_for(
      logic [NumDest-1:0] dest, logic [Depth-1:0] head, logic [NumDest-1:0] slot_dest[Depth],
      logic arrival, logic [NumDest-1:0] arrival_dest, logic [Depth-1:0] arrival_slot);
    logic [Depth-1:0] hit;
    for (int slot = 0; slot < Depth; slot++) begin
      hit[slot] = head[slot] && ((slot_dest[slot] & dest) != '0);
    end
    if (hit == '0 && arrival && ((arrival_dest & dest) != '0)) begin
      hit = arrival_slot;
    end
    return hit;
  endfunction

  assign prim_next = head_for(
      prim_dest, base_head, slot_dest_q, base_arrival, arrival_dest_i, free_vec
  );
  assign sec_next = head_for(
      sec_dest, base_head, slot_dest_q, base_arrival, arrival_dest_i, free_vec
  );

  // ===========================================================================
  // Rotation over the other destinations
  // ===========================================================================

  // Candidates: open messages first, then outputs nobody else is starting on, then any
  logic [NumDest-1:0] cand;
  logic [NumDest-1:0] cand_open;
  logic [NumDest-1:0] cand_free;
  logic               use_open;
  logic               use_free;
  logic [NumDest-1:0] rr_req;
  logic [NumDest-1:0] alt_req;
  logic [NumDest-1:0] rr_gnt;
  logic [NumDest-1:0] alt_raw;
  logic [NumDest-1:0] alt_gnt;
  logic [  Depth-1:0] rr_slot;
  logic [  Depth-1:0] alt_slot;

  assign cand      = base_dest & ~prim_dest & ~sec_dest & allow_i;
  assign cand_open = cand & open_q;
  assign cand_free = cand & ~busy_i;
  assign use_open  = |cand_open;
  // The busy filter is lifted after a few skips so that a loaded output still gets tries
  assign use_free  = !use_open && (|cand_free) && (skip_q != '1);
  assign rr_req    = use_open ? cand_open : (use_free ? cand_free : cand);
  assign alt_req   = (|cand_free) ? cand_free : cand;

  crw_xbar_pick #(
      .N      (NumDest),
      .Reverse(1'b0)
  ) u_pick (
      .req_i (rr_req),
      .last_i(pointer_q),
      .gnt_o (rr_gnt)
  );

  // The second choice scans the other way round, so it differs whenever two exist
  crw_xbar_pick #(
      .N      (NumDest),
      .Reverse(1'b1)
  ) u_alt_pick (
      .req_i (alt_req),
      .last_i(pointer_q),
      .gnt_o (alt_raw)
  );

  assign alt_gnt = (alt_raw == rr_gnt) ? '0 : alt_raw;
  assign rr_slot = head_for(rr_gnt, base_head, slot_dest_q, base_arrival, arrival_dest_i, free_vec);
  assign alt_slot = head_for(
      alt_gnt, base_head, slot_dest_q, base_arrival, arrival_dest_i, free_vec
  );

  // ===========================================================================
  // Next offers
  // ===========================================================================

  // Each outcome of this cycle lists its options in order, and the first two become the offers.
  // A started message continues at once, then the rotation, then the offer that did not
  // leave, then the second rotation, then the same destination again.
  typedef struct packed {
    logic               valid;
    logic [NumDest-1:0] dest;
    logic [Depth-1:0]   slot;
  } option_t;

  option_t opt_prim[NumOpt];
  option_t opt_sec [NumOpt];
  option_t opt_both[NumOpt];
  option_t opt_none[NumOpt];
  option_t opt_rr;
  option_t opt_alt;

  assign opt_rr  = '{valid: rr_gnt != '0, dest: rr_gnt, slot: rr_slot};
  assign opt_alt = '{valid: alt_gnt != '0, dest: alt_gnt, slot: alt_slot};

  always_comb begin
    opt_prim[0] = '{valid: !prim_last && prim_next != '0, dest: prim_dest, slot: prim_next};
    opt_prim[1] = opt_rr;
    opt_prim[2] = '{valid: sec_valid_q, dest: sec_dest, slot: sec_vec};
    opt_prim[3] = opt_alt;
    opt_prim[4] = '{valid: prim_last && prim_next != '0, dest: prim_dest, slot: prim_next};

    opt_sec[0]  = '{valid: !sec_last && sec_next != '0, dest: sec_dest, slot: sec_next};
    opt_sec[1]  = opt_rr;
    opt_sec[2]  = '{valid: prim_valid, dest: prim_dest, slot: prim_pos};
    opt_sec[3]  = opt_alt;
    opt_sec[4]  = '{valid: sec_last && sec_next != '0, dest: sec_dest, slot: sec_next};

    opt_both[0] = opt_prim[0];
    opt_both[1] = opt_sec[0];
    opt_both[2] = opt_rr;
    opt_both[3] = opt_alt;
    opt_both[4] = opt_prim[4];

    opt_none[0] = opt_rr;
    opt_none[1] = '{valid: prim_valid, dest: prim_dest, slot: prim_pos};
    opt_none[2] = '{valid: sec_valid_q, dest: sec_dest, slot: sec_vec};
    opt_none[3] = opt_alt;
    opt_none[4] = '0;
  end

  // First and second valid option of a list
  function automatic logic [2*NumOpt-1:0] first_two(option_t opts[NumOpt]);
    logic [NumOpt-1:0] first;
    logic [NumOpt-1:0] second;
    logic              seen_one;
    logic              seen_two;
    first    = '0;
    second   = '0;
    seen_one = 1'b0;
    seen_two = 1'b0;
    for (int index = 0; index < NumOpt; index++) begin
      if (opts[index].valid) begin
        if (!seen_one) begin
          first[index] = 1'b1;
          seen_one     = 1'b1;
        end else if (!seen_two) begin
          second[index] = 1'b1;
          seen_two      = 1'b1;
        end
      end
    end
    return {second, first};
  endfunction

  function automatic option_t take(option_t opts[NumOpt], logic [NumOpt-1:0] sel);
    option_t result;
    result = '0;
    for (int index = 0; index < NumOpt; index++) begin
      if (sel[index]) begin
        result = opts[index];
      end
    end
    return result;
  endfunction

  logic    [2*NumOpt-1:0] sel_prim;
  logic    [2*NumOpt-1:0] sel_sec;
  logic    [2*NumOpt-1:0] sel_both;
  logic    [2*NumOpt-1:0] sel_none;
  option_t                next_prim;
  option_t                next_sec;
  logic                   took_rr;
  logic                   took_alt;

  assign sel_prim = first_two(opt_prim);
  assign sel_sec  = first_two(opt_sec);
  assign sel_both = first_two(opt_both);
  assign sel_none = first_two(opt_none);

  always_comb begin
    if (gnt_i && gnt2_i) begin
      next_prim = take(opt_both, sel_both[NumOpt-1:0]);
      next_sec  = take(opt_both, sel_both[2*NumOpt-1:NumOpt]);
      took_rr   = sel_both[2] || sel_both[NumOpt+2];
      took_alt  = sel_both[NumOpt+3];
    end else if (gnt_i) begin
      next_prim = take(opt_prim, sel_prim[NumOpt-1:0]);
      next_sec  = take(opt_prim, sel_prim[2*NumOpt-1:NumOpt]);
      took_rr   = sel_prim[1] || (DualOffer && sel_prim[NumOpt+1]);
      took_alt  = DualOffer && sel_prim[NumOpt+3];
    end else if (gnt2_i) begin
      next_prim = take(opt_sec, sel_sec[NumOpt-1:0]);
      next_sec  = take(opt_sec, sel_sec[2*NumOpt-1:NumOpt]);
      took_rr   = sel_sec[1] || (DualOffer && sel_sec[NumOpt+1]);
      took_alt  = DualOffer && sel_sec[NumOpt+3];
    end else begin
      next_prim = take(opt_none, sel_none[NumOpt-1:0]);
      next_sec  = take(opt_none, sel_none[2*NumOpt-1:NumOpt]);
      took_rr   = sel_none[0] || (DualOffer && sel_none[NumOpt]);
      took_alt  = DualOffer && sel_none[NumOpt+3];
    end
    if (!DualOffer) begin
      next_sec = '0;
    end
  end

  function automatic logic [IdxWidth-1:0] index_of(logic [Depth-1:0] vec);
    logic [IdxWidth-1:0] index;
    index = '0;
    for (int slot = 0; slot < Depth; slot++) begin
      if (vec[slot]) begin
        index |= IdxWidth'(slot);
      end
    end
    return index;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prim_valid_q <= 1'b0;
      prim_idx_q   <= '0;
      prim_dest_q  <= '0;
      sec_valid_q  <= 1'b0;
      sec_idx_q    <= '0;
      sec_dest_q   <= '0;
      open_q       <= '0;
      pointer_q    <= '0;
      skip_q       <= '0;
    end else begin
      prim_valid_q <= next_prim.valid;
      prim_idx_q   <= index_of(next_prim.slot);
      prim_dest_q  <= next_prim.dest;
      sec_valid_q  <= next_sec.valid;
      sec_idx_q    <= index_of(next_sec.slot);
      sec_dest_q   <= next_sec.dest;
      if (took_alt) begin
        pointer_q <= alt_gnt;
      end else if (took_rr) begin
        pointer_q <= rr_gnt;
      end
      open_q <= (open_q & ~fired_dest & ~cut_o) | opened_dest;
      if (cand != '0) begin
        if (use_free && ((cand & busy_i) != '0)) begin
          skip_q <= skip_q + 1'b1;
        end else if (!use_open && !use_free) begin
          skip_q <= '0;
        end
      end
    end
  end

  // Stored messages of one destination, for the checks
  function automatic int stored_count(logic [NumDest-1:0] dest, logic [Depth-1:0] valid,
                                      logic [NumDest-1:0] slot_dest[Depth]);
    int count;
    count = 0;
    for (int slot = 0; slot < Depth; slot++) begin
      count += int'(valid[slot] && (slot_dest[slot] & dest) != '0);
    end
    return count;
  endfunction

  // ===========================================================================
  // Assertions
  // ===========================================================================

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_req_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_o) && $onehot0(req2_o));
  a_gnt_requested :
  assert property (@(posedge clk) disable iff (!rst_n) gnt_i |-> req_o != '0);
  a_gnt2_requested :
  assert property (@(posedge clk) disable iff (!rst_n) gnt2_i |-> req2_o != '0);
  if (!DualOffer) begin : g_single_check
    a_no_second_grant :
    assert property (@(posedge clk) disable iff (!rst_n) !gnt2_i);
  end
  a_sec_behind_prim :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sec_valid_q |-> prim_valid_q && DualOffer && (sec_dest_q & prim_dest_q) == '0);
  a_arrival_dest_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) arrival_valid_i |-> $onehot(arrival_dest_i));
  // A store into a full buffer means the sender overran its credits
  a_store_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n) store_arrival |-> slot_valid_q != '1);
  a_prim_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prim_valid_q |-> slot_valid_q[prim_idx_q] && slot_dest_q[prim_idx_q] == prim_dest_q);
  a_sec_is_buffered :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sec_valid_q |-> slot_valid_q[sec_idx_q] && slot_dest_q[sec_idx_q] == sec_dest_q);
  a_prim_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   prim_valid_q |-> slot_rank_q[prim_idx_q] == '0);
  a_sec_is_oldest :
  assert property (@(posedge clk) disable iff (!rst_n)
                   sec_valid_q |-> slot_rank_q[sec_idx_q] == '0);
  // A sender that keeps to DestDepth never stores past the widest rank
  a_dest_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
                   store_arrival |-> int'(arrival_rank) == int'(stored_count(
      arrival_dest_i, slot_valid_q & ~pop_vec, slot_dest_q
  )) && int'(arrival_rank) < DestDepth);
  for (genvar slot = 0; slot < Depth; slot++) begin : g_rank_check
    a_rank_in_range :
    assert property (@(posedge clk) disable iff (!rst_n)
                     slot_valid_q[slot] |-> int'(slot_rank_q[slot]) < int'(stored_count(
        slot_dest_q[slot], slot_valid_q, slot_dest_q
    )));
  end
  for (genvar dest = 0; dest < NumDest; dest++) begin : g_count_check
    a_dest_count :
    assert property (@(posedge clk) disable iff (!rst_n)
                     int'(dest_count_q[dest]) == int'(stored_count(
        NumDest'(1) << dest, slot_valid_q, slot_dest_q
    )));
  end
  a_next_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      next_prim.slot
  ) && $onehot0(
      next_prim.dest
  ) && $onehot0(
      next_sec.slot
  ) && $onehot0(
      next_sec.dest
  ));
  // A cut message has nothing that could still leave
  a_cut_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
                   ((req_o | req2_o | opened_dest) & cut_o) == '0);
  a_next_has_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   next_prim.valid == (next_prim.slot != '0) && next_sec.valid == (next_sec.slot != '0));
  /* verilator lint_on SYNCASYNCNET */

endmodule
