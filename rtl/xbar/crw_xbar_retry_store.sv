// =============================================================================
// crw_xbar_retry_store.sv : Rejections waiting for their Retry
// =============================================================================

module crw_xbar_retry_store #(
    parameter  int unsigned NumCores   = 16,
    parameter  int unsigned Depth      = 16,
    parameter  int unsigned DataWidth  = 9,
    localparam int unsigned CoreWidth  = $clog2(NumCores),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // rejection recorded
    input  logic                  push_i,
    input  logic [ CoreWidth-1:0] push_core_i,
    input  logic [ DataWidth-1:0] push_data_i,
    // cores that may take a Retry now, and cores whose rejections are discarded
    input  logic [  NumCores-1:0] ready_i,
    input  logic [  NumCores-1:0] drop_i,
    // oldest entry whose core is ready
    output logic                  offer_valid_o,
    output logic [ CoreWidth-1:0] offer_core_o,
    output logic [ DataWidth-1:0] offer_data_o,
    // the offer is lent to the offer register, and the lent entry leaves or comes back
    input  logic                  lend_i,
    input  logic                  sent_i,
    input  logic                  back_i,
    // one discarded entry per cycle
    output logic                  discard_o,
    output logic [ DataWidth-1:0] discard_data_o,
    output logic [CountWidth-1:0] count_o,
    output logic                  full_o,
    // entries per core
    output logic [CountWidth-1:0] core_count_o  [NumCores]
);

  // ===========================================================================
  // Entries and age
  // ===========================================================================

  logic [     Depth-1:0] valid_q;
  logic [     Depth-1:0] lent_q;
  logic [ CoreWidth-1:0] core_q       [Depth];
  logic [ DataWidth-1:0] data_q       [Depth];
  // older_q[entry][other] is set while other was recorded before entry
  logic [     Depth-1:0] older_q      [Depth];
  logic [CountWidth-1:0] count_q;

  logic [     Depth-1:0] free_slot;
  logic [     Depth-1:0] candidate;
  logic [     Depth-1:0] pick;
  logic [     Depth-1:0] doomed;
  logic [     Depth-1:0] discard_pick;
  logic [     Depth-1:0] sent_vec;
  logic [     Depth-1:0] freed;

  // Lowest free entry
  assign free_slot = ~valid_q & (valid_q + 1'b1);

  // ===========================================================================
  // Oldest ready entry
  // ===========================================================================

  // Every entry of a core sees the same ready bit, so picking the oldest ready entry keeps the
  // Retries to one core in the order of their rejections
  always_comb begin
    for (int entry = 0; entry < Depth; entry++) begin
      candidate[entry] = valid_q[entry] && !lent_q[entry] && ready_i[core_q[entry]] &&
                         !drop_i[core_q[entry]];
      doomed[entry] = valid_q[entry] && !lent_q[entry] && drop_i[core_q[entry]];
    end
    for (int entry = 0; entry < Depth; entry++) begin
      pick[entry] = candidate[entry] && ((candidate & older_q[entry]) == '0);
    end
  end

  always_comb begin
    offer_core_o = '0;
    offer_data_o = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (pick[entry]) begin
        offer_core_o |= core_q[entry];
        offer_data_o |= data_q[entry];
      end
    end
  end

  assign offer_valid_o = (candidate != '0);

  // ===========================================================================
  // Discard
  // ===========================================================================

  // Discards need no order, so the lowest doomed entry goes first
  assign discard_pick = doomed & ~(doomed - 1'b1);
  assign discard_o    = (doomed != '0);

  always_comb begin
    discard_data_o = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (discard_pick[entry]) begin
        discard_data_o |= data_q[entry];
      end
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  assign sent_vec = sent_i ? lent_q : '0;
  assign freed    = sent_vec | discard_pick;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      lent_q  <= '0;
      count_q <= '0;
      for (int entry = 0; entry < Depth; entry++) begin
        core_q[entry]  <= '0;
        older_q[entry] <= '0;
      end
    end else begin
      valid_q <= (valid_q & ~freed) | (push_i ? free_slot : '0);
      lent_q  <= ((sent_i || back_i) ? '0 : lent_q) | (lend_i ? pick : '0);
      count_q <= count_q + CountWidth'(push_i) - CountWidth'(sent_i) - CountWidth'(discard_o);
      for (int entry = 0; entry < Depth; entry++) begin
        if (push_i && free_slot[entry]) begin
          core_q[entry]  <= push_core_i;
          older_q[entry] <= valid_q;
        end else if (push_i) begin
          older_q[entry] <= older_q[entry] & ~free_slot;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < Depth; entry++) begin
      if (push_i && free_slot[entry]) begin
        data_q[entry] <= push_data_i;
      end
    end
  end

  assign count_o = count_q;
  assign full_o  = (valid_q == '1);

  // ===========================================================================
  // Entries per core
  // ===========================================================================

  // A push, a sent Retry and a discard can all fall on one core in the same cycle, so each is
  // a term of its own
  logic [ CoreWidth-1:0] lent_core;
  logic [ CoreWidth-1:0] discard_core;
  logic [CountWidth-1:0] core_count_q [NumCores];

  always_comb begin
    lent_core    = '0;
    discard_core = '0;
    for (int entry = 0; entry < Depth; entry++) begin
      if (lent_q[entry]) begin
        lent_core |= core_q[entry];
      end
      if (discard_pick[entry]) begin
        discard_core |= core_q[entry];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int core = 0; core < NumCores; core++) begin
        core_count_q[core] <= '0;
      end
    end else begin
      for (int core = 0; core < NumCores; core++) begin
        core_count_q[core] <= core_count_q[core] +
                              CountWidth'(push_i && (int'(push_core_i) == core)) -
                              CountWidth'(sent_i && (int'(lent_core) == core)) -
                              CountWidth'(discard_o && (int'(discard_core) == core));
      end
    end
  end

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      core_count_o[core] = core_count_q[core];
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic [Depth-1:0] entries_of(logic [CoreWidth-1:0] core);
    logic [Depth-1:0] found;
    for (int entry = 0; entry < Depth; entry++) begin
      found[entry] = valid_q[entry] && (core_q[entry] == core);
    end
    return found;
  endfunction

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_i |-> !full_o);
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) int'(count_q) == $countones(valid_q));
  a_one_lent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      lent_q
  ) && ((lent_q & ~valid_q) == '0));
  a_lend_offered :
  assert property (@(posedge clk) disable iff (!rst_n) lend_i |-> offer_valid_o);
  a_lend_free :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lend_i |-> (lent_q == '0) || sent_i || back_i);
  a_return_lent :
  assert property (@(posedge clk) disable iff (!rst_n) sent_i || back_i |-> lent_q != '0);
  a_sent_or_back :
  assert property (@(posedge clk) disable iff (!rst_n) !(sent_i && back_i));
  a_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pick));
  for (genvar core = 0; core < NumCores; core++) begin : g_core_check
    a_core_count :
    assert property (@(posedge clk) disable iff (!rst_n) int'(core_count_q[core]) == $countones(
        entries_of(CoreWidth'(core))
    ));
  end
  for (genvar entry = 0; entry < Depth; entry++) begin : g_entry_check
    // No entry of the core recorded earlier is still held, unless its Retry leaves now
    a_retry_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
                     lend_i && pick[entry] |-> ((older_q[entry] & valid_q & ~sent_vec) &
                                                 entries_of(
        core_q[entry]
    )) == '0);
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
