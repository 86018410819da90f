// =============================================================================
// crw_xbar_retry_store.sv : Rejections waiting for their Retry
// =============================================================================

module crw_xbar_retry_store #(
    parameter  int unsigned NumCores   = 16,
    parameter  int unsigned Depth      = 6,
    parameter  int unsigned DataWidth  = 8,
    parameter  int unsigned NumPools   = 2,
    localparam int unsigned CoreWidth  = $clog2(NumCores),
    localparam int unsigned PoolWidth  = (NumPools > 1) ? $clog2(NumPools) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    // rejection recorded
    input  logic                  push_i,
    input  logic [ CoreWidth-1:0] push_core_i,
    input  logic [ PoolWidth-1:0] push_pool_i,
    input  logic [ DataWidth-1:0] push_data_i,
    // cores that may take a Retry now, and cores whose rejections are discarded
    input  logic [  NumCores-1:0] ready_i,
    input  logic [  NumCores-1:0] drop_i,
    // oldest entry of the next ready core of the round
    output logic                  offer_valid_o,
    output logic [ CoreWidth-1:0] offer_core_o,
    output logic [ PoolWidth-1:0] offer_pool_o,
    output logic [ DataWidth-1:0] offer_data_o,
    // the offer is lent to the offer register, and the lent entry leaves or comes back
    input  logic                  lend_i,
    input  logic                  sent_i,
    input  logic                  back_i,
    // one discarded entry per cycle
    output logic                  discard_o,
    output logic [ PoolWidth-1:0] discard_pool_o,
    // entries per core, and entries per core and pool that are not lent
    output logic [CountWidth-1:0] core_count_o  [NumCores],
    output logic [CountWidth-1:0] wait_count_o  [NumPools][NumCores]
);

  // ===========================================================================
  // Entries
  // ===========================================================================

  // One FIFO per core, kept as a shift register with its oldest entry at slot 0. A lent entry
  // is always at slot 0, so the offer of a core is slot 0 or slot 1.
  logic [DataWidth-1:0] data_q[NumCores][Depth];
  logic [PoolWidth-1:0] pool_q[NumCores][Depth];
  logic [CountWidth-1:0] count_q[NumCores];
  logic [NumCores-1:0] lent_q;
  logic [NumCores-1:0] last_q;
  logic [CountWidth-1:0] wait_q[NumPools][NumCores];

  logic [NumCores-1:0] avail;
  logic [NumCores-1:0] pick;
  logic [NumCores-1:0] doomed;
  logic [NumCores-1:0] discard_pick;
  logic [NumCores-1:0] pop;
  logic [NumCores-1:0] push_here;
  logic [DataWidth-1:0] next_data[NumCores];
  logic [PoolWidth-1:0] next_pool[NumCores];

  // ===========================================================================
  // Offer
  // ===========================================================================

  // Entries of one core leave in order, so the Retries to one core follow its rejections. Across
  // cores the round picks the next ready core after the one lent last, not the oldest entry.
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      next_data[core] = lent_q[core] ? data_q[core][1] : data_q[core][0];
      next_pool[core] = lent_q[core] ? pool_q[core][1] : pool_q[core][0];
      avail[core] = ready_i[core] && !drop_i[core] && (count_q[core] > CountWidth'(lent_q[core]));
    end
  end

  crw_xbar_pick #(
      .N(NumCores)
  ) u_core_pick (
      .req_i (avail),
      .last_i(last_q),
      .gnt_o (pick)
  );

  always_comb begin
    offer_core_o = '0;
    offer_pool_o = '0;
    offer_data_o = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (pick[core]) begin
        offer_core_o |= CoreWidth'(core);
        offer_pool_o |= next_pool[core];
        offer_data_o |= next_data[core];
      end
    end
  end

  assign offer_valid_o = (avail != '0);

  // ===========================================================================
  // Discard
  // ===========================================================================

  // A lent entry of a dropped core leaves with its withdrawn Retry, so the discard takes the
  // oldest entry of the lowest dropped core that has nothing lent
  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      doomed[core] = drop_i[core] && !lent_q[core] && (count_q[core] != '0);
    end
  end

  assign discard_pick = doomed & ~(doomed - 1'b1);
  assign discard_o    = (doomed != '0);

  logic [CoreWidth-1:0] discard_core;

  always_comb begin
    discard_core   = '0;
    discard_pool_o = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (discard_pick[core]) begin
        discard_core |= CoreWidth'(core);
        discard_pool_o |= pool_q[core][0];
      end
    end
  end

  // ===========================================================================
  // Update
  // ===========================================================================

  logic [CoreWidth-1:0] lent_core;

  always_comb begin
    lent_core = '0;
    for (int core = 0; core < NumCores; core++) begin
      if (lent_q[core]) begin
        lent_core |= CoreWidth'(core);
      end
      pop[core]       = (sent_i && lent_q[core]) || discard_pick[core];
      push_here[core] = push_i && (int'(push_core_i) == core);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lent_q <= '0;
      last_q <= '0;
      for (int core = 0; core < NumCores; core++) begin
        count_q[core] <= '0;
      end
    end else begin
      lent_q <= ((sent_i || back_i) ? '0 : lent_q) | (lend_i ? pick : '0);
      if (lend_i) begin
        last_q <= pick;
      end
      for (int core = 0; core < NumCores; core++) begin
        count_q[core] <= count_q[core] + CountWidth'(push_here[core]) - CountWidth'(pop[core]);
      end
    end
  end

  // A pop moves every entry down one slot, and a push lands behind the entries that stay
  logic [DataWidth-1:0] above_data[NumCores][Depth];
  logic [PoolWidth-1:0] above_pool[NumCores][Depth];

  always_comb begin
    for (int core = 0; core < NumCores; core++) begin
      for (int slot = 0; slot < Depth - 1; slot++) begin
        above_data[core][slot] = data_q[core][slot+1];
        above_pool[core][slot] = pool_q[core][slot+1];
      end
      above_data[core][Depth-1] = data_q[core][Depth-1];
      above_pool[core][Depth-1] = pool_q[core][Depth-1];
    end
  end

  always_ff @(posedge clk) begin
    for (int core = 0; core < NumCores; core++) begin
      for (int slot = 0; slot < Depth; slot++) begin
        if (push_here[core] && (int'(count_q[core]) - int'(pop[core]) == slot)) begin
          data_q[core][slot] <= push_data_i;
          pool_q[core][slot] <= push_pool_i;
        end else if (pop[core]) begin
          data_q[core][slot] <= above_data[core][slot];
          pool_q[core][slot] <= above_pool[core][slot];
        end
      end
    end
  end

  assign core_count_o = count_q;

  // ===========================================================================
  // Entries per core and pool
  // ===========================================================================

  // An entry waits from its push until it is lent, and again once it comes back. A discard
  // takes a waiting entry, and an entry that is sent has already stopped waiting.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < NumPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          wait_q[pool][core] <= '0;
        end
      end
    end else begin
      for (int pool = 0; pool < NumPools; pool++) begin
        for (int core = 0; core < NumCores; core++) begin
          wait_q[pool][core] <= wait_q[pool][core] +
              CountWidth'(push_here[core] && (int'(push_pool_i) == pool)) +
              CountWidth'(back_i && lent_q[core] && (int'(pool_q[core][0]) == pool)) -
              CountWidth'(lend_i && pick[core] && (int'(next_pool[core]) == pool)) -
              CountWidth'(discard_pick[core] && (int'(pool_q[core][0]) == pool));
        end
      end
    end
  end

  assign wait_count_o = wait_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic int waiting_of(logic [CoreWidth-1:0] core, logic [PoolWidth-1:0] pool);
    int found;
    found = 0;
    for (int slot = 0; slot < Depth; slot++) begin
      if ((slot < int'(count_q[core])) && !(lent_q[core] && (slot == 0)) &&
          (pool_q[core][slot] == pool)) begin
        found++;
      end
    end
    return found;
  endfunction

  if (Depth < 2) begin : g_depth_check
    $error("crw_xbar_retry_store needs a Depth of at least 2");
  end

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_i |-> int'(count_q[push_core_i]) < Depth);
  a_one_lent :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lent_q));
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
  // A core's second entry is lent only while its first leaves
  a_retry_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   lend_i && ((pick & lent_q) != '0) |-> sent_i);
  // A dropped core's lent entry leaves at once, so no discard has to pass it
  a_lent_drop_leaves :
  assert property (@(posedge clk) disable iff (!rst_n) (lent_q & drop_i) != '0 |-> sent_i);
  for (genvar core = 0; core < NumCores; core++) begin : g_core_check
    a_count_range :
    assert property (@(posedge clk) disable iff (!rst_n) int'(count_q[core]) <= Depth);
    a_lent_held :
    assert property (@(posedge clk) disable iff (!rst_n) lent_q[core] |-> count_q[core] != '0);
    for (genvar pool = 0; pool < NumPools; pool++) begin : g_pool_check
      a_core_count :
      assert property (@(posedge clk) disable iff (!rst_n) int'(wait_q[pool][core]) == waiting_of(
          CoreWidth'(core), PoolWidth'(pool)
      ));
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
