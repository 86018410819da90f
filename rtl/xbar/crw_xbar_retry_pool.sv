// =============================================================================
// crw_xbar_retry_pool.sv : Retry manager pool counts and Grant round
// =============================================================================

module crw_xbar_retry_pool
  import crw_pkg::*;
#(
    parameter  int unsigned NumCores   = 16,
    parameter  int unsigned SentWidth  = TxnIdWidth + 1,
    parameter  int unsigned OwedWidth  = 8,
    parameter  int unsigned CountWidth = 3,
    localparam int unsigned CoreWidth  = $clog2(NumCores),
    localparam int unsigned TotalWidth = SentWidth + CoreWidth,
    localparam int unsigned PoolWidth  = (NumRetryPools > 1) ? $clog2(NumRetryPools) : 1
) (
    input  logic                           clk,
    input  logic                           rst_n,
    // cores the slice treats as snoop-disabled, cores whose RSP output has stalled, and cores
    // that may take no further entry of each pool
    input  logic       [     NumCores-1:0] disabled_i,
    input  logic       [     NumCores-1:0] stalled_i,
    input  logic       [     NumCores-1:0] share_held_i [NumRetryPools],
    // rejections of each pool and core waiting in the store for their Retry
    input  logic       [   CountWidth-1:0] wait_count_i [NumRetryPools][NumCores],
    // rejections recorded and discarded, reservations made, and resends after a Grant
    input  logic       [NumRetryPools-1:0] recorded_i,
    input  logic       [NumRetryPools-1:0] dropped_i,
    input  logic       [NumRetryPools-1:0] reserve_i,
    input  logic       [NumRetryPools-1:0] resent_i,
    input  logic       [     NumCores-1:0] resend_core_i,
    // a Retry loaded into the first register, and one given back by a stalled core
    input  logic                           retry_lent_i,
    input  logic       [    CoreWidth-1:0] retry_core_i,
    input  logic       [    PoolWidth-1:0] retry_pool_i,
    input  logic                           retry_back_i,
    input  logic       [    PoolWidth-1:0] back_pool_i,
    // Grants loaded into the first and the second register
    input  logic       [NumRetryPools-1:0] granted_i,
    input  logic       [NumRetryPools-1:0] granted2_i,
    // Grants withdrawn from a disabled core, and given back by a stalled core
    input  logic       [NumRetryPools-1:0] withdrawn_i,
    input  logic       [NumRetryPools-1:0] withdrawn2_i,
    input  logic       [NumRetryPools-1:0] returned_i,
    input  logic       [NumRetryPools-1:0] returned2_i,
    // destinations of the two registers, and the Grants that leave them
    input  logic       [     NumCores-1:0] offer_dest_i [            2],
    input  logic       [NumRetryPools-1:0] grant_left_i [            2],
    // toward the slice
    output logic       [NumRetryPools-1:0] grant_pend_o,
    output unreserve_t [NumRetryPools-1:0] unreserve_o,
    // round state for the offer registers
    output logic       [    OwedWidth-1:0] owed_o       [NumRetryPools],
    output logic       [     NumCores-1:0] pending_o    [NumRetryPools],
    output logic       [     NumCores-1:0] core_pick_o  [NumRetryPools],
    output logic       [     NumCores-1:0] second_core_o[NumRetryPools]
);

  // ===========================================================================
  // Pending grants
  // ===========================================================================

  // Per pool, the retries and the reservations not yet granted. Per core and pool, the
  // Retries loaded into the first register and not yet granted, and the Grants sent and not
  // yet used by a resend. A Retry counts from its load, so that the round stops at its core
  // rather than passing it while the Retry waits.
  localparam int unsigned PendWidth = ((SentWidth > CountWidth) ? SentWidth : CountWidth) + 1;
  localparam int unsigned GrantWidth = PendWidth + CoreWidth;

  logic [TotalWidth-1:0] total_q   [NumRetryPools];
  logic [ OwedWidth-1:0] owed_q    [NumRetryPools];
  logic [ SentWidth-1:0] sent_q    [NumRetryPools] [NumCores];
  logic [ SentWidth-1:0] out_q     [NumRetryPools] [NumCores];
  logic [  NumCores-1:0] sent_any  [NumRetryPools];
  logic [  NumCores-1:0] core_ptr_q[NumRetryPools];
  logic [  NumCores-1:0] core_pick [NumRetryPools];
  logic [  NumCores-1:0] core_next [NumRetryPools];
  logic [  NumCores-1:0] next_any  [NumRetryPools];

  // The round passes over a core whose RSP output has stalled or that is at its share of the
  // pool, and that core keeps its pending count. Only the rejections of the cores that can be
  // granted now, whether their Retry has left or not, ask for a reservation.
  logic [  NumCores-1:0] passed    [NumRetryPools];
  logic [ PendWidth-1:0] pending   [NumRetryPools] [NumCores];
  logic [GrantWidth-1:0] grantable [NumRetryPools];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      grantable[pool] = '0;
      for (int core = 0; core < NumCores; core++) begin
        passed[pool][core] = disabled_i[core] || stalled_i[core] || share_held_i[pool][core];
        pending[pool][core] = PendWidth'(wait_count_i[pool][core]) + PendWidth'(sent_q[pool][core]);
        sent_any[pool][core] = (sent_q[pool][core] != '0) && !passed[pool][core];
        if (!passed[pool][core]) begin
          grantable[pool] += GrantWidth'(pending[pool][core]);
        end
      end
      grant_pend_o[pool] = grantable[pool] > GrantWidth'(owed_q[pool]);
    end
  end

  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_pick
    crw_xbar_pick #(
        .N(NumCores)
    ) u_core_pick (
        .req_i (sent_any[pool]),
        .last_i(core_ptr_q[pool]),
        .gnt_o (core_pick[pool])
    );

    // The core after the first pick in the same round, for a Grant beside the first
    assign next_any[pool] = sent_any[pool] & ~core_pick[pool];

    crw_xbar_pick #(
        .N(NumCores)
    ) u_core_next (
        .req_i (next_any[pool]),
        .last_i(core_ptr_q[pool]),
        .gnt_o (core_next[pool])
    );

    // The second register takes the next core when the first loads a Grant of this pool
    assign second_core_o[pool] = granted_i[pool] ? core_next[pool] : core_pick[pool];
    assign core_pick_o[pool]   = core_pick[pool];
    assign pending_o[pool]     = sent_any[pool];
    assign owed_o[pool]        = owed_q[pool];
  end

  // ===========================================================================
  // Counters
  // ===========================================================================

  unreserve_t                  spare        [NumRetryPools];
  logic       [GrantWidth-1:0] excess       [NumRetryPools];
  logic       [TotalWidth-1:0] sent_cleared [NumRetryPools];
  logic       [TotalWidth-1:0] out_reclaimed[NumRetryPools];
  logic       [           1:0] grant_count  [NumRetryPools];
  logic       [           1:0] cancel_count [NumRetryPools];
  logic       [           1:0] return_count [NumRetryPools];

  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      excess[pool]       = (GrantWidth'(owed_q[pool]) > grantable[pool]) ?
                           (GrantWidth'(owed_q[pool]) - grantable[pool]) : '0;
      spare[pool]        = (excess[pool] > GrantWidth'(UnreserveMax)) ?
                           unreserve_t'(UnreserveMax) : unreserve_t'(excess[pool]);
      grant_count[pool] = 2'(granted_i[pool]) + 2'(granted2_i[pool]);
      cancel_count[pool] = 2'(withdrawn_i[pool]) + 2'(withdrawn2_i[pool]);
      return_count[pool] = 2'(returned_i[pool]) + 2'(returned2_i[pool]);
    end
  end

  // Retries and Grants of a disabled core. Its counts are zero one cycle after the bit is
  // seen and stay zero while it is set, so these sums are nonzero once per disable.
  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      sent_cleared[pool]  = '0;
      out_reclaimed[pool] = '0;
      for (int core = 0; core < NumCores; core++) begin
        if (disabled_i[core]) begin
          sent_cleared[pool] += TotalWidth'(sent_q[pool][core]);
          out_reclaimed[pool] += TotalWidth'(out_q[pool][core]);
        end
      end
    end
  end

  // Reservations beyond the rejections of the cores that can be granted now are handed back to
  // the slice's pool, up to UnreserveMax per cycle. The slice counts each one as owed again, so
  // it reserves anew once a passed-over core can be granted. A reservation already taken by a
  // Grant is no longer counted in owed_q, so it is never handed back.
  always_comb begin
    for (int pool = 0; pool < NumRetryPools; pool++) begin
      unreserve_o[pool] = spare[pool];
    end
  end

  // A Grant given back by a stalled core is undone, so its reservation and the retry it
  // answered wait again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        total_q[pool]    <= '0;
        owed_q[pool]     <= '0;
        core_ptr_q[pool] <= '0;
        for (int core = 0; core < NumCores; core++) begin
          sent_q[pool][core] <= '0;
          out_q[pool][core]  <= '0;
        end
      end
    end else begin
      for (int pool = 0; pool < NumRetryPools; pool++) begin
        total_q[pool] <= total_q[pool] + TotalWidth'(recorded_i[pool]) +
                         TotalWidth'(return_count[pool]) - TotalWidth'(grant_count[pool]) -
                         TotalWidth'(dropped_i[pool]) - sent_cleared[pool];
        owed_q[pool]  <= owed_q[pool] + OwedWidth'(reserve_i[pool]) -
                         OwedWidth'(grant_count[pool]) - OwedWidth'(spare[pool]) +
                         OwedWidth'(out_reclaimed[pool]) + OwedWidth'(cancel_count[pool]) +
                         OwedWidth'(return_count[pool]);

        // The round moves past the last core granted this cycle
        if (granted2_i[pool]) begin
          core_ptr_q[pool] <= second_core_o[pool];
        end else if (granted_i[pool]) begin
          core_ptr_q[pool] <= core_pick[pool];
        end

        for (int core = 0; core < NumCores; core++) begin
          logic sent_up;
          logic sent_unlent;
          logic sent_down;
          logic sent_down2;
          logic sent_back;
          logic sent_back2;
          sent_up = retry_lent_i && (int'(retry_pool_i) == pool) && (int'(retry_core_i) == core);
          sent_unlent = retry_back_i && (int'(back_pool_i) == pool) && offer_dest_i[0][core];
          sent_down = granted_i[pool] && core_pick[pool][core];
          sent_down2 = granted2_i[pool] && second_core_o[pool][core];
          sent_back = returned_i[pool] && offer_dest_i[0][core];
          sent_back2 = returned2_i[pool] && offer_dest_i[1][core];
          if (disabled_i[core]) begin
            sent_q[pool][core] <= '0;
          end else begin
            sent_q[pool][core] <= sent_q[pool][core] + SentWidth'(sent_up) +
                                  SentWidth'(sent_back) + SentWidth'(sent_back2) -
                                  SentWidth'(sent_down) - SentWidth'(sent_down2) -
                                  SentWidth'(sent_unlent);
          end
        end

        for (int core = 0; core < NumCores; core++) begin
          logic own_left;
          logic own_resent;
          own_left   = (grant_left_i[0][pool] && offer_dest_i[0][core]) ||
                       (grant_left_i[1][pool] && offer_dest_i[1][core]);
          own_resent = resent_i[pool] && resend_core_i[core] && (out_q[pool][core] != '0);
          if (disabled_i[core]) begin
            out_q[pool][core] <= '0;
          end else if (own_left && !own_resent) begin
            out_q[pool][core] <= out_q[pool][core] + 1'b1;
          end else if (!own_left && own_resent) begin
            out_q[pool][core] <= out_q[pool][core] - 1'b1;
          end
        end
      end
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================

  function automatic logic [GrantWidth-1:0] pending_sum(logic [PoolWidth-1:0] pool);
    logic [GrantWidth-1:0] sum;
    sum = '0;
    for (int core = 0; core < NumCores; core++) begin
      sum += GrantWidth'(pending[pool][core]);
    end
    return sum;
  endfunction

  // The reset is sampled by disable iff only, never by logic
  /* verilator lint_off SYNCASYNCNET */
  for (genvar pool = 0; pool < NumRetryPools; pool++) begin : g_pool_check
    a_total_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) granted_i[pool] |-> total_q[pool] != '0);
    a_total_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) total_q[pool] != '1);
    a_owed_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) granted_i[pool] |-> owed_q[pool] != '0);
    a_owed_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) owed_q[pool] != '1);
    a_grant_has_retry :
    assert property (@(posedge clk) disable iff (!rst_n) granted_i[pool] |-> $onehot(
        core_pick[pool]
    ));
    // Every retry waiting is counted at its core, in the store or as a Retry loaded and not
    // granted
    a_total_matches :
    assert property (@(posedge clk) disable iff (!rst_n) GrantWidth'(total_q[pool]) == pending_sum(
        PoolWidth'(pool)
    ));
    // What is handed back leaves a reservation for every rejection that can be granted now
    a_spare_keeps_grantable :
    assert property (@(posedge clk) disable iff (!rst_n)
                     GrantWidth'(owed_q[pool]) - GrantWidth'(spare[pool]) >= grantable[pool] ||
                     spare[pool] == '0);
    a_no_grant_to_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted_i[pool] |-> (core_pick[pool] & share_held_i[pool]) == '0);
    a_no_second_to_held :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted2_i[pool] |-> (second_core_o[pool] & share_held_i[pool]) == '0);
    a_spare_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n)
                     OwedWidth'(spare[pool]) <= owed_q[pool] - OwedWidth'(grant_count[pool]));
    a_owed_covers_both :
    assert property (@(posedge clk) disable iff (!rst_n)
                     OwedWidth'(grant_count[pool]) <= owed_q[pool]);
    a_second_has_retry :
    assert property (@(posedge clk) disable iff (!rst_n) granted2_i[pool] |-> $onehot(
        second_core_o[pool]
    ));
    a_pair_cores_differ :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted_i[pool] && granted2_i[pool] |->
                     (core_pick[pool] & second_core_o[pool]) == '0);
    a_reclaim_fits :
    assert property (@(posedge clk) disable iff (!rst_n)
                     out_reclaimed[pool] < TotalWidth'(2 ** OwedWidth - 1 - int'(owed_q[pool])));
    // A core whose RSP output has stalled is passed over, never granted
    a_no_grant_to_stalled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted_i[pool] |-> (core_pick[pool] & stalled_i) == '0);
    a_no_second_to_stalled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     granted2_i[pool] |-> (second_core_o[pool] & stalled_i) == '0);
    a_return_not_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     returned_i[pool] |-> (offer_dest_i[0] & disabled_i) == '0);
    a_unlent_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
                     retry_back_i && (int'(back_pool_i) == pool) |->
                     (offer_dest_i[0] & disabled_i) == '0);
    a_return2_not_disabled :
    assert property (@(posedge clk) disable iff (!rst_n)
                     returned2_i[pool] |-> (offer_dest_i[1] & disabled_i) == '0);
    for (genvar core = 0; core < NumCores; core++) begin : g_core_check
      a_sent_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) sent_q[pool][core] != '1);
      a_out_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n) out_q[pool][core] != '1);
      a_no_grant_to_disabled :
      assert property (@(posedge clk) disable iff (!rst_n)
                       granted_i[pool] |-> !(core_pick[pool][core] && disabled_i[core]));
      a_no_second_to_disabled :
      assert property (@(posedge clk) disable iff (!rst_n)
                       granted2_i[pool] |-> !(second_core_o[pool][core] && disabled_i[core]));
    end
  end
  /* verilator lint_on SYNCASYNCNET */

endmodule
